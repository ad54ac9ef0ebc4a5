  // BOUNDS UNDER TEST
  int unsigned store_lock_bound;  // T1 grant to write grant, cycles
  int unsigned amo_lock_bound;
  int unsigned snoop_path;  // arrival to SnpResp of a snoop that meets nothing
  int unsigned window_snoop_bound;  // answer of a snoop behind a hold window and its SC
  int unsigned progress_requests;  // ReadUnique or Upgrade per store or atomic
  int unsigned owed_bound;  // owed data, from the later of its T2 and DAT out opening
  int unsigned hammer_limit;  // cycles the bank stays saturated while an op has not finished

  // BANK HAMMER
  // Both pipes send hits to one bank in every cycle, from warm lines other than the line under
  // test, so a bank access ranked below the load pipes would never be granted while this runs.
  bit                 hammer_on;
  bit                 hammer_running;  // every pipe has offered a load since the hammer started
  int unsigned        hammer_bank;
  logic [LineW-1:0]   hammer_lines      [$];
  longint unsigned    hammer_next;
  longint unsigned    hammer_cycles;
  longint unsigned    hammer_offer_cycles;  // cycles in which every pipe offered a load
  longint unsigned    hammer_transfers;

  always @(negedge clk) begin
    if (hammer_on) begin
      while (u_core.script_lines.size() < 4 * NumPipes) begin
        u_core.script_lines.push_back(hammer_lines[hammer_next%hammer_lines.size()]);
        u_core.script_offsets.push_back(int'(hammer_bank) * 8);
        u_core.script_sizes.push_back(SizeD);
        u_core.script_ports.push_back(int'(hammer_next % 64'(NumPipes)));
        hammer_next++;
      end
      u_core.num_loads = u_core.in_queue + u_core.script_lines.size();
    end
  end

  // The pipes may stop the loads, for a bank conflict or a locked access, so the hammer counts
  // the cycles in which every pipe offered one.
  always @(posedge clk) begin
    if (rst_n && hammer_on) begin
      int unsigned taken;
      taken = 0;
      for (int p = 0; p < NumPipes; p++) if (ld_req_valid[p] && !ld_req_stop[p]) taken++;
      if (ld_req_valid == '1) hammer_running = 1'b1;
      if (hammer_running) begin
        hammer_cycles++;
        hammer_transfers += 64'(taken);
        if (ld_req_valid == '1) hammer_offer_cycles++;
      end
    end
  end

  task automatic hammer_warm(int unsigned count);
    int latency;
    for (int i = 0; i < int'(count); i++) begin
      hammer_lines.push_back(directed_line((i * 13 + 5) % NumSets, 2000 + i));
      core_load(hammer_lines[i], i % NumPipes, latency);
    end
    wait_until_quiet("after warming the hammer lines");
  endtask

  task automatic hammer_start(int unsigned bank);
    hammer_bank    = bank;
    hammer_running = 1'b0;
    hammer_on      = 1'b1;
    repeat (8) @(posedge clk);
  endtask

  task automatic hammer_stop();
    longint unsigned start = cycle;
    hammer_on = 1'b0;
    while (!(u_core.script_lines.size() == 0 && u_core.in_queue >= u_core.num_loads &&
             u_core.done())) begin
      @(posedge clk);
      if (cycle > start + 5000) begin
        tb_error({"the hammer loads never drained:", u_home.busy_reason()});
        give_up();
      end
    end
  endtask

  function automatic void hammer_report();
    real offered = hammer_cycles == 0 ? 0.0 : real'(hammer_offer_cycles) / real'(hammer_cycles);
    $display(
        "[tb] bank hammer: %0d cycles, every pipe offered a load in %0.3f of them, %0d loads taken",
        hammer_cycles, offered, hammer_transfers);
    if (hammer_cycles == 0) tb_error("the bank hammer never ran");
    else if (offered < 0.9)
      tb_error($sformatf("every pipe offered a load in only %0.3f of the hammer's cycles", offered));
  endfunction

  // FABRIC MONITOR
  // ReadUniques and Upgrades of the cache by line, and the first cycle of DAT out credit after
  // the home stops starving it.
  longint unsigned unique_requests[logic [LineW-1:0]][$];
  bit              dat_reopen_armed;
  longint unsigned dat_reopened;

  always @(posedge clk) begin
    if (rst_n && link_req && link_ack) begin
      if (req_valid && req_flit.op inside {ReqReadUnique, ReqUpgrade})
        unique_requests[req_flit.line].push_back(cycle);
      if (dat_reopen_armed && dat_out_credit) begin
        dat_reopened = cycle;
        dat_reopen_armed = 1'b0;
      end
    end
  end

  // ReadUniques and Upgrades for the line sent from cycle `from` through cycle `to`
  function automatic int unsigned unique_requests_between(logic [LineW-1:0] line,
                                                          longint unsigned from,
                                                          longint unsigned to);
    int unsigned count = 0;
    if (!unique_requests.exists(line)) return 0;
    foreach (unique_requests[line][i])
    if (unique_requests[line][i] >= from && unique_requests[line][i] <= to) count++;
    return count;
  endfunction

  // SNOOP RECORD
  longint unsigned snoops_checked;
  longint unsigned worst_snoop;

  task automatic snoop_log_start();
    u_home.snoop_log.delete();
    u_home.snoop_log_on = 1'b1;
  endtask

  // every snoop answered since the log started must meet the bound
  function automatic longint unsigned snoop_log_check(string what);
    longint unsigned worst = 0;
    foreach (u_home.snoop_log[i]) begin
      longint unsigned latency = u_home.snoop_log[i].answer_cycle - u_home.snoop_log[i].sent;
      snoops_checked++;
      if (latency > worst) worst = latency;
      if (latency > 64'(snoop_bound))
        tb_error($sformatf(
                 "%s: snoop op %0d to line %h arrived at cycle %0d and was answered at cycle %0d, %0d cycles, bound %0d",
                 what, int'(u_home.snoop_log[i].op), u_home.snoop_log[i].line,
                 u_home.snoop_log[i].sent, u_home.snoop_log[i].answer_cycle, latency, snoop_bound));
    end
    if (worst > worst_snoop) worst_snoop = worst;
    return worst;
  endfunction

  // arrival and SnpResp cycles of the first snoop of the line in the log, 0 if none
  function automatic bit snoop_of(logic [LineW-1:0] line, output longint unsigned arrival,
                                  output longint unsigned answer);
    arrival = 0;
    answer  = 0;
    foreach (u_home.snoop_log[i]) begin
      if (u_home.snoop_log[i].line == line) begin
        arrival = u_home.snoop_log[i].sent;
        answer  = u_home.snoop_log[i].answer_cycle;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Waits until every snoop sent has been answered. After 2000 cycles it reports the snoops
  // still open and returns, so that the links can be opened and the test can go on.
  task automatic wait_snoop_answers(string when);
    longint unsigned start = cycle;
    forever begin
      bit open = u_home.snp_q.size() != 0;
      foreach (u_home.dut_snoop[id]) if (!u_home.dut_snoop[id].answered) open = 1'b1;
      if (!open) break;
      @(posedge clk);
      if (cycle > start + 2000) begin
        tb_error({"snoops not answered 2000 cycles ", when, ":", u_home.busy_reason()});
        break;
      end
    end
  endtask

  task automatic starve_links(bit on);
    if (!on && u_home.starve) dat_reopen_armed = 1'b1;
    u_home.starve  = on;
    starve_notices = on;
  endtask

  // TIMED OPERATIONS
  // With one store in flight, the store has been performed by the cycle in which sb_empty_o
  // rises, which may be some cycles after its write.
  function automatic bit store_performed(longint unsigned sent);
    return cycle > sent && sb_empty && u_store.offer == null && u_store.script.size() == 0;
  endfunction

  task automatic wait_store_performed(longint unsigned sent, output longint unsigned performed);
    while (!store_performed(sent)) begin
      @(posedge clk);
      if (cycle > sent + 20000) begin
        tb_error($sformatf(
                 "store sent at cycle %0d never performed;%s", sent, u_home.busy_reason()));
        give_up();
      end
    end
    performed = cycle;
  endtask

  task automatic wait_amo_sent(gl_tb_amo_item item);
    longint unsigned start = cycle;
    while (item.sent == 0) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error({"atomic never accepted:", u_home.busy_reason()});
        give_up();
      end
    end
  endtask

  task automatic wait_amo_done(gl_tb_amo_item item);
    longint unsigned start = cycle;
    while (!item.done) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error($sformatf("atomic op %0d to %h never answered;%s", int'(item.req.op), item.req.pa,
                           u_home.busy_reason()));
        give_up();
      end
    end
  endtask

  // The op has finished, the hammer has run for its limit, or a snoop of the line has been
  // answered, after which no lock of the op can be open.
  function automatic bit op_over(bit is_store, longint unsigned sent, gl_tb_amo_item item,
                                 longint unsigned hammer_from, logic [LineW-1:0] line);
    longint unsigned arrival;
    longint unsigned answer;
    if (cycle > hammer_from + 64'(hammer_limit)) return 1'b1;
    if (snoop_of(line, arrival, answer)) return 1'b1;
    if (is_store) return store_performed(sent);
    return item.done;
  endfunction

  // LOCKS AGAINST A SATURATED BANK
  // A line in M takes a store with a partial mask, an AMO, an LR, or an SC after an LR, to a word
  // in bank b while both pipes hit bank b in every cycle. A peer's read snoops the line a few
  // cycles after the op transferred, with REQ and DAT out starved and notices stopped. A snoop
  // that meets nothing is answered snoop_path cycles after it arrives, so the rest of its
  // answer is the part of the lock it waited for, which may not exceed the lock bound. Behind
  // an LR the snoop also waits for the hold window and the SC's lock.
  string kind_names[4] = '{"store", "AMO", "LR", "SC"};

  task automatic test_lock_bank_saturation(int unsigned rounds);
    longint unsigned longest_wait[4];
    longint unsigned longest_answer[4];
    longint unsigned longest_op[4];
    int unsigned met[4];
    gl_tb_amo_item item;
    hammer_warm(4);
    set_lr_hold(LrHoldMax);
    u_amo.quiet_min = 1;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int kind = 0; kind < 4; kind++) begin
        int unsigned bank = (r * 3 + kind) % 8;
        logic [LineW-1:0] line = directed_line((r * 4 + kind) % NumSets, 2100 + r * 8 + kind);
        logic [LineW-1:0] other = directed_line((r * 4 + kind + 32) % NumSets, 2104 + r * 8 + kind);
        bit dword = (r % 2 == 0);
        int unsigned lane = dword ? 0 : 4 * ((r / 2) % 2);
        logic [PaW-1:0] pa = word_pa(line, bank * 8 + lane);
        int unsigned delay = (kind == 0) ? 2 + (r * 3) % 9 : (kind == 1) ? 2 + (r * 5) % 8 :
            (kind == 2) ? 1 + (r * 3) % 7 : (r * 3) % 6;
        tl_kind_e peer_kind = (r % 2 == 0) ? TlReadUnique : TlReadShared;
        longint unsigned sent = 0;
        longint unsigned done_cycle = 0;
        longint unsigned hammer_from;
        longint unsigned answer;
        longint unsigned arrival;
        longint unsigned bound;
        bit over;
        bit met_lock;
        string note;

        // line in M, the bank saturated and the links starved
        store_now(line, 3'(bank ^ 1), 8'hff);
        if (kind == 0 && r % 2 == 1) store_now(other, 3'(bank), 8'hff);
        wait_until_quiet("after a store to take the line in M");
        starve_links(1'b1);
        snoop_log_start();
        hammer_start(bank);
        hammer_from = cycle;

        // an SC has its LR first, under the same hammer
        if (kind == 3) begin
          item = u_amo.push(AmoLr, dword, pa, '0);
          while (!op_over(1'b0, 0, item, hammer_from, line)) @(posedge clk);
          if (!item.done) begin
            tb_error($sformatf("round %0d: LR to %h not answered after %0d cycles of the hammer",
                               r, pa, hammer_limit));
            hammer_stop();
            wait_amo_done(item);
            hammer_start(bank);
          end
          hammer_from = cycle;
        end

        // the op, then the peer's read; in odd rounds a store to another line in M goes just
        // before the store under test, so the two locks follow each other
        if (kind == 0) begin
          longint unsigned target = u_store.transferred + ((r % 2 == 1) ? 2 : 1);
          if (r % 2 == 1) u_store.push(other, 3'(bank), 8'h03);
          u_store.push(line, 3'(bank), (r % 2 == 0) ? 8'h0f : 8'h30);
          while (u_store.transferred < target) begin
            @(posedge clk);
            if (cycle > hammer_from + 5000) begin
              tb_error("stores under the bank hammer never transferred");
              give_up();
            end
          end
          sent = u_store.last_transfer_cycle;
        end else begin
          gl_amo_op_e op = (kind == 1) ? gl_amo_op_e'(int'(AmoSwap) + r % 9) :
              (kind == 2) ? AmoLr : AmoSc;
          item = u_amo.push(op, dword, pa, (op == AmoLr) ? 64'd0 : fresh_word(pa));
          wait_amo_sent(item);
          sent = item.sent;
        end
        while (cycle < sent + 64'(delay)) @(posedge clk);
        peer_asks(peer_kind, line);
        while (!op_over(kind == 0, sent, item, hammer_from, line)) @(posedge clk);
        over = cycle > hammer_from + 64'(hammer_limit);
        hammer_stop();

        // the snoop is answered with the links still starved, then they open
        wait_snoop_answers("under the bank hammer");
        starve_links(1'b0);
        if (kind == 0) begin
          wait_store_performed(sent, done_cycle);
        end else begin
          wait_amo_done(item);
          done_cycle = item.answered;
        end
        wait_peer_done(line);
        wait_until_quiet("after a lock under the bank hammer");
        u_home.snoop_log_on = 1'b0;
        void'(snoop_log_check($sformatf("round %0d %s", r, kind_names[kind])));
        if (!snoop_of(line, arrival, answer)) begin
          tb_error($sformatf("round %0d: no snoop of line %h was answered", r, line));
          continue;
        end

        // A snoop that went ahead of the op took its line, so the op sent a ReadUnique or an
        // Upgrade again once REQ opened, and the snoop's answer says nothing of the lock.
        met_lock = arrival <= done_cycle && unique_requests_between(line, sent, done_cycle) == 0;
        bound = (kind < 2) ? 64'(((kind == 0) ? store_lock_bound : amo_lock_bound) + snoop_path) :
            64'(window_snoop_bound);
        if (over) note = " (the hammer stopped at its limit)";
        else note = "";
        if (met_lock) begin
          longint unsigned waited = answer - arrival;
          if (waited > snoop_path) met[kind]++;
          if (waited > longest_answer[kind]) longest_answer[kind] = waited;
          if (waited > snoop_path && waited - snoop_path > longest_wait[kind])
            longest_wait[kind] = waited - snoop_path;
          if (done_cycle - sent > longest_op[kind]) longest_op[kind] = done_cycle - sent;
          if (waited > bound)
            tb_error($sformatf(
                     "round %0d: snoop of line %h behind a %s to bank %0d arrived at cycle %0d, %0d cycles after the %s, and was answered at cycle %0d, %0d cycles, bound %0d%s",
                     r, line, kind_names[kind], bank, arrival, arrival - sent, kind_names[kind],
                     answer, waited, bound, note));
        end
        if (met_lock) note = "the snoop met the lock";
        else if (arrival > done_cycle) note = "the snoop came after the op";
        else note = "the snoop went first";
        $display(
            "[tb] round %0d %s bank %0d: %s %0d cycles after it, answered in %0d cycles (bound %0d), op ended at the ports %0d cycles after its transfer, %s",
            r, kind_names[kind], bank, (peer_kind == TlReadUnique) ? "SnpUnique" : "SnpShared",
            arrival - sent, answer - arrival, bound, done_cycle - sent, note);
      end
    end
    u_amo.quiet_min = 3;
    hammer_report();
    for (int kind = 0; kind < 2; kind++)
      $display(
          "[tb] %s lock with its bank saturated: longest wait of a snoop for it %0d cycles (answer %0d), bound %0d",
          kind_names[kind], longest_wait[kind], longest_answer[kind],
          (kind == 0) ? store_lock_bound : amo_lock_bound);
    for (int kind = 2; kind < 4; kind++)
      $display(
          "[tb] %s hold window with its bank saturated: longest answer of a snoop behind it %0d cycles, bound %0d",
          kind_names[kind], longest_answer[kind], window_snoop_bound);
    for (int kind = 0; kind < 4; kind++)
      $display(
          "[tb] %s with its bank saturated: longest from transfer to its end at the ports %0d cycles",
          kind_names[kind], longest_op[kind]);
    $display("[tb] snoop answer with its bank saturated: longest %0d cycles, bound %0d",
             worst_snoop, snoop_bound);
    for (int kind = 0; kind < 4; kind++)
      expect_at_least($sformatf("%s rounds whose snoop waited for the lock", kind_names[kind]),
                      met[kind], 1);
    expect_at_least("snoops checked against the bound", snoops_checked, rounds * 4);
  endtask

  // FORWARD PROGRESS UNDER CONTENTION
  // Peers ask for the line with ReadUnique every few cycles while the core stores to it and runs
  // AMOs and LR/SC pairs on it, one at a time. Between the transfer of each store, LR, SC or AMO
  // and its end at the ports, the cache may send at most progress_requests ReadUniques or
  // Upgrades for the line.
  int unsigned      contend_gap;
  bit               contention_on;
  logic [LineW-1:0] contend_line;
  int unsigned      requests_seen[4];  // ops by the ReadUniques and Upgrades they took: 0, 1, 2, more

  // a peer asks for the line every few cycles, whenever one holds nothing of it
  initial begin
    forever begin
      wait (contention_on);
      while (contention_on) begin
        void'(u_home.peer_request(TlReadUnique, contend_line));
        repeat (1 + u_home.rng.below(contend_gap)) @(posedge clk);
      end
    end
  end

  // Checks one store or atomic. The end at the ports comes after its write, and no other
  // operation of this core on the line runs in between.
  function automatic void check_progress(string what, logic [LineW-1:0] line,
                                         longint unsigned sent, longint unsigned ended);
    int unsigned requests = unique_requests_between(line, sent, ended);
    requests_seen[(requests > 3) ? 3 : requests]++;
    if (requests > progress_requests)
      tb_error($sformatf(
               "%s to line %h sent at cycle %0d ended at cycle %0d after %0d ReadUniques or Upgrades for the line, bound %0d",
               what, line, sent, ended, requests, progress_requests));
  endfunction

  task automatic test_progress_contend(int unsigned rounds);
    logic [LineW-1:0] line = directed_line(21, 2500);
    longint unsigned longest[4];
    longint unsigned count[4];
    longint unsigned sc_passed = 0;
    gl_tb_amo_item item;
    set_lr_hold(LrHoldMax);
    u_amo.quiet_min = 1;
    for (int p = 0; p < int'(u_home.num_peers); p++) begin
      u_home.peers[p].pool.delete();
      u_home.peers[p].pool.push_back(line);
      u_home.peers[p].active_pct = 30;
      u_home.peers[p].load_pct   = 10;
      u_home.peers[p].store_pct  = 60;
    end
    peer_traffic  = 1'b1;
    contend_line  = line;
    contention_on = 1'b1;
    snoop_log_start();
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned kind = r % 4;
      int unsigned word = (r * 5) % 8;
      bit dword = (r / 4) % 2 == 0;
      logic [PaW-1:0] pa = word_pa(line, word * 8 + (dword ? 0 : 4 * ((r / 8) % 2)));
      longint unsigned sent;
      longint unsigned ended;
      repeat (u_home.rng.below(8)) @(posedge clk);
      if (kind < 2) begin
        core_store(line, 3'(word), (kind == 0) ? 8'hff : 8'h0c, sent);
        wait_store_performed(sent, ended);
        if (kind == 0) check_progress("full store", line, sent, ended);
        else check_progress("partial store", line, sent, ended);
      end else if (kind == 2) begin
        item = u_amo.push(gl_amo_op_e'(int'(AmoSwap) + r % 9), dword, pa, fresh_word(pa));
        wait_amo_sent(item);
        sent = item.sent;
        wait_amo_done(item);
        ended = item.answered;
        check_progress("AMO", line, sent, ended);
      end else begin
        item = u_amo.push(AmoLr, dword, pa, '0);
        wait_amo_sent(item);
        wait_amo_done(item);
        check_progress("LR", line, item.sent, item.answered);
        if (item.answered - item.sent > longest[3]) longest[3] = item.answered - item.sent;
        item = u_amo.push(AmoSc, dword, pa, fresh_word(pa));
        wait_amo_sent(item);
        sent = item.sent;
        wait_amo_done(item);
        ended = item.answered;
        check_progress("SC", line, sent, ended);
        if (item.rsp.status == LdOk && item.rsp.data == 64'd0) sc_passed++;
      end
      count[kind]++;
      if (ended - sent > longest[kind]) longest[kind] = ended - sent;
    end
    contention_on = 1'b0;
    for (int p = 0; p < int'(u_home.num_peers); p++) u_home.peers[p].active_pct = 0;
    peer_traffic = 1'b0;
    wait_until_quiet("after the contention");
    u_home.snoop_log_on = 1'b0;
    void'(snoop_log_check("contention"));
    u_amo.quiet_min = 3;
    $display(
        "[tb] under contention, ops by ReadUniques and Upgrades sent for them: %0d with none, %0d with one, %0d with two, %0d with more; bound %0d",
        requests_seen[0], requests_seen[1], requests_seen[2], requests_seen[3], progress_requests);
    $display(
        "[tb] under contention, longest from transfer to end: full store %0d, partial store %0d, AMO %0d, LR or SC %0d cycles; %0d of %0d SCs succeeded; longest snoop answer %0d cycles",
        longest[0], longest[1], longest[2], longest[3], sc_passed, count[3], worst_snoop);
    expect_at_least("snoops of the cache under contention", u_home.snoop_log.size(), rounds);
    expect_at_least("ops that needed a ReadUnique or Upgrade", requests_seen[1] + requests_seen[2] +
                    requests_seen[3], rounds / 4);
  endtask

  // OWED SNOOP DATA
  // Lines in M are taken by peers' reads while missing snoops keep SNP in busy on their sets, so
  // the owed read-outs compete with new snoops. Even rounds keep DAT out open and read 96 dirty
  // lines with ReadUnique, one a cycle, faster than DAT out can send their data. Odd rounds
  // starve DAT out while the snoops of 8 dirty lines arrive, and then open it. The SnpResp
  // leaves two cycles after the T2 cycle that left the data owed, and the owed data must leave
  // DAT out within owed_bound cycles of the later of that T2 cycle and DAT out opening.
  task automatic test_owed_data_bound(int unsigned rounds);
    longint unsigned longest[2];
    longint unsigned owed_snoops = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      longint unsigned round_longest = 0;
      longint unsigned round_owed = 0;
      bit starved = r % 2 == 1;
      int unsigned set = (r * 13 + 4) % NumSets;
      int unsigned count = starved ? 8 : 96;
      int unsigned ghosts = 1 + r % 3;
      logic [LineW-1:0] lines[$];
      longint unsigned opened = 0;
      for (int i = 0; i < int'(count); i++) begin
        lines.push_back(directed_line((set + i / 8) % NumSets, 2600 + r * 128 + i));
        store_now(lines[i], 3'(i), 8'hff);
      end
      wait_until_quiet("after stores to take the lines in M");
      snoop_log_start();
      u_home.ghost_set = int'(set);
      u_home.ghost_period = ghosts;
      if (starved) starve_links(1'b1);

      // one read a cycle, held back only while the home has many snoops open, so that its
      // snoop ids last
      foreach (lines[i]) begin
        while (u_home.dut_snoop.size() >= 32) @(posedge clk);
        peer_asks((starved && i % 3 == 2) ? TlReadShared : TlReadUnique, lines[i]);
        repeat (starved ? i % 2 : 1) @(posedge clk);
      end

      // the missing snoops pause while the last answers are awaited, and go on with DAT out open
      if (starved) begin
        repeat (150) @(posedge clk);
        u_home.ghost_period = 0;
        wait_snoop_answers("with DAT out starved");
        u_home.ghost_period = ghosts;
        starve_links(1'b0);
        while (dat_reopen_armed) @(posedge clk);
        opened = dat_reopened;
      end
      foreach (lines[i]) wait_peer_done(lines[i]);
      u_home.ghost_period = 0;
      wait_until_quiet("after the owed data flood");
      u_home.snoop_log_on = 1'b0;
      void'(snoop_log_check($sformatf("owed data round %0d", r)));
      foreach (u_home.snoop_log[i]) begin
        longint unsigned from;
        longint unsigned waited;
        if (u_home.snoop_log[i].ghost || u_home.snoop_log[i].data_cycle == 0) continue;
        from = u_home.snoop_log[i].answer_cycle - 2;
        if (opened > from) from = opened;
        waited = u_home.snoop_log[i].data_cycle > from ? u_home.snoop_log[i].data_cycle - from : 0;
        owed_snoops++;
        round_owed++;
        if (waited > round_longest) round_longest = waited;
        if (waited > longest[starved]) longest[starved] = waited;
        if (waited > 64'(owed_bound))
          tb_error($sformatf(
                   "owed data round %0d: snoop of line %h answered at cycle %0d, DAT out open from cycle %0d, last data beat at cycle %0d, %0d cycles, bound %0d",
                   r, u_home.snoop_log[i].line, u_home.snoop_log[i].answer_cycle, opened,
                   u_home.snoop_log[i].data_cycle, waited, owed_bound));
      end
      if (starved)
        $display(
            "[tb] owed data round %0d, DAT out starved and open from cycle %0d: %0d snoops, %0d with data, longest data wait %0d cycles, bound %0d",
            r, opened, u_home.snoop_log.size(), round_owed, round_longest, owed_bound);
      else
        $display(
            "[tb] owed data round %0d, DAT out open: %0d snoops, %0d with data, longest data wait %0d cycles, bound %0d",
            r, u_home.snoop_log.size(), round_owed, round_longest, owed_bound);
    end
    $display(
        "[tb] owed snoop data, longest wait: %0d cycles with DAT out open, %0d cycles once DAT out opened, bound %0d",
        longest[0], longest[1], owed_bound);
    $display("[tb] longest snoop answer %0d cycles, bound %0d", worst_snoop, snoop_bound);
    expect_at_least("snoops answered with data", owed_snoops, rounds * 6);
  endtask

  // CHAINED LR WINDOWS
  // LRs with the full hold window follow each other on one line, and then rotate over a few
  // lines every few cycles, while peers' reads snoop those lines. Every snoop must still be
  // answered within the snoop bound. The last pass runs with REQ and DAT out starved.
  bit               chain_on;
  logic [LineW-1:0] chain_lines[$];

  // peers read the chain's lines, one every few cycles
  initial begin
    forever begin
      int unsigned i;
      i = 0;
      wait (chain_on);
      while (chain_on) begin
        void'(u_home.peer_request((u_home.rng.chance(50)) ? TlReadUnique : TlReadShared,
                                  chain_lines[i%chain_lines.size()]));
        i++;
        repeat (2 + u_home.rng.below(6)) @(posedge clk);
      end
    end
  end

  task automatic lr_chain(int unsigned count, int unsigned gap);
    chain_on = 1'b1;
    for (int n = 0; n < int'(count); n++) begin
      logic [LineW-1:0] line = chain_lines[n%chain_lines.size()];
      gl_tb_amo_item item;
      item = u_amo.push(AmoLr, n % 2 == 0, word_pa(line, 8 * (n % 8)), '0);
      wait_amo_done(item);
      if (gap != 0) repeat (u_home.rng.below(gap + 1)) @(posedge clk);
    end
    chain_on = 1'b0;
  endtask

  // Each LR hits a line in M, and the home snoops the line as soon as the LR is answered, so
  // the snoop waits on the window while the next LR asks for its own. No LR needs REQ.
  task automatic lr_chain_starved(logic [LineW-1:0] lines[$]);
    foreach (lines[i]) begin
      gl_tb_amo_item item;
      item = u_amo.push(AmoLr, i % 2 == 1, word_pa(lines[i], 8 * (i % 8)), '0);
      wait_amo_done(item);
      snoop_cache(lines[i], (i % 2 == 0) ? SnpUnique : SnpShared);
    end
  endtask

  task automatic test_lr_chain_snoops(int unsigned rounds);
    longint unsigned lrs_before = u_amo.per_op[AmoLr];
    set_lr_hold(LrHoldMax);
    u_amo.quiet_min = 1;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] one[$];
      logic [LineW-1:0] few[$];
      logic [LineW-1:0] held[$];
      one.push_back(directed_line((r * 5 + 3) % NumSets, 2800 + r * 16));
      for (int i = 0; i < 4; i++)
        few.push_back(directed_line((r * 5 + 4 + i) % NumSets, 2801 + r * 16 + i));
      for (int i = 0; i < 8; i++)
        held.push_back(directed_line((r * 5 + 9 + i) % NumSets, 2806 + r * 16 + i));
      store_now(one[0], 3'd0, 8'hff);
      wait_until_quiet("before a chain of LRs");
      snoop_log_start();

      // back to back on one line
      chain_lines = one;
      lr_chain(24, 0);
      wait_peers_idle("after LRs on one line");

      // every few cycles across four lines
      chain_lines = few;
      lr_chain(24, 4);
      wait_peers_idle("after LRs across lines");

      // lines in M with REQ and DAT out starved, snooped by the home
      foreach (held[i]) store_now(held[i], 3'(i), 8'hff);
      wait_until_quiet("after stores to take lines in M");
      starve_links(1'b1);
      lr_chain_starved(held);
      wait_snoop_answers("with the links starved");
      starve_links(1'b0);
      wait_until_quiet("after chained LR windows");
      u_home.snoop_log_on = 1'b0;
      $display("[tb] chained LR windows round %0d: %0d snoops, longest answer %0d cycles, bound %0d",
               r, u_home.snoop_log.size(), snoop_log_check($sformatf("chained LR round %0d", r)),
               snoop_bound);
    end
    u_amo.quiet_min = 3;
    expect_at_least("LRs answered", u_amo.per_op[AmoLr] - lrs_before, rounds * 56);
    expect_at_least("snoops checked against the bound", snoops_checked, rounds * 16);
  endtask

  // DISPATCH
  bit progress_go;
  bit progress_done;

  `define GL_PROGRESS_DIRECTED(name, body) \
  initial begin \
    wait (progress_go); \
    if (test == name) begin \
      body; \
      progress_done = 1'b1; \
    end \
  end

  `GL_PROGRESS_DIRECTED("lock_bank_saturation", test_lock_bank_saturation(rounds))
  `GL_PROGRESS_DIRECTED("progress_contend", test_progress_contend(rounds))
  `GL_PROGRESS_DIRECTED("owed_data_bound", test_owed_data_bound(rounds))
  `GL_PROGRESS_DIRECTED("lr_chain_snoops", test_lr_chain_snoops(rounds))

  function automatic bit progress_test(string name);
    return name inside {"lock_bank_saturation", "progress_contend", "owed_data_bound",
                        "lr_chain_snoops"};
  endfunction

  // A bound that the test needs and the command line does not give fails the test.
  function automatic void require_bound(string name, int unsigned value);
    if (value == 0) tb_error($sformatf("test %s needs +%s", test, name));
  endfunction

  task automatic run_directed_progress();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("store_lock_bound=%d", store_lock_bound)) store_lock_bound = 0;
    if (!$value$plusargs("amo_lock_bound=%d", amo_lock_bound)) amo_lock_bound = 0;
    if (!$value$plusargs("snoop_path=%d", snoop_path)) snoop_path = 0;
    if (!$value$plusargs("window_snoop_bound=%d", window_snoop_bound)) window_snoop_bound = 0;
    if (!$value$plusargs("progress_requests=%d", progress_requests)) progress_requests = 0;
    if (!$value$plusargs("owed_bound=%d", owed_bound)) owed_bound = 0;
    if (!$value$plusargs("hammer_limit=%d", hammer_limit)) hammer_limit = 1000;
    if (!$value$plusargs("contend_gap=%d", contend_gap)) contend_gap = 6;
    require_bound("snoop_bound", snoop_bound);
    if (test == "lock_bank_saturation") begin
      require_bound("store_lock_bound", store_lock_bound);
      require_bound("amo_lock_bound", amo_lock_bound);
      require_bound("snoop_path", snoop_path);
      require_bound("window_snoop_bound", window_snoop_bound);
    end
    if (test == "progress_contend") require_bound("progress_requests", progress_requests);
    if (test == "owed_data_bound") require_bound("owed_bound", owed_bound);
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    progress_go = 1'b1;
    start = cycle;
    while (!progress_done) begin
      @(posedge clk);
      if (cycle > start + 1000000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_atomics_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
