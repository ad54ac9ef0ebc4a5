// State pipe T0: admission, replay register, snoop wait slots and slot reservations.
module gl_coh_admit
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type op_t = logic,
  parameter int unsigned RspDepth = 4,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf,
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1,
  localparam int unsigned RowW = SetW + WayW,
  localparam int unsigned RspCntW = $clog2(RspDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // SOURCES
  input  logic                                 snp_valid_i,
  input  gl_snp_flit_t                         snp_i,
  output logic                                 snp_stop_o,
  input  logic                                 inst_valid_i,
  // The granted state is read from the fill buffer view, where snoops change it.
  /* verilator lint_off UNUSEDSIGNAL */
  input  gl_install_t                          inst_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                 inst_stop_o,
  input  logic                                 st_op_valid_i,
  input  gl_st_op_t                            st_op_i,
  output logic                                 st_op_stop_o,
  input  logic                                 amo_op_valid_i,
  input  gl_amo_op_t                           amo_op_i,
  output logic                                 amo_op_stop_o,
  input  logic         [ NumFb-1:0][LineW-1:0] fb_line_i,
  input  logic         [ NumFb-1:0]            pass2_req_i,
  input  logic         [ NumFb-1:0]            retry_req_i,
  input  logic                                 owed_req_i,
  input  logic                                 owed_in_fb_i,
  input  logic         [  RowW-1:0]            owed_row_i,
  input  logic         [   FbW-1:0]            owed_fb_i,
  input  logic         [SnpIdW-1:0]            owed_id_i,
  input  logic         [ NumVb-1:0]            wbgo_req_i,
  input  logic         [ NumVb-1:0][LineW-1:0] vb_line_i,
  input  logic         [ NumVb-1:0][ WayW-1:0] vb_way_i,

  // ROOM DOWNSTREAM
  input logic [       NumVb-1:0] vb_free_i,
  input logic [      NumSdb-1:0] sdb_free_i,
  input logic [     RspCntW-1:0] rsp_count_i,
  input logic [CohReqCountW-1:0] req_count_i,
  input logic                    rsp_sent_i,   // SnpResp pushed in T2
  input logic                    rsp_back_i,   // snoop dropped in T1
  input logic                    req_back_i,   // first pass found no victim in T1
  input logic                    req_used_i,   // first pass in T2

  // LINE LOCKS
  input  logic [NumLocks-1:0]            lock_valid_i,
  input  logic [NumLocks-1:0][LineW-1:0] lock_line_i,
  output logic                           snp_wait_o,

  // LATER STAGES
  input op_t  t1_op_i,
  input logic bounce_i,
  input logic parks_i,        // snoop in T1 met a locked line
  input logic t2_row_write_i,

  // ADMITTED OPERATION
  output logic              take_o,
  output op_t               op_o,
  output logic              sh_rd_o,
  output logic [  SetW-1:0] sh_rd_set_o,
  output logic              pass1_o,
  output logic              pass2_o,
  output logic [ NumVb-1:0] vb_resv_o,
  output logic [ NumVb-1:0] wbgo_take_o,
  output logic [NumSdb-1:0] sdb_first_o,
  output logic [NumSdb-1:0] sdb_owed_claim_o,
  output logic              owed_take_o
);

  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1;
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1;
  localparam int unsigned ReqDepth = CohReqDepth;
  localparam int unsigned ReqCntW = CohReqCountW;

  // SOURCES, HIGHEST FIRST
  localparam int unsigned SrcReplay = 0;
  localparam int unsigned SrcWake = 1;
  localparam int unsigned SrcSnoop = 2;
  localparam int unsigned SrcPass2 = 3;
  localparam int unsigned SrcInst = 4;
  localparam int unsigned SrcRetry = 5;
  localparam int unsigned SrcOwed = 6;
  localparam int unsigned SrcWbGo = 7;
  localparam int unsigned SrcStore = 8;
  localparam int unsigned SrcAmo = 9;
  localparam int unsigned NumSrc = 10;

  // Each same-set operation costs three cycles (admission, return, second
  // admission), so a turn after every snoop would halve the snoop rate a set
  // can take. Eight passed snoops keep more than 0.29 snoops a cycle to one
  // set and still bound the wait of an install.
  localparam int unsigned InstPassLimit = 8;
  localparam int unsigned PassCntW = $clog2(InstPassLimit + 1);

  // The owed read-out, the WbGo pass, the store op and the atomic op rank
  // lowest, so snoops to one set every two cycles kept them out of T0 for
  // good. Once eight snoops or installs have gone ahead of a waiting one, one
  // of them goes next.
  localparam int unsigned LowPassLimit = 8;
  localparam int unsigned LowCntW = $clog2(LowPassLimit + 1);

  logic                replay_valid_q;
  op_t                 replay_q;
  logic [NumLocks-1:0] slot_valid_q;
  op_t  [NumLocks-1:0] slot_q;
  logic [ RspCntW-1:0] rsp_resv_q;
  logic [ ReqCntW-1:0] req_resv_q;
  logic                pass2_waited_q;  // a second pass was refused last cycle
  logic [PassCntW-1:0] inst_passed_q;  // new snoops admitted ahead of a waiting install
  logic [ LowCntW-1:0] low_passed_q;  // snoops and installs admitted ahead of the lowest sources

  logic                t0_open;
  logic [NumLocks-1:0] wake_req;
  logic [NumLocks-1:0] wake_gnt;
  logic [   NumFb-1:0] pass2_gnt;
  logic [   NumFb-1:0] retry_gnt;
  logic [   NumVb-1:0] wbgo_gnt;
  logic [   NumVb-1:0] vb_first;
  logic                rsp_room;
  logic                req_room;
  logic                fill_room;
  logic                snoop_ok;
  logic                inst_ok;
  logic                owed_ok;
  logic                store_ok;
  logic                amo_resv;  // CBO or walk step, reserves like a first pass
  logic                amo_ok;
  logic                amo_want;
  logic                wbgo_want;
  logic [SrcStore-1:0] early_req;  // every source above the store buffer
  logic [  NumSrc-1:0] src_req;
  logic [  NumSrc-1:0] src_gnt;
  logic                inst_wait;
  logic                inst_want;
  logic                inst_gnt;
  logic                inst_turn;
  logic                st_want;
  logic                owed_first;  // read-out goes ahead of SNP in and the installs
  logic                low_turn;
  logic                high_gnt;
  op_t                 t0_op;

  assign t0_open   = ~t2_row_write_i & ~bounce_i;

  assign rsp_room  = 32'(rsp_count_i) + 32'(rsp_resv_q) < RspDepth;
  assign req_room  = 32'(req_count_i) + 32'(req_resv_q) < ReqDepth;
  assign fill_room = |vb_free_i & req_room;

  // WAKE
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
    .req_i(pass2_req_i),
    .gnt_o(pass2_gnt)
  );

  gl_prio_arb #(
    .N(NumFb)
  ) u_retry_arb (
    .req_i(retry_req_i),
    .gnt_o(retry_gnt)
  );

  gl_prio_arb #(
    .N(NumVb)
  ) u_wbgo_arb (
    .req_i(wbgo_req_i),
    .gnt_o(wbgo_gnt)
  );

  gl_prio_arb #(
    .N(NumVb)
  ) u_vb_arb (
    .req_i(vb_free_i),
    .gnt_o(vb_first)
  );

  gl_prio_arb #(
    .N(NumSdb)
  ) u_sdb_arb (
    .req_i(sdb_free_i),
    .gnt_o(sdb_first_o)
  );

  // SOURCE ARBITRATION
  // A channel's stop depends on its own valid only through registered state.
  // The owed read-out ranks right below the woken snoops whenever a snoop data
  // buffer line is free. T1 gives no line to a snoop while an owed line waits,
  // so the read-out and a snoop in T1 never claim the same line.
  // New snoops stand back for one install once InstPassLimit of them went
  // ahead of it. Same-set snoops every two cycles would otherwise take every
  // open T0 cycle for good, since each same-set pair costs a return through
  // the replay register.
  assign inst_wait = |pass2_req_i | inst_valid_i | |retry_req_i;
  assign inst_want = |pass2_req_i | ((inst_valid_i | |retry_req_i) & fill_room);
  assign inst_gnt = src_gnt[SrcPass2] | src_gnt[SrcInst] | src_gnt[SrcRetry];
  assign inst_turn = 32'(inst_passed_q) == InstPassLimit;
  assign st_want = st_op_valid_i & ~snp_wait_o;
  assign wbgo_want = |wbgo_req_i;
  assign amo_resv = amo_op_i.kind != AmoOpUnique;
  assign amo_want = amo_op_valid_i & (~snp_wait_o | amo_op_i.sc) & (~amo_resv | fill_room);
  assign owed_ok = owed_req_i & (|sdb_free_i);
  assign owed_first = owed_ok & t0_open & ~replay_valid_q & ~(|wake_req);
  assign low_turn = 32'(low_passed_q) == LowPassLimit & (st_want | wbgo_want | amo_want);
  assign snoop_ok = t0_open & ~replay_valid_q & ~(|wake_req) & rsp_room
                    & ~(inst_turn & inst_want) & ~low_turn & ~owed_first;
  assign inst_ok = t0_open & ~replay_valid_q & ~(|wake_req) & ~(snp_valid_i & snoop_ok)
                   & ~(|pass2_req_i & pass2_waited_q) & fill_room & ~low_turn & ~owed_first;
  assign snp_stop_o = ~snoop_ok;
  assign inst_stop_o = ~inst_ok;

  always_comb begin
    early_req            = '0;
    early_req[SrcReplay] = replay_valid_q;
    early_req[SrcWake]   = |wake_req;
    early_req[SrcSnoop]  = snp_valid_i & snoop_ok;
    early_req[SrcPass2]  = |pass2_req_i & (pass2_waited_q | ~(inst_valid_i & inst_ok));
    early_req[SrcInst]   = inst_valid_i & inst_ok;
    early_req[SrcRetry]  = |retry_req_i & fill_room;
    early_req[SrcOwed]   = owed_ok;
    early_req[SrcWbGo]   = wbgo_want;
    if (!t0_open) early_req = '0;
    if (low_turn || owed_first) early_req[SrcRetry:SrcSnoop] = '0;
    if (t2_row_write_i && !bounce_i) early_req[SrcPass2] = |pass2_req_i;
  end

  // A store op goes last, and never while a snoop waits in a slot, so no new
  // lock can open ahead of a woken snoop.
  assign store_ok = t0_open & ~snp_wait_o & ~(|early_req);
  assign st_op_stop_o = ~store_ok;

  // The atomic op goes after the store op. While a snoop waits only an SC of
  // a set reservation may go, because it locks its held line at once.
  assign amo_ok = t0_open & ~(|early_req) & ~(st_op_valid_i & store_ok) & (~snp_wait_o | amo_op_i.sc)
                  & (~amo_resv | fill_room);
  assign amo_op_stop_o = ~amo_ok;
  assign src_req = {amo_op_valid_i & amo_ok, st_op_valid_i & store_ok, early_req};

  gl_prio_arb #(
    .N(NumSrc)
  ) u_src_arb (
    .req_i(src_req),
    .gnt_o(src_gnt)
  );

  assign take_o  = |src_gnt;
  assign pass1_o = src_gnt[SrcInst] & t0_op.kind == OpFill | src_gnt[SrcRetry];
  assign pass2_o = src_gnt[SrcPass2];

  // SECOND PASS WAIT
  // A new install goes ahead of a second pass for one cycle, so the second
  // pass tends to take the row-write cycle that follows, where nothing else
  // can go. Without this the install rate is one every three cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass2_waited_q <= 1'b0;
    end else begin
      pass2_waited_q <= |pass2_req_i & ~src_gnt[SrcPass2];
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

  // TURN OF THE LOWEST SOURCES
  // A second pass in a row-write cycle takes no cycle the lowest sources
  // could use. The turn can lose one cycle to a snoop still in T1, which
  // holds off the owed read-out.
  assign high_gnt = |src_gnt[SrcRetry:SrcSnoop] & t0_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_passed_q <= '0;
    end else if (!(st_op_valid_i || wbgo_want || amo_op_valid_i) || |src_gnt[SrcAmo:SrcWbGo]) begin
      low_passed_q <= '0;
    end else if ((st_want || wbgo_want || amo_want) && high_gnt) begin
      low_passed_q <= low_passed_q + LowCntW'(1);
    end
  end

  // ADMITTED OPERATION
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
      t0_op.line   = LineW'(owed_row_i[RowW-1:WayW]);
      t0_op.way    = owed_row_i[WayW-1:0];
      t0_op.in_fb  = owed_in_fb_i;
      t0_op.index  = MshrW'(owed_fb_i);
      t0_op.snp_id = owed_id_i;
    end else if (src_gnt[SrcWbGo]) begin
      t0_op.kind = OpWbGo;
      for (int unsigned v = 0; v < NumVb; v++) begin
        if (wbgo_gnt[v]) begin
          t0_op.line = vb_line_i[v];
          t0_op.way  = vb_way_i[v];
          t0_op.vb   = VbW'(v);
        end
      end
    end else if (src_gnt[SrcStore]) begin
      t0_op.kind  = OpStore;
      t0_op.line  = st_op_i.line;
      t0_op.entry = st_op_i.entry;
    end else if (src_gnt[SrcAmo]) begin
      t0_op.kind  = OpAmo;
      t0_op.line  = amo_op_i.line;
      t0_op.way   = amo_op_i.way;
      t0_op.amo   = amo_op_i.kind;
      t0_op.write = amo_op_i.write;
      t0_op.sc    = amo_op_i.sc;
    end
    // an install takes a victim buffer line whether or not its victim is dirty
    if (src_gnt[SrcInst] || src_gnt[SrcRetry] || (src_gnt[SrcAmo] && amo_resv)) begin
      for (int unsigned v = 0; v < NumVb; v++) begin
        if (vb_first[v]) t0_op.vb = VbW'(v);
      end
    end
    if (src_gnt[SrcOwed]) begin
      for (int unsigned s = 0; s < NumSdb; s++) begin
        if (sdb_first_o[s]) t0_op.sdb = SdbW'(s);
      end
    end
  end

  assign op_o = t0_op;
  assign vb_resv_o = (src_gnt[SrcInst] | src_gnt[SrcRetry] | src_gnt[SrcAmo] & amo_resv) ? vb_first
                                                                                         : '0;
  assign wbgo_take_o = src_gnt[SrcWbGo] ? wbgo_gnt : '0;
  assign sdb_owed_claim_o = src_gnt[SrcOwed] ? sdb_first_o : '0;
  assign owed_take_o = src_gnt[SrcOwed];

  // shadow tag read in T0
  // A second pass reads no tag row, so it can go in a row-write cycle.
  assign sh_rd_o = take_o & ~src_gnt[SrcPass2];
  assign sh_rd_set_o = t0_op.line[SetW-1:0];

  // REPLAY REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= bounce_i | (replay_valid_q & ~src_gnt[SrcReplay]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (bounce_i) replay_q <= t1_op_i;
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
                      | (parks_i ? slot_first : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLocks; l++) begin
      if (parks_i && slot_first[l]) slot_q[l] <= t1_op_i;
    end
  end

  assign snp_wait_o = |slot_valid_q;

  // RSP AND REQ RESERVATIONS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_resv_q <= '0;
      req_resv_q <= '0;
    end else begin
      rsp_resv_q <= rsp_resv_q + RspCntW'(src_gnt[SrcSnoop]) - RspCntW'(rsp_sent_i)
                    - RspCntW'(rsp_back_i);
      req_resv_q <= req_resv_q + ReqCntW'(|vb_resv_o) - ReqCntW'(req_back_i) - ReqCntW'(req_used_i);
    end
  end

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

  a_store_taken :
  assert property (disable iff (!rst_ni) st_op_valid_i & ~st_op_stop_o |-> src_gnt[SrcStore]);

  a_amo_taken :
  assert property (disable iff (!rst_ni) amo_op_valid_i & ~amo_op_stop_o |-> src_gnt[SrcAmo]);

  // only an SC passes a waiting snoop
  a_amo_snoop_wait :
  assert property (disable iff (!rst_ni) src_gnt[SrcAmo] & snp_wait_o |-> amo_op_i.sc);

  a_amo_resv_room :
  assert property (disable iff (!rst_ni) src_gnt[SrcAmo] & amo_resv |-> |vb_first);

  a_rsp_bound :
  assert property (disable iff (!rst_ni) 32'(rsp_count_i) + 32'(rsp_resv_q) <= RspDepth);

  a_req_bound :
  assert property (disable iff (!rst_ni) 32'(req_count_i) + 32'(req_resv_q) <= ReqDepth);

  a_replay_free :
  assert property (disable iff (!rst_ni) bounce_i |-> !replay_valid_q);

  a_slot_free :
  assert property (disable iff (!rst_ni) parks_i |-> slot_first != '0);

  // an install passed by InstPassLimit snoops goes before the next one
  a_inst_turn :
  assert property (disable iff (!rst_ni) inst_turn & inst_want |-> !src_gnt[SrcSnoop]);

  a_inst_turn_taken :
  assert property (disable iff (!rst_ni)
                   inst_turn & inst_want & t0_open & ~replay_valid_q & ~(|wake_req) & ~low_turn
                   & ~owed_first
                   |-> inst_gnt);

  // no snoop or install goes during the turn of the lowest sources
  a_low_turn :
  assert property (disable iff (!rst_ni) low_turn & t0_open |-> !high_gnt);

  // a store op with no owed read-out or WbGo pass ready goes in its turn
  a_low_turn_store :
  assert property (disable iff (!rst_ni)
                   low_turn & st_want & ~owed_ok & ~wbgo_want & t0_open & ~replay_valid_q
                   & ~(|wake_req)
                   |-> src_gnt[SrcStore]);

  // an owed read-out that can go is admitted
  a_owed_first :
  assert property (disable iff (!rst_ni) owed_first |-> src_gnt[SrcOwed]);

  a_low_passed_bound :
  assert property (disable iff (!rst_ni) 32'(low_passed_q) <= LowPassLimit);

  a_inst_passed_bound :
  assert property (disable iff (!rst_ni) 32'(inst_passed_q) <= InstPassLimit);
`endif

endmodule
