  bit bounds_go;  // a test of this file runs
  bit bounds_done;

  // FABRIC WATCH
  // Reads and upgrades of the cache by txn, each with its CompData beats or Comp and its CompAck,
  // all taken from the ports. CompAcks of one txn leave in order, so a CompAck belongs to the
  // oldest answer on its txn that has none yet. A CompData is in once its last beat has left the
  // DAT in receive buffer, which the credit returned for that entry shows. Beats wait there while
  // every fill buffer line is taken, and the CompAck bound counts from then.
  class gl_tb_fab_read;
    gl_req_op_e       op;
    logic [LineW-1:0] line;
    longint unsigned  sent;
    bit               strict;  // a ReadShared of loads only, whose CompAck is never held
    bit               comp;
    bit               error;
    int unsigned      beats;
    longint unsigned  done;  // cycle of the last beat or of the Comp, 0 before
    int unsigned      last_beat;  // number of the last beat among those since the link came up
    longint unsigned  taken;  // cycle the last beat left the receive buffer, 0 before
    longint unsigned  acked;
    bit               late;  // reported
  endclass

  localparam int unsigned CompAckBound = 8;  // cycles from the last beat

  bit               ack_watch;  // CompAcks of ReadShared fills are held to CompAckBound
  gl_tb_fab_read    fab_reads          [int][$];
  longint unsigned  held_ack_cycle     [int];  // last CompAck on the txn that could be held
  longint unsigned  last_ack_cycle     [int];
  longint unsigned  edge_cycle;  // cycle of the last rising edge, for steps taken at falling edges
  longint unsigned  acks_checked;
  longint unsigned  acks_late;
  int unsigned      worst_ack;
  int               line_read_txn      [logic [LineW-1:0]];
  longint unsigned  line_read_cycle    [logic [LineW-1:0]];
  gl_req_op_e       line_read_op       [logic [LineW-1:0]];
  longint unsigned  line_fill_done     [logic [LineW-1:0]];
  longint unsigned  line_acked         [logic [LineW-1:0]];
  longint unsigned  error_last_beat    [logic [LineW-1:0]];  // of the line's latest error fill
  int unsigned      set_leaves         [int];  // Evicts and WriteBacks of the cache per set
  int unsigned      line_writebacks    [logic [LineW-1:0]];
  int unsigned      dat_in_beats;  // since the link came up
  int unsigned      dat_in_credits;

  function automatic gl_tb_fab_read fab_unanswered(int txn);
    if (!fab_reads.exists(txn)) return null;
    foreach (fab_reads[txn][i]) if (fab_reads[txn][i].done == 0) return fab_reads[txn][i];
    return null;
  endfunction

  function automatic void fab_watch_step();
    // requests
    if (req_valid) begin
      if (req_flit.op inside {ReqReadShared, ReqReadUnique, ReqUpgrade}) begin
        gl_tb_fab_read read = new;
        read.op = gl_req_op_e'(req_flit.op);
        read.line = req_flit.line;
        read.sent = cycle;
        read.strict = ack_watch && req_flit.op == ReqReadShared;
        fab_reads[int'(req_flit.txn)].push_back(read);
        line_read_txn[req_flit.line] = int'(req_flit.txn);
        line_read_cycle[req_flit.line] = cycle;
        line_read_op[req_flit.line] = gl_req_op_e'(req_flit.op);
      end
      if (req_flit.op inside {ReqEvict, ReqWriteBack}) begin
        int set = int'(req_flit.line[SetW-1:0]);
        if (!set_leaves.exists(set)) set_leaves[set] = 0;
        set_leaves[set]++;
      end
      if (req_flit.op == ReqWriteBack) begin
        if (!line_writebacks.exists(req_flit.line)) line_writebacks[req_flit.line] = 0;
        line_writebacks[req_flit.line]++;
      end
    end

    // answers
    if (dat_in_credit) dat_in_credits++;
    if (dat_in_valid) begin
      gl_tb_fab_read read = fab_unanswered(int'(dat_in_flit.txn));
      dat_in_beats++;
      if (read != null) begin
        read.beats++;
        read.error = read.error || dat_in_flit.error;
        if (read.beats == NumBeats) begin
          read.done = cycle;
          read.last_beat = dat_in_beats;
          line_fill_done[read.line] = cycle;
          if (read.error) error_last_beat[read.line] = cycle;
        end
      end
    end
    if (rsp_in_valid && rsp_in_flit.op == RspComp) begin
      gl_tb_fab_read read = fab_unanswered(int'(rsp_in_flit.txn));
      if (read != null && read.beats == 0) begin
        read.comp = 1'b1;
        read.done = cycle;
        read.taken = cycle;
        line_fill_done[read.line] = cycle;
      end
    end

    // CompAcks
    if (rsp_out_valid && rsp_out_flit.op == RspCompAck) begin
      int txn = int'(rsp_out_flit.id);
      if (!fab_reads.exists(txn) || fab_reads[txn].size() == 0 || fab_reads[txn][0].done == 0) begin
        tb_error($sformatf("CompAck on txn %0d, which has no answered read", txn));
      end else begin
        gl_tb_fab_read read = fab_reads[txn].pop_front();
        read.acked = cycle;
        line_acked[read.line] = cycle;
        last_ack_cycle[txn] = cycle;
        if (read.strict) begin
          acks_checked++;
          if (read.taken != 0 && int'(cycle - read.taken) > worst_ack)
            worst_ack = int'(cycle - read.taken);
        end else begin
          held_ack_cycle[txn] = cycle;
        end
        if (fab_reads[txn].size() == 0) fab_reads.delete(txn);
      end
    end

    // A CompAck that is not held for its install leaves within the bound once its beats are in
    // and every earlier CompAck of its txn has left.
    foreach (fab_reads[txn]) begin
      gl_tb_fab_read read = fab_reads[txn][0];
      longint unsigned from;
      foreach (fab_reads[txn][i])
      if (fab_reads[txn][i].done != 0 && fab_reads[txn][i].taken == 0 &&
          dat_in_credits >= Cfg.DatInDepth + fab_reads[txn][i].last_beat)
        fab_reads[txn][i].taken = cycle;
      if (!read.strict || read.taken == 0 || read.late) continue;
      from = read.taken;
      if (held_ack_cycle.exists(txn) && held_ack_cycle[txn] > from) from = held_ack_cycle[txn];
      if (cycle > from + CompAckBound) begin
        read.late = 1'b1;
        acks_late++;
        tb_error($sformatf(
                 "no CompAck for the CompData of line %h on txn %0d by cycle %0d: its last beat came in cycle %0d and left the receive buffer in cycle %0d, and the txn's previous CompAck left in cycle %0d (bound %0d cycles)",
                 read.line, txn, cycle, read.done, read.taken,
                 last_ack_cycle.exists(txn) ? last_ack_cycle[txn] : 0, CompAckBound));
      end
    end
  endfunction

  // STORE AND ATOMIC WATCH
  // A store is pending from its transfer until sb_empty_o is high in a later cycle. The atomic
  // driver holds stores back while an atomic is open, so a store pending at an atomic's response
  // transferred before the atomic.
  bit              amo_watch;
  longint unsigned store_pending;  // transfer of the oldest store not shown performed, 0 for none
  longint unsigned store_last;
  logic [LineW-1:0] store_pending_line;
  bit              amo_offer_seen;  // the offered atomic was counted
  bit              amo_offer_pending;  // the offered atomic met a pending store
  longint unsigned amo_offered_pending;
  longint unsigned amo_sent_pending;
  longint unsigned amo_early;

  function automatic void amo_watch_step();
    if (store_pending != 0 && sb_empty && cycle > store_last) store_pending = 0;
    if (st_valid && !st_stop && st_mask_aligned(st.mask)) begin
      if (store_pending == 0) begin
        store_pending = cycle;
        store_pending_line = st.wpa[PaW-1:OffW];
      end
      store_last = cycle;
    end
    if (amo_req_valid && !amo_offer_seen) begin
      amo_offer_seen = 1'b1;
      amo_offer_pending = store_pending != 0;
      if (amo_offer_pending) amo_offered_pending++;
    end
    if (amo_req_valid && !amo_req_stop) begin
      if (store_pending != 0) amo_sent_pending++;
      amo_offer_seen = 1'b0;
    end
    if (amo_rsp_valid && !amo_rsp_stop && store_pending != 0) begin
      amo_early++;
      tb_error($sformatf(
               "atomic id %0d answered status %0d in cycle %0d while the store to line %h that transferred in cycle %0d is not performed (sb_empty_o low)",
               amo_rsp.id, int'(amo_rsp.status), cycle, store_pending_line, store_pending));
    end
  endfunction

  // LOAD WATCH
  // The request cycle of every load id, and ERROR answers of loads to a line with an error fill.
  longint unsigned ld_sent_cycle[int];

  function automatic void ld_watch_step();
    for (int p = 0; p < NumPipes; p++) begin
      if (ld_req_valid[p] && !ld_req_stop[p]) ld_sent_cycle[int'(ld_req[p].id)] = cycle;
      if (ld_rsp_valid[p] && !ld_rsp_stop[p]) begin
        int id = int'(ld_rsp[p].id);
        logic [LineW-1:0] line = u_core.lq[id].line;
        if (ld_rsp[p].status == LdError && ld_sent_cycle.exists(id) &&
            error_last_beat.exists(line) &&
            ld_sent_cycle[id] >= error_last_beat[line] + FillErrorBound)
          tb_error($sformatf(
                   "load id %0d to line %h answered ERROR in cycle %0d, but its request transferred in cycle %0d, %0d cycles after the last beat of the line's error fill (bound %0d)",
                   id, line, cycle, ld_sent_cycle[id], ld_sent_cycle[id] - error_last_beat[line],
                   FillErrorBound));
      end
    end
  endfunction

  always @(posedge clk) begin
    edge_cycle = cycle;
    if (!rst_n || !(link_req && link_ack)) begin
      fab_reads.delete();
      held_ack_cycle.delete();
      dat_in_beats = 0;
      dat_in_credits = 0;
      store_pending = 0;
    end else begin
      fab_watch_step();
      if (amo_watch) amo_watch_step();
      if (bounds_go) ld_watch_step();
    end
  end

  // STEPS
  // a load queued behind the directed loads already waiting
  function automatic void load_start(logic [LineW-1:0] line);
    ensure_line(line);
    u_core.script_lines.push_back(line);
    u_core.script_ports.push_back(0);
    u_core.num_loads = u_core.in_queue + u_core.script_lines.size();
  endfunction

  function automatic bit timed_out(longint unsigned start, int unsigned limit, string what);
    if (cycle <= start + 64'(limit)) return 1'b0;
    tb_error($sformatf("%s after %0d cycles;%s", what, limit, u_home.busy_reason()));
    return 1'b1;
  endfunction

  task automatic wait_read_sent(logic [LineW-1:0] line, longint unsigned after, output int txn);
    longint unsigned start = cycle;
    while (!(line_read_cycle.exists(line) && line_read_cycle[line] >= after)) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("no read of line %h on REQ", line))) give_up();
    end
    txn = line_read_txn[line];
  endtask

  // the last CompData beat, or the Comp, of the line's read
  task automatic wait_fill_done(logic [LineW-1:0] line, longint unsigned after);
    longint unsigned start = cycle;
    while (!(line_fill_done.exists(line) && line_fill_done[line] >= after)) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("no answer to the read of line %h", line))) give_up();
    end
  endtask

  // returns 0 when no CompAck came within the limit
  task automatic wait_fill_acked(logic [LineW-1:0] line, longint unsigned after, int unsigned limit,
                                 output bit acked);
    longint unsigned start = cycle;
    acked = 1'b1;
    while (!(line_acked.exists(line) && line_acked[line] >= after)) begin
      @(posedge clk);
      if (cycle > start + 64'(limit)) begin
        acked = 1'b0;
        return;
      end
    end
  endtask

  task automatic wait_store_transferred(longint unsigned count_before);
    longint unsigned start = cycle;
    while (u_store.transferred == count_before) begin
      @(posedge clk);
      if (timed_out(start, 2000, "a store never transferred")) give_up();
    end
  endtask

  // Loads answered, stores performed and REQ, DAT in and RSP out quiet for a while. Unlike
  // wait_until_quiet this holds while the home keeps answers back.
  task automatic wait_settled(string when);
    longint unsigned start = cycle;
    int unsigned quiet = 0;
    while (quiet < 24) begin
      @(posedge clk);
      quiet = (u_core.done() && u_store.done() && sb_empty && !req_valid && !dat_in_valid &&
               !rsp_out_valid) ? quiet + 1 : 0;
      if (timed_out(start, 5000, {"cache never settled ", when})) give_up();
    end
  endtask

  // A peer reads the line, and the snoop of the cache is answered. Gives the SnpResp's entry in
  // the home's snoop log.
  task automatic snoop_by_peer(logic [LineW-1:0] line, output int entry);
    int from = u_home.snoop_log.size();
    longint unsigned start = cycle;
    u_home.snoop_log_on = 1'b1;
    peer_asks(TlReadShared, line);
    entry = -1;
    while (entry < 0) begin
      @(posedge clk);
      for (int i = from; i < u_home.snoop_log.size() && entry < 0; i++)
        if (u_home.snoop_log[i].line == line) entry = i;
      if (timed_out(start, 2000, $sformatf("the snoop of line %h was not answered", line)))
        give_up();
    end
  endtask

  // answered with the data flag, and none of its SnpData has arrived
  function automatic bit snoop_owes(int entry);
    return u_home.snoop_log[entry].answer_data && u_home.snoop_log[entry].beat_mask == '0;
  endfunction

  // Snoops every line the directory lists for the cache, a few at a time, so that the data of
  // every store reaches the home and the home's final sweep stays within its snoop ids.
  task automatic take_lines_back(string when);
    longint unsigned start = cycle;
    while (u_home.lines_held() != 0 || !u_home.idle()) begin
      if (u_home.idle()) begin
        int unsigned sent = 0;
        foreach (u_home.dir[line]) begin
          if (sent < 32 && u_home.dir[line].state[0] != MoesiI) begin
            void'(u_home.direct_snoop(line, SnpUnique));
            sent++;
          end
        end
      end
      @(posedge clk);
      if (timed_out(start, 20000, {"the cache never gave its lines back ", when})) give_up();
    end
  endtask

  // With DAT in idle every entry has left the receive buffer, so the credits returned are its
  // depth and one per beat. Otherwise the CompAck bound would start from the wrong beat.
  function automatic void check_dat_in_count(string when);
    directed_checks++;
    if (dat_in_credits != Cfg.DatInDepth + dat_in_beats)
      tb_error($sformatf("%s: %0d DAT in credits returned for %0d beats and a depth of %0d", when,
                         dat_in_credits, dat_in_beats, Cfg.DatInDepth));
  endfunction

  function automatic int unsigned leaves_of(int unsigned set);
    return set_leaves.exists(int'(set)) ? set_leaves[int'(set)] : 0;
  endfunction

  // BLOCKED SETS
  // Every way of the set dirty and the victim buffer full, with the WbGos held at the home. Each
  // load evicts a dirty way into the victim buffer, and a store then makes its new line M
  // without a request, since the fill granted E.
  task automatic block_set_dirty(int unsigned set, int unsigned index);
    longint unsigned start;
    logic [LineW-1:0] fresh[$];
    int latency;
    for (int w = 0; w < int'(Cfg.NumWays); w++)
      store_now(directed_line(set, index + w), 3'(w), 8'hff);
    wait_until_quiet("after stores to fill a set");
    u_home.hold_wb = 1'b1;
    for (int v = 0; v < int'(Cfg.NumVictBuf); v++) begin
      fresh.push_back(directed_line(set, index + Cfg.NumWays + v));
      core_load(fresh[v], 0, latency);
    end
    start = cycle;
    while (u_home.wb_held.size() < Cfg.NumVictBuf) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("victim buffer of set %0d never full", set))) give_up();
    end
    foreach (fresh[v]) store_now(fresh[v], 3'(v), 8'hff);
    wait_settled("after dirtying a set");
    foreach (fresh[v])
    if (line_read_cycle[fresh[v]] > start)
      tb_error($sformatf("a store to line %h in E sent a request", fresh[v]));
  endtask

  task automatic release_dirty();
    u_home.hold_wb = 1'b0;
  endtask

  // Ways in upgrade wait with their Comps held, and ways that owe snoop data while the home
  // returns no DAT out credit. Dirty lines of the next sets are snooped first, one at a time,
  // until the data of two more than the snoop data buffer lines waits. This spends the DAT out
  // credits the cache holds and fills the buffer lines and whatever lies between them and the
  // link, whose depth the ports do not show.
  localparam int unsigned FillerLines = 10;

  task automatic block_set_pinned(int unsigned set, int unsigned index, int unsigned owing_ways,
                                  output logic [LineW-1:0] pinned[$]);
    logic [LineW-1:0] owing[$];
    logic [LineW-1:0] fillers[$];
    int entries[$];
    int unsigned owed;
    longint unsigned start;
    pinned.delete();
    for (int i = 0; i < int'(FillerLines); i++) begin
      fillers.push_back(directed_line((set + 1 + i) % NumSets, index + 40 + i));
      store_now(fillers[i], 3'(i), 8'hff);
    end
    for (int w = 0; w < int'(owing_ways); w++) begin
      owing.push_back(directed_line(set, index + w));
      store_now(owing[w], 3'(w), 8'hff);
    end
    wait_until_quiet("after stores to lines that will owe data");
    for (int w = owing_ways; w < int'(Cfg.NumWays); w++) begin
      pinned.push_back(directed_line(set, index + w));
      share_line(pinned[$]);
    end

    // snoop data held
    u_home.hold_dat_out = 1'b1;
    repeat (8) @(posedge clk);
    owed = 0;
    foreach (fillers[i]) begin
      int entry;
      if (owed >= Cfg.NumSnpDataBuf + 2) break;
      snoop_by_peer(fillers[i], entry);
      entries.push_back(entry);
      repeat (16) @(posedge clk);
      owed = 0;
      foreach (entries[k]) if (snoop_owes(entries[k])) owed++;
    end
    $display("[tb] set %0d: %0d dirty snoops of other sets, %0d of them owe their data", set,
             entries.size(), owed);
    if (owed < Cfg.NumSnpDataBuf + 2) begin
      tb_error($sformatf("only %0d of %0d dirty snoops left their data owed", owed, entries.size()));
      give_up();
    end
    foreach (owing[w]) begin
      int entry;
      snoop_by_peer(owing[w], entry);
      repeat (4) @(posedge clk);
      directed_checks++;
      if (!snoop_owes(entry))
        tb_error($sformatf("the SnpShared of line %h did not leave its data owed", owing[w]));
    end

    // upgrades with their Comps held
    u_home.hold_comp = 1'b1;
    foreach (pinned[w]) store_now(pinned[w], 3'(w), 8'hff);
    start = cycle;
    while (u_home.comp_held.size() < pinned.size()) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("only %0d of %0d Upgrades granted in set %0d",
                                           u_home.comp_held.size(), pinned.size(), set)))
        give_up();
    end
    repeat (16) @(posedge clk);
  endtask

  task automatic release_pinned();
    u_home.hold_comp = 1'b0;
    u_home.hold_dat_out = 1'b0;
  endtask

  // COMPACK AFTER A BLOCKED INSTALL
  // A load misses on X in a blocked set, and its CompAck leaves while its install waits. A load
  // to another set then reuses X's txn, and its CompAck must leave within the bound, with or
  // without the error flag on its CompData.
  task automatic test_ack_reuse(int unsigned rounds, bit pinned_set);
    int unsigned reached = 0;
    ack_watch = 1'b1;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned set = (r * 11 + 5) % NumSets;
      int unsigned other = (set + 32) % NumSets;
      int unsigned index = 6000 + r * 256;
      bit with_error = r % 2 == 1;
      logic [LineW-1:0] x = directed_line(set, index + 200);
      logic [LineW-1:0] pinned[$];
      longint unsigned start;
      int unsigned leaves;
      int x_txn;
      int a_txn;
      bit acked;
      bit reused = 1'b0;
      if (pinned_set) block_set_pinned(set, index, 4, pinned);
      else block_set_dirty(set, index);
      leaves = leaves_of(set);

      start = cycle;
      load_start(x);
      wait_read_sent(x, start, x_txn);
      wait_fill_done(x, start);
      wait_fill_acked(x, start, 200, acked);
      if (!acked) tb_error($sformatf("round %0d: no CompAck for line %h", r, x));

      // loads to the other set until one takes X's txn
      for (int k = 0; k <= int'(Cfg.NumMshr) && !reused; k++) begin
        logic [LineW-1:0] a = directed_line(other, index + 100 + k);
        start = cycle;
        u_home.error_next_read = with_error;
        load_start(a);
        wait_read_sent(a, start, a_txn);
        wait_fill_done(a, start);
        wait_fill_acked(a, start, 200, acked);
        reused = a_txn == x_txn;
        $display("[tb] round %0d: line %h read on txn %0d (X on txn %0d), error %0d, CompAck %s",
                 r, a, a_txn, x_txn, with_error,
                 acked ? $sformatf("%0d cycles after the last beat", line_acked[a] - line_fill_done[a]) :
                 "not sent");
        if (reused && leaves_of(set) == leaves) reached++;
        else if (reused)
          tb_error($sformatf("round %0d: set %0d let a line go while it should be blocked", r, set));
      end
      u_home.error_next_read = 1'b0;
      if (!reused) tb_error($sformatf("round %0d: no load reused txn %0d of line %h", r, x_txn, x));

      if (pinned_set) release_pinned();
      else release_dirty();
      wait_until_quiet("after releasing the blocked set");
      if (leaves_of(set) == leaves)
        tb_error($sformatf("round %0d: the install of line %h evicted nothing", r, x));
      check_dat_in_count($sformatf("round %0d", r));
      take_lines_back("after a round");
    end
    ack_watch = 1'b0;
    $display("[tb] CompAcks of load fills checked: %0d, late %0d, longest %0d cycles after the last beat was taken",
             acks_checked, acks_late, worst_ack);
    expect_at_least("rounds in which a load reused the txn of a fill held by its blocked set",
                    reached, rounds);
  endtask

  // COMPACKS, INSTALLS AND WRITEBACKS IN A LOOP
  // Lines H held in S, each in a set of its own, whose other ways hold clean lines. Set S is
  // blocked by upgrades and owed data, and the fills of X lines wait there after their CompAcks.
  // Stores to the H lines then send Upgrades on the txns of the X lines. The home answers them
  // together once all four are in, so that each holds an MSHR of its own. Loads push each H out of its set, and the home parks its WriteBack until its
  // CompAck. Once the home answers what it held for set S, the X installs need victim buffer
  // entries. The cache must then drain.
  localparam int unsigned LoopLines = 4;
  localparam int unsigned LoopOwing = 5;  // leaves one MSHR beside the Upgrades and X fills
  localparam int unsigned DrainBound = 3000;

  task automatic test_ack_install_loop();
    int unsigned set = 21;
    int unsigned index = 7000;
    logic [LineW-1:0] held[$];
    logic [LineW-1:0] xs[$];
    logic [LineW-1:0] pinned[$];
    gl_rsp_in_flit_t parked[$];
    int x_txns[$];
    int h_txns[$];
    int unsigned fresh = 0;
    int unsigned reused = 0;
    int unsigned leaves;
    int unsigned pushed = 0;
    int latency;
    longint unsigned start;
    gl_tb_amo_item item;
    ack_watch = 1'b1;

    // H lines in S beside clean lines
    for (int h = 0; h < int'(LoopLines); h++) begin
      int unsigned hset = set + 19 + h * 5;
      held.push_back(directed_line(hset, index + 300 + h * 64));
      share_line(held[h]);
      for (int w = 1; w < int'(Cfg.NumWays); w++)
        core_load(directed_line(hset, index + 300 + h * 64 + w), 0, latency);
    end
    wait_until_quiet("after filling the sets of the held lines");

    // set S blocked, X fills waiting
    block_set_pinned(set, index, LoopOwing, pinned);
    leaves = leaves_of(set);
    foreach (u_home.comp_held[i]) parked.push_back(u_home.comp_held[i]);
    u_home.comp_held.delete();
    u_home.hold_comp = 1'b0;
    start = cycle;
    for (int i = 0; i < int'(LoopLines); i++) begin
      xs.push_back(directed_line(set, index + 200 + i));
      load_start(xs[i]);
    end
    foreach (xs[i]) begin
      int txn;
      bit acked;
      wait_read_sent(xs[i], start, txn);
      x_txns.push_back(txn);
      wait_fill_done(xs[i], start);
      wait_fill_acked(xs[i], start, 200, acked);
      if (!acked) tb_error($sformatf("no CompAck for line %h", xs[i]));
    end

    // Upgrades of the H lines
    start = cycle;
    u_home.hold_comp = 1'b1;
    foreach (held[h]) store_now(held[h], 3'(h), 8'hff);
    foreach (held[h]) begin
      int txn;
      wait_read_sent(held[h], start, txn);
      h_txns.push_back(txn);
      if (line_read_op[held[h]] != ReqUpgrade)
        tb_error($sformatf("store to line %h in S sent op %0d, not an Upgrade", held[h],
                           int'(line_read_op[held[h]])));
    end
    while (u_home.comp_held.size() < LoopLines) begin
      @(posedge clk);
      if (timed_out(start, 2000, "the Upgrades of the held lines were not all granted")) give_up();
    end
    u_home.hold_comp = 1'b0;
    foreach (held[h]) wait_fill_done(held[h], start);
    foreach (x_txns[i]) begin
      bit found = 1'b0;
      foreach (h_txns[h]) if (h_txns[h] == x_txns[i]) found = 1'b1;
      if (found) reused++;
    end
    $display("[tb] X lines on txns %p, Upgrades of the held lines on txns %p", x_txns, h_txns);
    expect_at_least("txns of waiting X fills that an Upgrade of a held line took", reused,
                    LoopLines);
    repeat (32) @(posedge clk);

    // each H line pushed out of its set
    foreach (held[h]) begin
      logic [SetW-1:0] hset = held[h][SetW-1:0];
      int unsigned tries = 0;
      while (!line_writebacks.exists(held[h]) && tries < 2 * Cfg.NumWays) begin
        core_load(directed_line(hset, index + 600 + fresh), 0, latency);
        fresh++;
        tries++;
        repeat (8) @(posedge clk);
      end
      if (line_writebacks.exists(held[h])) pushed++;
      else tb_error($sformatf("line %h was never written back", held[h]));
    end
    expect_at_least("held lines written back while the X fills waited", pushed, LoopLines);
    directed_checks++;
    if (leaves_of(set) != leaves)
      tb_error($sformatf("set %0d let a line go while the X fills should wait", set));

    // the home answers what it held for set S, then the core asks for more
    foreach (parked[i]) u_home.rsp_q.push_back(parked[i]);
    u_home.hold_dat_out = 1'b0;
    start = cycle;
    for (int i = 0; i < 4; i++) load_start(directed_line(set + 39 + i, index + 900 + i));
    u_store.push(directed_line(set + 38, index + 950), 3'd1, 8'hff);
    maint_started++;
    item = u_amo.push(AmoCboFlush, 1'b1, word_pa(directed_line(set + 19, index + 301), 0), '0);
    while (!(u_core.in_queue >= u_core.num_loads && u_core.done() && u_store.done() && sb_empty &&
             item.done && u_home.idle())) begin
      @(posedge clk);
      if (cycle > start + DrainBound) begin
        tb_error($sformatf(
                 "the cache did not drain within %0d cycles of the release: loads %0s, store %0s, CBO %0s;%s",
                 DrainBound, u_core.done() ? "answered" : "in flight",
                 sb_empty ? "performed" : "not performed", item.done ? "answered" : "open",
                 u_home.busy_reason()));
        give_up();
      end
    end
    $display("[tb] drained %0d cycles after the release", cycle - start);
    directed_checks++;
    wait_until_quiet("after the loop of waits");
    check_dat_in_count("after the loop of waits");
    take_lines_back("after the loop of waits");
    ack_watch = 1'b0;
    $display("[tb] CompAcks of load fills checked: %0d, late %0d, longest %0d cycles after the last beat was taken",
             acks_checked, acks_late, worst_ack);
  endtask

  // ATOMICS BEHIND A STORE WAITING FOR ITS LINE
  // A store misses and the home holds its data. An SC without a reservation, a misaligned AMO or
  // an atomic with op 14 or 15, none of which changes memory, must still wait until the store has
  // been performed.
  task automatic test_amo_waits_for_stores(int unsigned rounds);
    gl_tb_amo_item item;
    int unsigned reached = 0;
    amo_watch = 1'b1;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] resident = directed_line((r * 7 + 3) % NumSets, 8000 + r);
      logic [LineW-1:0] absent = directed_line((r * 7 + 30) % NumSets, 8100 + r);
      int unsigned kind = r % 4;
      longint unsigned start;
      longint unsigned offered;
      int txn;
      int latency;
      gl_status_e status = (kind == 0) ? LdOk : LdError;
      core_load(resident, 0, latency);
      wait_until_quiet("after loading the resident line");

      u_home.hold_dat = 1'b1;
      start = cycle;
      store_now(absent, 3'(r), 8'hff);
      wait_read_sent(absent, start, txn);
      offered = amo_offered_pending;
      case (kind)
        0: item = u_amo.push(AmoSc, 1'b1, word_pa(resident, 8 * (r % 8)),
                             fresh_word(word_pa(resident, 8 * (r % 8))));
        1: item = u_amo.push(AmoAdd, 1'b1, word_pa(resident, 8 * (r % 8) + 4), 64'd5);
        2: item = u_amo.push(gl_amo_op_e'(14), 1'b1, word_pa(resident, 0), 64'd0);
        default: item = u_amo.push(gl_amo_op_e'(15), 1'b0, word_pa(resident, 8), 64'd0);
      endcase
      while (item.offered == 0) begin
        @(posedge clk);
        if (timed_out(start, 2000, "the atomic was never offered")) give_up();
      end
      repeat (64) @(posedge clk);
      u_home.hold_dat = 1'b0;
      wait_amo_done(item);
      wait_until_quiet("after an atomic behind a store");
      if (amo_offered_pending > offered) reached++;
      directed_checks++;
      if (item.rsp.status != status)
        tb_error($sformatf("round %0d: atomic op %0d answered status %0d, expected %0d", r,
                           int'(item.req.op), int'(item.rsp.status), int'(status)));
      if (kind == 0 && item.rsp.data != 64'd1)
        tb_error($sformatf("round %0d: SC without a reservation answered %0d", r, item.rsp.data));
    end
    amo_watch = 1'b0;
    $display("[tb] atomics offered with a store pending: %0d, their requests taken then: %0d, answered early: %0d",
             amo_offered_pending, amo_sent_pending, amo_early);
    expect_at_least("atomics offered while an earlier store waited for its line", reached, rounds);
  endtask

  // STORES AND LOADS AFTER AN ERROR FILL
  // Every fill buffer line holds a fill waiting to install in a blocked set. A load misses on line
  // A, whose CompData has the error flag, and a store and a load to A transfer a chosen number of
  // cycles after its last beat. The WbGos follow 150 cycles after that beat. From FillErrorBound
  // cycles on, the store must be performed and the load must not get ERROR.
  int unsigned error_offsets[7] = '{2, 3, 8, 20, 32, 48, 80};

  task automatic test_store_after_error_fill();
    logic [RegW-1:0] value;
    int unsigned stores_checked = 0;
    int unsigned loads_checked = 0;
    int unsigned late_offsets = 0;
    foreach (error_offsets[e]) if (error_offsets[e] >= FillErrorBound) late_offsets++;
    foreach (error_offsets[e]) begin
      int unsigned offset = error_offsets[e];
      int unsigned set = (e * 9 + 4) % NumSets;
      int unsigned index = 9000 + e * 256;
      logic [LineW-1:0] line = directed_line((set + 32) % NumSets, index + 250);
      longint unsigned start;
      longint unsigned last_beat;
      longint unsigned stores_before;
      longint unsigned store_at;
      longint unsigned load_at;
      int load_id;
      int txn;
      int unsigned leaves;
      bit store_kept;
      reg_write(RegErrStatus, 64'hf);
      reg_write(RegErrAddr, 64'h8000_0000_0000_0000);

      // fills waiting in every fill buffer line
      block_set_dirty(set, index);
      leaves = leaves_of(set);
      start = cycle;
      for (int i = 0; i < int'(Cfg.NumFillBuf); i++) load_start(directed_line(set, index + 200 + i));
      for (int i = 0; i < int'(Cfg.NumFillBuf); i++)
        wait_fill_done(directed_line(set, index + 200 + i), start);
      repeat (16) @(posedge clk);

      // the error fill
      start = cycle;
      u_home.error_next_read = 1'b1;
      load_start(line);
      wait_read_sent(line, start, txn);
      while (!(error_last_beat.exists(line) && error_last_beat[line] >= start)) begin
        @(negedge clk);
        if (timed_out(start, 2000, $sformatf("no error fill for line %h", line))) give_up();
      end
      last_beat = error_last_beat[line];

      // a store and a load, each transferring offset cycles after the last beat
      while (edge_cycle < last_beat + offset - 2) @(negedge clk);
      stores_before = u_store.transferred;
      load_id = int'(u_core.next_slot());
      u_store.push(line, 3'd0, 8'hff);
      u_core.script_offsets.push_back(32);
      u_core.script_sizes.push_back(SizeD);
      load_start(line);
      wait_store_transferred(stores_before);
      store_at = u_store.last_transfer_cycle;

      // the load's first request, since RETRY sends it again later
      start = cycle;
      while (!(ld_sent_cycle.exists(load_id) && ld_sent_cycle[load_id] > last_beat)) begin
        @(posedge clk);
        if (timed_out(start, 200, $sformatf("the load to line %h was never sent", line))) give_up();
      end
      load_at = ld_sent_cycle[load_id];
      while (cycle < last_beat + 150) @(posedge clk);
      directed_checks++;
      if (leaves_of(set) != leaves)
        tb_error($sformatf("offset %0d: set %0d let a line go before the WbGos", offset, set));
      if (store_at != last_beat + offset)
        tb_error($sformatf("offset %0d: the store transferred %0d cycles after the last beat",
                           offset, store_at - last_beat));
      if (load_at != last_beat + offset)
        tb_error($sformatf("offset %0d: the load to line %h was sent %0d cycles after the last beat",
                           offset, line, load_at - last_beat));
      release_dirty();
      wait_until_quiet("after an error fill beside a blocked set");

      // the store is kept from the bound on
      reg_read(RegErrStatus, value);
      reg_checks++;
      store_kept = value[2] == 1'b0;
      $display("[tb] offset %0d: last error beat in cycle %0d, store %0d and load %0d cycles after it, ERR_STATUS %h, store %0s",
               offset, last_beat, store_at - last_beat, load_at - last_beat, value,
               store_kept ? "kept" : "dropped");
      if (value[1] != 1'b1) tb_error($sformatf("offset %0d: ERR_STATUS.FILL not set", offset));
      if (store_at >= last_beat + FillErrorBound) begin
        stores_checked++;
        if (!store_kept)
          tb_error($sformatf(
                   "offset %0d: the store to line %h that transferred in cycle %0d, %0d cycles after the last beat of its error fill in cycle %0d, was dropped (ERR_STATUS %h)",
                   offset, line, store_at, store_at - last_beat, last_beat, value));
      end
      if (load_at >= last_beat + FillErrorBound) loads_checked++;
      take_lines_back("after an error fill");
      reg_write(RegErrStatus, 64'hf);
      reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    end
    expect_at_least("stores sent FillErrorBound or more cycles after an error fill's last beat",
                    stores_checked, late_offsets);
    expect_at_least("loads sent FillErrorBound or more cycles after an error fill's last beat",
                    loads_checked, late_offsets);
  endtask

  // DISPATCH
  `define GL_BOUNDS_DIRECTED(name, body) \
  initial begin \
    wait (bounds_go); \
    if (test == name) begin \
      body; \
      bounds_done = 1'b1; \
    end \
  end

  `GL_BOUNDS_DIRECTED("ack_reuse_dirty_set", test_ack_reuse(rounds, 1'b0))
  `GL_BOUNDS_DIRECTED("ack_reuse_pinned_set", test_ack_reuse(rounds, 1'b1))
  `GL_BOUNDS_DIRECTED("ack_install_loop", test_ack_install_loop())
  `GL_BOUNDS_DIRECTED("amo_waits_for_stores", test_amo_waits_for_stores(rounds))
  `GL_BOUNDS_DIRECTED("store_after_error_fill", test_store_after_error_fill())

  function automatic bit bounds_test(string name);
    return name inside {"ack_reuse_dirty_set", "ack_reuse_pinned_set", "ack_install_loop",
                        "amo_waits_for_stores", "store_after_error_fill"};
  endfunction

  task automatic run_directed_bounds();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    bounds_go = 1'b1;
    start = cycle;
    while (!bounds_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_until_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
