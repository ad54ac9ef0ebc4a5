  bit owed_go;  // a test of this file runs
  bit owed_done;

  localparam int unsigned OwedLines = 6;  // lines snooped with DAT out shut, in each round

  // LINK WATCH
  // Credits and flits of RSP out and DAT out, counted from the last time the link came up, so
  // they give the credits the cache holds on the current link.
  longint unsigned link_ups;
  longint unsigned link_up_cycle;
  bit              link_was_up;
  longint unsigned rsp_credits_link;
  longint unsigned rsp_flits_link;
  longint unsigned dat_credits_link;
  longint unsigned dat_flits_link;

  always @(posedge clk) begin
    bit up;
    up = rst_n && link_req && link_ack;
    if (up && !link_was_up) begin
      link_ups++;
      link_up_cycle = cycle;
      rsp_credits_link = 0;
      rsp_flits_link = 0;
      dat_credits_link = 0;
      dat_flits_link = 0;
    end
    if (up) begin
      if (rsp_out_credit) rsp_credits_link++;
      if (rsp_out_valid) rsp_flits_link++;
      if (dat_out_credit) dat_credits_link++;
      if (dat_out_valid) dat_flits_link++;
    end
    link_was_up = up;
  end

  // KEPT SNOOPS
  // A snoop open at the cache when the home drops the link must stay open at the home, with its
  // id unused, until its SnpResp and SnpData are in. The watch runs at the falling edge, after
  // the home has taken the flits of the rising edge.
  longint unsigned kept_sent[int];  // snoop id -> cycle the kept snoop reached the cache
  logic [LineW-1:0] kept_line[int];
  longint unsigned kept_closed;

  // a kept snoop is complete once the home has logged its SnpResp and any SnpData
  function automatic bit kept_complete(int id);
    foreach (u_home.snoop_log[k]) begin
      if (u_home.snoop_log[k].sent != kept_sent[id] || u_home.snoop_log[k].line != kept_line[id])
        continue;
      return !u_home.snoop_log[k].answer_data || u_home.snoop_log[k].data_cycle != 0;
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    int closed[$];
    closed.delete();
    foreach (kept_sent[id]) begin
      if (snp_valid && int'(snp_flit.snp_id) == id)
        tb_error($sformatf("the home sent snoop id %0d to line %h while the snoop of line %h kept it",
                           id, snp_flit.line, kept_line[id]));
      if (!u_home.dut_snoop.exists(id) || u_home.dut_snoop[id].sent != kept_sent[id]) begin
        if (!kept_complete(id))
          tb_error($sformatf("the home closed snoop %0d of line %h before its answer arrived", id,
                             kept_line[id]));
        closed.push_back(id);
      end
    end
    foreach (closed[i]) begin
      kept_sent.delete(closed[i]);
      kept_line.delete(closed[i]);
      kept_closed++;
    end
  end

  // OWED DATA STEPS
  // Snoop i of a round carries owed_ids[i] to owed_lines[i].
  logic [LineW-1:0] owed_lines[$];
  gl_snp_op_e owed_ops[$];
  int owed_ids[$];
  longint unsigned resps_base[64];
  longint unsigned beats_base[64];

  task automatic owed_round_setup(int unsigned r, int unsigned index_base);
    owed_lines.delete();
    owed_ops.delete();
    owed_ids.delete();
    for (int i = 0; i < int'(OwedLines); i++) begin
      owed_lines.push_back(directed_line((r * 17 + i * 9 + 3) % NumSets, index_base + r * 16 + i));
      owed_ops.push_back(((i + r) % 3 == 2) ? SnpUnique : SnpShared);
      owed_ids.push_back((r * 16 + i * 5 + 1) % 64);
    end
  endtask

  function automatic void mark_counts();
    resps_base = snp_resps_out;
    beats_base = snp_data_out;
  endfunction

  // A snoop with the id given. The line must be free at the home, and the snoop goes to a holder
  // with direct_snoop and otherwise as a snoop of an absent line.
  task automatic snoop_with_id(logic [LineW-1:0] line, gl_snp_op_e op, int id);
    longint unsigned start = cycle;
    bit sent;
    if (u_home.dut_snoop.exists(id)) tb_error($sformatf("snoop id %0d is still open", id));
    forever begin
      u_home.next_snp_id = id;
      if (u_home.dut_state(line) != MoesiI) sent = u_home.direct_snoop(line, op);
      else sent = u_home.absent_snoop(line, op);
      if (sent) break;
      @(posedge clk);
      if (cycle > start + 2000) begin
        tb_error($sformatf("line %h never free for a snoop", line));
        give_up();
      end
    end
    if (!u_home.dut_snoop.exists(id) || u_home.dut_snoop[id].line != line)
      tb_error($sformatf("snoop of line %h did not go out with id %0d", line, id));
  endtask

  function automatic int unsigned answered_of(int unsigned count);
    int unsigned answered = 0;
    for (int i = 0; i < int'(count); i++)
      if (!u_home.dut_snoop.exists(owed_ids[i]) || u_home.dut_snoop[owed_ids[i]].answered)
        answered++;
    return answered;
  endfunction

  task automatic wait_answered(int unsigned count, int unsigned limit, string when);
    longint unsigned start = cycle;
    while (answered_of(OwedLines) < count) begin
      @(posedge clk);
      if (cycle > start + 64'(limit)) begin
        tb_error($sformatf("%0d of %0d snoops answered %0d cycles %s;%s", answered_of(OwedLines),
                           count, limit, when, u_home.busy_reason()));
        give_up();
      end
    end
  endtask

  // The lines of the round are taken in M and snooped with DAT out shut. With hold_answers the
  // home also keeps the RSP out credits, so the SnpResps beyond the credits the cache holds stay
  // in the cache. Returns how many snoops owe data and how many owe their SnpResp.
  task automatic owe_snoop_data(int unsigned r, bit hold_answers, output int unsigned owed,
                                output int unsigned unanswered);
    int unsigned expect_answered = OwedLines;
    longint unsigned start;
    foreach (owed_lines[i]) store_now(owed_lines[i], 3'(i), 8'hff);
    wait_until_quiet("after stores to take the lines in M");
    clear_error_status("before the owed snoops");
    mark_counts();
    snoop_log_start();
    u_home.hold_dat_out = 1'b1;
    u_home.hold_rsp_credit = hold_answers;
    repeat (8) @(posedge clk);
    if (hold_answers) begin
      longint unsigned held = rsp_credits_link - rsp_flits_link;
      if (held < OwedLines) expect_answered = int'(held);
    end
    foreach (owed_lines[i]) begin
      snoop_with_id(owed_lines[i], owed_ops[i], owed_ids[i]);
      repeat (4) @(posedge clk);
    end
    wait_answered(expect_answered, 400, "with DAT out shut");

    // the data of the first lines leaves on the credits the cache holds, then nothing moves
    start = cycle;
    while (dat_credits_link != dat_flits_link) begin
      @(posedge clk);
      if (cycle > start + 400) begin
        tb_error($sformatf("round %0d: the cache still holds %0d DAT out credits", r,
                           dat_credits_link - dat_flits_link));
        break;
      end
    end
    repeat (40) @(posedge clk);
    owed = 0;
    unanswered = 0;
    foreach (owed_ids[i]) begin
      int id = owed_ids[i];
      if (!u_home.dut_snoop.exists(id)) continue;
      if (!u_home.dut_snoop[id].answered) unanswered++;
      if (!u_home.dut_snoop[id].answered || u_home.dut_snoop[id].answer_data) owed++;
    end
    if (u_home.credits[0] != Cfg.SnpInDepth)
      tb_error($sformatf("round %0d: %0d of %0d SNP credits back at the home, so a snoop still waits in the cache",
                         r, u_home.credits[0], Cfg.SnpInDepth));
    expect_at_least($sformatf("round %0d: snoops owing data", r), owed, OwedLines - 2);
    if (hold_answers)
      expect_at_least($sformatf("round %0d: SnpResps kept in the cache", r), unanswered, 1);
    else expect_count($sformatf("round %0d: SnpResps kept in the cache", r), unanswered, 0);
  endtask

  // the answer of each snoop of the round, from the log the home keeps
  task automatic expect_owed_answers(int unsigned r, string when);
    foreach (owed_ids[i]) begin
      gl_moesi_e state = (owed_ops[i] == SnpShared) ? MoesiO : MoesiI;
      bit logged = 1'b0;
      foreach (u_home.snoop_log[k]) begin
        if (u_home.snoop_log[k].line != owed_lines[i]) continue;
        logged = 1'b1;
        directed_checks++;
        if (u_home.snoop_log[k].answer != state || !u_home.snoop_log[k].answer_data)
          tb_error($sformatf("round %0d: snoop %0d op %0d of line %h in M answered %s data %0d, expected %s with data",
                             r, owed_ids[i], int'(owed_ops[i]), owed_lines[i],
                             state_name(u_home.snoop_log[k].answer),
                             u_home.snoop_log[k].answer_data, state_name(state)));
      end
      if (!logged)
        tb_error($sformatf("round %0d: snoop %0d of line %h not answered %s", r, owed_ids[i],
                           owed_lines[i], when));
      expect_count($sformatf("round %0d: SnpResps for snoop %0d %s", r, owed_ids[i], when),
                   snp_resps_out[owed_ids[i]] - resps_base[owed_ids[i]], 1);
      expect_count($sformatf("round %0d: SnpData beats for snoop %0d %s", r, owed_ids[i], when),
                   snp_data_out[owed_ids[i]] - beats_base[owed_ids[i]], 2);
    end
  endtask

  // LINK DROP WHILE DATA IS OWED
  // The cache owes the SnpData of several snoops, and in odd rounds the SnpResp of the last ones
  // as well, when the home drops its acknowledge. Every answer must then arrive once, after the
  // new handshake, under its own id and with the line's latest data, and the home keeps each id
  // open until then. In rounds 2 and 3 DAT out stays shut for a while after the handshake, so the
  // SnpResps come first, and two snoops of absent lines go out meanwhile. A load then hits each
  // line left in O and misses each line left in I, a store to a line in O sends an Upgrade, and a
  // SnpUnique with the same id gets a normal answer.
  task automatic test_owed_link_drop(int unsigned rounds);
    longint unsigned crossed = 0;
    longint unsigned snoops_beside = 0;
    int unsigned late_rounds = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      bit hold_answers = r % 2 == 1;
      bit late_data = r % 4 >= 2;
      int unsigned owed;
      int unsigned unanswered;
      longint unsigned start;
      longint unsigned dropped;
      longint unsigned relinked;
      longint unsigned ups_before;
      bit owed_at_drop[int];
      bit open_at_drop[int];
      owed_round_setup(r, 7000);
      owe_snoop_data(r, hold_answers, owed, unanswered);

      // the drop
      owed_at_drop.delete();
      open_at_drop.delete();
      foreach (owed_ids[i]) begin
        int id = owed_ids[i];
        if (!u_home.dut_snoop.exists(id)) continue;
        owed_at_drop[id] = 1'b1;
        if (!u_home.dut_snoop[id].answered) open_at_drop[id] = 1'b1;
        kept_sent[id] = u_home.dut_snoop[id].sent;
        kept_line[id] = owed_lines[i];
      end
      ups_before = link_ups;
      u_home.drop_link = 1'b1;
      start = cycle;
      while (link_ack || link_req) begin
        @(posedge clk);
        if (cycle > start + 64) begin
          tb_error($sformatf("round %0d: the cache kept link_req_o high 64 cycles after link_ack_i fell",
                             r));
          give_up();
        end
      end
      dropped = cycle;
      u_home.hold_rsp_credit = 1'b0;
      if (!late_data) u_home.hold_dat_out = 1'b0;
      while (link_ups == ups_before) begin
        @(posedge clk);
        if (cycle > start + 400) begin
          tb_error($sformatf("round %0d: no new handshake after the home dropped the link", r));
          give_up();
        end
      end
      relinked = link_up_cycle;
      $display("[tb] round %0d: link dropped at cycle %0d with %0d snoops owing data and %0d SnpResps, up again at cycle %0d",
               r, dropped, owed, unanswered, relinked);

      // With DAT out still shut only the SnpResps may leave. Snoops of absent lines go out
      // meanwhile, and the home must give them ids that no kept snoop holds.
      if (late_data) begin
        longint unsigned beats[64] = snp_data_out;
        int first_kept = -1;
        late_rounds++;
        foreach (kept_sent[id]) if (first_kept < 0) first_kept = id;
        for (int k = 0; k < 2; k++) begin
          u_home.next_snp_id = first_kept;
          if (u_home.absent_snoop(directed_line((r * 5 + k * 11) % NumSets, 7400 + r * 4 + k),
                                  SnpShared))
            snoops_beside++;
          repeat (2) @(posedge clk);
        end
        repeat (60) @(posedge clk);
        foreach (owed_ids[i]) begin
          if (!owed_at_drop.exists(owed_ids[i])) continue;
          expect_count($sformatf("round %0d: SnpData beats for snoop %0d with DAT out shut", r,
                                 owed_ids[i]), snp_data_out[owed_ids[i]] - beats[owed_ids[i]], 0);
          directed_checks++;
          if (!u_home.dut_snoop.exists(owed_ids[i]) || !u_home.dut_snoop[owed_ids[i]].answered)
            tb_error($sformatf("round %0d: snoop %0d has no SnpResp 60 cycles after the new handshake",
                               r, owed_ids[i]));
        end
        u_home.hold_dat_out = 1'b0;
      end

      // every kept snoop completes
      start = cycle;
      while (kept_sent.size() != 0) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("round %0d: %0d snoops kept across the drop never completed;%s", r,
                             kept_sent.size(), u_home.busy_reason()));
          give_up();
        end
      end
      wait_until_quiet("after the owed data crossed the drop");
      expect_owed_answers(r, "across the drop");
      foreach (owed_ids[i]) begin
        int id = owed_ids[i];
        foreach (u_home.snoop_log[k]) begin
          if (u_home.snoop_log[k].line != owed_lines[i]) continue;
          if (owed_at_drop.exists(id)) begin
            crossed++;
            directed_checks++;
            if (u_home.snoop_log[k].data_cycle <= relinked)
              tb_error($sformatf("round %0d: the SnpData of snoop %0d arrived at cycle %0d, before the handshake at cycle %0d",
                                 r, id, u_home.snoop_log[k].data_cycle, relinked));
          end
          if (open_at_drop.exists(id)) begin
            directed_checks++;
            if (u_home.snoop_log[k].answer_cycle <= relinked)
              tb_error($sformatf("round %0d: the SnpResp of snoop %0d arrived at cycle %0d, before the handshake at cycle %0d",
                                 r, id, u_home.snoop_log[k].answer_cycle, relinked));
          end
        end
        expect_dir_state(owed_lines[i], (owed_ops[i] == SnpShared) ? MoesiO : MoesiI,
                         $sformatf("round %0d, after the owed data", r));
      end
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after owed data crossed a drop of the link");

      // the states the snoops left: O hits, I misses
      foreach (owed_lines[i]) begin
        int unsigned reads = reads_of(owed_lines[i]);
        int latency;
        core_load(owed_lines[i], i % NumPipes, latency);
        directed_checks++;
        if (owed_ops[i] == SnpShared && reads_of(owed_lines[i]) != reads)
          tb_error($sformatf("round %0d: a load of line %h, left in O, sent a read", r,
                             owed_lines[i]));
        if (owed_ops[i] != SnpShared && reads_of(owed_lines[i]) != reads + 1)
          tb_error($sformatf("round %0d: a load of line %h, left in I, sent %0d reads", r,
                             owed_lines[i], reads_of(owed_lines[i]) - reads));
      end
      wait_until_quiet("after loads of the snooped lines");

      // a store to a line in O must ask for it with an Upgrade
      foreach (owed_lines[i]) begin
        int unsigned upgrades = u_home.req_count(owed_lines[i], ReqUpgrade);
        if (owed_ops[i] != SnpShared) continue;
        store_now(owed_lines[i], 3'(i + 1), 8'h0f);
        wait_until_quiet("after a store to a line left in O");
        expect_requests(owed_lines[i], ReqUpgrade, upgrades, 1,
                        $sformatf("round %0d, a store to a line left in O", r));
      end

      // the ids again, once their data is in
      mark_counts();
      snoop_log_start();
      foreach (owed_lines[i]) begin
        snoop_with_id(owed_lines[i], SnpUnique, owed_ids[i]);
        repeat (2) @(posedge clk);
      end
      wait_until_quiet("after snoops that reuse the ids");
      u_home.snoop_log_on = 1'b0;
      void'(snoop_log_check($sformatf("round %0d, ids used again", r)));
      foreach (owed_ids[i]) begin
        bit dirty = owed_ops[i] == SnpShared;
        bit logged = 1'b0;
        foreach (u_home.snoop_log[k]) begin
          if (u_home.snoop_log[k].line != owed_lines[i]) continue;
          logged = 1'b1;
          directed_checks++;
          if (u_home.snoop_log[k].answer != MoesiI || u_home.snoop_log[k].answer_data != dirty)
            tb_error($sformatf("round %0d: SnpUnique %0d of line %h answered %s data %0d, expected I data %0d",
                               r, owed_ids[i], owed_lines[i],
                               state_name(u_home.snoop_log[k].answer),
                               u_home.snoop_log[k].answer_data, dirty));
        end
        if (!logged)
          tb_error($sformatf("round %0d: SnpUnique %0d of line %h never answered", r, owed_ids[i],
                             owed_lines[i]));
        expect_count($sformatf("round %0d: SnpResps for snoop %0d used again", r, owed_ids[i]),
                     snp_resps_out[owed_ids[i]] - resps_base[owed_ids[i]], 1);
        expect_count($sformatf("round %0d: SnpData beats for snoop %0d used again", r,
                               owed_ids[i]), snp_data_out[owed_ids[i]] - beats_base[owed_ids[i]],
                     dirty ? 2 : 0);
      end
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after the ids were used again");
    end
    expect_at_least("snoops that owed data across a drop of the link", crossed, rounds * 2);
    expect_at_least("drops of the link by the home", u_home.home_drops, rounds);
    expect_at_least("snoops of absent lines while kept snoops waited for DAT out", snoops_beside,
                    2 * late_rounds);
    expect_at_least("kept snoops closed after their data", kept_closed, rounds * 2);
  endtask

  // CACHE RESET WHILE DATA IS OWED
  // The cache owes the SnpData of several snoops, and in odd rounds the SnpResp of the last ones,
  // when it is reset. The home ends those snoops in its teardown and may use the ids again on the
  // new link. No SnpResp or SnpData from before the reset may leave. In rounds 0 and 1 the ids
  // are used at once, and in rounds 2 and 3 after 64 cycles of the new link. First each id goes
  // to its old line, which the reset left in I, so the answer is I without data. Then three of the
  // ids, among those that owed data in a way, go to fresh lines in M and must bring those lines'
  // data. Loads of the old lines miss, and every new snoop meets the snoop bound.
  task automatic test_owed_cache_reset(int unsigned rounds);
    string reason = "a reset of the cache ends the snoop";
    longint unsigned reused = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      bit hold_answers = r % 2 == 1;
      bit early_reuse = r % 4 < 2;
      int unsigned reset_length = (r % 2 == 0) ? 1 : 12;
      int unsigned owed;
      int unsigned unanswered;
      longint unsigned start;
      longint unsigned ups_before;
      logic [LineW-1:0] fresh[3];
      owed_round_setup(r, 7500);
      for (int k = 0; k < 3; k++) fresh[k] = directed_line((r * 17 + k * 9 + 7) % NumSets,
                                                           7800 + r * 16 + k);
      owe_snoop_data(r, hold_answers, owed, unanswered);

      // the reset
      foreach (owed_ids[i]) begin
        banned_snp_resp[owed_ids[i]] = reason;
        banned_snp_data[owed_ids[i]] = reason;
      end
      ups_before = link_ups;
      $display("[tb] round %0d: reset of %0d cycles at cycle %0d with %0d snoops owing data and %0d SnpResps",
               r, reset_length, cycle, owed, unanswered);
      reset_cache(reset_length);
      u_home.hold_dat_out = 1'b0;
      u_home.hold_rsp_credit = 1'b0;
      start = cycle;
      while (link_ups == ups_before) begin
        @(posedge clk);
        if (cycle > start + 400) begin
          tb_error($sformatf("round %0d: no handshake after the reset", r));
          give_up();
        end
      end
      if (!early_reuse) repeat (64) @(posedge clk);

      // each id to its old line
      mark_counts();
      snoop_log_start();
      foreach (owed_lines[i]) begin
        banned_snp_resp.delete(owed_ids[i]);
        banned_snp_data[owed_ids[i]] = "the line is I after the reset";
        snoop_with_id(owed_lines[i], owed_ops[i], owed_ids[i]);
        repeat (2) @(posedge clk);
      end
      wait_answered(OwedLines, 400, "after the reset");
      wait_until_quiet("after snoops of the old lines");
      foreach (owed_ids[i]) begin
        bit logged = 1'b0;
        foreach (u_home.snoop_log[k]) begin
          if (u_home.snoop_log[k].line != owed_lines[i]) continue;
          logged = 1'b1;
          directed_checks++;
          if (u_home.snoop_log[k].answer != MoesiI || u_home.snoop_log[k].answer_data)
            tb_error($sformatf("round %0d: snoop %0d of line %h after the reset answered %s data %0d, expected I without data",
                               r, owed_ids[i], owed_lines[i],
                               state_name(u_home.snoop_log[k].answer),
                               u_home.snoop_log[k].answer_data));
        end
        if (!logged)
          tb_error($sformatf("round %0d: snoop %0d of line %h never answered after the reset", r,
                             owed_ids[i], owed_lines[i]));
        expect_count($sformatf("round %0d: SnpResps for snoop %0d after the reset", r,
                               owed_ids[i]), snp_resps_out[owed_ids[i]] - resps_base[owed_ids[i]],
                     1);
        reused++;
      end

      // fresh lines in M under ids that owed data in a way
      foreach (fresh[k]) store_now(fresh[k], 3'(k), 8'hff);
      wait_until_quiet("after stores to fresh lines");
      mark_counts();
      for (int k = 0; k < 3; k++) begin
        int id = owed_ids[OwedLines-1-k];
        banned_snp_data.delete(id);
        snoop_with_id(fresh[k], (k == 1) ? SnpUnique : SnpShared, id);
        repeat (2) @(posedge clk);
      end
      wait_until_quiet("after snoops of the fresh lines");
      u_home.snoop_log_on = 1'b0;
      for (int k = 0; k < 3; k++) begin
        int id = owed_ids[OwedLines-1-k];
        gl_moesi_e state = (k == 1) ? MoesiI : MoesiO;
        bit logged = 1'b0;
        foreach (u_home.snoop_log[n]) begin
          if (u_home.snoop_log[n].line != fresh[k]) continue;
          logged = 1'b1;
          directed_checks++;
          if (u_home.snoop_log[n].answer != state || !u_home.snoop_log[n].answer_data)
            tb_error($sformatf("round %0d: snoop %0d of fresh line %h in M answered %s data %0d, expected %s with data",
                               r, id, fresh[k], state_name(u_home.snoop_log[n].answer),
                               u_home.snoop_log[n].answer_data, state_name(state)));
        end
        if (!logged)
          tb_error($sformatf("round %0d: snoop %0d of fresh line %h never answered", r, id,
                             fresh[k]));
        expect_count($sformatf("round %0d: SnpResps for snoop %0d of a fresh line", r, id),
                     snp_resps_out[id] - resps_base[id], 1);
        expect_count($sformatf("round %0d: SnpData beats for snoop %0d of a fresh line", r, id),
                     snp_data_out[id] - beats_base[id], 2);
      end
      void'(snoop_log_check($sformatf("round %0d, after the reset", r)));
      foreach (owed_ids[i]) begin
        banned_snp_resp.delete(owed_ids[i]);
        banned_snp_data.delete(owed_ids[i]);
      end

      // the old lines miss, with the data the home kept
      foreach (owed_lines[i]) begin
        int unsigned reads = reads_of(owed_lines[i]);
        int latency;
        core_load(owed_lines[i], i % NumPipes, latency);
        directed_checks++;
        if (reads_of(owed_lines[i]) != reads + 1)
          tb_error($sformatf("round %0d: a load of line %h after the reset sent %0d reads", r,
                             owed_lines[i], reads_of(owed_lines[i]) - reads));
      end
      wait_until_quiet("after loads of the old lines");
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after ids owing data were used after a reset");
    end
    expect_at_least("snoop ids used again after a reset", reused, rounds * OwedLines);
    expect_at_least("teardowns", u_home.teardowns, rounds);
  endtask

  `define GL_OWED_DIRECTED(name, body) \
  initial begin \
    wait (owed_go); \
    if (test == name) begin \
      body; \
      owed_done = 1'b1; \
    end \
  end

  `GL_OWED_DIRECTED("owed_link_drop", test_owed_link_drop(rounds))
  `GL_OWED_DIRECTED("owed_cache_reset", test_owed_cache_reset(rounds))

  function automatic bit owed_test(string name);
    return name inside {"owed_link_drop", "owed_cache_reset"};
  endfunction

  task automatic run_directed_owed();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (snoop_bound == 0) tb_error($sformatf("test %s needs +snoop_bound", test));
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    owed_go = 1'b1;
    start = cycle;
    while (!owed_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_until_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
