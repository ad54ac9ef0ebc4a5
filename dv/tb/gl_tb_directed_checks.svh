  // CHECK STEPS
  int unsigned check_wait_limit = 4000;

  function automatic bit waited_too_long(longint unsigned start, string what);
    if (cycle <= start + check_wait_limit) return 1'b0;
    tb_error($sformatf("%s after %0d cycles;%s", what, check_wait_limit, u_home.busy_reason()));
    return 1'b1;
  endfunction

  // loads to one line on alternate ports, issued together so the later ones join the miss
  task automatic target_loads(logic [LineW-1:0] line, int unsigned count);
    ensure_line(line);
    for (int i = 0; i < int'(count); i++) begin
      u_core.script_lines.push_back(line);
      u_core.script_ports.push_back(i % NumPipes);
    end
    u_core.num_loads = u_core.in_queue + count;
  endtask

  task automatic wait_loads_answered(string when);
    longint unsigned start = cycle;
    while (!(u_core.in_queue >= u_core.num_loads && u_core.done())) begin
      @(posedge clk);
      if (waited_too_long(start, {"loads not answered ", when})) give_up();
    end
  endtask

  task automatic wait_read_taken(logic [LineW-1:0] line, int unsigned reads_before);
    longint unsigned start = cycle;
    while (!(u_home.reads_of_line.exists(line) && u_home.reads_of_line[line] > reads_before)) begin
      @(posedge clk);
      if (waited_too_long(start, $sformatf("no read for line %h", line))) give_up();
    end
  endtask

  function automatic int unsigned reads_of(logic [LineW-1:0] line);
    return u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;
  endfunction

  task automatic clear_errors();
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    reg_expect(RegErrStatus, 64'h0, "ERR_STATUS before a grant fault");
  endtask

  // the peer that holds the line in the state given, -1 for none
  function automatic int peer_in(logic [LineW-1:0] line, gl_moesi_e state);
    for (int p = 0; p < int'(u_home.num_peers); p++)
      if (u_home.peers[p].get_state(line) == state) return p;
    return -1;
  endfunction

  // a peer takes the line unique and writes it, so it holds dirty data in M
  task automatic peer_dirty(logic [LineW-1:0] line);
    peer_asks(TlReadUnique, line);
    wait_peer_done(line);
    for (int p = 0; p < int'(u_home.num_peers); p++) void'(u_home.peers[p].write(line));
    wait_peers_idle("after a peer took a line in M");
    if (peer_in(line, MoesiM) < 0) tb_error($sformatf("no peer holds line %h in M", line));
  endtask

  task automatic arm_grant(logic [LineW-1:0] line, logic [2:0] code, bit error);
    u_home.bad_grant_line   = line;
    u_home.bad_grant_code   = code;
    u_home.bad_grant_second = code;
    u_home.bad_grant_error  = error;
    u_home.bad_error_beat   = -1;
    u_home.bad_grant_comp   = 1'b0;
    u_home.bad_grant_armed  = 1'b1;
  endtask

  task automatic expect_grant_sent(longint unsigned sent_before, string what);
    directed_checks++;
    if (u_home.bad_grant_armed || u_home.bad_grants_sent != sent_before + 1)
      tb_error($sformatf("%s: the home never sent the planned grant", what));
    u_home.bad_grant_armed = 1'b0;
  endtask

  // PROTOCOL alone, and no address, since a grant check records none
  task automatic expect_protocol_only(string what);
    reg_expect(RegErrStatus, 64'h1, {"ERR_STATUS after ", what});
    reg_expect(RegErrAddr, 64'h0, {"ERR_ADDR after ", what});
    reg_write(RegErrStatus, 64'h1);
  endtask

  task automatic expect_dir_state(logic [LineW-1:0] line, gl_moesi_e state, string what);
    directed_checks++;
    if (u_home.dut_state(line) != state)
      tb_error($sformatf("%s: the directory lists line %h in %s for the cache, expected %s", what,
                         line, state_name(u_home.dut_state(line)), state_name(state)));
  endtask

  task automatic expect_requests(logic [LineW-1:0] line, gl_req_op_e op, int unsigned count_before,
                                 int unsigned added, string what);
    int unsigned seen = u_home.req_count(line, op) - count_before;
    directed_checks++;
    if (seen != added)
      tb_error($sformatf("%s: %0d requests of op %0d for line %h, expected %0d", what, seen,
                         int'(op), line, added));
  endtask

  // M TO A READSHARED
  // The home serves a load miss as a ReadUnique and grants M. The cache must set PROTOCOL, answer
  // the loads, and install O, which answers a SnpShared with data and makes a store send an
  // Upgrade. Rounds differ in who held the line before and in the probe that follows.
  task automatic test_grant_m_to_readshared(int unsigned rounds);
    int unsigned saved_latency = u_home.fill_latency;
    longint unsigned comps = u_home.upgrades_comp;
    u_home.fill_latency = 40;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned kind = r % 4;
      logic [LineW-1:0] line = directed_line((r * 7 + 1) % NumSets, 2000 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned acked_before = u_home.bad_grant_acked;
      longint unsigned start;
      int unsigned reads_before = reads_of(line);
      int unsigned upgrades_before;
      int unsigned uniques_before = u_home.req_count(line, ReqReadUnique);
      longint unsigned dirty_before;
      clear_errors();
      case (kind)
        0, 3: peer_dirty(line);
        2: begin
          peer_asks(TlReadShared, line);
          wait_peers_idle("after a peer read");
        end
        default: ;
      endcase
      upgrades_before = u_home.req_count(line, ReqUpgrade);
      arm_grant(line, MoesiM, 1'b0);
      target_loads(line, 3);
      if (kind == 3) begin
        // a store joins the ReadShared as a target
        wait_read_taken(line, reads_before);
        store_now(line, 3'(r), 8'hff);
      end

      // a SnpShared as soon as the line is free again, which may meet the fill buffer
      if (kind == 1) begin
        start = cycle;
        while (u_home.bad_grant_acked == acked_before) begin
          @(posedge clk);
          if (waited_too_long(start, "no CompAck for M granted to a ReadShared")) give_up();
        end
        dirty_before = u_home.dirty_snoops;
        snoop_cache(line, SnpShared);
      end
      wait_loads_answered("after M granted to a ReadShared");
      wait_until_quiet("after M granted to a ReadShared");
      expect_grant_sent(sent_before, "M to a ReadShared");
      expect_protocol_only("M granted to a ReadShared");

      // A store tells O from M, and a SnpShared tells O from S or E, but a SnpShared turns M
      // into O, so each round probes in one order only.
      if (kind == 3) begin
        expect_requests(line, ReqUpgrade, upgrades_before, 1, "store target after M to a ReadShared");
        expect_requests(line, ReqReadUnique, uniques_before, 0,
                        "store target after M to a ReadShared");
        expect_dir_state(line, MoesiM, "after the store target's Upgrade");
      end else if (kind == 0) begin
        expect_dir_state(line, MoesiO, "after M granted to a ReadShared");
        store_now(line, 3'(r + 1), 8'hf0);
        wait_until_quiet("after a store to the line installed in O");
        expect_requests(line, ReqUpgrade, upgrades_before, 1, "store to the line installed in O");
        expect_requests(line, ReqReadUnique, uniques_before, 0, "store to the line installed in O");
        expect_dir_state(line, MoesiM, "after the Upgrade of the line installed in O");
      end else begin
        if (kind == 1) begin
          expect_at_least("SnpShared right after the CompAck answered with data",
                          u_home.dirty_snoops - dirty_before, 1);
        end else begin
          expect_dir_state(line, MoesiO, "after M granted to a ReadShared");
          dirty_before = u_home.dirty_snoops;
          snoop_cache(line, SnpShared);
          wait_until_quiet("after a SnpShared of the line installed in O");
          expect_at_least("SnpShared of the line installed in O answered with data",
                          u_home.dirty_snoops - dirty_before, 1);
        end
        expect_dir_state(line, MoesiO, "after a SnpShared of the line");
        store_now(line, 3'(r + 1), 8'hf0);
        wait_until_quiet("after a store to the line left in O");
        expect_requests(line, ReqUpgrade, upgrades_before, 1, "store to the line left in O");
        expect_dir_state(line, MoesiM, "after the Upgrade of the line left in O");
      end
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after the Upgrade");
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the line back");
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("Upgrades answered by Comp after M granted to a ReadShared",
                    u_home.upgrades_comp - comps, rounds);
  endtask

  // S TO A READUNIQUE
  // The home serves a store's or an AMO's ReadUnique as a ReadShared and grants S. The cache must
  // set PROTOCOL, install S, and send an Upgrade for the woken target. In the round with a peer
  // in O, the Upgrade is held while the peer's copy and a load of the cache are checked.
  task automatic test_grant_s_to_readunique(int unsigned rounds);
    int unsigned saved_latency = u_home.fill_latency;
    longint unsigned comps = u_home.upgrades_comp;
    u_home.fill_latency = 40;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned kind = r % 4;
      logic [LineW-1:0] line = directed_line((r * 7 + 2) % NumSets, 2100 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned acked_before = u_home.bad_grant_acked;
      longint unsigned start;
      int unsigned upgrades_before;
      int unsigned uniques_before;
      int latency;
      gl_tb_amo_item item;
      clear_errors();
      if (kind == 1) peer_dirty(line);
      if (kind == 3) begin
        peer_asks(TlReadShared, line);
        wait_peers_idle("after a peer read");
      end
      upgrades_before = u_home.req_count(line, ReqUpgrade);
      uniques_before  = u_home.req_count(line, ReqReadUnique);
      arm_grant(line, MoesiS, 1'b0);
      case (kind)
        1: begin
          int owner = peer_in(line, MoesiM);
          u_store.push(line, 3'(r), 8'hff);
          start = cycle;
          while (u_home.req_count(line, ReqReadUnique) == uniques_before) begin
            @(posedge clk);
            if (waited_too_long(start, "no ReadUnique for a store")) give_up();
          end
          u_home.hold_req = 1'b1;
          while (!(u_home.bad_grant_acked != acked_before && u_home.req_rx.size() != 0 &&
                   u_home.req_rx[0].op == ReqUpgrade && u_home.req_rx[0].line == line)) begin
            @(posedge clk);
            if (waited_too_long(start, "no Upgrade after S granted to a ReadUnique")) give_up();
          end

          // the peer still owns the line, and the store waits
          directed_checks++;
          if (owner < 0 || u_home.peers[owner].get_state(line) != MoesiO)
            tb_error($sformatf("no peer owns line %h in O while the Upgrade waits", line));
          else if (gl_ref_check_copy(owner + 1, 64'(line), u_home.peers[owner].data[line],
                                     64'(cycle)) != 0)
            tb_error($sformatf("the owner's copy of line %h changed", line));
          if (sb_empty) tb_error($sformatf("the store to line %h was performed in S", line));
          core_load(line, 0, latency);
          if (latency < 0 || latency > 4)
            tb_error($sformatf("load of line %h installed in S did not hit (%0d)", line, latency));
          u_home.hold_req = 1'b0;
        end
        2: begin
          amo_expect(AmoAdd, r[2], word_pa(line, 8 * (r % 8)), 64'd5, LdOk,
                     "AMO whose ReadUnique was granted S", item);
        end
        3: begin
          // loads join once the store's ReadUnique is out, or theirs would go first
          store_now(line, 3'(r), 8'h0f);
          start = cycle;
          while (u_home.req_count(line, ReqReadUnique) == uniques_before) begin
            @(posedge clk);
            if (waited_too_long(start, "no ReadUnique for a store")) give_up();
          end
          target_loads(line, 2);
          wait_loads_answered("that joined a ReadUnique granted S");
        end
        default: store_now(line, 3'(r), 8'hf0);
      endcase
      wait_until_quiet("after S granted to a ReadUnique");
      expect_grant_sent(sent_before, "S to a ReadUnique");
      expect_protocol_only("S granted to a ReadUnique");
      expect_requests(line, ReqReadUnique, uniques_before, 1, "target after S to a ReadUnique");
      expect_requests(line, ReqUpgrade, upgrades_before, 1, "target after S to a ReadUnique");
      expect_dir_state(line, MoesiM, "after the target's Upgrade");
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the line back");
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("Upgrades answered by Comp after S granted to a ReadUnique",
                    u_home.upgrades_comp - comps, rounds);
  endtask

  // S TO A CONVERTED UPGRADE
  // The cache's Upgrade waits unread while a peer upgrades, so the home sees an Upgrade from a
  // non-holder and answers it with CompData, granting S. Even rounds wait with a store, odd rounds
  // with an AMO.
  task automatic test_grant_s_to_converted(int unsigned rounds);
    longint unsigned converted = u_home.upgrades_converted;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 7 + 3) % NumSets, 2200 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned start;
      int unsigned upgrades_before;
      int unsigned uniques_before;
      gl_tb_amo_item item;
      clear_errors();
      share_line(line);
      upgrades_before = u_home.req_count(line, ReqUpgrade);
      uniques_before  = u_home.req_count(line, ReqReadUnique);
      u_home.hold_req = 1'b1;
      if (r % 2 == 0) u_store.push(line, 3'(r), 8'hff);
      else item = u_amo.push(AmoXor, 1'b1, word_pa(line, 8 * (r % 8)), fresh_word(word_pa(line, 0)));
      start = cycle;
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
        @(posedge clk);
        if (waited_too_long(start, $sformatf("no Upgrade for line %h in S", line))) give_up();
      end
      peer_asks(TlUpgrade, line);
      wait_peer_done(line);
      for (int p = 0; p < int'(u_home.num_peers); p++) void'(u_home.peers[p].write(line));
      arm_grant(line, MoesiS, 1'b0);
      u_home.hold_req = 1'b0;
      if (r % 2 == 1) begin
        while (!item.done) begin
          @(posedge clk);
          if (waited_too_long(start, "AMO of a converted upgrade not answered")) give_up();
        end
        amo_checks++;
        if (item.rsp.status != LdOk) tb_error("AMO of a converted upgrade answered ERROR");
      end
      wait_until_quiet("after S granted to a converted upgrade");
      expect_grant_sent(sent_before, "S to a converted upgrade");
      expect_protocol_only("S granted to a converted upgrade");
      expect_requests(line, ReqUpgrade, upgrades_before, 2, "converted upgrade granted S");
      expect_requests(line, ReqReadUnique, uniques_before, 0, "converted upgrade granted S");
      expect_dir_state(line, MoesiM, "after the second Upgrade");
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the line back");
    end
    expect_at_least("Upgrades answered by CompData after a snoop", u_home.upgrades_converted -
                    converted, rounds);
  endtask

  // I, O AND UNUSED CODES
  // A grant that names no state the home could have recorded installs nothing. Loads that joined
  // the read still get its data, a store or AMO sends a new ReadUnique, and a snoop of the line
  // finds nothing. The last two rounds set the error flag as well, which the grant check ignores.
  task automatic test_grant_unusable(int unsigned rounds);
    logic [2:0] codes[5] = '{3'(MoesiI), 3'(MoesiO), 3'd5, 3'd6, 3'd7};
    int unsigned saved_latency = u_home.fill_latency;
    u_home.fill_latency = 40;
    for (int r = 0; r < int'(rounds) + 2; r++) begin
      bit with_error = r >= int'(rounds);
      int unsigned kind = with_error ? r % 2 : r % 3;
      logic [2:0] code = with_error ? ((r % 2 == 0) ? 3'(MoesiM) : 3'd7) : codes[r%5];
      unusable_round(directed_line((r * 7 + 4) % NumSets, 2300 + r), r, code, kind, with_error,
                     r % 2 == 1 && !with_error);
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("grants that do not fit sent", u_home.bad_grants_sent, rounds + 2);
  endtask

  // One code of +grant_code to every kind of read. The ReadUnique rows run first, so a hang on
  // the ReadShared row does not hide them, and the second pass starts with a peer in M.
  task automatic test_grant_code(int unsigned rounds);
    int unsigned kinds[4] = '{1, 2, 3, 0};
    int code;
    int unsigned saved_latency = u_home.fill_latency;
    if (!$value$plusargs("grant_code=%d", code)) code = int'(MoesiI);
    u_home.fill_latency = 40;
    for (int r = first_round; r < int'(rounds); r++)
      unusable_round(directed_line((r * 7 + 5) % NumSets, 2400 + r), r, 3'(code), kinds[r%4],
                     1'b0, r >= 4 && kinds[r%4] != 3);
    u_home.fill_latency = saved_latency;
    expect_at_least($sformatf("grants of code %0d sent", code), u_home.bad_grants_sent,
                    rounds - first_round);
  endtask

  // Kinds: loads (0), a store (1) and an AMO (2), whose reads the grant answers, and a store
  // whose Upgrade a peer's Upgrade has converted (3).
  task automatic unusable_round(logic [LineW-1:0] line, int r, logic [2:0] code,
                                int unsigned kind, bit with_error, bit peer_first);
    longint unsigned sent_before = u_home.bad_grants_sent;
    longint unsigned errors_before = u_core.errors_seen;
    longint unsigned start;
    int unsigned reads_before;
    int unsigned uniques_before;
    int unsigned upgrades_before;
    int latency;
    gl_tb_amo_item item;
    string what = $sformatf("grant code %0d", code);
    if (with_error) what = {what, " with the error flag"};
    if (kind == 3) what = {what, " to a converted upgrade"};
    clear_errors();
    if (peer_first) peer_dirty(line);
    if (kind == 3) share_line(line);
    reads_before    = reads_of(line);
    uniques_before  = u_home.req_count(line, ReqReadUnique);
    upgrades_before = u_home.req_count(line, ReqUpgrade);
    if (kind == 3) begin
      start = cycle;
      u_home.hold_req = 1'b1;
      u_store.push(line, 3'(r), 8'hff);
      while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
        @(posedge clk);
        if (waited_too_long(start, $sformatf("no Upgrade for line %h in S", line))) give_up();
      end
      peer_asks(TlUpgrade, line);
      wait_peer_done(line);
      for (int p = 0; p < int'(u_home.num_peers); p++) void'(u_home.peers[p].write(line));
    end
    arm_grant(line, code, with_error);
    case (kind)
      0: begin
        target_loads(line, 3);
        wait_loads_answered({"after ", what});
      end
      1: store_now(line, 3'(r), 8'hff);
      2: begin
        amo_expect(AmoSwap, 1'b1, word_pa(line, 8 * (r % 8)), fresh_word(word_pa(line, 0)),
                   LdOk, {"AMO after ", what}, item);
      end
      default: u_home.hold_req = 1'b0;
    endcase
    wait_until_quiet({"after ", what});
    expect_grant_sent(sent_before, what);

    // registers: PROTOCOL for a bad grant, FILL and no PROTOCOL with the error flag
    if (with_error) begin
      logic [RegW-1:0] value;
      reg_expect(RegErrStatus, (kind == 0) ? 64'h2 : 64'h6, {"ERR_STATUS after ", what});
      reg_read(RegErrAddr, value);
      reg_checks++;
      if (value[63] != 1'b1 || value[55:0] != {line, 6'h0} || !(value[57:56] inside {2'd1, 2'd2}))
        tb_error($sformatf("ERR_ADDR %h after %s for line %h", value, what, line));
      if (kind == 0)
        expect_at_least("loads answered ERROR", u_core.errors_seen - errors_before, 3);
      reg_write(RegErrStatus, 64'hf);
      reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    end else begin
      expect_protocol_only(what);
    end

    // Nothing installed: a snoop finds nothing, and the next load reads the line again. A woken
    // store or AMO has already asked again with a ReadUnique, which the home granted E.
    if (kind == 0) begin
      expect_dir_state(line, MoesiI, {"after ", what});
      start = cycle;
      while (!u_home.absent_snoop(line, gl_snp_op_e'(r % 3))) begin
        @(posedge clk);
        if (waited_too_long(start, "line never free for a snoop")) give_up();
      end
      wait_until_quiet({"after a snoop of a line not installed after ", what});
      core_load(line, 0, latency);
      expect_at_least({"reads for the line after ", what}, reads_of(line) - reads_before, 2);
    end else if (with_error) begin
      expect_dir_state(line, MoesiI, {"after ", what});
    end else begin
      expect_requests(line, ReqReadUnique, uniques_before, (kind == 3) ? 1 : 2,
                      {"target after ", what});
      expect_requests(line, ReqUpgrade, upgrades_before, (kind == 3) ? 1 : 0,
                      {"target after ", what});
      expect_dir_state(line, MoesiE, {"after the target asked again, ", what});
    end
    reg_expect(RegErrStatus, 64'h0, {"ERR_STATUS after the line was read again, ", what});
    if (u_home.dut_state(line) != MoesiI) snoop_cache(line, SnpUnique);
    wait_until_quiet("after taking the line back");
  endtask

  // MISPREDICTED HIT ALONE
  // Two lines of a fresh set get their own micro-tags at install. A load of the first line
  // through a virtual page that hashes like the second line is then predicted to the second
  // line's way, with WP_EN set and no other load in flight.
  task automatic test_mispredicted_hit(int unsigned rounds);
    int unsigned counts[16];
    int unsigned repeat_counts[16];
    reg_expect(RegControl, ControlReset, "CONTROL with WP_EN set");
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned set = (r * 11 + 7) % NumSets;
      int port = r % NumPipes;
      logic [LineW-1:0] line = directed_line(set, 2600 + r);
      logic [LineW-1:0] other = directed_line(set, 2640 + r);
      logic [UtagW-1:0] own_hash = UtagW'(8'h31 + 2 * r);
      logic [UtagW-1:0] other_hash = UtagW'(8'hb4 + 2 * r);
      logic [PpnW-1:0] page = line[LineW-1:SetW];
      int latency;
      u_core.va_pages[page] = page_with_hash(line, own_hash);
      u_core.va_pages[other[LineW-1:SetW]] = page_with_hash(other, other_hash);
      core_load(line, port, latency);
      core_load(other, port, latency);
      wait_until_quiet("after filling two lines of a set");

      core_load(line, port, latency);
      directed_checks++;
      if (latency != 3)
        tb_error($sformatf("predicted hit on line %h took %0d cycles, expected 3", line, latency));

      // the alias
      u_core.va_pages[page] = page_with_hash(line, other_hash);
      core_load(line, port, latency);
      $display("[tb] mispredicted hit with WP_EN 1 on port %0d: %0d cycles, specification 4",
               port, latency);
      if (latency >= 0 && latency < 16) counts[latency]++;
      directed_checks++;
      if (latency != 4)
        tb_error($sformatf("mispredicted hit on line %h took %0d cycles, expected 4", line,
                           latency));

      // both ways now carry the alias's hash, so the repeat may go either way
      core_load(line, port, latency);
      if (latency >= 0 && latency < 16) repeat_counts[latency]++;
      if (latency != 3 && latency != 4)
        tb_error($sformatf("repeated hit on line %h took %0d cycles", line, latency));
      u_core.va_pages.delete(page);
    end
    for (int i = 0; i < 16; i++) begin
      if (counts[i] != 0)
        $display("[tb] mispredicted hits without a bank conflict, WP_EN 1: latency %0d cycles, %0d loads (specification 4)",
                 i, counts[i]);
      if (repeat_counts[i] != 0)
        $display("[tb] the same loads repeated: latency %0d cycles, %0d loads", i,
                 repeat_counts[i]);
    end
    expect_at_least("mispredicted hits measured", counts[4], rounds);
  endtask

  // RESETS WITH ATOMICS IN FLIGHT
  // With reset_when=atomic, reset r waits for a flush-all that is walking (r % 3 == 0), a CBO
  // (1) or an AMO, LR or SC (2) whose request has transferred, and falls a few cycles later.
  gl_tb_rng atomic_reset_rng;
  int unsigned atomic_resets[3];

  task automatic wait_atomic_reset(int unsigned r);
    int unsigned kind = r % 3;
    int unsigned delay;
    longint unsigned start = cycle;
    string names[3] = '{"a flush-all", "a CBO", "an AMO, LR or SC"};
    if (atomic_reset_rng == null) atomic_reset_rng = new(seed, 41);
    delay = (kind == 0) ? atomic_reset_rng.below(40) : atomic_reset_rng.below(6);
    forever begin
      @(posedge clk);
      check_watchdog();
      if (kind == 0 && flush_watch && cycle >= flush_sent + 3 + delay && st_stop &&
          amo_req_stop && ld_req_stop[0])
        break;
      if (kind != 0 && u_amo.cur != null && u_amo.cur.sent != 0 && !u_amo.cur.done &&
          (u_amo.cur.req.op >= AmoCboClean) == (kind == 1) && cycle >= u_amo.cur.sent + delay)
        break;
      if (cycle > start + 50000) begin
        tb_error($sformatf("reset %0d: never saw %s in flight", r, names[kind]));
        finish_test();
      end
    end
    atomic_resets[kind]++;
    $display("[tb] reset %0d at cycle %0d with %s in flight", r, cycle, names[kind]);
    if (r + 1 == resets)
      $display("[tb] resets with a flush-all in flight %0d, with a CBO %0d, with an AMO, LR or SC %0d",
               atomic_resets[0], atomic_resets[1], atomic_resets[2]);
  endtask

  // DISPATCH
  bit checks_directed_done;
  int first_round;  // a later start, to look at one round after a hang

  `define GL_CHECKS_DIRECTED(name, body) \
  initial begin \
    wait (directed_go); \
    if (test == name) begin \
      body; \
      checks_directed_done = 1'b1; \
    end \
  end

  `GL_CHECKS_DIRECTED("grant_m_to_readshared", test_grant_m_to_readshared(rounds))
  `GL_CHECKS_DIRECTED("grant_s_to_readunique", test_grant_s_to_readunique(rounds))
  `GL_CHECKS_DIRECTED("grant_s_to_converted", test_grant_s_to_converted(rounds))
  `GL_CHECKS_DIRECTED("grant_unusable", test_grant_unusable(rounds))
  `GL_CHECKS_DIRECTED("grant_code", test_grant_code(rounds))
  `GL_CHECKS_DIRECTED("grant_beats_differ", test_grant_beats_differ(rounds))
  `GL_CHECKS_DIRECTED("grant_error_one_beat", test_error_one_beat(rounds))
  `GL_CHECKS_DIRECTED("grant_comp_early", test_grant_comp_early(rounds))
  `GL_CHECKS_DIRECTED("read_wait_snoop", test_read_wait_snoop(rounds))
  `GL_CHECKS_DIRECTED("mispredicted_hit", test_mispredicted_hit(rounds))

  function automatic bit checks_test(string name);
    return name inside {"grant_m_to_readshared", "grant_s_to_readunique", "grant_s_to_converted",
                        "grant_unusable", "grant_code", "grant_beats_differ",
                        "grant_error_one_beat", "grant_comp_early", "read_wait_snoop",
                        "mispredicted_hit"};
  endfunction

  task automatic run_directed_checks();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("first_round=%d", first_round)) first_round = 0;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    directed_go = 1'b1;
    start = cycle;
    while (!checks_directed_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_atomics_quiet("at the end of the directed test");
    if (directed_checks == 0 && reg_checks == 0) tb_error("the directed test checked nothing");
  endtask
