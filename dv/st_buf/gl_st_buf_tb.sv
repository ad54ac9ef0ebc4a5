module gl_st_buf_tb;
  import gl_pkg::*;
  import gl_st_buf_tb_pkg::*;

`ifdef GL_CFG_SMALL
  localparam gl_cfg_t Cfg = GlCfgSmall;
`else
  localparam gl_cfg_t Cfg = GlCfgLarge;
`endif
  localparam int unsigned NumSt = Cfg.NumStBuf;
  localparam int unsigned NumPipes = Cfg.NumLdPipes;
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned RowW = SetW + WayW;
  localparam int unsigned PulseSlack = 3;  // cycles allowed from the event to its error pulse
  localparam int unsigned EmptySlack = 2;  // cycles allowed for empty_o to rise
  localparam int unsigned StLandMax = 4;  // StGrant result to the write grant, at most
  localparam int unsigned StRunMax = 4;  // store port cycles in a row on one bank, at most

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                                   st_valid;
  gl_st_req_t                             st;
  logic                                   st_stop;
  logic                                   hold;
  logic       [  NumPipes-1:0][  PaW-1:3] fwd_wpa;
  logic       [  NumPipes-1:0][      7:0] fwd_mask;
  logic       [  NumPipes-1:0][WordW-1:0] fwd_data;
  logic                                   op_valid;
  gl_st_op_t                              op;
  logic                                   op_stop;
  logic                                   res_valid;
  gl_st_res_t                             res;
  logic       [     NumSt-1:0]            wake;
  logic       [     NumSt-1:0]            wake_err;
  logic                                   inst_room;
  logic       [NumStLocks-1:0]            lock_valid;
  logic       [NumStLocks-1:0][LineW-1:0] lock_line;
  logic       [NumStLocks-1:0][ WayW-1:0] lock_way;
  logic                                   bank_req;
  logic                                   bank_write;
  logic       [      RowW-1:0]            bank_row;
  logic       [  NumBanks-1:0]            bank_sel;
  logic       [  NumBanks-1:0][WordW-1:0] bank_wdata;
  logic                                   bank_gnt;
  logic       [  NumBanks-1:0][WordW-1:0] bank_rdata;
  logic                                   empty;
  logic                                   err_lost;
  logic       [     LineW-1:0]            err_lost_line;
  logic                                   err_misaligned;
  logic       [       PaW-1:3]            err_misaligned_wpa;

  gl_st_buf #(
    .Cfg(Cfg)
  ) dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .st_valid_i          (st_valid),
    .st_i                (st),
    .st_stop_o           (st_stop),
    .hold_i              (hold),
    .fwd_wpa_i           (fwd_wpa),
    .fwd_mask_o          (fwd_mask),
    .fwd_data_o          (fwd_data),
    .op_valid_o          (op_valid),
    .op_o                (op),
    .op_stop_i           (op_stop),
    .res_valid_i         (res_valid),
    .res_i               (res),
    .wake_i              (wake),
    .wake_err_i          (wake_err),
    .inst_room_o         (inst_room),
    .lock_valid_o        (lock_valid),
    .lock_line_o         (lock_line),
    .lock_way_o          (lock_way),
    .bank_req_o          (bank_req),
    .bank_write_o        (bank_write),
    .bank_row_o          (bank_row),
    .bank_sel_o          (bank_sel),
    .bank_wdata_o        (bank_wdata),
    .bank_gnt_i          (bank_gnt),
    .bank_rdata_i        (bank_rdata),
    .empty_o             (empty),
    .err_lost_o          (err_lost),
    .err_lost_line_o     (err_lost_line),
    .err_misaligned_o    (err_misaligned),
    .err_misaligned_wpa_o(err_misaligned_wpa)
  );

  // ERRORS AND RANDOM
  gl_st_buf_model model;
  int unsigned    errors;
  longint         cyc;
  int unsigned    seed;
  string          test_name;
  bit             verbose;
  longint         max_cycles;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR %s", msg);
  endfunction

  function automatic void fail_at(string msg);
    fail($sformatf("cycle %0d: %s", cyc, msg));
  endfunction

  function automatic int unsigned pct();
    return $urandom % 100;
  endfunction

  function automatic logic [LineBits-1:0] rand_line_data();
    logic [LineBits-1:0] value;
    for (int i = 0; i < LineBits / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [WordW-1:0] rand_word();
    return {$urandom, $urandom};
  endfunction

  // KNOBS
  // rates in percent, set per test
  int unsigned st_pct;  // a new store is presented
  int unsigned misaligned_pct;
  int unsigned op_stop_pct;
  int unsigned grant_weight;
  int unsigned wait_weight;
  int unsigned retry_weight;
  int unsigned res_extra;  // extra result delay, 0 to this many cycles
  int unsigned wake_max;  // wake delay after StWait, 1 to this many cycles
  int unsigned wake_err_pct;
  int unsigned load_pct;  // an S1 read, a replay read or a line port request per cycle
  bit load_on_stores;  // load reads aimed at the banks that the stores use
  bit replay_flood;  // every pipe replays on bank 0 and the line port asks, in every cycle
  int unsigned install_pct;  // StWait answered by an install grant instead of a wake
  int unsigned bank_gnt_pct;
  int unsigned hold_pct;  // chance per cycle of toggling hold_i
  int unsigned word_span;  // words of a line that random stores use
  bit op_hold;
  bit store_source;  // random stores on
  int unsigned race_pct;  // a store to a line meets its StGrant

  // LINE POOL
  // Lines of the test, each with its own way. Two lines of one set never share a way.
  logic [LineW-1:0] pool[$];
  int unsigned way_of[logic [LineW-1:0]];

  function automatic void make_pool(int unsigned lines, int unsigned sets);
    bit          used    [int unsigned][int unsigned];
    int unsigned set_list[$];
    pool.delete();
    way_of.delete();
    while (set_list.size() < sets) begin
      int unsigned set = $urandom % NumSets;
      if (!(set inside {set_list})) set_list.push_back(set);
    end
    for (int i = 0; i < lines; i++) begin
      int unsigned set = set_list[i%sets];
      int unsigned way;
      logic [LineW-1:0] line;
      do way = $urandom % NumWays; while (used.exists(set) && used[set].exists(way));
      used[set][way] = 1;
      line = {TagW'({$urandom, $urandom}), SetW'(set)};
      pool.push_back(line);
      way_of[line] = way;
    end
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // ------------------------------------------------------------------------
  // CORE STORE DRIVER
  gl_st_req_t st_queue     [$];  // directed stores, ahead of random ones
  bit         st_presented;

  function automatic logic [7:0] aligned_mask();
    int unsigned bytes = 1 << ($urandom % 4);
    int unsigned offset = ($urandom % (8 / bytes)) * bytes;
    return 8'(((1 << bytes) - 1) << offset);
  endfunction

  function automatic logic [7:0] misaligned_mask();
    logic [7:0] mask;
    if ($urandom % 8 == 0) return 8'h00;
    do mask = 8'($urandom); while (st_mask_aligned(mask));
    return mask;
  endfunction

  function automatic gl_st_req_t rand_store();
    gl_st_req_t req;
    logic [LineW-1:0] line = pool[$urandom%pool.size()];
    req.wpa  = {line, 3'($urandom % word_span)};
    req.mask = pct() < misaligned_pct ? misaligned_mask() : aligned_mask();
    req.data = rand_word();
    return req;
  endfunction

  // ------------------------------------------------------------------------
  // STATE PIPE AND MSHR MODEL
  typedef struct {
    int unsigned      entry;
    gl_st_res_kind_e  kind;
    int unsigned      way;
    longint           due;
    logic [LineW-1:0] line;
  } pipe_res_t;

  typedef struct {
    int unsigned      entry;
    longint           due;
    bit               err;
    logic [LineW-1:0] line;
  } wake_item_t;

  pipe_res_t res_queue[$];
  wake_item_t wake_list[$];
  wake_item_t inst_list[$];  // entries that the install of their miss grants
  longint last_res_due;
  longint inst_due;  // an admitted install grant is sent in this cycle, -1 for none
  bit inst_sending;
  int unsigned inst_grants;

  logic [LineW-1:0] sent_grant_line;  // line of the last StGrant sent
  longint sent_grant_cycle;

  // A racing store meets its line's StGrant one cycle before it is sent, with
  // it, or in the cycle after, when the store buffer takes it.
  function automatic bit race_target(output logic [LineW-1:0] line);
    int offset = int'($urandom % 3) - 1;
    if (offset > 0) begin
      line = sent_grant_line;
      return sent_grant_cycle == cyc - 1;
    end
    line = res_queue.size() != 0 ? res_queue[0].line : '0;
    return res_queue.size() != 0 && res_queue[0].kind == StGrant && res_queue[0].due + offset == cyc;
  endfunction

  function automatic gl_st_res_kind_e pick_kind();
    int unsigned total = grant_weight + wait_weight + retry_weight;
    int unsigned roll;
    roll = $urandom % total;
    if (roll < grant_weight) return StGrant;
    if (roll < grant_weight + wait_weight) return StWait;
    return StRetry;
  endfunction

  // ------------------------------------------------------------------------
  // DRIVERS
  always @(negedge clk) begin
    logic [LineW-1:0] race_line;
    bit               err_taken;

    // core store
    if (!st_presented) begin
      if (st_queue.size() != 0) begin
        st = st_queue.pop_front();
        st_presented = 1;
      end else if (race_pct != 0 && race_target(race_line) && pct() < race_pct) begin
        st = rand_store();
        st.wpa[PaW-1:OffW] = race_line;
        st_presented = 1;
      end else if (store_source && pct() < st_pct) begin
        st = rand_store();
        st_presented = 1;
      end
    end
    st_valid = st_presented;

    // hold_i flips now and then
    if (hold_pct == 0) hold = 1'b0;
    else if (pct() < hold_pct) hold = !hold;

    // lookups from each load pipe in every cycle, mostly on the pool
    for (int p = 0; p < NumPipes; p++) begin
      if (pool.size() != 0 && pct() < 90) fwd_wpa[p] = {pool[$urandom%pool.size()], 3'($urandom)};
      else fwd_wpa[p] = {$urandom, $urandom};
    end

    // state pipe results
    op_stop = op_hold || pct() < op_stop_pct;
    res_valid = res_queue.size() != 0 && res_queue[0].due <= cyc;
    inst_sending = 0;
    if (res_queue.size() != 0) begin
      res.kind    = res_queue[0].kind;
      res.entry   = StBufW'(res_queue[0].entry);
      res.way     = WayW'(res_queue[0].way);
      res.install = 1'b0;
      if (res_valid && res.kind == StGrant) begin
        sent_grant_line  = res_queue[0].line;
        sent_grant_cycle = cyc;
      end
    end else begin
      res = gl_st_res_t'($urandom);
    end
    // The install grant of the state pipe's T2 never meets an op result there.
    // Here it goes when no result is due.
    if (!res_valid && inst_due >= 0 && inst_due <= cyc) begin
      res_valid    = 1'b1;
      res.kind     = StGrant;
      res.entry    = StBufW'(inst_list[0].entry);
      res.way      = WayW'(way_of.exists(inst_list[0].line) ? way_of[inst_list[0].line] : 0);
      res.install  = 1'b1;
      inst_sending = 1;
    end

    // MSHR wakes, one error wake a cycle
    err_taken = 0;
    wake = '0;
    wake_err = '0;
    foreach (wake_list[i]) begin
      if (wake_list[i].due > cyc) continue;
      if (wake_list[i].err && err_taken) continue;
      if (wake_list[i].err) begin
        wake_err[wake_list[i].entry] = 1'b1;
        err_taken = 1;
      end else begin
        wake[wake_list[i].entry] = 1'b1;
      end
    end

    // load reads and line port requests at the data array
    for (int p = 0; p < NumPipes; p++) begin
      s1_req[p]  = pct() < load_pct;
      s1_bank[p] = load_bank();
      s1_row[p]  = load_row();
      s2_req[p]  = pct() < load_pct;
      s2_bank[p] = load_bank();
      s2_row[p]  = load_row();
    end
    coh_req = pct() < load_pct;
    coh_row = load_row();
    if (replay_flood) begin
      s1_req  = '0;
      s2_req  = '1;
      s2_bank = '0;
      coh_req = 1'b1;
    end
  end

  function automatic logic [RowW-1:0] load_row();
    return {SetW'($urandom), WayW'($urandom % NumWays)};
  endfunction

  function automatic logic [BankW-1:0] load_bank();
    if (load_on_stores) return BankW'($urandom % word_span);
    return BankW'($urandom);
  endfunction

  // ------------------------------------------------------------------------
  // DATA ARRAY
  // The banks' arbiters decide the store port's grants against load reads and
  // line port requests. Read data comes from the memory model below.
  logic [NumPipes-1:0]            s1_req;
  logic [NumPipes-1:0][BankW-1:0] s1_bank;
  logic [NumPipes-1:0][ RowW-1:0] s1_row;
  logic [NumPipes-1:0]            s1_gnt;
  logic [NumPipes-1:0]            s2_req;
  logic [NumPipes-1:0][BankW-1:0] s2_bank;
  logic [NumPipes-1:0][ RowW-1:0] s2_row;
  logic [NumPipes-1:0]            s2_gnt;
  logic                           coh_req;
  logic [    RowW-1:0]            coh_row;
  logic                           coh_gnt;
  logic [NumPipes-1:0][WordW-1:0] s1_rdata_unused;
  logic [NumPipes-1:0][WordW-1:0] s2_rdata_unused;
  logic [NumBanks-1:0][WordW-1:0] st_rdata_unused;
  logic [NumBanks-1:0][WordW-1:0] coh_rdata_unused;
  logic [   WordW-1:0]            amo_rdata_unused;
  logic                           amo_gnt_unused;

  gl_data_arr #(
    .Cfg(Cfg)
  ) u_banks (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .s1_req_i   (s1_req),
    .s1_bank_i  (s1_bank),
    .s1_row_i   (s1_row),
    .s1_gnt_o   (s1_gnt),
    .s1_rdata_o (s1_rdata_unused),
    .s2_req_i   (s2_req),
    .s2_bank_i  (s2_bank),
    .s2_row_i   (s2_row),
    .s2_gnt_o   (s2_gnt),
    .s2_rdata_o (s2_rdata_unused),
    .st_req_i   (bank_req),
    .st_write_i (bank_write),
    .st_row_i   (bank_row),
    .st_sel_i   (bank_sel),
    .st_wdata_i (bank_wdata),
    .st_gnt_o   (bank_gnt),
    .st_rdata_o (st_rdata_unused),
    .amo_req_i  (1'b0),
    .amo_bank_i ('0),
    .amo_i      ('0),
    .amo_gnt_o  (amo_gnt_unused),
    .amo_rdata_o(amo_rdata_unused),
    .coh_req_i  (coh_req),
    .coh_write_i(1'b0),
    .coh_row_i  (coh_row),
    .coh_wdata_i('0),
    .coh_gnt_o  (coh_gnt),
    .coh_rdata_o(coh_rdata_unused)
  );

  // MEMORY MODEL
  logic [LineBits-1:0] mem      [NumSets*(1<<WayW)];
  logic [LineBits-1:0] mem_first[NumSets*(1<<WayW)];

  // ------------------------------------------------------------------------
  // MONITOR
  typedef struct {
    logic [PaW-1:3] wpa;
    longint         due;
  } exp_mis_t;

  typedef struct {
    logic [LineW-1:0] line;
    longint           due;
  } exp_lost_t;

  exp_mis_t exp_mis[$];
  exp_lost_t exp_lost[$];
  bit hold_prev;
  bit op_waiting;  // op presented and stopped in the cycle before
  int unsigned used_prev;  // lock slots in use in the cycle before
  int unsigned waiting_prev;  // entries waiting on an MSHR in the cycle before
  gl_st_op_t op_prev;
  int unsigned full_prev;  // occupancy bounds of the cycle before
  int unsigned full_high_prev;
  int unsigned stores_taken;
  int unsigned ops_taken;
  int unsigned grants;
  int unsigned lost_pulses;
  int unsigned mis_pulses;
  int unsigned stop_full_cycles;
  int unsigned both_locks_cycles;
  longint grant_cycles[$];  // StGrant result cycles of the entries not yet landed
  int unsigned land_max;  // longest StGrant result to write grant, in cycles
  int unsigned store_refused_loads;  // load and line port requests refused by the store port
  int unsigned s1_granted;
  int unsigned port_run[NumBanks];  // cycles in a row the store port has held the bank
  int unsigned run_max;
  int unsigned grant_race_hits;  // stores in the cycle their line's StGrant is taken
  int unsigned drop_race_hits;  // stores in the cycle their entry's error wake arrives

  // The store buffer registers the results and wakes and acts on them a
  // cycle later, so the model is told in that cycle, before anything else.
  bit pend_res;
  bit pend_install;
  int unsigned pend_entry;
  gl_st_res_kind_e pend_kind;
  int unsigned pend_way;
  longint pend_cycle;
  logic [NumSt-1:0] pend_wake;
  logic [NumSt-1:0] pend_wake_err;

  // BANK RANK MODEL
  // The ranks at a bank, from the specification: the store port, the atomic
  // port (idle here), the raised line port, raised replays, raised S1 reads,
  // replays, the line port and S1 reads. Round robin picks between the pipes,
  // raised ones first, with the pointer past the last winner at each bank. The
  // store port and the line port take all their banks or none.
  localparam int unsigned CohRaise = 3;  // refused cycles in a row
  localparam int unsigned ReplayRaise = 3;  // refused asks
  localparam int unsigned S1Raise = 3;  // refused cycles in a row
  localparam int unsigned CohWaitMax = CohRaise;  // refusals without a store access
  localparam int unsigned ReplayWaitMax = ReplayRaise + 3;
  localparam int unsigned S1WaitMax = S1Raise + 7;

  int unsigned coh_refused;
  int unsigned replay_refused                      [NumPipes];
  bit          replay_asked                        [NumPipes];
  int unsigned s1_refused                          [NumPipes];
  int          s1_last                             [NumBanks];  // last S1 winner, -1 after reset
  int          s2_last                             [NumBanks];

  // waits, each restarted by a store port access at the bank (any bank for the line port)
  int unsigned coh_wait;
  int unsigned coh_run;  // refused cycles in a row
  int unsigned replay_wait                         [NumPipes];
  int unsigned s1_wait                             [NumPipes];
  int unsigned coh_wait_max;
  int unsigned coh_run_max;
  int unsigned replay_wait_max;
  int unsigned s1_wait_max;
  int unsigned coh_granted;
  int unsigned replay_granted                      [NumPipes];

  function automatic void reset_ranks();
    coh_refused = 0;
    coh_wait = 0;
    coh_run = 0;
    for (int p = 0; p < NumPipes; p++) begin
      replay_refused[p] = 0;
      replay_asked[p] = 0;
      s1_refused[p] = 0;
      replay_wait[p] = 0;
      s1_wait[p] = 0;
    end
    foreach (s1_last[b]) s1_last[b] = -1;
    foreach (s2_last[b]) s2_last[b] = -1;
  endfunction

  function automatic int rr_pick(logic [NumPipes-1:0] asking, int last);
    for (int p = last + 1; p < NumPipes; p++) if (asking[p]) return p;
    for (int p = 0; p < NumPipes; p++) if (asking[p]) return p;
    return -1;
  endfunction

  function automatic void check_banks(longint n);
    logic [NumBanks-1:0] st_on;
    logic [NumBanks-1:0] taken;
    logic [NumPipes-1:0] s1_expect;
    logic [NumPipes-1:0] s2_expect;
    logic [NumPipes-1:0] s1_up;
    logic [NumPipes-1:0] s2_up;
    bit                  coh_expect;
    bit                  coh_up;
    bit                  coh_blocked;

    st_on = bank_req ? bank_sel : '0;
    if (bank_gnt != bank_req)
      fail_at($sformatf("store port request %b, grant %b", bank_req, bank_gnt));

    coh_up = coh_refused >= CohRaise;
    for (int p = 0; p < NumPipes; p++) begin
      s2_up[p] = replay_refused[p] >= ReplayRaise;
      s1_up[p] = s1_refused[p] >= S1Raise;
    end

    // line port, raised or plain
    taken = st_on;
    coh_blocked = st_on != '0;
    if (!coh_up) begin
      for (int p = 0; p < NumPipes; p++) begin
        if (s2_req[p] || (s1_req[p] && s1_up[p])) coh_blocked = 1;
      end
    end
    coh_expect = coh_req && !coh_blocked;
    if (coh_expect) taken = '1;

    // each bank
    s1_expect = '0;
    s2_expect = '0;
    for (int b = 0; b < NumBanks; b++) begin
      logic [NumPipes-1:0] r_all;
      logic [NumPipes-1:0] r_up;
      logic [NumPipes-1:0] s_all;
      logic [NumPipes-1:0] s_up;
      int                  pick;
      if (taken[b]) continue;
      for (int p = 0; p < NumPipes; p++) begin
        r_all[p] = s2_req[p] && s2_bank[p] == BankW'(b);
        s_all[p] = s1_req[p] && s1_bank[p] == BankW'(b);
        r_up[p]  = r_all[p] && s2_up[p];
        s_up[p]  = s_all[p] && s1_up[p];
      end
      if (r_up != '0 || (s_up == '0 && r_all != '0)) begin
        pick = rr_pick((r_up != '0) ? r_up : r_all, s2_last[b]);
        s2_expect[pick] = 1'b1;
        s2_last[b] = pick;
      end else if (s_all != '0) begin
        pick = rr_pick((s_up != '0) ? s_up : s_all, s1_last[b]);
        s1_expect[pick] = 1'b1;
        s1_last[b] = pick;
      end
    end

    if (coh_gnt != coh_expect)
      fail_at($sformatf("line port grant %b, expected %b", coh_gnt, coh_expect));
    if (s2_gnt != s2_expect) fail_at($sformatf("replay grants %b, expected %b", s2_gnt, s2_expect));
    if (s1_gnt != s1_expect) fail_at($sformatf("S1 grants %b, expected %b", s1_gnt, s1_expect));

    // raise counts
    coh_refused = (coh_req && !coh_expect) ? coh_refused + 1 : 0;
    for (int p = 0; p < NumPipes; p++) begin
      if (s2_expect[p] || (!s2_req[p] && !replay_asked[p])) replay_refused[p] = 0;
      else if (s2_req[p]) replay_refused[p]++;
      s1_refused[p] = (s1_req[p] && !s1_expect[p]) ? s1_refused[p] + 1 : 0;
    end

    // waits against their bounds
    if (coh_req && !coh_expect) begin
      coh_run++;
      coh_wait = (st_on != '0) ? 0 : coh_wait + 1;
    end else begin
      coh_run  = 0;
      coh_wait = 0;
    end
    if (coh_expect) coh_granted++;
    if (coh_run > coh_run_max) coh_run_max = coh_run;
    if (coh_wait > coh_wait_max) coh_wait_max = coh_wait;
    if (coh_wait > CohWaitMax) fail_at($sformatf("line port refused %0d times", coh_wait));
    if (coh_run > CohRaise + StRunMax)
      fail_at($sformatf("line port refused %0d cycles in a row", coh_run));
    for (int p = 0; p < NumPipes; p++) begin
      if (s2_expect[p]) replay_granted[p]++;
      if (s2_expect[p] || (!s2_req[p] && !replay_asked[p])) replay_wait[p] = 0;
      else if (s2_req[p]) replay_wait[p] = st_on[s2_bank[p]] ? 0 : replay_wait[p] + 1;
      if (s1_req[p] && !s1_expect[p]) s1_wait[p] = st_on[s1_bank[p]] ? 0 : s1_wait[p] + 1;
      else s1_wait[p] = 0;
      if (replay_wait[p] > replay_wait_max) replay_wait_max = replay_wait[p];
      if (s1_wait[p] > s1_wait_max) s1_wait_max = s1_wait[p];
      if (replay_wait[p] > ReplayWaitMax)
        fail_at($sformatf("pipe %0d replay refused %0d times", p, replay_wait[p]));
      replay_asked[p] = s2_req[p];
      if (s1_wait[p] > S1WaitMax)
        fail_at($sformatf("pipe %0d S1 read refused %0d times", p, s1_wait[p]));
    end

    s1_granted += $countones(s1_gnt);

    // requests that lost to the store port
    for (int p = 0; p < NumPipes; p++) begin
      if (s1_req[p] && st_on[s1_bank[p]]) store_refused_loads++;
      if (s2_req[p] && st_on[s2_bank[p]]) store_refused_loads++;
    end
    if (coh_req && st_on != '0) store_refused_loads++;

    for (int b = 0; b < NumBanks; b++) begin
      port_run[b] = (bank_gnt && bank_sel[b]) ? port_run[b] + 1 : 0;
      if (port_run[b] > run_max) run_max = port_run[b];
      if (port_run[b] > StRunMax)
        fail_at($sformatf("store port holds bank %0d for %0d cycles in a row", b, port_run[b]));
    end
  endfunction

  task automatic monitor_reset();
    if (!st_stop) fail_at("st_stop_o low in reset");
    if (op_valid) fail_at("op_valid_o high in reset");
    if (bank_req) fail_at("bank_req_o high in reset");
    if (lock_valid != '0) fail_at("lock_valid_o high in reset");
    if (err_lost || err_misaligned) fail_at("error pulse in reset");
    if (!empty) fail_at("empty_o low in reset");
    for (int p = 0; p < NumPipes; p++) if (fwd_mask[p] != '0) fail_at("forwarding in reset");
    model.reset(cyc);
    res_queue.delete();
    wake_list.delete();
    inst_list.delete();
    inst_due = -1;
    exp_mis.delete();
    exp_lost.delete();
    op_waiting = 0;
    used_prev = 0;
    waiting_prev = 0;
    full_prev = 0;
    full_high_prev = 0;
    grant_cycles.delete();
    foreach (port_run[b]) port_run[b] = 0;
    reset_ranks();
    hold_prev = hold;
    last_res_due = 0;
    pend_res = 0;
    pend_wake = '0;
    pend_wake_err = '0;
    bank_rdata <= '0;
  endtask

  // a store that merges into an entry whose error wake arrives in the same cycle
  function automatic bit merges_into_drop(gl_st_req_t req);
    st_seg seg = model.youngest(req.wpa[PaW-1:OffW]);
    return seg != null && seg.open() && seg.entry >= 0 && pend_wake_err[seg.entry];
  endfunction

  function automatic void take_pending(longint n);
    if (pend_res && pend_install) model.install_grant(pend_cycle, int'(pend_entry), pend_way);
    else if (pend_res) model.result(pend_cycle, int'(pend_entry), pend_kind, pend_way);
    for (int e = 0; e < NumSt; e++) begin
      if (pend_wake_err[e]) begin
        automatic exp_lost_t item;
        item.line = model.wake_err(n, e);
        item.due  = n + PulseSlack;
        exp_lost.push_back(item);
      end else if (pend_wake[e]) begin
        model.wake(n, e);
      end
    end
    pend_res = 0;
    pend_wake = '0;
    pend_wake_err = '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_reset();
    end else begin
      automatic longint      n = cyc;
      automatic int unsigned low = model.occupied_low(n);
      automatic int unsigned high = model.occupied_high(n);
      automatic bit          st_take = st_valid && !st_stop;
      automatic bit          op_take = op_valid && !op_stop;

      // slots in use: the op register, ops in the state pipe or not yet
      // taken, granted entries and an install grant not yet taken
      begin
        automatic
        int unsigned
        used = op_valid + model.asked_count() + model.granted_count() + (pend_res && pend_install);
        if (inst_room != (used < NumStLocks))
          fail_at($sformatf("inst_room_o %0d with %0d lock slots in use", inst_room, used));
        if (op_valid && !op_waiting && waiting_prev != 0 && used_prev != 0)
          fail_at($sformatf("op loaded with an entry waiting and %0d slots in use", used_prev));
        used_prev = used;
      end

      // results and wakes of the cycle before
      take_pending(n);
      waiting_prev = model.waiting_count();

      // forwarding
      for (int p = 0; p < NumPipes; p++) model.forward(n, p, fwd_wpa[p], fwd_mask[p], fwd_data[p]);

      // store stop, full and urgent
      if (low >= NumSt && !st_stop)
        fail_at($sformatf("st_stop_o low with all %0d entries held", NumSt));
      if (hold && hold_prev && !st_stop) fail_at("st_stop_o low while hold_i is set");
      if (st_stop && !hold && !hold_prev && high < NumSt && full_high_prev < NumSt) begin
        fail_at($sformatf("st_stop_o high with at most %0d of %0d entries held", high, NumSt));
      end
      if (st_stop && low >= NumSt) stop_full_cycles++;

      // bank arbitration
      check_banks(n);

      // status
      if (model.pending != 0 && empty)
        fail_at($sformatf("empty_o high with %0d stores pending", model.pending));
      if (model.pending == 0 && model.last_resolve + EmptySlack < n && !empty)
        fail_at("empty_o low with every store performed");

      // locks
      model.locks(n, lock_valid, lock_line, lock_way);
      if (&lock_valid) both_locks_cycles++;

      // op channel persistence
      if (op_waiting && (!op_valid || op != op_prev))
        fail_at("op withdrawn or changed while stopped");

      // install grants, admitted like a pass at T0 while a slot is free
      // The state pipe admits the next one only after the T2 of the last.
      if (res_valid && res.install) begin
        automatic wake_item_t item = inst_list.pop_front();
        pend_res     = 1;
        pend_install = 1;
        pend_entry   = item.entry;
        pend_way     = res.way;
        pend_cycle   = n;
        inst_grants++;
        grants++;
        grant_cycles.push_back(n);
        inst_due = -1;
      end else if (inst_due < 0 && inst_list.size() != 0 && inst_list[0].due <= n && inst_room)
        inst_due = n + 2;

      // results from the state pipe
      if (res_valid && !res.install) begin
        automatic pipe_res_t item = res_queue.pop_front();
        pend_res     = 1;
        pend_install = 0;
        pend_entry   = item.entry;
        pend_kind    = item.kind;
        pend_way     = item.way;
        pend_cycle   = n;
        if (item.kind == StGrant) begin
          grants++;
          grant_cycles.push_back(n);
        end
        if (item.kind == StWait) begin
          automatic wake_item_t wake_item;
          wake_item.entry = item.entry;
          wake_item.due   = n + 1 + $urandom % wake_max;
          wake_item.err   = pct() < wake_err_pct;
          wake_item.line  = item.line;
          if (!wake_item.err && pct() < install_pct) inst_list.push_back(wake_item);
          else wake_list.push_back(wake_item);
        end
      end

      // op into the state pipe
      if (op_take) begin
        automatic pipe_res_t item;
        ops_taken++;
        if (&lock_valid) fail_at("op sent while both lock slots are in use");
        model.op(n, op.line, int'(op.entry));
        item.entry = op.entry;
        item.line  = op.line;
        item.kind  = pick_kind();
        item.way   = way_of.exists(op.line) ? way_of[op.line] : 0;
        item.due   = n + 2 + $urandom % (res_extra + 1);
        if (item.due <= last_res_due) item.due = last_res_due + 1;
        last_res_due = item.due;
        res_queue.push_back(item);
      end
      op_waiting = op_valid && op_stop;
      op_prev = op;

      // data array
      bank_rdata <= {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      if (bank_gnt) begin
        if (bank_write) begin
          automatic bit locked = 0;
          for (int s = 0; s < NumStLocks; s++) begin
            if (lock_valid[s] && {lock_line[s][SetW-1:0], lock_way[s]} == bank_row) locked = 1;
          end
          if (!locked) fail_at($sformatf("write of row %h lands without its lock", bank_row));
          if (grant_cycles.size() == 0) begin
            fail_at("store write with no grant outstanding");
          end else begin
            automatic longint waited = n - grant_cycles.pop_front();
            if (waited > land_max) land_max = int'(waited);
            if (waited > StLandMax)
              fail_at($sformatf(
                      "store write %0d cycles after its StGrant, bound %0d", waited, StLandMax));
          end
          model.bank(n, 1'b1, bank_row, bank_sel, bank_wdata, mem[bank_row]);
          for (int w = 0; w < NumBanks; w++) begin
            if (bank_sel[w]) mem[bank_row][w*WordW+:WordW] = bank_wdata[w];
          end
        end else begin
          automatic logic [NumBanks-1:0][WordW-1:0] read_data;
          model.bank(n, 1'b0, bank_row, bank_sel, bank_wdata, mem[bank_row]);
          for (int w = 0; w < NumBanks; w++)
          read_data[w] = bank_sel[w] ? mem[bank_row][w*WordW+:WordW] : rand_word();
          bank_rdata <= read_data;
        end
      end

      // wakes from the MSHRs
      for (int e = 0; e < NumSt; e++) begin
        if (!wake[e] && !wake_err[e]) continue;
        for (int i = 0; i < wake_list.size(); i++) begin
          if (wake_list[i].entry == e && wake_list[i].due <= n) begin
            wake_list.delete(i);
            break;
          end
        end
        if (wake_err[e]) pend_wake_err[e] = 1'b1;
        else pend_wake[e] = 1'b1;
      end

      if (verbose) begin
        if (st_take) $display("%0d store %h mask %h data %h", n, st.wpa, st.mask, st.data);
        if (op_take) $display("%0d op entry %0d line %h", n, op.entry, op.line);
        if (res_valid)
          $display(
              "%0d result %s entry %0d way %0d install %0d",
              n,
              res.kind.name(),
              res.entry,
              res.way,
              res.install
          );
        if (bank_gnt)
          $display(
              "%0d bank %s row %h sel %b", n, bank_write ? "write" : "read", bank_row, bank_sel
          );
        if (wake != '0 || wake_err != '0) $display("%0d wake %b error %b", n, wake, wake_err);
      end

      // core store
      if (st_take) begin
        stores_taken++;
        if (model.youngest(
                st.wpa[PaW-1:OffW]
            ) != null && model.youngest(
                st.wpa[PaW-1:OffW]
            ).granted_at == n - 1)
          grant_race_hits++;
        st_presented = 0;
        if (merges_into_drop(st)) drop_race_hits++;
        if (model.store(n, st)) begin
          automatic exp_mis_t item;
          item.wpa = st.wpa;
          item.due = n + PulseSlack;
          exp_mis.push_back(item);
        end
      end

      // error pulses, at the event's cycle at the earliest
      if (err_misaligned) begin
        mis_pulses++;
        if (exp_mis.size() == 0)
          fail_at($sformatf("err_misaligned_o for %h with no misaligned store", err_misaligned_wpa
                  ));
        else begin
          automatic exp_mis_t item = exp_mis.pop_front();
          if (item.wpa != err_misaligned_wpa)
            fail_at($sformatf("err_misaligned_wpa_o %h, expected %h", err_misaligned_wpa, item.wpa
                    ));
        end
      end
      if (exp_mis.size() != 0 && exp_mis[0].due < n) begin
        fail_at($sformatf("no err_misaligned_o for the store to %h", exp_mis[0].wpa));
        void'(exp_mis.pop_front());
      end
      if (err_lost) begin
        lost_pulses++;
        if (exp_lost.size() == 0)
          fail_at($sformatf("err_lost_o for %h with no entry dropped", err_lost_line));
        else begin
          automatic exp_lost_t item = exp_lost.pop_front();
          if (item.line != err_lost_line)
            fail_at($sformatf("err_lost_line_o %h, expected %h", err_lost_line, item.line));
        end
      end
      if (exp_lost.size() != 0 && exp_lost[0].due < n) begin
        fail_at($sformatf("no err_lost_o for line %h", exp_lost[0].line));
        void'(exp_lost.pop_front());
      end

      // no more grants than lock slots
      if (model.granted_count() > NumStLocks)
        fail_at($sformatf("%0d entries granted and not landed", model.granted_count()));

      while (model.errors.size() != 0) fail(model.errors.pop_front());
      model.prune(n);
      full_prev = low;
      full_high_prev = high;
      hold_prev = hold;

      // watchdogs
      if (model.pending != 0 && n - model.last_progress > 4000) begin
        fail_at($sformatf("no store landed for 4000 cycles, %0d pending", model.pending));
        finish_test();
      end
    end
    if (cyc > max_cycles) begin
      fail_at("cycle watchdog");
      finish_test();
    end
  end

  // ------------------------------------------------------------------------
  // CHECKS
  task automatic step(int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // stop new stores and let every entry land
  task automatic drain(int unsigned limit = 20000);
    int unsigned waited = 0;
    store_source = 0;
    op_hold = 0;
    hold_pct = 0;
    while ((model.pending != 0 || st_presented || st_queue.size() != 0 || exp_mis.size() != 0
            || exp_lost.size() != 0 || !empty) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail_at($sformatf("not drained: %0d stores pending", model.pending));
    step(4);
  endtask

  // every line of the pool holds its first contents with every performed store on top
  function automatic void check_array();
    foreach (pool[i]) begin
      automatic logic [RowW-1:0] row = {pool[i][SetW-1:0], WayW'(way_of[pool[i]])};
      automatic logic [LineBits-1:0] expect_data = model.image(pool[i], mem_first[row]);
      for (int w = 0; w < NumBanks; w++) begin
        if (mem[row][w*WordW+:WordW] != expect_data[w*WordW+:WordW]) begin
          fail($sformatf(
               "line %h word %0d holds %h, expected %h",
               pool[i],
               w,
               mem[row][w*WordW+:WordW],
               expect_data[w*WordW+:WordW]
               ));
        end
      end
    end
  endfunction

  task automatic finish_test();
    check_array();
    $display(
        "%s seed %0d: %0d cycles, %0d stores (%0d merged), %0d ops, %0d grants, %0d landed, %0d dropped",
        test_name, seed, cyc, stores_taken, model.merged_stores, ops_taken, grants,
        model.landed_segs, model.dropped_segs);
    $display("%s seed %0d: %0d misaligned and %0d lost pulses, %0d full, %0d both-lock cycles",
             test_name, seed, mis_pulses, lost_pulses, stop_full_cycles, both_locks_cycles);
    $display(
        "%s seed %0d: write at most %0d cycles after StGrant, %0d bank requests refused by stores, store port run at most %0d",
        test_name, seed, land_max, store_refused_loads, run_max);
    $display(
        "%s seed %0d: line port refused at most %0d cycles in a row, %0d without a store access, %0d grants",
        test_name, seed, coh_run_max, coh_wait_max, coh_granted);
    $display("%s seed %0d: replay refused at most %0d asks, S1 read at most %0d cycles", test_name,
             seed, replay_wait_max, s1_wait_max);
    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  endtask

  // ------------------------------------------------------------------------
  // TESTS
  `include "gl_st_buf_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    model = new(NumSt);
    errors = 0;
    cyc = 0;
    sent_grant_cycle = -10;
    sent_grant_line = '0;
    st_pct = 50;
    misaligned_pct = 0;
    op_stop_pct = 20;
    grant_weight = 6;
    wait_weight = 2;
    retry_weight = 2;
    res_extra = 3;
    wake_max = 40;
    wake_err_pct = 0;
    load_pct = 50;
    load_on_stores = 0;
    replay_flood = 0;
    coh_wait_max = 0;
    coh_run_max = 0;
    replay_wait_max = 0;
    s1_wait_max = 0;
    coh_granted = 0;
    replay_granted = '{default: 0};
    install_pct = 0;
    inst_due = -1;
    inst_grants = 0;
    bank_gnt_pct = 70;
    hold_pct = 0;
    word_span = 8;
    op_hold = 0;
    store_source = 0;
    race_pct = 0;
    land_max = 0;
    store_refused_loads = 0;
    s1_granted = 0;
    run_max = 0;
    st_presented = 0;
    st_valid = 0;
    st = '0;
    hold = 0;
    res_valid = 0;
    res = '0;
    wake = '0;
    wake_err = '0;
    op_stop = 0;
    s1_req = '0;
    s1_bank = '0;
    s1_row = '0;
    s2_req = '0;
    s2_bank = '0;
    s2_row = '0;
    coh_req = 0;
    coh_row = '0;
    bank_rdata = '0;
    fwd_wpa = '0;
    // SRAM contents are never reset
    foreach (mem[i]) begin
      mem[i] = rand_line_data();
      mem_first[i] = mem[i];
    end
    make_pool(6, 3);

    // a falling edge, so the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_test(test_name);
    drain();
    finish_test();
  end

endmodule
