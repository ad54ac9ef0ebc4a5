  // DIRECTED STEPS
  int unsigned directed_checks;

  function automatic logic [LineW-1:0] directed_line(int unsigned set, int unsigned index);
    logic [LineW-SetW-1:0] tag = (LineW - SetW)'(64'h9_0000 + index * 64'h1_0101);
    ensure_line({tag, SetW'(set)});
    return {tag, SetW'(set)};
  endfunction

  task automatic wait_until_quiet(string when);
    longint unsigned start = cycle;
    int unsigned quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = (u_core.done() && u_store.done() && sb_empty && u_home.idle() && !req_valid) ?
          quiet + 1 : 0;
      if (cycle > start + 20000) begin
        tb_error({"cache and home never became quiet ", when, ":", u_home.busy_reason()});
        give_up();
      end
    end
  endtask

  // issue one load and wait for its answer, which the reference model checks
  task automatic core_load(logic [LineW-1:0] line, int port, output int latency);
    longint unsigned start = cycle;
    ensure_line(line);
    u_core.script_lines.push_back(line);
    u_core.script_ports.push_back(port);
    u_core.num_loads = u_core.in_queue + 1;
    while (!(u_core.in_queue >= u_core.num_loads && u_core.done())) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error($sformatf("load to line %h never answered;%s", line, u_home.busy_reason()));
        give_up();
      end
    end
    latency = u_core.last_latency;
  endtask

  task automatic core_load_start(logic [LineW-1:0] line);
    ensure_line(line);
    u_core.script_lines.push_back(line);
    u_core.script_ports.push_back(0);
    u_core.num_loads = u_core.in_queue + 1;
  endtask

  // a store that must transfer; returns its transfer cycle
  task automatic core_store(logic [LineW-1:0] line, logic [2:0] word, logic [7:0] mask,
                            output longint unsigned sent);
    longint unsigned count = u_store.transferred;
    longint unsigned start = cycle;
    u_store.push(line, word, mask);
    while (u_store.transferred == count) begin
      @(posedge clk);
      if (cycle > start + 5000) begin
        tb_error($sformatf("store to line %h never transferred;%s", line, u_home.busy_reason()));
        give_up();
      end
    end
    sent = u_store.last_transfer_cycle;
  endtask

  task automatic snoop_cache(logic [LineW-1:0] line, gl_snp_op_e op);
    longint unsigned start = cycle;
    while (!u_home.direct_snoop(line, op)) begin
      @(posedge clk);
      if (cycle > start + 5000) begin
        tb_error($sformatf("line %h never free for a snoop", line));
        give_up();
      end
    end
  endtask

  task automatic peer_asks(tl_kind_e kind, logic [LineW-1:0] line);
    if (!u_home.peer_request(kind, line))
      tb_error($sformatf("no peer free to send request %0d for line %h", int'(kind), line));
  endtask

  task automatic wait_peers_idle(string when);
    longint unsigned start = cycle;
    while (!u_home.idle()) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error({"home never idle ", when, ":", u_home.busy_reason()});
        give_up();
      end
    end
  endtask

  function automatic void expect_at_least(string what, longint unsigned seen,
                                          longint unsigned least);
    directed_checks++;
    $display("[tb] %s: %0d (at least %0d)", what, seen, least);
    if (seen < least) tb_error($sformatf("%s: %0d, expected at least %0d", what, seen, least));
  endfunction

  task automatic wait_peer_done(logic [LineW-1:0] line);
    longint unsigned start = cycle;
    for (int p = 0; p < MaxPeers; p++) begin
      while (u_home.peers[p].pending.exists(line)) begin
        @(posedge clk);
        if (cycle > start + 4000) begin
          tb_error($sformatf("peer request for line %h never completed", line));
          return;
        end
      end
    end
  endtask

  // cache and one peer both hold the line in S
  task automatic share_line(logic [LineW-1:0] line);
    int latency;
    peer_asks(TlReadShared, line);
    wait_peers_idle("after a peer read");
    core_load(line, 0, latency);
    wait_until_quiet("after a shared fill");
  endtask

  task automatic store_now(logic [LineW-1:0] line, logic [2:0] word, logic [7:0] mask);
    longint unsigned sent;
    core_store(line, word, mask, sent);
  endtask

  // UPGRADE MEETS SNPINVALID
  // The cache's Upgrade stays unread while a peer upgrades first, so the home invalidates the
  // cache and then sees an Upgrade from a non-holder, which it answers with CompData.
  task automatic test_upgrade_snoop_converts(int unsigned rounds);
    longint unsigned converted = u_home.upgrades_converted;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line(r % NumSets, r);
      longint unsigned start = cycle;
      int latency;
      share_line(line);
      u_home.hold_req = 1'b1;
      store_now(line, 3'(r), (r % 2 == 0) ? 8'hff : 8'h0c);
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("no Upgrade for line %h after a store to it in S", line));
          break;
        end
      end
      peer_asks(TlUpgrade, line);
      wait_peer_done(line);
      for (int p = 0; p < MaxPeers; p++) void'(u_home.peers[p].write(line));
      u_home.hold_req = 1'b0;
      wait_until_quiet("after an upgrade race");
      core_load(line, 0, latency);
    end
    expect_at_least("Upgrades answered by CompData after a snoop", u_home.upgrades_converted -
                    converted, rounds);
  endtask

  // UPGRADE FROM O MEETS SNPUNIQUE
  task automatic test_upgrade_o_snpunique(int unsigned rounds);
    longint unsigned converted = u_home.upgrades_converted;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 5) % NumSets, 100 + r);
      longint unsigned start = cycle;
      store_now(line, 3'(r), 8'hff);
      wait_until_quiet("after a store miss");
      peer_asks(TlReadShared, line);
      wait_peers_idle("after a peer read of a dirty line");
      u_home.hold_req = 1'b1;
      store_now(line, 3'(r + 1), 8'h01 << (r % 8));
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("no Upgrade for line %h after a store to it in O", line));
          break;
        end
      end
      // a second peer asks for the line unique, the sharer is invalidated
      peer_asks(TlReadUnique, line);
      wait_peer_done(line);
      for (int p = 0; p < MaxPeers; p++) void'(u_home.peers[p].write(line));
      u_home.hold_req = 1'b0;
      wait_until_quiet("after an upgrade from O");
    end
    expect_at_least("Upgrades from O answered by CompData after a SnpUnique",
                    u_home.upgrades_converted - converted, rounds);
  endtask

  // STORE JOINS A SHARED FILL
  // A store arrives while the line's ReadShared is out. The fill grants S, so the store then
  // needs an Upgrade.
  task automatic test_store_joins_shared_fill(int unsigned rounds);
    longint unsigned upgrades = u_home.upgrades_comp + u_home.upgrades_converted;
    int unsigned saved_latency = u_home.fill_latency;
    u_home.fill_latency = 60;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 3) % NumSets, 200 + r);
      longint unsigned start = cycle;
      int unsigned reads = u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;
      peer_asks(TlReadShared, line);
      wait_peers_idle("after a peer read");
      core_load_start(line);
      while (!(u_home.reads_of_line.exists(line) && u_home.reads_of_line[line] > reads)) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("no read for line %h", line));
          break;
        end
      end
      repeat (2 + r % 24) @(posedge clk);
      store_now(line, 3'(r), (r % 3 == 0) ? 8'hff : 8'h30);
      wait_until_quiet("after a store into a shared fill");
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("Upgrades after a shared fill", u_home.upgrades_comp + u_home.upgrades_converted
                    - upgrades, rounds);
  endtask

  // R1: STORE DRAIN AGAINST SNPUNIQUE
  // The line is in M, a store to it transfers, and a SnpUnique follows after every delay up to
  // 15 cycles. The snoop data must hold the store, or the store must land after a new read.
  task automatic test_store_meets_snpunique();
    longint unsigned with_data = u_home.dirty_snoops;
    for (int delay = -4; delay < 16; delay++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [LineW-1:0] line = directed_line((delay * 2 + kind + 8) % NumSets, 300 + kind);
        longint unsigned sent;
        store_now(line, 3'(delay), 8'hff);
        wait_until_quiet("after a store to take the line in M");
        if (delay < 0) begin
          snoop_cache(line, SnpUnique);
          repeat (-delay) @(posedge clk);
          core_store(line, 3'(delay + 1), (kind == 0) ? 8'hff : 8'h10, sent);
        end else begin
          core_store(line, 3'(delay + 1), (kind == 0) ? 8'hff : 8'h10, sent);
          while (cycle < sent + 64'(delay)) @(posedge clk);
          snoop_cache(line, SnpUnique);
        end
        wait_until_quiet("after a store met a snoop");
      end
    end
    expect_at_least("snoops answered with data", u_home.dirty_snoops - with_data, 40);
  endtask

  // R1: INSTALL VICTIM CHOICE AGAINST A LOCKED LINE
  // The set is full, its oldest line takes a store, and the fill of a new line of the set is
  // released 0 to 10 cycles after the store transferred.
  task automatic test_install_meets_store_lock(int unsigned rounds);
    longint unsigned written_back = u_home.wb_data_lines;
    int unsigned set = 17;
    logic [LineW-1:0] loaded[$];
    int latency;
    for (int i = 0; i < int'(Cfg.NumWays); i++) begin
      loaded.push_back(directed_line(set, 400 + i));
      core_load(loaded[$], 0, latency);
    end
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] target = loaded.pop_front();
      logic [LineW-1:0] fresh = directed_line(set, 500 + r);
      longint unsigned sent;
      longint unsigned start = cycle;
      store_now(target, 3'(r), 8'hff);
      wait_until_quiet("after a store to the oldest line");
      u_home.hold_dat = 1'b1;
      core_load_start(fresh);
      while (u_home.dat_ready() < 0) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("no fill for line %h", fresh));
          break;
        end
      end
      core_store(target, 3'(r + 1), (r % 2 == 0) ? 8'h0f : 8'hff, sent);
      while (cycle < sent + 64'(r % 11)) @(posedge clk);
      u_home.hold_dat = 1'b0;
      wait_until_quiet("after an install beside a locked line");
      loaded.push_back(target);
      loaded.push_back(fresh);
      while (loaded.size() > Cfg.NumWays) void'(loaded.pop_front());
    end
    expect_at_least("dirty victims written back", u_home.wb_data_lines - written_back,
                    rounds / 4);
  endtask

  // R5: COMP FOLLOWED BY A SNOOP WHILE T0 IS BUSY
  // A peer's ReadUnique follows every Comp to the cache, and missing snoops to the same set
  // keep the state pipe busy from the Upgrade on, so the write of M waits in T0. The flood
  // starts only once the Upgrade has left, because store requests rank below snoops.
  task automatic test_comp_then_snoop(int unsigned rounds);
    longint unsigned with_data = u_home.dirty_snoops;
    longint unsigned comps = u_home.upgrades_comp;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 7) % NumSets, 600 + r);
      longint unsigned fired = u_home.after_comp_fired;
      longint unsigned start = cycle;
      share_line(line);
      u_home.after_comp = 1'b1;
      u_home.after_comp_kind = TlReadUnique;
      store_now(line, 3'(r), (r % 2 == 0) ? 8'hff : 8'h03);
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade) &&
             u_home.after_comp_fired == fired) begin
        @(posedge clk);
        if (cycle > start + 4000) begin
          tb_error($sformatf("no Upgrade for line %h after a store to it in S", line));
          break;
        end
      end
      u_home.ghost_set = int'(line[SetW-1:0]);
      u_home.ghost_period = 1 + r % 2;
      while (u_home.after_comp_fired == fired && cycle < start + 4000) @(posedge clk);
      wait_peer_done(line);
      u_home.after_comp = 1'b0;
      u_home.ghost_period = 0;
      wait_until_quiet("after a Comp and a snoop");
    end
    expect_at_least("Upgrades answered by Comp", u_home.upgrades_comp - comps, rounds);
    expect_at_least("Comps followed by a peer's ReadUnique", u_home.after_comp_fired, rounds);
    expect_at_least("snoops after Comp answered with data", u_home.dirty_snoops - with_data,
                    rounds);
  endtask

  // SNOOP HITS A QUEUED VICTIM
  // Dirty lines of one set are pushed out by misses; the home keeps each WriteBack unread while
  // a peer's ReadUnique snoops the line in the victim buffer.
  task automatic test_snoop_hits_victim(int unsigned rounds);
    int unsigned set = 40;
    longint unsigned stale = u_home.wb_stale_sent;
    u_home.victim_snoop = 1'b1;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line(set, 700 + r);
      store_now(line, 3'(r), (r % 2 == 0) ? 8'hff : 8'h40);
      if (r % 4 == 3) wait_until_quiet("after dirty lines of one set");
    end
    wait_until_quiet("after the victim stream");
    u_home.victim_snoop = 1'b0;
    expect_at_least("WriteBacks answered by WbStale after a snoop took the victim",
                    u_home.wb_stale_sent - stale, rounds - Cfg.NumWays - 2);
  endtask

  // R8: DIRTY SNOOPS WITHOUT DAT OUT CREDITS
  // Lines in M are snooped by peers while the home returns no REQ or DAT out credit and the
  // notice channel is stopped. Every SnpResp must still come within the snoop bound.
  task automatic test_dirty_snoops_starved(int unsigned rounds);
    longint unsigned with_data = u_home.dirty_snoops;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] lines[$];
      for (int i = 0; i < 8; i++) begin
        lines.push_back(directed_line((r * 8 + i) % NumSets, 1300 + r * 8 + i));
        store_now(lines[i], 3'(i), 8'hff);
      end
      wait_until_quiet("after stores to take lines in M");
      starve_notices = 1'b1;
      u_home.starve = 1'b1;
      repeat (20) @(posedge clk);
      foreach (lines[i]) begin
        peer_asks((i % 2 == 0) ? TlReadUnique : TlReadShared, lines[i]);
        repeat (r % 3) @(posedge clk);
      end
      repeat (300) @(posedge clk);
      u_home.starve = 1'b0;
      starve_notices = 1'b0;
      wait_until_quiet("after dirty snoops under starved links");
    end
    expect_at_least("dirty snoops answered", u_home.dirty_snoops - with_data, 8 * rounds);
  endtask

  // REGISTERS
  localparam logic [RegAddrW-1:0] RegId = 8'h00;
  localparam logic [RegAddrW-1:0] RegControl = 8'h08;
  localparam logic [RegAddrW-1:0] RegFlush = 8'h10;
  localparam logic [RegAddrW-1:0] RegStatus = 8'h18;
  localparam logic [RegAddrW-1:0] RegErrStatus = 8'h20;
  localparam logic [RegAddrW-1:0] RegErrAddr = 8'h28;
  localparam logic [RegW-1:0] ControlReset = {51'h0, 5'(LrHoldMax), 8'h01};

  task automatic reg_expect_error(bit write, logic [RegAddrW-1:0] addr);
    gl_reg_rsp_t rsp;
    longint unsigned sent;
    reg_access(write, addr, 64'hffff_ffff_ffff_ffff, rsp, sent);
    reg_checks++;
    if (!rsp.error || rsp.rdata != '0)
      tb_error($sformatf("%s of address %02h answered error %0d rdata %h, expected error and 0",
                         write ? "write" : "read", addr, rsp.error, rsp.rdata));
  endtask

  task automatic test_register_map();
    logic [RegAddrW-1:0] bad_addrs[11] = '{
        8'h30, 8'h38, 8'h80, 8'hf8, 8'h01, 8'h09, 8'h0c, 8'h0f, 8'h11, 8'h21, 8'h2c
    };
    reg_expect(RegId, reg_expect_id(), "ID");
    reg_expect(RegControl, ControlReset, "CONTROL after reset");
    reg_expect(RegFlush, '0, "FLUSH after reset");
    reg_expect(RegStatus, 64'h5, "STATUS with the link up");
    reg_expect(RegErrStatus, '0, "ERR_STATUS after reset");
    reg_expect(RegErrAddr, '0, "ERR_ADDR after reset");

    // writes and read-back, with the hold window clamped
    for (int hold = 0; hold < 32; hold += 3) begin
      logic [RegW-1:0] written = {47'h0, 1'(hold % 2), 3'h0, 5'(hold), 7'h0, 1'(hold % 3 == 0)};
      logic [RegW-1:0] expected = written;
      if (hold > LrHoldMax) expected[12:8] = 5'(LrHoldMax);
      reg_write(RegControl, written | 64'hffff_0000_fffe_e0fe & ~64'h1_1f01);
      reg_expect(RegControl, expected, $sformatf("CONTROL after writing LR_HOLD %0d", hold));
    end
    reg_write(RegControl, 64'h1f01);
    reg_expect(RegControl, ControlReset, "CONTROL after writing LR_HOLD 31");
    reg_write(RegControl, ControlReset);

    // read-only registers ignore writes
    reg_write(RegId, 64'h0);
    reg_expect(RegId, reg_expect_id(), "ID after a write");
    reg_write(RegStatus, 64'h0);
    reg_expect(RegStatus, 64'h5, "STATUS after a write");
    reg_write(RegErrAddr, 64'h7fff_ffff_ffff_ffff);
    reg_expect(RegErrAddr, '0, "ERR_ADDR after writing its read-only fields");
    reg_write(RegErrStatus, 64'hf);
    reg_expect(RegErrStatus, '0, "ERR_STATUS after clearing nothing");

    // unmapped and unaligned addresses answer with error and change nothing
    foreach (bad_addrs[i]) begin
      reg_expect_error(1'b0, bad_addrs[i]);
      reg_expect_error(1'b1, bad_addrs[i]);
    end
    reg_expect(RegControl, ControlReset, "CONTROL after writes to unaligned addresses");
    reg_expect(RegFlush, '0, "FLUSH after writes to unaligned addresses");
    reg_expect(RegErrStatus, '0, "ERR_STATUS after writes to bad addresses");
    if (err_irq) tb_error("err_irq_o high with no error");
    $display("[tb] register map: %0d checks", reg_checks);
  endtask

  // err_irq_o keeps its old value until the write transfers and has its new one once the
  // response and the output register have passed
  task automatic irq_after_write(logic [RegAddrW-1:0] addr, logic [RegW-1:0] value,
                                 bit old_level, bit new_level, string what);
    gl_reg_rsp_t rsp;
    longint unsigned sent;
    longint unsigned start = cycle;
    bit changed_early = 1'b0;
    fork
      begin
        reg_access(1'b1, addr, value, rsp, sent);
      end
      begin
        while (reg_answers.size() == 0 && cycle < start + 2000) begin
          @(posedge clk);
          if (reg_sent.size() == 0 && reg_valid_q && err_irq != old_level) changed_early = 1'b1;
        end
      end
    join
    if (changed_early) tb_error($sformatf("%s: err_irq_o changed before the write transferred",
                                          what));
    repeat (2) @(posedge clk);
    reg_checks++;
    if (err_irq != new_level)
      tb_error($sformatf("%s: err_irq_o is %0d two cycles after the response, expected %0d", what,
                         err_irq, new_level));
  endtask

  // A misaligned store sets MISALIGNED_STORE and records its word; a second one is not
  // recorded while VALID is set.
  task automatic test_error_registers();
    logic [LineW-1:0] first_line = directed_line(5, 800);
    logic [LineW-1:0] second_line = directed_line(6, 801);
    logic [RegW-1:0] expected_addr;
    int latency;
    store_now(first_line, 3'd5, 8'h06);
    wait_until_quiet("after a misaligned store");
    if (err_irq) tb_error("err_irq_o high with ERR_IRQ_EN 0");
    reg_expect(RegErrStatus, 64'h8, "ERR_STATUS after a misaligned store");
    expected_addr = {1'b1, 5'h0, 2'd3, {first_line, 3'd5, 3'b000}};
    reg_expect(RegErrAddr, expected_addr, "ERR_ADDR after a misaligned store");
    store_now(second_line, 3'd2, 8'h00);
    wait_until_quiet("after a second misaligned store");
    reg_expect(RegErrAddr, expected_addr, "ERR_ADDR keeps the first error while VALID");

    // the dropped stores left the lines alone
    core_load(first_line, 0, latency);
    core_load(second_line, 0, latency);

    // interrupt enable, then W1C of the cause
    irq_after_write(RegControl, ControlReset | 64'h1_0000, 1'b0, 1'b1, "enabling the interrupt");
    reg_write(RegErrStatus, 64'h0);
    reg_expect(RegErrStatus, 64'h8, "ERR_STATUS after writing 0");
    irq_after_write(RegErrStatus, 64'h8, 1'b1, 1'b0, "clearing MISALIGNED_STORE");
    reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after W1C");
    reg_expect(RegErrAddr, expected_addr, "ERR_ADDR after clearing the cause only");

    // clearing VALID lets the next error in
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    reg_expect(RegErrAddr, 64'h0, "ERR_ADDR after clearing VALID");
    store_now(second_line, 3'd7, 8'h81);
    wait_until_quiet("after a third misaligned store");
    reg_expect(RegErrAddr, {1'b1, 5'h0, 2'd3, {second_line, 3'd7, 3'b000}},
               "ERR_ADDR after the next misaligned store");
    if (!err_irq) tb_error("err_irq_o low with MISALIGNED_STORE set and enabled");
    irq_after_write(RegControl, ControlReset, 1'b1, 1'b0, "disabling the interrupt");
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    expect_at_least("misaligned stores sent", u_store.misaligned_sent, 3);
  endtask

  // A store misses, its ReadUnique is answered with the error flag, and the store is dropped.
  task automatic test_store_lost(int unsigned rounds);
    logic [RegW-1:0] value;
    longint unsigned error_fills = u_home.error_fills;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 11) % NumSets, 900 + r);
      longint unsigned start = cycle;
      int latency;
      reg_write(RegErrStatus, 64'hf);
      reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
      u_home.error_next_read = 1'b1;
      u_home.hold_dat = 1'b1;
      store_now(line, 3'(r), 8'hff);
      if (r % 2 == 1) store_now(line, 3'(r + 1), 8'h02);
      while (u_home.dat_ready() < 0) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("no fill for line %h", line));
          break;
        end
      end
      repeat (20) @(posedge clk);
      u_home.hold_dat = 1'b0;
      wait_until_quiet("after a fill error under stores");
      if (u_home.error_next_read) tb_error("the error fill was never sent");
      reg_expect(RegErrStatus, 64'h6, "ERR_STATUS after a fill error with stores waiting");
      reg_read(RegErrAddr, value);
      reg_checks++;
      if (value[63] != 1'b1 || value[55:0] != {line, 6'h0} || !(value[57:56] inside {2'd1, 2'd2}))
        tb_error($sformatf("ERR_ADDR %h after a fill error for line %h", value, line));
      core_load(line, 0, latency);
    end
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    expect_at_least("error fills for lines with stores waiting", u_home.error_fills - error_fills,
                    rounds);
  endtask

  // A Comp for an MSHR with no upgrade sets PROTOCOL and records no address.
  task automatic test_protocol_error();
    gl_rsp_in_flit_t flit;
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    wait_until_quiet("before a stray flit");
    flit.op  = RspComp;
    flit.txn = TxnW'(3);

    // the cache's own assertion on the stray flit is expected, so assertions pause around it
    $assertoff;
    u_home.stray_rsp.push_back(flit);
    repeat (40) @(posedge clk);
    $asserton;
    reg_expect(RegErrStatus, 64'h1, "ERR_STATUS after a Comp for an idle MSHR");
    reg_expect(RegErrAddr, 64'h0, "ERR_ADDR after a protocol error");
    if (err_irq) tb_error("err_irq_o high with ERR_IRQ_EN 0");
    irq_after_write(RegControl, ControlReset | 64'h1_0000, 1'b0, 1'b1, "enabling the interrupt");
    reg_write(RegErrStatus, 64'h2);
    reg_expect(RegErrStatus, 64'h1, "ERR_STATUS after clearing another bit");
    if (!err_irq) tb_error("err_irq_o low with PROTOCOL set and enabled");
    irq_after_write(RegErrStatus, 64'h1, 1'b1, 1'b0, "clearing PROTOCOL");
    reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after clearing PROTOCOL");
    reg_write(RegControl, ControlReset);
  endtask

  // MICRO-TAGS AND HIT LATENCY
  // Each line gets its own virtual page, with hash bits unlike its physical page and unique in
  // its set. The first hit after a fill must be predicted.
  task automatic test_first_hit_predicted(int unsigned sets, bit wp_off, bit check_first);
    int unsigned counts[16];
    int unsigned lines = 0;
    for (int s = 0; s < int'(sets); s++) begin
      for (int i = 0; i < int'(Cfg.NumWays); i++) begin
        logic [LineW-1:0] line = directed_line((s * 9 + 3) % NumSets, 1000 + s * 32 + i);
        logic [VpnW-1:0] vpn;
        logic [UtagW-1:0] hash = UtagW'(8'h11 * (i + 1) + s);
        int fill_latency;
        int hit_latency;
        vpn[15:8] = 8'(line[SetW+:8] + 8'h5b);
        vpn[7:0] = vpn[15:8] ^ hash;
        u_core.va_pages[line[LineW-1:SetW]] = vpn;
        core_load(line, i % NumPipes, fill_latency);
        wait_until_quiet("after a fill");
        core_load(line, i % NumPipes, hit_latency);
        if (check_first && hit_latency >= 0 && hit_latency < 16) counts[hit_latency]++;
        lines++;
        if (check_first && hit_latency != (wp_off ? 4 : 3))
          tb_error($sformatf("first hit on line %h after its fill took %0d cycles, expected %0d",
                             line, hit_latency, wp_off ? 4 : 3));
        core_load(line, (i + 1) % NumPipes, hit_latency);
        if (hit_latency >= 0 && hit_latency < 16) counts[hit_latency]++;
        if (hit_latency != (wp_off ? 4 : 3))
          tb_error($sformatf("second hit on line %h took %0d cycles, expected %0d", line,
                             hit_latency, wp_off ? 4 : 3));
      end
    end
    for (int i = 0; i < 16; i++)
      if (counts[i] != 0)
        $display("[tb] hits without a bank conflict, WP_EN %0d: latency %0d cycles, %0d loads",
                 !wp_off, i, counts[i]);
    expect_at_least("lines filled and hit", lines, sets * Cfg.NumWays);
  endtask

  // A mispredicted hit, then the same load again, then WP_EN 0.
  task automatic test_hit_latency();
    logic [LineW-1:0] line = directed_line(33, 1200);
    logic [PpnW-1:0] page = line[LineW-1:SetW];
    int latency;
    u_core.va_pages[page] = 16'h1234;
    core_load(line, 0, latency);
    wait_until_quiet("after a fill");
    u_core.va_pages[page] = 16'h4321;
    core_load(line, 0, latency);
    $display("[tb] hit under a second virtual page: %0d cycles", latency);
    if (latency != 3 && latency != 4) tb_error($sformatf("hit took %0d cycles", latency));

    // a mispredicted hit trains its way, so the same load then hits at 3 cycles
    if (latency == 4) begin
      core_load(line, 0, latency);
      $display("[tb] same load repeated: %0d cycles", latency);
      if (latency != 3) tb_error($sformatf("repeated hit took %0d cycles, expected 3", latency));
    end
  endtask

  // R3: MISPREDICTED HIT MEETS A COMMITTED STORE
  // The line is shared with a peer and the home leaves the store's Upgrade unread, so the store
  // stays in the store buffer while loads to its word hit the line. Even rounds run with WP_EN 0.
  // Odd rounds keep the predictor on and give each load the hash just written into the other
  // line's way, which makes the prediction point at that way.
  task automatic word_load(logic [LineW-1:0] line, int unsigned offset, gl_size_e size,
                           output int latency);
    u_core.script_offsets.push_back(int'(offset));
    u_core.script_sizes.push_back(size);
    core_load(line, 0, latency);
  endtask

  function automatic logic [VpnW-1:0] page_with_hash(logic [LineW-1:0] line,
                                                     logic [UtagW-1:0] hash);
    logic [VpnW-1:0] vpn;
    vpn[15:8] = 8'(line[SetW+:8] + 8'h5b);
    vpn[7:0]  = vpn[15:8] ^ hash;
    return vpn;
  endfunction

  task automatic test_mispredict_forward(int unsigned rounds);
    longint unsigned slow_forwarded = 0;
    longint unsigned slow_forwarded_wp = 0;
    longint unsigned loads = 0;
    gl_size_e sizes[4] = '{SizeD, SizeW, SizeH, SizeB};
    for (int r = 0; r < int'(rounds); r++) begin
      bit wp_on = r % 2 == 1;
      int unsigned set = (r * 5 + 2) % NumSets;
      logic [LineW-1:0] line = directed_line(set, 1400 + r);
      logic [LineW-1:0] other = directed_line(set, 1440 + r);
      logic [2:0] word = 3'(r * 3);
      logic [7:0] mask = (r % 4 < 2) ? 8'hff : 8'hf0;
      longint unsigned start = cycle;
      int latency;
      reg_write(RegControl, wp_on ? ControlReset : ControlReset & ~64'h1);

      // line in S beside a second line of the set
      u_core.va_pages[line[LineW-1:SetW]] = page_with_hash(line, 8'(8'h20 + r));
      u_core.va_pages[other[LineW-1:SetW]] = page_with_hash(other, 8'(8'h60 + r));
      share_line(line);
      core_load(other, 0, latency);
      wait_until_quiet("after filling the other line");

      // store held in the store buffer
      u_home.hold_req = 1'b1;
      store_now(line, word, mask);
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
        @(posedge clk);
        if (cycle > start + 4000) begin
          tb_error($sformatf("no Upgrade for line %h after a store to it in S", line));
          break;
        end
      end

      // loads of every size across the stored word
      for (int i = 0; i < 16; i++) begin
        gl_size_e size = sizes[i % 4];
        int unsigned bytes = 1 << int'(size);
        int unsigned offset = (i / 4 * bytes) % 8;
        logic [7:0] touched = 8'(((1 << bytes) - 1) << offset);
        if (wp_on) begin
          logic [UtagW-1:0] hash = 8'(8'h90 + r * 16 + i);
          u_core.va_pages[other[LineW-1:SetW]] = page_with_hash(other, hash);
          core_load(other, 0, latency);
          u_core.va_pages[line[LineW-1:SetW]] = page_with_hash(line, hash);
        end
        word_load(line, {word, 3'(offset)}, size, latency);
        loads++;
        if (sb_empty) tb_error($sformatf("store to line %h left the store buffer early", line));
        if (latency == 4 && (touched & mask) != 0) begin
          slow_forwarded++;
          if (wp_on) slow_forwarded_wp++;
        end
      end
      u_home.hold_req = 1'b0;
      wait_until_quiet("after loads beside a held store");
    end
    reg_write(RegControl, ControlReset);
    $display("[tb] loads on the 4-cycle path that met forwarded bytes: %0d of %0d (%0d with WP_EN 1)",
             slow_forwarded, loads, slow_forwarded_wp);
    expect_at_least("mispredicted hits that met forwarded bytes", slow_forwarded, 1);
  endtask

  // R16: UPGRADING LINE IS NEVER A VICTIM
  // The home grants the Upgrade but keeps its Comp back while misses fill every way of the set
  // more than once. The line must still hit, and the Comp must then find it.
  task automatic test_upgrade_line_not_victim(int unsigned rounds);
    longint unsigned comps = u_home.upgrades_comp;
    longint unsigned with_data = u_home.dirty_snoops;
    reg_write(RegErrStatus, 64'hf);
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned set = (r * 7 + 5) % NumSets;
      logic [LineW-1:0] line = directed_line(set, 1500 + r * 64);
      logic [2:0] word = 3'(r);
      longint unsigned start = cycle;
      int latency;
      share_line(line);
      u_home.hold_comp = 1'b1;
      store_now(line, word, (r % 2 == 0) ? 8'hff : 8'h30);
      while (u_home.comp_held.size() == 0) begin
        @(posedge clk);
        if (cycle > start + 4000) begin
          tb_error($sformatf("no Upgrade granted for line %h", line));
          break;
        end
      end

      // misses to the set pick victims around the pinned way
      for (int i = 0; i < int'(Cfg.NumWays) + 3; i++)
        core_load(directed_line(set, 1500 + r * 64 + 1 + i), i % NumPipes, latency);
      core_load(line, 0, latency);
      directed_checks++;
      if (latency < 0 || latency > 4)
        tb_error($sformatf("line %h with its Comp held did not hit (latency %0d)", line, latency));

      u_home.hold_comp = 1'b0;
      wait_until_quiet("after the held Comp");
      word_load(line, {word, 3'b000}, SizeD, latency);
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the upgraded line");
    end
    reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after Comps held past victim choices");
    expect_at_least("Upgrades answered by Comp", u_home.upgrades_comp - comps, rounds);
    expect_at_least("upgraded lines taken with their data", u_home.dirty_snoops - with_data,
                    rounds);
  endtask

  // DISPATCH
  // Each test runs in its own process, which keeps each one's inlined steps apart.
  bit directed_go;
  bit directed_done;
  int unsigned rounds;

  `define GL_DIRECTED(name, body) \
  initial begin \
    wait (directed_go); \
    if (test == name) begin \
      body; \
      directed_done = 1'b1; \
    end \
  end

  `GL_DIRECTED("upgrade_snoop_converts", test_upgrade_snoop_converts(rounds))
  `GL_DIRECTED("upgrade_o_snpunique", test_upgrade_o_snpunique(rounds))
  `GL_DIRECTED("store_joins_shared_fill", test_store_joins_shared_fill(rounds))
  `GL_DIRECTED("store_meets_snpunique", test_store_meets_snpunique())
  `GL_DIRECTED("install_meets_store_lock", test_install_meets_store_lock(rounds))
  `GL_DIRECTED("comp_then_snoop_busy", test_comp_then_snoop(rounds))
  `GL_DIRECTED("snoop_hits_queued_victim", test_snoop_hits_victim(rounds))
  `GL_DIRECTED("dirty_snoops_starved", test_dirty_snoops_starved(rounds))
  `GL_DIRECTED("registers", test_register_map())
  `GL_DIRECTED("error_registers", test_error_registers())
  `GL_DIRECTED("store_lost", test_store_lost(rounds))
  `GL_DIRECTED("protocol_error", test_protocol_error())
  `GL_DIRECTED("first_hit_predicted", test_first_hit_predicted(rounds, 1'b0, 1'b1); test_hit_latency())
  `GL_DIRECTED("hit_latency_wp_off", test_hit_latency_wp_off())
  `GL_DIRECTED("mispredict_forward", test_mispredict_forward(rounds))
  `GL_DIRECTED("upgrade_line_not_victim", test_upgrade_line_not_victim(rounds))

  task automatic test_hit_latency_wp_off();
    test_first_hit_predicted(1, 1'b0, 1'b0);
    reg_write(RegControl, ControlReset & ~64'h1);
    reg_expect(RegControl, ControlReset & ~64'h1, "CONTROL with WP_EN 0");
    test_first_hit_predicted(rounds, 1'b1, 1'b1);
  endtask

  task automatic run_directed();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!(test inside {"upgrade_snoop_converts", "upgrade_o_snpunique", "store_joins_shared_fill",
                       "store_meets_snpunique", "install_meets_store_lock",
                       "comp_then_snoop_busy", "snoop_hits_queued_victim", "dirty_snoops_starved",
                       "registers",
                       "error_registers", "store_lost", "protocol_error", "first_hit_predicted",
                       "hit_latency_wp_off", "mispredict_forward",
                       "upgrade_line_not_victim"})) begin
      tb_error($sformatf("no directed test named %s", test));
      finish_test();
    end
    directed_go = 1'b1;
    start = cycle;
    while (!directed_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_until_quiet("at the end of the directed test");
    if (directed_checks == 0 && reg_checks == 0) tb_error("the directed test checked nothing");
  endtask
