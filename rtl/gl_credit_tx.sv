// Sending end of a credit link with a registered flit.
module gl_credit_tx #(
  parameter type T = logic,
  parameter int unsigned MaxCredits = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  input  logic valid_i,
  input  T     data_i,
  output logic stop_o,

  output logic valid_o,
  output T     flit_o,
  input  logic credit_i
);

  localparam int unsigned CreditW = $clog2(MaxCredits + 1);

  // STATE
  logic [CreditW-1:0] credit_q;
  logic               valid_q;
  T                   flit_q;

  logic               send;

  assign stop_o = ~enable_i | (credit_q == '0);
  assign send   = valid_i & ~stop_o;

  // CREDIT COUNTER
  // Credits that arrive while the link is down belong to the old link and
  // are dropped along with the counter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      valid_q  <= 1'b0;
    end else if (!enable_i) begin
      credit_q <= '0;
      valid_q  <= 1'b0;
    end else begin
      credit_q <= credit_q + CreditW'(credit_i) - CreditW'(send);
      valid_q  <= send;
    end
  end

  if (MaxCredits < 2) begin : g_credit_check
    $error("gl_credit_tx needs MaxCredits of at least 2");
  end

  // FLIT REGISTER
  always_ff @(posedge clk_i) begin
    if (send) flit_q <= data_i;
  end

  assign valid_o = valid_q;
  assign flit_o  = flit_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [CreditW-1:0] CreditMax = CreditW'(MaxCredits);

  default clocking @(posedge clk_i);
  endclocking

  logic in_held;
  logic credit_kept;

  assign in_held     = valid_i & stop_o;
  assign credit_kept = enable_i & credit_i & ~send;

  a_send_with_credit :
  assert property (disable iff (!rst_ni) send |-> enable_i && credit_q != '0);

  a_no_overflow :
  assert property (disable iff (!rst_ni) credit_kept |-> credit_q < CreditMax);

  if (MaxCredits < 2 ** CreditW - 1) begin : g_credit_bound
    a_credit_bound :
    assert property (disable iff (!rst_ni) credit_q <= CreditMax);
  end

  a_in_persist :
  assert property (disable iff (!rst_ni) in_held |=> valid_i && $stable(data_i));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({valid_o, stop_o}));
`endif

endmodule
