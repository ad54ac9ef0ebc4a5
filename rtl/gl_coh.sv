// Coherence controller: the state pipe T0 to T2, snoops, installs and evictions.
module gl_coh
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned PlruW = NumWays - 1,
  localparam int unsigned RowW = SetW + WayW,
  localparam int unsigned NumLocks = 4  // line locks of the store and atomic units
) (
  input logic clk_i,
  input logic rst_ni,

  // SNOOPS AND FABRIC MESSAGES
  input  logic             snp_valid_i,
  input  gl_snp_flit_t     snp_i,
  output logic             snp_stop_o,
  output logic             rsp_valid_o,
  output gl_rsp_out_flit_t rsp_o,
  input  logic             rsp_stop_i,
  output logic             req_valid_o,
  output gl_req_flit_t     req_o,
  // A push is reserved against the queue count at T0, so stop is only checked
  // by an assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             req_stop_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [CohReqCountW-1:0] req_count_i,  // fabric port's Evict and writeback queue
  input  logic             wb_valid_i,
  input  gl_rsp_in_flit_t  wb_i,
  output logic             wb_stop_o,
  output logic             dat_valid_o,
  output gl_dat_out_flit_t dat_o,
  input  logic             dat_stop_i,

  // INSTALLS FROM THE MSHRS
  input  logic                      inst_valid_i,
  // The granted state is read from the fill buffer view, where snoops change it.
  /* verilator lint_off UNUSEDSIGNAL */
  input  gl_install_t               inst_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                      inst_stop_o,
  output logic                      inst_done_o,
  output gl_inst_kind_e             inst_done_kind_o,
  output logic          [MshrW-1:0] inst_done_index_o,

  // FILL BUFFER VIEW
  input  logic      [NumFb-1:0]               fb_valid_i,
  input  logic      [NumFb-1:0][   LineW-1:0] fb_line_i,
  input  gl_moesi_e [NumFb-1:0]               fb_state_i,
  input  logic      [NumFb-1:0][LineBits-1:0] fb_data_i,
  output logic                                fb_snoop_o,
  output logic      [MshrW-1:0]               fb_snoop_index_o,
  output gl_moesi_e                           fb_snoop_state_o,

  // MSHR VIEW
  input  logic [NumMshr-1:0]            mshr_valid_i,
  input  logic [NumMshr-1:0][LineW-1:0] mshr_line_i,
  input  logic [NumMshr-1:0]            mshr_upgrade_i,
  output logic                          upg_convert_o,
  output logic [  MshrW-1:0]            upg_convert_index_o,

  // VICTIM BUFFER VIEW
  output logic [NumVb-1:0]            vb_valid_o,
  output logic [NumVb-1:0][LineW-1:0] vb_line_o,
  output logic                        vb_busy_o,

  // TAG ARRAY
  output logic                              sh_rd_o,
  output logic      [   SetW-1:0]           sh_rd_set_o,
  input  logic      [NumWays-1:0][TagW-1:0] sh_rd_row_i,
  output logic                              row_wr_o,
  output logic      [   SetW-1:0]           row_wr_set_o,
  output logic      [NumWays-1:0][TagW-1:0] row_wr_row_o,
  output logic                              state_wr_o,
  output logic      [   SetW-1:0]           state_wr_set_o,
  output logic      [   WayW-1:0]           state_wr_way_o,
  output gl_moesi_e                         state_wr_state_o,
  output logic                              state_wr_owing_o,
  output logic                              utag_wr_o,
  output logic      [   SetW-1:0]           utag_wr_set_o,
  output logic      [   WayW-1:0]           utag_wr_way_o,
  output logic      [  UtagW-1:0]           utag_wr_hash_o,
  output logic                              plru_fill_o,
  output logic      [   SetW-1:0]           plru_fill_set_o,
  output logic      [   WayW-1:0]           plru_fill_way_o,
  output logic      [   SetW-1:0]           plru_set_o,
  input  logic      [  PlruW-1:0]           plru_bits_i,
  output logic      [   SetW-1:0]           coh_state_set_o,
  input  gl_moesi_e [NumWays-1:0]           coh_state_row_i,
  input  logic      [NumWays-1:0]           coh_owing_row_i,

  // DATA ARRAY LINE PORT
  output logic                           bank_req_o,
  output logic                           bank_write_o,
  output logic [    RowW-1:0]            bank_row_o,
  output logic [NumBanks-1:0][WordW-1:0] bank_wdata_o,
  input  logic                           bank_gnt_i,
  input  logic [NumBanks-1:0][WordW-1:0] bank_rdata_i,

  // LINE LOCKS
  input  logic [NumLocks-1:0]            lock_valid_i,
  input  logic [NumLocks-1:0][LineW-1:0] lock_line_i,
  input  logic [NumLocks-1:0][ WayW-1:0] lock_way_i,
  output logic                           snp_wait_o,    // no new lock or hold window may open

  // EVICTION NOTICES
  output logic                   evn_valid_o,
  output gl_evn_t                evn_o,
  input  logic                   evn_stop_i,
  output logic                   notice_mark_o,
  input  logic    [NumPipes-1:0] notice_clear_i,

  output logic err_proto_o
);

  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf;
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1;
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1;
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1;

  // Owed data slots. A snoop takes one in T0 and gives it back in T2 unless
  // its data stays behind in a way or a fill buffer line. Eight cover the
  // snoops in the pipe and in the wait slots with room to spare, so a snoop
  // stops at T0 only after eight owed lines pile up behind a stopped DAT out.
  localparam int unsigned NumOwed = 8;
  localparam int unsigned OwedW = $clog2(NumOwed);
  localparam int unsigned RspDepth = 4;
  localparam int unsigned ReqDepth = CohReqDepth;
  localparam int unsigned RspCntW = $clog2(RspDepth + 1);
  localparam int unsigned ReqCntW = CohReqCountW;

  // OPERATIONS
  typedef enum logic [2:0] {
    OpSnoop,
    OpFill,  // first pass: victim out, new tag, fill write queued
    OpFillDone,  // second pass: new state once the data has landed
    OpUpgrade,  // Comp: S or O to M
    OpOwed  // owed snoop data to a snoop data buffer line
  } op_kind_e;

  typedef struct packed {
    op_kind_e          kind;
    logic [LineW-1:0]  line;
    gl_snp_op_e        snp;
    logic [SnpIdW-1:0] snp_id;
    logic [MshrW-1:0]  index;   // fill buffer line, or MSHR of an upgrade
    logic [WayW-1:0]   way;     // owing way of a read-out
    logic              in_fb;   // owed data is in the fill buffer line
    logic [VbW-1:0]    vb;      // reserved victim buffer line
    logic [OwedW-1:0]  owed;    // reserved or read-out owed slot
    logic [SdbW-1:0]   sdb;     // reserved snoop data buffer line
  } op_t;

  // T1 decision, registered into T2
  typedef struct packed {
    logic             drop;       // fill with nothing left to install
    logic             hit;
    logic [WayW-1:0]  way;
    gl_moesi_e        old_state;
    gl_moesi_e        new_state;
    logic             data;       // SnpResp data flag
    logic             to_sdb;
    logic [SdbW-1:0]  sdb;
    logic             owe;
    logic             fb_hit;
    logic [FbW-1:0]   fb;
    logic             vb_hit;
    logic [VbW-1:0]   vb;
    logic             convert;
    logic [MshrW-1:0] mshr;
  } dec_t;

  // SNOOP TABLE
  function automatic gl_moesi_e snoop_next(gl_moesi_e state, gl_snp_op_e op);
    if (op != SnpShared || state == MoesiI) return MoesiI;
    if (state == MoesiM || state == MoesiO) return MoesiO;
    return MoesiS;
  endfunction

  function automatic logic snoop_data(gl_moesi_e state, gl_snp_op_e op);
    return op != SnpInvalid && (state == MoesiM || state == MoesiO);
  endfunction

  // STATE
  logic                                      replay_valid_q;
  op_t                                       replay_q;
  logic                                      t1_valid_q;
  op_t                                       t1_q;
  logic                                      t2_valid_q;
  // The snoop type is decided on in T1 and not needed in T2.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                                       t2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dec_t                                      t2_dec_q;
  logic             [ NumWays-1:0][TagW-1:0] t2_row_q;
  logic             [NumLocks-1:0]           slot_valid_q;
  op_t              [NumLocks-1:0]           slot_q;
  logic             [ RspCntW-1:0]           rsp_resv_q;
  logic             [ ReqCntW-1:0]           req_resv_q;

  // BUFFER AND TRACKING SIGNALS
  logic             [   NumVb-1:0]           vb_free;
  logic             [   NumVb-1:0]           vb_live;
  logic             [  NumSdb-1:0]           sdb_free;
  logic                                      fill_landed;
  logic             [   MshrW-1:0]           fill_landed_index;
  logic                                      buf_err;
  logic             [   NumFb-1:0]           pass2_req;
  logic             [   NumFb-1:0]           retry_req;
  logic             [   NumFb-1:0]           fb_filling;
  logic             [   NumFb-1:0][WayW-1:0] fb_way;
  logic             [   NumFb-1:0]           fb_owes;
  logic                                      owed_room;
  logic             [   OwedW-1:0]           owed_free_index;
  logic                                      owed_req;
  logic             [   OwedW-1:0]           owed_index;
  logic                                      owed_in_fb;
  logic             [    RowW-1:0]           owed_row;
  logic             [     FbW-1:0]           owed_fb;
  logic             [  SnpIdW-1:0]           owed_id;
  logic             [ NumOwed-1:0]           owed_busy;

  // QUEUE SIGNALS
  logic                                      rsp_push;
  gl_rsp_out_flit_t                          rsp_flit;
  logic             [ RspCntW-1:0]           rsp_count;
  logic                                      req_push;
  gl_req_flit_t                              req_flit;
  logic             [ ReqCntW-1:0]           req_count;
  // Reservations keep the RSP queue from filling, which only the assertions check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      rsp_in_stop;
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------
  // T0 ADMISSION
  // Order: replay, woken snoops, new snoops, second passes, installs from the
  // MSHRs, first passes again, owed data read-out.
  localparam int unsigned SrcReplay = 0;
  localparam int unsigned SrcWake = 1;
  localparam int unsigned SrcSnoop = 2;
  localparam int unsigned SrcPass2 = 3;
  localparam int unsigned SrcInst = 4;
  localparam int unsigned SrcRetry = 5;
  localparam int unsigned SrcOwed = 6;
  localparam int unsigned NumSrc = 7;

  // Each same-set operation costs three cycles (admission, return, second
  // admission), so a turn after every snoop would halve the snoop rate a set
  // can take. Eight passed snoops keep more than 0.29 snoops a cycle to one
  // set and still bound the wait of an install.
  localparam int unsigned InstPassLimit = 8;
  localparam int unsigned PassCntW = $clog2(InstPassLimit + 1);

  logic                t2_row_write;
  logic                bounce;
  logic                t0_open;
  logic [NumLocks-1:0] wake_req;
  logic [NumLocks-1:0] wake_gnt;
  logic [   NumFb-1:0] pass2_gnt;
  logic [   NumFb-1:0] retry_gnt;
  logic [   NumVb-1:0] vb_first;
  logic [  NumSdb-1:0] sdb_first;
  logic                rsp_room;
  logic                req_room;
  logic                fill_room;
  logic                snoop_ok;
  logic                inst_ok;
  logic                owed_ok;
  logic [  NumSrc-1:0] src_req;
  logic [  NumSrc-1:0] src_gnt;
  logic                t0_take;
  op_t                 t0_op;
  logic                pass2_waited_q;  // a second pass was refused last cycle
  logic                inst_wait;
  logic                inst_want;
  logic                inst_gnt;
  logic                inst_turn;
  logic [PassCntW-1:0] inst_passed_q;  // new snoops admitted ahead of a waiting install

  assign t2_row_write = t2_valid_q & t2_q.kind == OpFill & ~t2_dec_q.drop;
  assign bounce = t1_valid_q & t2_valid_q & t1_q.line[SetW-1:0] == t2_q.line[SetW-1:0];
  assign t0_open = ~t2_row_write & ~bounce;

  assign rsp_room = 32'(rsp_count) + 32'(rsp_resv_q) < RspDepth;
  assign req_room = 32'(req_count) + 32'(req_resv_q) < ReqDepth;
  assign fill_room = |vb_free & req_room;

  always_comb begin
    for (int unsigned l = 0; l < NumLocks; l++) begin
      wake_req[l] = 1'b0;
      if (slot_valid_q[l]) begin
        wake_req[l] = 1'b1;
        for (int unsigned k = 0; k < NumLocks; k++) begin
          if (lock_valid_i[k] && lock_line_i[k] == slot_q[l].line) wake_req[l] = 1'b0;
        end
      end
    end
    for (int unsigned o = 0; o < NumOwed; o++) begin
      owed_busy[o] = (replay_valid_q && replay_q.kind == OpOwed && replay_q.owed == OwedW'(o))
                   || (t1_valid_q && t1_q.kind == OpOwed && t1_q.owed == OwedW'(o))
                   || (t2_valid_q && t2_q.kind == OpOwed && t2_q.owed == OwedW'(o));
    end
  end

  gl_prio_arb #(
    .N(NumLocks)
  ) u_wake_arb (
    .req_i(wake_req),
    .gnt_o(wake_gnt)
  );

  gl_prio_arb #(
    .N(NumFb)
  ) u_pass2_arb (
    .req_i(pass2_req),
    .gnt_o(pass2_gnt)
  );

  gl_prio_arb #(
    .N(NumFb)
  ) u_retry_arb (
    .req_i(retry_req),
    .gnt_o(retry_gnt)
  );

  gl_prio_arb #(
    .N(NumVb)
  ) u_vb_arb (
    .req_i(vb_free),
    .gnt_o(vb_first)
  );

  gl_prio_arb #(
    .N(NumSdb)
  ) u_sdb_arb (
    .req_i(sdb_free),
    .gnt_o(sdb_first)
  );

  // A channel's stop depends on its own valid only through registered state.
  // The owed read-out skips a cycle with a snoop in T1, which may claim the
  // same snoop data buffer line.
  // New snoops stand back for one install once InstPassLimit of them went
  // ahead of it. Same-set snoops every two cycles would otherwise take every
  // open T0 cycle for good, since each same-set pair costs a return through
  // the replay register.
  assign inst_wait = |pass2_req | inst_valid_i | |retry_req;
  assign inst_want = |pass2_req | ((inst_valid_i | |retry_req) & fill_room);
  assign inst_gnt = src_gnt[SrcPass2] | src_gnt[SrcInst] | src_gnt[SrcRetry];
  assign inst_turn = 32'(inst_passed_q) == InstPassLimit;
  assign snoop_ok = t0_open & ~replay_valid_q & ~(|wake_req) & rsp_room & owed_room
                    & ~(inst_turn & inst_want);
  assign inst_ok = t0_open & ~replay_valid_q & ~(|wake_req) & ~(snp_valid_i & snoop_ok)
                   & ~(|pass2_req & pass2_waited_q) & fill_room;
  assign owed_ok = owed_req & (|sdb_free) & ~(t1_valid_q & t1_q.kind == OpSnoop);
  assign snp_stop_o = ~snoop_ok;
  assign inst_stop_o = ~inst_ok;

  always_comb begin
    src_req            = '0;
    src_req[SrcReplay] = replay_valid_q;
    src_req[SrcWake]   = |wake_req;
    src_req[SrcSnoop]  = snp_valid_i & snoop_ok;
    src_req[SrcPass2]  = |pass2_req & (pass2_waited_q | ~(inst_valid_i & inst_ok));
    src_req[SrcInst]   = inst_valid_i & inst_ok;
    src_req[SrcRetry]  = |retry_req & fill_room;
    src_req[SrcOwed]   = owed_ok;
    if (!t0_open) src_req = '0;
    if (t2_row_write && !bounce) src_req[SrcPass2] = |pass2_req;
  end

  gl_prio_arb #(
    .N(NumSrc)
  ) u_src_arb (
    .req_i(src_req),
    .gnt_o(src_gnt)
  );

  assign t0_take = |src_gnt;

  // SECOND PASS WAIT
  // A new install goes ahead of a second pass for one cycle, so the second
  // pass tends to take the row-write cycle that follows, where nothing else
  // can go. Without this the install rate is one every three cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass2_waited_q <= 1'b0;
    end else begin
      pass2_waited_q <= |pass2_req & ~src_gnt[SrcPass2];
    end
  end

  // INSTALL TURN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_passed_q <= '0;
    end else if (!inst_wait || inst_gnt) begin
      inst_passed_q <= '0;
    end else if (src_gnt[SrcSnoop] && inst_want) begin
      inst_passed_q <= inst_passed_q + PassCntW'(1);
    end
  end

  always_comb begin
    t0_op = '0;
    if (src_gnt[SrcReplay]) begin
      t0_op = replay_q;
    end else if (src_gnt[SrcWake]) begin
      for (int unsigned l = 0; l < NumLocks; l++) begin
        if (wake_gnt[l]) t0_op = slot_q[l];
      end
    end else if (src_gnt[SrcSnoop]) begin
      t0_op.kind   = OpSnoop;
      t0_op.line   = snp_i.line;
      t0_op.snp    = snp_i.op;
      t0_op.snp_id = snp_i.snp_id;
      t0_op.owed   = owed_free_index;
    end else if (src_gnt[SrcPass2] || src_gnt[SrcRetry]) begin
      t0_op.kind = src_gnt[SrcPass2] ? OpFillDone : OpFill;
      for (int unsigned e = 0; e < NumFb; e++) begin
        if (src_gnt[SrcPass2] ? pass2_gnt[e] : retry_gnt[e]) begin
          t0_op.index = MshrW'(e);
          t0_op.line  = fb_line_i[e];
        end
      end
    end else if (src_gnt[SrcInst]) begin
      t0_op.kind  = inst_i.kind == InstUpgrade ? OpUpgrade : OpFill;
      t0_op.line  = inst_i.line;
      t0_op.index = inst_i.index;
    end else if (src_gnt[SrcOwed]) begin
      t0_op.kind   = OpOwed;
      t0_op.line   = LineW'(owed_row[RowW-1:WayW]);
      t0_op.way    = owed_row[WayW-1:0];
      t0_op.in_fb  = owed_in_fb;
      t0_op.index  = MshrW'(owed_fb);
      t0_op.snp_id = owed_id;
      t0_op.owed   = owed_index;
    end
    // an install takes a victim buffer line whether or not its victim is dirty
    if (src_gnt[SrcInst] || src_gnt[SrcRetry]) begin
      for (int unsigned v = 0; v < NumVb; v++) begin
        if (vb_first[v]) t0_op.vb = VbW'(v);
      end
    end
    if (src_gnt[SrcOwed]) begin
      for (int unsigned s = 0; s < NumSdb; s++) begin
        if (sdb_first[s]) t0_op.sdb = SdbW'(s);
      end
    end
  end

  // shadow tag read in T0
  // A second pass reads no tag row, so it can go in a row-write cycle.
  assign sh_rd_o = t0_take & ~src_gnt[SrcPass2];
  assign sh_rd_set_o = t0_op.line[SetW-1:0];

  // ------------------------------------------------------------------------
  // T1 COMPARE AND DECISION
  // The hit vector and the allowed victims are read by the assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumWays-1:0] hit_vec;
  logic      [NumWays-1:0] victim_allowed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    hit;
  logic      [   WayW-1:0] hit_way;
  gl_moesi_e               hit_state;
  logic                    fb_hit;
  logic      [    FbW-1:0] fb_index;
  gl_moesi_e               fb_state;
  logic                    vb_hit;
  logic      [    VbW-1:0] vb_index;
  logic                    upg_hit;
  logic      [  MshrW-1:0] upg_index;
  logic                    t1_locked;
  logic                    victim_found;
  logic      [   WayW-1:0] victim_way;
  logic      [    FbW-1:0] t1_fb;
  logic                    t1_wait;
  logic                    t1_retry;
  logic      [ NumSdb-1:0] t1_sdb_claim;
  dec_t                    dec;

  assign t1_fb = t1_q.index[FbW-1:0];
  assign coh_state_set_o = t1_q.line[SetW-1:0];
  assign plru_set_o = t1_q.line[SetW-1:0];

  gl_coh_lookup #(
    .Cfg(Cfg)
  ) u_lookup (
    .line_i          (t1_q.line),
    .row_i           (sh_rd_row_i),
    .state_row_i     (coh_state_row_i),
    .owing_row_i     (coh_owing_row_i),
    .plru_bits_i     (plru_bits_i),
    .fb_valid_i      (fb_valid_i),
    .fb_line_i       (fb_line_i),
    .fb_state_i      (fb_state_i),
    .fb_filling_i    (fb_filling),
    .fb_way_i        (fb_way),
    .vb_live_i       (vb_live),
    .vb_line_i       (vb_line_o),
    .mshr_valid_i    (mshr_valid_i),
    .mshr_line_i     (mshr_line_i),
    .mshr_upgrade_i  (mshr_upgrade_i),
    .lock_valid_i    (lock_valid_i),
    .lock_line_i     (lock_line_i),
    .lock_way_i      (lock_way_i),
    .hit_vec_o       (hit_vec),
    .hit_o           (hit),
    .hit_way_o       (hit_way),
    .hit_state_o     (hit_state),
    .fb_hit_o        (fb_hit),
    .fb_index_o      (fb_index),
    .fb_state_o      (fb_state),
    .vb_hit_o        (vb_hit),
    .vb_index_o      (vb_index),
    .upg_hit_o       (upg_hit),
    .upg_index_o     (upg_index),
    .locked_o        (t1_locked),
    .victim_found_o  (victim_found),
    .victim_way_o    (victim_way),
    .victim_allowed_o(victim_allowed)
  );

  always_comb begin
    dec          = '0;
    t1_wait      = 1'b0;
    t1_retry     = 1'b0;
    t1_sdb_claim = '0;
    dec.hit      = hit;
    dec.way      = hit_way;
    dec.fb       = t1_fb;
    dec.mshr     = upg_index;

    case (t1_q.kind)
      // a way, then the fill buffer, then the victim buffer
      OpSnoop: begin
        dec.old_state = MoesiI;
        if (t1_locked) begin
          t1_wait = 1'b1;
        end else if (hit) begin
          dec.old_state = hit_state;
        end else if (fb_hit) begin
          dec.fb_hit    = 1'b1;
          dec.fb        = fb_index;
          dec.old_state = fb_state;
        end else if (vb_hit) begin
          dec.vb_hit = 1'b1;
          dec.vb     = vb_index;
        end
        dec.new_state = snoop_next(dec.old_state, t1_q.snp);
        dec.data = snoop_data(dec.old_state, t1_q.snp) |
            (vb_hit & ~hit & ~fb_hit & t1_q.snp != SnpInvalid);
        dec.convert = hit & upg_hit & dec.new_state == MoesiI;

        // data goes to a free snoop data buffer line, or stays where it is
        if (dec.data && !dec.vb_hit && !t1_wait) begin
          if (|sdb_free) begin
            dec.to_sdb = 1'b1;
            for (int unsigned s = 0; s < NumSdb; s++) begin
              if (sdb_first[s]) dec.sdb = SdbW'(s);
            end
            t1_sdb_claim = sdb_first;
          end else begin
            dec.owe = 1'b1;
          end
        end
      end

      OpFill: begin
        if (fb_owes[t1_fb] || (fb_state_i[t1_fb] != MoesiI && !victim_found)) begin
          t1_retry = 1'b1;
        end else if (fb_state_i[t1_fb] == MoesiI) begin
          dec.drop = 1'b1;
        end else begin
          dec.way       = victim_way;
          dec.old_state = coh_state_row_i[victim_way];
        end
      end

      // a snoop may have left owed data in the line since admission
      OpFillDone: begin
        t1_retry      = fb_owes[t1_fb];
        dec.way       = fb_way[t1_fb];
        dec.new_state = fb_state_i[t1_fb];
      end

      OpUpgrade: begin
        dec.old_state = hit_state;
        dec.new_state = MoesiM;
      end

      OpOwed: begin
        dec.way       = t1_q.way;
        dec.old_state = coh_state_row_i[t1_q.way];
        dec.new_state = coh_state_row_i[t1_q.way];
        dec.fb        = t1_q.index[FbW-1:0];
      end

      default: ;
    endcase
  end

  // ------------------------------------------------------------------------
  // PIPE REGISTERS
  logic t1_to_t2;
  logic t1_parks;
  logic fill_retry;
  logic pass2_back;

  assign t1_to_t2   = t1_valid_q & ~bounce & ~t1_wait & ~t1_retry;
  assign t1_parks   = t1_valid_q & ~bounce & t1_wait;
  assign fill_retry = t1_valid_q & ~bounce & t1_retry & t1_q.kind == OpFill;
  assign pass2_back = t1_valid_q & ~bounce & t1_retry & t1_q.kind == OpFillDone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
      t1_valid_q     <= 1'b0;
      t2_valid_q     <= 1'b0;
    end else begin
      replay_valid_q <= bounce | (replay_valid_q & ~src_gnt[SrcReplay]);
      t1_valid_q     <= t0_take;
      t2_valid_q     <= t1_to_t2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bounce) replay_q <= t1_q;
    if (t0_take) t1_q <= t0_op;
    if (t1_to_t2) begin
      t2_q     <= t1_q;
      t2_dec_q <= dec;
      t2_row_q <= sh_rd_row_i;
    end
  end

  // SNOOP WAIT SLOTS
  logic [NumLocks-1:0] slot_first;

  gl_prio_arb #(
    .N(NumLocks)
  ) u_slot_arb (
    .req_i(~slot_valid_q),
    .gnt_o(slot_first)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= (slot_valid_q & ~(src_gnt[SrcWake] ? wake_gnt : '0))
                      | (t1_parks ? slot_first : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLocks; l++) begin
      if (t1_parks && slot_first[l]) slot_q[l] <= t1_q;
    end
  end

  assign snp_wait_o = |slot_valid_q;

  // ------------------------------------------------------------------------
  // T2 WRITES AND MESSAGES
  logic [ SetW-1:0] t2_set;
  logic [ RowW-1:0] t2_row_addr;
  logic [LineW-1:0] victim_line;
  logic             t2_fill;
  logic             t2_snoop;
  logic             t2_owed;
  logic             victim_valid;
  logic             victim_dirty;

  assign t2_set = t2_q.line[SetW-1:0];
  assign t2_row_addr = {t2_set, t2_dec_q.way};
  assign victim_line = {t2_row_q[t2_dec_q.way], t2_set};
  assign t2_fill = t2_valid_q & t2_q.kind == OpFill & ~t2_dec_q.drop;
  assign t2_snoop = t2_valid_q & t2_q.kind == OpSnoop;
  assign t2_owed = t2_valid_q & t2_q.kind == OpOwed;
  assign victim_valid = t2_fill & t2_dec_q.old_state != MoesiI;
  assign victim_dirty = t2_fill & (t2_dec_q.old_state == MoesiM | t2_dec_q.old_state == MoesiO);

  // the T1 read with the new tag in the victim way
  always_comb begin
    row_wr_row_o = t2_row_q;
    row_wr_row_o[t2_dec_q.way] = t2_q.line[LineW-1:SetW];
  end

  assign row_wr_o = t2_fill;
  assign row_wr_set_o = t2_set;

  // state write; the victim goes to I before the fill data is written
  assign state_wr_set_o = t2_set;
  assign state_wr_way_o = t2_dec_q.way;
  assign state_wr_o = t2_valid_q & (t2_q.kind == OpSnoop ? t2_dec_q.hit
                                  : t2_q.kind == OpOwed ? ~t2_q.in_fb
                                  : ~t2_dec_q.drop);
  assign state_wr_state_o = t2_q.kind == OpFill ? MoesiI : t2_dec_q.new_state;
  assign state_wr_owing_o = t2_snoop & t2_dec_q.owe;

  // micro-tag and pseudo-LRU at the second pass
  assign utag_wr_o = t2_valid_q & t2_q.kind == OpFillDone;
  assign utag_wr_set_o = t2_set;
  assign utag_wr_way_o = t2_dec_q.way;
  assign utag_wr_hash_o = utag_hash(t2_q.line[SetW+:VpnW]);
  assign plru_fill_o = utag_wr_o;
  assign plru_fill_set_o = t2_set;
  assign plru_fill_way_o = t2_dec_q.way;

  assign inst_done_o = t2_valid_q & (t2_q.kind == OpFillDone | t2_q.kind == OpUpgrade
                                     | (t2_q.kind == OpFill & t2_dec_q.drop));
  assign inst_done_kind_o = t2_q.kind == OpUpgrade ? InstUpgrade : InstFill;
  assign inst_done_index_o = t2_q.index;

  // fill buffer and MSHR updates from snoops
  assign fb_snoop_o = t2_snoop & t2_dec_q.fb_hit;
  assign fb_snoop_index_o = MshrW'(t2_dec_q.fb);
  assign fb_snoop_state_o = t2_dec_q.new_state;
  assign upg_convert_o = t2_snoop & t2_dec_q.convert;
  assign upg_convert_index_o = t2_dec_q.mshr;

  // a SnpResp for every snoop
  assign rsp_push = t2_snoop;
  assign rsp_flit = '{
          op: RspSnpResp,
          id: t2_q.snp_id,
          state: t2_dec_q.new_state,
          data: t2_dec_q.data
      };

  // WriteBack for a dirty victim, Evict for a clean one
  assign req_push = victim_valid;
  always_comb begin
    req_flit      = '0;
    req_flit.line = victim_line;
    req_flit.op   = victim_dirty ? ReqWriteBack : ReqEvict;
    req_flit.txn  = victim_dirty ? {1'b1, (TxnW - 1)'(t2_q.vb)} : '0;
  end

  // notices for lines that leave a way or the fill buffer
  logic                      notice_push;
  logic          [LineW-1:0] notice_line;
  gl_evn_cause_e             notice_cause;

  assign notice_push = victim_valid | (t2_snoop & (t2_dec_q.hit | t2_dec_q.fb_hit)
                                       & t2_dec_q.old_state != MoesiI
                                       & t2_dec_q.new_state == MoesiI);
  assign notice_line = victim_valid ? victim_line : t2_q.line;
  assign notice_cause = victim_valid ? EvnReplace : EvnSnoop;

  // ------------------------------------------------------------------------
  // BUFFERS
  logic [ NumVb-1:0] vb_resv;
  logic [ NumVb-1:0] vb_release;
  logic              bq_push;
  logic              bq_snoop;
  logic [  RowW-1:0] bq_row;
  logic              sdb_read;
  logic              sdb_copy;
  logic [  SdbW-1:0] sdb_index;
  logic [NumSdb-1:0] sdb_claim;

  assign vb_resv = (src_gnt[SrcInst] | src_gnt[SrcRetry]) ? vb_first : '0;

  // a first pass that found no victim gives its line back in T1
  always_comb begin
    vb_release = '0;
    if (fill_retry) vb_release[t1_q.vb] = 1'b1;
    if (t2_valid_q && t2_q.kind == OpFill && !victim_dirty) vb_release[t2_q.vb] = 1'b1;
  end

  assign sdb_claim = (t1_valid_q & ~bounce & t1_q.kind == OpSnoop ? t1_sdb_claim : '0)
                   | (src_gnt[SrcOwed] ? sdb_first : '0);

  assign bq_push = t2_fill | (t2_snoop & t2_dec_q.to_sdb & t2_dec_q.hit) | (t2_owed & ~t2_q.in_fb);
  assign bq_snoop = ~t2_fill;
  assign bq_row = t2_owed ? {t2_set, t2_q.way} : t2_row_addr;
  assign sdb_read = (t2_snoop & t2_dec_q.to_sdb & t2_dec_q.hit) | (t2_owed & ~t2_q.in_fb);
  assign sdb_copy = (t2_snoop & t2_dec_q.to_sdb & ~t2_dec_q.hit) | (t2_owed & t2_q.in_fb);
  assign sdb_index = t2_owed ? t2_q.sdb : t2_dec_q.sdb;

  gl_coh_buf #(
    .Cfg(Cfg)
  ) u_buf (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .vb_resv_i          (vb_resv),
    .vb_release_i       (vb_release),
    .vb_alloc_i         (victim_dirty),
    .vb_alloc_index_i   (t2_q.vb),
    .vb_alloc_line_i    (victim_line),
    .vb_snoop_i         (t2_snoop & t2_dec_q.vb_hit),
    .vb_snoop_index_i   (t2_dec_q.vb),
    .vb_snoop_id_i      (t2_q.snp_id),
    .vb_snoop_data_i    (t2_dec_q.data),
    .vb_free_o          (vb_free),
    .vb_valid_o         (vb_valid_o),
    .vb_live_o          (vb_live),
    .vb_line_o          (vb_line_o),
    .vb_busy_o          (vb_busy_o),
    .sdb_claim_i        (sdb_claim),
    .sdb_read_i         (sdb_read),
    .sdb_copy_i         (sdb_copy),
    .sdb_index_i        (sdb_index),
    .sdb_id_i           (t2_q.snp_id),
    .sdb_copy_data_i    (fb_data_i[t2_dec_q.fb]),
    .sdb_free_o         (sdb_free),
    .bq_push_i          (bq_push),
    .bq_vict_i          (victim_dirty),
    .bq_snoop_i         (bq_snoop),
    .bq_row_i           (bq_row),
    .bq_fb_i            (t2_q.index),
    .bq_vb_i            (t2_q.vb),
    .bq_sdb_i           (sdb_index),
    .fill_landed_o      (fill_landed),
    .fill_landed_index_o(fill_landed_index),
    .fb_data_i          (fb_data_i),
    .bank_req_o         (bank_req_o),
    .bank_write_o       (bank_write_o),
    .bank_row_o         (bank_row_o),
    .bank_wdata_o       (bank_wdata_o),
    .bank_gnt_i         (bank_gnt_i),
    .bank_rdata_i       (bank_rdata_i),
    .wb_valid_i         (wb_valid_i),
    .wb_i               (wb_i),
    .wb_stop_o          (wb_stop_o),
    .dat_valid_o        (dat_valid_o),
    .dat_o              (dat_o),
    .dat_stop_i         (dat_stop_i),
    .err_proto_o        (buf_err)
  );

  gl_coh_track #(
    .Cfg    (Cfg),
    .NumOwed(NumOwed)
  ) u_track (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pass1_i          (src_gnt[SrcInst] & t0_op.kind == OpFill | src_gnt[SrcRetry]),
    .pass1_index_i    (t0_op.index),
    .pass2_i          (src_gnt[SrcPass2]),
    .pass2_index_i    (t0_op.index[FbW-1:0]),
    .retry_i          (fill_retry),
    .retry_index_i    (t1_fb),
    .back_i           (pass2_back),
    .back_index_i     (t1_fb),
    .written_i        (t2_valid_q & t2_q.kind == OpFill),
    .written_drop_i   (t2_dec_q.drop),
    .written_index_i  (t2_q.index[FbW-1:0]),
    .written_way_i    (t2_dec_q.way),
    .landed_i         (fill_landed),
    .landed_index_i   (fill_landed_index),
    .done_i           (t2_valid_q & t2_q.kind == OpFillDone),
    .done_index_i     (t2_q.index[FbW-1:0]),
    .pass2_req_o      (pass2_req),
    .retry_req_o      (retry_req),
    .filling_o        (fb_filling),
    .way_o            (fb_way),
    .owes_o           (fb_owes),
    .owed_resv_i      (src_gnt[SrcSnoop]),
    .owed_room_o      (owed_room),
    .owed_free_index_o(owed_free_index),
    .owed_set_i       (t2_snoop),
    .owed_set_index_i (t2_q.owed),
    .owed_set_owe_i   (t2_dec_q.owe),
    .owed_set_in_fb_i (t2_dec_q.fb_hit),
    .owed_set_row_i   (t2_row_addr),
    .owed_set_fb_i    (t2_dec_q.fb),
    .owed_set_id_i    (t2_q.snp_id),
    .owed_busy_i      (owed_busy),
    .owed_req_o       (owed_req),
    .owed_index_o     (owed_index),
    .owed_in_fb_o     (owed_in_fb),
    .owed_row_o       (owed_row),
    .owed_fb_o        (owed_fb),
    .owed_id_o        (owed_id),
    .owed_done_i      (t2_owed),
    .owed_done_index_i(t2_q.owed)
  );

  // ------------------------------------------------------------------------
  // RSP AND REQ QUEUES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_resv_q <= '0;
      req_resv_q <= '0;
    end else begin
      rsp_resv_q <= rsp_resv_q + RspCntW'(src_gnt[SrcSnoop]) - RspCntW'(rsp_push);
      req_resv_q <= req_resv_q + ReqCntW'(|vb_resv) - ReqCntW'(fill_retry)
                    - ReqCntW'(t2_valid_q & t2_q.kind == OpFill);
    end
  end

  gl_fifo #(
    .T    (gl_rsp_out_flit_t),
    .Depth(RspDepth)
  ) u_rsp_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(rsp_push),
    .data_i (rsp_flit),
    .stop_o (rsp_in_stop),
    .valid_o(rsp_valid_o),
    .data_o (rsp_o),
    .stop_i (rsp_stop_i),
    .count_o(rsp_count)
  );

  // Evicts and writebacks go straight into the fabric port's queue, which
  // holds reads back behind a queued Evict of their line. A queue of our own
  // would hide those Evicts from that compare.
  assign req_valid_o = req_push;
  assign req_o       = req_flit;
  assign req_count   = req_count_i;

  // EVICTION NOTICES
  gl_coh_notice #(
    .Cfg(Cfg)
  ) u_notice (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (notice_push),
    .push_line_i   (notice_line),
    .push_cause_i  (notice_cause),
    .notice_mark_o (notice_mark_o),
    .notice_clear_i(notice_clear_i),
    .evn_valid_o   (evn_valid_o),
    .evn_o         (evn_o),
    .evn_stop_i    (evn_stop_i)
  );

  // A WbGo or WbStale out of turn, or a Comp for a line no longer in S or O.
  assign err_proto_o = buf_err | (t2_valid_q & t2_q.kind == OpUpgrade & ~t2_dec_q.hit);

  // ------------------------------------------------------------------------
  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_src_onehot :
  assert property (disable iff (!rst_ni) $onehot0(src_gnt));

  a_snoop_taken :
  assert property (disable iff (!rst_ni) snp_valid_i & ~snp_stop_o |-> src_gnt[SrcSnoop]);

  a_inst_taken :
  assert property (disable iff (!rst_ni) inst_valid_i & ~inst_stop_o |-> src_gnt[SrcInst]);

  a_rsp_persist :
  assert property (disable iff (!rst_ni) rsp_valid_o & rsp_stop_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

  a_rsp_room :
  assert property (disable iff (!rst_ni) rsp_push |-> !rsp_in_stop);

  a_req_room :
  assert property (disable iff (!rst_ni) req_push |-> !req_stop_i);

  a_rsp_bound :
  assert property (disable iff (!rst_ni) 32'(rsp_count) + 32'(rsp_resv_q) <= RspDepth);

  a_req_bound :
  assert property (disable iff (!rst_ni) 32'(req_count) + 32'(req_resv_q) <= ReqDepth);

  a_replay_free :
  assert property (disable iff (!rst_ni) bounce |-> !replay_valid_q);

  a_slot_free :
  assert property (disable iff (!rst_ni) t1_parks |-> slot_first != '0);

  // an install passed by InstPassLimit snoops goes before the next one
  a_inst_turn :
  assert property (disable iff (!rst_ni) inst_turn & inst_want |-> !src_gnt[SrcSnoop]);

  a_inst_turn_taken :
  assert property (disable iff (!rst_ni)
                   inst_turn & inst_want & t0_open & ~replay_valid_q & ~(|wake_req)
                   |-> inst_gnt);

  a_inst_passed_bound :
  assert property (disable iff (!rst_ni) 32'(inst_passed_q) <= InstPassLimit);

  // A second pass may have been admitted without a row read.
  logic t1_row_read;

  assign t1_row_read = t1_valid_q & t1_q.kind != OpFillDone;

  a_one_way_per_line :
  assert property (disable iff (!rst_ni) t1_row_read |-> $onehot0(hit_vec));

  a_way_or_fill_buffer :
  assert property (disable iff (!rst_ni) t1_valid_q & t1_q.kind == OpSnoop |-> !(hit && fb_hit));

  a_fill_not_held :
  assert property (disable iff (!rst_ni) t1_valid_q & t1_q.kind == OpFill |-> !hit);

  a_upgrade_held :
  assert property (disable iff (!rst_ni)
                   t1_valid_q & t1_q.kind == OpUpgrade
                   |-> hit && (hit_state == MoesiS || hit_state == MoesiO));

  a_victim_allowed :
  assert property (disable iff (!rst_ni)
                   t1_to_t2 & t1_q.kind == OpFill & ~dec.drop
                   |-> ((victim_allowed >> dec.way) & NumWays'(1)) != '0);

  a_no_proto_err :
  assert property (disable iff (!rst_ni) !err_proto_o);
`endif

endmodule
