// Fixed-priority arbiter, request 0 wins.
module gl_prio_arb #(
  parameter int unsigned N = 2
) (
  input  logic [N-1:0] req_i,
  output logic [N-1:0] gnt_o
);

  // LOWEST SET BIT
  assign gnt_o = req_i & (~req_i + 1'b1);

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_onehot : assert final ($onehot0(gnt_o));
    a_subset : assert final ((gnt_o & ~req_i) == '0);
    a_grant : assert final ((req_i == '0) == (gnt_o == '0));
    a_first : assert final (gnt_o == '0 || ((gnt_o - 1'b1) & req_i) == '0);
  end
`endif

endmodule
