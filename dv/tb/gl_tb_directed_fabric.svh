  // FABRIC PORT COUNTS
  // Flits of the cache by txn or snoop id, counted at its ports while the link is up. A flit on
  // a banned id is an error at once, with the reason given by the test.
  longint unsigned wb_beats_out[64];
  longint unsigned comp_acks_out[64];
  longint unsigned snp_data_out[64];
  longint unsigned snp_resps_out[64];
  longint unsigned dat_credits_in;
  longint unsigned dat_flits_out;
  string banned_wb_data[int];
  string banned_comp_ack[int];
  string banned_snp_resp[int];
  string banned_snp_data[int];
  int unsigned victim_reqs[logic [LineW-1:0]];  // WriteBacks and WriteCleans per line
  int victim_txn[logic [LineW-1:0]];  // txn of the last of them
  int unsigned victim_reqs_on[int];  // WriteBacks and WriteCleans per txn
  int read_txn[logic [LineW-1:0]];  // txn of the last read or Upgrade per line
  int unsigned snoops_to[logic [LineW-1:0]];
  int snoop_id_of[logic [LineW-1:0]];  // id of the last snoop per line

  always @(posedge clk) begin
    if (rst_n && link_req && link_ack) begin
      if (dat_out_credit) dat_credits_in++;
      if (dat_out_valid) begin
        int id;
        id = int'(dat_out_flit.id);
        dat_flits_out++;
        if (dat_out_flit.op == DatWbData) begin
          wb_beats_out[id]++;
          if (banned_wb_data.exists(id))
            tb_error($sformatf("WbData beat %0d on txn %0d: %s", dat_out_flit.beat, id,
                               banned_wb_data[id]));
        end else begin
          snp_data_out[id]++;
          if (banned_snp_data.exists(id))
            tb_error($sformatf("SnpData beat %0d for snoop %0d: %s", dat_out_flit.beat, id,
                               banned_snp_data[id]));
        end
      end
      if (rsp_out_valid) begin
        int id;
        id = int'(rsp_out_flit.id);
        if (rsp_out_flit.op == RspCompAck) begin
          comp_acks_out[id]++;
          if (banned_comp_ack.exists(id))
            tb_error($sformatf("CompAck on txn %0d: %s", id, banned_comp_ack[id]));
        end else begin
          snp_resps_out[id]++;
          if (banned_snp_resp.exists(id))
            tb_error($sformatf("SnpResp %s data %0d for snoop %0d: %s",
                               state_name(gl_moesi_e'(rsp_out_flit.state)), rsp_out_flit.data, id,
                               banned_snp_resp[id]));
        end
      end
      if (req_valid && req_flit.op inside {ReqWriteBack, ReqWriteClean}) begin
        if (!victim_reqs.exists(req_flit.line)) victim_reqs[req_flit.line] = 0;
        if (!victim_reqs_on.exists(int'(req_flit.txn))) victim_reqs_on[int'(req_flit.txn)] = 0;
        victim_reqs[req_flit.line]++;
        victim_reqs_on[int'(req_flit.txn)]++;
        victim_txn[req_flit.line] = int'(req_flit.txn);
      end
      if (req_valid && req_flit.op inside {ReqReadShared, ReqReadUnique, ReqUpgrade})
        read_txn[req_flit.line] = int'(req_flit.txn);
      if (snp_valid) begin
        if (!snoops_to.exists(snp_flit.line)) snoops_to[snp_flit.line] = 0;
        snoops_to[snp_flit.line]++;
        snoop_id_of[snp_flit.line] = int'(snp_flit.snp_id);
      end
    end
  end

  function automatic int unsigned victim_count(logic [LineW-1:0] line);
    return victim_reqs.exists(line) ? victim_reqs[line] : 0;
  endfunction

  function automatic int unsigned snoop_count(logic [LineW-1:0] line);
    return snoops_to.exists(line) ? snoops_to[line] : 0;
  endfunction

  // DAT out credits the cache holds
  function automatic longint dat_credits_held();
    return longint'(dat_credits_in) - longint'(dat_flits_out);
  endfunction

  // FABRIC STEPS
  task automatic clear_error_status(string when);
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    reg_expect(RegErrStatus, 64'h0, {"ERR_STATUS ", when});
  endtask

  task automatic take_line_dirty(logic [LineW-1:0] line, int unsigned word);
    store_now(line, 3'(word), 8'hff);
    wait_until_quiet("after a store to take the line in M");
  endtask

  // starts a CBO on a dirty line and returns the txn of the WriteBack or WriteClean it sends
  task automatic cbo_victim(gl_amo_op_e op, logic [LineW-1:0] line, output gl_tb_amo_item item,
                            output int txn);
    int unsigned requests_before = victim_count(line);
    longint unsigned start = cycle;
    maint_started++;
    item = u_amo.push(op, 1'b0, word_pa(line, 0), '0);
    while (victim_count(line) == requests_before) begin
      @(posedge clk);
      if (cycle > start + 4000) begin
        tb_error($sformatf("CBO op %0d of dirty line %h sent no WriteBack or WriteClean", int'(op),
                           line));
        give_up();
      end
    end
    txn = victim_txn[line];
    if (txn < 16 || txn >= 16 + int'(Cfg.NumVictBuf))
      tb_error($sformatf("writeback of line %h on txn %0d, which names no victim buffer entry",
                         line, txn));
  endtask

  task automatic wait_wb_held(int txn);
    longint unsigned start = cycle;
    while (!(u_home.wb_held.size() != 0 && int'(u_home.wb_held[$].txn) == txn)) begin
      @(posedge clk);
      if (cycle > start + 4000) begin
        tb_error($sformatf("the home never answered the writeback on txn %0d", txn));
        give_up();
      end
    end
    if (u_home.wb_held[$].op != RspWbGo)
      tb_error($sformatf("the home answered the writeback on txn %0d with op %0d, not WbGo", txn,
                         int'(u_home.wb_held[$].op)));
  endtask

  task automatic wait_wb_beats(int txn, longint unsigned count, int unsigned limit, string when);
    longint unsigned start = cycle;
    while (wb_beats_out[txn] < count) begin
      @(posedge clk);
      if (cycle > start + 64'(limit)) begin
        tb_error($sformatf("%0d WbData beats on txn %0d %0d cycles after %s, expected %0d",
                           wb_beats_out[txn], txn, limit, when, count));
        give_up();
      end
    end
  endtask

  task automatic wait_amo_answer(gl_tb_amo_item item, string what);
    longint unsigned start = cycle;
    while (!item.done) begin
      @(posedge clk);
      if (cycle > start + 4000) begin
        tb_error($sformatf("%s never answered;%s", what, u_home.busy_reason()));
        give_up();
      end
    end
    if (item.rsp.status != LdOk)
      tb_error($sformatf("%s answered status %0d", what, int'(item.rsp.status)));
  endtask

  function automatic void expect_count(string what, longint unsigned seen, longint unsigned count);
    directed_checks++;
    if (seen != count) tb_error($sformatf("%s: %0d, expected %0d", what, seen, count));
  endfunction

  // FAULTY FLITS
  // The home sends each faulty flit once, on purpose, and only here. The cache's own assertion
  // on it is expected, so assertions pause from just before the flit until it has settled.
  int unsigned fault_settle = 40;
  longint unsigned faults_sent;

  task automatic fault_wait(longint unsigned sent_before, int unsigned flits, string what);
    longint unsigned start = cycle;
    while (u_home.strays_sent < sent_before + flits) begin
      @(posedge clk);
      if (cycle > start + 2000) begin
        $asserton;
        tb_error($sformatf("the home never sent %s", what));
        give_up();
      end
    end
    faults_sent += flits;
    $display("[tb] sent %s, at the cache in cycle %0d", what, u_home.stray_arrival);
    repeat (fault_settle) @(posedge clk);
    $asserton;
  endtask

  task automatic fault_rsp(gl_rsp_in_op_e op, int txn, string what);
    gl_rsp_in_flit_t flit;
    longint unsigned strays_before = u_home.strays_sent;
    flit.op  = op;
    flit.txn = TxnW'(txn);
    $assertoff;
    u_home.stray_rsp.push_back(flit);
    fault_wait(strays_before, 1, what);
  endtask

  // OWED LINES UNDER THE SNOOP BOUND
  // Sixteen lines in M are read by peers with ReadShared, so a SnpShared arrives every 4 cycles,
  // while the home returns no REQ or DAT out credit and notices are stopped. Every SnpResp must
  // come within snoop_bound cycles of its snoop. The home must at some point wait for the data
  // of more than eight lines besides those the snoop data buffer lines can hold.
  // DAT out then opens, and each snoop must get its two SnpData beats once, under its own id,
  // with the line's latest data, which the home checks against the reference model.
  bit owed_watch;
  int unsigned owed_most;
  bit late_flagged[int];

  always @(posedge clk) begin
    if (owed_watch) begin
      int unsigned owed;
      owed = 0;
      foreach (u_home.dut_snoop[id]) begin
        if (u_home.dut_snoop[id].answered && u_home.dut_snoop[id].answer_data) owed++;
        if (!u_home.dut_snoop[id].answered && u_home.dut_snoop[id].sent != 0 &&
            cycle > u_home.dut_snoop[id].sent + 64'(snoop_bound) && !late_flagged.exists(id)) begin
          late_flagged[id] = 1'b1;
          tb_error($sformatf(
                   "snoop %0d op %0d to line %h arrived at cycle %0d and has no SnpResp %0d cycles later, bound %0d, with %0d lines owing data",
                   id, int'(u_home.dut_snoop[id].op), u_home.dut_snoop[id].line,
                   u_home.dut_snoop[id].sent, cycle - u_home.dut_snoop[id].sent, snoop_bound,
                   owed));
        end
      end
      if (owed > owed_most) owed_most = owed;
    end
  end

  task automatic test_owed_lines_snoop_bound(int unsigned rounds);
    int unsigned most = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] lines[$];
      longint unsigned resps_before[64];
      longint unsigned data_before[64];
      longint unsigned snoops_before;
      longint unsigned start;
      bit open;
      for (int i = 0; i < 16; i++) begin
        lines.push_back(directed_line((i * 4 + r) % NumSets, 5000 + r * 16 + i));
        store_now(lines[i], 3'(i), 8'hff);
      end
      wait_until_quiet("after stores to take 16 lines in M");
      resps_before = snp_resps_out;
      data_before = snp_data_out;
      snoops_before = u_home.snoops_sent;
      starve_links(1'b1);
      repeat (20) @(posedge clk);
      snoop_log_start();
      late_flagged.delete();
      owed_most  = 0;
      owed_watch = 1'b1;
      foreach (lines[i]) begin
        peer_asks(TlReadShared, lines[i]);
        repeat (4) @(posedge clk);
      end

      // every answer, with DAT out still stopped
      start = cycle;
      do begin
        @(posedge clk);
        open = u_home.snp_q.size() != 0;
        foreach (u_home.dut_snoop[id]) if (!u_home.dut_snoop[id].answered) open = 1'b1;
      end while (open && cycle < start + 400);
      owed_watch = 1'b0;
      expect_at_least($sformatf("round %0d: snoops sent with DAT out stopped", r),
                      u_home.snoops_sent - snoops_before, 16);
      expect_at_least($sformatf("round %0d: lines owing snoop data at once", r), owed_most,
                      9 + Cfg.NumSnpDataBuf);
      if (owed_most > most) most = owed_most;

      // owed data once DAT out opens
      starve_links(1'b0);
      foreach (lines[i]) wait_peer_done(lines[i]);
      wait_until_quiet("after the owed lines were sent");
      u_home.snoop_log_on = 1'b0;
      $display("[tb] owed lines round %0d: %0d lines owing data at most, longest SnpResp %0d cycles, bound %0d",
               r, owed_most, snoop_log_check($sformatf("owed lines round %0d", r)), snoop_bound);
      foreach (lines[i]) begin
        int id = snoop_id_of.exists(lines[i]) ? snoop_id_of[lines[i]] : -1;
        bit logged = 1'b0;
        if (id < 0) begin
          tb_error($sformatf("round %0d: no snoop of line %h reached the cache", r, lines[i]));
          continue;
        end
        foreach (u_home.snoop_log[k]) begin
          if (u_home.snoop_log[k].line != lines[i]) continue;
          logged = 1'b1;
          if (u_home.snoop_log[k].answer != MoesiO || !u_home.snoop_log[k].answer_data)
            tb_error($sformatf("round %0d: SnpShared %0d of line %h in M answered %s data %0d, expected O with data",
                               r, id, lines[i], state_name(u_home.snoop_log[k].answer),
                               u_home.snoop_log[k].answer_data));
        end
        directed_checks++;
        if (!logged) tb_error($sformatf("round %0d: SnpShared %0d of line %h never answered", r, id,
                                        lines[i]));
        expect_count($sformatf("round %0d: SnpResps for snoop %0d of line %h", r, id, lines[i]),
                     snp_resps_out[id] - resps_before[id], 1);
        expect_count($sformatf("round %0d: SnpData beats for snoop %0d of line %h", r, id,
                               lines[i]), snp_data_out[id] - data_before[id], 2);
        expect_dir_state(lines[i], MoesiO, $sformatf("round %0d, after its SnpShared", r));
      end
    end
    $display("[tb] owed lines: at most %0d lines owing data at once, longest SnpResp %0d cycles",
             most, worst_snoop);
  endtask

  // WBGO FOR A FREE ENTRY
  // A CBO flush writes a dirty line back. Once the WbData has left, 0 to 40 cycles after its
  // last beat, the home sends a second WbGo on the same txn. The cache must drop it, set
  // PROTOCOL and send no WbData for it. The line is then taken again and written back as
  // usual.
  task automatic test_wbgo_free_entry(int unsigned rounds);
    int unsigned delays[4] = '{0, 2, 8, 40};
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 5) % NumSets, 5100 + r);
      gl_tb_amo_item item;
      int txn;
      int again;
      longint unsigned beats;
      int unsigned writebacks;
      int latency;
      take_line_dirty(line, r);
      clear_error_status("before a WbGo for a free entry");
      cbo_victim(AmoCboFlush, line, item, txn);
      beats = wb_beats_out[txn];
      writebacks = victim_reqs_on[txn];
      wait_wb_beats(txn, beats + 2, 2000, "the WriteBack");
      repeat (delays[r%4]) @(posedge clk);

      // the entry has sent its data and carries no new writeback
      directed_checks++;
      if (victim_reqs_on[txn] != writebacks || u_home.dut_wb.exists(txn))
        tb_error($sformatf("round %0d: txn %0d is busy again, so its entry is not free", r, txn));
      banned_wb_data[txn] = "the entry is free, so the WbGo for it must be dropped";
      fault_rsp(RspWbGo, txn, $sformatf("WbGo on txn %0d, whose entry is free", txn));
      wait_amo_answer(item, "CBO flush");
      wait_until_quiet("after a WbGo for a free entry");
      banned_wb_data.delete(txn);
      expect_count($sformatf("round %0d: WbData beats on txn %0d for one WriteBack", r, txn),
                   wb_beats_out[txn] - beats, 2);
      expect_protocol_only("a WbGo for a free victim buffer entry");

      // the line again, through a store miss and a second WriteBack
      take_line_dirty(line, r + 1);
      cbo_victim(AmoCboFlush, line, item, again);
      wait_amo_answer(item, "the next CBO flush");
      wait_until_quiet("after the next writeback");
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after a writeback that follows the fault");
      core_load(line, 0, latency);
    end
  endtask

  // WBGO FOR A STALE ENTRY
  // The home keeps a CBO flush's WriteBack unread while it snoops the line, which finds the
  // victim, is answered I with the data and leaves the entry stale. A WbGo on the entry's txn
  // then comes ahead of the WbStale that the home owes. The cache must drop it and send no
  // WbData, and the CBO must wait for the WbStale.
  task automatic test_wbgo_stale_entry(int unsigned rounds);
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 6) % NumSets, 5200 + r);
      gl_tb_amo_item item;
      int txn;
      longint unsigned beats;
      longint unsigned stale = u_home.wb_stale_sent;
      longint unsigned start;
      int logged = -1;
      int latency;
      take_line_dirty(line, r);
      clear_error_status("before a WbGo for a stale entry");
      u_home.hold_req = 1'b1;
      cbo_victim(AmoCboFlush, line, item, txn);
      beats = wb_beats_out[txn];
      banned_wb_data[txn] = "the entry is stale and sends no data";
      snoop_log_start();
      snoop_cache(line, (r % 2 == 0) ? SnpUnique : SnpShared);
      start = cycle;
      while (logged < 0) begin
        @(posedge clk);
        foreach (u_home.snoop_log[k])
        if (u_home.snoop_log[k].line == line && u_home.snoop_log[k].data_cycle != 0) logged = k;
        if (cycle > start + 2000) begin
          tb_error($sformatf("round %0d: the snoop of line %h in the victim buffer was never completed",
                             r, line));
          give_up();
        end
      end
      u_home.snoop_log_on = 1'b0;

      // answered I with the victim's data, and the WriteBack still unread
      directed_checks++;
      if (u_home.snoop_log[logged].answer != MoesiI || !u_home.snoop_log[logged].answer_data)
        tb_error($sformatf("round %0d: snoop of line %h in the victim buffer answered %s data %0d, expected I with data",
                           r, line, state_name(u_home.snoop_log[logged].answer),
                           u_home.snoop_log[logged].answer_data));
      if (!(u_home.req_rx.size() != 0 && u_home.req_rx[0].op == ReqWriteBack))
        tb_error($sformatf("round %0d: the WriteBack of line %h left the home's queue early", r,
                           line));
      fault_rsp(RspWbGo, txn, $sformatf("WbGo on txn %0d, whose entry is stale", txn));
      directed_checks++;
      if (item.done)
        tb_error("CBO flush answered after a WbGo for its stale entry, before WbStale");

      u_home.hold_req = 1'b0;
      wait_amo_answer(item, "CBO flush");
      wait_until_quiet("after a WbGo for a stale entry");
      banned_wb_data.delete(txn);
      expect_count($sformatf("round %0d: WbData beats on txn %0d of a stale entry", r, txn),
                   wb_beats_out[txn] - beats, 0);
      expect_count($sformatf("round %0d: WbStale for the WriteBack", r), u_home.wb_stale_sent -
                   stale, 1);
      expect_protocol_only("a WbGo for a stale victim buffer entry");
      core_load(line, 0, latency);
    end
  endtask

  // WBGO WITH TXN[4] 0
  // A CBO flush's WriteBack waits for its WbGo, which the home holds. The home sends a WbGo whose
  // txn has txn[4] 0: in even rounds with the entry's own index, in odd rounds the txn of a read
  // that waits for its data. The cache must drop it and send no WbData or CompAck for it. The
  // held WbGo and the read's data then go out and are answered as usual.
  task automatic test_wbgo_mshr_txn(int unsigned rounds);
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 7) % NumSets, 5300 + r);
      logic [LineW-1:0] other = directed_line((r * 9 + 8) % NumSets, 5340 + r);
      bit with_read = r % 2 == 1;
      gl_tb_amo_item item;
      int txn;
      int fault;
      longint unsigned beats;
      longint unsigned fault_beats;
      longint unsigned acks;
      take_line_dirty(line, r);
      clear_error_status("before a WbGo with txn[4] 0");
      u_home.hold_wb = 1'b1;
      cbo_victim(AmoCboFlush, line, item, txn);
      wait_wb_held(txn);
      fault = txn % 16;
      if (with_read) begin
        int unsigned reads = reads_of(other);
        u_home.hold_dat = 1'b1;
        core_load_start(other);
        wait_read_taken(other, reads);
        fault = read_txn[other];
        directed_checks++;
        if (fault >= 16) tb_error($sformatf("read of line %h on txn %0d", other, fault));
      end
      beats = wb_beats_out[txn];
      fault_beats = wb_beats_out[fault];
      acks = comp_acks_out[fault];
      banned_wb_data[txn] = "its WbGo is still held by the home";
      banned_wb_data[fault] = "a WbGo with txn[4] 0 must be dropped";
      banned_comp_ack[fault] = "a WbGo with txn[4] 0 must be dropped, and the read has no data yet";
      fault_rsp(RspWbGo, fault, $sformatf("WbGo on txn %0d, with txn[4] 0", fault));

      // the held flits, as usual
      directed_checks++;
      if (item.done) tb_error("CBO flush answered while its WbGo was held");
      banned_wb_data.delete(txn);
      banned_comp_ack.delete(fault);
      u_home.hold_wb  = 1'b0;
      u_home.hold_dat = 1'b0;
      wait_amo_answer(item, "CBO flush");
      wait_loads_answered("after the held CompData");
      wait_until_quiet("after a WbGo with txn[4] 0");
      banned_wb_data.delete(fault);
      expect_count($sformatf("round %0d: WbData beats on txn %0d", r, txn), wb_beats_out[txn] -
                   beats, 2);
      expect_count($sformatf("round %0d: WbData beats on txn %0d", r, fault), wb_beats_out[fault] -
                   fault_beats, 0);
      expect_count($sformatf("round %0d: CompAcks on txn %0d", r, fault), comp_acks_out[fault] -
                   acks, with_read ? 1 : 0);
      expect_protocol_only("a WbGo with txn[4] 0");
    end
  endtask

  // WBGO FOR AN ENTRY THE BUILD LACKS
  // As above, with a WbGo on every victim txn past the build's victim buffer (16 + NumVictBuf to
  // 31), among them every alias of the waiting entry's index. Odd rounds wait on a WriteClean.
  task automatic test_wbgo_absent_entry(int unsigned rounds);
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 9) % NumSets, 5400 + r);
      gl_tb_amo_item item;
      int txn;
      int unsigned first = 16 + Cfg.NumVictBuf;
      longint unsigned beats;
      longint unsigned fault_beats[64];
      longint unsigned strays_before;
      take_line_dirty(line, r);
      clear_error_status("before WbGos for absent entries");
      u_home.hold_wb = 1'b1;
      cbo_victim((r % 2 == 0) ? AmoCboFlush : AmoCboClean, line, item, txn);
      wait_wb_held(txn);
      beats = wb_beats_out[txn];
      fault_beats = wb_beats_out;
      banned_wb_data[txn] = "its WbGo is still held by the home";
      for (int t = int'(first); t < 32; t++)
        banned_wb_data[t] = "the build has no victim buffer entry of this txn";
      strays_before = u_home.strays_sent;
      $assertoff;
      for (int t = int'(first); t < 32; t++) begin
        gl_rsp_in_flit_t flit;
        flit.op  = RspWbGo;
        flit.txn = TxnW'(t);
        u_home.stray_rsp.push_back(flit);
      end
      fault_wait(strays_before, 32 - first, $sformatf("WbGos on txns %0d to 31", first));
      directed_checks++;
      if (item.done) tb_error("CBO answered while its WbGo was held");

      banned_wb_data.delete(txn);
      u_home.hold_wb = 1'b0;
      wait_amo_answer(item, (r % 2 == 0) ? "CBO flush" : "CBO clean");
      wait_until_quiet("after WbGos for absent entries");
      expect_count($sformatf("round %0d: WbData beats on txn %0d", r, txn), wb_beats_out[txn] -
                   beats, 2);
      for (int t = int'(first); t < 32; t++) begin
        banned_wb_data.delete(t);
        expect_count($sformatf("round %0d: WbData beats on txn %0d", r, t), wb_beats_out[t] -
                     fault_beats[t], 0);
      end
      expect_protocol_only("WbGos for victim buffer entries the build lacks");
    end
  endtask

  // WBSTALE FOR A LIVE ENTRY
  // A CBO's writeback waits for its WbGo, which the home holds, and the home sends WbStale for
  // the entry, which no snoop has made stale. The cache must drop it and set PROTOCOL, the CBO
  // must wait, and the WbGo must then get the entry's WbData. write_clean picks CBO clean, which
  // pins the way under a WriteClean, over CBO flush, and rounds alternate lines in M and O.
  task automatic test_wbstale_live(int unsigned rounds, bit write_clean);
    string name = write_clean ? "CBO clean" : "CBO flush";
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 10) % NumSets, (write_clean ? 5500 : 5600)
                                             + r);
      gl_moesi_e held = (r % 2 == 0) ? MoesiM : MoesiO;
      gl_moesi_e left = write_clean ? ((held == MoesiM) ? MoesiE : MoesiS) : MoesiI;
      gl_tb_amo_item item;
      int txn;
      longint unsigned beats;
      longint unsigned released;
      int unsigned snoops;
      int latency;
      make_state(line, held);
      clear_error_status("before a WbStale for a live entry");
      u_home.hold_wb = 1'b1;
      cbo_victim(write_clean ? AmoCboClean : AmoCboFlush, line, item, txn);
      wait_wb_held(txn);
      snoops = snoop_count(line);
      beats  = wb_beats_out[txn];
      banned_wb_data[txn] = "its WbGo is still held by the home";
      fault_rsp(RspWbStale, txn, $sformatf("WbStale on txn %0d, whose entry waits for WbGo", txn));

      // no snoop made the entry stale, and the CBO still waits
      directed_checks++;
      if (snoop_count(line) != snoops)
        tb_error($sformatf("round %0d: line %h was snooped, so its entry may be stale", r, line));
      if (item.done)
        tb_error($sformatf("%s answered after a WbStale for its live entry, before its WbGo",
                           name));
      expect_protocol_only("a WbStale for a victim buffer entry waiting for WbGo");

      // the held WbGo gets the data
      banned_wb_data.delete(txn);
      released = cycle;
      u_home.hold_wb = 1'b0;
      wait_wb_beats(txn, beats + 2, 500, $sformatf("the WbGo released at cycle %0d", released));
      wait_amo_answer(item, name);
      wait_until_quiet("after the WbGo that follows a WbStale");
      expect_count($sformatf("round %0d: WbData beats on txn %0d", r, txn), wb_beats_out[txn] -
                   beats, 2);
      reg_expect(RegErrStatus, 64'h0, "ERR_STATUS after the WbGo that follows the fault");
      expect_dir_state(line, left, $sformatf("round %0d, after the %s", r, name));

      // a store and a load of the line afterwards
      if (write_clean) begin
        longint unsigned sent;
        longint unsigned performed;
        core_store(line, 3'(r + 3), 8'hff, sent);
        wait_store_performed(sent, performed);
      end
      core_load(line, 0, latency);
      wait_until_quiet("after a store and a load");
    end
  endtask

  // COMPDATA IN UPGRADE WAIT
  // A store to a line in S or O sends an Upgrade, and the home holds its Comp. The home then
  // sends a CompData on the Upgrade's txn, with data unlike the line's and grant M, E, S or M
  // with the error flag. The cache must drop both beats, set PROTOCOL and send no CompAck. Loads
  // of every word meanwhile return the latest data. The held Comp then lets the store be
  // performed, and once a snoop has taken the line a load must miss, so no second copy is left.
  task automatic test_compdata_upgrade_wait(int unsigned rounds);
    gl_moesi_e grants[4] = '{MoesiM, MoesiE, MoesiS, MoesiM};
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 9 + 11) % NumSets, 5700 + r);
      gl_moesi_e held = (r % 2 == 0) ? MoesiS : MoesiO;
      int unsigned upgrades;
      int unsigned reads;
      longint unsigned comps = u_home.upgrades_comp;
      longint unsigned sent;
      longint unsigned start;
      longint unsigned acks;
      longint unsigned strays_before;
      line_data_t wrong;
      int txn;
      int latency;
      make_state(line, held);
      clear_error_status("before a CompData in upgrade wait");
      upgrades = u_home.req_count(line, ReqUpgrade);
      u_home.hold_comp = 1'b1;
      core_store(line, 3'(r), 8'hff, sent);
      start = cycle;
      while (u_home.comp_held.size() == 0) begin
        @(posedge clk);
        if (cycle > start + 4000) begin
          tb_error($sformatf("round %0d: no Upgrade granted for line %h", r, line));
          give_up();
        end
      end
      txn = int'(u_home.comp_held[0].txn);

      // an Upgrade from a holder, granted by a Comp that the home keeps
      directed_checks++;
      if (u_home.req_count(line, ReqUpgrade) != upgrades + 1 || u_home.upgrades_comp != comps + 1
          || !read_txn.exists(line) || read_txn[line] != txn)
        tb_error($sformatf("round %0d: the store to line %h in %s sent no Upgrade on txn %0d", r,
                           line, state_name(held), txn));
      acks = comp_acks_out[txn];
      reads = reads_of(line);
      wrong = ~u_home.dir[line].mem;
      banned_comp_ack[txn] = "the MSHR waits for Comp, so the CompData must be dropped";
      strays_before = u_home.strays_sent;
      $assertoff;
      for (int b = 0; b < NumBeats; b++) begin
        gl_dat_in_flit_t flit;
        flit.txn = TxnW'(txn);
        flit.grant = grants[r%4];
        flit.beat = 1'(b);
        flit.error = r % 4 == 3;
        flit.data = wrong[b*BeatW+:BeatW];
        u_home.stray_dat.push_back(flit);
      end
      fault_wait(strays_before, NumBeats, $sformatf(
                 "CompData with grant %s error %0d on txn %0d in upgrade wait",
                 state_name(grants[r%4]), r % 4 == 3, txn));

      // the line as before, and the store still waiting
      directed_checks++;
      if (sb_empty)
        tb_error($sformatf("round %0d: the store to line %h was performed before its Comp", r,
                           line));
      for (int w = 0; w < 8; w++) word_load(line, w * 8, SizeD, latency);
      if (reads_of(line) != reads)
        tb_error($sformatf("round %0d: a load of line %h in upgrade wait sent a read", r, line));

      // the held Comp
      banned_comp_ack.delete(txn);
      u_home.hold_comp = 1'b0;
      wait_until_quiet("after the Comp that follows a CompData");
      expect_count($sformatf("round %0d: CompAcks on txn %0d", r, txn), comp_acks_out[txn] - acks,
                   1);
      expect_protocol_only("a CompData for an MSHR in upgrade wait");
      expect_dir_state(line, MoesiM, $sformatf("round %0d, after the Comp", r));
      for (int w = 0; w < 8; w++) word_load(line, w * 8, SizeD, latency);

      // no copy left once a snoop has taken the line
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after a snoop took the upgraded line");
      reads = reads_of(line);
      core_load(line, 0, latency);
      directed_checks++;
      if (reads_of(line) != reads + 1)
        tb_error($sformatf("round %0d: a load of line %h after a snoop took it sent no read, so a second copy was left",
                           r, line));
      wait_until_quiet("after the line was read again");
    end
  endtask

  // SNOOP ON AN OWING LINE
  // With REQ and DAT out starved and notices stopped, peers read eight dirty lines, whose data
  // takes DAT out's credits, both snoop data buffer lines and DAT out's own buffer, and then a
  // ninth line, whose SnpShared is answered O with the data owed. The home then breaks H6 with a second snoop of
  // that line under a free id. The cache must drop it, set PROTOCOL and never answer it, and
  // once DAT out opens the owed data must go out once, under the first snoop's id.
  task automatic test_snoop_owing_line(int unsigned rounds);
    gl_snp_op_e ops[3] = '{SnpUnique, SnpShared, SnpInvalid};
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] lines[$];
      logic [LineW-1:0] line;
      longint unsigned resps_before[64];
      longint unsigned data_before[64];
      longint unsigned start;
      longint unsigned strays_before;
      int unsigned pending;
      int unsigned reads;
      int first;
      int second;
      gl_snp_flit_t flit;
      int latency;
      for (int i = 0; i < 9; i++) begin
        lines.push_back(directed_line((r * 11 + i * 5 + 1) % NumSets, 5800 + r * 16 + i));
        store_now(lines[i], 3'(i), 8'hff);
      end
      line = lines[8];
      wait_until_quiet("after stores to take nine lines in M");
      clear_error_status("before a snoop of an owing line");
      resps_before = snp_resps_out;
      data_before = snp_data_out;
      starve_links(1'b1);
      repeat (20) @(posedge clk);
      for (int i = 0; i < 8; i++) begin
        peer_asks(TlReadShared, lines[i]);
        repeat (4) @(posedge clk);
      end
      wait_snoop_answers("of eight dirty lines with DAT out starved");
      start = cycle;
      while (dat_credits_held() != 0) begin
        @(posedge clk);
        if (cycle > start + 400) begin
          tb_error($sformatf("round %0d: the cache still holds %0d DAT out credits", r,
                             dat_credits_held()));
          break;
        end
      end
      peer_asks(TlReadShared, line);
      repeat (4) @(posedge clk);
      wait_snoop_answers("of the ninth dirty line");
      first = snoop_id_of[line];

      // With DAT out stopped, more older lines wait for their data than the snoop data buffer
      // lines and DAT out's two beats can hold, so an older line owes and no newer snoop takes a
      // snoop data buffer line. A line of margin covers a transmit register.
      pending = 0;
      foreach (u_home.dut_snoop[id])
      if (id != first && u_home.dut_snoop[id].answered && u_home.dut_snoop[id].answer_data)
        pending++;
      directed_checks++;
      if (!u_home.dut_snoop.exists(first) || !u_home.dut_snoop[first].answered ||
          u_home.dut_snoop[first].answer != MoesiO || !u_home.dut_snoop[first].answer_data ||
          snp_data_out[first] != data_before[first] || pending < Cfg.NumSnpDataBuf + 3 ||
          dat_credits_held() != 0)
        tb_error($sformatf("round %0d: line %h does not owe the data of SnpShared %0d (%0d older lines waiting, %0d DAT out credits held)",
                           r, line, first, pending, dat_credits_held()));

      // the snoop that breaks H6
      second = -1;
      for (int k = 0; k < 64 && second < 0; k++)
        if (!u_home.dut_snoop.exists((first + 32 + k) % 64)) second = (first + 32 + k) % 64;
      banned_snp_resp[second] =
          "the home broke H6 on a line owing snoop data, so the snoop must be dropped";
      banned_snp_data[second] = "the snoop broke H6 and must be dropped";
      flit.op = ops[r%3];
      flit.snp_id = SnpIdW'(second);
      flit.line = line;
      strays_before = u_home.strays_sent;
      $assertoff;
      u_home.stray_snp.push_back(flit);
      fault_wait(strays_before, 1, $sformatf(
                 "snoop %0d op %0d to line %h, which owes the data of snoop %0d", second,
                 int'(ops[r%3]), line, first));

      // DAT out opens
      starve_links(1'b0);
      foreach (lines[i]) wait_peer_done(lines[i]);
      wait_until_quiet("after the owed data of a snooped line");
      banned_snp_resp.delete(second);
      banned_snp_data.delete(second);
      expect_count($sformatf("round %0d: SnpResps for snoop %0d", r, second),
                   snp_resps_out[second] - resps_before[second], 0);
      expect_count($sformatf("round %0d: SnpData beats for snoop %0d", r, second),
                   snp_data_out[second] - data_before[second], 0);
      expect_count($sformatf("round %0d: SnpResps for snoop %0d", r, first),
                   snp_resps_out[first] - resps_before[first], 1);
      expect_count($sformatf("round %0d: SnpData beats for snoop %0d", r, first),
                   snp_data_out[first] - data_before[first], 2);
      expect_protocol_only("a snoop of a line owing snoop data");
      expect_dir_state(line, MoesiO, $sformatf("round %0d, after the owed data", r));

      // the line still in O, then taken
      reads = reads_of(line);
      core_load(line, 0, latency);
      directed_checks++;
      if (reads_of(line) != reads)
        tb_error($sformatf("round %0d: a load of line %h in O sent a read", r, line));
      snoop_cache(line, SnpUnique);
      wait_until_quiet("after the line was taken");
    end
  endtask

  // DISPATCH
  bit fabric_go;
  bit fabric_done;

  `define GL_FABRIC_DIRECTED(name, body) \
  initial begin \
    wait (fabric_go); \
    if (test == name) begin \
      body; \
      fabric_done = 1'b1; \
    end \
  end

  `GL_FABRIC_DIRECTED("owed_lines_snoop_bound", test_owed_lines_snoop_bound(rounds))
  `GL_FABRIC_DIRECTED("wbgo_free_entry", test_wbgo_free_entry(rounds))
  `GL_FABRIC_DIRECTED("wbgo_stale_entry", test_wbgo_stale_entry(rounds))
  `GL_FABRIC_DIRECTED("wbgo_mshr_txn", test_wbgo_mshr_txn(rounds))
  `GL_FABRIC_DIRECTED("wbgo_absent_entry", test_wbgo_absent_entry(rounds))
  `GL_FABRIC_DIRECTED("wbstale_writeback", test_wbstale_live(rounds, 1'b0))
  `GL_FABRIC_DIRECTED("wbstale_writeclean", test_wbstale_live(rounds, 1'b1))
  `GL_FABRIC_DIRECTED("compdata_upgrade_wait", test_compdata_upgrade_wait(rounds))
  `GL_FABRIC_DIRECTED("snoop_owing_line", test_snoop_owing_line(rounds))

  function automatic bit fabric_test(string name);
    return name inside {"owed_lines_snoop_bound", "wbgo_free_entry", "wbgo_stale_entry",
                        "wbgo_mshr_txn", "wbgo_absent_entry", "wbstale_writeback",
                        "wbstale_writeclean", "compdata_upgrade_wait", "snoop_owing_line"};
  endfunction

  task automatic run_directed_fabric();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (snoop_bound == 0) tb_error($sformatf("test %s needs +snoop_bound", test));
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    fabric_go = 1'b1;
    start = cycle;
    while (!fabric_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_atomics_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
    if (test != "owed_lines_snoop_bound")
      $display("[tb] faulty flits sent by the home: %0d", faults_sent);
  endtask
