// Two-entry buffer that passes an item through in its arrival cycle while empty.
module gl_fab_bypass #(
  parameter type T = logic
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic valid_i,
  input  T     data_i,
  output logic stop_o,

  output logic valid_o,
  output T     data_o,
  input  logic stop_i
);

  typedef enum logic [1:0] {
    BufEmpty = 2'd0,
    BufOne   = 2'd1,
    BufTwo   = 2'd2
  } fill_e;

  // STATE
  fill_e fill_q;
  fill_e fill_d;
  T      head_q;
  T      tail_q;

  logic  in_fire;
  logic  out_fire;

  // Stop comes from flops and the reset only. While empty the input goes
  // straight out, so the buffer adds no cycle to the path.
  assign stop_o   = (fill_q == BufTwo) | ~rst_ni;
  assign valid_o  = (fill_q != BufEmpty) | (valid_i & rst_ni);
  assign data_o   = (fill_q != BufEmpty) ? head_q : data_i;
  assign in_fire  = valid_i & ~stop_o;
  assign out_fire = valid_o & ~stop_i;

  // NEXT STATE
  always_comb begin
    fill_d = fill_q;
    case (fill_q)
      BufEmpty: if (in_fire && !out_fire) fill_d = BufOne;
      BufOne: begin
        if (in_fire && !out_fire) fill_d = BufTwo;
        else if (!in_fire && out_fire) fill_d = BufEmpty;
      end
      BufTwo:   if (out_fire) fill_d = BufOne;
      default:  fill_d = BufEmpty;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= BufEmpty;
    end else begin
      fill_q <= fill_d;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    case (fill_q)
      BufEmpty: if (in_fire && !out_fire) head_q <= data_i;
      BufOne: begin
        if (in_fire && out_fire) head_q <= data_i;
        else if (in_fire) tail_q <= data_i;
      end
      default:  if (out_fire) head_q <= tail_q;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic in_held;
  logic out_held;

  assign in_held  = valid_i & stop_o;
  assign out_held = valid_o & stop_i;

  a_fill_legal :
  assert property (disable iff (!rst_ni) fill_q inside {BufEmpty, BufOne, BufTwo});

  a_in_persist :
  assert property (disable iff (!rst_ni) in_held |=> valid_i && $stable(data_i));

  a_out_persist :
  assert property (disable iff (!rst_ni) out_held |=> valid_o && $stable(data_o));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({valid_o, stop_o}));
`endif

endmodule
