// Fill buffer: received lines with their targets until installed and answered.
module gl_mshr_fill
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumReq = NumPipes + 1,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumTgt = Cfg.NumTargets,
  localparam int unsigned NumSt = Cfg.NumStBuf,
  localparam int unsigned IdxW = $clog2(Cfg.NumMshr),
  localparam int unsigned FbIdxW = $clog2(NumFb),
  localparam int unsigned SlotW = $clog2(NumTgt),
  localparam int unsigned CntW = $clog2(NumTgt + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // BEATS FROM DAT IN
  input  logic                   beat_valid_i,       // an expected beat transfers
  input  logic                   beat_first_i,       // takes a free entry
  input  logic                   beat_last_i,
  input  logic      [FbIdxW-1:0] beat_entry_i,
  input  logic      [  IdxW-1:0] beat_txn_i,
  input  logic      [ LineW-1:0] beat_line_i,
  input  logic      [ UtagW-1:0] beat_utag_i,
  input  gl_tgt_t   [NumTgt-1:0] beat_tgt_i,         // handed over by the MSHR
  input  logic      [NumTgt-1:0] beat_dead_i,
  input  logic      [  CntW-1:0] beat_count_i,
  input  logic                   beat_i,             // beat index in the line
  input  gl_moesi_e              beat_grant_i,
  input  logic      [       2:0] beat_grant_code_i,
  input  logic                   beat_error_i,
  input  logic                   beat_failing_i,     // its read had a flagged beat reported
  input  logic      [ BeatW-1:0] beat_data_i,
  output logic      [FbIdxW-1:0] alloc_entry_o,
  output logic                   line_failed_o,      // this last beat ends a failed fill
  output logic                   line_held_o,        // this last beat's line holds its CompAck

  // STORES OF A FAILING READ, FROM ITS OPEN LINE
  input  logic              drop_i,
  input  logic [FbIdxW-1:0] drop_entry_i,
  output logic [ NumSt-1:0] drop_st_o,

  // READ ANSWERED BY COMP, NO DATA
  input logic            void_valid_i,  // takes the entry at alloc_entry_o
  input logic [IdxW-1:0] void_txn_i,

  // MERGES
  input logic    [NumReq-1:0]            merge_i,
  input logic    [NumReq-1:0][ IdxW-1:0] merge_entry_i,
  input logic    [NumReq-1:0][SlotW-1:0] merge_slot_i,
  input gl_tgt_t [NumReq-1:0]            merge_tgt_i,

  // LOAD KILL, REGISTERED
  input logic        kill_valid_i,
  input gl_ld_kill_t kill_i,

  // STATE PIPE AND COMPACK
  input logic                   inst_fire_i,
  input logic      [FbIdxW-1:0] inst_entry_i,
  input logic                   inst_done_i,
  input logic      [FbIdxW-1:0] inst_done_entry_i,
  input logic                   inst_done_taken_i,  // the install granted its store or atomic
  input logic                   ack_fire_i,
  input logic      [FbIdxW-1:0] ack_entry_i,
  input logic                   fb_snoop_i,
  input logic      [ MshrW-1:0] fb_snoop_index_i,
  input gl_moesi_e              fb_snoop_state_i,

  // ENTRY STATUS
  output logic      [NumFb-1:0]           free_o,
  output logic      [NumFb-1:0]           seen_o,        // open, full or installing
  output logic      [NumFb-1:0]           open_o,
  output logic      [NumFb-1:0]           full_o,
  output logic      [NumFb-1:0]           ack_o,         // CompAck offered
  output logic      [NumFb-1:0]           owe_o,         // CompAck not yet sent
  output logic      [NumFb-1:0]           held_o,        // CompAck held, not yet sent
  output logic      [NumFb-1:0][IdxW-1:0] txn_o,
  output logic      [NumFb-1:0][CntW-1:0] count_o,
  output gl_moesi_e [NumFb-1:0]           inst_grant_o,  // as decided at the first beat
  output logic      [NumFb-1:0][     2:0] grant_code_o,  // first beat's grant field

  // FILL BUFFER VIEW
  output logic      [NumFb-1:0]               fb_valid_o,
  output logic      [NumFb-1:0][   LineW-1:0] fb_line_o,
  output gl_moesi_e [NumFb-1:0]               fb_state_o,
  output logic      [NumFb-1:0][LineBits-1:0] fb_data_o,
  output logic      [NumFb-1:0][   UtagW-1:0] fb_utag_o,

  // STORE OR ATOMIC TARGET OF EACH LINE
  output gl_perm_tgt_t [NumFb-1:0] fb_perm_o,

  // FILL ANSWERS
  output logic         [NumPipes-1:0] fill_valid_o,
  output gl_fill_rsp_t [NumPipes-1:0] fill_rsp_o,
  input  logic         [NumPipes-1:0] fill_stop_i,

  // NOTICE ORDER
  input  logic notice_mark_i,  // from the state pipe
  output logic notice_mark_o,  // to the load pipes
  output logic notice_hold_o,  // covered answers are still here

  // WAKES, REGISTERED BY THE PARENT
  output logic [NumSt-1:0] st_wake_o,
  output logic [NumSt-1:0] st_wake_err_o,
  output logic             amo_wake_o,
  output logic             amo_wake_err_o
);

  localparam int unsigned NumAns = NumFb * NumTgt;
  localparam int unsigned StIdxW = $clog2(NumSt);

  typedef enum logic [2:0] {
    FbFree  = 3'd0,
    FbOpen  = 3'd1,  // first beat in, MSHR still owns the line
    FbFull  = 3'd2,  // both beats in, install not yet taken
    FbInst  = 3'd3,  // install in the state pipe
    FbDrain = 3'd4   // installed or failed, answers and CompAck may remain
  } fb_state_e;

  // the store buffer entry or atomic unit among a list's targets
  function automatic gl_perm_tgt_t perm_of(gl_tgt_t [NumTgt-1:0] tgt, logic [CntW-1:0] count);
    gl_perm_tgt_t perm;
    perm = '0;
    for (int unsigned t = 0; t < NumTgt; t++) begin
      if (t < 32'(count) && tgt[t].kind != TgtLoad) begin
        perm.valid = 1'b1;
        perm.amo   = tgt[t].kind == TgtAmo;
        perm.entry = tgt[t].kind == TgtAmo ? '0 : StBufW'(tgt[t].id);
      end
    end
    return perm;
  endfunction

  function automatic logic kill_hits(logic valid, gl_ld_kill_t kill, gl_tgt_kind_e kind,
                                     logic [LdIdW-1:0] id);
    return valid && kind == TgtLoad && ld_kill_covers(id, kill.id, kill.younger);
  endfunction

  // STATE
  fb_state_e [NumFb-1:0]               st_q;
  fb_state_e [NumFb-1:0]               st_d;
  logic      [NumFb-1:0][   LineW-1:0] line_q;
  logic      [NumFb-1:0][   LineW-1:0] line_d;
  logic      [NumFb-1:0][   UtagW-1:0] utag_q;
  logic      [NumFb-1:0][   UtagW-1:0] utag_d;
  logic      [NumFb-1:0][LineBits-1:0] data_q;
  logic      [NumFb-1:0][LineBits-1:0] data_d;
  gl_moesi_e [NumFb-1:0]               grant_q;  // lowered by snoops
  gl_moesi_e [NumFb-1:0]               grant_d;
  gl_moesi_e [NumFb-1:0]               inst_grant_q;
  gl_moesi_e [NumFb-1:0]               inst_grant_d;
  logic      [NumFb-1:0][         2:0] grant_code_q;
  logic      [NumFb-1:0][         2:0] grant_code_d;
  logic      [NumFb-1:0][NumBeats-1:0] beat_q;
  logic      [NumFb-1:0][NumBeats-1:0] beat_d;
  logic      [NumFb-1:0][NumBeats-1:0] err_q;
  logic      [NumFb-1:0][NumBeats-1:0] err_d;
  logic      [NumFb-1:0][    IdxW-1:0] txn_q;
  logic      [NumFb-1:0][    IdxW-1:0] txn_d;
  logic      [NumFb-1:0]               ack_q;
  logic      [NumFb-1:0]               ack_d;
  logic      [NumFb-1:0]               ack_hold_q;  // CompAck waits for the install
  logic      [NumFb-1:0]               ack_hold_d;
  logic      [NumFb-1:0]               held_q;  // ack_hold_q until the CompAck has left
  logic      [NumFb-1:0]               held_d;
  logic      [NumFb-1:0][   NumFb-1:0] ahead_q;  // older lines on the txn that owe a CompAck
  logic      [NumFb-1:0][   NumFb-1:0] ahead_d;
  gl_tgt_t   [NumFb-1:0][  NumTgt-1:0] tgt_q;
  gl_tgt_t   [NumFb-1:0][  NumTgt-1:0] tgt_d;
  logic      [NumFb-1:0][  NumTgt-1:0] dead_q;
  logic      [NumFb-1:0][  NumTgt-1:0] dead_d;
  logic      [NumFb-1:0][    CntW-1:0] count_q;
  logic      [NumFb-1:0][    CntW-1:0] count_d;
  logic      [NumFb-1:0][  NumTgt-1:0] done_q;  // answered
  logic      [NumFb-1:0][  NumTgt-1:0] done_d;
  logic      [NumFb-1:0][  NumTgt-1:0] marked_q;  // reached by a mark, unmasked
  logic      [NumFb-1:0][  NumTgt-1:0] marked_d;
  logic      [NumFb-1:0][  NumTgt-1:0] cover_live;  // covered by a mark, not yet answered
  logic      [NumFb-1:0][  NumTgt-1:0] killed;  // covered by the registered kill
  logic      [NumFb-1:0]               closed;  // past the last beat, or free
  logic      [NumFb-1:0]               leave;  // line visible to the state pipe or installed
  logic                                covering;
  logic                                covering_q;

  // ENTRY STATUS
  always_comb begin
    alloc_entry_o = '0;
    for (int f = NumFb - 1; f >= 0; f--) begin
      if (st_q[f] == FbFree) alloc_entry_o = FbIdxW'(f);
    end
    for (int unsigned f = 0; f < NumFb; f++) begin
      free_o[f]       = st_q[f] == FbFree;
      open_o[f]       = st_q[f] == FbOpen;
      full_o[f]       = st_q[f] == FbFull;
      seen_o[f]       = st_q[f] == FbOpen || st_q[f] == FbFull || st_q[f] == FbInst;
      fb_valid_o[f]   = st_q[f] == FbFull || st_q[f] == FbInst;
      fb_line_o[f]    = line_q[f];
      fb_state_o[f]   = grant_q[f];
      fb_data_o[f]    = data_q[f];
      fb_utag_o[f]    = utag_q[f];
      inst_grant_o[f] = inst_grant_q[f];
      grant_code_o[f] = grant_code_q[f];
      ack_o[f]        = ack_q[f] & ~ack_hold_q[f] & ~(|ahead_q[f]);
      owe_o[f]        = ack_q[f];
      held_o[f]       = held_q[f];
      fb_perm_o[f]    = perm_of(tgt_q[f], count_q[f]);
      txn_o[f]        = txn_q[f];
      count_o[f]      = count_q[f];
    end
  end

  // FILL ANSWERS
  logic    [   NumFb-1:0][NumTgt-1:0] ans_data;  // live load target whose beat is in
  logic    [NumPipes-1:0][NumAns-1:0] ans_ready;
  logic    [NumPipes-1:0][NumAns-1:0] ans_taken_pipe;
  gl_tgt_t [  NumAns-1:0]             ans_tgt;
  logic    [  NumAns-1:0]             ans_taken;
  logic    [   NumFb-1:0]             answers_left;
  logic    [NumPipes-1:0]             ans_covered;

  // A target that the registered kill covers is held back here and marked dead for the
  // next cycle. It still counts in answers_left, so its line cannot free before the mark.
  always_comb begin
    answers_left = '0;
    ans_ready    = '0;
    for (int unsigned f = 0; f < NumFb; f++) begin
      for (int unsigned t = 0; t < NumTgt; t++) begin
        logic waiting;
        ans_tgt[f*NumTgt+t] = tgt_q[f][t];
        killed[f][t] = kill_hits(kill_valid_i, kill_i, tgt_q[f][t].kind, tgt_q[f][t].id);
        waiting = st_q[f] != FbFree && t < 32'(count_q[f]) && tgt_q[f][t].kind == TgtLoad &&
            !dead_q[f][t] && !done_q[f][t];
        if (waiting) answers_left[f] = 1'b1;
        ans_data[f][t] = waiting && beat_q[f][tgt_q[f][t].offset[OffW-1]];
        for (int unsigned p = 0; p < NumPipes; p++) begin
          ans_ready[p][f*NumTgt+t] = ans_data[f][t] && 32'(tgt_q[f][t].pipe) == p && !killed[f][t];
        end
      end
    end
  end

  always_comb begin
    ans_taken = '0;
    for (int unsigned p = 0; p < NumPipes; p++) ans_taken = ans_taken | ans_taken_pipe[p];
  end

  for (genvar p = 0; p < NumPipes; p++) begin : gen_answer
    gl_mshr_answer #(
      .Cfg(Cfg)
    ) u_answer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_i     (ans_ready[p]),
      .tgt_i       (ans_tgt),
      .fb_data_i   (data_q),
      .fb_err_i    (err_q),
      .taken_o     (ans_taken_pipe[p]),
      .cover_i     (cover_live),
      .closed_i    (closed),
      .mark_i      (notice_mark_i),
      .covered_o   (ans_covered[p]),
      .kill_valid_i(kill_valid_i),
      .kill_i      (kill_i),
      .fill_valid_o(fill_valid_o[p]),
      .fill_rsp_o  (fill_rsp_o[p]),
      .fill_stop_i (fill_stop_i[p])
    );
  end

  // NEXT STATE
  // lines on a txn whose CompAck is still owed after this cycle
  function automatic logic [NumFb-1:0] owing_on(logic [IdxW-1:0] txn);
    logic [NumFb-1:0] owing;
    for (int unsigned f = 0; f < NumFb; f++) begin
      owing[f] = ack_q[f] && txn_q[f] == txn && !(ack_fire_i && ack_entry_i == FbIdxW'(f));
    end
    return owing;
  endfunction

  logic [NumReq-1:0][NumFb-1:0] merge_to;
  logic [ NumFb-1:0]            perm_merge;  // a store or atomic target merges in this cycle

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned f = 0; f < NumFb; f++) begin
        merge_to[r][f] = merge_i[r] && FbIdxW'(merge_entry_i[r]) == FbIdxW'(f);
      end
    end
    for (int unsigned f = 0; f < NumFb; f++) begin
      perm_merge[f] = merge_to[NumPipes][f] && merge_tgt_i[NumPipes].kind != TgtLoad;
    end
  end

  always_comb begin
    st_d         = st_q;
    line_d       = line_q;
    utag_d       = utag_q;
    data_d       = data_q;
    grant_d      = grant_q;
    inst_grant_d = inst_grant_q;
    grant_code_d = grant_code_q;
    beat_d       = beat_q;
    err_d        = err_q;
    txn_d        = txn_q;
    ack_d        = ack_q;
    ack_hold_d   = ack_hold_q;
    held_d       = held_q;
    ahead_d      = ahead_q;
    tgt_d        = tgt_q;
    dead_d       = dead_q;
    count_d      = count_q;
    done_d       = done_q | ans_taken;

    for (int unsigned f = 0; f < NumFb; f++) begin
      dead_d[f] = dead_q[f] | killed[f];
      if (fb_snoop_i && 32'(fb_snoop_index_i) == f) grant_d[f] = fb_snoop_state_i;
      if (inst_fire_i && inst_entry_i == FbIdxW'(f)) st_d[f] = FbInst;
      if (inst_done_i && inst_done_entry_i == FbIdxW'(f) && st_q[f] == FbInst) begin
        st_d[f]       = FbDrain;
        ack_hold_d[f] = 1'b0;
      end
      if (ack_fire_i && ack_entry_i == FbIdxW'(f)) begin
        ack_d[f]  = 1'b0;
        held_d[f] = 1'b0;
      end
      if (st_q[f] == FbDrain && !answers_left[f] && !ack_q[f]) st_d[f] = FbFree;
    end

    // the first beat takes the MSHR's targets, with those merged in this cycle
    if (beat_valid_i) begin
      if (beat_first_i) begin
        st_d[beat_entry_i]         = FbOpen;
        line_d[beat_entry_i]       = beat_line_i;
        utag_d[beat_entry_i]       = beat_utag_i;
        tgt_d[beat_entry_i]        = beat_tgt_i;
        dead_d[beat_entry_i]       = beat_dead_i;
        count_d[beat_entry_i]      = beat_count_i;
        done_d[beat_entry_i]       = '0;
        beat_d[beat_entry_i]       = '0;
        err_d[beat_entry_i]        = '0;
        txn_d[beat_entry_i]        = beat_txn_i;
        // the first beat's grant decides the line's state
        grant_d[beat_entry_i]      = beat_grant_i;
        inst_grant_d[beat_entry_i] = beat_grant_i;
        grant_code_d[beat_entry_i] = beat_grant_code_i;
      end
      data_d[beat_entry_i][beat_i*BeatW+:BeatW] = beat_data_i;
      beat_d[beat_entry_i][beat_i]              = 1'b1;
      err_d[beat_entry_i][beat_i]               = beat_error_i;
      if (beat_last_i) begin
        ack_d[beat_entry_i]   = 1'b1;
        ahead_d[beat_entry_i] = owing_on(beat_txn_i);
        // A flag on one beat fails both halves, so that no load is answered OK after the
        // notice that the line was not installed. A read marked failing fails whatever it
        // takes, since its stores are already dropped.
        if (beat_failing_i) err_d[beat_entry_i] = '1;
        if (|err_d[beat_entry_i]) err_d[beat_entry_i] = '1;
        st_d[beat_entry_i] = (|err_d[beat_entry_i]) ? FbDrain : FbFull;
      end
    end

    // A voided read drains at once, with both halves flagged so that its loads get ERROR.
    if (void_valid_i) begin
      st_d[alloc_entry_o]         = FbDrain;
      line_d[alloc_entry_o]       = beat_line_i;
      utag_d[alloc_entry_o]       = beat_utag_i;
      tgt_d[alloc_entry_o]        = beat_tgt_i;
      dead_d[alloc_entry_o]       = beat_dead_i;
      count_d[alloc_entry_o]      = beat_count_i;
      done_d[alloc_entry_o]       = '0;
      beat_d[alloc_entry_o]       = '1;
      err_d[alloc_entry_o]        = '1;
      txn_d[alloc_entry_o]        = void_txn_i;
      grant_d[alloc_entry_o]      = MoesiI;
      inst_grant_d[alloc_entry_o] = MoesiI;
      ack_d[alloc_entry_o]        = 1'b1;
      ack_hold_d[alloc_entry_o]   = 1'b0;
      held_d[alloc_entry_o]       = 1'b0;
      ahead_d[alloc_entry_o]      = owing_on(void_txn_i);
    end

    if (ack_fire_i) begin
      for (int unsigned f = 0; f < NumFb; f++) ahead_d[f][ack_entry_i] = 1'b0;
    end

    // Merges, one mux per slot. A merge is never covered by the registered kill, and it is
    // written over the marks, so a slot reused for it starts live.
    for (int unsigned r = 0; r < NumReq; r++) begin
      for (int unsigned f = 0; f < NumFb; f++) begin
        for (int unsigned t = 0; t < NumTgt; t++) begin
          if (merge_to[r][f] && merge_slot_i[r] == SlotW'(t)) begin
            tgt_d[f][t]  = merge_tgt_i[r];
            dead_d[f][t] = 1'b0;
          end
        end
        if (merge_to[r][f]) count_d[f] = CntW'(merge_slot_i[r]) + 1'b1;
      end
    end

    // A store or atomic target holds the CompAck until its install has granted it, so the
    // home sends no snoop for the line before. A failed line installs nothing. The load
    // pipes merge only loads, so their merges of this cycle are left out, which keeps the
    // kill and the load pipes' hit compare off this register.
    if (beat_valid_i && beat_last_i) begin
      ack_hold_d[beat_entry_i] = !(|err_d[beat_entry_i]) &&
          (fb_perm_o[beat_entry_i].valid || perm_merge[beat_entry_i]);
      held_d[beat_entry_i] = ack_hold_d[beat_entry_i];
    end
  end

  assign line_failed_o = beat_valid_i && beat_last_i && (|err_d[beat_entry_i]);
  assign line_held_o   = beat_valid_i && beat_last_i && ack_hold_d[beat_entry_i];

  // NOTICE ORDER
  // A mark from the state pipe covers every live load target whose line had both beats in
  // before the mark's cycle. The pipes get the mark at once and a second one in the cycle
  // after the last covered answer has been handed over, so they count those answers as
  // read before the mark. Until then the notices are held back. Marks that arrive
  // meanwhile merge into the same cover.
  // An open line is left out, because it is in no way and the state pipe sees it in the
  // fill buffer only from the cycle after its last beat, so it cannot leave in this cycle.
  // The cover is masked with the live targets when it is read, one cycle later than it
  // would be on the register's input, which gives the same value and keeps the merges out
  // of the register's path. A target of the registered kill leaves the cover at once, so
  // the second mark comes when it would with a kill applied in its own cycle.
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      closed[f] = st_q[f] != FbOpen;
      leave[f]  = st_q[f] != FbOpen && st_q[f] != FbFree;
      for (int unsigned t = 0; t < NumTgt; t++) begin
        cover_live[f][t] = marked_q[f][t] && ans_data[f][t] && !killed[f][t];
        marked_d[f][t]   = cover_live[f][t] || (notice_mark_i && leave[f]);
      end
    end
  end

  // An answer hidden by the registered kill leaves the cover in that cycle.
  assign covering      = cover_live != '0 || (ans_covered & fill_valid_o) != '0;
  assign notice_mark_o = notice_mark_i || (covering_q && !covering);
  assign notice_hold_o = covering;

  // WAKES
  // A failed line wakes its stores and atomic with the error in the cycle after its last
  // beat, from the registered list, so that targets merged with that beat are included.
  // The stores of a read marked failing were woken at the mark, and only its atomic is left.
  logic              failed_q;
  logic              failed_dropped_q;
  logic [FbIdxW-1:0] failed_entry_q;
  logic              void_q;
  logic [FbIdxW-1:0] void_entry_q;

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

  logic  done_wakes;
  wake_t done_wake;
  wake_t failed_wake;
  wake_t void_wake;

  always_comb begin
    done_wakes = inst_done_i && st_q[inst_done_entry_i] == FbInst && !inst_done_taken_i;
    done_wake = done_wakes ? wakes_of(tgt_q[inst_done_entry_i], count_q[inst_done_entry_i]) : '0;
    failed_wake = failed_q ? wakes_of(tgt_q[failed_entry_q], count_q[failed_entry_q]) : '0;
    void_wake = void_q ? wakes_of(tgt_q[void_entry_q], count_q[void_entry_q]) : '0;
    st_wake_o = done_wake.st | void_wake.st;
    amo_wake_o = done_wake.amo | void_wake.amo;
    st_wake_err_o = failed_dropped_q ? '0 : failed_wake.st;
    amo_wake_err_o = failed_wake.amo;
  end

  assign drop_st_o = drop_i ? wakes_of(tgt_q[drop_entry_i], count_q[drop_entry_i]).st : '0;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned f = 0; f < NumFb; f++) st_q[f] <= FbFree;
      failed_q         <= 1'b0;
      failed_dropped_q <= 1'b0;
      failed_entry_q   <= '0;
      void_q           <= 1'b0;
      void_entry_q     <= '0;
      beat_q           <= '0;
      err_q            <= '0;
      txn_q            <= '0;
      ack_q            <= '0;
      ack_hold_q       <= '0;
      held_q           <= '0;
      ahead_q          <= '0;
      done_q           <= '0;
      marked_q         <= '0;
      covering_q       <= 1'b0;
    end else begin
      st_q             <= st_d;
      failed_q         <= line_failed_o;
      failed_dropped_q <= beat_failing_i;
      failed_entry_q   <= beat_entry_i;
      void_q           <= void_valid_i;
      void_entry_q     <= alloc_entry_o;
      beat_q           <= beat_d;
      err_q            <= err_d;
      txn_q            <= txn_d;
      ack_q            <= ack_d;
      ack_hold_q       <= ack_hold_d;
      held_q           <= held_d;
      ahead_q          <= ahead_d;
      done_q           <= done_d;
      marked_q         <= marked_d;
      covering_q       <= covering;
    end
  end

  // Payload flops carry no reset: every use is qualified by a state that is reset.
  always_ff @(posedge clk_i) begin
    line_q       <= line_d;
    utag_q       <= utag_d;
    data_q       <= data_d;
    grant_q      <= grant_d;
    inst_grant_q <= inst_grant_d;
    grant_code_q <= grant_code_d;
    tgt_q        <= tgt_d;
    dead_q       <= dead_d;
    count_q      <= count_d;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic list_overflow;
  always_comb begin
    list_overflow = 1'b0;
    for (int unsigned f = 0; f < NumFb; f++) begin
      if (st_q[f] != FbFree && 32'(count_q[f]) > NumTgt) list_overflow = 1'b1;
    end
  end

  a_list_bound :
  assert property (!list_overflow);
  // every target answered at most once, and by one pipe
  a_answer_once :
  assert property ((ans_taken & done_q) == '0);
  a_answer_one_pipe :
  assert property ($countones(ans_taken) == $countones(ans_taken_pipe));
  a_first_beat_free :
  assert property (beat_valid_i && beat_first_i |-> st_q[beat_entry_i] == FbFree);
  // the CompAck hold leaves the load pipes' merges out
  for (genvar p = 0; p < NumPipes; p++) begin : g_pipe_loads
    a_pipe_merges_load :
    assert property (merge_i[p] |-> merge_tgt_i[p].kind == TgtLoad);
  end

  logic last_perm_valid;  // a store or atomic target on the line at its last beat

  assign last_perm_valid = perm_of(tgt_d[beat_entry_i], count_d[beat_entry_i]).valid;

  a_hold_sees_every_perm :
  assert property (beat_valid_i && beat_last_i && !(|err_d[beat_entry_i]) |->
                   ack_hold_d[beat_entry_i] == last_perm_valid);
  a_void_free :
  assert property (void_valid_i |-> st_q[alloc_entry_o] == FbFree);
  a_void_alone :
  assert property (void_valid_i |-> !(beat_valid_i && beat_first_i));
  // a second beat leaves the state decided at the first
  logic                   second_q;
  logic      [FbIdxW-1:0] second_entry_q;
  gl_moesi_e              second_grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q       <= 1'b0;
      second_entry_q <= '0;
      second_grant_q <= MoesiI;
    end else begin
      second_q       <= beat_valid_i && !beat_first_i;
      second_entry_q <= beat_entry_i;
      second_grant_q <= inst_grant_q[beat_entry_i];
    end
  end

  a_grant_from_first :
  assert property (second_q |-> inst_grant_q[second_entry_q] == second_grant_q);
  a_second_beat_open :
  assert property (beat_valid_i && !beat_first_i |-> st_q[beat_entry_i] == FbOpen);
  a_merge_open :
  assert property (merge_i != '0 |-> open_o != '0);
  a_inst_full :
  assert property (inst_fire_i |-> st_q[inst_entry_i] == FbFull);
  a_inst_done_known :
  assert property (inst_done_i |-> st_q[inst_done_entry_i] == FbInst);
  a_ack_owed :
  assert property (ack_fire_i |-> ack_q[ack_entry_i] && !ack_hold_q[ack_entry_i]);
  // a CompAck leaves only after the older ones on its txn, which owe theirs still
  a_ack_oldest :
  assert property (ack_fire_i |-> ahead_q[ack_entry_i] == '0);
  logic [NumFb-1:0] ahead_stray;
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      ahead_stray[f] = ahead_q[f] != '0 && !ack_q[f];
      for (int unsigned g = 0; g < NumFb; g++) begin
        if (ahead_q[f][g] && !(ack_q[g] && txn_q[g] == txn_q[f])) ahead_stray[f] = 1'b1;
      end
    end
  end
  a_ahead_owing :
  assert property (ahead_stray == '0);
  // A txn with a held CompAck is not allocated, so no line waits behind one, and a held line
  // owes its CompAck and has no newer line on its txn.
  logic [NumFb-1:0] held_stray;
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      held_stray[f] = (held_q[f] && !ack_q[f]) || (ack_hold_q[f] && !held_q[f]);
      for (int unsigned g = 0; g < NumFb; g++) begin
        if (ahead_q[f][g] && held_q[g]) held_stray[f] = 1'b1;
      end
    end
  end
  a_none_behind_held :
  assert property (held_stray == '0);
  // a held CompAck belongs to a line that still waits for its install
  logic [NumFb-1:0] hold_stray;
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      hold_stray[f] = ack_hold_q[f] && !(ack_q[f] && st_q[f] inside {FbFull, FbInst});
    end
  end
  a_ack_hold_installing :
  assert property (hold_stray == '0);
  // a drop reads an open line of a read that waits for its last beat
  a_drop_open :
  assert property (drop_i |-> st_q[drop_entry_i] == FbOpen);
  // the failed entry still holds its list when the wake reads it
  a_failed_held :
  assert property (failed_q |-> st_q[failed_entry_q] == FbDrain && ack_q[failed_entry_q]);
  // only a mark adds covered targets
  a_cover_from_mark :
  assert property (!notice_mark_i |=> (cover_live & ~$past(cover_live)) == '0);

  // every target of a held line that the registered kill covers is dead in the next cycle
  logic [NumFb-1:0][NumTgt-1:0] kill_listed;
  always_comb begin
    for (int unsigned f = 0; f < NumFb; f++) begin
      for (int unsigned t = 0; t < NumTgt; t++) begin
        kill_listed[f][t] = killed[f][t] && st_q[f] != FbFree && t < 32'(count_q[f]);
      end
    end
  end

  a_kill_marks_dead :
  assert property (kill_listed != '0 |=> ($past(kill_listed) & ~dead_q) == '0);
`endif

endmodule
