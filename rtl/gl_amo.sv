// Atomic unit: LR/SC reservation, AMOs at the cache, CBOs and flush-all, one atomic at a time.
module gl_amo
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type amo_req_t = gl_amo_req_t,
  parameter type amo_rsp_t = gl_amo_rsp_t,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned LrHoldW = 5
) (
  input logic clk_i,
  input logic rst_ni,

  // ATOMIC CHANNEL
  input  logic     amo_req_valid_i,
  input  amo_req_t amo_req_i,
  output logic     amo_req_stop_o,
  output logic     amo_rsp_valid_o,
  output amo_rsp_t amo_rsp_o,
  input  logic     amo_rsp_stop_i,

  // REGISTERS
  input  logic [LrHoldW-1:0] lr_hold_i,
  input  logic               flush_start_i,
  output logic               flush_busy_o,

  // CHANNEL HOLDS AND DRAIN
  output logic                st_hold_o,
  input  logic                st_empty_i,
  output logic                ld_hold_o,
  input  logic [NumPipes-1:0] ld_idle_i,
  input  logic                mshr_busy_i,
  input  logic                vb_busy_i,

  // STATE PIPE
  output logic                    op_valid_o,
  output gl_amo_op_t              op_o,
  input  logic                    op_stop_i,
  input  logic                    res_valid_i,
  input  gl_amo_res_t             res_i,
  input  logic                    wb_done_i,
  input  logic                    dat_held_i,     // the state pipe's DAT out buffer holds a flit
  input  logic                    dat_push_i,     // a DAT out flit enters the fabric port
  input  logic                    dat_sent_i,     // a DAT out flit leaves on the link
  input  logic                    touch_valid_i,
  input  logic        [LineW-1:0] touch_line_i,
  // Admission is the state pipe's, so only the assertions look at the wait.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                    snp_wait_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // MSHR WAKES
  input logic wake_i,
  input logic wake_err_i,

  // LINE LOCKS
  output logic [NumAmoLocks-1:0]            lock_valid_o,
  output logic [NumAmoLocks-1:0][LineW-1:0] lock_line_o,
  output logic [NumAmoLocks-1:0][ WayW-1:0] lock_way_o,

  // DATA ARRAY
  output logic                     bank_req_o,
  output logic         [BankW-1:0] bank_o,
  output gl_bank_req_t             bank_access_o,
  input  logic                     bank_gnt_i,
  input  logic         [WordW-1:0] bank_rdata_i
);

  localparam int unsigned LockRmw = 0;
  localparam int unsigned LockHold = 1;
  localparam int unsigned CountW = 2;
  localparam logic [CountW-1:0] RetryWait = 2'd3;  // back-off cycles after AmoResRetry
  localparam logic [WordW-1:0] ScFailed = 64'd1;

  typedef enum logic [3:0] {
    AmoIdle      = 4'd0,
    AmoDrain     = 4'd1,   // store buffer held, waiting for it to empty
    AmoSend      = 4'd2,   // op offered to the state pipe
    AmoResult    = 4'd3,
    AmoBackoff   = 4'd4,   // after AmoResRetry
    AmoWake      = 4'd5,   // target of an MSHR
    AmoWriteback = 4'd6,   // CBO writeback queued
    AmoRead      = 4'd7,   // line locked, bank read requested
    AmoData      = 4'd8,   // bank word returns
    AmoAlu       = 4'd9,
    AmoWrite     = 4'd10,  // bank write requested
    AmoRespond   = 4'd11,  // response register full
    AmoDatOut    = 4'd12   // CBO WbData on its way to the link
  } amo_state_e;

  amo_state_e              state_q;
  amo_state_e              state_d;
  logic       [CountW-1:0] wait_q;
  logic       [CountW-1:0] wait_d;

  // REQUEST REGISTER
  amo_req_t                req_q;
  logic       [ LineW-1:0] req_line;
  logic                    req_fire;
  logic                    flush_stop;

  assign req_line = req_q.pa[PaW-1:OffW];
  assign req_fire = amo_req_valid_i & ~amo_req_stop_o;

  always_ff @(posedge clk_i) begin
    if (req_fire) req_q <= amo_req_i;
  end

  // REQUEST DECODE
  logic             new_cbo;
  logic             new_known;
  logic             new_aligned;
  logic [LineW-1:0] new_line;

  assign new_cbo = amo_req_i.op inside {AmoCboClean, AmoCboInval, AmoCboFlush};
  assign new_known = amo_req_i.op <= AmoCboFlush;
  assign new_aligned = new_cbo || (amo_req_i.dword ? amo_req_i.pa[2:0] == 3'd0 :
                                                     amo_req_i.pa[1:0] == 2'd0);
  assign new_line = amo_req_i.pa[PaW-1:OffW];

  logic req_lr;
  logic req_sc;
  logic req_cbo;
  logic req_aligned;
  logic req_refused;  // op 14 or 15, or misaligned
  logic sc_direct;  // an SC of a whole word writes without reading

  assign req_lr      = req_q.op == AmoLr;
  assign req_sc      = req_q.op == AmoSc;
  assign req_cbo     = req_q.op inside {AmoCboClean, AmoCboInval, AmoCboFlush};
  assign req_aligned = req_q.dword ? req_q.pa[2:0] == 3'd0 : req_q.pa[1:0] == 2'd0;
  assign req_refused = req_q.op > AmoCboFlush || !req_cbo && !req_aligned;
  assign sc_direct   = req_sc & req_q.dword;

  // RESERVATION AND HOLD WINDOW
  // The reservation names one line and the way its LR was granted in. The
  // hold window counts down from LR_HOLD and closes with the reservation.
  logic               res_valid_q;
  logic [  LineW-1:0] res_line_q;
  logic [   WayW-1:0] res_way_q;
  logic [LrHoldW-1:0] hold_count_q;
  logic               res_touched;
  logic               res_clear;
  logic               res_set;
  logic               new_reserved;
  logic               req_reserved;
  logic               hold_open;

  assign res_touched  = touch_valid_i & (touch_line_i == res_line_q);
  assign new_reserved = res_valid_q & ~res_touched & (res_line_q == new_line);
  assign req_reserved = res_valid_q & ~res_touched & (res_line_q == req_line);
  assign hold_open    = hold_count_q != '0;

  // MAIN SEQUENCE
  logic                   op_valid_q;
  logic                   op_valid_d;
  gl_amo_op_t             op_q;
  gl_amo_op_t             op_d;
  logic                   rsp_load;
  amo_rsp_t               rsp_d;
  logic                   lock_q;
  logic                   lock_d;
  logic                   amo_res;
  logic                   alu_load;
  logic                   alu_run;
  logic       [WordW-1:0] alu_old;
  logic       [WordW-1:0] alu_wdata;

  // The install of the line an op waits on may grant it in place of the wake.
  assign amo_res = res_valid_i & (state_q == AmoResult | state_q == AmoWake & res_i.install);

  // DAT OUT TRACKING
  // The writeback of a CBO ends when its WbData has left on the link. At the
  // done pulse the last beat is in the state pipe's DAT out buffer or in the
  // fabric port, so the flits then held there, counted from above, have to
  // leave first. A CBO that finds nothing to write back waits the same way,
  // because its line may have just left the victim buffer. The count may include later flits, which only makes the
  // answer wait for them, and an empty path ends the wait in any case.
  localparam int unsigned DatW = 3;
  localparam logic [DatW-1:0] HeldMax = 3'd2;  // two-entry buffer in the state pipe

  logic [DatW-1:0] dat_level_q;  // flits inside the fabric port
  logic [DatW-1:0] dat_ahead_q;  // flits to leave before the CBO answers
  logic [DatW-1:0] dat_ahead_d;
  logic            dat_path_empty;

  assign dat_path_empty = dat_level_q == '0 && !dat_held_i;

  always_comb begin
    dat_ahead_d = dat_ahead_q - DatW'(dat_sent_i && dat_ahead_q != '0);
    if ((state_q == AmoWriteback && wb_done_i) || (amo_res && res_i.kind == AmoResDone))
      dat_ahead_d = dat_level_q + (dat_held_i ? HeldMax : '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_level_q <= '0;
      dat_ahead_q <= '0;
    end else begin
      dat_level_q <= dat_level_q + DatW'(dat_push_i) - DatW'(dat_sent_i);
      dat_ahead_q <= dat_ahead_d;
    end
  end

  // Each state names at most one of these, and the block after the case
  // carries it out. An issue fails an SC whose reservation went while it
  // waited, instead of sending it.
  logic             do_issue;
  logic             do_grant;
  logic             do_respond;
  logic [WordW-1:0] rsp_data;
  logic             rsp_error;

  always_comb begin
    state_d    = state_q;
    wait_d     = (wait_q != '0) ? wait_q - 1'b1 : '0;
    op_valid_d = op_valid_q & op_stop_i;
    op_d       = op_q;
    lock_d     = lock_q;
    res_clear  = res_touched | flush_start_i;
    res_set    = 1'b0;
    do_issue   = 1'b0;
    do_grant   = 1'b0;
    do_respond = 1'b0;
    rsp_data   = '0;
    rsp_error  = 1'b0;
    alu_load   = 1'b0;
    alu_run    = 1'b0;

    // A refused atomic and an SC without its reservation wait in AmoDrain
    // too, because every response is ordered after the stores before it.
    case (state_q)
      AmoIdle: begin
        if (req_fire) begin
          state_d = AmoDrain;
          if (new_known && new_aligned) begin
            if (amo_req_i.op == AmoLr || (amo_req_i.op == AmoSc && !new_reserved)
                || (new_cbo && new_reserved))
              res_clear = 1'b1;
          end
        end
      end

      AmoDrain: begin
        do_respond = st_empty_i & req_refused;
        rsp_error  = req_refused;
        do_issue   = st_empty_i & ~req_refused;
      end

      AmoSend: begin
        if (!op_stop_i) state_d = AmoResult;
      end

      AmoResult: begin
        if (res_valid_i) begin
          case (res_i.kind)
            AmoResGrant: begin
              do_grant = 1'b1;
            end
            AmoResWait: begin
              state_d    = AmoWake;
              do_respond = wake_err_i;
              rsp_error  = 1'b1;
              do_issue   = wake_i & ~wake_err_i;
            end
            AmoResRetry: begin
              state_d = AmoBackoff;
              wait_d  = RetryWait;
            end
            AmoResDone: begin
              if (req_cbo) begin
                state_d = AmoDatOut;
              end else begin
                do_respond = 1'b1;
                rsp_error  = 1'b1;
              end
            end
            AmoResWb: begin
              state_d = AmoWriteback;
            end
            default: begin
              do_respond = 1'b1;
              rsp_data   = ScFailed;
              rsp_error  = !req_sc;
              res_clear  = 1'b1;
            end
          endcase
        end
      end

      AmoBackoff: begin
        do_issue = wait_q == '0;
      end

      AmoWake: begin
        if (amo_res) begin
          do_grant = 1'b1;
        end else begin
          do_respond = wake_err_i;
          rsp_error  = 1'b1;
          do_issue   = wake_i & ~wake_err_i;
        end
      end

      AmoWriteback: begin
        if (wb_done_i) state_d = AmoDatOut;
      end

      AmoDatOut: begin
        do_respond = dat_ahead_q == '0 || dat_path_empty;
      end

      // An LR is answered from the read alone, so its lock ends when the
      // read is granted and the word is safe in the RAM's output register.
      AmoRead: begin
        if (bank_gnt_i) begin
          state_d = AmoData;
          if (req_lr) lock_d = 1'b0;
        end
      end

      AmoData: begin
        alu_load = 1'b1;
        state_d  = AmoAlu;
      end

      AmoAlu: begin
        alu_run    = 1'b1;
        do_respond = req_lr;
        rsp_data   = alu_old;
        if (!req_lr) state_d = AmoWrite;
      end

      AmoWrite: begin
        if (bank_gnt_i) begin
          lock_d     = 1'b0;
          do_respond = 1'b1;
          rsp_data   = req_sc ? '0 : alu_old;
        end
      end

      AmoRespond: begin
        if (!amo_rsp_stop_i) state_d = AmoIdle;
      end

      default: state_d = AmoIdle;
    endcase

    // GRANT
    if (do_grant) begin
      if (req_sc && !req_reserved) begin
        do_respond = 1'b1;
        rsp_data   = ScFailed;
      end else begin
        lock_d  = 1'b1;
        state_d = sc_direct ? AmoWrite : AmoRead;
        res_set = req_lr;
      end
      if (req_sc) res_clear = 1'b1;
    end

    // ISSUE
    if (do_issue) begin
      if (req_sc && !req_reserved) begin
        do_respond = 1'b1;
        rsp_data   = ScFailed;
        rsp_error  = 1'b0;
        res_clear  = 1'b1;
      end else begin
        state_d    = AmoSend;
        op_valid_d = 1'b1;
        op_d       = '0;
        op_d.line  = req_line;
        op_d.write = !req_lr && !req_cbo;
        op_d.sc    = req_sc && hold_open;
        if (req_q.op == AmoCboClean) op_d.kind = AmoOpClean;
        else if (req_cbo) op_d.kind = AmoOpFlush;
        else op_d.kind = AmoOpUnique;
      end
    end

    // RESPONSE
    if (do_respond) begin
      state_d = AmoRespond;
      if (req_sc && rsp_error && !req_refused) res_clear = 1'b1;
    end

    // A flush start clears the reservation, so no window opens across it.
    if (flush_start_i) res_set = 1'b0;
  end

  always_comb begin
    rsp_d        = '0;
    rsp_d.id     = req_q.id;
    rsp_d.data   = rsp_error ? '0 : rsp_data;
    rsp_d.status = rsp_error ? LdError : LdOk;
  end

  assign rsp_load = do_respond;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= AmoIdle;
      wait_q     <= '0;
      op_valid_q <= 1'b0;
      op_q       <= '0;
      lock_q     <= 1'b0;
    end else begin
      state_q    <= state_d;
      wait_q     <= wait_d;
      op_valid_q <= op_valid_d;
      op_q       <= op_d;
      lock_q     <= lock_d;
    end
  end

  // RESERVATION REGISTERS
  logic [LrHoldW-1:0] hold_count_d;

  always_comb begin
    hold_count_d = hold_open ? hold_count_q - 1'b1 : '0;
    if (res_clear) hold_count_d = '0;
    if (res_set) hold_count_d = lr_hold_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q  <= 1'b0;
      res_line_q   <= '0;
      res_way_q    <= '0;
      hold_count_q <= '0;
    end else begin
      hold_count_q <= hold_count_d;
      if (res_set) begin
        res_valid_q <= 1'b1;
        res_line_q  <= req_line;
        res_way_q   <= res_i.way;
      end else if (res_clear) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  // GRANTED WAY
  logic [WayW-1:0] way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_q <= '0;
    end else if (amo_res && res_i.kind == AmoResGrant) begin
      way_q <= res_i.way;
    end
  end

  // LINE LOCKS
  always_comb begin
    lock_valid_o           = '0;
    lock_line_o            = '0;
    lock_way_o             = '0;
    lock_valid_o[LockRmw]  = lock_q;
    lock_line_o[LockRmw]   = req_line;
    lock_way_o[LockRmw]    = way_q;
    lock_valid_o[LockHold] = hold_open;
    lock_line_o[LockHold]  = res_line_q;
    lock_way_o[LockHold]   = res_way_q;
  end

  // READ-MODIFY-WRITE
  gl_amo_alu u_alu (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .op_i     (req_q.op),
    .dword_i  (req_q.dword),
    .upper_i  (req_q.pa[2]),
    .operand_i(req_q.data),
    .load_i   (alu_load),
    .rdata_i  (bank_rdata_i),
    .alu_i    (alu_run),
    .old_o    (alu_old),
    .wdata_o  (alu_wdata)
  );

  always_comb begin
    bank_access_o       = '0;
    bank_access_o.write = state_q == AmoWrite;
    bank_access_o.row   = {req_q.pa[OffW+:SetW], way_q};
    bank_access_o.wdata = sc_direct ? req_q.data : alu_wdata;
  end

  assign bank_req_o = state_q inside {AmoRead, AmoWrite};
  assign bank_o     = req_q.pa[OffW-1:3];

  // FLUSH-ALL
  logic       walk_valid;
  gl_amo_op_t walk_op;
  logic       amo_idle;

  assign amo_idle = state_q inside {AmoIdle, AmoRespond};

  gl_amo_flush #(
    .Cfg(Cfg)
  ) u_flush (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_start_i(flush_start_i),
    .flush_busy_o (flush_busy_o),
    .stop_o       (flush_stop),
    .st_empty_i   (st_empty_i),
    .ld_idle_i    (ld_idle_i),
    .mshr_busy_i  (mshr_busy_i),
    .amo_idle_i   (amo_idle),
    .vb_busy_i    (vb_busy_i),
    .op_valid_o   (walk_valid),
    .op_o         (walk_op),
    .op_stop_i    (op_stop_i),
    .res_valid_i  (res_valid_i & ~amo_res),
    .res_kind_i   (res_i.kind)
  );

  assign op_valid_o = op_valid_q | walk_valid;
  assign op_o       = walk_valid ? walk_op : op_q;

  // CHANNEL HOLDS
  // The store buffer is held from the cycle after an atomic's request
  // transfers until its response is loaded. A flush holds every channel from
  // the cycle after its start pulse, and the load pipes register it once more.
  logic st_hold_q;
  logic ld_hold_q;
  logic req_stop_q;
  logic flush_hold;

  assign flush_hold = flush_start_i | flush_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_hold_q  <= 1'b0;
      ld_hold_q  <= 1'b0;
      req_stop_q <= 1'b0;
    end else begin
      st_hold_q  <= !(state_d inside {AmoIdle, AmoRespond}) || flush_hold;
      ld_hold_q  <= flush_hold;
      req_stop_q <= state_d != AmoIdle || flush_hold;
    end
  end

  assign st_hold_o      = st_hold_q;
  assign ld_hold_o      = ld_hold_q;
  assign amo_req_stop_o = req_stop_q | ~rst_ni;

  // RESPONSE REGISTER
  logic     rsp_valid_q;
  amo_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= state_d == AmoRespond;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) rsp_q <= rsp_d;
  end

  assign amo_rsp_valid_o = rsp_valid_q;
  assign amo_rsp_o       = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  localparam logic [LrHoldW-1:0] LrHoldMax = 5'd16;

  logic       rsp_fire;
  logic       op_fire;
  logic [1:0] open_q;  // atomics taken and not yet answered
  logic [4:0] hold_age_q;  // cycles the hold window has been shown
  logic [4:0] hold_len_q;

  assign rsp_fire = amo_rsp_valid_o & ~amo_rsp_stop_i;
  assign op_fire  = op_valid_o & ~op_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      hold_age_q <= '0;
      hold_len_q <= '0;
    end else begin
      open_q     <= open_q + 2'(req_fire) - 2'(rsp_fire);
      hold_age_q <= res_set ? 5'd1 : hold_open ? hold_age_q + 1'b1 : '0;
      if (res_set) hold_len_q <= lr_hold_i;
    end
  end

  a_stop_in_reset :
  assert property (!rst_ni |-> amo_req_stop_o);

  a_req_persist :
  assert property (disable iff (!rst_ni)
    amo_req_valid_i && amo_req_stop_o |=> amo_req_valid_i && $stable(
      amo_req_i
  ));

  a_rsp_persist :
  assert property (disable iff (!rst_ni)
    amo_rsp_valid_o && amo_rsp_stop_i |=> amo_rsp_valid_o && $stable(
      amo_rsp_o
  ));

  a_one_open :
  assert property (disable iff (!rst_ni) open_q <= 2'd1);

  // A response is loaded only after the store buffer has been seen empty in
  // a cycle after the request's own.
  logic st_seen_empty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) st_seen_empty_q <= 1'b0;
    else st_seen_empty_q <= !req_fire && (st_seen_empty_q || st_empty_i);
  end

  a_rsp_after_stores :
  assert property (disable iff (!rst_ni) rsp_load |-> !req_fire && (st_seen_empty_q || st_empty_i));

  a_rsp_has_req :
  assert property (disable iff (!rst_ni) amo_rsp_valid_o |-> open_q == 2'd1);

  a_op_persist :
  assert property (disable iff (!rst_ni) op_valid_o && op_stop_i |=> op_valid_o && $stable(op_o));

  a_one_op_source :
  assert property (disable iff (!rst_ni) !(op_valid_q && walk_valid));

  a_op_store_empty :
  assert property (disable iff (!rst_ni) op_fire |-> st_empty_i && st_hold_o);

  a_op_snoop_wait :
  assert property (disable iff (!rst_ni) op_fire && snp_wait_i |-> op_o.sc);

  a_lock_granted :
  assert property (disable iff (!rst_ni)
    lock_valid_o[LockRmw] |-> state_q inside {AmoRead, AmoData, AmoAlu, AmoWrite});

  a_hold_bound :
  assert property (disable iff (!rst_ni)
    hold_open |-> hold_age_q <= hold_len_q && hold_len_q <= LrHoldMax);

  // The locked access is never refused at the banks, so the lock shows for at
  // most the read, the two compute cycles and the write (chapter "State pipe",
  // section "Line locks").
  localparam logic [2:0] AmoLockShown = 3'd4;

  logic [2:0] lock_age_q;  // cycles the read-modify-write lock has been shown

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lock_age_q <= '0;
    else lock_age_q <= lock_q ? lock_age_q + 1'b1 : '0;
  end

  a_lock_bound :
  assert property (disable iff (!rst_ni) lock_q |-> lock_age_q < AmoLockShown);

  a_bank_granted :
  assert property (disable iff (!rst_ni) bank_req_o |-> bank_gnt_i);

  a_hold_reserved :
  assert property (disable iff (!rst_ni) hold_open |-> res_valid_q);

  a_bank_locked :
  assert property (disable iff (!rst_ni) bank_req_o |-> lock_valid_o[LockRmw]);

  a_sc_direct_write :
  assert property (disable iff (!rst_ni) state_q == AmoRead |-> !sc_direct);

  a_unique_result :
  assert property (disable iff (!rst_ni)
    amo_res && !req_cbo |-> res_i.kind inside {AmoResGrant, AmoResWait, AmoResRetry, AmoResFail});

  a_cbo_result :
  assert property (disable iff (!rst_ni)
    amo_res && req_cbo |-> res_i.kind inside {AmoResRetry, AmoResDone, AmoResWb});

  a_fail_is_sc :
  assert property (disable iff (!rst_ni) amo_res && res_i.kind == AmoResFail |-> req_sc);

  // an install grant locks the line from the next cycle, unless the SC has lost its reservation
  a_install_grant_locks :
  assert property (disable iff (!rst_ni)
    res_valid_i && res_i.install && !(req_sc && !req_reserved) |=> lock_valid_o[LockRmw]);

  // an install grant comes only to an LR, SC or AMO that waits on its miss
  a_install_grant_waiting :
  assert property (disable iff (!rst_ni)
    res_valid_i && res_i.install |-> state_q == AmoWake && !req_cbo && res_i.kind == AmoResGrant
                                     && !wake_i && !wake_err_i);

  a_dat_level :
  assert property (disable iff (!rst_ni) dat_level_q <= 3'd3);

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown(
      {amo_req_stop_o, amo_rsp_valid_o, op_valid_o, lock_valid_o, bank_req_o, st_hold_o, ld_hold_o}
  ));
`endif

endmodule
