  // ATOMIC STEPS
  int unsigned amo_checks;
  int unsigned sc_budget;

  function automatic logic [PaW-1:0] word_pa(logic [LineW-1:0] line, int unsigned byte_offset);
    return {line, OffW'(byte_offset)};
  endfunction

  // one atomic, from its offer to its response
  task automatic amo_run(gl_amo_op_e op, bit dword, logic [PaW-1:0] pa, logic [63:0] data,
                         output gl_tb_amo_item item);
    longint unsigned start = cycle;
    item = u_amo.push(op, dword, pa, data);
    while (!item.done) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error($sformatf("atomic op %0d to %h %s after 20000 cycles;%s", int'(op), pa,
                           item.sent == 0 ? "never accepted" : "never answered",
                           u_home.busy_reason()));
        give_up();
      end
    end
    amo_checks++;
  endtask

  task automatic amo_expect(gl_amo_op_e op, bit dword, logic [PaW-1:0] pa, logic [63:0] data,
                            gl_status_e status, string what, output gl_tb_amo_item item);
    amo_run(op, dword, pa, data, item);
    if (item.rsp.status != status)
      tb_error($sformatf("%s: atomic op %0d to %h answered status %0d, expected %0d", what,
                         int'(op), pa, int'(item.rsp.status), int'(status)));
  endtask

  task automatic sc_expect(bit dword, logic [PaW-1:0] pa, logic [63:0] data, bit success,
                           string what);
    gl_tb_amo_item item;
    amo_expect(AmoSc, dword, pa, data, LdOk, what, item);
    if (item.rsp.data != (success ? 64'd0 : 64'd1))
      tb_error($sformatf("%s: SC to %h answered %0d, expected %s", what, pa, item.rsp.data,
                         success ? "success (0)" : "failure (1)"));
  endtask

  // operand bytes unlike the line's latest value and its live stores, so every write shows
  function automatic logic [63:0] fresh_word(logic [PaW-1:0] pa);
    return gl_ref_fresh(64'(pa[PaW-1:OffW]), int'(pa[5:3]), u_home.rng.next());
  endfunction

  task automatic set_lr_hold(int unsigned hold);
    reg_write(RegControl, ControlReset & ~64'h1f00 | (64'(hold) << 8));
  endtask

  // brings the cache's copy of the line to the state named, with the help of a peer
  task automatic make_state(logic [LineW-1:0] line, gl_moesi_e state);
    int latency;
    case (state)
      MoesiM: store_now(line, 3'd7, 8'hff);
      MoesiE: core_load(line, 0, latency);
      MoesiS: share_line(line);
      MoesiO: begin
        store_now(line, 3'd6, 8'hff);
        wait_until_quiet("after a store to take the line in M");
        peer_asks(TlReadShared, line);
        wait_peer_done(line);
      end
      default: ;
    endcase
    wait_until_quiet("while setting a line's state");
    if (u_home.dut_state(line) != ((state == MoesiM) ? MoesiE : state) &&
        !(state == MoesiM && u_home.dut_state(line) == MoesiM))
      tb_error($sformatf("line %h held in %s by the directory, expected %s", line,
                         state_name(u_home.dut_state(line)), state_name(state)));
  endtask

  task automatic wait_notices_quiet();
    int quiet = 0;
    while (quiet < 64) begin
      @(posedge clk);
      quiet = evn_valid ? 0 : quiet + 1;
    end
  endtask

  task automatic wait_atomics_quiet(string when);
    longint unsigned start = cycle;
    while (!u_amo.done()) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error({"atomics never finished ", when});
        give_up();
      end
    end
    wait_until_quiet(when);
  endtask

  // AMO OPERATIONS
  // Every AMO op at both widths and both word lanes, on lines in every state, with old values
  // and operands of either sign, each checked by the reference model and read back by a load.
  task automatic test_amo_ops(int unsigned rounds);
    gl_tb_amo_item item;
    int latency;
    int unsigned index = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int op = int'(AmoSwap); op <= int'(AmoMaxu); op++) begin
        for (int shape = 0; shape < 3; shape++) begin
          bit dword = shape == 2;
          int unsigned lane = (shape == 1) ? 4 : 0;
          int unsigned word = (index * 3) % 8;
          logic [LineW-1:0] line = directed_line((index * 5) % NumSets, 300 + index);
          logic [PaW-1:0] pa = word_pa(line, word * 8 + lane);
          gl_moesi_e state = gl_moesi_e'(index % 5);
          logic [63:0] old_value = fresh_word(pa);
          logic [63:0] operand = fresh_word(pa);
          bit old_negative = (index / 5) % 2;
          bit operand_negative = (index / 10) % 2;
          index++;
          make_state(line, state);

          // the old value's sign comes from a swap before the op
          if (dword) begin
            old_value[63] = old_negative;
            operand[63]   = operand_negative;
          end else begin
            old_value[31] = old_negative;
            operand[31]   = operand_negative;
          end
          amo_expect(AmoSwap, dword, pa, old_value, LdOk, "swap to set the old value", item);
          amo_expect(gl_amo_op_e'(op), dword, pa, operand, LdOk, "AMO", item);
          core_load(line, 0, latency);
        end
      end
    end

    // atomics after committed stores see them, and stores after see the atomic's result
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 7 + 3) % NumSets, 400 + r);
      longint unsigned sent;
      core_store(line, 3'(r), 8'hff, sent);
      core_store(line, 3'(r), 8'h0f << (4 * (r % 2)), sent);
      amo_expect(AmoAdd, 1'b1, word_pa(line, (r % 8) * 8), 64'd1, LdOk, "add after stores", item);
      item = u_amo.push(AmoXor, 1'b0, word_pa(line, (r % 8) * 8 + 4), fresh_word(word_pa(line, 0)));
      while (item.sent == 0) @(posedge clk);
      u_store.push(line, 3'(r), (r % 2) ? 8'hf0 : 8'h01);
      while (!item.done) @(posedge clk);
      if (item.rsp.status != LdOk) tb_error("xor with a store behind it answered ERROR");
      wait_until_quiet("after stores around atomics");
      core_load(line, 0, latency);
    end
    test_lr_sc_basic(rounds);
    expect_at_least("atomics answered", u_amo.answered, rounds * 30);
  endtask

  // LR AND SC WITHOUT CONTENTION
  task automatic test_lr_sc_basic(int unsigned rounds);
    gl_tb_amo_item item;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 11 + 1) % NumSets, 500 + r);
      logic [LineW-1:0] other = directed_line((r * 11 + 2) % NumSets, 520 + r);
      logic [PaW-1:0] pa = word_pa(line, (r % 8) * 8);
      make_state(line, gl_moesi_e'(r % 5));

      // LR then SC, of either width
      amo_expect(AmoLr, r[0], pa, '0, LdOk, "LR", item);
      sc_expect(r[1], pa, fresh_word(pa), 1'b1, "SC after its LR");

      // no reservation after an SC, another LR, or a CBO on the line
      sc_expect(1'b1, pa, fresh_word(pa), 1'b0, "second SC");
      amo_expect(AmoLr, 1'b1, pa, '0, LdOk, "LR", item);
      amo_expect(AmoLr, 1'b1, word_pa(other, 0), '0, LdOk, "LR of another line", item);
      sc_expect(1'b1, pa, fresh_word(pa), 1'b0, "SC after an LR of another line");
      amo_expect(AmoLr, 1'b0, pa, '0, LdOk, "LR", item);
      amo_expect(AmoCboClean, 1'b0, pa, '0, LdOk, "CBO clean between LR and SC", item);
      sc_expect(1'b0, pa, fresh_word(pa), 1'b0, "SC after a CBO on its line");

      // loads, stores and AMOs of this core leave the reservation alone
      amo_expect(AmoLr, 1'b1, pa, '0, LdOk, "LR", item);
      store_now(line, 3'((r + 1) % 8), 8'hf0);
      amo_expect(AmoAdd, 1'b1, word_pa(line, ((r + 2) % 8) * 8), 64'd5, LdOk, "AMO between LR and SC",
                 item);
      sc_expect(1'b0, pa, fresh_word(pa), 1'b1, "SC after a store and an AMO to its line");
      wait_until_quiet("after LR and SC");
    end
  endtask

  // LR RESERVATION LOST TO A SNOOP
  task automatic test_lr_sc_snoop(int unsigned rounds);
    gl_tb_amo_item item;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 13 + 2) % NumSets, 600 + r);
      logic [PaW-1:0] pa = word_pa(line, (r % 8) * 8);
      logic [63:0] value;
      longint unsigned sc_sent;
      gl_snp_op_e op = gl_snp_op_e'(r % 2);

      // LR_HOLD 0: a snoop between LR and SC makes the SC fail
      set_lr_hold(0);
      amo_expect(AmoLr, 1'b1, pa, '0, LdOk, "LR with LR_HOLD 0", item);
      snoop_cache(line, op);
      if (r % 2 == 0) wait_until_quiet("after a snoop between LR and SC");
      while (u_home.snp_q.size() != 0) @(posedge clk);
      wait_cycles(2);
      sc_expect(1'b1, pa, fresh_word(pa), 1'b0, "SC after a snoop, LR_HOLD 0");
      wait_until_quiet("after an SC that failed");

      // the window open: the snoop waits and the SC issued at once succeeds
      set_lr_hold(LrHoldMax);
      u_amo.quiet_min = 1;
      store_now(line, 3'd0, 8'hff);
      wait_until_quiet("after a store to take the line in M");
      amo_expect(AmoLr, 1'b1, pa, '0, LdOk, "LR with the longest window", item);
      value = fresh_word(pa);
      snoop_cache(line, SnpUnique);
      begin
        longint unsigned snoops_before = u_home.dirty_snoops;
        sc_expect(1'b1, pa, value, 1'b1, "SC inside the hold window with a snoop waiting");
        wait_until_quiet("after a snoop that waited for an SC");
        if (u_home.dirty_snoops == snoops_before)
          tb_error("the snoop that waited for the SC was answered without data");
        else if (u_home.snoop_data_seen[line][(r%8)*64+:64] != value)
          tb_error($sformatf("the snoop's data holds %h in the SC's word, not the SC's %h",
                             u_home.snoop_data_seen[line][(r%8)*64+:64], value));
      end
      u_amo.quiet_min = 3;

      // the window expires: the snoop is answered and the SC fails
      set_lr_hold(4 + r % 8);
      store_now(line, 3'd1, 8'hff);
      wait_until_quiet("after a store to take the line in M");
      amo_expect(AmoLr, 1'b0, pa + 4, '0, LdOk, "LR with a short window", item);
      snoop_cache(line, op);
      wait_until_quiet("after a snoop that outlived the window");
      sc_expect(1'b0, pa + 4, fresh_word(pa), 1'b0, "SC after the window expired");
    end
    set_lr_hold(LrHoldMax);
    expect_at_least("SCs checked", u_amo.per_op[AmoSc], 3 * rounds);
  endtask

  // TWO CORES ON ONE LOCK
  // A peer runs its own LR/SC loop on the lock word. The core takes the lock with LR and SC,
  // adds to a counter in its critical section and frees the lock with a swap.
  task automatic test_lr_sc_contend(int unsigned rounds);
    gl_tb_amo_item item;
    logic [LineW-1:0] line = directed_line(9, 700);
    logic [PaW-1:0] lock_pa = word_pa(line, 0);
    logic [PaW-1:0] count_pa = word_pa(line, 8);
    gl_tb_peer peer = u_home.peers[0];
    longint unsigned longest = 0;
    longint unsigned attempts = 0;
    int unsigned sc_fails_in_row = 0;
    int unsigned most_sc_fails = 0;
    if (!$value$plusargs("progress_requests=%d", progress_requests)) progress_requests = 0;
    require_bound("progress_requests", progress_requests);
    begin
      logic [63:0] free = fresh_word(lock_pa);
      while (free[0]) free = fresh_word(lock_pa);
      amo_expect(AmoSwap, 1'b1, lock_pa, free, LdOk, "swap to set the lock free", item);
    end
    peer.lock_line = line;
    peer.lock_word = 3'd0;
    peer.lock_wait = 6;
    peer.lock_keep = 24;
    peer.pool.delete();
    peer.lock_mode = 1'b1;
    peer_traffic = 1'b1;
    for (int r = 0; r < int'(rounds); r++) begin
      longint unsigned start = cycle;
      longint unsigned peer_count;
      bit taken = 1'b0;
      while (!taken) begin
        logic [63:0] value;
        attempts++;
        amo_expect(AmoLr, 1'b1, lock_pa, '0, LdOk, "LR of the lock", item);
        check_progress("LR of the lock", line, item.sent, item.answered);
        if (item.rsp.data[0]) begin
          wait_cycles(1 + u_home.rng.below(20));
        end else begin
          value = fresh_word(lock_pa);
          while (!value[0]) value = fresh_word(lock_pa);
          amo_run(AmoSc, 1'b1, lock_pa, value, item);
          check_progress("SC of the lock", line, item.sent, item.answered);
          if (item.rsp.status != LdOk) tb_error("SC of the lock answered ERROR");
          taken = item.rsp.data == 64'd0;
          sc_fails_in_row = taken ? 0 : sc_fails_in_row + 1;
          if (sc_fails_in_row > most_sc_fails) most_sc_fails = sc_fails_in_row;
        end
        if (sc_budget != 0 && cycle > start + sc_budget) begin
          tb_error($sformatf("lock round %0d: no SC success within %0d cycles (%0d attempts)", r,
                             sc_budget, attempts));
          give_up();
        end
      end
      if (cycle - start > longest) longest = cycle - start;
      if (peer.lock_held)
        tb_error($sformatf("lock round %0d: the SC succeeded while the peer holds the lock", r));

      // critical section
      peer_count = peer.lock_acquired;
      amo_expect(AmoAdd, 1'b1, count_pa, 64'd1, LdOk, "add in the critical section", item);
      check_progress("add in the critical section", line, item.sent, item.answered);
      wait_cycles(u_home.rng.below(30));
      begin
        logic [63:0] free = fresh_word(lock_pa);
        while (free[0]) free = fresh_word(lock_pa);
        if (peer.lock_acquired != peer_count)
          tb_error($sformatf("lock round %0d: the peer took the lock while the core held it", r));
        amo_expect(AmoSwap, 1'b1, lock_pa, free, LdOk, "swap to free the lock", item);
        check_progress("swap to free the lock", line, item.sent, item.answered);
        if (!item.rsp.data[0])
          tb_error($sformatf("lock round %0d: the lock word was free when the core let it go", r));
      end
      wait_cycles(u_home.rng.below(40));
    end
    peer.lock_stop = 1'b1;
    while (peer.lock_held || peer.pending.size() != 0) @(posedge clk);
    peer.lock_mode = 1'b0;
    peer_traffic = 1'b0;
    $display("[tb] lock: %0d rounds by the core in %0d attempts, longest %0d cycles, at most %0d SCs failed in a row; %0d by the peer, %0d peer SCs failed",
             rounds, attempts, longest, most_sc_fails, peer.lock_acquired, peer.lock_sc_failed);
    $display("[tb] lock: atomics by the ReadUniques and Upgrades sent for them: %0d with none, %0d with one, %0d with two, %0d with more; bound %0d",
             requests_seen[0], requests_seen[1], requests_seen[2], requests_seen[3],
             progress_requests);
    expect_at_least("lock rounds of the peer", peer.lock_acquired, 1);
    expect_at_least("lock rounds of the core", rounds, rounds);
  endtask

  // CBO EFFECTS BY LINE STATE
  task automatic test_cbo_states(int unsigned rounds);
    gl_tb_amo_item item;
    int unsigned index = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int op = int'(AmoCboClean); op <= int'(AmoCboFlush); op++) begin
        for (int st = 0; st < 5; st++) begin
          gl_moesi_e state = gl_moesi_e'(st);
          logic [LineW-1:0] line = directed_line((index * 3 + 1) % NumSets, 800 + index);
          logic [PaW-1:0] pa = word_pa(line, u_home.rng.below(64));
          int unsigned ops_before[8];
          int unsigned reads;
          int unsigned maint;
          bit dirty = state == MoesiM || state == MoesiO;
          gl_req_op_e expected;
          bit sends;
          int latency;
          index++;
          make_state(line, state);
          wait_notices_quiet();
          reads = u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;
          maint = maint_notices.exists(line) ? maint_notices[line] : 0;
          for (int k = 0; k < 8; k++) ops_before[k] = u_home.req_count(line, gl_req_op_e'(k));
          if (gl_amo_op_e'(op) == AmoCboClean) begin
            sends = dirty;
            expected = ReqWriteClean;
          end else begin
            sends = state != MoesiI;
            expected = dirty ? ReqWriteBack : ReqEvict;
          end
          maint_started++;
          amo_expect(gl_amo_op_e'(op), u_home.rng.below(2), pa, u_home.rng.next(), LdOk, "CBO",
                     item);
          if (dirty && u_home.wb_end_cycle.exists(line) && item.answered < u_home.wb_end_cycle[line])
            tb_error($sformatf("CBO op %0d on line %h in %s answered at cycle %0d before its writeback ended at %0d",
                               op, line, state_name(state), item.answered, u_home.wb_end_cycle[line]));
          if (dirty && (!u_home.wb_end_cycle.exists(line) || u_home.wb_end_cycle[line] < item.sent))
            tb_error($sformatf("CBO op %0d on line %h in %s answered with no writeback", op, line,
                               state_name(state)));
          wait_until_quiet("after a CBO");
          wait_notices_quiet();
          for (int k = 0; k < 8; k++) begin
            int unsigned sent = u_home.req_count(line, gl_req_op_e'(k)) - ops_before[k];
            int unsigned want = (sends && k == int'(expected)) ? 1 : 0;
            if (sent != want)
              tb_error($sformatf("CBO op %0d on line %h in %s: %0d REQ flits of op %0d, expected %0d",
                                 op, line, state_name(state), sent, k, want));
          end
          directed_checks++;

          // the line's state after it, seen by the directory and by a load
          if (gl_amo_op_e'(op) == AmoCboClean) begin
            gl_moesi_e after = (state == MoesiM) ? MoesiE : (state == MoesiO) ? MoesiS : state;
            if (u_home.dut_state(line) != after)
              tb_error($sformatf("CBO clean of line %h in %s left it %s at the home, expected %s",
                                 line, state_name(state), state_name(u_home.dut_state(line)),
                                 state_name(after)));
          end else begin
            if (u_home.dut_state(line) != MoesiI)
              tb_error($sformatf("CBO op %0d left line %h in %s at the home", op, line,
                                 state_name(u_home.dut_state(line))));
            if (state != MoesiI && all_lines_seen == 1'b0 &&
                (maint_notices.exists(line) ? maint_notices[line] : 0) != maint + 1)
              tb_error($sformatf("CBO op %0d of line %h in %s: %0d EvnMaint notices, expected 1",
                                 op, line, state_name(state),
                                 (maint_notices.exists(line) ? maint_notices[line] : 0) - maint));
          end
          core_load(line, 0, latency);
          wait_until_quiet("after a load behind a CBO");
          if ((u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0) - reads !=
              ((gl_amo_op_e'(op) == AmoCboClean && state != MoesiI) ? 0 : 1))
            tb_error($sformatf("CBO op %0d of line %h in %s: %0d reads for the load after it", op,
                               line, state_name(state),
                               (u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] :
                                    0) - reads));
        end
      end
    end
    expect_at_least("CBOs answered", u_amo.answered, rounds * 15);
  endtask

  // CBO CLEAN PINS ITS WAY UNTIL WBGO
  task automatic test_cbo_clean_pin(int unsigned rounds);
    gl_tb_amo_item item;
    longint unsigned cleans = u_home.write_cleans;
    longint unsigned stale = u_home.wb_stale_sent;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned set = (r * 17 + 4) % NumSets;
      logic [LineW-1:0] line = directed_line(set, 900 + r);
      int unsigned leaves;
      int unsigned clean_before;
      int unsigned wb_lines = u_home.wb_data_lines;
      longint unsigned sent;
      int latency;

      // a line in M cleaned while its WbGo is held, then conflict misses and a flush-all
      make_state(line, (r % 2) ? MoesiO : MoesiM);
      clean_before = u_home.req_count(line, ReqWriteClean);
      leaves = u_home.req_count(line, ReqWriteBack) + u_home.req_count(line, ReqEvict);
      u_home.hold_wb = 1'b1;
      maint_started++;
      item = u_amo.push(AmoCboClean, 1'b0, word_pa(line, 0), '0);
      while (u_home.req_count(line, ReqWriteClean) == clean_before) begin
        @(posedge clk);
        if (item.done) break;
      end
      if (item.done) tb_error("CBO clean of a dirty line answered before its WriteClean was taken");
      for (int i = 0; i < int'(Cfg.NumWays) + 4; i++)
        core_load(directed_line(set, 950 + r * 40 + i), 0, latency);
      if (u_home.req_count(line, ReqWriteBack) + u_home.req_count(line, ReqEvict) != leaves)
        tb_error($sformatf("line %h left the cache while its WriteClean waited for WbGo", line));
      if (item.done) tb_error("CBO clean answered while its WbGo was held");
      flush_start(sent);
      wait_cycles(200);
      reg_expect(RegFlush, 64'h2, "FLUSH while a WriteClean waits for WbGo");
      if (u_home.req_count(line, ReqWriteBack) + u_home.req_count(line, ReqEvict) != leaves)
        tb_error($sformatf("the walk took line %h while its WriteClean waited for WbGo", line));
      u_home.hold_wb = 1'b0;
      wait_flush_end("a flush-all behind a WriteClean");
      while (!item.done) @(posedge clk);
      if (item.rsp.status != LdOk) tb_error("CBO clean answered ERROR");
      if (u_home.wb_data_lines == wb_lines) tb_error("no WbData after the held WbGo");
      wait_until_quiet("after a flush-all behind a WriteClean");
      if (u_home.lines_held() != 0)
        tb_error($sformatf("%0d lines still listed for the cache after the flush-all",
                           u_home.lines_held()));

      // a snoop before WbGo: SnpUnique makes the entry stale, SnpShared leaves it live
      make_state(line, (r % 2) ? MoesiM : MoesiO);
      clean_before = u_home.req_count(line, ReqWriteClean);
      u_home.hold_req = 1'b1;
      item = u_amo.push(AmoCboClean, 1'b1, word_pa(line, 8), '0);
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqWriteClean)) begin
        @(posedge clk);
        if (item.done) break;
      end
      snoop_cache(line, (r % 4 < 2) ? SnpUnique : SnpShared);
      wait_cycles(60);
      if (item.done) tb_error("CBO clean answered before WbGo or WbStale");
      u_home.hold_req = 1'b0;
      while (!item.done) @(posedge clk);
      wait_until_quiet("after a snoop before WbGo");
      directed_checks++;
    end
    expect_at_least("WriteCleans from the cache", u_home.write_cleans - cleans, 2 * rounds);
    expect_at_least("WbStale after a snoop took a cleaned line", u_home.wb_stale_sent - stale,
                    (rounds + 1) / 2);
  endtask

  // FLUSH-ALL
  bit              flush_watch;  // check the core channels while a flush is running
  longint unsigned flush_sent;  // cycle the FLUSH.START write transferred
  longint unsigned flush_busy_seen;  // last read of BUSY 1, by its request's cycle
  longint unsigned flush_stop_checked;
  longint unsigned flush_late_stops[$];
  bit [NumPipes-1:0] flush_held_load;  // a load the port stopped when the channel stopped

  // A load request that its port was already stopping at the stop cycle is
  // still taken once, as the interface chapter allows.
  always @(posedge clk) begin
    if (rst_n && flush_watch && cycle == flush_sent + 2) flush_held_load = ld_req_valid & ld_req_stop;
    if (rst_n && flush_watch && cycle >= flush_sent + 3) begin
      automatic bit [NumPipes-1:0] open_ports = ~ld_req_stop;
      for (int p = 0; p < NumPipes; p++) begin
        if (open_ports[p] && flush_held_load[p] && ld_req_valid[p]) open_ports[p] = 1'b0;
        if (!ld_req_valid[p] || !ld_req_stop[p]) flush_held_load[p] = 1'b0;
      end
      flush_stop_checked++;
      if (open_ports != '0 || !st_stop || !amo_req_stop) begin
        flush_late_stops.push_back(cycle);
        tb_note(1, $sformatf("flush-all: open at cycle %0d, load ports %b, store %0d, atomic %0d",
                             cycle, open_ports, !st_stop, !amo_req_stop));
      end
    end
  end

  task automatic flush_start(output longint unsigned sent);
    gl_reg_rsp_t rsp;
    maint_started++;
    reg_access(1'b1, RegFlush, 64'h1, rsp, sent);
    gl_ref_line_event(-1, int'(EvFlush), 64'(sent));
    if (rsp.error) tb_error("write of FLUSH.START answered with error");
    flush_sent = sent;
    flush_busy_seen = sent;
    flush_late_stops.delete();
    flush_watch = 1'b1;
  endtask

  // polls BUSY until it clears, then checks the stops from 3 cycles after the start up to the
  // last read that saw BUSY
  task automatic wait_flush_end(string when);
    longint unsigned start = cycle;
    forever begin
      gl_reg_rsp_t rsp;
      longint unsigned sent;
      reg_access(1'b0, (u_home.rng.chance(50)) ? RegFlush : RegStatus, '0, rsp, sent);
      if (rsp.error) tb_error("read during a flush-all answered with error");
      if (rsp.rdata[1] == 1'b0) break;
      flush_busy_seen = sent;
      if (cycle > start + 50000) begin
        tb_error({"BUSY never cleared after ", when});
        give_up();
      end
    end
    flush_watch = 1'b0;
    foreach (flush_late_stops[i])
    if (flush_late_stops[i] <= flush_busy_seen) begin
      tb_error($sformatf("%s: a core channel is open at cycle %0d, %0d cycles after FLUSH.START and before BUSY cleared",
                         when, flush_late_stops[i], flush_late_stops[i] - flush_sent));
      break;
    end
    // a reset during the flush ends it and drops the stores it would have written back
    if (last_reset_cycle < flush_sent) void'(gl_ref_flush_done(64'(flush_sent), 64'(cycle)));
  endtask

  task automatic test_flush_all(int unsigned rounds);
    gl_tb_amo_item amo_open;
    bit amo_late;
    int unsigned misses = (Cfg.NumMshr - 2) / 2;  // loads and as many store misses, each
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] held[$];
      int unsigned left_before[logic [LineW-1:0]];
      int unsigned maint_before[logic [LineW-1:0]];
      longint unsigned sent;
      logic [63:0] value;
      int latency;

      // lines in every state, then misses and store misses in flight
      for (int i = 0; i < 24; i++) begin
        logic [LineW-1:0] line = directed_line((i * 5 + r) % NumSets, 1000 + r * 100 + i);
        held.push_back(line);
        case (i % 4)
          0: core_load(line, 0, latency);
          1: store_now(line, 3'(i), 8'hff);
          2: share_line(line);
          default: make_state(line, MoesiO);
        endcase
      end
      wait_until_quiet("after filling lines for a flush-all");
      u_home.fill_latency = 80;
      begin
        longint unsigned loads_before = u_core.answered;
        longint unsigned reads_before = u_home.dut_reads_seen;
        longint unsigned stores_before = u_store.transferred;
        longint unsigned start = cycle;
        for (int i = 0; i < int'(misses); i++) begin
          logic [LineW-1:0] line = directed_line((i * 9 + 2) % NumSets, 1050 + r * 100 + i);
          held.push_back(line);
          ensure_line(line);
          u_core.script_lines.push_back(line);
          u_core.script_ports.push_back(i % NumPipes);
          u_store.push(directed_line((i * 9 + 3) % NumSets, 1070 + r * 100 + i), 3'(i), 8'hff);
          held.push_back(directed_line((i * 9 + 3) % NumSets, 1070 + r * 100 + i));
        end
        u_core.num_loads = u_core.in_queue + misses;

        // the flush starts with every miss and store miss on the fabric
        while (u_home.dut_reads_seen < reads_before + 2 * misses ||
               u_store.transferred < stores_before + misses) begin
          @(posedge clk);
          if (cycle > start + 2000) begin
            tb_error("loads and stores before the flush-all never went out");
            break;
          end
        end
        if (u_core.answered != loads_before)
          tb_error("a load was answered before the flush-all started; raise fill_latency");
      end

      // an AMO to an absent line is open too
      begin
        logic [LineW-1:0] line = directed_line((r * 9 + 5) % NumSets, 1090 + r * 100);
        held.push_back(line);
        amo_open = u_amo.push(AmoAdd, 1'b1, word_pa(line, 8 * r), 64'd7);
        while (amo_open.sent == 0) @(posedge clk);
      end
      foreach (held[i]) begin
        left_before[held[i]] = u_home.req_count(held[i], ReqEvict) +
            u_home.req_count(held[i], ReqWriteBack);
        maint_before[held[i]] = maint_notices.exists(held[i]) ? maint_notices[held[i]] : 0;
      end
      flush_start(sent);

      // registers and a snoop during the flush
      reg_expect(RegFlush, 64'h2, "FLUSH after the start");
      reg_read(RegStatus, value);
      if (value[1] != 1'b1) tb_error($sformatf("STATUS.FLUSH_BUSY is 0 during a flush-all (%h)", value));
      reg_expect(RegId, reg_expect_id(), "ID during a flush-all");
      set_lr_hold(5 + r);
      reg_expect(RegControl, ControlReset & ~64'h1f00 | (64'(5 + r) << 8), "CONTROL written during a flush-all");
      reg_write(RegFlush, 64'h1);
      reg_expect(RegFlush, 64'h2, "FLUSH after a second start");
      u_home.fill_latency = 0;
      fork
        begin
          wait_cycles(20 + 10 * r);
          void'(u_home.direct_snoop(held[1], SnpUnique));
          void'(u_home.direct_snoop(held[3], SnpShared));
        end
      join_none
      wait_flush_end("a flush-all with misses in flight");
      amo_late = !amo_open.done;
      while (!amo_open.done) @(posedge clk);
      if (amo_open.rsp.status != LdOk) tb_error("AMO open at the flush-all's start answered ERROR");
      set_lr_hold(LrHoldMax);

      // every line left with a notice, and the cache holds nothing
      // An AMO answered after BUSY cleared may have taken its line after the walk.
      wait_until_quiet("after a flush-all");
      if (u_home.lines_held() > (amo_late ? 1 : 0))
        tb_error($sformatf("%0d lines still listed for the cache after the flush-all",
                           u_home.lines_held()));
      if (amo_late) $display("[tb] the AMO open at the flush-all's start was answered after BUSY cleared");
      wait_notices_quiet();
      foreach (held[i]) begin
        logic [LineW-1:0] line = held[i];
        int unsigned left = u_home.req_count(line, ReqEvict) + u_home.req_count(line, ReqWriteBack) -
            left_before[line];
        int unsigned noticed = (maint_notices.exists(line) ? maint_notices[line] : 0) -
            maint_before[line];
        if (!all_lines_seen && noticed != left)
          tb_error($sformatf("line %h left %0d times during the flush-all with %0d EvnMaint notices",
                             line, left, noticed));
      end
      directed_checks++;
      core_load(held[0], 0, latency);
    end
    $display("[tb] flush-all: %0d cycles of stops checked", flush_stop_checked);
    expect_at_least("cycles with the core channels checked during flush-all", flush_stop_checked,
                    rounds * 50);
  endtask

  // ATOMIC ERRORS
  task automatic test_amo_errors(int unsigned rounds);
    gl_tb_amo_item item;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 19 + 6) % NumSets, 1200 + r);
      int unsigned reads;
      int latency;
      make_state(line, gl_moesi_e'(r % 5));
      reads = u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;

      // misaligned W and D, every op that reads or writes
      for (int op = int'(AmoLr); op <= int'(AmoMaxu); op++) begin
        int unsigned offset = 8 * (r % 8) + 1 + u_home.rng.below(3);
        amo_expect(gl_amo_op_e'(op), 1'b0, word_pa(line, offset), fresh_word(word_pa(line, 0)),
                   LdError, "misaligned W", item);
        offset = 8 * ((r + 1) % 8) + 1 + u_home.rng.below(7);
        amo_expect(gl_amo_op_e'(op), 1'b1, word_pa(line, offset), fresh_word(word_pa(line, 0)),
                   LdError, "misaligned D", item);
      end

      // op values 14 and 15
      amo_expect(gl_amo_op_e'(14), r[0], word_pa(line, 0), fresh_word(word_pa(line, 0)), LdError,
                 "op 14", item);
      amo_expect(gl_amo_op_e'(15), r[1], word_pa(line, 8), fresh_word(word_pa(line, 8)), LdError,
                 "op 15", item);
      wait_until_quiet("after atomics with errors");
      if ((u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0) != reads)
        tb_error($sformatf("an atomic with an error read line %h", line));
      core_load(line, 0, latency);

      // a CompData with the error flag for the atomic's line
      begin
        logic [LineW-1:0] fresh = directed_line((r * 19 + 7) % NumSets, 1250 + r);
        gl_amo_op_e op = gl_amo_op_e'((r % 2 == 0) ? 0 : (2 + r % 9));
        u_home.error_next_read = 1'b1;
        amo_expect(op, r[1], word_pa(fresh, 8 * (r % 8)), fresh_word(word_pa(fresh, 0)), LdError,
                   "atomic on a line whose fill has the error flag", item);
        if (u_home.error_next_read) tb_error("the error fill was never sent");
        wait_until_quiet("after an atomic's error fill");
        core_load(fresh, 0, latency);
        amo_expect(AmoAdd, 1'b1, word_pa(fresh, 0), 64'd3, LdOk, "AMO after an error fill", item);
      end
    end
    expect_at_least("atomics answered ERROR", u_amo.errors_seen, rounds * 24);
  endtask

  // RANDOM ATOMIC TRAFFIC
  // Atomics of every kind on the contended lines, beside the core's loads and stores and the
  // peers' traffic, with a flush-all now and then.
  int unsigned num_atomics;
  int unsigned atomic_gap;
  int unsigned flush_every;
  int unsigned bad_atomic_pct;
  int unsigned lrsc_pct;  // LR and SC pairs among the atomics
  int unsigned cbo_pct;
  bit          atomics_drawn;
  int unsigned flushes_done;

  task automatic amo_traffic();
    gl_tb_rng plan = new(seed, 31);
    for (int n = 0; n < int'(num_atomics); n++) begin
      logic [LineW-1:0] line = u_core.pool[plan.below(
          (contend != 0 && contend < u_core.pool.size()) ? contend : u_core.pool.size())];
      int unsigned choice = plan.below(100);
      bit dword = plan.chance(50);
      int unsigned offset = 8 * plan.below(8) + ((!dword && plan.chance(50)) ? 4 : 0);
      logic [PaW-1:0] pa = word_pa(line, offset);
      gl_amo_op_e op;
      gl_tb_amo_item item;
      wait_cycles(plan.below(atomic_gap + 1));
      if (plan.chance(bad_atomic_pct)) begin
        if (plan.chance(50)) begin
          op = gl_amo_op_e'(14 + plan.below(2));
        end else begin
          op = gl_amo_op_e'(plan.below(11));
          pa = word_pa(line, 8 * plan.below(8) + 1 + plan.below(3));
        end
      end else if (choice < lrsc_pct) begin
        // an LR and its SC, sometimes far apart
        item = u_amo.push(AmoLr, dword, pa, '0);
        while (!item.done) @(posedge clk);
        if (plan.chance(30)) wait_cycles(plan.below(60));
        op = AmoSc;
      end else if (choice < 100 - cbo_pct) begin
        op = gl_amo_op_e'(AmoSwap + plan.below(9));
      end else begin
        op = gl_amo_op_e'(AmoCboClean + plan.below(3));
        if (op != AmoCboClean) maint_started++;
        pa = word_pa(line, plan.below(64));
      end
      item = u_amo.push(op, dword, pa, (op == AmoSc || op == AmoSwap) ? fresh_word(pa) : plan.next());
      while (!item.done) @(posedge clk);
      if (flush_every != 0 && n % flush_every == flush_every - 1 && !draining) begin
        longint unsigned sent;
        flush_start(sent);
        wait_flush_end("a flush-all in random traffic");
        flushes_done++;
      end
    end
    atomics_drawn = 1'b1;
  endtask

  // DISPATCH
  bit amo_directed_done;

  `define GL_AMO_DIRECTED(name, body) \
  initial begin \
    wait (directed_go); \
    if (test == name) begin \
      body; \
      amo_directed_done = 1'b1; \
    end \
  end

  `GL_AMO_DIRECTED("amo_ops", test_amo_ops(rounds))
  `GL_AMO_DIRECTED("lr_sc_snoop", test_lr_sc_snoop(rounds))
  `GL_AMO_DIRECTED("lr_sc_contend", test_lr_sc_contend(rounds))
  `GL_AMO_DIRECTED("cbo_states", test_cbo_states(rounds))
  `GL_AMO_DIRECTED("cbo_clean_pin", test_cbo_clean_pin(rounds))
  `GL_AMO_DIRECTED("flush_all", test_flush_all(rounds))
  `GL_AMO_DIRECTED("amo_errors", test_amo_errors(rounds))

  function automatic bit amo_test(string name);
    return name inside {"amo_ops", "lr_sc_snoop", "lr_sc_contend", "cbo_states", "cbo_clean_pin",
                        "flush_all", "amo_errors"};
  endfunction

  task automatic run_directed_amo();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("sc_budget=%d", sc_budget)) sc_budget = 0;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    directed_go = 1'b1;
    start = cycle;
    while (!amo_directed_done) begin
      @(posedge clk);
      if (cycle > start + 1000000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_atomics_quiet("at the end of the directed test");
    if (directed_checks == 0 && amo_checks == 0) tb_error("the directed test checked nothing");
  endtask
