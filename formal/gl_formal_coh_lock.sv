// Proof harness of the state pipe: no store lock slot shares its line with another lock slot.
module gl_formal_coh_lock
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter int unsigned NumSt = 4,
  parameter bit LargeBuild = 1'b0,
  parameter int unsigned StimW = 512
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam gl_cfg_t Cfg = LargeBuild ? GlCfgLarge : GlCfgSmall;
  localparam int unsigned NumPipes = Cfg.NumLdPipes;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumFb = Cfg.NumFillBuf;
  localparam int unsigned NumVb = Cfg.NumVictBuf;
  localparam int unsigned PlruW = NumWays - 1;
  localparam int unsigned RowW = SetW + WayW;
  localparam int unsigned IdxW = $clog2(NumSt);
  localparam int unsigned FbW = $clog2(NumFb);
  localparam int unsigned NarrowW = 2;
  localparam int unsigned TgtW = $clog2(NumSt + 1);
  localparam int unsigned AmoTgt = NumSt;  // target number of the atomic unit
  localparam int unsigned NumUpg = 4;  // upgrades between the install channel and their end
  localparam int unsigned RmwSlot = NumStLocks;
  localparam int unsigned HoldSlot = NumStLocks + 1;

  // STIMULUS FIELDS
  localparam int unsigned AtStore = 0;
  localparam int unsigned AtAmo = AtStore + 4 + 2 * IdxW + NarrowW + NumStLocks;
  localparam int unsigned AtFill = AtAmo + 4 + 2 + 2 + NarrowW + WayW + 3;
  localparam int unsigned AtChan = AtFill + 2 + FbW + TgtW + NarrowW + 4 * NumFb;
  localparam int unsigned AtSnoop = AtChan + 3 + FbW + TgtW + MshrW + NarrowW + 3;
  localparam int unsigned AtTags = AtSnoop + 1 + 2 + SnpIdW + NarrowW;
  localparam int unsigned AtMshr = AtTags + NumWays * (1 + 3 + 4) + PlruW;
  localparam int unsigned AtMisc = AtMshr + NumMshr * (5 + NarrowW);
  localparam int unsigned AtWake = AtMisc + 12 + CohReqCountW + 2 + TxnW + NumPipes;
  localparam int unsigned StimUsed = AtWake + 10;

  if (StimW < StimUsed) begin : g_stim_check
    $error("gl_formal_coh_lock needs StimW of at least %0d", StimUsed);
  end

  // Wakes, open MSHRs and owing ways are rare in simulation, so that a
  // waiting target is often shown on a fill buffer line or an upgrade first,
  // and atomic ops are not retried in nearly every cycle. The proof does not
  // mind.
  function automatic logic rare(logic [2:0] bits);
    return &bits;
  endfunction

  // Lines come from two sets with two tags each, since the state pipe
  // compares whole lines for locks and sets for the same-set return.
  function automatic logic [LineW-1:0] narrow_line(logic [NarrowW-1:0] bits);
    logic [LineW-1:0] line;
    line       = '0;
    line[0]    = bits[0];
    line[SetW] = bits[1];
    return line;
  endfunction

  function automatic gl_moesi_e free_state(logic [2:0] bits);
    return bits > 3'd4 ? MoesiM : gl_moesi_e'(bits);
  endfunction

  // ------------------------------------------------------------------------
  // STORE BUFFER
  // Entries are loaded, ask, wait on an MSHR and hold a lock slot as the
  // store buffer does. An entry asks only while no other entry of its line
  // asks, waits or holds a lock, which the store buffer's own proof covers.
  typedef enum logic [2:0] {
    EntFree,
    EntReady,
    EntAsked,    // op offered or in the pipe
    EntWaiting,  // target of an MSHR
    EntLocked
  } entry_e;

  entry_e      [     NumSt-1:0]              ent_q;
  logic        [     NumSt-1:0][NarrowW-1:0] ent_line_q;
  logic        [NumStLocks-1:0]              slot_valid_q;
  logic        [NumStLocks-1:0][   IdxW-1:0] slot_entry_q;
  logic        [NumStLocks-1:0][   WayW-1:0] slot_way_q;
  logic                                      st_op_valid_q;
  logic        [      IdxW-1:0]              st_op_entry_q;

  logic                                      st_op_valid;
  gl_st_op_t                                 st_op;
  logic                                      st_op_stop;
  logic                                      st_res_valid;
  gl_st_res_t                                st_res;
  logic                                      st_inst_room;

  int unsigned                               st_asked;
  int unsigned                               st_locked;
  logic                                      st_waiting;
  logic                                      st_busy;  // an entry asks or waits
  logic        [     NumSt-1:0]              line_busy;  // another entry of the line is busy

  always_comb begin
    st_asked   = 0;
    st_locked  = 0;
    st_waiting = 1'b0;
    st_busy    = 1'b0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      st_asked += 32'(ent_q[i] == EntAsked);
      st_waiting |= ent_q[i] == EntWaiting;
      st_busy |= ent_q[i] == EntAsked || ent_q[i] == EntWaiting;
      line_busy[i] = 1'b0;
      for (int unsigned j = 0; j < NumSt; j++) begin
        if (j != i && ent_line_q[j] == ent_line_q[i]
            && (ent_q[j] == EntAsked || ent_q[j] == EntWaiting || ent_q[j] == EntLocked))
          line_busy[i] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      st_locked += 32'(slot_valid_q[s]);
    end
  end

  assign st_inst_room = st_asked + st_locked < NumStLocks;

  // load, ask, wake and unlock choices
  logic [IdxW-1:0] load_index;
  logic [IdxW-1:0] ask_index;
  logic            load;
  logic            ask;
  logic            ask_room;
  logic [IdxW-1:0] wake_index;
  logic            wake_store;

  assign load_index = stim_i[AtStore+4+:IdxW];
  assign ask_index  = stim_i[AtStore+4+IdxW+:IdxW];
  assign ask_room   = st_waiting ? st_asked + st_locked == 0 : st_asked + st_locked < NumStLocks;
  assign wake_index = stim_i[AtAmo+4+2+2+NarrowW+WayW+:IdxW];

  // ------------------------------------------------------------------------
  // ATOMIC UNIT
  // One op at a time, sent while no store op asks or waits, and no store op
  // is loaded while it is open. Store locks may still be held when it sends,
  // which is looser than the store buffer being empty.
  typedef enum logic [2:0] {
    AmoIdle,
    AmoOffer,   // offered, not yet taken
    AmoPipe,    // in the state pipe
    AmoAgain,   // retried or woken, to be sent again
    AmoWaiting  // target of an MSHR
  } amo_state_e;

  amo_state_e                amo_q;
  gl_amo_op_t                amo_op_q;
  logic                      rmw_q;
  logic        [NarrowW-1:0] rmw_line_q;
  logic        [   WayW-1:0] rmw_way_q;
  logic                      hold_q;
  logic        [NarrowW-1:0] hold_line_q;
  logic        [   WayW-1:0] hold_way_q;
  logic        [NarrowW-1:0] amo_line_q;

  logic                      amo_op_stop;
  logic                      amo_res_valid;
  gl_amo_res_t               amo_res;
  logic                      amo_open;
  logic                      amo_send;
  gl_amo_op_t                free_amo;

  assign amo_open = amo_q != AmoIdle;
  assign amo_send = stim_i[AtAmo] && amo_q == AmoIdle && !st_busy && !st_op_valid_q && !rmw_q;

  always_comb begin
    free_amo       = '0;
    free_amo.kind  = gl_amo_op_kind_e'(stim_i[AtAmo+4+:2]);
    free_amo.write = stim_i[AtAmo+4+2];
    free_amo.sc    = stim_i[AtAmo+4+3];
    free_amo.line  = narrow_line(stim_i[AtAmo+4+4+:NarrowW]);
    free_amo.way   = stim_i[AtAmo+4+4+NarrowW+:WayW];
  end

  // ------------------------------------------------------------------------
  // MSHRS AND FILL BUFFER
  // A store entry or the atomic unit that got a wait result is a waiting
  // target. The MSHRs show it on one fill buffer line of its line, or on one
  // upgrade, and keep it there until that install's inst_done_o. A target
  // shown nowhere may be woken at any time.
  typedef enum logic [1:0] {
    FbFree,
    FbOpen,     // allocated, not yet offered for install
    FbOffered,  // on the install channel
    FbInstall   // taken by the state pipe, until inst_done_o
  } fb_phase_e;

  fb_phase_e    [NumFb-1:0]              fb_phase_q;
  logic         [NumFb-1:0][NarrowW-1:0] fb_line_q;
  gl_perm_tgt_t [NumFb-1:0]              fb_perm_q;

  typedef enum logic [1:0] {
    UpgFree,
    UpgOffered,
    UpgInstall
  } upg_phase_e;

  upg_phase_e    [NumUpg-1:0]            upg_q;
  gl_perm_tgt_t  [NumUpg-1:0]            upg_perm_q;
  logic          [NumUpg-1:0][MshrW-1:0] upg_index_q;

  logic                                  chan_valid;
  gl_install_t                           chan;
  logic                                  inst_stop;
  logic                                  inst_done;
  gl_inst_kind_e                         inst_done_kind;
  logic          [ MshrW-1:0]            inst_done_index;
  logic                                  inst_done_taken;

  // targets shown on a fill buffer line or an upgrade
  logic          [   NumSt:0]            shown;

  function automatic logic [TgtW-1:0] perm_target(gl_perm_tgt_t perm);
    return perm.amo ? TgtW'(AmoTgt) : TgtW'(perm.entry[IdxW-1:0]);
  endfunction

  always_comb begin
    shown = '0;
    for (int unsigned e = 0; e < NumFb; e++) begin
      if (fb_phase_q[e] != FbFree && fb_perm_q[e].valid) shown[perm_target(fb_perm_q[e])] = 1'b1;
    end
    for (int unsigned u = 0; u < NumUpg; u++) begin
      if (upg_q[u] != UpgFree && upg_perm_q[u].valid) shown[perm_target(upg_perm_q[u])] = 1'b1;
    end
  end

  // a waiting target that is shown nowhere, and its line
  function automatic logic target_free(logic [TgtW-1:0] target);
    if (32'(target) == AmoTgt) return amo_q == AmoWaiting && !shown[AmoTgt];
    if (32'(target) > AmoTgt) return 1'b0;
    return ent_q[target[IdxW-1:0]] == EntWaiting && !shown[target];
  endfunction

  function automatic logic [NarrowW-1:0] target_line(logic [TgtW-1:0] target);
    if (32'(target) >= AmoTgt) return amo_line_q;
    return ent_line_q[target[IdxW-1:0]];
  endfunction

  function automatic gl_perm_tgt_t target_perm(logic [TgtW-1:0] target);
    gl_perm_tgt_t perm;
    perm       = '0;
    perm.valid = 1'b1;
    perm.amo   = 32'(target) >= AmoTgt;
    perm.entry = perm.amo ? '0 : StBufW'(target[IdxW-1:0]);
    return perm;
  endfunction

  // fill buffer line allocation
  logic [ FbW-1:0] alloc_fb;
  logic [TgtW-1:0] alloc_target;
  logic            alloc;
  logic            alloc_attach;

  assign alloc_fb = FbW'(32'(stim_i[AtFill+2+:FbW]) % NumFb);
  assign alloc_target = stim_i[AtFill+2+FbW+:TgtW];
  assign alloc = stim_i[AtFill] && fb_phase_q[alloc_fb] == FbFree;
  assign alloc_attach = stim_i[AtFill+1] && target_free(alloc_target);

  // install channel offer, held until taken
  logic                   chan_held_q;
  gl_install_t            chan_held_data_q;
  gl_install_t            free_chan;
  logic                   free_chan_valid;
  logic        [ FbW-1:0] offer_fb;
  logic        [TgtW-1:0] offer_target;
  logic                   offer_upgrade;
  logic                   offer_attach;

  assign offer_upgrade = stim_i[AtChan+1];
  assign offer_fb = FbW'(32'(stim_i[AtChan+3+:FbW]) % NumFb);
  assign offer_target = stim_i[AtChan+3+FbW+:TgtW];
  always_comb begin
    offer_attach = stim_i[AtChan+2] && target_free(offer_target);
    if (alloc && alloc_attach && alloc_target == offer_target) offer_attach = 1'b0;
  end

  // a new upgrade takes the first free slot and an MSHR that no other holds
  logic [NumUpg-1:0] upg_take;
  logic              upg_room;

  always_comb begin
    upg_take = '0;
    upg_room = 1'b1;
    for (int unsigned u = 0; u < NumUpg; u++) begin
      if (upg_q[u] == UpgFree && upg_take == '0) upg_take[u] = 1'b1;
      if (upg_q[u] != UpgFree && upg_index_q[u] == stim_i[AtChan+3+FbW+TgtW+:MshrW])
        upg_room = 1'b0;
    end
    if (upg_take == '0) upg_room = 1'b0;
  end

  always_comb begin
    free_chan       = '0;
    free_chan_valid = 1'b0;
    if (stim_i[AtChan]) begin
      if (!offer_upgrade) begin
        free_chan_valid = fb_phase_q[offer_fb] == FbOpen;
        free_chan.kind  = InstFill;
        free_chan.index = MshrW'(offer_fb);
        free_chan.line  = narrow_line(fb_line_q[offer_fb]);
        free_chan.grant = free_state(stim_i[AtChan+3+FbW+TgtW+MshrW+NarrowW+:3]);
      end else begin
        free_chan_valid = upg_room;
        free_chan.kind  = InstUpgrade;
        free_chan.index = stim_i[AtChan+3+FbW+TgtW+:MshrW];
        free_chan.grant = MoesiM;
        if (offer_attach) begin
          free_chan.line = narrow_line(target_line(offer_target));
          free_chan.perm = target_perm(offer_target);
        end else begin
          free_chan.line = narrow_line(stim_i[AtChan+3+FbW+TgtW+MshrW+:NarrowW]);
        end
      end
    end
  end

  // a target shown from this cycle is not woken in it
  logic [NumSt:0] attach_now;

  always_comb begin
    attach_now = '0;
    if (alloc && alloc_attach) attach_now[alloc_target] = 1'b1;
    if (!chan_held_q && free_chan.perm.valid) attach_now[offer_target] = 1'b1;
  end

  assign chan_valid = chan_held_q | free_chan_valid;
  assign chan = chan_held_q ? chan_held_data_q : free_chan;

  // ------------------------------------------------------------------------
  // STATE PIPE UNDER PROOF
  logic [NumLocks-1:0]            lock_valid;
  logic [NumLocks-1:0][LineW-1:0] lock_line;
  logic [NumLocks-1:0][ WayW-1:0] lock_way;

  always_comb begin
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      lock_valid[s] = slot_valid_q[s];
      lock_line[s]  = narrow_line(ent_line_q[slot_entry_q[s]]);
      lock_way[s]   = slot_way_q[s];
    end
    lock_valid[RmwSlot]  = rmw_q;
    lock_line[RmwSlot]   = narrow_line(rmw_line_q);
    lock_way[RmwSlot]    = rmw_way_q;
    lock_valid[HoldSlot] = hold_q;
    lock_line[HoldSlot]  = narrow_line(hold_line_q);
    lock_way[HoldSlot]   = hold_way_q;
  end

  always_comb begin
    st_op       = '0;
    st_op.line  = narrow_line(ent_line_q[st_op_entry_q]);
    st_op.entry = StBufW'(st_op_entry_q);
  end

  assign st_op_valid = st_op_valid_q;

  // free sources and views
  gl_snp_flit_t                             snoop;
  logic            [NumWays-1:0][ TagW-1:0] tag_row;
  gl_moesi_e       [NumWays-1:0]            state_row;
  logic            [NumWays-1:0]            owing_row;
  logic            [  NumFb-1:0]            fb_valid;
  logic            [  NumFb-1:0][LineW-1:0] fb_line;
  gl_moesi_e       [  NumFb-1:0]            fb_state;
  gl_perm_tgt_t    [  NumFb-1:0]            fb_perm;
  logic            [NumMshr-1:0]            mshr_valid;
  logic            [NumMshr-1:0][LineW-1:0] mshr_line;
  logic            [NumMshr-1:0]            mshr_upgrade;
  gl_rsp_in_flit_t                          wb_flit;

  always_comb begin
    snoop        = '0;
    snoop.op     = gl_snp_op_e'(stim_i[AtSnoop+1+:2] == 2'd3 ? 2'd0 : stim_i[AtSnoop+1+:2]);
    snoop.snp_id = stim_i[AtSnoop+3+:SnpIdW];
    snoop.line   = narrow_line(stim_i[AtSnoop+3+SnpIdW+:NarrowW]);
    for (int unsigned w = 0; w < NumWays; w++) begin
      tag_row[w]   = TagW'(stim_i[AtTags+8*w]);
      state_row[w] = free_state(stim_i[AtTags+8*w+1+:3]);
      owing_row[w] = &stim_i[AtTags+8*w+4+:4];
    end
    for (int unsigned e = 0; e < NumFb; e++) begin
      fb_valid[e] = fb_phase_q[e] != FbFree;
      fb_line[e]  = narrow_line(fb_line_q[e]);
      fb_state[e] = free_state(stim_i[AtFill+2+FbW+TgtW+NarrowW+4*e+:3]);
      fb_perm[e]  = fb_phase_q[e] != FbFree ? fb_perm_q[e] : '0;
    end
    for (int unsigned m = 0; m < NumMshr; m++) begin
      mshr_valid[m]   = &stim_i[AtMshr+(5+NarrowW)*m+:4];
      mshr_upgrade[m] = stim_i[AtMshr+(5+NarrowW)*m+4];
      mshr_line[m]    = narrow_line(stim_i[AtMshr+(5+NarrowW)*m+5+:NarrowW]);
    end
    wb_flit     = '0;
    wb_flit.op  = gl_rsp_in_op_e'(stim_i[AtMisc+12+CohReqCountW+:2]);
    wb_flit.txn = stim_i[AtMisc+12+CohReqCountW+2+:TxnW];
  end

  logic [CohReqCountW-1:0] req_count;

  assign req_count = stim_i[AtMisc+12+:CohReqCountW] > CohReqCountW'(CohReqDepth)
                   ? CohReqCountW'(CohReqDepth) : stim_i[AtMisc+12+:CohReqCountW];

  // Outputs that no property reads.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       snp_stop;
  logic                                       rsp_valid;
  gl_rsp_out_flit_t                           rsp;
  logic                                       req_valid;
  gl_req_flit_t                               req;
  logic                                       wb_stop;
  logic                                       dat_valid;
  gl_dat_out_flit_t                           dat;
  logic                                       perm_valid;
  gl_miss_req_t                               perm_req;
  logic                                       perm_handover;
  logic                                       amo_wb_done;
  logic                                       touch_valid;
  logic             [   LineW-1:0]            touch_line;
  logic                                       fb_snoop;
  logic             [   MshrW-1:0]            fb_snoop_index;
  gl_moesi_e                                  fb_snoop_state;
  logic                                       upg_convert;
  logic             [   MshrW-1:0]            upg_convert_index;
  logic             [   NumVb-1:0]            vb_valid;
  logic             [   NumVb-1:0][LineW-1:0] vb_line;
  logic                                       vb_busy;
  logic                                       sh_rd;
  logic             [    SetW-1:0]            sh_rd_set;
  logic                                       row_wr;
  logic             [    SetW-1:0]            row_wr_set;
  logic             [ NumWays-1:0][ TagW-1:0] row_wr_row;
  logic                                       state_wr;
  logic             [    SetW-1:0]            state_wr_set;
  logic             [    WayW-1:0]            state_wr_way;
  gl_moesi_e                                  state_wr_state;
  logic                                       state_wr_owing;
  logic                                       utag_wr;
  logic             [    SetW-1:0]            utag_wr_set;
  logic             [    WayW-1:0]            utag_wr_way;
  logic             [   UtagW-1:0]            utag_wr_hash;
  logic                                       plru_fill;
  logic             [    SetW-1:0]            plru_fill_set;
  logic             [    WayW-1:0]            plru_fill_way;
  logic             [    SetW-1:0]            plru_set;
  logic             [    SetW-1:0]            coh_state_set;
  logic                                       bank_req;
  logic                                       bank_write;
  logic             [    RowW-1:0]            bank_row;
  logic             [NumBanks-1:0][WordW-1:0] bank_wdata;
  logic                                       snp_wait;
  logic                                       evn_valid;
  gl_evn_t                                    evn;
  logic                                       notice_mark;
  logic                                       err_proto;
  /* verilator lint_on UNUSEDSIGNAL */

  gl_coh #(
    .Cfg(Cfg)
  ) u_coh (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .snp_valid_i        (stim_i[AtSnoop]),
    .snp_i              (snoop),
    .snp_stop_o         (snp_stop),
    .rsp_valid_o        (rsp_valid),
    .rsp_o              (rsp),
    .rsp_stop_i         (stim_i[AtMisc]),
    .req_valid_o        (req_valid),
    .req_o              (req),
    .req_stop_i         (stim_i[AtMisc+1]),
    .req_count_i        (req_count),
    .wb_valid_i         (stim_i[AtMisc+2]),
    .wb_i               (wb_flit),
    .wb_stop_o          (wb_stop),
    .dat_valid_o        (dat_valid),
    .dat_o              (dat),
    .dat_stop_i         (stim_i[AtMisc+3]),
    .inst_valid_i       (chan_valid),
    .inst_i             (chan),
    .inst_stop_o        (inst_stop),
    .inst_done_o        (inst_done),
    .inst_done_kind_o   (inst_done_kind),
    .inst_done_index_o  (inst_done_index),
    .inst_done_taken_o  (inst_done_taken),
    .fb_perm_i          (fb_perm),
    .st_op_valid_i      (st_op_valid),
    .st_op_i            (st_op),
    .st_op_stop_o       (st_op_stop),
    .st_res_valid_o     (st_res_valid),
    .st_res_o           (st_res),
    .st_inst_room_i     (st_inst_room),
    .perm_valid_o       (perm_valid),
    .perm_req_o         (perm_req),
    .perm_handover_o    (perm_handover),
    .perm_res_i         (gl_miss_res_e'(stim_i[AtMisc+4+:2])),
    .amo_op_valid_i     (amo_q == AmoOffer),
    .amo_op_i           (amo_op_q),
    .amo_op_stop_o      (amo_op_stop),
    .amo_res_valid_o    (amo_res_valid),
    .amo_res_o          (amo_res),
    .amo_wb_done_o      (amo_wb_done),
    .touch_valid_o      (touch_valid),
    .touch_line_o       (touch_line),
    .fb_valid_i         (fb_valid),
    .fb_line_i          (fb_line),
    .fb_state_i         (fb_state),
    .fb_data_i          ('0),
    .fb_utag_i          ('0),
    .fb_snoop_o         (fb_snoop),
    .fb_snoop_index_o   (fb_snoop_index),
    .fb_snoop_state_o   (fb_snoop_state),
    .mshr_valid_i       (mshr_valid),
    .mshr_line_i        (mshr_line),
    .mshr_upgrade_i     (mshr_upgrade),
    .upg_convert_o      (upg_convert),
    .upg_convert_index_o(upg_convert_index),
    .vb_valid_o         (vb_valid),
    .vb_line_o          (vb_line),
    .vb_busy_o          (vb_busy),
    .sh_rd_o            (sh_rd),
    .sh_rd_set_o        (sh_rd_set),
    .sh_rd_row_i        (tag_row),
    .row_wr_o           (row_wr),
    .row_wr_set_o       (row_wr_set),
    .row_wr_row_o       (row_wr_row),
    .state_wr_o         (state_wr),
    .state_wr_set_o     (state_wr_set),
    .state_wr_way_o     (state_wr_way),
    .state_wr_state_o   (state_wr_state),
    .state_wr_owing_o   (state_wr_owing),
    .utag_wr_o          (utag_wr),
    .utag_wr_set_o      (utag_wr_set),
    .utag_wr_way_o      (utag_wr_way),
    .utag_wr_hash_o     (utag_wr_hash),
    .plru_fill_o        (plru_fill),
    .plru_fill_set_o    (plru_fill_set),
    .plru_fill_way_o    (plru_fill_way),
    .plru_set_o         (plru_set),
    .plru_bits_i        (stim_i[AtTags+8*NumWays+:PlruW]),
    .coh_state_set_o    (coh_state_set),
    .coh_state_row_i    (state_row),
    .coh_owing_row_i    (owing_row),
    .bank_req_o         (bank_req),
    .bank_write_o       (bank_write),
    .bank_row_o         (bank_row),
    .bank_wdata_o       (bank_wdata),
    .bank_gnt_i         (stim_i[AtMisc+6]),
    .bank_rdata_i       ('0),
    .lock_valid_i       (lock_valid),
    .lock_line_i        (lock_line),
    .lock_way_i         (lock_way),
    .snp_wait_o         (snp_wait),
    .evn_valid_o        (evn_valid),
    .evn_o              (evn),
    .evn_stop_i         (stim_i[AtMisc+7]),
    .notice_mark_o      (notice_mark),
    .notice_clear_i     (stim_i[AtMisc+12+CohReqCountW+2+TxnW+:NumPipes]),
    .err_proto_o        (err_proto)
  );

  // ------------------------------------------------------------------------
  // RESULTS
  logic [      IdxW-1:0] res_index;
  logic                  st_res_bad;
  logic                  amo_res_bad;
  logic                  slot_short;
  logic                  done_bad;
  logic                  st_grant;
  logic                  amo_grant;
  logic [NumStLocks-1:0] slot_take;

  assign res_index = st_res.entry[IdxW-1:0];
  assign st_grant  = st_res_valid && st_res.kind == StGrant;
  assign amo_grant = amo_res_valid && amo_res.kind == AmoResGrant;

  // first free store slot for a grant
  always_comb begin
    slot_take = '0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      if (!slot_valid_q[s] && slot_take == '0) slot_take[s] = 1'b1;
    end
  end

  always_comb begin
    st_res_bad  = 1'b0;
    amo_res_bad = 1'b0;
    slot_short  = 1'b0;
    done_bad    = 1'b0;
    if (st_res_valid) begin
      if (32'(st_res.entry) >= NumSt) st_res_bad = 1'b1;
      else if (st_res.install) begin
        st_res_bad = st_res.kind != StGrant || ent_q[res_index] != EntWaiting
                     || !inst_done || !inst_done_taken;
      end else begin
        st_res_bad = ent_q[res_index] != EntAsked || st_op_valid_q && st_op_entry_q == res_index;
      end
      if (st_res.kind == StGrant && slot_take == '0) slot_short = 1'b1;
    end
    if (amo_res_valid) begin
      if (amo_res.install) begin
        amo_res_bad = amo_res.kind != AmoResGrant || amo_q != AmoWaiting
                      || !inst_done || !inst_done_taken;
      end else begin
        amo_res_bad = amo_q != AmoPipe;
      end
    end
    if (inst_done) begin
      if (inst_done_kind == InstFill) begin
        done_bad = 32'(inst_done_index) >= NumFb
                   || fb_phase_q[inst_done_index[FbW-1:0]] != FbInstall;
      end else begin
        done_bad = 1'b1;
        for (int unsigned u = 0; u < NumUpg; u++) begin
          if (upg_q[u] == UpgInstall && upg_index_q[u] == inst_done_index) done_bad = 1'b0;
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // HARNESS STATE
  logic st_op_fire;
  logic amo_op_fire;
  logic chan_fire;

  assign st_op_fire = st_op_valid && !st_op_stop;
  assign amo_op_fire = amo_q == AmoOffer && !amo_op_stop;
  assign chan_fire = chan_valid && !inst_stop;

  assign load = stim_i[AtStore] && ent_q[load_index] == EntFree && !amo_open;
  assign ask = stim_i[AtStore+1] && stim_i[AtWake+6] && ent_q[ask_index] == EntReady
               && !st_op_valid_q && !amo_open && !amo_send && !line_busy[ask_index] && ask_room;

  always_comb begin
    wake_store = stim_i[AtStore+2] && rare(stim_i[AtWake+:3]);
    wake_store = wake_store && target_free(TgtW'(wake_index)) && !attach_now[wake_index];
  end

  // store buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q         <= {NumSt{EntFree}};
      ent_line_q    <= '0;
      slot_valid_q  <= '0;
      slot_entry_q  <= '0;
      slot_way_q    <= '0;
      st_op_valid_q <= 1'b0;
      st_op_entry_q <= '0;
    end else begin
      if (load) begin
        ent_q[load_index]      <= EntReady;
        ent_line_q[load_index] <= stim_i[AtStore+4+2*IdxW+:NarrowW];
      end

      if (ask) begin
        ent_q[ask_index] <= EntAsked;
        st_op_valid_q    <= 1'b1;
        st_op_entry_q    <= ask_index;
      end else if (st_op_fire) begin
        st_op_valid_q <= 1'b0;
      end

      if (wake_store) ent_q[wake_index] <= EntReady;

      // a slot frees when the entry's write has landed
      for (int unsigned s = 0; s < NumStLocks; s++) begin
        if (slot_valid_q[s] && stim_i[AtStore+4+2*IdxW+NarrowW+s] && stim_i[AtWake+7]) begin
          slot_valid_q[s]        <= 1'b0;
          ent_q[slot_entry_q[s]] <= EntFree;
        end
      end

      if (st_res_valid && 32'(st_res.entry) < NumSt) begin
        case (st_res.kind)
          StGrant: begin
            ent_q[res_index] <= EntLocked;
            for (int unsigned s = 0; s < NumStLocks; s++) begin
              if (slot_take[s]) begin
                slot_valid_q[s] <= 1'b1;
                slot_entry_q[s] <= res_index;
                slot_way_q[s]   <= st_res.way;
              end
            end
          end
          StWait:  ent_q[res_index] <= EntWaiting;
          default: ent_q[res_index] <= EntReady;
        endcase
      end
    end
  end

  // atomic unit
  logic amo_release;
  logic hold_close;
  logic wake_amo;

  assign amo_release = rmw_q && stim_i[AtAmo+1] && stim_i[AtWake+8];
  assign hold_close  = hold_q && stim_i[AtAmo+2] && stim_i[AtWake+9];

  always_comb begin
    wake_amo = rare(stim_i[AtWake+3+:3]) && target_free(TgtW'(AmoTgt));
    wake_amo = wake_amo && !attach_now[AmoTgt];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_q       <= AmoIdle;
      amo_op_q    <= '0;
      amo_line_q  <= '0;
      rmw_q       <= 1'b0;
      rmw_line_q  <= '0;
      rmw_way_q   <= '0;
      hold_q      <= 1'b0;
      hold_line_q <= '0;
      hold_way_q  <= '0;
    end else begin
      if (amo_release) rmw_q <= 1'b0;
      if (hold_close) hold_q <= 1'b0;

      // a CBO or flush-all closes the window when it starts
      if (amo_send) begin
        amo_q      <= AmoOffer;
        amo_op_q   <= free_amo;
        amo_line_q <= stim_i[AtAmo+4+4+:NarrowW];
        if (free_amo.kind != AmoOpUnique) hold_q <= 1'b0;
      end else if (amo_op_fire) begin
        amo_q <= AmoPipe;
      end else if (amo_q == AmoAgain && stim_i[AtAmo+3]) begin
        amo_q <= AmoOffer;
      end else if (wake_amo) begin
        amo_q <= AmoAgain;
      end

      if (amo_res_valid) begin
        case (amo_res.kind)
          AmoResGrant: begin
            amo_q      <= AmoIdle;
            rmw_q      <= 1'b1;
            rmw_line_q <= amo_line_q;
            rmw_way_q  <= amo_res.way;
            // an LR opens its window, an SC or AMO on the held line closes it
            if (!amo_op_q.write) begin
              hold_q      <= 1'b1;
              hold_line_q <= amo_line_q;
              hold_way_q  <= amo_res.way;
            end else if (hold_line_q == amo_line_q) begin
              hold_q <= 1'b0;
            end
          end
          AmoResWait:  amo_q <= AmoWaiting;
          AmoResRetry: amo_q <= AmoAgain;
          default:     amo_q <= AmoIdle;
        endcase
      end
    end
  end

  // fill buffer lines, upgrade and install channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_phase_q       <= {NumFb{FbFree}};
      fb_line_q        <= '0;
      fb_perm_q        <= '0;
      upg_q            <= {NumUpg{UpgFree}};
      upg_perm_q       <= '0;
      upg_index_q      <= '0;
      chan_held_q      <= 1'b0;
      chan_held_data_q <= '0;
    end else begin
      chan_held_q      <= chan_valid && inst_stop;
      chan_held_data_q <= chan;

      if (alloc) begin
        fb_phase_q[alloc_fb] <= FbOpen;
        if (alloc_attach) begin
          fb_line_q[alloc_fb] <= target_line(alloc_target);
          fb_perm_q[alloc_fb] <= target_perm(alloc_target);
        end else begin
          fb_line_q[alloc_fb] <= stim_i[AtFill+2+FbW+TgtW+:NarrowW];
          fb_perm_q[alloc_fb] <= '0;
        end
      end

      if (free_chan_valid && !chan_held_q) begin
        if (free_chan.kind == InstFill) begin
          fb_phase_q[free_chan.index[FbW-1:0]] <= FbOffered;
        end else begin
          for (int unsigned u = 0; u < NumUpg; u++) begin
            if (upg_take[u]) begin
              upg_q[u]       <= UpgOffered;
              upg_perm_q[u]  <= free_chan.perm;
              upg_index_q[u] <= free_chan.index;
            end
          end
        end
      end

      if (chan_fire) begin
        if (chan.kind == InstFill) fb_phase_q[chan.index[FbW-1:0]] <= FbInstall;
        for (int unsigned u = 0; u < NumUpg; u++) begin
          if (chan.kind == InstUpgrade && (chan_held_q ? upg_q[u] == UpgOffered : upg_take[u]))
            upg_q[u] <= UpgInstall;
        end
      end

      // the fill buffer line frees in the cycle after inst_done_o
      if (inst_done) begin
        if (inst_done_kind == InstFill) fb_phase_q[inst_done_index[FbW-1:0]] <= FbFree;
        for (int unsigned u = 0; u < NumUpg; u++) begin
          if (inst_done_kind == InstUpgrade && upg_q[u] == UpgInstall
              && upg_index_q[u] == inst_done_index)
            upg_q[u] <= UpgFree;
        end
      end
    end
  end

  // ------------------------------------------------------------------------
  // ONE OWNER PER LINE
  // The atomic unit's two slots may share a line (an LR's read lock and its
  // window), so every pair with a store slot is checked.
  logic lock_shared;

  always_comb begin
    lock_shared = 1'b0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      for (int unsigned k = s + 1; k < NumLocks; k++) begin
        if (lock_valid[s] && lock_valid[k] && lock_line[s] == lock_line[k]) lock_shared = 1'b1;
      end
    end
  end

  // HELPER INVARIANTS
  // They tie the harness's owners and fill buffer lines to each other and to
  // the install passes in the unit, so that induction starts only from states
  // that agree. They are asserted like the rest.
  logic owner_bad;
  logic shown_bad;
  logic fill_bad;
  logic track_bad;
  logic pipe_bad;
  logic chan_bad;

  localparam int unsigned BqDepth = NumFb + NumVb + Cfg.NumSnpDataBuf;
  localparam int unsigned NumStages = 3;

  // Phases of gl_coh_track, repeated because Verilator cannot name an enum
  // item through the hierarchy.
  localparam logic [2:0] FbIdlePhase = 3'd0;
  localparam logic [2:0] FbPass1Phase = 3'd2;
  localparam logic [2:0] FbWritePhase = 3'd3;
  localparam logic [2:0] FbPass2Phase = 3'd5;

  // replay register, T1 and T2 of the state pipe
  logic         [NumStages-1:0]             stage_valid;
  gl_coh_op_e   [NumStages-1:0]             stage_kind;
  logic         [NumStages-1:0][ LineW-1:0] stage_line;
  logic         [NumStages-1:0][StBufW-1:0] stage_entry;
  logic         [NumStages-1:0][ MshrW-1:0] stage_index;
  gl_perm_tgt_t [NumStages-1:0]             stage_perm;
  gl_amo_op_t   [NumStages-1:0]             stage_amo;

  always_comb begin
    stage_valid[0] = u_coh.u_admit.replay_valid_q;
    stage_kind[0] = u_coh.u_admit.replay_q.kind;
    stage_line[0] = u_coh.u_admit.replay_q.line;
    stage_entry[0] = u_coh.u_admit.replay_q.entry;
    stage_index[0] = u_coh.u_admit.replay_q.index;
    stage_perm[0] = u_coh.u_admit.replay_q.perm;
    stage_amo[0] = '{
        kind: u_coh.u_admit.replay_q.amo,
        write: u_coh.u_admit.replay_q.write,
        sc: u_coh.u_admit.replay_q.sc,
        line: u_coh.u_admit.replay_q.line,
        way: u_coh.u_admit.replay_q.way
    };
    stage_valid[1] = u_coh.u_decide.t1_valid_q;
    stage_kind[1] = u_coh.u_decide.t1_q.kind;
    stage_line[1] = u_coh.u_decide.t1_q.line;
    stage_entry[1] = u_coh.u_decide.t1_q.entry;
    stage_index[1] = u_coh.u_decide.t1_q.index;
    stage_perm[1] = u_coh.u_decide.t1_q.perm;
    stage_amo[1] = '{
        kind: u_coh.u_decide.t1_q.amo,
        write: u_coh.u_decide.t1_q.write,
        sc: u_coh.u_decide.t1_q.sc,
        line: u_coh.u_decide.t1_q.line,
        way: u_coh.u_decide.t1_q.way
    };
    stage_valid[2] = u_coh.u_write.t2_valid_q;
    stage_kind[2] = u_coh.u_write.t2_q.kind;
    stage_line[2] = u_coh.u_write.t2_q.line;
    stage_entry[2] = u_coh.u_write.t2_q.entry;
    stage_index[2] = u_coh.u_write.t2_q.index;
    stage_perm[2] = u_coh.u_write.t2_q.perm;
    stage_amo[2] = '{
        kind: u_coh.u_write.t2_q.amo,
        write: u_coh.u_write.t2_q.write,
        sc: u_coh.u_write.t2_q.sc,
        line: u_coh.u_write.t2_q.line,
        way: u_coh.u_write.t2_q.way
    };
  end

  always_comb begin
    logic [NumSt:0] seen;
    logic [NumFb-1:0] fills;
    logic [NumSt:0] ops;
    logic [NumFb-1:0] passes;
    logic [NumUpg-1:0] upgrades;
    logic store_passes;
    int unsigned offered;
    owner_bad = 1'b0;
    shown_bad = 1'b0;
    fill_bad  = 1'b0;
    track_bad = 1'b0;
    pipe_bad  = 1'b0;
    chan_bad  = 1'b0;

    // store entries, slots and the atomic unit
    if (st_asked + st_locked > NumStLocks) owner_bad = 1'b1;
    if (st_op_valid_q && ent_q[st_op_entry_q] != EntAsked) owner_bad = 1'b1;
    if (amo_open && (st_busy || rmw_q)) owner_bad = 1'b1;
    for (int unsigned i = 0; i < NumSt; i++) begin
      logic held;
      held = 1'b0;
      if (ent_q[i] > EntLocked) owner_bad = 1'b1;
      if (ent_q[i] != EntFree && ent_q[i] != EntReady && line_busy[i]) owner_bad = 1'b1;
      for (int unsigned s = 0; s < NumStLocks; s++) begin
        if (slot_valid_q[s] && slot_entry_q[s] == IdxW'(i)) held = 1'b1;
      end
      if (held != (ent_q[i] == EntLocked)) owner_bad = 1'b1;
      if (ent_q[i] == EntWaiting && (rmw_q && rmw_line_q == ent_line_q[i]
                                     || hold_q && hold_line_q == ent_line_q[i]))
        owner_bad = 1'b1;
    end
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      for (int unsigned t = s + 1; t < NumStLocks; t++) begin
        if (slot_valid_q[s] && slot_valid_q[t] && slot_entry_q[s] == slot_entry_q[t])
          owner_bad = 1'b1;
      end
      if (amo_q == AmoWaiting && slot_valid_q[s] && ent_line_q[slot_entry_q[s]] == amo_line_q)
        owner_bad = 1'b1;
    end
    if (amo_q > AmoWaiting) owner_bad = 1'b1;
    if (amo_op_q.line != narrow_line(amo_line_q)) owner_bad = 1'b1;

    // a target is shown at most once, while it waits, on a line of its own
    seen = '0;
    for (int unsigned e = 0; e < NumFb; e++) begin
      if (fb_phase_q[e] != FbFree && fb_perm_q[e].valid) begin
        if (!fb_perm_q[e].amo && 32'(fb_perm_q[e].entry) >= NumSt) shown_bad = 1'b1;
        if (fb_perm_q[e].amo && fb_perm_q[e].entry != '0) shown_bad = 1'b1;
        if (seen[perm_target(fb_perm_q[e])]) shown_bad = 1'b1;
        seen[perm_target(fb_perm_q[e])] = 1'b1;
        if (fb_line_q[e] != target_line(perm_target(fb_perm_q[e]))) shown_bad = 1'b1;
      end
    end
    for (int unsigned u = 0; u < NumUpg; u++) begin
      if (upg_q[u] != UpgFree && upg_perm_q[u].valid) begin
        if (!upg_perm_q[u].amo && 32'(upg_perm_q[u].entry) >= NumSt) shown_bad = 1'b1;
        if (upg_perm_q[u].amo && upg_perm_q[u].entry != '0) shown_bad = 1'b1;
        if (seen[perm_target(upg_perm_q[u])]) shown_bad = 1'b1;
        seen[perm_target(upg_perm_q[u])] = 1'b1;
      end
    end
    for (int unsigned t = 0; t <= NumSt; t++) begin
      if (seen[t] && !(t == AmoTgt ? amo_q == AmoWaiting : ent_q[t] == EntWaiting))
        shown_bad = 1'b1;
    end

    // install passes in the unit against the harness's lines, and at most one
    // fill write queued per line, in its write phase
    fills = '0;
    for (int unsigned o = 0; o < BqDepth; o++) begin
      int unsigned slot;
      slot = (32'(u_coh.u_buf.u_bank_queue.rd_ptr_q) + o) % BqDepth;
      if (o < 32'(u_coh.u_buf.u_bank_queue.count_q)
          && !u_coh.u_buf.u_bank_queue.mem_q[slot].snoop
          && !u_coh.u_buf.u_bank_queue.mem_q[slot].rdvb) begin
        if (32'(u_coh.u_buf.u_bank_queue.mem_q[slot].fb) >= NumFb) begin
          fill_bad = 1'b1;
        end else begin
          if (fills[u_coh.u_buf.u_bank_queue.mem_q[slot].fb[FbW-1:0]]) fill_bad = 1'b1;
          fills[u_coh.u_buf.u_bank_queue.mem_q[slot].fb[FbW-1:0]] = 1'b1;
        end
      end
    end
    if (32'(u_coh.u_buf.u_bank_queue.count_q) > BqDepth
        || 32'(u_coh.u_buf.u_bank_queue.rd_ptr_q) >= BqDepth
        || 32'(u_coh.u_buf.u_bank_queue.wr_ptr_q)
           != (32'(u_coh.u_buf.u_bank_queue.rd_ptr_q) + 32'(u_coh.u_buf.u_bank_queue.count_q))
              % BqDepth)
      fill_bad = 1'b1;

    if (u_coh.st_grant_t2_q != (stage_valid[2] && stage_perm[2].valid && !stage_perm[2].amo
                                && (stage_kind[2] == OpFillDone || stage_kind[2] == OpUpgrade)))
      pipe_bad = 1'b1;

    // only snoops wait in the slots
    for (int unsigned l = 0; l < NumLocks; l++) begin
      if (u_coh.u_admit.slot_valid_q[l]
          && (u_coh.u_admit.slot_q[l].kind != OpSnoop || u_coh.u_admit.slot_q[l].perm.valid))
        pipe_bad = 1'b1;
    end

    // store and atomic ops and granting passes in the pipe
    ops          = '0;
    passes       = '0;
    upgrades     = '0;
    store_passes = 1'b0;
    for (int unsigned x = 0; x < NumStages; x++) begin
      if (stage_valid[x] && stage_kind[x] == OpStore) begin
        if (32'(stage_entry[x]) >= NumSt) begin
          pipe_bad = 1'b1;
        end else begin
          if (ent_q[stage_entry[x][IdxW-1:0]] != EntAsked) pipe_bad = 1'b1;
          if (st_op_valid_q && st_op_entry_q == stage_entry[x][IdxW-1:0]) pipe_bad = 1'b1;
          if (stage_line[x] != narrow_line(ent_line_q[stage_entry[x][IdxW-1:0]])) pipe_bad = 1'b1;
          if (ops[stage_entry[x][IdxW-1:0]]) pipe_bad = 1'b1;
          ops[stage_entry[x][IdxW-1:0]] = 1'b1;
        end
      end
      if (stage_valid[x] && stage_kind[x] == OpAmo) begin
        if (amo_q != AmoPipe || stage_amo[x] != amo_op_q || ops[AmoTgt]) pipe_bad = 1'b1;
        ops[AmoTgt] = 1'b1;
      end
      if (stage_valid[x] && (stage_kind[x] == OpFill || stage_kind[x] == OpFillDone)) begin
        if (32'(stage_index[x]) >= NumFb || passes[stage_index[x][FbW-1:0]]
            || 3'(u_coh.u_track.fb_phase_q[stage_index[x][FbW-1:0]])
               != (stage_kind[x] == OpFill ? FbPass1Phase : FbPass2Phase))
          pipe_bad = 1'b1;
        passes[stage_index[x][FbW-1:0]] = 1'b1;
      end
      if (stage_valid[x] && stage_kind[x] == OpUpgrade) begin
        logic matched;
        matched = 1'b0;
        for (int unsigned u = 0; u < NumUpg; u++) begin
          if (upg_q[u] == UpgInstall && upg_index_q[u] == stage_index[x]) begin
            matched = 1'b1;
            if (upgrades[u]) pipe_bad = 1'b1;
            if ((upg_perm_q[u].valid || stage_perm[x].valid) && upg_perm_q[u] != stage_perm[x])
              pipe_bad = 1'b1;
            upgrades[u] = 1'b1;
          end
        end
        if (!matched) pipe_bad = 1'b1;
      end
      if (stage_valid[x] && stage_perm[x].valid && stage_kind[x] != OpFillDone
          && stage_kind[x] != OpUpgrade)
        pipe_bad = 1'b1;

      // a pass that grants a store entry holds the slot reservation
      if (stage_valid[x] && (stage_kind[x] == OpFillDone || stage_kind[x] == OpUpgrade)
          && stage_perm[x].valid && !stage_perm[x].amo) begin
        if (!u_coh.st_grant_busy_q || store_passes || st_asked + st_locked >= NumStLocks)
          pipe_bad = 1'b1;
        store_passes = 1'b1;
      end
      if (stage_valid[x] && (stage_kind[x] == OpFillDone || stage_kind[x] == OpUpgrade)
          && stage_perm[x].valid) begin
        if (stage_kind[x] == OpFillDone
            && (32'(stage_index[x]) >= NumFb || fb_phase_q[stage_index[x][FbW-1:0]] != FbInstall
                || fb_perm_q[stage_index[x][FbW-1:0]] != stage_perm[x]))
          pipe_bad = 1'b1;
      end
    end
    for (int unsigned e = 0; e < NumFb; e++) begin
      if (fills[e] && 3'(u_coh.u_track.fb_phase_q[e]) != FbWritePhase) fill_bad = 1'b1;
      if (3'(u_coh.u_track.fb_phase_q[e]) > FbPass2Phase) track_bad = 1'b1;
      if ((3'(u_coh.u_track.fb_phase_q[e]) != FbIdlePhase) != (fb_phase_q[e] == FbInstall))
        track_bad = 1'b1;
      if (fb_phase_q[e] == FbOffered
          && !(chan_held_q && chan_held_data_q.kind == InstFill
               && chan_held_data_q.index == MshrW'(e)))
        chan_bad = 1'b1;
    end
    offered = 0;
    for (int unsigned u = 0; u < NumUpg; u++) begin
      if (upg_q[u] == UpgOffered) begin
        offered++;
        if (!(chan_held_q && chan_held_data_q.kind == InstUpgrade
              && chan_held_data_q.perm == upg_perm_q[u]
              && chan_held_data_q.index == upg_index_q[u]))
          chan_bad = 1'b1;
      end
      if (upg_q[u] > UpgInstall) chan_bad = 1'b1;
      for (int unsigned v = u + 1; v < NumUpg; v++) begin
        if (upg_q[u] != UpgFree && upg_q[v] != UpgFree && upg_index_q[u] == upg_index_q[v])
          chan_bad = 1'b1;
      end
    end
    if (chan_held_q) begin
      if (chan_held_data_q.kind == InstFill) begin
        if (32'(chan_held_data_q.index) >= NumFb
            || fb_phase_q[chan_held_data_q.index[FbW-1:0]] != FbOffered
            || chan_held_data_q.line != narrow_line(
                fb_line_q[chan_held_data_q.index[FbW-1:0]]
            ) || chan_held_data_q.perm != '0)
          chan_bad = 1'b1;
      end else if (offered != 1) begin
        chan_bad = 1'b1;
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_one_lock_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_shared);

  a_store_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !st_res_bad);

  a_amo_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !amo_res_bad);

  a_store_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_short);

  a_install_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_bad);

  a_owners_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_bad);

  a_shown_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shown_bad);

  a_fills_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_bad);

  a_passes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_bad);

  a_pipe_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pipe_bad);

  a_channel_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chan_bad);
`else
  a_one_lock_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_shared);

  a_store_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_res_valid |-> !st_res_bad);

  a_amo_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_res_valid |-> !amo_res_bad);

  a_store_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      st_res_valid && st_res.kind == StGrant |-> !slot_short);

  a_install_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inst_done |-> !done_bad);

  a_owners_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owner_bad);

  a_shown_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shown_bad);

  a_fills_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_bad);

  a_passes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_bad);

  a_pipe_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pipe_bad);

  a_channel_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chan_bad);

  // A run that never met a lock of the other owner, or never granted from
  // an install, proved little.
  logic amo_line_st_locked;
  logic st_line_amo_locked;

  always_comb begin
    amo_line_st_locked = 1'b0;
    st_line_amo_locked = 1'b0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      if (slot_valid_q[s] && ent_line_q[slot_entry_q[s]] == amo_line_q) amo_line_st_locked = 1'b1;
    end
    if ((rmw_q && rmw_line_q == ent_line_q[res_index])
        || (hold_q && hold_line_q == ent_line_q[res_index]))
      st_line_amo_locked = 1'b1;
  end

  int unsigned amo_retried_by_store;
  int unsigned store_retried_by_amo;
  int unsigned store_installs;
  int unsigned amo_installs;
  int unsigned both_locked;
  int unsigned two_upgrades;
  int unsigned upgrades_taken;

  always_comb begin
    upgrades_taken = 0;
    for (int unsigned u = 0; u < NumUpg; u++) upgrades_taken += 32'(upg_q[u] == UpgInstall);
  end

  initial begin
    amo_retried_by_store = 0;
    store_retried_by_amo = 0;
    store_installs       = 0;
    amo_installs         = 0;
    both_locked          = 0;
    two_upgrades         = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (amo_res_valid && amo_res.kind == AmoResRetry && amo_op_q.kind == AmoOpUnique
          && amo_line_st_locked)
        amo_retried_by_store <= amo_retried_by_store + 1;
      if (st_res_valid && !st_res.install && st_res.kind == StRetry && st_line_amo_locked)
        store_retried_by_amo <= store_retried_by_amo + 1;
      if (st_grant && st_res.install) store_installs <= store_installs + 1;
      if (amo_grant && amo_res.install) amo_installs <= amo_installs + 1;
      if (slot_valid_q != '0 && rmw_q) both_locked <= both_locked + 1;
      if (upgrades_taken >= 2) two_upgrades <= two_upgrades + 1;
    end
  end

  final begin
    $display("%m: %0d atomic and %0d store retries on the other's lock", amo_retried_by_store,
             store_retried_by_amo);
    $display("%m: %0d store and %0d atomic install grants, %0d cycles with both locked",
             store_installs, amo_installs, both_locked);
    $display("%m: %0d cycles with two or more upgrades taken", two_upgrades);
    if (amo_retried_by_store == 0 || store_retried_by_amo == 0)
      $error("no op was retried on the other owner's lock");
    if (store_installs == 0 || amo_installs == 0)
      $error("a store or atomic install grant is missing");
    if (both_locked == 0) $error("the two owners never held locks at once");
    if (two_upgrades == 0) $error("two upgrades were never taken at once");
  end
`endif

endmodule
