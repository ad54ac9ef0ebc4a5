// Read-modify-write datapath of the atomic unit, from the bank word to the merged write word.
module gl_amo_alu
  import gl_pkg::*;
(
  input logic clk_i,
  // Only the assertions use the reset, because the datapath holds no control state.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */

  // OPERATION
  input gl_amo_op_e             op_i,
  input logic                   dword_i,
  input logic                   upper_i,   // PA[2] of a W access
  input logic       [WordW-1:0] operand_i,

  // STAGES
  input logic             load_i,   // bank word returns
  input logic [WordW-1:0] rdata_i,
  input logic             alu_i,    // operands registered, add and compare

  // RESULTS
  output logic [WordW-1:0] old_o,   // loaded value, W sign-extended
  output logic [WordW-1:0] wdata_o  // word to write back
);

  localparam int unsigned HalfW = WordW / 2;

  // OPERAND ALIGNMENT
  // A W access in the upper half keeps its operands in bits [63:32] over zero,
  // so the 64-bit add and compare give the 32-bit result and order there. In
  // the lower half the operands are extended as the op's signedness asks.
  logic signed_op;
  logic zero_ext;

  assign signed_op = op_i inside {AmoMin, AmoMax};
  assign zero_ext  = op_i inside {AmoMinu, AmoMaxu};

  function automatic logic [WordW-1:0] align(logic [WordW-1:0] value, logic dword, logic upper,
                                             logic sign, logic [HalfW-1:0] low_half);
    if (dword) return value;
    if (upper) return {low_half, {HalfW{1'b0}}};
    return {{HalfW{sign & low_half[HalfW-1]}}, low_half};
  endfunction

  logic [WordW-1:0] a_next;
  logic [WordW-1:0] b_next;

  assign a_next = align(
      rdata_i, dword_i, upper_i, ~zero_ext, upper_i ? rdata_i[WordW-1:HalfW] : rdata_i[HalfW-1:0]
  );
  assign b_next = align(operand_i, dword_i, upper_i, ~zero_ext, operand_i[HalfW-1:0]);

  // OPERAND REGISTERS
  logic [WordW-1:0] old_q;
  logic [WordW-1:0] a_q;
  logic [WordW-1:0] b_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      old_q <= rdata_i;
      a_q   <= a_next;
      b_q   <= b_next;
    end
  end

  // ADD AND COMPARE
  // Nothing else sits between these registers, because the carry chain
  // fills the cycle.
  logic [WordW-1:0] sum_q;
  logic             less_q;  // a below b, signed for min and max

  always_ff @(posedge clk_i) begin
    if (alu_i) begin
      sum_q <= a_q + b_q;
      less_q <= {a_q[WordW-1] ^ signed_op, a_q[WordW-2:0]} <
                {b_q[WordW-1] ^ signed_op, b_q[WordW-2:0]};
    end
  end

  // RESULT SELECT
  logic [WordW-1:0] result;

  always_comb begin
    case (op_i)
      AmoAdd:          result = sum_q;
      AmoAnd:          result = a_q & b_q;
      AmoOr:           result = a_q | b_q;
      AmoXor:          result = a_q ^ b_q;
      AmoMin, AmoMinu: result = less_q ? a_q : b_q;
      AmoMax, AmoMaxu: result = less_q ? b_q : a_q;
      default:         result = b_q;
    endcase
  end

  // MERGE AND OLD VALUE
  always_comb begin
    if (dword_i) begin
      wdata_o = result;
      old_o   = old_q;
    end else if (upper_i) begin
      wdata_o = {result[WordW-1:HalfW], old_q[HalfW-1:0]};
      old_o   = {{HalfW{old_q[WordW-1]}}, old_q[WordW-1:HalfW]};
    end else begin
      wdata_o = {old_q[WordW-1:HalfW], result[HalfW-1:0]};
      old_o   = {{HalfW{old_q[HalfW-1]}}, old_q[HalfW-1:0]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_stages_apart :
  assert property (disable iff (!rst_ni) !(load_i && alu_i));

  a_alu_after_load :
  assert property (disable iff (!rst_ni) alu_i |-> $past(load_i));

  a_known :
  assert property (disable iff (!rst_ni) alu_i |-> !$isunknown({a_q, b_q}));
`endif

endmodule
