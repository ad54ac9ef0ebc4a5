// Flop queue of the fabric port with a clear and every slot visible for compares.
module gl_fab_queue #(
  parameter type T = logic,
  parameter int unsigned Depth = 4,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,

  input  logic valid_i,
  input  T     data_i,
  output logic stop_o,

  output logic valid_o,
  output T     data_o,
  input  logic stop_i,

  output logic [CountW-1:0] count_o,
  output logic [ Depth-1:0] slot_valid_o,
  output T     [ Depth-1:0] slot_data_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // STATE
  T     [ Depth-1:0] mem_q;
  logic [ Depth-1:0] used_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  logic              push;
  logic              pop;

  assign stop_o = (count_q == Full) | clear_i | ~rst_ni;
  assign valid_o = (count_q != '0) & ~clear_i;
  assign data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;

  assign push = valid_i & ~stop_o;
  assign pop = valid_o & ~stop_i;

  assign slot_valid_o = used_q;
  assign slot_data_o = mem_q;

  // POINTERS AND SLOT FLAGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      used_q   <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      used_q   <= '0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      count_q <= count_q + CountW'(push) - CountW'(pop);
      for (int unsigned i = 0; i < Depth; i++) begin
        if (push && wr_ptr_q == PtrW'(i)) used_q[i] <= 1'b1;
        else if (pop && rd_ptr_q == PtrW'(i)) used_q[i] <= 1'b0;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= data_i;
  end

  if (Depth < 2) begin : g_depth_check
    $error("gl_fab_queue needs Depth of at least 2");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic in_held;
  logic out_held;

  assign in_held  = valid_i & stop_o;
  assign out_held = valid_o & stop_i;

  a_count_bound :
  assert property (disable iff (!rst_ni) count_q <= Full);

  a_used_count :
  assert property (disable iff (!rst_ni) $countones(used_q) == int'(count_q));

  a_ptr_count :
  assert property (disable iff (!rst_ni)
    (count_q == '0 || count_q == Full) == (wr_ptr_q == rd_ptr_q));

  a_head_used :
  assert property (disable iff (!rst_ni) valid_o |-> used_q[rd_ptr_q]);

  a_in_persist :
  assert property (disable iff (!rst_ni || clear_i) in_held |=> valid_i && $stable(data_i));

  a_out_persist :
  assert property (disable iff (!rst_ni || clear_i) out_held |=> valid_o && $stable(data_o));

  a_stop_full :
  assert property (disable iff (!rst_ni) stop_o == (count_q == Full || clear_i));

  a_quiet_clear :
  assert property (disable iff (!rst_ni) !clear_i || !valid_o);
`endif

endmodule
