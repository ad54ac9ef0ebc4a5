// Flop FIFO with valid/stop on both sides and an occupancy count.
module gl_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic valid_i,
  input  T     data_i,
  output logic stop_o,

  output logic valid_o,
  output T     data_o,
  input  logic stop_i,

  output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // STATE
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  logic              push;
  logic              pop;

  assign stop_o = (count_q == Full) | ~rst_ni;
  assign valid_o = (count_q != '0);
  assign count_o = count_q;

  assign push = valid_i & ~stop_o;
  assign pop = valid_o & ~stop_i;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // STORAGE
  T mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= data_i;
  end

  assign data_o = mem_q[rd_ptr_q];

  if (Depth < 2) begin : g_depth_check
    $error("gl_fifo needs Depth of at least 2");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic in_held;
  logic out_held;
  logic ptr_equal;

  assign in_held   = valid_i & stop_o;
  assign out_held  = valid_o & stop_i;
  assign ptr_equal = (wr_ptr_q == rd_ptr_q);

  if (Depth < 2 ** CountW - 1) begin : g_count_bound
    a_count_bound :
    assert property (disable iff (!rst_ni) count_q <= Full);
  end

  if (Depth != 2 ** PtrW) begin : g_ptr_bound
    a_ptr_bound :
    assert property (disable iff (!rst_ni) wr_ptr_q <= LastPtr && rd_ptr_q <= LastPtr);
  end

  a_ptr_count :
  assert property (disable iff (!rst_ni) (count_q == '0 || count_q == Full) == ptr_equal);

  a_in_persist :
  assert property (disable iff (!rst_ni) in_held |=> valid_i && $stable(data_i));

  a_out_persist :
  assert property (disable iff (!rst_ni) out_held |=> valid_o && $stable(data_o));
`endif

endmodule
