// Miss file: MSHRs with merged targets, pending-miss queue, fill buffer and fill answers.
module gl_mshr
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumSt = Cfg.NumStBuf
) (
  input logic clk_i,
  input logic rst_ni,

  // LOAD PIPE MISSES
  input  logic         [NumPipes-1:0] miss_valid_i,
  input  gl_miss_req_t [NumPipes-1:0] miss_req_i,
  output gl_miss_res_e [NumPipes-1:0] miss_res_o,

  // PERMISSION MISSES
  input  logic         perm_valid_i,
  input  gl_miss_req_t perm_req_i,
  output gl_miss_res_e perm_res_o,
  input  logic         perm_handover_i, // the Upgrade of an install for its own line

  // VICTIM BUFFER VIEW
  input logic [NumVb-1:0]            vb_valid_i,
  input logic [NumVb-1:0][LineW-1:0] vb_line_i,

  // LOAD KILL
  input logic        ld_kill_valid_i,
  input gl_ld_kill_t ld_kill_i,

  // FILL ANSWERS
  output logic         [NumPipes-1:0] fill_valid_o,
  output gl_fill_rsp_t [NumPipes-1:0] fill_rsp_o,
  input  logic         [NumPipes-1:0] fill_stop_i,

  // NOTICE ORDER
  input  logic notice_mark_i,
  output logic notice_mark_o,
  output logic notice_hold_o,

  // REQ OUT
  output logic         req_valid_o,
  output gl_req_flit_t req_flit_o,
  input  logic         req_stop_i,

  // DAT IN
  input  logic            dat_valid_i,
  input  gl_dat_in_flit_t dat_flit_i,
  output logic            dat_stop_o,

  // DAT IN ERROR REPORT
  input logic            dat_err_valid_i,  // the port accepted a flagged beat last cycle
  input logic [TxnW-1:0] dat_err_txn_i,
  input logic            dat_err_beat_i,

  // COMP IN
  input  logic            comp_valid_i,
  input  gl_rsp_in_flit_t comp_flit_i,
  output logic            comp_stop_o,

  // COMPACK OUT
  output logic             ack_valid_o,
  output gl_rsp_out_flit_t ack_flit_o,
  input  logic             ack_stop_i,

  // INSTALL
  output logic                      inst_valid_o,
  output gl_install_t               inst_o,
  input  logic                      inst_stop_i,
  input  logic                      inst_done_i,
  input  gl_inst_kind_e             inst_done_kind_i,
  input  logic          [MshrW-1:0] inst_done_index_i,
  input  logic                      inst_done_taken_i,
  output gl_perm_tgt_t  [NumFb-1:0] fb_perm_o,

  // FILL BUFFER VIEW
  output logic      [NumFb-1:0]               fb_valid_o,
  output logic      [NumFb-1:0][   LineW-1:0] fb_line_o,
  output gl_moesi_e [NumFb-1:0]               fb_state_o,
  output logic      [NumFb-1:0][LineBits-1:0] fb_data_o,
  output logic      [NumFb-1:0][   UtagW-1:0] fb_utag_o,
  input  logic                                fb_snoop_i,
  input  logic      [MshrW-1:0]               fb_snoop_index_i,
  input  gl_moesi_e                           fb_snoop_state_i,

  // MSHR VIEW
  output logic [NumMshr-1:0]            mshr_valid_o,
  output logic [NumMshr-1:0][LineW-1:0] mshr_line_o,
  output logic [NumMshr-1:0]            mshr_upgrade_o,
  input  logic                          upg_convert_i,
  input  logic [  MshrW-1:0]            upg_convert_index_i,

  // WAKES
  output logic [NumSt-1:0] st_wake_o,
  output logic [NumSt-1:0] st_wake_err_o,
  output logic             amo_wake_o,
  output logic             amo_wake_err_o,

  // STATUS AND ERRORS
  output logic             busy_o,
  output logic             err_fill_o,
  output logic [LineW-1:0] err_fill_line_o,
  output logic             err_proto_o
);

  localparam int unsigned NumReq = NumPipes + 1;
  localparam int unsigned NumPend = Cfg.NumPendMiss;
  localparam int unsigned NumTgt = Cfg.NumTargets;
  localparam int unsigned IdxW = $clog2(NumMshr);
  localparam int unsigned SlotW = $clog2(NumTgt);
  localparam int unsigned CntW = $clog2(NumTgt + 1);
  localparam int unsigned PendIdxW = $clog2(NumPend);
  localparam int unsigned PendCntW = $clog2(NumPend + 1);
  localparam int unsigned FbIdxW = $clog2(NumFb);
  localparam int unsigned StIdxW = $clog2(NumSt);
  localparam int unsigned NumHand = NumFb + NumMshr;  // install and CompAck candidates
  localparam int unsigned PickW = NumHand;
  localparam int unsigned PickIdxW = $clog2(PickW);
  localparam logic [PickW-1:0] PickOne = 1;

  // HELPERS
  // bit k is set when any bit below k is, by a log-depth prefix OR
  function automatic logic [PickW-1:0] below_any(logic [PickW-1:0] vector);
    logic [PickW-1:0] below;
    below = vector << 1;
    for (int unsigned step = 1; step < PickW; step = step * 2) below = below | (below << step);
    return below;
  endfunction

  function automatic logic [PickW-1:0] rr_pick(logic [PickW-1:0] vector, logic [PickW-1:0] above);
    logic [PickW-1:0] upper;
    upper = vector & above;
    if (upper == '0) upper = vector;
    return upper & ~below_any(upper);
  endfunction

  function automatic logic [PickIdxW-1:0] index_of(logic [PickW-1:0] onehot);
    logic [PickIdxW-1:0] index;
    index = '0;
    for (int unsigned k = 0; k < PickW; k++) begin
      if (onehot[k]) index = index | PickIdxW'(k);
    end
    return index;
  endfunction

  // STATE
  logic                                 req_lock_q;
  logic       [    IdxW-1:0]            req_lock_index_q;
  logic       [   PickW-1:0]            req_above_q;
  logic                                 inst_lock_q;
  logic       [PickIdxW-1:0]            inst_lock_index_q;
  logic       [   PickW-1:0]            inst_above_q;
  logic                                 ack_lock_q;
  logic       [PickIdxW-1:0]            ack_lock_index_q;
  logic       [   PickW-1:0]            ack_above_q;

  logic       [   NumSt-1:0]            st_wake_q;
  logic       [   NumSt-1:0]            st_wake_d;
  logic       [   NumSt-1:0]            st_wake_err_q;
  logic       [   NumSt-1:0]            st_wake_err_d;
  logic                                 amo_wake_q;
  logic                                 amo_wake_d;
  logic                                 amo_wake_err_q;
  logic                                 amo_wake_err_d;
  logic                                 err_fill_q;
  logic                                 err_fill_d;
  logic       [   LineW-1:0]            err_fill_line_q;
  logic       [   LineW-1:0]            err_fill_line_d;
  logic                                 err_proto_q;
  logic                                 err_proto_d;

  // REQUESTS
  logic       [  NumReq-1:0]            req_valid;
  logic       [  NumReq-1:0][LineW-1:0] req_line;
  logic       [  NumReq-1:0]            req_upgrade;
  logic       [  NumReq-1:0][UtagW-1:0] req_utag;
  logic       [  NumReq-1:0]            req_load;
  gl_req_op_e [  NumReq-1:0]            req_op;
  gl_tgt_t    [  NumReq-1:0]            req_tgt;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      gl_miss_req_t miss;
      if (r < NumPipes) begin
        miss         = miss_req_i[r];
        req_valid[r] = miss_valid_i[r];
        req_load[r]  = 1'b1;
      end else begin
        miss         = perm_req_i;
        req_valid[r] = perm_valid_i;
        req_load[r]  = 1'b0;
      end
      req_line[r]    = miss.line;
      req_upgrade[r] = miss.upgrade;
      req_utag[r]    = miss.utag;
      req_tgt[r]     = miss.tgt;
      if (r < NumPipes) req_tgt[r].pipe = r[0];
      if (miss.upgrade) req_op[r] = ReqUpgrade;
      else if (miss.unique_req) req_op[r] = ReqReadUnique;
      else req_op[r] = ReqReadShared;
    end
  end

  // ENTRY STATUS
  logic         [ NumMshr-1:0]               mshr_free;
  logic         [ NumMshr-1:0]               mshr_busy;
  logic         [ NumMshr-1:0]               mshr_open;
  logic         [ NumMshr-1:0]               mshr_upgrade;
  logic         [ NumMshr-1:0]               mshr_sending;
  logic         [ NumMshr-1:0]               mshr_wait_data;
  logic         [ NumMshr-1:0]               mshr_wait_comp;
  logic         [ NumMshr-1:0]               mshr_granted;
  logic         [ NumMshr-1:0]               mshr_acking;
  logic         [ NumMshr-1:0]               mshr_void;
  logic         [ NumMshr-1:0]               mshr_failing;  // a flagged beat was reported
  logic         [ NumMshr-1:0]               mshr_has_fb;
  logic         [ NumMshr-1:0][  FbIdxW-1:0] mshr_fb;
  logic         [ NumMshr-1:0][NumBeats-1:0] mshr_beat;
  logic         [ NumMshr-1:0][   LineW-1:0] mshr_line;
  gl_req_op_e   [ NumMshr-1:0]               mshr_op;
  logic         [ NumMshr-1:0]               mshr_crit_beat;
  logic         [ NumMshr-1:0][    CntW-1:0] mshr_count;
  gl_perm_tgt_t [ NumMshr-1:0]               mshr_perm;
  logic         [ NumPend-1:0]               pend_valid;
  logic         [ NumPend-1:0][   LineW-1:0] pend_line;
  logic         [ NumPend-1:0][    CntW-1:0] pend_count;
  logic         [PendIdxW-1:0]               pend_tail;
  logic         [PendCntW-1:0]               pend_used;
  logic                                      pend_claim;
  logic         [   NumFb-1:0]               fb_free;
  logic         [   NumFb-1:0]               fb_seen;  // open, full or installing
  logic         [   NumFb-1:0]               fb_open;
  logic         [   NumFb-1:0]               fb_full;
  logic         [   NumFb-1:0]               fb_ack;
  logic         [   NumFb-1:0]               fb_owe;  // CompAck not yet sent, offered or held
  logic         [   NumFb-1:0]               fb_held;  // CompAck held for the install, not yet sent
  logic         [ NumMshr-1:0]               mshr_held;  // txn has such a CompAck
  logic         [ NumMshr-1:0]               mshr_alloc_free;  // free and not held
  logic                                      fill_held;  // last beat's line holds its CompAck
  logic         [   NumFb-1:0][    IdxW-1:0] fb_txn;
  logic         [   NumFb-1:0][    CntW-1:0] fb_count;
  gl_moesi_e    [   NumFb-1:0]               fb_inst_grant;
  logic         [   NumFb-1:0][         2:0] fb_grant_code;
  logic         [  FbIdxW-1:0]               fb_alloc_index;
  logic                                      fill_failed;
  logic         [   NumFb-1:0]               fb_open_live;  // open and its read not failing
  logic         [   NumSt-1:0]               fill_wake;
  logic         [   NumSt-1:0]               fill_wake_err;
  logic                                      fill_amo_wake;
  logic                                      fill_amo_wake_err;
  logic         [   NumSt-1:0]               upgrade_wake;
  logic                                      upgrade_amo_wake;

  // ALLOCATION
  // A free MSHR whose txn has a CompAck held for an install is not given out until that
  // CompAck has left. An Upgrade on the txn would wait behind it, the home parks WriteBacks
  // of the upgraded line until the Upgrade's CompAck, and the held install may need the
  // victim buffer entry of such a WriteBack.
  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      mshr_held[i] = 1'b0;
      for (int unsigned f = 0; f < NumFb; f++) begin
        if (fb_held[f] && fb_txn[f] == IdxW'(i)) mshr_held[i] = 1'b1;
      end
    end
    mshr_alloc_free = mshr_free & ~mshr_held;
  end

  // The state pipe's Upgrade for the target of a line installed in S comes in the cycle
  // of its inst_done, and must not be refused by that line, which frees next.
  logic         [ NumFb-1:0]            perm_skip_fb;
  gl_miss_res_e [NumReq-1:0]            alloc_res;
  logic         [NumReq-1:0]            to_mshr;
  logic         [NumReq-1:0]            to_pend;
  logic         [NumReq-1:0]            to_fb;
  logic         [NumReq-1:0][ IdxW-1:0] to_index;
  logic         [NumReq-1:0][SlotW-1:0] to_slot;
  logic         [NumReq-1:0]            to_fresh;
  logic         [  IdxW-1:0]            claim_index;

  gl_mshr_alloc #(
    .Cfg(Cfg)
  ) u_alloc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid),
    .req_line_i    (req_line),
    .req_load_i    (req_load),
    .req_upgrade_i (req_upgrade),
    .mshr_free_i   (mshr_alloc_free),
    .mshr_busy_i   (mshr_busy),
    .mshr_open_i   (mshr_open),
    .mshr_upgrade_i(mshr_upgrade),
    .mshr_line_i   (mshr_line),
    .mshr_count_i  (mshr_count),
    .pend_valid_i  (pend_valid),
    .pend_line_i   (pend_line),
    .pend_count_i  (pend_count),
    .pend_tail_i   (pend_tail),
    .pend_used_i   (pend_used),
    .pend_claim_i  (pend_claim),
    .fb_valid_i    (fb_seen),
    .fb_open_i     (fb_open_live),
    .fb_line_i     (fb_line_o),
    .fb_count_i    (fb_count),
    .perm_skip_fb_i(perm_skip_fb),
    .vb_valid_i    (vb_valid_i),
    .vb_line_i     (vb_line_i),
    .res_o         (alloc_res),
    .to_mshr_o     (to_mshr),
    .to_pend_o     (to_pend),
    .to_fb_o       (to_fb),
    .index_o       (to_index),
    .slot_o        (to_slot),
    .fresh_o       (to_fresh),
    .claim_index_o (claim_index)
  );

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) miss_res_o[p] = alloc_res[p];
    perm_res_o = alloc_res[NumPipes];
  end

  // REQ OUT
  logic [PickW-1:0] req_cand;
  logic [PickW-1:0] req_onehot;
  logic [ IdxW-1:0] req_index;
  logic             req_fire;

  always_comb begin
    req_cand = '0;
    for (int unsigned i = 0; i < NumMshr; i++) req_cand[i] = mshr_sending[i];
    req_onehot = rr_pick(req_cand, req_above_q);
    req_index  = req_lock_q ? req_lock_index_q : IdxW'(index_of(req_onehot));
  end

  assign req_valid_o          = |req_cand;
  assign req_flit_o.op        = mshr_op[req_index];
  assign req_flit_o.txn       = TxnW'(req_index);
  assign req_flit_o.line      = mshr_line[req_index];
  assign req_flit_o.crit_beat = mshr_crit_beat[req_index];
  assign req_fire             = req_valid_o && !req_stop_i;

  // DAT IN
  logic [  IdxW-1:0] dat_index;
  logic              dat_beat;
  logic              dat_expected;
  logic              dat_needs_fb;
  logic              dat_fire;
  logic              dat_take;
  logic              dat_last;
  logic [FbIdxW-1:0] dat_fb;

  always_comb begin
    dat_index = dat_flit_i.txn[IdxW-1:0];
    dat_beat = dat_flit_i.beat;
    dat_expected = dat_flit_i.txn[TxnW-1:IdxW] == '0 && 32'(dat_index) < NumMshr &&
        mshr_wait_data[dat_index] && !mshr_beat[dat_index][dat_beat];
    dat_needs_fb = dat_expected && !mshr_has_fb[dat_index];
    dat_last = dat_expected && mshr_beat[dat_index][!dat_beat];
    dat_fb = dat_needs_fb ? fb_alloc_index : mshr_fb[dat_index];
  end

  // FILL ERROR REPORT
  // A read fails as soon as the fabric port reports a flagged beat of its CompData, however
  // long that beat waits in DAT in. Its stores are woken with the error at once, with a store
  // that merges in this cycle, and from the next cycle it takes no target.
  logic [ IdxW-1:0] report_index;
  logic             report_hit;
  logic [NumSt-1:0] drop_entry_st;  // stores listed in the MSHR
  logic [NumSt-1:0] drop_fill_st;  // stores listed in its open fill buffer line
  logic [NumSt-1:0] drop_merge_st;
  logic [NumSt-1:0] drop_st;
  logic             beat_failing;  // the read of this beat has failed

  assign report_index = dat_err_txn_i[IdxW-1:0];
  assign report_hit = dat_err_valid_i && dat_err_txn_i[TxnW-1:IdxW] == '0 &&
      32'(report_index) < NumMshr && mshr_wait_data[report_index] &&
      !mshr_beat[report_index][dat_err_beat_i] && !mshr_failing[report_index];
  assign beat_failing = mshr_failing[dat_index] || (report_hit && report_index == dat_index);

  always_comb begin
    logic merge_here;
    if (mshr_has_fb[report_index]) begin
      merge_here = to_fb[NumPipes] && FbIdxW'(to_index[NumPipes]) == mshr_fb[report_index];
    end else begin
      merge_here = to_mshr[NumPipes] && to_index[NumPipes] == report_index;
    end
    drop_merge_st = '0;
    if (report_hit && merge_here && req_tgt[NumPipes].kind == TgtStore &&
        32'(req_tgt[NumPipes].id) < NumSt) begin
      drop_merge_st[req_tgt[NumPipes].id[StIdxW-1:0]] = 1'b1;
    end
    drop_st = drop_entry_st | drop_fill_st | drop_merge_st;
  end

  // open lines of reads not failing
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      fb_open_live[f] = fb_open[f] && !mshr_failing[fb_txn[f]];
    end
  end

  // VOIDED READS
  // A read answered by Comp takes the lowest free fill buffer line ahead of any first beat,
  // so that it cannot be starved by a stream of fills.
  logic            void_pending;
  logic            void_take;
  logic [IdxW-1:0] void_index;

  always_comb begin
    void_index = '0;
    for (int i = NumMshr - 1; i >= 0; i--) begin
      if (mshr_void[i]) void_index = IdxW'(i);
    end
  end

  assign void_pending = |mshr_void;
  assign void_take    = void_pending && (|fb_free);

  // A first beat needs a free fill buffer line, and only a first beat is stopped for one;
  // stopping a second beat too could deadlock with every line half filled.
  assign dat_stop_o = dat_needs_fb && (!(|fb_free) || void_pending);
  assign dat_fire   = dat_valid_i && !dat_stop_o;
  assign dat_take   = dat_fire && dat_expected;

  // GRANT CHECK
  // A grant that does not fit the request is taken, not dropped, because the home sends no
  // second answer. The state installed is one that the home's directory can hold for us.
  // Both beats are judged by the first beat's grant, and a second beat that differs is
  // flagged with the last beat.
  logic            dat_unique;  // ReadUnique or converted upgrade
  logic      [2:0] grant_code;
  logic            grant_differs;
  gl_moesi_e       dat_grant;
  logic            grant_bad;
  logic            grant_fault;

  always_comb begin
    dat_unique    = mshr_op[dat_index] != ReqReadShared;
    grant_code    = dat_needs_fb ? dat_flit_i.grant : fb_grant_code[mshr_fb[dat_index]];
    grant_differs = !dat_needs_fb && dat_flit_i.grant != grant_code;
    dat_grant     = MoesiI;
    grant_bad     = 1'b1;
    case (gl_moesi_e'(grant_code))
      MoesiS: begin
        dat_grant = MoesiS;
        grant_bad = dat_unique;
      end
      MoesiE: begin
        dat_grant = MoesiE;
        grant_bad = 1'b0;
      end
      MoesiM: begin
        dat_grant = dat_unique ? MoesiM : MoesiO;
        grant_bad = !dat_unique;
      end
      default: begin
        dat_grant = MoesiI;
        grant_bad = 1'b1;
      end
    endcase
    grant_fault = dat_take && dat_last && !fill_failed && (grant_bad || grant_differs);
  end

  // COMP IN
  // A Comp for a read with no beat in is a grant error. A beat taken in the same cycle
  // comes first, and the Comp is then dropped.
  logic comp_take;
  logic comp_void;
  logic comp_bad;

  assign comp_stop_o = 1'b0;

  always_comb begin
    logic [IdxW-1:0] index;
    logic            known;
    index = comp_flit_i.txn[IdxW-1:0];
    known = comp_valid_i && comp_flit_i.op == RspComp && comp_flit_i.txn[TxnW-1:IdxW] == '0 &&
        32'(index) < NumMshr && !mshr_has_fb[index];
    comp_take = known && mshr_wait_comp[index];
    comp_void = known && mshr_wait_data[index] && !(dat_take && dat_index == index) &&
        !mshr_failing[index] && !(report_hit && report_index == index);
    comp_bad = comp_valid_i && !comp_take && !comp_void;
  end

  // INSTALL OUT
  logic [   PickW-1:0] inst_cand;
  logic [   PickW-1:0] inst_onehot;
  logic [PickIdxW-1:0] inst_sel;
  logic                inst_fire;
  logic                inst_fire_fill;
  logic                inst_done_fill;

  always_comb begin
    inst_cand = '0;
    for (int unsigned f = 0; f < NumFb; f++) inst_cand[f] = fb_full[f];
    for (int unsigned i = 0; i < NumMshr; i++) inst_cand[NumFb+i] = mshr_granted[i];
    inst_onehot = rr_pick(inst_cand, inst_above_q);
    inst_sel    = inst_lock_q ? inst_lock_index_q : index_of(inst_onehot);

    inst_o = '0;
    if (32'(inst_sel) < NumFb) begin
      inst_o.kind = InstFill;
      inst_o.index[FbIdxW-1:0] = inst_sel[FbIdxW-1:0];
      inst_o.line = fb_line_o[FbIdxW'(inst_sel)];
      inst_o.grant = fb_inst_grant[FbIdxW'(inst_sel)];
      inst_o.perm = fb_perm_o[FbIdxW'(inst_sel)];
    end else begin
      inst_o.kind  = InstUpgrade;
      inst_o.index = MshrW'(32'(inst_sel) - NumFb);
      inst_o.line  = mshr_line[IdxW'(32'(inst_sel)-NumFb)];
      inst_o.grant = MoesiM;
      inst_o.perm  = mshr_perm[IdxW'(32'(inst_sel)-NumFb)];
    end
  end

  assign inst_valid_o = |inst_cand;
  assign inst_fire = inst_valid_o && !inst_stop_i;
  assign inst_fire_fill = inst_fire && 32'(inst_sel) < NumFb;
  assign inst_done_fill = inst_done_i && inst_done_kind_i == InstFill &&
      32'(inst_done_index_i) < NumFb;

  always_comb begin
    perm_skip_fb = '0;
    if (inst_done_fill && perm_handover_i) perm_skip_fb[inst_done_index_i[FbIdxW-1:0]] = 1'b1;
  end

  // COMPACK OUT
  logic [   PickW-1:0] ack_cand;
  logic [   PickW-1:0] ack_onehot;
  logic [PickIdxW-1:0] ack_sel;
  logic                ack_fire;
  logic                ack_fire_fill;

  logic [ NumMshr-1:0] ack_fill_owed;  // a fill on this txn still owes its CompAck

  // The fill buffer orders its own CompAcks on a txn by age. A fill that owes one on the txn
  // of an upgrade is older, because it freed the MSHR before the upgrade took it, and it is
  // not held for its install, because then the txn would not have been given out.
  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      ack_fill_owed[i] = 1'b0;
      for (int unsigned f = 0; f < NumFb; f++) begin
        if (fb_owe[f] && fb_txn[f] == IdxW'(i)) ack_fill_owed[i] = 1'b1;
      end
    end

    ack_cand = '0;
    for (int unsigned f = 0; f < NumFb; f++) ack_cand[f] = fb_ack[f];
    for (int unsigned i = 0; i < NumMshr; i++) begin
      ack_cand[NumFb+i] = mshr_acking[i] && !ack_fill_owed[i];
    end
    ack_onehot       = rr_pick(ack_cand, ack_above_q);
    ack_sel          = ack_lock_q ? ack_lock_index_q : index_of(ack_onehot);

    ack_flit_o       = '0;
    ack_flit_o.op    = RspCompAck;
    ack_flit_o.state = MoesiI;
    if (32'(ack_sel) < NumFb) ack_flit_o.id = SnpIdW'(fb_txn[FbIdxW'(ack_sel)]);
    else ack_flit_o.id = SnpIdW'(32'(ack_sel) - NumFb);
  end

  assign ack_valid_o   = |ack_cand;
  assign ack_fire      = ack_valid_o && !ack_stop_i;
  assign ack_fire_fill = ack_fire && 32'(ack_sel) < NumFb;

  // UPGRADE HAND-OFFS
  logic            inst_fire_upgrade;
  logic [IdxW-1:0] inst_upgrade_index;
  logic            inst_done_upgrade;
  logic [IdxW-1:0] inst_done_upgrade_index;
  logic            ack_free;  // upgrade CompAck frees the MSHR
  logic [IdxW-1:0] ack_free_index;

  assign inst_fire_upgrade = inst_fire && 32'(inst_sel) >= NumFb;
  assign inst_upgrade_index = IdxW'(32'(inst_sel) - NumFb);
  assign inst_done_upgrade_index = inst_done_index_i[IdxW-1:0];
  assign ack_free = ack_fire && 32'(ack_sel) >= NumFb;
  assign ack_free_index = IdxW'(32'(ack_sel) - NumFb);
  assign inst_done_upgrade = inst_done_i && inst_done_kind_i == InstUpgrade &&
      32'(inst_done_index_i) < NumMshr;

  // REGISTERED KILL
  // The kill is registered before it meets a target list. It arrives a third into the cycle,
  // and its compare in front of the merges into the fill buffer missed the clock. The pipes
  // drop answers in the kill's own cycle, and the fill buffer holds back the later ones.
  logic        kill_valid_q;  // the core's kill of the last cycle
  gl_ld_kill_t kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) kill_valid_q <= 1'b0;
    else kill_valid_q <= ld_kill_valid_i;
  end

  always_ff @(posedge clk_i) begin
    kill_q <= ld_kill_i;
  end

  // MSHRS AND PENDING-MISS QUEUE
  logic    [  LineW-1:0] beat_line;
  logic    [  UtagW-1:0] beat_utag;
  gl_tgt_t [ NumTgt-1:0] beat_tgt;
  logic    [ NumTgt-1:0] beat_dead;
  logic    [   CntW-1:0] beat_count;

  gl_mshr_entry #(
    .Cfg(Cfg)
  ) u_entry (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .req_line_i         (req_line),
    .req_upgrade_i      (req_upgrade),
    .req_utag_i         (req_utag),
    .req_op_i           (req_op),
    .req_tgt_i          (req_tgt),
    .to_mshr_i          (to_mshr),
    .to_pend_i          (to_pend),
    .to_index_i         (to_index),
    .to_slot_i          (to_slot),
    .to_fresh_i         (to_fresh),
    .claim_index_i      (claim_index),
    .kill_valid_i       (kill_valid_q),
    .kill_i             (kill_q),
    .req_valid_i        (req_valid_o),
    .req_fire_i         (req_fire),
    .req_index_i        (req_index),
    .upg_convert_i      (upg_convert_i),
    .upg_convert_index_i(upg_convert_index_i),
    .dat_take_i         (dat_take),
    .dat_index_i        (dat_index),
    .dat_beat_i         (dat_beat),
    .dat_last_i         (dat_last),
    .dat_fb_i           (dat_fb),
    .comp_take_i        (comp_take),
    .comp_void_i        (comp_void),
    .comp_index_i       (comp_flit_i.txn[IdxW-1:0]),
    .void_take_i        (void_take),
    .void_index_i       (void_index),
    .list_index_i       (void_take ? void_index : dat_index),
    .inst_fire_i        (inst_fire_upgrade),
    .inst_index_i       (inst_upgrade_index),
    .inst_done_i        (inst_done_upgrade),
    .inst_done_index_i  (inst_done_upgrade_index),
    .inst_done_taken_i  (inst_done_taken_i),
    .ack_free_i         (ack_free),
    .ack_free_index_i   (ack_free_index),
    .fail_i             (report_hit),
    .fail_index_i       (report_index),
    .held_i             (mshr_held),
    .dat_held_i         (fill_held),
    .failing_o          (mshr_failing),
    .fail_st_o          (drop_entry_st),
    .free_o             (mshr_free),
    .busy_o             (mshr_busy),
    .open_o             (mshr_open),
    .upgrade_o          (mshr_upgrade),
    .sending_o          (mshr_sending),
    .wait_data_o        (mshr_wait_data),
    .wait_comp_o        (mshr_wait_comp),
    .granted_o          (mshr_granted),
    .acking_o           (mshr_acking),
    .void_o             (mshr_void),
    .has_fb_o           (mshr_has_fb),
    .fb_o               (mshr_fb),
    .beat_o             (mshr_beat),
    .line_o             (mshr_line),
    .op_o               (mshr_op),
    .crit_beat_o        (mshr_crit_beat),
    .count_o            (mshr_count),
    .perm_o             (mshr_perm),
    .pend_valid_o       (pend_valid),
    .pend_line_o        (pend_line),
    .pend_count_o       (pend_count),
    .pend_tail_o        (pend_tail),
    .pend_used_o        (pend_used),
    .pend_claim_o       (pend_claim),
    .beat_line_o        (beat_line),
    .beat_utag_o        (beat_utag),
    .beat_tgt_o         (beat_tgt),
    .beat_dead_o        (beat_dead),
    .beat_count_o       (beat_count),
    .st_wake_o          (upgrade_wake),
    .amo_wake_o         (upgrade_amo_wake)
  );

  // FILL BUFFER
  gl_mshr_fill #(
    .Cfg(Cfg)
  ) u_fill (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .beat_valid_i     (dat_take),
    .beat_first_i     (dat_needs_fb),
    .beat_last_i      (dat_last),
    .beat_entry_i     (dat_fb),
    .beat_txn_i       (dat_index),
    .beat_line_i      (beat_line),
    .beat_utag_i      (beat_utag),
    .beat_tgt_i       (beat_tgt),
    .beat_dead_i      (beat_dead),
    .beat_count_i     (beat_count),
    .beat_i           (dat_beat),
    .beat_grant_i     (dat_grant),
    .beat_grant_code_i(dat_flit_i.grant),
    .beat_error_i     (dat_flit_i.error),
    .beat_failing_i   (beat_failing),
    .beat_data_i      (dat_flit_i.data),
    .alloc_entry_o    (fb_alloc_index),
    .line_failed_o    (fill_failed),
    .line_held_o      (fill_held),
    .drop_i           (report_hit && mshr_has_fb[report_index]),
    .drop_entry_i     (mshr_fb[report_index]),
    .drop_st_o        (drop_fill_st),
    .void_valid_i     (void_take),
    .void_txn_i       (void_index),
    .merge_i          (to_fb),
    .merge_entry_i    (to_index),
    .merge_slot_i     (to_slot),
    .merge_tgt_i      (req_tgt),
    .kill_valid_i     (kill_valid_q),
    .kill_i           (kill_q),
    .inst_fire_i      (inst_fire_fill),
    .inst_entry_i     (inst_sel[FbIdxW-1:0]),
    .inst_done_i      (inst_done_fill),
    .inst_done_entry_i(inst_done_index_i[FbIdxW-1:0]),
    .inst_done_taken_i(inst_done_taken_i),
    .ack_fire_i       (ack_fire_fill),
    .ack_entry_i      (ack_sel[FbIdxW-1:0]),
    .fb_snoop_i       (fb_snoop_i),
    .fb_snoop_index_i (fb_snoop_index_i),
    .fb_snoop_state_i (fb_snoop_state_i),
    .free_o           (fb_free),
    .seen_o           (fb_seen),
    .open_o           (fb_open),
    .full_o           (fb_full),
    .ack_o            (fb_ack),
    .owe_o            (fb_owe),
    .held_o           (fb_held),
    .txn_o            (fb_txn),
    .count_o          (fb_count),
    .inst_grant_o     (fb_inst_grant),
    .grant_code_o     (fb_grant_code),
    .fb_valid_o       (fb_valid_o),
    .fb_line_o        (fb_line_o),
    .fb_state_o       (fb_state_o),
    .fb_data_o        (fb_data_o),
    .fb_utag_o        (fb_utag_o),
    .fb_perm_o        (fb_perm_o),
    .fill_valid_o     (fill_valid_o),
    .fill_rsp_o       (fill_rsp_o),
    .fill_stop_i      (fill_stop_i),
    .notice_mark_i    (notice_mark_i),
    .notice_mark_o    (notice_mark_o),
    .notice_hold_o    (notice_hold_o),
    .st_wake_o        (fill_wake),
    .st_wake_err_o    (fill_wake_err),
    .amo_wake_o       (fill_amo_wake),
    .amo_wake_err_o   (fill_amo_wake_err)
  );

  // WAKES AND ERRORS
  always_comb begin
    st_wake_d       = fill_wake | upgrade_wake;
    st_wake_err_d   = fill_wake_err | drop_st;
    amo_wake_d      = fill_amo_wake || upgrade_amo_wake;
    amo_wake_err_d  = fill_amo_wake_err;
    err_fill_d      = report_hit || (fill_failed && !beat_failing);
    err_fill_line_d = err_fill_line_q;
    if (report_hit) err_fill_line_d = mshr_line[report_index];
    else if (fill_failed) err_fill_line_d = mshr_line[dat_index];
    err_proto_d = (dat_fire && !dat_expected) || grant_fault || comp_void || comp_bad;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_lock_q        <= 1'b0;
      req_lock_index_q  <= '0;
      req_above_q       <= '0;
      inst_lock_q       <= 1'b0;
      inst_lock_index_q <= '0;
      inst_above_q      <= '0;
      ack_lock_q        <= 1'b0;
      ack_lock_index_q  <= '0;
      ack_above_q       <= '0;
      st_wake_q         <= '0;
      st_wake_err_q     <= '0;
      amo_wake_q        <= 1'b0;
      amo_wake_err_q    <= 1'b0;
      err_fill_q        <= 1'b0;
      err_fill_line_q   <= '0;
      err_proto_q       <= 1'b0;
    end else begin
      req_lock_q       <= req_valid_o && req_stop_i;
      req_lock_index_q <= req_index;
      if (req_fire) req_above_q <= below_any(PickOne << req_index);
      inst_lock_q       <= inst_valid_o && inst_stop_i;
      inst_lock_index_q <= inst_sel;
      if (inst_fire) inst_above_q <= below_any(PickOne << inst_sel);
      ack_lock_q       <= ack_valid_o && ack_stop_i;
      ack_lock_index_q <= ack_sel;
      if (ack_fire) ack_above_q <= below_any(PickOne << ack_sel);
      st_wake_q       <= st_wake_d;
      st_wake_err_q   <= st_wake_err_d;
      amo_wake_q      <= amo_wake_d;
      amo_wake_err_q  <= amo_wake_err_d;
      err_fill_q      <= err_fill_d;
      err_fill_line_q <= err_fill_line_d;
      err_proto_q     <= err_proto_d;
    end
  end

  // VIEWS AND STATUS
  assign mshr_valid_o    = mshr_busy;
  assign mshr_line_o     = mshr_line;
  assign mshr_upgrade_o  = mshr_upgrade;
  assign busy_o          = (|mshr_busy) || pend_used != '0 || !(&fb_free) || (|fill_valid_o);
  assign st_wake_o       = st_wake_q;
  assign st_wake_err_o   = st_wake_err_q;
  assign amo_wake_o      = amo_wake_q;
  assign amo_wake_err_o  = amo_wake_err_q;
  assign err_fill_o      = err_fill_q;
  assign err_fill_line_o = err_fill_line_q;
  assign err_proto_o     = err_proto_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      for (int unsigned j = i + 1; j < NumMshr; j++) begin
        if (mshr_busy[i] && mshr_busy[j] && mshr_line[i] == mshr_line[j]) line_clash = 1'b1;
      end
      for (int unsigned q = 0; q < NumPend; q++) begin
        if (mshr_busy[i] && pend_valid[q] && mshr_line[i] == pend_line[q]) line_clash = 1'b1;
      end
      for (int unsigned f = 0; f < NumFb; f++) begin
        if (mshr_busy[i] && fb_valid_o[f] && mshr_line[i] == fb_line_o[f]) line_clash = 1'b1;
      end
    end
    for (int unsigned q = 0; q < NumPend; q++) begin
      for (int unsigned k = q + 1; k < NumPend; k++) begin
        if (pend_valid[q] && pend_valid[k] && pend_line[q] == pend_line[k]) line_clash = 1'b1;
      end
      for (int unsigned f = 0; f < NumFb; f++) begin
        if (pend_valid[q] && fb_seen[f] && pend_line[q] == fb_line_o[f]) line_clash = 1'b1;
      end
    end
    for (int unsigned f = 0; f < NumFb; f++) begin
      for (int unsigned g = f + 1; g < NumFb; g++) begin
        if (fb_seen[f] && fb_seen[g] && fb_line_o[f] == fb_line_o[g]) line_clash = 1'b1;
      end
    end
  end

  // one holder per line
  a_line_unique :
  assert property (!line_clash);

  // no MSHR is busy on a txn that has a held CompAck
  a_held_txn_idle :
  assert property ((mshr_busy & mshr_held) == '0);

  // A read gives its fill error once, at its mark or at its last beat. A report for a read
  // that is already failing wakes no store and gives no fill error.
  logic [NumMshr-1:0] fill_err_for;
  logic [NumMshr-1:0] fill_err_given_q;  // until the read's last beat
  logic [NumMshr-1:0] fill_err_given_d;
  logic               report_again;

  always_comb begin
    fill_err_for = '0;
    if (report_hit) fill_err_for[report_index] = 1'b1;
    else if (fill_failed && !beat_failing) fill_err_for[dat_index] = 1'b1;
    fill_err_given_d = fill_err_given_q | fill_err_for;
    if (dat_take && dat_last) fill_err_given_d[dat_index] = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fill_err_given_q <= '0;
    else fill_err_given_q <= fill_err_given_d;
  end

  assign report_again = dat_err_valid_i && dat_err_txn_i[TxnW-1:IdxW] == '0 &&
      32'(report_index) < NumMshr && mshr_failing[report_index];

  a_fill_error_once :
  assert property ((fill_err_for & fill_err_given_q) == '0);
  a_fill_error_pulse :
  assert property (err_fill_d == (fill_err_for != '0));
  a_report_again_quiet :
  assert property (report_again |-> drop_st == '0 && !fill_err_for[report_index]);

  // one-hot picks
  a_req_onehot :
  assert property ($onehot0(req_onehot));
  a_inst_onehot :
  assert property ($onehot0(inst_onehot));
  a_ack_onehot :
  assert property ($onehot0(ack_onehot));
  a_req_lock :
  assert property (req_lock_q |-> req_cand[PickIdxW'(req_lock_index_q)]);
  a_inst_lock :
  assert property (inst_lock_q |-> inst_cand[inst_lock_index_q]);
  a_ack_lock :
  assert property (ack_lock_q |-> ack_cand[ack_lock_index_q]);

  // outbound handshakes hold until taken
  a_req_stable :
  assert property (req_valid_o && req_stop_i |=> req_valid_o && $stable(req_flit_o));
  a_inst_stable :
  assert property (inst_valid_o && inst_stop_i |=> inst_valid_o && $stable(inst_o));
  a_ack_stable :
  assert property (ack_valid_o && ack_stop_i |=> ack_valid_o && $stable(ack_flit_o));

  for (genvar r = 0; r < NumReq; r++) begin : gen_req_checks
    a_one_dest :
    assert property ($onehot0({to_mshr[r], to_pend[r], to_fb[r]}));
    a_retry_no_dest :
    assert property (req_valid[r] |->
        ((alloc_res[r] == MissRetry) == !(to_mshr[r] || to_pend[r] || to_fb[r])));
  end

  // From the cycle after a kill, no answer it covers is shown to a pipe. A request that
  // reuses a covered id cannot have an answer that early.
  for (genvar p = 0; p < NumPipes; p++) begin : gen_kill_checks
    a_no_answer_after_kill :
    assert property (fill_valid_o[p] && $past(
        ld_kill_valid_i
    ) |-> !ld_kill_covers(
        fill_rsp_o[p].id, $past(ld_kill_i.id), $past(ld_kill_i.younger)
    ));
  end

  // an Upgrade asks for no beat
  a_upgrade_crit_zero :
  assert property (req_valid_o && req_flit_o.op == ReqUpgrade |-> !req_flit_o.crit_beat);

  // A bad grant or a second beat that differs is flagged once, with the last beat of a line
  // that did not fail. A ReadShared never gets M, and a grant is changed only when bad.
  a_grant_flagged :
  assert property (dat_take && dat_last && !fill_failed && grant_bad |=> err_proto_o);
  a_grant_differs_flagged :
  assert property (dat_take && dat_last && !fill_failed && grant_differs |=> err_proto_o);
  a_grant_shared_not_m :
  assert property (dat_take && !dat_unique |-> dat_grant != MoesiM);
  a_grant_kept :
  assert property (dat_take && dat_needs_fb && !grant_bad |-> dat_grant == dat_flit_i.grant);

  // a Comp for a read is flagged, and the read takes a line before any first beat
  a_void_flagged :
  assert property (comp_void |=> err_proto_o);
  a_void_first :
  assert property (void_pending |-> !(dat_take && dat_needs_fb));
  a_void_taken :
  assert property (void_pending && (|fb_free) |-> void_take);

  // state pipe completes only what it was given, fills are checked in the fill buffer
  a_inst_done_known :
  assert property (inst_done_i |-> inst_done_fill || inst_done_upgrade);

  // Unexpected fabric flits are dropped and flagged; error-injection tests define
  // GL_MSHR_NO_PROTO_ASSERT so that the flag can be checked instead.
`ifndef GL_MSHR_NO_PROTO_ASSERT
  a_dat_expected :
  assert property (!(dat_fire && !dat_expected))
  else $error("CompData beat for a free MSHR or an unknown txn");
  a_comp_expected :
  assert property (!comp_bad)
  else $error("Comp for an MSHR that waits for none");
  // The fabric port reports a flagged beat no later than the beat reaches us, so a read
  // never takes one without its mark.
  a_flagged_beat_marked :
  assert property (dat_take && dat_flit_i.error |-> beat_failing)
  else $error("flagged CompData beat taken by a read that no report marked");
`endif
`endif

endmodule
