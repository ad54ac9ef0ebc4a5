// Equivalence miter of the flush walker and a mutated copy, with shared free inputs.
module gl_formal_flush_equiv
  import gl_pkg::*;
#(
  parameter int unsigned StimW = 16
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam gl_cfg_t Cfg = GlCfgSmall;
  localparam int unsigned NumPipes = Cfg.NumLdPipes;

  // INPUTS
  // Every input is free in every cycle, so the two copies are compared under
  // any behaviour of the drain, the state pipe and the register file.
  logic                            flush_start;
  logic                            st_empty;
  logic             [NumPipes-1:0] ld_idle;
  logic                            mshr_busy;
  logic                            amo_idle;
  logic                            vb_busy;
  logic                            op_stop;
  logic                            res_valid;
  gl_amo_res_kind_e                res_kind;

  assign flush_start = stim_i[0];
  assign st_empty    = stim_i[1];
  assign ld_idle     = stim_i[2+:NumPipes];
  assign mshr_busy   = stim_i[2+NumPipes];
  assign amo_idle    = stim_i[3+NumPipes];
  assign vb_busy     = stim_i[4+NumPipes];
  assign op_stop     = stim_i[5+NumPipes];
  assign res_valid   = stim_i[6+NumPipes];
  assign res_kind    = gl_amo_res_kind_e'(stim_i[7+NumPipes+:$bits(gl_amo_res_kind_e)]);

  // ORIGINAL AND MUTANT
  logic       gold_busy;
  logic       gold_stop;
  logic       gold_valid;
  gl_amo_op_t gold_op;
  logic       gate_busy;
  logic       gate_stop;
  logic       gate_valid;
  gl_amo_op_t gate_op;

  gl_amo_flush #(
    .Cfg(Cfg)
  ) u_gold (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_start_i(flush_start),
    .flush_busy_o (gold_busy),
    .stop_o       (gold_stop),
    .st_empty_i   (st_empty),
    .ld_idle_i    (ld_idle),
    .mshr_busy_i  (mshr_busy),
    .amo_idle_i   (amo_idle),
    .vb_busy_i    (vb_busy),
    .op_valid_o   (gold_valid),
    .op_o         (gold_op),
    .op_stop_i    (op_stop),
    .res_valid_i  (res_valid),
    .res_kind_i   (res_kind)
  );

  gl_amo_flush_mutant #(
    .Cfg(Cfg)
  ) u_gate (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_start_i(flush_start),
    .flush_busy_o (gate_busy),
    .stop_o       (gate_stop),
    .st_empty_i   (st_empty),
    .ld_idle_i    (ld_idle),
    .mshr_busy_i  (mshr_busy),
    .amo_idle_i   (amo_idle),
    .vb_busy_i    (vb_busy),
    .op_valid_o   (gate_valid),
    .op_o         (gate_op),
    .op_stop_i    (op_stop),
    .res_valid_i  (res_valid),
    .res_kind_i   (res_kind)
  );

  // PROPERTIES
  // Both are compared in every cycle after the first reset, reset cycles
  // included. The walk op is compared only while it is offered, because the atomic
  // unit's op mux passes it on only then (op_o is walk_op under walk_valid).
  logic same_control;
  logic same_op;

  assign same_control = gold_busy == gate_busy && gold_stop == gate_stop &&
      gold_valid == gate_valid;
  assign same_op = !gold_valid || gold_op == gate_op;

  // HELPER INVARIANTS
  // Every register but send_step_q is equal in both copies, and send_step_q
  // is equal from the start of a walk until the next reset. Both are
  // asserted, and they let induction start only from states that agree.
  localparam logic [2:0] FlushWalk = 3'd3;
  localparam logic [2:0] FlushVictim = 3'd4;

  logic same_state;
  logic same_step;

  assign same_state = u_gold.state_q == u_gate.state_q && u_gold.wait_q == u_gate.wait_q &&
      u_gold.res_step_q == u_gate.res_step_q && u_gold.open_q == u_gate.open_q &&
      u_gold.rewind_q == u_gate.rewind_q && u_gold.valid_q == u_gate.valid_q;
  assign same_step = !(3'(u_gold.state_q) inside {FlushWalk, FlushVictim} || u_gold.valid_q) ||
      u_gold.send_step_q == u_gate.send_step_q;

`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_same_control :
  assert property (@(posedge clk_i) same_control);

  a_same_op :
  assert property (@(posedge clk_i) same_op);

  a_same_state :
  assert property (@(posedge clk_i) same_state);

  a_same_step :
  assert property (@(posedge clk_i) same_step);
`endif

endmodule
