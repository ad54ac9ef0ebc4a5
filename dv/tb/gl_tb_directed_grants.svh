  // GRANT AND SNOOP PROBES
  // the answer to the latest snoop of the line that reached the cache after the cycle given
  function automatic bit snoop_answer(logic [LineW-1:0] line, longint unsigned after,
                                      output gl_moesi_e state, output bit data);
    for (int i = u_home.snoop_log.size() - 1; i >= 0; i--) begin
      if (u_home.snoop_log[i].line == line && u_home.snoop_log[i].sent > after) begin
        state = u_home.snoop_log[i].answer;
        data  = u_home.snoop_log[i].answer_data;
        return 1'b1;
      end
    end
    state = MoesiI;
    data  = 1'b0;
    return 1'b0;
  endfunction

  task automatic expect_snoop_answer(logic [LineW-1:0] line, longint unsigned after,
                                     gl_moesi_e state, bit data, string what);
    gl_moesi_e seen_state;
    bit seen_data;
    directed_checks++;
    if (!snoop_answer(line, after, seen_state, seen_data))
      tb_error($sformatf("%s: no answer to a snoop of line %h", what, line));
    else if (seen_state != state || seen_data != data)
      tb_error($sformatf("%s: snoop of line %h answered %s data %0d, expected %s data %0d", what,
                         line, state_name(seen_state), seen_data, state_name(state), data));
  endtask

  // a snoop of the home's own, answered and drained
  task automatic probe_snoop(logic [LineW-1:0] line, gl_snp_op_e op, gl_moesi_e state, bit data,
                             string what);
    longint unsigned mark = cycle;
    snoop_cache(line, op);
    wait_until_quiet({"after a snoop ", what});
    expect_snoop_answer(line, mark, state, data, what);
  endtask

  // A store probes the state installed: no request in E or M, an Upgrade in S or O.
  task automatic probe_store(logic [LineW-1:0] line, gl_moesi_e installed, int unsigned r,
                             string what);
    int unsigned upgrades = u_home.req_count(line, ReqUpgrade);
    int unsigned uniques = u_home.req_count(line, ReqReadUnique);
    bit upgrade = installed inside {MoesiS, MoesiO};
    store_now(line, 3'(r), 8'hf0);
    wait_until_quiet({"after a store ", what});
    expect_requests(line, ReqUpgrade, upgrades, upgrade ? 1 : 0, {"store ", what});
    expect_requests(line, ReqReadUnique, uniques, 0, {"store ", what});
  endtask

  // loads on alternate halves of the line, the first of them picking the critical beat
  task automatic half_loads(logic [LineW-1:0] line, bit upper);
    int unsigned offsets[3] = '{8, 40, 16};
    for (int i = 0; i < 3; i++) begin
      u_core.script_offsets.push_back(int'(offsets[i]) ^ (upper ? 32 : 0));
      u_core.script_sizes.push_back(SizeD);
    end
    target_loads(line, 3);
  endtask

  // one access that misses: loads (0), a store (1), an AMO (2)
  task automatic miss_access(logic [LineW-1:0] line, int unsigned kind, int unsigned r,
                             gl_status_e amo_status, string what);
    gl_tb_amo_item item;
    case (kind)
      0: begin
        half_loads(line, r[0]);
        wait_loads_answered({"after ", what});
      end
      1: store_now(line, 3'(r), 8'hff);
      default: begin
        amo_expect(AmoAdd, 1'b1, word_pa(line, 8 * (r % 8)), 64'(r + 3), amo_status,
                   {"AMO after ", what}, item);
      end
    endcase
  endtask

  // GRANTS THAT DIFFER BETWEEN THE BEATS
  // The first beat decides what is installed and the second only sets PROTOCOL. Each row names
  // the access, the two grants and the state the first grant installs for that read. Rows with
  // an unusable second grant come last, so a hang there does not hide the others.
  typedef struct {
    int unsigned kind;
    gl_moesi_e   first;
    logic [2:0]  second;
    gl_moesi_e   installed;
  } split_row_t;

  task automatic test_grant_beats_differ(int unsigned rounds);
    split_row_t rows[10] = '{
        '{0, MoesiS, 3'(MoesiE), MoesiS},
        '{0, MoesiE, 3'(MoesiS), MoesiE},
        '{0, MoesiE, 3'(MoesiM), MoesiE},
        '{0, MoesiM, 3'(MoesiE), MoesiO},
        '{1, MoesiE, 3'(MoesiS), MoesiE},
        '{2, MoesiM, 3'(MoesiS), MoesiM},
        '{1, MoesiS, 3'(MoesiM), MoesiS},
        '{0, MoesiS, 3'd7, MoesiS},
        '{1, MoesiM, 3'(MoesiI), MoesiM},
        '{2, MoesiE, 3'd6, MoesiE}
    };
    int unsigned saved_latency = u_home.fill_latency;
    u_home.fill_latency = 40;
    u_home.snoop_log_on = 1'b1;
    for (int r = first_round; r < int'(rounds); r++) begin
      split_row_t row = rows[r%10];
      logic [LineW-1:0] line = directed_line((r * 5 + 6) % NumSets, 2700 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned errors_before = u_core.errors_seen;
      int unsigned uniques_before = u_home.req_count(line, ReqReadUnique);
      int unsigned upgrades_before = u_home.req_count(line, ReqUpgrade);
      string what = $sformatf("grants %s then %0d to a %s", state_name(row.first), row.second,
                              (row.kind == 0) ? "ReadShared" : "ReadUnique");
      clear_errors();
      arm_grant(line, row.first, 1'b0);
      u_home.bad_grant_second = row.second;
      miss_access(line, row.kind, r, LdOk, what);
      wait_until_quiet({"after ", what});
      expect_grant_sent(sent_before, what);
      expect_protocol_only(what);
      directed_checks++;
      if (u_core.errors_seen != errors_before)
        tb_error($sformatf("%s: %0d loads answered ERROR", what, u_core.errors_seen - errors_before));

      // what REQ and the snoops show of the state installed
      if (row.kind == 0) begin
        expect_requests(line, ReqReadUnique, uniques_before, 0, what);
        expect_requests(line, ReqUpgrade, upgrades_before, 0, what);
        if (row.installed == MoesiO) begin
          probe_snoop(line, SnpShared, MoesiO, 1'b1, {"of the line installed in O after ", what});
          probe_store(line, MoesiO, r, {"to the line left in O after ", what});
        end else begin
          probe_store(line, row.installed, r, {"to the line installed after ", what});
        end
      end else begin
        expect_requests(line, ReqReadUnique, uniques_before, 1, what);
        expect_requests(line, ReqUpgrade, upgrades_before, row.installed == MoesiS ? 1 : 0,
                        {"target after ", what});
      end
      reg_expect(RegErrStatus, 64'h0, {"ERR_STATUS after the probes of ", what});

      // the stores made the line M wherever it was installed
      probe_snoop(line, SnpUnique, MoesiI, 1'b1, {"of the written line after ", what});
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("CompData with differing grants sent", u_home.bad_grants_sent,
                    rounds - first_round);
  endtask

  // ERROR FLAG ON ONE BEAT
  // A CompData with the error flag on either beat installs nothing, and its grant is not
  // checked. Every load of the flagged half gets ERROR. A load of the other half may be answered
  // with data when its beat came first and was clean. Each grant code takes six rounds, every
  // access with either beat flagged, and the codes that never fit come last.
  task automatic test_error_one_beat(int unsigned rounds);
    logic [2:0] codes[4] = '{3'(MoesiE), 3'(MoesiM), 3'(MoesiI), 3'd7};
    int unsigned saved_latency = u_home.fill_latency;
    u_home.fill_latency = 40;
    u_home.snoop_log_on = 1'b1;
    for (int r = first_round; r < int'(rounds); r++) begin
      int unsigned kind = r % 3;
      int unsigned flagged = (r / 3) % 2;
      logic [2:0] code = codes[(r/6)%4];
      logic [LineW-1:0] line = directed_line((r * 5 + 9) % NumSets, 2800 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned errors_before = u_core.errors_seen;
      longint unsigned mark;
      int unsigned reads_before = reads_of(line);
      logic [RegW-1:0] value;
      int latency;
      string what = $sformatf("error flag on beat %0d in sending order, grant code %0d", flagged,
                              code);
      clear_errors();
      arm_grant(line, code, 1'b1);
      u_home.bad_error_beat = int'(flagged);
      miss_access(line, kind, r, LdError, what);
      wait_until_quiet({"after ", what});
      expect_grant_sent(sent_before, what);

      // FILL, and STORE_LOST for a store, never PROTOCOL
      reg_expect(RegErrStatus, (kind == 1) ? 64'h6 : 64'h2, {"ERR_STATUS after ", what});
      reg_read(RegErrAddr, value);
      reg_checks++;
      if (value[63] != 1'b1 || value[55:0] != {line, 6'h0} || !(value[57:56] inside {2'd1, 2'd2}))
        tb_error($sformatf("ERR_ADDR %h after %s for line %h", value, what, line));
      if (kind == 0)
        expect_at_least({"loads answered ERROR after ", what}, u_core.errors_seen - errors_before,
                        (flagged == 0) ? 3 : 1);
      reg_write(RegErrStatus, 64'hf);
      reg_write(RegErrAddr, 64'h8000_0000_0000_0000);

      // nothing installed: a snoop finds nothing and the next load reads the line again
      expect_dir_state(line, MoesiI, {"after ", what});
      mark = cycle;
      while (!u_home.absent_snoop(line, gl_snp_op_e'(r % 3))) begin
        @(posedge clk);
        if (waited_too_long(mark, "line never free for a snoop")) give_up();
      end
      wait_until_quiet({"after a snoop of the line after ", what});
      expect_snoop_answer(line, mark, MoesiI, 1'b0, {"line not installed after ", what});
      core_load(line, 0, latency);
      directed_checks++;
      if (reads_of(line) - reads_before != 2)
        tb_error($sformatf("%s: %0d reads for line %h, expected 2 with the load after it", what,
                           reads_of(line) - reads_before, line));
      reg_expect(RegErrStatus, 64'h0, {"ERR_STATUS after the line was read again, ", what});
      if (u_home.dut_state(line) != MoesiI) snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the line back");
    end
    u_home.fill_latency = saved_latency;
    expect_at_least("CompData with the error flag on one beat sent", u_home.bad_grants_sent,
                    rounds - first_round);
  endtask

  // COMP BEFORE ANY BEAT
  // The home answers a read with Comp and sends no CompData. The MSHR takes it as a grant error:
  // CompAck, nothing installed, loads answered ERROR, and stores and AMOs woken to ask again.
  // Round kinds are loads, a store, an AMO and a converted upgrade.
  task automatic test_grant_comp_early(int unsigned rounds);
    u_home.snoop_log_on = 1'b1;
    for (int r = first_round; r < int'(rounds); r++) begin
      int unsigned kind = r % 4;
      logic [LineW-1:0] line = directed_line((r * 5 + 12) % NumSets, 2900 + r);
      longint unsigned sent_before = u_home.bad_grants_sent;
      longint unsigned acked_before = u_home.bad_grant_acked;
      longint unsigned errors_before = u_core.errors_seen;
      longint unsigned mark;
      int unsigned reads_before;
      int unsigned uniques_before;
      int unsigned upgrades_before;
      int latency;
      string what = "Comp for a ReadUnique";
      if (kind == 0) what = "Comp for a ReadShared";
      if (kind == 3) what = "Comp for a converted Upgrade";
      clear_errors();
      if (kind == 3) share_line(line);
      if (r >= 4 && kind != 3) peer_dirty(line);
      reads_before    = reads_of(line);
      uniques_before  = u_home.req_count(line, ReqReadUnique);
      upgrades_before = u_home.req_count(line, ReqUpgrade);
      if (kind == 3) begin
        // the Upgrade waits unread while a peer upgrades, so the cache's MSHR is converted
        mark = cycle;
        u_home.hold_req = 1'b1;
        u_store.push(line, 3'(r), 8'hff);
        while (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqUpgrade)) begin
          @(posedge clk);
          if (waited_too_long(mark, $sformatf("no Upgrade for line %h in S", line))) give_up();
        end
        peer_asks(TlUpgrade, line);
        wait_peer_done(line);
        for (int p = 0; p < int'(u_home.num_peers); p++) void'(u_home.peers[p].write(line));
      end
      arm_grant(line, MoesiI, 1'b0);
      u_home.bad_grant_comp = 1'b1;
      if (kind == 3) u_home.hold_req = 1'b0;
      else miss_access(line, kind, r, LdOk, what);
      wait_until_quiet({"after ", what});
      expect_grant_sent(sent_before, what);
      directed_checks++;
      if (u_home.bad_grant_acked == acked_before)
        tb_error($sformatf("%s: no CompAck for line %h", what, line));
      expect_protocol_only(what);

      if (kind == 0) begin
        directed_checks++;
        if (u_core.errors_seen - errors_before != 3)
          tb_error($sformatf("%s: %0d of 3 loads answered ERROR", what,
                             u_core.errors_seen - errors_before));
        expect_dir_state(line, MoesiI, {"after ", what});
        mark = cycle;
        while (!u_home.absent_snoop(line, gl_snp_op_e'(r % 3))) begin
          @(posedge clk);
          if (waited_too_long(mark, "line never free for a snoop")) give_up();
        end
        wait_until_quiet({"after a snoop of the line after ", what});
        expect_snoop_answer(line, mark, MoesiI, 1'b0, {"line not installed after ", what});
        core_load(line, 0, latency);
        directed_checks++;
        if (reads_of(line) - reads_before != 2)
          tb_error($sformatf("%s: %0d reads for line %h, expected 2 with the load after it", what,
                             reads_of(line) - reads_before, line));
      end else begin
        // the woken target asked again with a ReadUnique, whose fill it wrote
        expect_requests(line, ReqReadUnique, uniques_before, (kind == 3) ? 1 : 2,
                        {"target after ", what});
        expect_requests(line, ReqUpgrade, upgrades_before, (kind == 3) ? 1 : 0,
                        {"target after ", what});
        expect_dir_state(line, MoesiE, {"after the target asked again, ", what});
        probe_snoop(line, SnpUnique, MoesiI, 1'b1, {"of the line written after ", what});
      end
      reg_expect(RegErrStatus, 64'h0, {"ERR_STATUS after ", what, " and the probes"});
      if (u_home.dut_state(line) != MoesiI) snoop_cache(line, SnpUnique);
      wait_until_quiet("after taking the line back");
    end
    expect_at_least("Comps sent for reads", u_home.bad_grants_sent, rounds - first_round);
  endtask

  // SNOOP MEETS A WAITING READ
  // The cache holds the line in E, and a peer's read makes the home snoop it. The snoop is held
  // in the fabric while the cache evicts the line with a CBO and misses on it again, so it
  // reaches the MSHR of the new read. The cache must answer I without data, and the read is then
  // served after the peer's. Even rounds snoop with SnpShared and odd rounds with SnpUnique.
  // Rounds 2 and 3 of every four miss with a store.
  task automatic test_read_wait_snoop(int unsigned rounds);
    longint unsigned met = 0;
    u_home.snoop_log_on = 1'b1;
    for (int r = first_round; r < int'(rounds); r++) begin
      bit unique_snoop = r % 2 == 1;
      bit store_miss = r % 4 >= 2;
      gl_req_op_e read_op = store_miss ? ReqReadUnique : ReqReadShared;
      logic [LineW-1:0] line = directed_line((r * 5 + 15) % NumSets, 3000 + r);
      longint unsigned start;
      longint unsigned mark;
      int unsigned reads_before;
      int unsigned evicts_before;
      int latency;
      bit queued;
      bit waiting;
      gl_tb_amo_item item;
      string what = $sformatf("%s meets a %s", unique_snoop ? "SnpUnique" : "SnpShared",
                              store_miss ? "ReadUnique" : "ReadShared");

      core_load(line, 0, latency);
      wait_until_quiet("after a fill in E");
      expect_dir_state(line, MoesiE, "before the peer's read");
      reads_before  = u_home.req_count(line, read_op);
      evicts_before = u_home.req_count(line, ReqEvict);

      // the snoop for the peer's read stays in the fabric
      u_home.hold_snp = 1'b1;
      peer_asks(unique_snoop ? TlReadUnique : TlReadShared, line);
      start = cycle;
      do begin
        @(posedge clk);
        queued = 1'b0;
        foreach (u_home.snp_q[i]) if (u_home.snp_q[i].line == line) queued = 1'b1;
        if (waited_too_long(start, $sformatf("no snoop of line %h for the peer", line))) give_up();
      end while (!queued);

      // the cache evicts the line and misses on it again
      maint_started++;
      amo_expect(AmoCboInval, 1'b0, word_pa(line, 0), '0, LdOk, "CBO inval of a line in E", item);
      if (store_miss) u_store.push(line, 3'(r), 8'hff);
      else core_load_start(line);
      while (u_home.req_count(line, read_op) == reads_before) begin
        @(posedge clk);
        if (waited_too_long(start, $sformatf("no read for line %h after its Evict", line)))
          give_up();
      end
      expect_requests(line, ReqEvict, evicts_before, 1, {"CBO inval before ", what});
      waiting = 1'b0;
      foreach (u_home.dut_reads[txn])
        foreach (u_home.dut_reads[txn][i])
          if (u_home.dut_reads[txn][i].line == line && !u_home.dut_reads[txn][i].data_sent)
            waiting = 1'b1;
      if (waiting) met++;
      mark = cycle;
      u_home.hold_snp = 1'b0;
      if (!store_miss) wait_loads_answered({"after ", what});
      wait_until_quiet({"after ", what});

      // the snoop found only the MSHR, and the read was served after the peer's
      expect_snoop_answer(line, mark, MoesiI, 1'b0, what);
      expect_requests(line, read_op, reads_before, 1, {"read after ", what});
      expect_dir_state(line, store_miss ? MoesiE : MoesiS, {"after the read behind ", what});
      if (store_miss) begin
        probe_snoop(line, SnpUnique, MoesiI, 1'b1, {"of the line written after ", what});
      end else begin
        core_load(line, 1 % NumPipes, latency);
        directed_checks++;
        if (latency < 0 || latency > 4)
          tb_error($sformatf("load of line %h filled after %s did not hit (%0d)", line, what,
                             latency));
        probe_snoop(line, SnpUnique, MoesiI, 1'b0, {"of the shared line after ", what});
      end
    end
    expect_at_least("snoops released onto a read waiting for its data", met, rounds - first_round);
  endtask
