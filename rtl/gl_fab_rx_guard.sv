// Credit check of an inbound link that drops flits sent without a credit.
module gl_fab_rx_guard #(
  parameter int unsigned Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  input logic valid_i,
  input logic credit_i, // credit returned to the home this cycle

  output logic valid_o,
  output logic error_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // HOME CREDITS
  logic [CountW-1:0] held_q;  // credits the home holds

  assign valid_o = enable_i & valid_i & (held_q != '0);
  assign error_o = enable_i & valid_i & (held_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (!enable_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(credit_i) - CountW'(valid_o);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  localparam logic [CountW-1:0] Full = CountW'(Depth);

  a_held_bound :
  assert property (disable iff (!rst_ni) held_q <= Full);

  a_no_credit_overflow :
  assert property (disable iff (!rst_ni) enable_i && credit_i && !valid_o |-> held_q < Full);
`endif

endmodule
