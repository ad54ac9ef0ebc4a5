// Proof harness of the miss file: one holder per line among MSHRs, queue and fill buffer.
module gl_formal_mshr
  import gl_pkg::*;
#(
  parameter int unsigned NarrowLines = 0,  // draw lines from a small set, for simulation
  parameter int unsigned StimW = 1024
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam gl_cfg_t Cfg = GlCfgSmall;
  localparam int unsigned NumPipes = Cfg.NumLdPipes;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumFb = Cfg.NumFillBuf;
  localparam int unsigned NumVb = Cfg.NumVictBuf;
  localparam int unsigned NumSt = Cfg.NumStBuf;
  localparam int unsigned NumPend = Cfg.NumPendMiss;
  localparam int unsigned IdxW = $clog2(NumMshr);
  localparam int unsigned NarrowW = 4;

  // STIMULUS FIELDS
  localparam int unsigned MissReqW = $bits(gl_miss_req_t);
  localparam int unsigned KillW = $bits(gl_ld_kill_t);
  localparam int unsigned AtMiss = 1;
  localparam int unsigned AtPerm = AtMiss + NumPipes * (MissReqW + 1);
  localparam int unsigned AtVictim = AtPerm + MissReqW + 1;
  localparam int unsigned AtKill = AtVictim + NumVb * (LineW + 1);
  localparam int unsigned AtStop = AtKill + KillW + 3;
  localparam int unsigned AtDat = AtStop + NumPipes + 3;
  localparam int unsigned AtComp = AtDat + IdxW + 6;
  localparam int unsigned AtDone = AtComp + IdxW + 1;
  localparam int unsigned AtSnoop = AtDone + IdxW + 2;
  localparam int unsigned AtConvert = AtSnoop + MshrW + 4;
  localparam int unsigned AtData = AtConvert + MshrW + 2;
  localparam int unsigned StimUsed = AtData + BeatW;

  if (StimW < StimUsed) begin : g_stim_check
    $error("gl_formal_mshr needs StimW of at least %0d", StimUsed);
  end

  function automatic logic [LineW-1:0] line_of(logic [LineW-1:0] free_line);
    if (NarrowLines != 0) return LineW'(free_line[NarrowW-1:0]);
    return free_line;
  endfunction

  // Rare events in simulation take three free bits, which the proof does not mind.
  function automatic logic rare(logic [2:0] bits);
    return &bits;
  endfunction

  // MISSES, VICTIMS, KILLS AND STOPS
  // A load pipe misses with a load target for a read, and the permission port
  // carries store and atomic targets.
  logic         [NumPipes-1:0]            miss_valid;
  gl_miss_req_t [NumPipes-1:0]            miss_req;
  logic                                   perm_valid;
  gl_miss_req_t                           perm_req;
  logic         [   NumVb-1:0]            vb_valid;
  logic         [   NumVb-1:0][LineW-1:0] vb_line;
  logic                                   kill_valid;
  gl_ld_kill_t                            kill;
  logic         [NumPipes-1:0]            fill_stop;
  logic                                   req_stop;
  logic                                   ack_stop;
  logic                                   inst_stop;

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      miss_valid[p]          = stim_i[AtMiss+p*(MissReqW+1)];
      miss_req[p]            = stim_i[AtMiss+p*(MissReqW+1)+1+:MissReqW];
      miss_req[p].line       = line_of(miss_req[p].line);
      miss_req[p].unique_req = 1'b0;
      miss_req[p].upgrade    = 1'b0;
      miss_req[p].tgt.kind   = TgtLoad;
    end
    perm_valid        = stim_i[AtPerm];
    perm_req          = stim_i[AtPerm+1+:MissReqW];
    perm_req.line     = line_of(perm_req.line);
    perm_req.tgt.kind = perm_req.tgt.kind[0] ? TgtAmo : TgtStore;
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_valid[v] = rare(stim_i[AtVictim+v*(LineW+1)+:3]);
      vb_line[v]  = line_of(stim_i[AtVictim+v*(LineW+1)+1+:LineW]);
    end
    kill_valid = rare(stim_i[AtKill+:3]);
    kill       = stim_i[AtKill+3+:KillW];
    fill_stop  = stim_i[AtStop+:NumPipes];
    req_stop   = stim_i[AtStop+NumPipes];
    ack_stop   = stim_i[AtStop+NumPipes+1];
    inst_stop  = stim_i[AtStop+NumPipes+2];
  end

  // UNIT UNDER PROOF
  logic                                          dat_valid;
  gl_dat_in_flit_t                               dat_flit;
  logic                                          dat_stop;
  logic                                          dat_err_valid;
  logic             [    TxnW-1:0]               dat_err_txn;
  logic                                          dat_err_beat;
  logic                                          comp_valid;
  gl_rsp_in_flit_t                               comp_flit;
  logic                                          comp_stop;
  logic                                          req_valid;
  gl_req_flit_t                                  req_flit;
  logic                                          ack_valid;
  gl_rsp_out_flit_t                              ack_flit;
  logic                                          inst_valid;
  gl_install_t                                   inst;
  logic                                          inst_done;
  gl_inst_kind_e                                 inst_done_kind;
  logic             [   MshrW-1:0]               inst_done_index;
  logic                                          fb_snoop;
  logic             [   MshrW-1:0]               fb_snoop_index;
  gl_moesi_e                                     fb_snoop_state;
  logic                                          upg_convert;
  logic             [   MshrW-1:0]               upg_convert_index;

  gl_miss_res_e     [NumPipes-1:0]               miss_res;
  gl_miss_res_e                                  perm_res;
  logic             [NumPipes-1:0]               fill_valid;
  gl_fill_rsp_t     [NumPipes-1:0]               fill_rsp;
  logic             [   NumFb-1:0]               fb_valid;
  logic             [   NumFb-1:0][   LineW-1:0] fb_line;
  gl_moesi_e        [   NumFb-1:0]               fb_state;
  logic             [   NumFb-1:0][LineBits-1:0] fb_data;
  logic             [ NumMshr-1:0]               mshr_valid;
  logic             [ NumMshr-1:0][   LineW-1:0] mshr_line;
  logic             [ NumMshr-1:0]               mshr_upgrade;
  logic             [   NumSt-1:0]               st_wake;
  logic             [   NumSt-1:0]               st_wake_err;
  logic                                          amo_wake;
  logic                                          amo_wake_err;
  logic                                          busy;
  logic                                          err_fill;
  logic             [   LineW-1:0]               err_fill_line;
  logic                                          err_proto;
  logic             [   NumFb-1:0][   UtagW-1:0] fb_utag;

  gl_mshr #(
    .Cfg(Cfg)
  ) u_mshr (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .miss_valid_i       (miss_valid),
    .miss_req_i         (miss_req),
    .miss_res_o         (miss_res),
    .perm_valid_i       (perm_valid),
    .perm_req_i         (perm_req),
    .perm_res_o         (perm_res),
    .vb_valid_i         (vb_valid),
    .vb_line_i          (vb_line),
    .ld_kill_valid_i    (kill_valid),
    .ld_kill_i          (kill),
    .fill_valid_o       (fill_valid),
    .fill_rsp_o         (fill_rsp),
    .fill_stop_i        (fill_stop),
    .req_valid_o        (req_valid),
    .req_flit_o         (req_flit),
    .req_stop_i         (req_stop),
    .dat_valid_i        (dat_valid),
    .dat_flit_i         (dat_flit),
    .dat_stop_o         (dat_stop),
    .dat_err_valid_i    (dat_err_valid),
    .dat_err_txn_i      (dat_err_txn),
    .dat_err_beat_i     (dat_err_beat),
    .comp_valid_i       (comp_valid),
    .comp_flit_i        (comp_flit),
    .comp_stop_o        (comp_stop),
    .ack_valid_o        (ack_valid),
    .ack_flit_o         (ack_flit),
    .ack_stop_i         (ack_stop),
    .inst_valid_o       (inst_valid),
    .inst_o             (inst),
    .inst_stop_i        (inst_stop),
    .inst_done_i        (inst_done),
    .inst_done_kind_i   (inst_done_kind),
    .inst_done_index_i  (inst_done_index),
    .fb_valid_o         (fb_valid),
    .fb_line_o          (fb_line),
    .fb_state_o         (fb_state),
    .fb_data_o          (fb_data),
    .fb_utag_o          (fb_utag),
    .fb_snoop_i         (fb_snoop),
    .fb_snoop_index_i   (fb_snoop_index),
    .fb_snoop_state_i   (fb_snoop_state),
    .mshr_valid_o       (mshr_valid),
    .mshr_line_o        (mshr_line),
    .mshr_upgrade_o     (mshr_upgrade),
    .upg_convert_i      (upg_convert),
    .upg_convert_index_i(upg_convert_index),
    .st_wake_o          (st_wake),
    .st_wake_err_o      (st_wake_err),
    .amo_wake_o         (amo_wake),
    .amo_wake_err_o     (amo_wake_err),
    .busy_o             (busy),
    .err_fill_o         (err_fill),
    .err_fill_line_o    (err_fill_line),
    .err_proto_o        (err_proto)
  );

  // HOME
  // The home answers only what was sent on REQ: a read with CompData, an
  // upgrade with Comp while the MSHR still shows an upgrade, or with CompData
  // once a conversion has cleared it.
  // The two beats of one CompData go back to back, the requested beat first,
  // with one grant (S, E or M) and one error flag. Grant, error, data, choice
  // of transaction and timing are free.
  logic            [NumMshr-1:0]               home_open_q;
  logic            [NumMshr-1:0]               home_upgrade_q;
  logic            [NumMshr-1:0]               home_crit_q;
  logic            [NumMshr-1:0][NumBeats-1:0] home_beat_q;
  logic                                        home_mid_q;  // one beat of a line sent
  logic            [   IdxW-1:0]               home_mid_index_q;
  gl_moesi_e                                   home_mid_grant_q;
  logic                                        home_mid_error_q;

  logic                                        req_fire;
  logic            [   IdxW-1:0]               req_index;
  logic                                        dat_free_valid;
  gl_dat_in_flit_t                             dat_free_flit;
  logic            [   IdxW-1:0]               dat_free_index;
  logic                                        dat_fire;
  logic            [   IdxW-1:0]               dat_index;
  logic            [   IdxW-1:0]               comp_index;
  logic                                        comp_fire;

  assign req_fire  = req_valid & ~req_stop;
  assign req_index = req_flit.txn[IdxW-1:0];

  always_comb begin
    dat_free_flit      = '0;
    dat_free_flit.data = stim_i[AtData+:BeatW];
    if (home_mid_q) begin
      dat_free_index      = home_mid_index_q;
      dat_free_flit.beat  = !home_crit_q[home_mid_index_q];
      dat_free_flit.grant = home_mid_grant_q;
      dat_free_flit.error = home_mid_error_q;
      dat_free_valid      = stim_i[AtDat+IdxW];
    end else begin
      dat_free_index     = stim_i[AtDat+:IdxW];
      dat_free_flit.beat = home_crit_q[dat_free_index];
      case (stim_i[AtDat+IdxW+1+:2])
        2'd0: dat_free_flit.grant = MoesiS;
        2'd1: dat_free_flit.grant = MoesiE;
        default: dat_free_flit.grant = MoesiM;
      endcase
      dat_free_flit.error = rare(stim_i[AtDat+IdxW+3+:3]);
      dat_free_valid = stim_i[AtDat+IdxW] && home_open_q[dat_free_index] &&
          home_beat_q[dat_free_index] == '0 &&
          !(home_upgrade_q[dat_free_index] && mshr_upgrade[dat_free_index]);
    end
    dat_free_flit.txn = TxnW'(dat_free_index);
  end

  gl_formal_source #(
    .DataW($bits(gl_dat_in_flit_t))
  ) u_dat_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(dat_free_valid),
    .free_data_i (dat_free_flit),
    .valid_o     (dat_valid),
    .data_o      (dat_flit),
    .stop_i      (dat_stop)
  );

  assign dat_fire  = dat_valid & ~dat_stop;
  assign dat_index = dat_flit.txn[IdxW-1:0];

  // The fabric port reports a flagged beat in the first cycle the beat can reach the unit.
  assign dat_err_valid = dat_valid && !u_dat_source.held_q && dat_flit.error;
  assign dat_err_txn   = dat_flit.txn;
  assign dat_err_beat  = dat_flit.beat;

  always_comb begin
    comp_index = stim_i[AtComp+:IdxW];
    comp_flit = '0;
    comp_flit.op = RspComp;
    comp_flit.txn = TxnW'(comp_index);
    comp_valid     = stim_i[AtComp+IdxW] && home_open_q[comp_index] &&
        home_upgrade_q[comp_index] && home_beat_q[comp_index] == '0 &&
        mshr_upgrade[comp_index] && !(dat_valid && dat_index == comp_index) &&
        !(home_mid_q && home_mid_index_q == comp_index);
  end

  assign comp_fire = comp_valid & ~comp_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_open_q      <= '0;
      home_upgrade_q   <= '0;
      home_crit_q      <= '0;
      home_beat_q      <= '0;
      home_mid_q       <= 1'b0;
      home_mid_index_q <= '0;
      home_mid_grant_q <= MoesiS;
      home_mid_error_q <= 1'b0;
    end else begin
      if (dat_fire) begin
        home_beat_q[dat_index][dat_flit.beat] <= 1'b1;
        home_mid_q                            <= !home_mid_q;
        home_mid_index_q                      <= dat_index;
        home_mid_grant_q                      <= dat_flit.grant;
        home_mid_error_q                      <= dat_flit.error;
        if (home_mid_q) home_open_q[dat_index] <= 1'b0;
      end
      if (comp_fire) home_open_q[comp_index] <= 1'b0;
      if (req_fire) begin
        home_open_q[req_index]    <= 1'b1;
        home_upgrade_q[req_index] <= req_flit.op == ReqUpgrade;
        home_crit_q[req_index]    <= req_flit.crit_beat;
        home_beat_q[req_index]    <= '0;
      end
    end
  end

  // STATE PIPE
  // Only an install that has transferred is completed, from the next cycle
  // on and in any order. Snoop updates and conversions are free.
  logic [  NumFb-1:0] inst_fill_q;
  logic [NumMshr-1:0] inst_upgrade_q;
  logic               inst_fire;
  logic [   IdxW-1:0] done_index;

  assign inst_fire  = inst_valid & ~inst_stop;
  assign done_index = stim_i[AtDone+:IdxW];

  always_comb begin
    inst_done_kind  = gl_inst_kind_e'(stim_i[AtDone+IdxW]);
    inst_done_index = MshrW'(done_index);
    if (inst_done_kind == InstFill) begin
      inst_done = stim_i[AtDone+IdxW+1] && 32'(done_index) < NumFb &&
          inst_fill_q[done_index[$clog2(NumFb)-1:0]];
    end else begin
      inst_done = stim_i[AtDone+IdxW+1] && inst_upgrade_q[done_index];
    end
    fb_snoop          = rare(stim_i[AtSnoop+:3]);
    fb_snoop_index    = stim_i[AtSnoop+3+:MshrW];
    fb_snoop_state    = gl_moesi_e'(stim_i[AtSnoop+3+MshrW+:3]);
    upg_convert       = rare(stim_i[AtConvert+:3]);
    upg_convert_index = stim_i[AtConvert+3+:MshrW];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_fill_q    <= '0;
      inst_upgrade_q <= '0;
    end else begin
      if (inst_done && inst_done_kind == InstFill)
        inst_fill_q[done_index[$clog2(NumFb)-1:0]] <= 1'b0;
      if (inst_done && inst_done_kind == InstUpgrade) inst_upgrade_q[done_index] <= 1'b0;
      if (inst_fire && inst.kind == InstFill) inst_fill_q[inst.index[$clog2(NumFb)-1:0]] <= 1'b1;
      if (inst_fire && inst.kind == InstUpgrade) inst_upgrade_q[inst.index[IdxW-1:0]] <= 1'b1;
    end
  end

  // LINE HOLDERS
  // The pending-miss queue has no port of its own, so its entries are read
  // inside the unit.
  logic [NumPend-1:0]            pend_valid;
  logic [NumPend-1:0][LineW-1:0] pend_line;
  logic                          mshr_clash;
  logic                          mshr_fb_clash;
  logic                          fb_clash;
  logic                          pend_clash;

  assign pend_valid = u_mshr.pend_valid;
  assign pend_line  = u_mshr.pend_line;

  always_comb begin
    mshr_clash    = 1'b0;
    mshr_fb_clash = 1'b0;
    fb_clash      = 1'b0;
    pend_clash    = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      for (int unsigned j = i + 1; j < NumMshr; j++) begin
        if (mshr_valid[i] && mshr_valid[j] && mshr_line[i] == mshr_line[j]) mshr_clash = 1'b1;
      end
      for (int unsigned f = 0; f < NumFb; f++) begin
        if (mshr_valid[i] && fb_valid[f] && mshr_line[i] == fb_line[f]) mshr_fb_clash = 1'b1;
      end
      for (int unsigned q = 0; q < NumPend; q++) begin
        if (mshr_valid[i] && pend_valid[q] && mshr_line[i] == pend_line[q]) pend_clash = 1'b1;
      end
    end
    for (int unsigned f = 0; f < NumFb; f++) begin
      for (int unsigned g = f + 1; g < NumFb; g++) begin
        if (fb_valid[f] && fb_valid[g] && fb_line[f] == fb_line[g]) fb_clash = 1'b1;
      end
      for (int unsigned q = 0; q < NumPend; q++) begin
        if (fb_valid[f] && pend_valid[q] && fb_line[f] == pend_line[q]) pend_clash = 1'b1;
      end
    end
    for (int unsigned q = 0; q < NumPend; q++) begin
      for (int unsigned k = q + 1; k < NumPend; k++) begin
        if (pend_valid[q] && pend_valid[k] && pend_line[q] == pend_line[k]) pend_clash = 1'b1;
      end
    end
  end

  // HELPER INVARIANTS
  // These tie the unit's entries to each other and to the home and state pipe
  // above, so that induction starts only from states that agree. They are
  // asserted like the rest and depend on the unit's internal names.
  localparam int unsigned FbIdxW = $clog2(NumFb);
  localparam int unsigned NumPick = NumFb + NumMshr;  // install and CompAck candidates

  // Encodings of gl_mshr_entry and gl_mshr_fill. Verilator cannot name an enum item
  // through the hierarchy, so they are repeated here.
  localparam logic [2:0] MshrData = 3'd2;
  localparam logic [2:0] MshrComp = 3'd3;
  localparam logic [2:0] MshrInst = 3'd5;
  localparam logic [2:0] MshrLast = 3'd6;
  localparam logic [2:0] FillOpen = 3'd1;
  localparam logic [2:0] FillInst = 3'd3;
  localparam logic [2:0] FillLast = 3'd4;

  logic entry_bad;
  logic link_bad;
  logic lock_bad;
  logic home_bad;
  logic [NumMshr-1:0] mshr_waits;

  always_comb begin
    entry_bad = 32'(u_mshr.u_entry.pend_used_q) > NumPend;
    link_bad  = 1'b0;
    lock_bad  = 1'b0;
    home_bad  = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      logic [FbIdxW-1:0] f;
      f = u_mshr.u_entry.fb_q[i];
      if (3'(u_mshr.u_entry.state_q[i]) > MshrLast) entry_bad = 1'b1;
      mshr_waits[i] = 3'(u_mshr.u_entry.state_q[i]) == MshrData ||
          3'(u_mshr.u_entry.state_q[i]) == MshrComp;
      if (3'(u_mshr.u_entry.state_q[i]) == MshrData && u_mshr.u_entry.miss_q[i].upgrade) entry_bad = 1'b1;
      if (3'(u_mshr.u_entry.state_q[i]) == MshrComp && !u_mshr.u_entry.miss_q[i].upgrade)
        entry_bad = 1'b1;
      if (u_mshr.u_entry.has_fb_q[i]) begin
        if (3'(u_mshr.u_entry.state_q[i]) != MshrData ||
            3'(u_mshr.u_fill.st_q[f]) != FillOpen ||
            u_mshr.u_fill.txn_q[f] != IdxW'(i) ||
            u_mshr.u_fill.line_q[f] != u_mshr.u_entry.miss_q[i].line ||
            u_mshr.u_entry.beat_q[i] == '0 || u_mshr.u_entry.beat_q[i] == '1)
          link_bad = 1'b1;
      end else if (u_mshr.u_entry.beat_q[i] != '0) begin
        link_bad = 1'b1;
      end
      if (home_open_q[i] != mshr_waits[i]) home_bad = 1'b1;
      if (home_open_q[i] && home_beat_q[i] != u_mshr.u_entry.beat_q[i]) home_bad = 1'b1;
      if (home_open_q[i] && home_beat_q[i] != '0 &&
          home_beat_q[i] != (NumBeats'(1) << home_crit_q[i]))
        home_bad = 1'b1;
      if (u_mshr.u_entry.has_fb_q[i] != (home_mid_q && home_mid_index_q == IdxW'(i))) home_bad = 1'b1;
      if (inst_upgrade_q[i] != (3'(u_mshr.u_entry.state_q[i]) == MshrInst)) home_bad = 1'b1;
    end
    for (int unsigned f = 0; f < NumFb; f++) begin
      logic [IdxW-1:0] owner;
      owner = u_mshr.u_fill.txn_q[f];
      if (3'(u_mshr.u_fill.st_q[f]) > FillLast) entry_bad = 1'b1;
      if (3'(u_mshr.u_fill.st_q[f]) == FillOpen &&
          !(u_mshr.u_entry.has_fb_q[owner] && u_mshr.u_entry.fb_q[owner] == FbIdxW'(f)))
        link_bad = 1'b1;
      if (inst_fill_q[f] != (3'(u_mshr.u_fill.st_q[f]) == FillInst)) home_bad = 1'b1;
    end
    if (u_mshr.req_lock_q && !u_mshr.req_cand[u_mshr.req_lock_index_q]) lock_bad = 1'b1;
    if (u_mshr.inst_lock_q && (32'(u_mshr.inst_lock_index_q) >= NumPick ||
        !u_mshr.inst_cand[u_mshr.inst_lock_index_q]))
      lock_bad = 1'b1;
    if (u_mshr.ack_lock_q && (32'(u_mshr.ack_lock_index_q) >= NumPick ||
        !u_mshr.ack_cand[u_mshr.ack_lock_index_q]))
      lock_bad = 1'b1;
    if (u_dat_source.held_q) begin
      if (!home_open_q[dat_index] || home_beat_q[dat_index][dat_flit.beat]) home_bad = 1'b1;
      if (home_mid_q && dat_index != home_mid_index_q) home_bad = 1'b1;
      if (dat_flit.txn != TxnW'(dat_index)) home_bad = 1'b1;
      if (dat_flit.beat != (home_crit_q[dat_index] ^ home_mid_q)) home_bad = 1'b1;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_mshr_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_clash);

  a_mshr_fb_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_fb_clash);

  a_fb_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fb_clash);

  a_pend_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pend_clash);

  a_entry_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !entry_bad);

  a_fill_links :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_bad);

  a_pick_locks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_bad);

  a_home_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_bad);
`else
  a_mshr_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_clash);

  a_mshr_fb_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mshr_fb_clash);

  a_fb_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fb_clash);

  a_pend_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pend_clash);

  a_entry_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !entry_bad);

  a_fill_links :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !link_bad);

  a_pick_locks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_bad);

  a_home_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !home_bad);

  // A run that never filled the queue or the fill buffer proved little.
  int unsigned pend_cycles;
  int unsigned fb_cycles;
  int unsigned all_busy_cycles;
  int unsigned reqs;
  int unsigned beats;
  int unsigned comps;
  int unsigned installs;

  initial begin
    pend_cycles     = 0;
    fb_cycles       = 0;
    all_busy_cycles = 0;
    reqs            = 0;
    beats           = 0;
    comps           = 0;
    installs        = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && req_fire) reqs <= reqs + 1;
    if (rst_ni && dat_fire) beats <= beats + 1;
    if (rst_ni && comp_fire) comps <= comps + 1;
    if (rst_ni && inst_fire) installs <= installs + 1;
    if (rst_ni && pend_valid != '0) pend_cycles <= pend_cycles + 1;
    if (rst_ni && &fb_valid) fb_cycles <= fb_cycles + 1;
    if (rst_ni && &mshr_valid) all_busy_cycles <= all_busy_cycles + 1;
  end

  final begin
    $display("%m: %0d reads and upgrades, %0d beats, %0d Comps, %0d installs", reqs, beats, comps,
             installs);
    $display(
        "%m: %0d cycles with a queued miss, %0d with every fill buffer line held, %0d with every MSHR busy",
        pend_cycles, fb_cycles, all_busy_cycles);
    if (pend_cycles == 0 || fb_cycles == 0 || all_busy_cycles == 0)
      $error("the queue, the fill buffer or the MSHRs were never full");
  end
`endif

endmodule
