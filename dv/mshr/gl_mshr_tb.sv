// Self-checking testbench of the miss file with models of the pipes, the home and the state pipe.
`timescale 1ns / 1ps

module gl_mshr_tb;
  import gl_pkg::*;
  import gl_mshr_tb_pkg::*;

`ifdef GL_CFG_SMALL
  localparam gl_cfg_t Cfg = GlCfgSmall;
  localparam string CfgName = "small";
  localparam real StreamTarget = 0.18;
`else
  localparam gl_cfg_t Cfg = GlCfgLarge;
  localparam string CfgName = "large";
  localparam real StreamTarget = 0.36;
`endif

  localparam int NumPipes = Cfg.NumLdPipes;
  localparam int NumMshr = Cfg.NumMshr;
  localparam int NumTgt = Cfg.NumTargets;
  localparam int NumPend = Cfg.NumPendMiss;
  localparam int NumFb = Cfg.NumFillBuf;
  localparam int NumVb = Cfg.NumVictBuf;
  localparam int NumSt = Cfg.NumStBuf;
  localparam int NumReq = NumPipes + 1;
  localparam int PoolSize = 24;
  localparam int HotLines = 6;
  // 40 cycles at the home plus the fabric port's REQ register and DAT receive EB
  localparam int StreamLatency = 42;
  localparam int StreamLoop = 43;
  localparam int StreamStart = 500;
  localparam int StreamEnd = 2500;
  // loads stay off new entries for this long after a permission miss is refused for room
  localparam int HoldCycles = 64;
  // a refused store asks again after its back-off and the state pipe's stages
  localparam int StoreRetryGap = 8;
  // the held CompAck run sends one miss at a time until this cycle, then many
  localparam int HeldQuietEnd = 3000;

  // DUT CONNECTIONS
  logic                                          clk;
  logic                                          rst_n;
  logic             [NumPipes-1:0]               miss_valid;
  gl_miss_req_t     [NumPipes-1:0]               miss_req;
  gl_miss_res_e     [NumPipes-1:0]               miss_res;
  logic                                          perm_valid;
  gl_miss_req_t                                  perm_req;
  gl_miss_res_e                                  perm_res;
  logic             [   NumVb-1:0]               vb_valid;
  logic             [   NumVb-1:0][   LineW-1:0] vb_line;
  logic                                          kill_valid;
  gl_ld_kill_t                                   kill;
  logic             [NumPipes-1:0]               fill_valid;
  gl_fill_rsp_t     [NumPipes-1:0]               fill_rsp;
  logic             [NumPipes-1:0]               fill_stop;
  logic                                          notice_mark;
  logic                                          notice_pass;
  logic                                          notice_hold;
  logic                                          req_valid;
  gl_req_flit_t                                  req_flit;
  logic                                          req_stop;
  logic                                          dat_valid;
  gl_dat_in_flit_t                               dat_flit;
  logic                                          dat_stop;
  logic                                          dat_err_valid;
  logic             [    TxnW-1:0]               dat_err_txn;
  logic                                          dat_err_beat;
  logic                                          comp_valid;
  gl_rsp_in_flit_t                               comp_flit;
  logic                                          comp_stop;
  logic                                          ack_valid;
  gl_rsp_out_flit_t                              ack_flit;
  logic                                          ack_stop;
  logic                                          inst_valid;
  gl_install_t                                   inst;
  logic                                          inst_stop;
  logic                                          inst_done;
  gl_inst_kind_e                                 inst_done_kind;
  logic             [   MshrW-1:0]               inst_done_index;
  logic             [   NumFb-1:0]               fb_valid;
  logic             [   NumFb-1:0][   LineW-1:0] fb_line;
  gl_moesi_e        [   NumFb-1:0]               fb_state;
  logic             [   NumFb-1:0][LineBits-1:0] fb_data;
  logic                                          fb_snoop;
  logic             [   MshrW-1:0]               fb_snoop_index;
  gl_moesi_e                                     fb_snoop_state;
  logic             [ NumMshr-1:0]               mshr_valid;
  logic             [ NumMshr-1:0][   LineW-1:0] mshr_line;
  logic             [ NumMshr-1:0]               mshr_upgrade;
  logic                                          upg_convert;
  logic             [   MshrW-1:0]               upg_convert_index;
  logic             [   NumSt-1:0]               st_wake;
  logic             [   NumSt-1:0]               st_wake_err;
  logic                                          amo_wake;
  logic                                          amo_wake_err;
  logic                                          busy;
  logic                                          err_fill;
  logic             [   LineW-1:0]               err_fill_line;
  logic                                          err_proto;
  logic                                          err_clear;
  logic             [   NumFb-1:0][   UtagW-1:0] fb_utag;
  logic                                          err_fill_pulse;
  logic             [   LineW-1:0]               err_fill_line_pulse;
  logic                                          err_proto_pulse;

  gl_mshr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .miss_valid_i       (miss_valid),
    .miss_req_i         (miss_req),
    .miss_res_o         (miss_res),
    .perm_valid_i       (perm_valid),
    .perm_req_i         (perm_req),
    .perm_res_o         (perm_res),
    .perm_handover_i    (1'b0),
    .vb_valid_i         (vb_valid),
    .vb_line_i          (vb_line),
    .ld_kill_valid_i    (kill_valid),
    .ld_kill_i          (kill),
    .fill_valid_o       (fill_valid),
    .fill_rsp_o         (fill_rsp),
    .fill_stop_i        (fill_stop),
    .notice_mark_i      (notice_mark),
    .notice_mark_o      (notice_pass),
    .notice_hold_o      (notice_hold),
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
    .inst_done_taken_i  (1'b0),
    .fb_valid_o         (fb_valid),
    .fb_line_o          (fb_line),
    .fb_state_o         (fb_state),
    .fb_data_o          (fb_data),
    .fb_utag_o          (fb_utag),
    .fb_perm_o          (),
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
    .err_fill_o         (err_fill_pulse),
    .err_fill_line_o    (err_fill_line_pulse),
    .err_proto_o        (err_proto_pulse)
  );

  // STICKY ERRORS
  // The unit pulses its errors, so the checks read sticky copies that err_clear
  // clears, kept the way the register file keeps them.
  logic             err_fill_held_q;
  logic [LineW-1:0] err_fill_line_held_q;
  logic             err_proto_held_q;

  assign err_fill      = err_fill_held_q || err_fill_pulse;
  assign err_fill_line = err_fill_held_q ? err_fill_line_held_q : err_fill_line_pulse;
  assign err_proto     = err_proto_held_q || err_proto_pulse;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_fill_held_q      <= 1'b0;
      err_fill_line_held_q <= '0;
      err_proto_held_q     <= 1'b0;
    end else begin
      err_fill_held_q      <= err_fill && !err_clear;
      err_fill_line_held_q <= err_fill_line;
      err_proto_held_q     <= err_proto && !err_clear;
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RUN SETTINGS
  string test;
  int    seed;
  int    run_cycles;
  int    cyc;
  int    fails;
  bit    stream_mode;
  bit    inject_mode;
  bit    reset_mode;
  bit    notice_mode;
  bit    kill_mode;
  bit    starve_mode;
  bit    grant_mode;
  bit    order_mode;
  bit    prompt_mode;
  bit    held_mode;
  bit    fail_mode;
  bit    issuing;

  // probabilities in percent
  int    p_issue;
  int    p_perm;
  int    p_kill;
  int    p_req_stop;
  int    p_fill_stop;
  int    p_inst_stop;
  int    p_ack_stop;
  int    p_hot;
  int    p_mark;
  int    p_upgrade;
  int    lat_min;
  int    lat_max;

  task automatic fail(string text);
    fails++;
    $display("FAIL cycle %0d: %s", cyc, text);
    if (fails >= 10)
      $fatal(1, "TEST FAILED: %s %s seed %0d, %0d failures", test, CfgName, seed, fails);
  endtask

  function automatic int urand(int low, int high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // MODEL STATE
  logic [LineW-1:0] pool[PoolSize];
  load_c loads[$];  // waiting or accepted loads
  miss_c active[logic [LineW-1:0]];
  miss_c pend_fifo[$];
  int mshr_used;
  int unrequested;  // misses holding an MSHR whose read has not left
  miss_c by_txn[NumMshr];
  miss_c fill_ack_owed[NumMshr][$];  // fills that owe CompAck, oldest first
  miss_c upg_ack_owed[NumMshr];
  int line_gen[logic [LineW-1:0]];
  logic [LdIdW-1:0] next_id;
  int load_serial;
  int miss_serial;
  int half_sent;  // lines with one beat through the port

  typedef struct {
    int        txn;
    int        beat;
    int        due;
    logic      error;
    gl_moesi_e grant;
    miss_c     miss;
    bit        bogus;
    bit        unique_req;   // ReadUnique or converted upgrade
    bit        stray;        // sent to an upgrade that waits for Comp
    bit        after_first;  // the home sends it once the first beat has been taken
  } beat_t;
  beat_t beats    [$];
  beat_t dat_cur;
  bit    dat_busy;

  // The fabric port's receive buffer: one beat a cycle enters it, it shows to the MSHRs from
  // the next cycle in order, and a flagged beat is reported in the cycle after it entered.
  localparam int DatDepth = Cfg.DatInDepth;
  beat_t port_q           [    $];
  int    port_cycle       [    $];  // cycle each beat entered
  bit    report_next;
  int    report_next_txn;
  int    report_next_beat;
  int    st_drop_at       [NumSt];  // cycle of the report that drops the entry, -1 if none

  typedef struct {
    int txn;
    int due;
    bit bogus;
    bit voids;  // sent to a read that waits for CompData
  } comp_t;
  comp_t comps[$];

  typedef struct {
    int    index;
    int    due;
    miss_c miss;
  } convert_t;
  convert_t converts[$];

  typedef struct {
    gl_inst_kind_e kind;
    int            index;
    int            due;
    miss_c         miss;
  } done_t;
  done_t dones[$];

  int st_busy[NumSt];  // 0 idle, 1 waiting for its wake
  miss_c st_miss[NumSt];
  int amo_busy;
  miss_c amo_miss;

  // stores that ask again after a refusal, in the starvation run
  bit st_asking[NumSt];
  logic [LineW-1:0] st_line[NumSt];
  bit st_upgrade[NumSt];
  int st_due[NumSt];
  int st_refused_at[NumSt];  // first refusal, -1 before
  int longest_store_wait;
  int store_wait_bound;

  // load hold after a permission miss refused for room
  int hold_left;

  // expectations carried to the next cycle
  bit req_expect;
  bit req_expect_exact;
  logic [LineW-1:0] req_expect_line;
  bit proto_expect;
  int snoop_check_index;
  gl_moesi_e snoop_check_state;
  logic [LineW-1:0] snoop_check_line;
  bit err_fill_seen;
  bit err_fill_due;  // one fill error pulse expected in the next cycle
  logic [LineW-1:0] err_fill_first;
  int err_fill_cycle;

  // statistics
  int n_alloc;
  int n_merge;
  int n_queue;
  int n_retry;
  int n_answers;
  int n_fills;
  int n_error_fills;
  int n_upgrades;
  int n_kills;
  int n_wakes;
  int n_injected;
  int n_resets;
  int window_fills;
  int n_upgrade_refused;  // Upgrade refused with every MSHR busy and queue room left
  int n_unique_queued;  // permission miss for a read queued
  int n_loads_held;  // load refused by the hold although it had room
  int n_held_perm_taken;  // permission miss took an entry while loads were held
  int n_hold_lapsed;
  int n_grant_m_shared;  // bad grants taken, by kind
  int n_grant_s_unique;
  int n_grant_s_convert;
  int n_grant_none;
  int n_grant_code[3][8];  // grant errors by request (ReadShared, ReadUnique, converted) and code
  int n_grant_flagged[2];  // bad grants with the error flag, by ReadShared or unique request
  int n_differs_shared;  // beats with different grants, by request
  int n_differs_unique;
  int n_void_shared;  // Comp taken as a grant error, by request
  int n_void_unique;
  int n_void_convert;
  int n_void_late;  // CompData beats after such a Comp, dropped
  int n_send_convert;  // upgrade converted before REQ and sent as ReadUnique
  int n_ack_behind;  // upgrade CompAck owed while an older fill on its txn owes its own
  int n_ack_past_install;  // fill CompAck due on a txn whose older fill is still installing
  int n_upgrade_data;  // CompData beats for an upgrade that waits for Comp, dropped
  int n_fail_marks;  // reads marked failing by a report
  int n_fail_blocked;  // marked while DAT in held a first beat of another read
  int n_fail_before_beat;  // marked before the read took any beat
  int n_fail_in_line;  // marked with its list in an open fill buffer line
  int n_fail_at_last;  // marked in the cycle its last beat is taken
  int n_fail_stores;  // store targets dropped at a mark
  int n_fail_merge;  // a store that merged in the cycle of the mark, dropped with it
  int n_fail_refused;  // requests refused by a failing read
  int n_reports_ignored;  // flagged beats reported for no read that waits for them
  int n_reports_again;  // flagged beats reported for a read already failing
  int n_alloc_beside_held;  // miss took an MSHR while the only other free ones were held
  int n_alloc_past_held;  // miss took an MSHR while a free one was held
  int n_head_past_held;  // queue head passed over an MSHR freed with a held CompAck

  // an upgrade converted while it waits for REQ, driven this cycle
  miss_c send_convert_miss;
  bit send_convert_shown;

  // notice marks: a mark arriving while covered loads remain merges into their cover
  load_c mark_loads[$];  // covered, maybe answered since
  int mark_left_before;  // covered loads unanswered in the last cycle
  int n_marks;
  int n_marks_passed;  // second marks, after covered answers
  int n_mark_on_answer;  // a mark in a cycle with an answer transfer
  int n_mark_on_beat;  // a mark in a cycle with a beat arrival
  int n_mark_merged;  // a mark while covered loads remain
  int n_covered_killed;
  int n_held_answer_killed;  // the covered answer waiting on its pipe

  // kills against the other events of their cycle
  bit kill_last_valid;  // the kill of the last cycle, for the check of its next cycle
  gl_ld_kill_t kill_last;
  bit kill_hit_full;  // this cycle's kill covered a load whose line is complete
  bit kill_last_hit_full;
  int n_kill_on_miss;  // a load killed in the cycle its miss is accepted
  int n_kill_on_first_beat;  // a kill covering a target of the line whose first beat arrives
  int n_kill_on_pick;  // a kill covering a ready load while its pipe's answer reloads
  int n_kill_held;  // a kill of the answer shown on a stopped pipe
  int n_kill_taken;  // a kill of the answer that its pipe takes in the same cycle
  int n_kill_lines;  // a younger kill covering loads of two or more lines with a beat in
  int n_mark_after_kill;  // a mark in the cycle after a kill of a load on a complete line

  // issued this cycle, for the result check
  load_c issued_load[NumPipes];
  int issued_store;
  bit issued_amo;

  // DRIVE
  function automatic logic [LineW-1:0] random_line();
    if (chance(p_hot)) return pool[urand(0, HotLines-1)];
    return pool[urand(0, PoolSize-1)];
  endfunction

  function automatic int live_span();
    int span;
    span = 0;
    foreach (loads[k]) begin
      logic [LdIdW-1:0] distance;
      distance = next_id - loads[k].id;
      if (int'(distance) > span) span = int'(distance);
    end
    return span;
  endfunction

  function automatic load_c new_load(logic [LineW-1:0] line);
    load_c ld;
    ld            = new();
    ld.serial     = load_serial++;
    ld.id         = next_id;
    next_id       = next_id + 1'b1;
    ld.line       = line;
    ld.size       = gl_size_e'(urand(0, 3));
    ld.offset     = 6'(urand(0, 63));
    ld.offset     = ld.offset & ~6'((1 << ld.size) - 1);
    ld.sign       = 1'($urandom);
    ld.state      = LdWait;
    ld.kill_cycle = -1;
    loads.push_back(ld);
    return ld;
  endfunction

  task automatic drive_idle();
    miss_valid        = '0;
    miss_req          = '0;
    perm_valid        = 1'b0;
    perm_req          = '0;
    kill_valid        = 1'b0;
    kill              = '0;
    fill_stop         = '0;
    notice_mark       = 1'b0;
    req_stop          = 1'b0;
    dat_valid         = 1'b0;
    dat_flit          = '0;
    dat_err_valid     = 1'b0;
    dat_err_txn       = '0;
    dat_err_beat      = 1'b0;
    comp_valid        = 1'b0;
    comp_flit         = '0;
    ack_stop          = 1'b0;
    inst_stop         = 1'b0;
    inst_done         = 1'b0;
    inst_done_kind    = InstFill;
    inst_done_index   = '0;
    fb_snoop          = 1'b0;
    fb_snoop_index    = '0;
    fb_snoop_state    = MoesiI;
    upg_convert       = 1'b0;
    upg_convert_index = '0;
    err_clear         = 1'b0;
  endtask

  // A store buffer in miniature: an entry refused for room asks again for the same line after
  // StoreRetryGap cycles, and the entry due first goes ahead of a new store.
  task automatic drive_store_retries();
    int pick;
    int free_entries[$];
    pick = -1;
    for (int s = 0; s < NumSt; s++) begin
      if (st_asking[s] && st_due[s] <= cyc && (pick < 0 || st_due[s] < st_due[pick])) pick = s;
      if (!st_asking[s] && st_busy[s] == 0) free_entries.push_back(s);
    end
    if (pick < 0 && issuing && free_entries.size() != 0 && chance(p_perm)) begin
      pick                = free_entries[urand(0, free_entries.size()-1)];
      st_asking[pick]     = 1'b1;
      st_line[pick]       = pool[urand(0, PoolSize-1)];
      st_upgrade[pick]    = chance(p_upgrade);
      st_refused_at[pick] = -1;
    end
    if (pick < 0) return;
    issued_store        = pick;
    perm_valid          = 1'b1;
    perm_req.line       = st_line[pick];
    perm_req.unique_req = 1'b1;
    perm_req.upgrade    = st_upgrade[pick];
    perm_req.tgt.kind   = TgtStore;
    perm_req.tgt.id     = LdIdW'(pick);
    perm_req.tgt.pipe   = 1'b0;
    perm_req.tgt.offset = '0;
    perm_req.tgt.size   = SizeD;
    perm_req.tgt.sign   = 1'b0;
  endtask

  task automatic drive_core();
    load_c picked[NumPipes];
    for (int p = 0; p < NumPipes; p++) begin
      issued_load[p] = null;
      picked[p]      = null;
    end
    issued_store = -1;
    issued_amo   = 1'b0;
    // refused stores keep asking while the run drains
    if (!issuing) begin
      if (starve_mode) drive_store_retries();
      return;
    end
    // one miss at a time, so each takes the MSHR, and the txn, of the fill before it
    if ((prompt_mode || (held_mode && cyc < HeldQuietEnd)) &&
        (mshr_used != 0 || pend_fifo.size() != 0))
      return;

    // loads, retried ones first in the stream and starvation runs
    for (int p = 0; p < NumPipes; p++) begin
      load_c ld;
      ld = null;
      if (stream_mode || starve_mode) begin
        foreach (loads[k]) begin
          if (ld == null && loads[k].state == LdWait && loads[k].pipe == p) ld = loads[k];
        end
        if (ld == null) begin
          ld      = new_load(50'(64'h1000 + 64'(load_serial) * 3));
          ld.pipe = p;
        end
      end else if (chance(p_issue)) begin
        if (chance(40)) begin
          load_c waiting[$];
          foreach (loads[k]) begin
            if (loads[k].state == LdWait && !(p == 1 && picked[0] == loads[k]))
              waiting.push_back(loads[k]);
          end
          if (waiting.size() != 0) ld = waiting[urand(0, waiting.size()-1)];
        end
        if (ld == null && loads.size() < 40 && live_span() < 48) ld = new_load(random_line());
      end
      picked[p] = ld;
      if (ld != null) begin
        ld.pipe                = p;
        issued_load[p]         = ld;
        miss_valid[p]          = 1'b1;
        miss_req[p].line       = ld.line;
        miss_req[p].unique_req = 1'b0;
        miss_req[p].upgrade    = 1'b0;
        miss_req[p].tgt.kind   = TgtLoad;
        miss_req[p].tgt.pipe   = 1'(p);
        miss_req[p].tgt.id     = ld.id;
        miss_req[p].tgt.offset = ld.offset;
        miss_req[p].tgt.size   = ld.size;
        miss_req[p].tgt.sign   = ld.sign;
      end
    end

    // store and atomic permission misses
    if (starve_mode) begin
      drive_store_retries();
    end else if (!stream_mode && chance(p_perm)) begin
      int free_entries[$];
      for (int s = 0; s < NumSt; s++) if (st_busy[s] == 0) free_entries.push_back(s);
      perm_req.line       = random_line();
      perm_req.unique_req = 1'b1;
      perm_req.upgrade    = chance(p_upgrade);
      perm_req.tgt.pipe   = 1'b0;
      perm_req.tgt.offset = 6'(urand(0, 7) * 8);
      perm_req.tgt.size   = SizeD;
      perm_req.tgt.sign   = 1'b0;
      if (amo_busy == 0 && chance(15)) begin
        perm_valid        = 1'b1;
        perm_req.tgt.kind = TgtAmo;
        perm_req.tgt.id   = '0;
        issued_amo        = 1'b1;
      end else if (free_entries.size() != 0) begin
        issued_store      = free_entries[urand(0, free_entries.size()-1)];
        perm_valid        = 1'b1;
        perm_req.tgt.kind = TgtStore;
        perm_req.tgt.id   = LdIdW'(issued_store);
      end
    end

    // squashes, sometimes of an id not in flight
    if (!stream_mode && chance(p_kill)) begin
      if (loads.size() != 0 && chance(90)) begin
        kill_valid   = 1'b1;
        kill.id      = loads[urand(0, loads.size()-1)].id;
        kill.younger = chance(30);
      end else begin
        kill_valid   = 1'b1;
        kill.id      = next_id + 7'd70;
        kill.younger = 1'b0;
      end
    end
  endtask

  function automatic bit upgrade_waits(beat_t b);
    return b.txn < NumMshr && by_txn[b.txn] == b.miss && b.miss.upgrade && !b.miss.granted;
  endfunction

  function automatic bit beat_eligible(beat_t b);
    if (b.bogus) return 1'b1;
    // the home keeps at most two lines half sent
    if (b.miss.sent == 2'b00) return half_sent < 2;
    if (b.after_first) return b.miss.beats != 2'b00;
    return 1'b1;
  endfunction

  task automatic drive_home();
    req_stop = stream_mode ? 1'b0 : chance(p_req_stop);

    // the port's report of the beat that entered last cycle
    if (report_next) begin
      dat_err_valid = 1'b1;
      dat_err_txn   = TxnW'(report_next_txn);
      dat_err_beat  = 1'(report_next_beat);
    end
    report_next = 1'b0;

    // A beat enters the port a cycle before it is due at the MSHRs, while a credit is free.
    if (port_q.size() + int'(dat_busy) < DatDepth) begin
      int pick;
      pick = -1;
      foreach (beats[k]) begin
        if (beats[k].due <= cyc + 1 && beat_eligible(beats[k])) begin
          if (pick < 0 || beats[k].due < beats[pick].due) pick = k;
        end
      end
      if (pick >= 0) begin
        beat_t b;
        b = beats[pick];
        beats.delete(pick);
        if (!b.bogus) begin
          if (b.miss.sent == 2'b00) half_sent++;
          b.miss.sent[b.beat] = 1'b1;
          if (b.miss.sent == 2'b11) half_sent--;
        end
        // a stray beat whose upgrade no longer waits is sent to no MSHR, so its report names none
        if (b.stray && !upgrade_waits(b)) b.txn = b.txn | 16;
        port_q.push_back(b);
        port_cycle.push_back(cyc);
        report_next      = b.error;
        report_next_txn  = b.txn;
        report_next_beat = b.beat;
      end
    end

    if (!dat_busy && port_q.size() != 0 && port_cycle[0] < cyc) begin
      dat_cur  = port_q.pop_front();
      dat_busy = 1'b1;
      void'(port_cycle.pop_front());
      // A bad beat must still name no waiting MSHR when it goes out. A stray beat keeps its
      // upgrade's txn while that upgrade still waits for Comp.
      if (dat_cur.stray && upgrade_waits(dat_cur)) begin
        n_upgrade_data++;
      end else if (dat_cur.bogus && dat_cur.txn < NumMshr && by_txn[dat_cur.txn] != null &&
                   !by_txn[dat_cur.txn].voided) begin
        dat_cur.txn = dat_cur.txn | 16;
      end
    end
    if (dat_busy) begin
      dat_valid = 1'b1;
      dat_flit.txn = TxnW'(dat_cur.txn);
      dat_flit.beat = 1'(dat_cur.beat);
      dat_flit.grant = dat_cur.grant;
      dat_flit.error = dat_cur.error;
      dat_flit.data = dat_cur.bogus ? {8{32'hdead_beef}} :
          home_beat(dat_cur.miss.line, dat_cur.miss.gen, dat_cur.beat);
    end

    // A Comp in place of the CompData of a read, never beside its first beat. Outside the
    // error-injection run no beat of that CompData has entered the port yet.
    if ((grant_mode || inject_mode) && !comp_valid && chance(3)) begin
      int candidates[$];
      for (int i = 0; i < NumMshr; i++) begin
        if (comp_effect(
                by_txn[i]
            ) == 2 && !(dat_busy && dat_cur.miss == by_txn[i]) &&
                (inject_mode || by_txn[i].sent == 2'b00))
          candidates.push_back(i);
      end
      if (candidates.size() != 0) begin
        comp_t c;
        c.txn   = candidates[urand(0, candidates.size()-1)];
        c.due   = cyc;
        c.bogus = 1'b0;
        c.voids = 1'b1;
        comps.push_back(c);
        comp_valid    = 1'b1;
        comp_flit.op  = RspComp;
        comp_flit.txn = TxnW'(c.txn);
      end
    end

    foreach (comps[k]) begin
      if (!comp_valid && comps[k].due <= cyc) begin
        comp_valid    = 1'b1;
        comp_flit.op  = RspComp;
        comp_flit.txn = TxnW'(comps[k].txn);
        comp_flit.op  = comps[k].bogus ? RspWbGo : RspComp;
      end
    end

    // a convert is due only while its upgrade still waits with no beat in
    foreach (converts[k]) begin
      if (!upg_convert && converts[k].due <= cyc && by_txn[converts[k].index] == converts[k].miss &&
          converts[k].miss.beats == 2'b00) begin
        upg_convert       = 1'b1;
        upg_convert_index = MshrW'(converts[k].index);
      end
    end

    // An Upgrade converted while it waits for REQ, never in the cycle in which it leaves. One
    // not yet shown on REQ goes first, and at a higher rate, because with few MSHRs it seldom
    // waits.
    send_convert_miss = null;
    if (grant_mode && !upg_convert) begin
      int waiting[$];
      int hidden [$];
      for (int i = 0; i < NumMshr; i++) begin
        miss_c m;
        bit    leaving;
        m       = active.exists(mshr_line[i]) ? active[mshr_line[i]] : null;
        leaving = req_valid && int'(req_flit.txn) == i && !req_stop;
        if (mshr_valid[i] && mshr_upgrade[i] && m != null && !m.requested && m.phase == PhMshr &&
            !leaving) begin
          waiting.push_back(i);
          if (!(req_valid && int'(req_flit.txn) == i)) hidden.push_back(i);
        end
      end
      if (waiting.size() != 0 && chance(hidden.size() != 0 ? 50 : 5)) begin
        int pick;
        pick               = hidden.size() != 0 ? hidden[0] : waiting[0];
        upg_convert        = 1'b1;
        upg_convert_index  = MshrW'(pick);
        send_convert_miss  = active[mshr_line[pick]];
        send_convert_shown = req_valid && int'(req_flit.txn) == pick;
      end
    end

    // protocol errors: a beat or Comp that no MSHR waits for
    if (inject_mode && !dat_busy && chance(1)) begin
      beat_t b;
      int    txn;
      txn = urand(0, 31);
      if (txn < NumMshr && by_txn[txn] != null) txn = txn | 16;
      b.txn   = txn;
      b.beat  = urand(0, 1);
      b.due   = cyc;
      b.error = 1'b0;
      b.grant = MoesiS;
      b.miss  = null;
      b.bogus = 1'b1;
      b.stray = 1'b0;
      beats.push_back(b);
    end
    if (inject_mode && !comp_valid && chance(1)) begin
      comp_t c;
      c.txn   = urand(0, NumMshr - 1);
      c.due   = cyc;
      c.bogus = 1'b1;
      c.voids = 1'b0;
      // a Comp is unexpected unless an upgrade or a read waits on that txn
      if (comp_effect(by_txn[c.txn]) == 0) begin
        comp_valid    = 1'b1;
        comp_flit.op  = RspComp;
        comp_flit.txn = TxnW'(c.txn);
        comps.push_back(c);
      end
    end
  endtask

  task automatic drive_state_pipe();
    inst_stop = stream_mode ? 1'b0 : chance(p_inst_stop);
    ack_stop  = stream_mode ? 1'b0 : chance(p_ack_stop);
    for (int p = 0; p < NumPipes; p++) fill_stop[p] = stream_mode ? 1'b0 : chance(p_fill_stop);

    if ((notice_mode || kill_mode) && issuing) notice_mark = chance(p_mark);

    foreach (dones[k]) begin
      if (!inst_done && dones[k].due <= cyc) begin
        inst_done       = 1'b1;
        inst_done_kind  = dones[k].kind;
        inst_done_index = MshrW'(dones[k].index);
      end
    end

    // a snoop lowers a waiting grant
    if (!stream_mode && chance(5)) begin
      int candidates[$];
      for (int f = 0; f < NumFb; f++) if (fb_valid[f]) candidates.push_back(f);
      if (candidates.size() != 0) begin
        fb_snoop       = 1'b1;
        fb_snoop_index = MshrW'(candidates[urand(0, candidates.size()-1)]);
        fb_snoop_state = chance(50) ? MoesiS : MoesiI;
      end
    end

    // victim buffer lines, never a line with a miss open
    if (!stream_mode && cyc % 40 == 0) begin
      for (int v = 0; v < NumVb; v++) begin
        logic [LineW-1:0] line;
        line        = random_line();
        vb_valid[v] = chance(50) && !active.exists(line);
        vb_line[v]  = line;
      end
    end
  endtask

  // REFERENCE ALLOCATION
  function automatic bit vb_hit(logic [LineW-1:0] line);
    for (int v = 0; v < NumVb; v++) if (vb_valid[v] && vb_line[v] == line) return 1'b1;
    return 1'b0;
  endfunction

  // Txns with a fill CompAck held for its install and not yet sent. Their MSHRs are free and
  // not given out until that CompAck has left.
  function automatic int held_txns();
    int count;
    count = 0;
    for (int t = 0; t < NumMshr; t++) begin
      foreach (fill_ack_owed[t][k]) begin
        if (fill_ack_owed[t][k].ack_held) begin
          count++;
          break;
        end
      end
    end
    return count;
  endfunction

  // An Upgrade takes only an MSHR. A permission miss refused for room holds loads off new
  // entries until a permission miss takes one, or for HoldCycles after the last such refusal.
  task automatic check_requests();
    int free_start;
    int queue_start;
    int claim;
    int queued;
    bit held;
    bit perm_refused_room;
    bit perm_entered;
    int blocked;
    blocked           = held_txns();
    free_start        = NumMshr - mshr_used - blocked;
    queue_start       = pend_fifo.size();
    claim             = (queue_start > 0 && free_start > 0) ? 1 : 0;
    queued            = 0;
    held              = hold_left > 0;
    perm_refused_room = 1'b0;
    perm_entered      = 1'b0;

    for (int r = 0; r < NumReq; r++) begin
      bit                       valid;
      bit                       is_load;
      logic         [LineW-1:0] line;
      gl_miss_res_e             expect_res;
      gl_miss_res_e             got;
      miss_c                    m;
      if (r < NumPipes) begin
        valid   = miss_valid[r];
        is_load = 1'b1;
        line    = miss_req[r].line;
        got     = miss_res[r];
      end else begin
        valid   = perm_valid;
        is_load = 1'b0;
        line    = perm_req.line;
        got     = perm_res;
      end
      if (!valid) continue;

      m = null;
      if (vb_hit(line)) begin
        expect_res = MissRetry;
      end else if (active.exists(line)) begin
        m = active[line];
        if (m.phase == PhFill || m.granted || m.voided || (is_load && m.upgrade) ||
            m.count >= NumTgt || m.failing) begin
          expect_res = MissRetry;
          if (m.failing) n_fail_refused++;
        end else begin
          expect_res = MissMerge;
        end
      end else if (is_load && held) begin
        expect_res = MissRetry;
        if (NumMshr - mshr_used - blocked - claim > 0 || NumPend - queue_start - queued > 0)
          n_loads_held++;
      end else if (NumMshr - mshr_used - blocked - claim > 0) begin
        expect_res = MissAlloc;
      end else if (!(!is_load && perm_req.upgrade) && NumPend - queue_start - queued > 0) begin
        expect_res = MissQueue;
      end else begin
        expect_res = MissRetry;
        if (!is_load) perm_refused_room = 1'b1;
        if (!is_load && perm_req.upgrade && NumPend - queue_start - queued > 0) n_upgrade_refused++;
      end
      if (expect_res == MissAlloc && blocked != 0) begin
        n_alloc_past_held++;
        if (mshr_used == 0) n_alloc_beside_held++;
      end
      if (!is_load && (expect_res == MissAlloc || expect_res == MissQueue)) begin
        perm_entered = 1'b1;
        if (held) n_held_perm_taken++;
        if (expect_res == MissQueue) n_unique_queued++;
      end

      if (got != expect_res) begin
        fail(
            $sformatf(
            "requester %0d line %h: result %s, reference %s", r, line, got.name(), expect_res.name()
            ));
      end

      // apply the reference outcome
      if (expect_res == MissAlloc || expect_res == MissQueue) begin
        m            = new();
        m.serial     = miss_serial++;
        m.line       = line;
        m.granted    = 1'b0;
        m.count      = 0;
        m.requested  = 1'b0;
        m.txn        = -1;
        m.beats      = '0;
        m.error      = '0;
        m.wake_cycle = -1;
        m.full_cycle = -1;
        m.amo        = 1'b0;
        m.inst_sent  = 1'b0;
        // only a load target asks for a critical beat
        m.first_half = is_load ? miss_req[r].tgt.offset[OffW-1] : 1'b0;
        m.voided     = 1'b0;
        m.void_cycle = -1;
        m.ack_held   = 1'b0;
        m.first_code = '0;
        m.sent       = '0;
        m.failing    = 1'b0;
        m.fail_cycle = -1;
        if (is_load) begin
          m.op      = ReqReadShared;
          m.upgrade = 1'b0;
        end else begin
          m.upgrade = perm_req.upgrade;
          m.op      = perm_req.upgrade ? ReqUpgrade : ReqReadUnique;
        end
        active[line] = m;
        if (expect_res == MissAlloc) begin
          m.phase = PhMshr;
          mshr_used++;
          unrequested++;
          n_alloc++;
        end else begin
          m.phase = PhQueue;
          pend_fifo.push_back(m);
          queued++;
          n_queue++;
        end
      end else if (expect_res == MissMerge) begin
        n_merge++;
      end else begin
        n_retry++;
      end

      if (expect_res != MissRetry) begin
        m.count++;
        if (is_load) begin
          issued_load[r].state = LdAccepted;
          issued_load[r].miss  = m;
          m.loads.push_back(issued_load[r]);
        end else if (issued_amo) begin
          m.amo    = 1'b1;
          amo_busy = 1;
          amo_miss = m;
        end else begin
          m.stores.push_back(issued_store);
          st_busy[issued_store] = 1;
          st_miss[issued_store] = m;
        end
      end

      // the starvation run's stores ask again until they are taken
      if (starve_mode && !is_load) begin
        if (expect_res == MissRetry) begin
          if (st_refused_at[issued_store] < 0) st_refused_at[issued_store] = cyc;
          st_due[issued_store] = cyc + StoreRetryGap;
        end else begin
          if (st_refused_at[issued_store] >= 0 &&
              cyc - st_refused_at[issued_store] > longest_store_wait)
            longest_store_wait = cyc - st_refused_at[issued_store];
          st_asking[issued_store] = 1'b0;
        end
      end
    end

    if (perm_entered) begin
      hold_left = 0;
    end else if (perm_refused_room) begin
      hold_left = HoldCycles;
    end else if (hold_left > 0) begin
      hold_left--;
      if (hold_left == 0) n_hold_lapsed++;
    end
  endtask

  task automatic apply_kill();
    miss_c lines[$];
    kill_hit_full = 1'b0;
    if (!kill_valid) return;
    foreach (loads[k]) begin
      if (loads[k].id == kill.id || (kill.younger && id_younger(loads[k].id, kill.id))) begin
        if (loads[k].state == LdWait || loads[k].state == LdAccepted) begin
          if (loads[k].state == LdAccepted) begin
            load_c ld;
            int    p;
            ld = loads[k];
            p  = ld.pipe;
            if (issued_load[p] == ld) n_kill_on_miss++;
            if (dat_valid && !dat_stop && !dat_cur.bogus && dat_cur.miss == ld.miss &&
                ld.miss.beats == 2'b00)
              n_kill_on_first_beat++;
            if (fill_valid[p] && fill_rsp[p].id == ld.id) begin
              if (fill_stop[p]) n_kill_held++;
              else n_kill_taken++;
            end else if (!(fill_valid[p] && fill_stop[p]) && ld.miss.beats[ld.offset[OffW-1]]) begin
              n_kill_on_pick++;
            end
            if (ld.miss.beats == 2'b11) kill_hit_full = 1'b1;
            if (ld.miss.beats != 2'b00) begin
              bit known;
              known = 1'b0;
              foreach (lines[j]) if (lines[j] == ld.miss) known = 1'b1;
              if (!known) lines.push_back(ld.miss);
            end
            foreach (mark_loads[j]) begin
              if (mark_loads[j] == loads[k]) begin
                n_covered_killed++;
                if (fill_valid[loads[k].pipe] && fill_rsp[loads[k].pipe].id == loads[k].id)
                  n_held_answer_killed++;
              end
            end
          end
          loads[k].state      = LdKilled;
          loads[k].kill_cycle = cyc;
          n_kills++;
        end
      end
    end
    if (kill.younger && lines.size() >= 2) n_kill_lines++;
  endtask

  // Nothing that the kill of the last cycle covers is shown, stopped or not. Ids are reused
  // only long after a kill, so the compare on ids is exact here.
  task automatic check_after_kill();
    if (notice_mark && kill_last_hit_full) n_mark_after_kill++;
    if (!kill_last_valid) return;
    for (int p = 0; p < NumPipes; p++) begin
      if (fill_valid[p] && (fill_rsp[p].id == kill_last.id || (kill_last.younger && id_younger(
              fill_rsp[p].id, kill_last.id
          ))))
        fail($sformatf(
             "pipe %0d shows an answer for id %0d in the cycle after its kill", p, fill_rsp[p].id));
    end
  endtask

  // OUTPUT CHECKS
  // An answer is picked from the fill buffer one cycle before it is shown, and a stopped
  // answer stays shown. A flag on either beat fails both halves for the answers picked after
  // the cycle of the last beat.
  int shown_since[NumPipes];
  bit held_last  [NumPipes];
  int held_id    [NumPipes];

  task automatic check_answers();
    for (int p = 0; p < NumPipes; p++) begin
      load_c ld;
      int    half;
      int    picked;
      logic  expect_error;
      if (fill_valid[p] && !(held_last[p] && int'(fill_rsp[p].id) == held_id[p]))
        shown_since[p] = cyc;
      held_last[p] = fill_valid[p] && fill_stop[p];
      held_id[p]   = int'(fill_rsp[p].id);
      if (!(fill_valid[p] && !fill_stop[p])) continue;
      ld = null;
      foreach (loads[k]) begin
        if (loads[k].id == fill_rsp[p].id &&
            (loads[k].state == LdAccepted || (loads[k].state == LdKilled && loads[k].miss != null)))
          ld = loads[k];
      end
      if (ld == null) begin
        fail($sformatf("pipe %0d answer for id %0d, which has no live target", p, fill_rsp[p].id));
        continue;
      end
      if (ld.state == LdKilled && ld.kill_cycle < cyc) begin
        fail($sformatf("answer for id %0d killed in cycle %0d", ld.id, ld.kill_cycle));
      end
      half = ld.offset[OffW-1];
      if (ld.pipe != p)
        fail($sformatf("id %0d answered on pipe %0d, issued on %0d", ld.id, p, ld.pipe));
      if (!ld.miss.beats[half]) fail($sformatf("id %0d answered before its beat", ld.id));
      picked = shown_since[p] - 1;
      expect_error = ld.miss.error[half] ||
          (ld.miss.full_cycle >= 0 && picked > ld.miss.full_cycle && fill_fails(ld.miss));
      if (fill_rsp[p].error != expect_error)
        fail($sformatf(
             "id %0d error flag %0b, reference %0b", ld.id, fill_rsp[p].error, expect_error));
      if (!expect_error && fill_rsp[p].word != home_word(
              ld.line, ld.miss.gen, int'(ld.offset[OffW-1:3])
          ))
        fail($sformatf(
             "id %0d word %h, reference %h",
             ld.id,
             fill_rsp[p].word,
             home_word(
                 ld.line, ld.miss.gen, int'(ld.offset[OffW-1:3])
             )
             ));
      if (fill_rsp[p].offset != ld.offset[2:0] || fill_rsp[p].size != ld.size ||
          fill_rsp[p].sign != ld.sign)
        fail($sformatf("id %0d answer carries the wrong offset, size or sign", ld.id));
      ld.state = LdAnswered;
      n_answers++;
    end
  endtask

  // GRANT CHECKS
  // The state the protocol chapter's grant table installs, and whether the grant is an error.
  function automatic gl_moesi_e installed_state(bit unique_req, logic [2:0] grant);
    if (grant == 3'(MoesiS)) return MoesiS;
    if (grant == 3'(MoesiE)) return MoesiE;
    if (grant == 3'(MoesiM)) return unique_req ? MoesiM : MoesiO;
    return MoesiI;
  endfunction

  function automatic bit grant_is_error(bit unique_req, logic [2:0] grant);
    if (grant == 3'(MoesiE)) return 1'b0;
    if (grant == 3'(MoesiS)) return unique_req;
    if (grant == 3'(MoesiM)) return !unique_req;
    return 1'b1;
  endfunction

  localparam logic [2:0] UnusableCodes[5] = '{3'(MoesiI), 3'(MoesiO), 3'd5, 3'd6, 3'd7};

  // a grant that does not fit, or an unused code
  function automatic logic [2:0] bad_grant(bit unique_req);
    int pick;
    pick = urand(0, 9);
    if (pick < 5) return unique_req ? 3'(MoesiS) : 3'(MoesiM);
    if (pick < 7) return 3'(MoesiI);
    if (pick < 8) return 3'(MoesiO);
    return 3'(urand(5, 7));
  endfunction

  task automatic schedule_fill(miss_c m, bit upgrade_data);
    int last_due;
    int first_due;
    int crit;
    int err_kind;
    gl_moesi_e grant;
    crit = m.first_half;
    if (stream_mode) begin
      first_due = cyc + StreamLatency - 1;
      last_due  = cyc + StreamLatency;
    end else begin
      last_due  = cyc + urand(lat_min, lat_max);
      first_due = last_due - urand(0, 3);
      if (chance(25)) crit = 1 - crit;
    end
    err_kind = stream_mode ? 100 : urand(0, 99);
    if (upgrade_data || m.op == ReqUpgrade) grant = MoesiM;
    else if (m.op == ReqReadUnique) grant = chance(50) ? MoesiE : MoesiM;
    else grant = chance(50) ? MoesiS : MoesiE;
    if (grant_mode && chance(30))
      grant = gl_moesi_e'(bad_grant(upgrade_data || m.op != ReqReadShared));
    for (int k = 0; k < 2; k++) begin
      beat_t b;
      b.unique_req = upgrade_data || m.op != ReqReadShared;
      b.txn = m.txn;
      b.beat = k == 0 ? crit : 1 - crit;
      b.due = k == 0 ? first_due : last_due;
      b.miss = m;
      b.bogus = 1'b0;
      b.stray = 1'b0;
      b.after_first = fail_mode && k == 1 && chance(40);
      // both beats fail, or only the second one
      if (fail_mode) b.error = err_kind < 25 || (err_kind < 35 && k == 1);
      else b.error = err_kind < 6 || (err_kind < 9 && k == 1);
      b.grant = grant;
      // the second beat's grant differs from the first
      if (grant_mode && k == 1 && chance(15)) b.grant = gl_moesi_e'(3'(grant) ^ 3'(urand(1, 7)));
      beats.push_back(b);
    end
  endtask

  task automatic check_req();
    miss_c m;
    int    index;
    if (req_expect) begin
      if (!req_valid) fail("no read on REQ in the cycle after the queue head took an MSHR");
      else if (req_expect_exact && req_flit.line != req_expect_line)
        fail($sformatf("REQ carries %h, the queue head was %h", req_flit.line, req_expect_line));
    end
    req_expect = 1'b0;

    if (!(req_valid && !req_stop)) return;
    if (!active.exists(req_flit.line)) begin
      fail($sformatf("read of line %h, which has no miss open", req_flit.line));
      return;
    end
    m = active[req_flit.line];
    if (m.phase != PhMshr || m.requested) begin
      fail($sformatf("second read of line %h while one is outstanding or queued", req_flit.line));
      return;
    end
    index = int'(req_flit.txn);
    if (index >= NumMshr) fail($sformatf("REQ txn %0d is no MSHR", index));
    else if (by_txn[index] != null) fail($sformatf("REQ txn %0d is already in use", index));
    else begin
      foreach (fill_ack_owed[index][k]) begin
        if (fill_ack_owed[index][k].ack_held)
          fail($sformatf(
               "REQ on txn %0d, whose CompAck for line %h is held for its install",
               index,
               fill_ack_owed[index][k].line
               ));
      end
    end
    if (req_flit.op != m.op)
      fail($sformatf("REQ op %s, reference %s", req_flit.op.name(), m.op.name()));
    if (m.op == ReqUpgrade) begin
      if (req_flit.crit_beat != 1'b0) fail("Upgrade carries a critical beat");
    end else if (req_flit.crit_beat != m.first_half) begin
      fail("REQ critical beat is not the first target's");
    end
    if (index >= NumMshr) return;

    m.requested   = 1'b1;
    m.txn         = index;
    by_txn[index] = m;
    unrequested--;
    if (!line_gen.exists(m.line)) line_gen[m.line] = 0;
    line_gen[m.line]++;
    m.gen = line_gen[m.line];

    if (m.op == ReqUpgrade && !m.upgrade) begin
      // converted while it was shown on REQ, so the home answers with CompData
      schedule_fill(m, 1'b1);
    end else if (m.op == ReqUpgrade) begin
      n_upgrades++;
      if (chance(65)) begin
        comp_t c;
        c.txn   = index;
        c.due   = cyc + urand(2, 30);
        c.bogus = 1'b0;
        c.voids = 1'b0;
        comps.push_back(c);
        // a faulty home's CompData for the upgrade, ahead of its Comp
        if (inject_mode && chance(30)) begin
          for (int k = 0; k < 2; k++) begin
            beat_t b;
            b.txn        = index;
            b.beat       = k;
            b.due        = cyc + urand(1, 3);
            b.error      = chance(50);
            b.grant      = MoesiM;
            b.miss       = m;
            b.bogus      = 1'b1;
            b.stray      = 1'b1;
            b.unique_req = 1'b1;
            beats.push_back(b);
          end
        end
      end else begin
        // A snoop converts the upgrade, and the home answers with CompData only after its
        // SnpResp, so the fill is scheduled once the convert is applied.
        convert_t v;
        v.index = index;
        v.due   = cyc + urand(1, 4);
        v.miss  = m;
        converts.push_back(v);
      end
    end else begin
      schedule_fill(m, 1'b0);
    end
  endtask

  int frees;

  task automatic check_dat();
    miss_c m;
    int    b;
    if (!dat_valid) return;
    if (dat_stop) begin
      if (!dat_cur.bogus && dat_cur.miss.beats != 2'b00) fail("DAT in stopped a second beat");
      return;
    end
    dat_busy = 1'b0;
    if (dat_cur.bogus) begin
      proto_expect = 1'b1;
      n_injected++;
      if (dat_cur.miss != null && !dat_cur.stray) n_void_late++;
      return;
    end
    m = dat_cur.miss;
    b = dat_cur.beat;
    // the first beat's grant decides, and a grant error is flagged once, after the last beat
    if (m.beats == 2'b00) begin
      m.first_code = 3'(dat_cur.grant);
      m.grant      = installed_state(dat_cur.unique_req, 3'(dat_cur.grant));
    end
    m.beats[b] = 1'b1;
    m.error[b] = dat_cur.error;
    if (m.beats == 2'b11 && !fill_fails(m)) begin
      bit differs;
      int request;
      differs = 3'(dat_cur.grant) != m.first_code;
      if (grant_is_error(dat_cur.unique_req, m.first_code) || differs) proto_expect = 1'b1;
      if (differs && dat_cur.unique_req) n_differs_unique++;
      else if (differs) n_differs_shared++;
      if (grant_is_error(dat_cur.unique_req, m.first_code)) begin
        if (m.grant == MoesiO) n_grant_m_shared++;
        else if (m.grant == MoesiS && m.op == ReqUpgrade) n_grant_s_convert++;
        else if (m.grant == MoesiS) n_grant_s_unique++;
        else n_grant_none++;
        if (!dat_cur.unique_req) request = 0;
        else if (m.op == ReqUpgrade) request = 2;
        else request = 1;
        n_grant_code[request][m.first_code]++;
      end
    end

    // with the error flag the grant is not checked, so no pulse is expected
    if (m.beats == 2'b11 && fill_fails(m) && grant_is_error(dat_cur.unique_req, m.first_code))
      n_grant_flagged[dat_cur.unique_req]++;
    m.upgrade = 1'b0;
    if (m.beats == 2'b11) begin
      m.full_cycle  = cyc;
      by_txn[m.txn] = null;
      mshr_used--;
      // the queue head does not take an MSHR whose txn keeps a held CompAck
      m.ack_held = !fill_fails(m) && (m.stores.size() != 0 || m.amo);
      if (!m.ack_held) frees++;
      else if (pend_fifo.size() != 0) n_head_past_held++;
      owe_ack(m, m.txn);
      n_fills++;
      if (cyc >= StreamStart && cyc < StreamEnd) window_fills++;
      if (fill_fails(m)) begin
        n_error_fills++;
        if (!m.failing) err_fill_due = 1'b1;
        m.phase      = PhDone;
        m.wake_cycle = cyc;
        active.delete(m.line);
        if (!err_fill_seen && !m.failing) begin
          err_fill_seen  = 1'b1;
          err_fill_first = m.line;
          err_fill_cycle = cyc;
        end
      end else begin
        m.phase = PhFill;
      end
    end
  endtask

  // What a Comp does to the miss on its txn: 0 dropped, 1 grants an upgrade, 2 grant error.
  function automatic int comp_effect(miss_c m);
    if (m == null || !m.requested || m.voided || m.beats != 2'b00 || m.granted || m.failing)
      return 0;
    if (m.upgrade) return 1;
    return 2;
  endfunction

  // The read frees once it has handed its list to a fill buffer line. Its beats are no
  // longer sent, except as late flits in the error-injection run.
  task automatic void_read(miss_c m);
    beat_t kept[$];
    m.voided     = 1'b1;
    m.void_cycle = cyc;
    if (m.op == ReqReadShared) n_void_shared++;
    else if (m.op == ReqUpgrade) n_void_convert++;
    else n_void_unique++;
    foreach (beats[k]) begin
      if (beats[k].miss != m) kept.push_back(beats[k]);
      else if (inject_mode) begin
        beats[k].bogus = 1'b1;
        kept.push_back(beats[k]);
      end
    end
    beats = kept;
    if (dat_busy && dat_cur.miss == m) dat_cur.bogus = 1'b1;
    foreach (port_q[k]) if (port_q[k].miss == m) port_q[k].bogus = 1'b1;
    if (m.sent != 2'b00 && m.sent != 2'b11) half_sent--;
    m.sent = 2'b11;
  endtask

  // A voided read has handed its list over in the cycle before its MSHR view goes.
  task automatic check_voids();
    for (int i = 0; i < NumMshr; i++) begin
      miss_c m;
      m = by_txn[i];
      if (m == null || !m.voided) continue;
      if (mshr_valid[i] && mshr_line[i] == m.line) begin
        if (cyc - m.void_cycle > 400) begin
          fail($sformatf("read on txn %0d answered by Comp never took a fill buffer line", i));
          m.void_cycle = cyc;
        end
        continue;
      end
      by_txn[i] = null;
      mshr_used--;
      m.ack_held = 1'b0;
      owe_ack(m, i);
      m.beats      = 2'b11;
      m.error      = 2'b11;
      m.wake_cycle = cyc - 1;
      m.phase      = PhDone;
      active.delete(m.line);
    end
  endtask

  task automatic check_comp();
    miss_c m;
    int    index;
    if (!(comp_valid && !comp_stop)) return;
    foreach (comps[k]) begin
      if (comps[k].txn == int'(comp_flit.txn) && comps[k].due <= cyc) begin
        if (comps[k].voids) begin
          m = by_txn[comps[k].txn];
          // a first beat taken in this cycle comes first and the Comp is dropped
          proto_expect = 1'b1;
          if (comp_effect(m) == 2) void_read(m);
          else n_injected++;
        end else if (comps[k].bogus) begin
          proto_expect = 1'b1;
          n_injected++;
        end else begin
          index     = comps[k].txn;
          m         = by_txn[index];
          m.granted = 1'b1;
        end
        comps.delete(k);
        break;
      end
    end
  endtask

  task automatic check_inst();
    miss_c m;
    done_t d;
    if (!(inst_valid && !inst_stop)) return;
    m = null;
    if (inst.kind == InstFill) begin
      int f;
      f = int'(inst.index);
      if (active.exists(inst.line)) m = active[inst.line];
      if (m == null || m.phase != PhFill || m.inst_sent) begin
        fail($sformatf("install of line %h, which waits for none", inst.line));
        return;
      end
      if (f >= NumFb || !fb_valid[f] || fb_line[f] != inst.line)
        fail($sformatf(
             "install names fill buffer entry %0d, which does not show line %h", f, inst.line));
      else if (fb_data[f] != {home_beat(m.line, m.gen, 1), home_beat(m.line, m.gen, 0)})
        fail($sformatf("fill buffer entry %0d holds the wrong data for line %h", f, inst.line));
      if (inst.grant != m.grant)
        fail($sformatf("install grant %s, reference %s", inst.grant.name(), m.grant.name()));
    end else begin
      int index;
      index = int'(inst.index);
      if (index < NumMshr) m = by_txn[index];
      if (m == null || !m.granted || m.inst_sent || m.line != inst.line) begin
        fail($sformatf("upgrade install of MSHR %0d, which waits for none", index));
        return;
      end
      if (inst.grant != MoesiM) fail("upgrade install without M");
    end
    m.inst_sent = 1'b1;
    d.kind = inst.kind;
    d.index = int'(inst.index);
    d.due = cyc + (stream_mode ? 1 : urand(1, 6));
    if (order_mode && inst.kind == InstFill && m.ack_held) d.due = cyc + urand(20, 60);
    if (prompt_mode && inst.kind == InstFill && chance(60)) d.due = cyc + urand(20, 60);
    if (fail_mode && inst.kind == InstFill && chance(70)) d.due = cyc + urand(30, 90);
    if (held_mode && inst.kind == InstFill && m.ack_held) d.due = cyc + urand(30, 150);
    d.miss = m;
    dones.push_back(d);
  endtask

  task automatic apply_done();
    if (!inst_done) return;
    foreach (dones[k]) begin
      if (dones[k].kind == inst_done_kind && dones[k].index == int'(inst_done_index) &&
          dones[k].due <= cyc) begin
        miss_c m;
        m = dones[k].miss;
        m.wake_cycle = cyc;
        if (dones[k].kind == InstFill) begin
          m.phase = PhDone;
          active.delete(m.line);
        end else begin
          upg_ack_owed[m.txn] = m;
          m.ack_cycle = cyc;
          m.ack_passed = 0;
          // a fill that owes its CompAck on the txn is older, and never held for its install
          if (fill_ack_owed[m.txn].size() != 0) n_ack_behind++;
          foreach (fill_ack_owed[m.txn][j]) begin
            if (fill_ack_owed[m.txn][j].ack_held)
              fail($sformatf(
                   "upgrade CompAck on txn %0d owed behind a CompAck held for an install", m.txn));
          end
        end
        dones.delete(k);
        break;
      end
    end
  endtask

  // a fill's CompAck held for its install, which is not yet done
  function automatic bit ack_waits(miss_c m);
    return m.ack_held && (m.wake_cycle < 0 || m.wake_cycle >= cyc);
  endfunction

  // A fill's CompAck joins the owed ones of its txn. One whose older fill on the txn has sent
  // its CompAck but is still installing is counted, since it must not wait for that install.
  task automatic owe_ack(miss_c m, int txn);
    m.ack_cycle  = cyc;
    m.ack_passed = 0;
    if (fill_ack_owed[txn].size() == 0) begin
      foreach (active[line]) begin
        if (active[line] != m && active[line].phase == PhFill && active[line].txn == txn) begin
          n_ack_past_install++;
          break;
        end
      end
    end
    fill_ack_owed[txn].push_back(m);
  endtask

  // The CompAck that may leave first on a txn, owed since an earlier cycle: the oldest fill's
  // unless its install holds it, and the upgrade's once no fill on the txn owes one.
  function automatic miss_c ack_due(int txn);
    if (fill_ack_owed[txn].size() != 0) begin
      miss_c m;
      m = fill_ack_owed[txn][0];
      if (m.ack_cycle < cyc && !ack_waits(m)) return m;
      return null;
    end
    if (upg_ack_owed[txn] != null && upg_ack_owed[txn].ack_cycle < cyc) return upg_ack_owed[txn];
    return null;
  endfunction

  // A CompAck that is due is offered, and it leaves before more than one round of the others.
  task automatic check_ack_due();
    bit any_due;
    any_due = 1'b0;
    for (int t = 0; t < NumMshr; t++) begin
      miss_c m;
      m = ack_due(t);
      if (m == null) continue;
      any_due = 1'b1;
      if (ack_valid && !ack_stop && int'(ack_flit.id) != t) begin
        m.ack_passed++;
        if (m.ack_passed > NumFb + NumMshr)
          fail($sformatf("CompAck due on txn %0d since cycle %0d is passed over", t, m.ack_cycle));
      end
    end
    if (any_due && !ack_valid) fail("a CompAck is due and none is offered");
  endtask

  // The home gives a CompAck to the oldest open transaction on its txn, so the fills owed
  // one are taken in order and before the upgrade that reused the MSHR.
  task automatic check_ack();
    int index;
    if (!(ack_valid && !ack_stop)) return;
    index = int'(ack_flit.id);
    if (ack_flit.op != RspCompAck) fail("CompAck channel carries another op");
    if (index >= NumMshr) begin
      fail($sformatf("CompAck for txn %0d", index));
    end else if (fill_ack_owed[index].size() != 0) begin
      miss_c m;
      m = fill_ack_owed[index].pop_front();
      if (ack_waits(m))
        fail($sformatf("CompAck on txn %0d closes line %h before its install", index, m.line));
    end else if (upg_ack_owed[index] != null) begin
      miss_c m;
      m = upg_ack_owed[index];
      upg_ack_owed[index] = null;
      by_txn[index] = null;
      m.phase = PhDone;
      active.delete(m.line);
      mshr_used--;
      frees++;
    end else begin
      fail($sformatf("CompAck for txn %0d, which owes none", index));
    end
  endtask

  task automatic apply_convert();
    convert_t kept[$];
    foreach (converts[k]) begin
      if (by_txn[converts[k].index] == converts[k].miss && converts[k].miss.beats == 2'b00)
        kept.push_back(converts[k]);
    end
    converts = kept;
    if (!upg_convert) return;
    if (send_convert_miss != null) begin
      send_convert_miss.upgrade = 1'b0;
      if (!send_convert_shown) begin
        send_convert_miss.op = ReqReadUnique;
        n_send_convert++;
      end
      send_convert_miss = null;
      return;
    end
    foreach (converts[k]) begin
      if (converts[k].index == int'(upg_convert_index) && converts[k].due <= cyc) begin
        converts[k].miss.upgrade = 1'b0;
        schedule_fill(converts[k].miss, 1'b1);
        converts.delete(k);
        break;
      end
    end
  endtask

  // A fill fails with a flagged beat, or once a report has marked its read failing.
  function automatic bit fill_fails(miss_c m);
    return m.error != 2'b00 || m.failing;
  endfunction

  // A report marks the read that waits for the reported beat failing. Its stores, with one
  // merged in this cycle, are dropped in the next cycle, and from then on it takes no target.
  task automatic apply_report();
    miss_c m;
    int    txn;
    if (!dat_err_valid) return;
    txn = int'(dat_err_txn);
    m   = txn < NumMshr ? by_txn[txn] : null;
    if (m != null && m.failing && !m.beats[dat_err_beat]) begin
      n_reports_again++;
      return;
    end
    if (m == null || !m.requested || m.upgrade || m.voided || m.failing ||
        m.beats[dat_err_beat]) begin
      n_reports_ignored++;
      return;
    end
    m.failing    = 1'b1;
    err_fill_due = 1'b1;
    m.fail_cycle = cyc;
    n_fail_marks++;
    if (m.beats == 2'b00) n_fail_before_beat++;
    else n_fail_in_line++;
    if (m.beats != 2'b00 && dat_valid && !dat_stop && dat_cur.miss == m && !dat_cur.bogus)
      n_fail_at_last++;
    if (dat_valid && dat_stop && dat_cur.miss != m) n_fail_blocked++;
    foreach (m.stores[k]) begin
      st_drop_at[m.stores[k]] = cyc;
      n_fail_stores++;
      if (issued_store == m.stores[k]) n_fail_merge++;
    end
    if (!err_fill_seen) begin
      err_fill_seen  = 1'b1;
      err_fill_first = m.line;
      err_fill_cycle = cyc;
    end
  endtask

  // Wakes are registered, so they show in the cycle after the install is done or the fill fails.
  // A wake is registered and comes one or two cycles after the install is done or the
  // failed fill's last beat, exactly once.
  task automatic check_wakes();
    for (int s = 0; s < NumSt; s++) begin
      bit woke;
      bit open;
      bit failed;
      woke = st_wake[s] || st_wake_err[s];
      // a store of a read marked failing is dropped exactly one cycle after the report
      if (st_busy[s] != 0 && st_drop_at[s] >= 0) begin
        if (cyc - st_drop_at[s] == 1) begin
          if (!st_wake_err[s] || st_wake[s])
            fail($sformatf("store entry %0d not dropped in the cycle after the report", s));
          st_busy[s]    = 0;
          st_miss[s]    = null;
          st_drop_at[s] = -1;
          n_wakes++;
        end else if (woke) begin
          fail($sformatf("store entry %0d of a failing read woken out of turn", s));
        end
        continue;
      end
      open   = st_busy[s] != 0 && st_miss[s].wake_cycle >= 0 && cyc - st_miss[s].wake_cycle >= 1;
      failed = open && fill_fails(st_miss[s]) && st_miss[s].void_cycle < 0;
      if (woke && !open) fail($sformatf("store entry %0d woken out of turn", s));
      if (woke && (st_wake[s] != !failed || st_wake_err[s] != failed))
        fail($sformatf("store entry %0d woken with the wrong status", s));
      if (!woke && open && cyc - st_miss[s].wake_cycle >= 2)
        fail($sformatf("store entry %0d not woken after its install", s));
      if (open && (woke || cyc - st_miss[s].wake_cycle >= 2)) begin
        st_busy[s] = 0;
        st_miss[s] = null;
        n_wakes++;
      end
    end
    begin
      bit woke;
      bit open;
      bit failed;
      woke   = amo_wake || amo_wake_err;
      open   = amo_busy != 0 && amo_miss.wake_cycle >= 0 && cyc - amo_miss.wake_cycle >= 1;
      failed = open && fill_fails(amo_miss) && amo_miss.void_cycle < 0;
      if (woke && !open) fail("atomic woken out of turn");
      if (woke && (amo_wake != !failed || amo_wake_err != failed))
        fail("atomic woken with the wrong status");
      if (!woke && open && cyc - amo_miss.wake_cycle >= 2)
        fail("atomic not woken after its install");
      if (open && (woke || cyc - amo_miss.wake_cycle >= 2)) begin
        amo_busy = 0;
        amo_miss = null;
        n_wakes++;
      end
    end
  endtask

  task automatic check_status();
    // one fill error pulse for each failed read, at its mark or its last beat
    if (err_fill_pulse != err_fill_due)
      fail($sformatf("fill error pulse %0b, reference %0b", err_fill_pulse, err_fill_due));
    err_fill_due = 1'b0;
    // one pulse for each cycle with a bad flit or a grant error, and no other
    if (proto_expect) begin
      if (!err_proto_pulse) fail("unexpected flit or grant error did not pulse the protocol error");
      proto_expect = 1'b0;
    end else if (err_proto_pulse) begin
      fail("protocol error pulse without a bad flit or grant error");
    end
    if (err_fill_seen && cyc > err_fill_cycle) begin
      if (!err_fill) fail("failed fill did not set the fill error");
      else if (err_fill_line != err_fill_first) fail("fill error holds the wrong line");
    end else if (err_fill) begin
      fail("fill error without a failed fill");
    end
    if (err_clear) err_fill_seen = 1'b0;
    if (snoop_check_index >= 0) begin
      if (fb_valid[snoop_check_index] && fb_line[snoop_check_index] == snoop_check_line &&
          fb_state[snoop_check_index] != snoop_check_state)
        fail("fill buffer state ignores the snoop");
      snoop_check_index = -1;
    end
    if (fb_snoop && fb_valid[fb_snoop_index]) begin
      snoop_check_index = int'(fb_snoop_index);
      snoop_check_state = fb_snoop_state;
      snoop_check_line  = fb_line[fb_snoop_index];
    end
  endtask

  // the MSHR view shows exactly the misses that hold an MSHR
  task automatic check_views();
    int held;
    held = 0;
    foreach (active[line]) begin
      if (active[line].phase == PhMshr) held++;
    end
    for (int i = 0; i < NumMshr; i++) begin
      if (by_txn[i] != null && by_txn[i].phase == PhMshr &&
          !(mshr_valid[i] && mshr_line[i] == by_txn[i].line))
        fail($sformatf("MSHR view %0d does not show line %h of its txn", i, by_txn[i].line));
      if (!mshr_valid[i]) continue;
      held--;
      if (!active.exists(mshr_line[i]) || active[mshr_line[i]].phase != PhMshr) begin
        fail($sformatf("MSHR view %0d shows line %h, which holds no MSHR", i, mshr_line[i]));
      end else if (mshr_upgrade[i] != active[mshr_line[i]].upgrade) begin
        fail($sformatf(
             "MSHR view %0d upgrade flag %0b, reference %0b",
             i,
             mshr_upgrade[i],
             active[mshr_line[i]].upgrade
             ));
      end
    end
    if (held != 0) fail($sformatf("MSHR view and reference differ by %0d entries", held));

    // the fill buffer view shows exactly the lines between last beat and install
    held = 0;
    foreach (active[line]) begin
      if (active[line].phase == PhFill) held++;
    end
    for (int f = 0; f < NumFb; f++) begin
      if (!fb_valid[f]) continue;
      held--;
      if (!active.exists(fb_line[f]) || active[fb_line[f]].phase != PhFill)
        fail($sformatf(
             "fill buffer view %0d shows line %h, which waits for no install", f, fb_line[f]));
    end
    if (held != 0) fail($sformatf("fill buffer view and reference differ by %0d entries", held));
  endtask

  // NOTICE ORDER
  // A mark from the state pipe covers every accepted load whose line's last beat arrived
  // before the mark's cycle. The pipes must see every mark in its own cycle, and a second mark
  // exactly in the first cycle after the last covered load has been answered on its pipe
  // or killed. Hold must be high from the cycle after the mark until that second mark.
  task automatic check_notice();
    int left;
    bit expect_pass;
    left = 0;
    foreach (mark_loads[k]) if (mark_loads[k].state == LdAccepted) left++;
    expect_pass = notice_mark || (mark_left_before != 0 && left == 0);
    if (notice_hold != (left != 0))
      fail($sformatf("notice hold %0b with %0d covered loads unanswered", notice_hold, left));
    if (notice_pass != expect_pass) begin
      if (notice_pass && mark_left_before == 0) fail("mark passed to the pipes out of turn");
      else if (notice_pass) begin
        foreach (mark_loads[k]) begin
          if (mark_loads[k].state == LdAccepted)
            fail($sformatf("mark passed before id %0d was answered", mark_loads[k].id));
        end
      end else if (notice_mark) fail("mark of the state pipe not passed in its cycle");
      else fail("no mark after the last covered load was answered");
    end
    if (mark_left_before != 0 && left == 0) n_marks_passed++;
    if (left == 0) mark_loads.delete();
    mark_left_before = left;
  endtask

  task automatic record_mark(bit answered, bit beat_in);
    if (!notice_mark) return;
    n_marks++;
    if (answered) n_mark_on_answer++;
    if (beat_in) n_mark_on_beat++;
    foreach (mark_loads[k]) begin
      if (mark_loads[k].state == LdAccepted) begin
        n_mark_merged++;
        break;
      end
    end
    foreach (loads[k]) begin
      if (loads[k].state == LdAccepted && loads[k].miss.full_cycle >= 0 &&
          loads[k].miss.full_cycle < cyc)
        mark_loads.push_back(loads[k]);
    end
  endtask

  task automatic move_queue_head(int free_start, int queue_start);
    if (queue_start > 0 && (free_start > 0 || frees > 0)) begin
      miss_c m;
      m                = pend_fifo.pop_front();
      req_expect       = 1'b1;
      // exact only when no other read waits and REQ was not held by a stop
      req_expect_exact = unrequested == 0 && !(req_valid && req_stop);
      req_expect_line  = m.line;
      m.phase          = PhMshr;
      mshr_used++;
      unrequested++;
    end
  endtask

  task automatic prune_loads();
    load_c kept[$];
    foreach (loads[k]) begin
      if (loads[k].state == LdWait || loads[k].state == LdAccepted) kept.push_back(loads[k]);
      else if (loads[k].state == LdKilled && loads[k].kill_cycle == cyc && loads[k].miss != null)
        kept.push_back(loads[k]);
    end
    loads = kept;
  endtask

  task automatic model_reset();
    foreach (loads[k]) loads[k].state = LdKilled;
    loads.delete();
    active.delete();
    pend_fifo.delete();
    beats.delete();
    comps.delete();
    converts.delete();
    dones.delete();
    mshr_used   = 0;
    unrequested = 0;
    half_sent   = 0;
    dat_busy    = 1'b0;
    port_q.delete();
    port_cycle.delete();
    report_next = 1'b0;
    req_expect = 1'b0;
    proto_expect = 1'b0;
    mark_left_before = 0;
    mark_loads.delete();
    kill_last_valid = 1'b0;
    kill_last_hit_full = 1'b0;
    snoop_check_index = -1;
    err_fill_seen = 1'b0;
    err_fill_due = 1'b0;
    for (int i = 0; i < NumMshr; i++) begin
      by_txn[i] = null;
      fill_ack_owed[i].delete();
      upg_ack_owed[i] = null;
    end
    for (int s = 0; s < NumSt; s++) begin
      st_busy[s]    = 0;
      st_miss[s]    = null;
      st_asking[s]  = 1'b0;
      st_drop_at[s] = -1;
    end
    amo_busy  = 0;
    amo_miss  = null;
    hold_left = 0;
  endtask

  // one cycle: drive after the falling edge, then judge the transfers of the cycle
  task automatic step();
    int free_start;
    int queue_start;
    @(negedge clk);
    drive_idle();
    if (err_proto && !proto_expect) err_clear = 1'b1;
    drive_core();
    drive_home();
    drive_state_pipe();
    #1;
    check_voids();
    free_start  = NumMshr - mshr_used - held_txns();
    queue_start = pend_fifo.size();
    frees       = 0;
    check_status();
    check_views();
    check_wakes();
    check_notice();
    check_requests();
    apply_report();
    check_after_kill();
    apply_kill();
    check_answers();
    check_req();
    check_dat();
    check_comp();
    check_inst();
    apply_done();
    check_ack_due();
    check_ack();
    apply_convert();
    record_mark((fill_valid & ~fill_stop) != '0, dat_valid && !dat_stop);
    move_queue_head(free_start, queue_start);
    prune_loads();
    kill_last_valid    = kill_valid;
    kill_last          = kill;
    kill_last_hit_full = kill_hit_full;
    if (mshr_used > NumMshr || pend_fifo.size() > NumPend)
      fail("reference holds more misses than the configuration allows");
    cyc++;
  endtask

  function automatic bit quiet();
    return !busy && beats.size() == 0 && !dat_busy && port_q.size() == 0 && comps.size() == 0 &&
        dones.size() == 0 &&
        active.size() == 0 && pend_fifo.size() == 0 && st_asking.sum() with (int'(item)) == 0;
  endfunction

  task automatic final_checks();
    foreach (loads[k]) begin
      if (loads[k].state == LdAccepted)
        fail($sformatf("id %0d accepted but never answered", loads[k].id));
    end
    for (int s = 0; s < NumSt; s++) begin
      if (st_busy[s] != 0) fail($sformatf("store entry %0d never woken", s));
      if (st_asking[s]) fail($sformatf("store entry %0d was never taken", s));
    end
    if (amo_busy != 0) fail("atomic never woken");
    for (int i = 0; i < NumMshr; i++) begin
      if (fill_ack_owed[i].size() != 0)
        fail($sformatf("txn %0d owes %0d CompAck", i, fill_ack_owed[i].size()));
      if (upg_ack_owed[i] != null) fail($sformatf("upgrade txn %0d owes its CompAck", i));
    end
    if (mshr_used != 0) fail("reference still holds MSHRs");
    if (mark_left_before != 0) fail("covered loads were never answered");
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    vb_valid = '0;
    n_resets++;
    repeat (cycles) begin
      @(negedge clk);
      #1;
      if (req_valid || ack_valid || inst_valid || (|fill_valid) || busy || (|fb_valid) ||
          (|mshr_valid) || notice_pass || notice_hold)
        fail("outputs active in reset");
      cyc++;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    void'($urandom(seed));
    stream_mode = test == "stream";
    inject_mode = test == "proto";
    grant_mode  = test == "grant";
    reset_mode  = test == "reset";
    notice_mode = test == "notice";
    kill_mode   = test == "kill";
    starve_mode = test == "starve";
    order_mode  = test == "ack_order";
    prompt_mode = test == "ack_prompt";
    held_mode   = test == "ack_hold";
    fail_mode   = test == "fill_error";
    p_issue     = 60;
    p_perm      = 12;
    p_upgrade   = 30;
    p_kill      = 3;
    p_req_stop  = 30;
    p_fill_stop = 30;
    p_inst_stop = 30;
    p_ack_stop  = 20;
    p_hot       = 50;
    lat_min     = 3;
    lat_max     = 50;
    p_mark      = 0;
    // marks while answers wait on stopped pipes, with kills of waiting answers
    if (notice_mode) begin
      p_mark      = 8;
      p_fill_stop = 60;
      p_kill      = 8;
      lat_min     = 3;
      lat_max     = 12;
    end
    // frequent kills on hot lines with stopped pipes, so that they meet merges, first beats,
    // answer picks, held answers and notice marks
    if (kill_mode) begin
      p_issue     = 80;
      p_hot       = 70;
      p_kill      = 12;
      p_mark      = 8;
      p_fill_stop = 50;
      lat_min     = 3;
      lat_max     = 12;
    end
    // long fills and few repeats keep every MSHR and the queue full
    if (test == "pressure") begin
      p_issue = 90;
      p_hot   = 10;
      lat_min = 30;
      lat_max = 120;
    end
    // long fills keep every MSHR busy while the queue still has room, and most permission
    // misses are Upgrades
    if (test == "upgrade_full") begin
      p_issue   = 90;
      p_hot     = 10;
      p_perm    = 25;
      p_upgrade = 70;
      lat_min   = 30;
      lat_max   = 120;
    end
    // loads on every pipe in every cycle, as retried loads ask, against stores that ask again
    // only every StoreRetryGap cycles
    if (starve_mode) begin
      p_perm    = 10;
      p_upgrade = 50;
      lat_min   = 100;
      lat_max   = 150;
    end
    // short fills reuse MSHRs while the installs of lines with a store wait, so new misses and
    // upgrades must pass over the txns whose CompAck those installs hold
    if (order_mode) begin
      p_perm    = 30;
      p_upgrade = 60;
      lat_min   = 3;
      lat_max   = 20;
    end
    // One miss at a time with short fills and many long installs, so the next miss takes the
    // same txn while the fill before it still installs, most of them with loads only.
    if (prompt_mode) begin
      p_issue   = 50;
      p_perm    = 10;
      p_hot     = 30;
      p_upgrade = 40;
      lat_min   = 3;
      lat_max   = 15;
    end
    // Fills with a store target wait long for their install. One miss at a time first, so the
    // next miss finds the held fill's MSHR free, then enough misses to fill the MSHRs and the
    // queue, so the queue head meets a last beat that holds its CompAck.
    if (held_mode) begin
      p_issue   = 60;
      p_perm    = 40;
      p_hot     = 20;
      p_upgrade = 40;
      lat_min   = 3;
      lat_max   = 40;
    end
    // Many flagged CompData and stores, while long installs keep the fill buffer full and
    // first beats wait at the head of DAT in.
    if (fail_mode) begin
      p_issue   = 70;
      p_perm    = 35;
      p_upgrade = 20;
      p_hot     = 40;
      lat_min   = 3;
      lat_max   = 25;
    end
    if (stream_mode) run_cycles = StreamEnd + 200;
    // Each store ahead in retry order takes the entries freed in one round of fills, and a
    // round ends within two fill latencies, since a queued miss waits for the MSHR it takes.
    store_wait_bound = NumSt * (2 * lat_max + StoreRetryGap);

    for (int k = 0; k < PoolSize; k++) begin
      // half the pool shares one set, to stress the compare on the upper bits
      pool[k] = {$urandom, $urandom};
      if (k % 2 == 0) pool[k][5:0] = 6'h2a;
    end
    for (int v = 0; v < NumVb; v++) begin
      vb_valid[v] = 1'b0;
      vb_line[v]  = '0;
    end
    next_id = '0;
    cyc     = 0;
    fails   = 0;
    model_reset();
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    issuing = 1'b1;
    for (int c = 0; c < run_cycles; c++) begin
      step();
      // reset in mid-traffic with every MSHR busy, then a miss in the first cycle after it
      if (reset_mode && mshr_used == NumMshr && n_resets < 3 && c > 200 * (n_resets + 1)) begin
        apply_reset(urand(1, 4));
        @(negedge clk);
        drive_idle();
        miss_valid[0]        = 1'b1;
        miss_req[0].line     = pool[0];
        miss_req[0].tgt.kind = TgtLoad;
        miss_req[0].tgt.id   = next_id;
        #1;
        if (miss_res[0] != MissAlloc) fail("miss in the first cycle after reset was not allocated");
        begin
          load_c ld;
          ld = new_load(pool[0]);
          ld.offset = '0;
          ld.size = SizeB;
          ld.sign = 1'b0;
          ld.pipe = 0;
          issued_load[0] = ld;
          for (int p = 1; p < NumPipes; p++) issued_load[p] = null;
          issued_store = -1;
          issued_amo = 1'b0;
          miss_req[0].tgt.offset = '0;
          miss_req[0].tgt.size = SizeB;
          miss_req[0].tgt.sign = 1'b0;
          #1;
          check_requests();
        end
        cyc++;
      end
    end

    // drain
    issuing = 1'b0;
    begin
      int waited;
      waited = 0;
      while (!quiet() && waited < 5000) begin
        step();
        waited++;
      end
      if (!quiet()) fail("miss file did not drain within 5000 cycles");
    end
    repeat (3) step();
    final_checks();

    $display(
        "%s %s seed %0d: %0d cycles, alloc %0d merge %0d queue %0d retry %0d, fills %0d (%0d failed), upgrades %0d, answers %0d, kills %0d, wakes %0d, injected %0d, resets %0d",
        test, CfgName, seed, cyc, n_alloc, n_merge, n_queue, n_retry, n_fills, n_error_fills,
        n_upgrades, n_answers, n_kills, n_wakes, n_injected, n_resets);
    if (stream_mode) begin
      real rate;
      real bound;
      rate  = real'(window_fills) / real'(StreamEnd - StreamStart);
      bound = real'(NumMshr) / real'(StreamLoop);
      $display(
          "streaming misses, %0d-cycle fill latency: %0.3f fills per cycle, marked-graph bound %0d/%0d = %0.3f, target %0.2f",
          StreamLatency - 2, rate, NumMshr, StreamLoop, bound, StreamTarget);
      if (rate < StreamTarget) fail("streaming fill rate below the target");
    end
    if (test != "stream") begin
      if (n_answers == 0 || n_fills == 0) fail("run made no fills");
    end
    $display(
        "permission misses: Upgrades refused with queue room %0d, reads queued %0d; loads held %0d, taken while held %0d, holds lapsed %0d",
        n_upgrade_refused, n_unique_queued, n_loads_held, n_held_perm_taken, n_hold_lapsed);
    if (test == "upgrade_full" && (n_upgrade_refused == 0 || n_unique_queued == 0))
      fail("Upgrade run missed one of its cases");
    $display(
        "upgrade CompAcks owed behind a fill's CompAck %0d, fill CompAcks owed while an older fill on the txn installs %0d",
        n_ack_behind, n_ack_past_install);
    if (prompt_mode && n_ack_past_install == 0)
      fail("CompAck run never owed one while an older fill on its txn installed");
    $display(
        "held CompAcks: misses allocated past one %0d (%0d with every other MSHR free), last beats passed over by the queue head %0d",
        n_alloc_past_held, n_alloc_beside_held, n_head_past_held);
    if (held_mode && (n_alloc_past_held == 0 || n_alloc_beside_held == 0 || n_head_past_held == 0))
      fail("held CompAck run missed one of its cases");
    if (order_mode && (n_alloc_past_held == 0 || n_head_past_held == 0))
      fail("CompAck order run never passed over a txn with a held CompAck");
    if (grant_mode) begin
      $display(
          "bad grants taken: M to ReadShared %0d, S to ReadUnique %0d, S to a converted upgrade %0d, I, O or unused %0d",
          n_grant_m_shared, n_grant_s_unique, n_grant_s_convert, n_grant_none);
      $display(
          "beats with different grants: ReadShared %0d, ReadUnique or converted %0d; Comp for a read: ReadShared %0d, ReadUnique %0d, converted upgrade %0d; upgrades converted before REQ and sent as ReadUnique %0d",
          n_differs_shared, n_differs_unique, n_void_shared, n_void_unique, n_void_convert,
          n_send_convert);
      if (n_grant_m_shared == 0 || n_grant_s_unique == 0 || n_grant_s_convert == 0 ||
          n_grant_none == 0 || n_differs_shared == 0 || n_differs_unique == 0 ||
          n_void_unique == 0 || n_void_convert == 0 || n_send_convert == 0)
        fail("grant run missed one of its cases");

      // every grant that installs nothing, on both kinds of read
      foreach (UnusableCodes[c]) begin
        $display("grant code %0d taken: ReadShared %0d, ReadUnique %0d, converted upgrade %0d",
                 UnusableCodes[c], n_grant_code[0][UnusableCodes[c]],
                 n_grant_code[1][UnusableCodes[c]], n_grant_code[2][UnusableCodes[c]]);
        if (n_grant_code[0][UnusableCodes[c]] == 0 || n_grant_code[1][UnusableCodes[c]] == 0)
          fail($sformatf(
               "grant run never took code %0d on a ReadShared and a ReadUnique", UnusableCodes[c]));
      end
      $display("bad grants with the error flag: ReadShared %0d, ReadUnique or converted %0d",
               n_grant_flagged[0], n_grant_flagged[1]);
      if (n_grant_flagged[0] == 0 || n_grant_flagged[1] == 0)
        fail("grant run never sent a bad grant with the error flag");
    end
    $display(
        "fill error reports: reads marked %0d (%0d before any beat, %0d after the first, %0d with the last, %0d while DAT in held another first beat), second reports for a failing read %0d, stores dropped %0d (%0d merged in the cycle of the mark), requests refused %0d, reports ignored %0d",
        n_fail_marks, n_fail_before_beat, n_fail_in_line, n_fail_at_last, n_fail_blocked,
        n_reports_again, n_fail_stores, n_fail_merge, n_fail_refused, n_reports_ignored);
    if (fail_mode && (n_fail_marks == 0 || n_fail_before_beat == 0 || n_fail_in_line == 0 ||
                      n_fail_at_last == 0 ||
                      n_fail_blocked == 0 || n_fail_stores == 0 || n_fail_merge == 0 ||
                      n_fail_refused == 0 || n_reports_again == 0))
      fail("fill error run missed one of its cases");
    if (inject_mode) begin
      $display(
          "Comp for a read %0d, late CompData beats after it %0d, CompData beats for an upgrade that waits for Comp %0d",
          n_void_shared + n_void_unique + n_void_convert, n_void_late, n_upgrade_data);
      if (n_void_shared + n_void_unique + n_void_convert == 0 || n_void_late == 0 ||
          n_upgrade_data == 0)
        fail("error-injection run missed one of its cases");
    end
    if (starve_mode) begin
      $display("longest wait of a refused store %0d cycles, bound %0d", longest_store_wait,
               store_wait_bound);
      if (n_loads_held == 0 || n_held_perm_taken == 0) fail("starvation run never held a load");
      if (longest_store_wait > store_wait_bound) fail("a refused store waited past the bound");
    end
    if (notice_mode) begin
      $display(
          "notice marks %0d, second marks after covered answers %0d, merged %0d, with an answer transfer %0d, with a beat %0d, covered loads killed %0d (%0d on the pipe)",
          n_marks, n_marks_passed, n_mark_merged, n_mark_on_answer, n_mark_on_beat,
          n_covered_killed, n_held_answer_killed);
      if (n_marks_passed == 0 || n_mark_merged == 0 || n_mark_on_answer == 0 ||
          n_mark_on_beat == 0 || n_covered_killed == 0 || n_held_answer_killed == 0)
        fail("notice run missed one of its cases");
    end
    if (kill_mode) begin
      $display(
          "kills %0d: on a miss in its cycle %0d, on a first beat %0d, on a ready load while its pipe reloads %0d, on a held answer %0d, on a taken answer %0d, younger over two or more lines %0d, marks in the next cycle %0d",
          n_kills, n_kill_on_miss, n_kill_on_first_beat, n_kill_on_pick, n_kill_held, n_kill_taken,
          n_kill_lines, n_mark_after_kill);
      if (n_kill_on_miss == 0 || n_kill_on_first_beat == 0 || n_kill_on_pick == 0 ||
          n_kill_held == 0 || n_kill_taken == 0 || n_kill_lines == 0 || n_mark_after_kill == 0)
        fail("kill run missed one of its cases");
    end
    if (fails != 0)
      $fatal(1, "TEST FAILED: %s %s seed %0d, %0d failures", test, CfgName, seed, fails);
    $display("TEST PASSED: %s %s seed %0d", test, CfgName, seed);
    $finish;
  end

  // cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 20000;
    if (limit < StreamEnd + 200) limit = StreamEnd + 200;
    repeat (limit + 8000) @(posedge clk);
    $fatal(1, "TEST FAILED: watchdog after %0d cycles", limit + 8000);
  end

endmodule
