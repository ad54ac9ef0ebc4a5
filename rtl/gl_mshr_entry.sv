// MSHR entries and the pending-miss queue, with their target lists and next state.
module gl_mshr_entry
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumReq = Cfg.NumLdPipes + 1,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumPend = Cfg.NumPendMiss,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumTgt = Cfg.NumTargets,
  localparam int unsigned NumSt = Cfg.NumStBuf,
  localparam int unsigned IdxW = $clog2(NumMshr),
  localparam int unsigned SlotW = $clog2(NumTgt),
  localparam int unsigned CntW = $clog2(NumTgt + 1),
  localparam int unsigned PendIdxW = $clog2(NumPend),
  localparam int unsigned PendCntW = $clog2(NumPend + 1),
  localparam int unsigned FbIdxW = $clog2(NumFb)
) (
  input logic clk_i,
  input logic rst_ni,

  // ALLOCATION DECISIONS
  input logic       [NumReq-1:0][LineW-1:0] req_line_i,
  input logic       [NumReq-1:0]            req_upgrade_i,
  input logic       [NumReq-1:0][UtagW-1:0] req_utag_i,
  input gl_req_op_e [NumReq-1:0]            req_op_i,
  input gl_tgt_t    [NumReq-1:0]            req_tgt_i,      // pipe field filled in
  input logic       [NumReq-1:0]            to_mshr_i,
  input logic       [NumReq-1:0]            to_pend_i,
  input logic       [NumReq-1:0][ IdxW-1:0] to_index_i,
  input logic       [NumReq-1:0][SlotW-1:0] to_slot_i,
  input logic       [NumReq-1:0]            to_fresh_i,
  input logic       [  IdxW-1:0]            claim_index_i,  // free MSHR for the queue head

  // LOAD KILL, REGISTERED
  input logic        kill_valid_i,
  input gl_ld_kill_t kill_i,

  // EVENTS
  input logic               req_valid_i,          // a flit is shown on REQ
  input logic               req_fire_i,
  input logic [   IdxW-1:0] req_index_i,
  input logic               upg_convert_i,
  input logic [  MshrW-1:0] upg_convert_index_i,
  input logic               dat_take_i,
  input logic [   IdxW-1:0] dat_index_i,
  input logic               dat_beat_i,
  input logic               dat_last_i,
  input logic [ FbIdxW-1:0] dat_fb_i,
  input logic               comp_take_i,
  input logic               comp_void_i,          // Comp for a read, taken as a grant error
  input logic [   IdxW-1:0] comp_index_i,
  input logic               void_take_i,          // voided read hands its list over
  input logic [   IdxW-1:0] void_index_i,
  input logic [   IdxW-1:0] list_index_i,
  input logic               inst_fire_i,          // upgrade install taken
  input logic [   IdxW-1:0] inst_index_i,
  input logic               inst_done_i,          // upgrade install written
  input logic [   IdxW-1:0] inst_done_index_i,
  input logic               inst_done_taken_i,    // and its store or atomic granted
  input logic               ack_free_i,           // upgrade CompAck sent
  input logic [   IdxW-1:0] ack_free_index_i,
  input logic               fail_i,               // a flagged beat reported for a read
  input logic [   IdxW-1:0] fail_index_i,
  input logic [NumMshr-1:0] held_i,               // txn has a CompAck held for an install
  input logic               dat_held_i,           // the last beat's line holds its CompAck

  // MSHR STATUS
  output logic       [NumMshr-1:0]               free_o,
  output logic       [NumMshr-1:0]               busy_o,
  output logic       [NumMshr-1:0]               open_o,       // still takes targets
  output logic       [NumMshr-1:0]               upgrade_o,
  output logic       [NumMshr-1:0]               sending_o,    // waits for REQ
  output logic       [NumMshr-1:0]               wait_data_o,
  output logic       [NumMshr-1:0]               wait_comp_o,
  output logic       [NumMshr-1:0]               granted_o,    // upgrade install not taken
  output logic       [NumMshr-1:0]               acking_o,     // CompAck not yet sent
  output logic       [NumMshr-1:0]               void_o,       // waits for a fill buffer line
  output logic       [NumMshr-1:0]               failing_o,    // takes no target
  output logic       [NumMshr-1:0]               has_fb_o,
  output logic       [NumMshr-1:0][  FbIdxW-1:0] fb_o,
  output logic       [NumMshr-1:0][NumBeats-1:0] beat_o,
  output logic       [NumMshr-1:0][   LineW-1:0] line_o,
  output gl_req_op_e [NumMshr-1:0]               op_o,
  output logic       [NumMshr-1:0]               crit_beat_o,
  output logic       [NumMshr-1:0][    CntW-1:0] count_o,

  // STORE OR ATOMIC TARGET OF EACH MSHR
  output gl_perm_tgt_t [NumMshr-1:0] perm_o,

  // STORES OF A FAILING READ WHOSE LIST IS STILL HERE
  output logic [NumSt-1:0] fail_st_o,

  // PENDING-MISS QUEUE STATUS
  output logic [ NumPend-1:0]            pend_valid_o,
  output logic [ NumPend-1:0][LineW-1:0] pend_line_o,
  output logic [ NumPend-1:0][ CntW-1:0] pend_count_o,
  output logic [PendIdxW-1:0]            pend_tail_o,
  output logic [PendCntW-1:0]            pend_used_o,
  output logic                           pend_claim_o,  // head takes a free MSHR

  // LIST HANDED TO THE FILL BUFFER
  output logic    [ LineW-1:0] beat_line_o,
  output logic    [ UtagW-1:0] beat_utag_o,
  output gl_tgt_t [NumTgt-1:0] beat_tgt_o,
  output logic    [NumTgt-1:0] beat_dead_o,
  output logic    [  CntW-1:0] beat_count_o,

  // UPGRADE WAKES, REGISTERED BY THE PARENT
  output logic [NumSt-1:0] st_wake_o,
  output logic             amo_wake_o
);

  localparam int unsigned StIdxW = $clog2(NumSt);

  typedef enum logic [2:0] {
    MsFree  = 3'd0,
    MsSend  = 3'd1,  // read or upgrade waits for REQ
    MsData  = 3'd2,  // waits for CompData
    MsComp  = 3'd3,  // upgrade waits for Comp
    MsGrant = 3'd4,  // upgrade granted, install not yet taken
    MsInst  = 3'd5,  // upgrade install in the state pipe
    MsAck   = 3'd6,  // upgrade written, CompAck not yet sent
    MsVoid  = 3'd7   // read answered by Comp, waits for a fill buffer line
  } mshr_state_e;

  typedef struct packed {
    gl_tgt_t [NumTgt-1:0] tgt;
    logic [NumTgt-1:0]    dead;
    logic [CntW-1:0]      count;
  } tgt_list_t;

  typedef struct packed {
    logic [LineW-1:0] line;
    gl_req_op_e       op;
    logic             upgrade;  // waits for Comp, loads must retry
    logic [UtagW-1:0] utag;     // first target's, kept through merges
    tgt_list_t        list;
  } miss_t;

  function automatic logic kill_hits(logic valid, gl_ld_kill_t kill, gl_tgt_kind_e kind,
                                     logic [LdIdW-1:0] id);
    return valid && kind == TgtLoad && ld_kill_covers(id, kill.id, kill.younger);
  endfunction

  function automatic tgt_list_t kill_list(tgt_list_t list, logic valid, gl_ld_kill_t kill);
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (kill_hits(valid, kill, list.tgt[t].kind, list.tgt[t].id)) list.dead[t] = 1'b1;
    end
    return list;
  endfunction

  // Each slot and the count get a mux of their own. Guarding the whole call instead
  // built a mux of the whole list for every requester and MSHR. A merged target starts
  // live, since the registered kill never covers it.
  function automatic tgt_list_t merge_list(tgt_list_t list, logic hit, logic [NumTgt-1:0] slot,
                                           gl_tgt_t tgt, logic [CntW-1:0] count);
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (hit && slot[t]) begin
        list.tgt[t]  = tgt;
        list.dead[t] = 1'b0;
      end
    end
    if (hit) list.count = count;
    return list;
  endfunction

  // STATE
  mshr_state_e [ NumMshr-1:0]               state_q;
  mshr_state_e [ NumMshr-1:0]               state_d;
  miss_t       [ NumMshr-1:0]               miss_q;
  miss_t       [ NumMshr-1:0]               miss_d;
  logic        [ NumMshr-1:0]               has_fb_q;
  logic        [ NumMshr-1:0]               has_fb_d;
  logic        [ NumMshr-1:0][  FbIdxW-1:0] fb_q;
  logic        [ NumMshr-1:0][  FbIdxW-1:0] fb_d;
  logic        [ NumMshr-1:0][NumBeats-1:0] beat_q;
  logic        [ NumMshr-1:0][NumBeats-1:0] beat_d;
  logic        [ NumMshr-1:0]               fail_q;
  logic        [ NumMshr-1:0]               fail_d;

  miss_t       [ NumPend-1:0]               pend_q;
  miss_t       [ NumPend-1:0]               pend_d;
  logic        [PendIdxW-1:0]               pend_head_q;
  logic        [PendIdxW-1:0]               pend_head_d;
  logic        [PendCntW-1:0]               pend_used_q;
  logic        [PendCntW-1:0]               pend_used_d;

  // REQUESTER DECODE
  // Each requester's slot and entry are decoded here once. Indexing the lists with them
  // in every consumer built a wide mux per MSHR, queue entry and list copy.
  logic        [  NumReq-1:0][  NumTgt-1:0] req_slot;
  logic        [  NumReq-1:0][ NumMshr-1:0] req_to_mshr;
  logic        [  NumReq-1:0][ NumPend-1:0] req_to_pend;
  logic        [  NumReq-1:0][    CntW-1:0] req_count;  // list length after the merge

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      req_count[r] = CntW'(to_slot_i[r]) + 1'b1;
      for (int unsigned t = 0; t < NumTgt; t++) req_slot[r][t] = to_slot_i[r] == SlotW'(t);
      for (int unsigned i = 0; i < NumMshr; i++) begin
        req_to_mshr[r][i] = to_mshr_i[r] && to_index_i[r] == IdxW'(i);
      end
      for (int unsigned q = 0; q < NumPend; q++) begin
        req_to_pend[r][q] = to_pend_i[r] && PendIdxW'(to_index_i[r]) == PendIdxW'(q);
      end
    end
  end

  // ENTRY STATUS
  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      free_o[i] = state_q[i] == MsFree;
      busy_o[i] = !free_o[i];
      open_o[i]       = state_q[i] == MsSend || state_q[i] == MsComp ||
          (state_q[i] == MsData && !has_fb_q[i] && !fail_q[i]);
      upgrade_o[i] = busy_o[i] && miss_q[i].upgrade;
      sending_o[i] = state_q[i] == MsSend;
      wait_data_o[i] = state_q[i] == MsData;
      wait_comp_o[i] = state_q[i] == MsComp;
      granted_o[i] = state_q[i] == MsGrant;
      acking_o[i] = state_q[i] == MsAck;
      void_o[i] = state_q[i] == MsVoid;
      failing_o[i] = fail_q[i];
      line_o[i] = miss_q[i].line;
      op_o[i] = miss_q[i].op;
      crit_beat_o[i] = miss_q[i].list.tgt[0].kind == TgtLoad && miss_q[i].list.tgt[0].offset[OffW-1];
      count_o[i] = miss_q[i].list.count;
      perm_o[i] = '0;
      for (int unsigned t = 0; t < NumTgt; t++) begin
        if (t < 32'(miss_q[i].list.count) && miss_q[i].list.tgt[t].kind != TgtLoad) begin
          perm_o[i].valid = 1'b1;
          perm_o[i].amo   = miss_q[i].list.tgt[t].kind == TgtAmo;
          perm_o[i].entry = perm_o[i].amo ? '0 : StBufW'(miss_q[i].list.tgt[t].id);
        end
      end
    end
    has_fb_o = has_fb_q;
    fb_o     = fb_q;
    beat_o   = beat_q;

    for (int unsigned q = 0; q < NumPend; q++) begin
      logic [PendIdxW:0] age;
      age = (PendIdxW + 1)'(q) + (PendIdxW + 1)'(NumPend) - (PendIdxW + 1)'(pend_head_q);
      if (age >= (PendIdxW + 1)'(NumPend)) age = age - (PendIdxW + 1)'(NumPend);
      pend_valid_o[q] = age < pend_used_q;
      pend_line_o[q]  = pend_q[q].line;
      pend_count_o[q] = pend_q[q].list.count;
    end
    begin
      logic [PendIdxW:0] tail;
      tail = (PendIdxW + 1)'(pend_head_q) + pend_used_q;
      if (tail >= (PendIdxW + 1)'(NumPend)) tail = tail - (PendIdxW + 1)'(NumPend);
      pend_tail_o = PendIdxW'(tail);
    end
  end

  assign pend_used_o  = pend_used_q;
  assign pend_claim_o = pend_used_q != '0 && |(free_o & ~held_i);

  // FREES AND QUEUE HEAD
  // The head does not take an MSHR whose txn is left with a held CompAck, because an Upgrade
  // behind that CompAck can close a loop through the victim buffer and the home.
  logic            fill_free;  // last beat frees the MSHR
  logic            fill_hand;  // and the queue head may take it
  logic            head_move;
  logic [IdxW-1:0] head_index;

  always_comb begin
    fill_free = dat_take_i && dat_last_i;
    fill_hand = fill_free && !dat_held_i;
    head_move = pend_used_q != '0 && (pend_claim_o || fill_hand || ack_free_i);
    if (pend_claim_o) head_index = claim_index_i;
    else if (fill_hand) head_index = dat_index_i;
    else head_index = ack_free_index_i;
  end

  // PENDING-MISS QUEUE
  always_comb begin
    logic [PendCntW-1:0] num_new;
    pend_d  = pend_q;
    num_new = '0;
    for (int unsigned q = 0; q < NumPend; q++) begin
      pend_d[q].list = kill_list(pend_q[q].list, kill_valid_i, kill_i);
    end

    for (int unsigned r = 0; r < NumReq; r++) begin
      if (to_pend_i[r] && to_fresh_i[r]) num_new = num_new + 1'b1;
      for (int unsigned q = 0; q < NumPend; q++) begin
        if (req_to_pend[r][q] && to_fresh_i[r]) begin
          pend_d[q].line      = req_line_i[r];
          pend_d[q].op        = req_op_i[r];
          pend_d[q].upgrade   = req_upgrade_i[r];
          pend_d[q].utag      = req_utag_i[r];
          pend_d[q].list.dead = '0;
        end
        pend_d[q].list =
            merge_list(pend_d[q].list, req_to_pend[r][q], req_slot[r], req_tgt_i[r], req_count[r]);
      end
    end

    pend_used_d = pend_used_q + num_new - PendCntW'(head_move);
    pend_head_d = pend_head_q;
    if (head_move) begin
      if (32'(pend_head_q) == NumPend - 1) pend_head_d = '0;
      else pend_head_d = pend_head_q + 1'b1;
    end
  end

  // QUEUE HEAD TAKING AN MSHR
  // The head is copied from its register with this cycle's kill marks and merges, so
  // requests merging into it do not pass through the queue's own next state.
  logic  [NumPend-1:0] head_onehot;
  miss_t               head_miss;

  always_comb begin
    for (int unsigned q = 0; q < NumPend; q++) head_onehot[q] = pend_head_q == PendIdxW'(q);
    head_miss      = pend_q[pend_head_q];
    head_miss.list = kill_list(head_miss.list, kill_valid_i, kill_i);
    for (int unsigned r = 0; r < NumReq; r++) begin
      head_miss.list = merge_list(
        head_miss.list,
        (req_to_pend[r] & head_onehot) != '0,
        req_slot[r],
        req_tgt_i[r],
        req_count[r]
      );
    end
  end

  // MSHRS
  always_comb begin
    state_d  = state_q;
    miss_d   = miss_q;
    has_fb_d = has_fb_q;
    fb_d     = fb_q;
    beat_d   = beat_q;

    for (int unsigned i = 0; i < NumMshr; i++) begin
      miss_d[i].list = kill_list(miss_q[i].list, kill_valid_i, kill_i);

      // A convert keeps the op of a request on REQ, because it must stay stable there;
      // the home answers an Upgrade from a non-holder with CompData anyway.
      if (upg_convert_i && 32'(upg_convert_index_i) == i) begin
        if (state_q[i] == MsSend) begin
          miss_d[i].upgrade = 1'b0;
          if (!(req_valid_i && req_index_i == IdxW'(i))) miss_d[i].op = ReqReadUnique;
        end else if (state_q[i] == MsComp) begin
          miss_d[i].upgrade = 1'b0;
          state_d[i]        = MsData;
        end
      end

      if (req_fire_i && req_index_i == IdxW'(i)) state_d[i] = miss_d[i].upgrade ? MsComp : MsData;

      if (dat_take_i && dat_index_i == IdxW'(i)) begin
        beat_d[i][dat_beat_i] = 1'b1;
        has_fb_d[i]           = 1'b1;
        fb_d[i]               = dat_fb_i;
        state_d[i]            = dat_last_i ? MsFree : MsData;
      end

      if (comp_take_i && comp_index_i == IdxW'(i)) state_d[i] = MsGrant;
      if (comp_void_i && comp_index_i == IdxW'(i)) state_d[i] = MsVoid;
      if (void_take_i && void_index_i == IdxW'(i)) state_d[i] = MsFree;
      if (inst_fire_i && inst_index_i == IdxW'(i)) state_d[i] = MsInst;
      if (inst_done_i && inst_done_index_i == IdxW'(i) && state_q[i] == MsInst) state_d[i] = MsAck;
      if (ack_free_i && ack_free_index_i == IdxW'(i)) state_d[i] = MsFree;

      if (head_move && head_index == IdxW'(i)) begin
        state_d[i] = MsSend;
        miss_d[i]  = head_miss;
      end

      for (int unsigned r = 0; r < NumReq; r++) begin
        if (req_to_mshr[r][i] && to_fresh_i[r]) begin
          state_d[i]          = MsSend;
          miss_d[i].line      = req_line_i[r];
          miss_d[i].op        = req_op_i[r];
          miss_d[i].upgrade   = req_upgrade_i[r];
          miss_d[i].utag      = req_utag_i[r];
          miss_d[i].list.dead = '0;
        end
        miss_d[i].list =
            merge_list(miss_d[i].list, req_to_mshr[r][i], req_slot[r], req_tgt_i[r], req_count[r]);
      end

      if (state_d[i] == MsFree || state_d[i] == MsSend) begin
        has_fb_d[i] = 1'b0;
        beat_d[i]   = '0;
      end

      // the mark lasts while the read waits for its beats
      fail_d[i] = (fail_q[i] || (fail_i && fail_index_i == IdxW'(i))) && state_d[i] == MsData;
    end
  end

  // LIST HANDED TO THE FILL BUFFER
  // A first beat or a voided read never meets an allocation or a queue head in its own MSHR,
  // so its list is built from the registered entry and this cycle's merges, off the
  // allocation path.
  logic      [NumMshr-1:0] list_onehot;
  tgt_list_t               beat_list;

  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) list_onehot[i] = list_index_i == IdxW'(i);
    beat_line_o = miss_q[list_index_i].line;
    beat_utag_o = miss_q[list_index_i].utag;
    beat_list   = kill_list(miss_q[list_index_i].list, kill_valid_i, kill_i);
    for (int unsigned r = 0; r < NumReq; r++) begin
      beat_list = merge_list(beat_list, (req_to_mshr[r] & list_onehot) != '0, req_slot[r],
                             req_tgt_i[r], req_count[r]);
    end
    beat_tgt_o   = beat_list.tgt;
    beat_dead_o  = beat_list.dead;
    beat_count_o = beat_list.count;
  end

  // TARGET WAKES
  typedef struct packed {
    logic [NumSt-1:0] st;
    logic             amo;
  } wake_t;

  // the store buffer entries and the atomic among a list's targets
  function automatic wake_t wakes_of(gl_tgt_t [NumTgt-1:0] tgt, logic [CntW-1:0] count);
    wake_t wake;
    wake = '0;
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (t < 32'(count)) begin
        if (tgt[t].kind == TgtStore && 32'(tgt[t].id) < NumSt)
          wake.st[tgt[t].id[StIdxW-1:0]] = 1'b1;
        if (tgt[t].kind == TgtAmo) wake.amo = 1'b1;
      end
    end
    return wake;
  endfunction

  // The stores of a read marked failing before its first beat are listed here. Merges of
  // this cycle are added by the parent.
  assign fail_st_o = fail_i && !has_fb_q[fail_index_i] ? wakes_of(
      miss_q[fail_index_i].list.tgt, miss_q[fail_index_i].list.count
  ).st : '0;

  // Stores and the atomic on an upgrade wake once M is written.
  logic  done_wakes;
  wake_t done_wake;

  always_comb begin
    done_wakes = inst_done_i && state_q[inst_done_index_i] == MsInst && !inst_done_taken_i;
    done_wake = done_wakes ?
        wakes_of(miss_q[inst_done_index_i].list.tgt, miss_q[inst_done_index_i].list.count) : '0;
    st_wake_o = done_wake.st;
    amo_wake_o = done_wake.amo;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumMshr; i++) state_q[i] <= MsFree;
      has_fb_q    <= '0;
      fb_q        <= '0;
      beat_q      <= '0;
      fail_q      <= '0;
      pend_head_q <= '0;
      pend_used_q <= '0;
    end else begin
      state_q     <= state_d;
      has_fb_q    <= has_fb_d;
      fb_q        <= fb_d;
      beat_q      <= beat_d;
      fail_q      <= fail_d;
      pend_head_q <= pend_head_d;
      pend_used_q <= pend_used_d;
    end
  end

  // Payload flops carry no reset: every use is qualified by a state that is reset.
  always_ff @(posedge clk_i) begin
    miss_q <= miss_d;
    pend_q <= pend_d;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic list_overflow;
  logic pend_upgrade;

  always_comb begin
    pend_upgrade = 1'b0;
    for (int unsigned q = 0; q < NumPend; q++) begin
      if (pend_valid_o[q] && pend_q[q].upgrade) pend_upgrade = 1'b1;
    end
    list_overflow = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      if (busy_o[i] && 32'(count_o[i]) > NumTgt) list_overflow = 1'b1;
    end
    for (int unsigned q = 0; q < NumPend; q++) begin
      if (pend_valid_o[q] && 32'(pend_count_o[q]) > NumTgt) list_overflow = 1'b1;
    end
  end

  // bounded lists and queue
  a_list_bound :
  assert property (!list_overflow);
  a_pend_bound :
  assert property (32'(pend_used_q) <= NumPend);
  // an Upgrade never waits in the queue, out of the state pipe's view
  a_pend_no_upgrade :
  assert property (!pend_upgrade);
  // a failing mark belongs to a read that waits for its beats and takes no target
  logic [NumMshr-1:0] fail_stray;
  always_comb begin
    for (int unsigned i = 0; i < NumMshr; i++) begin
      fail_stray[i] = fail_q[i] && (state_q[i] != MsData || miss_q[i].upgrade);
    end
  end
  a_fail_reading :
  assert property (fail_stray == '0);
  for (genvar r = 0; r < NumReq; r++) begin : g_fail_merge
    a_fail_no_merge :
    assert property (to_mshr_i[r] && !to_fresh_i[r] |-> !fail_q[to_index_i[r]]);
  end
  a_fail_from_read :
  assert property (fail_i |-> state_q[fail_index_i] == MsData && !fail_q[fail_index_i]);
  // only a read or a converted upgrade takes beats
  a_beat_for_read :
  assert property (dat_take_i |-> state_q[dat_index_i] == MsData && !miss_q[dat_index_i].upgrade);
  // a queue head taking an MSHR is on REQ in the next cycle
  a_head_req_next :
  assert property (head_move |=> sending_o != '0);
  // the state pipe completes only the upgrades it was given
  a_inst_done_known :
  assert property (inst_done_i |-> state_q[inst_done_index_i] == MsInst);
  // a Comp is taken as a grant error only by a read with no beat in, which then frees
  // when it hands its list over
  a_void_from_read :
  assert property (comp_void_i |-> state_q[comp_index_i] == MsData && !has_fb_q[comp_index_i]);
  a_void_frees :
  assert property (void_take_i |-> state_q[void_index_i] == MsVoid &&
      state_d[void_index_i] == MsFree);
  // only a load target asks for a critical beat
  a_crit_load_only :
  assert property (req_valid_i && miss_q[req_index_i].list.tgt[0].kind != TgtLoad |->
      !crit_beat_o[req_index_i]);
`endif

endmodule
