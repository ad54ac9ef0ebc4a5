// Round-robin arbiter whose pointer moves past the winner on advance_i.
module gl_rr_arb #(
  parameter int unsigned N = 2,
  localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic [     N-1:0] req_i,
  // A single requester has no pointer to move and leaves advance_i unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic              advance_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [     N-1:0] gnt_o,
  output logic [IndexW-1:0] gnt_index_o
);

  // STATE
  logic [N-1:0] mask_q;  // requesters at or after the pointer
  logic [N-1:0] mask_d;

  logic [N-1:0] req_masked;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_plain;

  // TWO PRIORITY PICKS
  assign req_masked = req_i & mask_q;
  assign gnt_masked = req_masked & (~req_masked + 1'b1);
  assign gnt_plain  = req_i & (~req_i + 1'b1);
  assign gnt_o      = (req_masked != '0) ? gnt_masked : gnt_plain;

  // ONE-HOT TO INDEX
  always_comb begin
    gnt_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) gnt_index_o = gnt_index_o | IndexW'(i);
    end
  end

  // POINTER
  // The mask keeps every requester above the winner, so the winner itself
  // becomes the lowest priority for the next pick.
  if (N > 1) begin : g_mask
    always_comb begin
      mask_d = mask_q;
      if (advance_i && gnt_o != '0) begin
        mask_d = ~({gnt_o[N-2:0], 1'b0} - 1'b1);
      end
    end
  end else begin : g_single
    assign mask_d = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= (mask_d == '0) ? '1 : mask_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_onehot :
  assert property (disable iff (!rst_ni) $onehot0(gnt_o));

  a_subset :
  assert property (disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  a_work_conserving :
  assert property (disable iff (!rst_ni) (req_i != '0) == (gnt_o != '0));

  a_advance_granted :
  assert property (disable iff (!rst_ni) advance_i |-> gnt_o != '0);

  a_mask_nonzero :
  assert property (disable iff (!rst_ni) mask_q != '0);
`endif

endmodule
