// Flush-all walker: stops the core channels, drains the cache and walks every way through the state pipe.
module gl_amo_flush
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes
) (
  input logic clk_i,
  input logic rst_ni,

  // REGISTERS
  input  logic flush_start_i,
  output logic flush_busy_o,

  // CHANNEL STOPS
  output logic stop_o,  // registered, high from the cycle after the start

  // DRAIN
  input logic                st_empty_i,
  input logic [NumPipes-1:0] ld_idle_i,
  input logic                mshr_busy_i,
  input logic                amo_idle_i,
  input logic                vb_busy_i,

  // STATE PIPE
  output logic             op_valid_o,
  output gl_amo_op_t       op_o,
  input  logic             op_stop_i,
  input  logic             res_valid_i,
  input  gl_amo_res_kind_e res_kind_i
);

  localparam int unsigned NumSteps = Cfg.NumWays * NumSets;
  localparam int unsigned StepW = $clog2(NumSteps) + 1;
  localparam int unsigned WaySelW = $clog2(Cfg.NumWays);
  localparam logic [StepW-1:0] LastStep = StepW'(NumSteps);
  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] RetryWait = 3'd3;  // back-off cycles after AmoResRetry
  localparam logic [CountW-1:0] SettleWait = 3'd1;  // cycles for the stops to reach the pipes

  typedef enum logic [2:0] {
    FlushIdle   = 3'd0,
    FlushSettle = 3'd1,  // stops registered, requests taken before them still arriving
    FlushDrain  = 3'd2,
    FlushWalk   = 3'd3,
    FlushVictim = 3'd4   // walk done, dirty lines still in the victim buffer
  } flush_state_e;

  flush_state_e              state_q;
  flush_state_e              state_d;
  logic         [CountW-1:0] wait_q;
  logic         [CountW-1:0] wait_d;

  // WALK POSITIONS
  // A step is {way, set}, so consecutive steps fall on different sets and
  // never replay on each other in T1. Results come back in step order, so the
  // oldest step without a result is the one a retry names.
  logic         [ StepW-1:0] send_step_q;  // step offered, or next to offer
  logic         [ StepW-1:0] send_step_d;
  logic         [ StepW-1:0] res_step_q;  // oldest step without a counted result
  logic         [ StepW-1:0] res_step_d;
  logic         [CountW-1:0] open_q;  // steps sent, result not yet back
  logic         [CountW-1:0] open_d;
  logic                      rewind_q;  // results of steps after a retried one are dropped
  logic                      rewind_d;
  logic                      valid_q;
  logic                      valid_d;

  logic                      fire;
  logic                      counted;
  logic                      retried;
  logic                      drained;
  logic                      rewind_end;

  assign fire       = valid_q & ~op_stop_i;
  assign counted    = res_valid_i & ~rewind_q;
  assign retried    = counted & (res_kind_i == AmoResRetry);
  assign drained    = st_empty_i & (&ld_idle_i) & ~mshr_busy_i & amo_idle_i;
  assign rewind_end = rewind_q & ~valid_q & (open_q == CountW'(res_valid_i));

  always_comb begin
    state_d     = state_q;
    wait_d      = (wait_q != '0) ? wait_q - 1'b1 : '0;
    send_step_d = send_step_q + StepW'(fire);
    res_step_d  = res_step_q;
    open_d      = open_q + CountW'(fire) - CountW'(res_valid_i);
    rewind_d    = rewind_q;

    if (counted && !retried) res_step_d = res_step_q + 1'b1;
    if (retried) rewind_d = 1'b1;
    if (rewind_end) begin
      rewind_d    = 1'b0;
      send_step_d = res_step_q;
      wait_d      = RetryWait;
    end

    case (state_q)
      FlushIdle: begin
        if (flush_start_i) begin
          state_d = FlushSettle;
          wait_d  = SettleWait;
        end
      end
      FlushSettle: begin
        if (wait_q == '0) state_d = FlushDrain;
      end
      FlushDrain: begin
        if (drained) begin
          state_d     = FlushWalk;
          send_step_d = '0;
          res_step_d  = '0;
        end
      end
      FlushWalk: begin
        if (res_step_d == LastStep) state_d = FlushVictim;
      end
      FlushVictim: begin
        if (!vb_busy_i) state_d = FlushIdle;
      end
      default: state_d = FlushIdle;
    endcase

    // An offered step stays up until it transfers, even after a retry. The
    // state pipe holds one atomic unit op at a time, so the next step waits
    // for the result of the last one.
    valid_d = (valid_q & ~fire) |
        (state_d == FlushWalk && !rewind_d && wait_d == '0 && send_step_d != LastStep &&
         open_d == '0 && !(state_q == FlushWalk && res_step_d == LastStep));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FlushIdle;
      wait_q      <= '0;
      send_step_q <= '0;
      res_step_q  <= '0;
      open_q      <= '0;
      rewind_q    <= 1'b0;
      valid_q     <= 1'b0;
    end else begin
      state_q     <= state_d;
      wait_q      <= wait_d;
      send_step_q <= send_step_d;
      res_step_q  <= res_step_d;
      open_q      <= open_d;
      rewind_q    <= rewind_d;
      valid_q     <= valid_d;
    end
  end

  // OUTPUTS
  always_comb begin
    op_o      = '0;
    op_o.kind = AmoOpWalk;
    op_o.line = LineW'(send_step_q[SetW-1:0]);
    op_o.way  = WayW'(send_step_q[SetW+:WaySelW]);
  end

  assign op_valid_o   = valid_q;
  assign flush_busy_o = state_q != FlushIdle;
  assign stop_o       = state_q != FlushIdle;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_op_persist :
  assert property (disable iff (!rst_ni) op_valid_o && op_stop_i |=> op_valid_o && $stable(op_o));

  a_op_in_walk :
  assert property (disable iff (!rst_ni) op_valid_o |-> state_q == FlushWalk);

  a_res_has_op :
  assert property (disable iff (!rst_ni) res_valid_i |-> open_q != '0);

  a_open_bound :
  assert property (disable iff (!rst_ni) open_q < 3'd6);

  a_walk_result :
  assert property (disable iff (!rst_ni) counted |-> res_kind_i inside {AmoResDone, AmoResRetry});

  a_step_order :
  assert property (disable iff (!rst_ni) res_step_q <= send_step_q);

  a_walk_drained :
  assert property (disable iff (!rst_ni) fire |-> st_empty_i && (&ld_idle_i) && amo_idle_i);

  a_start_idle :
  assert property (disable iff (!rst_ni) flush_start_i |-> state_q == FlushIdle);

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown({op_valid_o, flush_busy_o, stop_o}));
`endif

endmodule
