// Receiving end of a credit link: buffer and registered credit return.
module gl_credit_rx #(
  parameter type T = logic,
  parameter int unsigned Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  input  logic valid_i,
  input  T     flit_i,
  output logic credit_o,

  output logic valid_o,
  output T     data_o,
  input  logic stop_i
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // STATE
  logic [  PtrW-1:0] wr_ptr_q;
  logic [  PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] owed_q;  // credits not yet returned
  logic              credit_q;

  logic              push;
  logic              pop;
  logic              give;

  assign push = enable_i & valid_i;
  assign pop = valid_o & ~stop_i;
  assign give = enable_i & (pop | (owed_q != '0));

  assign valid_o = enable_i & (count_q != '0);
  assign credit_o = credit_q;

  // BUFFER CONTROL
  // While the link is down the buffer is emptied and every credit is owed
  // again, so the link restarts with Depth credits returned one a cycle. A
  // leaving entry returns its credit in the same cycle to keep the loop at
  // four cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      owed_q   <= Full;
      credit_q <= 1'b0;
    end else if (!enable_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      owed_q   <= Full;
      credit_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      owed_q   <= owed_q + CountW'(pop) - CountW'(give);
      credit_q <= give;
    end
  end

  if (Depth < 2) begin : g_depth_check
    $error("gl_credit_rx needs Depth of at least 2");
  end

  // STORAGE
  T mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= flit_i;
  end

  assign data_o = mem_q[rd_ptr_q];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic arrive;
  logic out_held;
  logic ptr_equal;

  assign arrive    = enable_i & valid_i;
  assign out_held  = enable_i & valid_o & stop_i;
  assign ptr_equal = (wr_ptr_q == rd_ptr_q);

  a_no_overrun :
  assert property (disable iff (!rst_ni) arrive |-> count_q < Full);

  if (Depth < 2 ** CountW - 1) begin : g_count_bound
    a_count_bound :
    assert property (disable iff (!rst_ni) count_q <= Full);
  end

  a_owed_bound :
  assert property (disable iff (!rst_ni) int'(owed_q) + int'(count_q) <= int'(Depth));

  a_ptr_count :
  assert property (disable iff (!rst_ni) (count_q == '0 || count_q == Full) == ptr_equal);

  a_out_persist :
  assert property (disable iff (!rst_ni || !enable_i) out_held |=> valid_o && $stable(data_o));

  a_quiet_disabled :
  assert property (disable iff (!rst_ni) enable_i || !valid_o);

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({valid_o, credit_o}));
`endif

endmodule
