  // The owing bits are read in the tag array, which a netlist build does not have. There the
  // test finds no owing way and fails.
`ifndef GL_NETLIST
  function automatic bit owing_set(logic [SetW-1:0] set);
    return |u_dut.u_l1d.u_tag_arr.owing_q[set];
  endfunction
`else
  function automatic bit owing_set(logic [SetW-1:0] set);
    return 1'b0;
  endfunction
`endif

  // LOADS FROM A WAY OWING DATA IN O
  // Dirty lines of separate sets are read by peers with ReadShared while REQ and DAT out are
  // starved, until a SnpShared finds no snoop data buffer line free and leaves its way in O with
  // the owing flag. Loads to every word of that line must then hit, without a read, and return
  // the line's latest data, which the reference model checks, while the way still owes.
  task automatic test_owing_o_load(int unsigned rounds);
    longint unsigned loads_checked = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] lines[$];
      logic [LineW-1:0] line;
      int owing = -1;
      int unsigned set;
      int unsigned reads;
      int latency;
      for (int i = 0; i < int'(Cfg.NumSnpDataBuf) + 8; i++) begin
        lines.push_back(directed_line((r * 17 + i * 3 + 1) % NumSets, 3000 + r * 32 + i));
        store_now(lines[i], 3'(i), 8'hff);
      end
      wait_until_quiet("after stores to take the lines in M");
      starve_links(1'b1);

      // one peer read at a time until a way owes its data
      foreach (lines[i]) begin
        peer_asks(TlReadShared, lines[i]);
        repeat (4) @(posedge clk);
        wait_snoop_answers("with DAT out starved");
        repeat (4) @(posedge clk);
        if (owing_set(lines[i][SetW-1:0])) begin
          owing = i;
          break;
        end
      end

      directed_checks++;
      if (owing < 0) begin
        tb_error($sformatf("round %0d: no SnpShared left a way owing data", r));
      end else begin
        line  = lines[owing];
        set   = line[SetW-1:0];
        reads = u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;
        for (int w = 0; w < 8; w++) begin
          word_load(line, w * 8, SizeD, latency);
          loads_checked++;
          if (latency < 0 || latency > 5)
            tb_error($sformatf(
                     "round %0d: load of word %0d of line %h owing data in O did not hit (latency %0d)",
                     r, w, line, latency));
        end
        if (!owing_set(set))
          tb_error($sformatf("round %0d: line %h stopped owing before its loads were answered", r,
                             line));
        if ((u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0) != reads)
          tb_error($sformatf("round %0d: a load of line %h owing data in O sent a read", r, line));
      end

      starve_links(1'b0);
      foreach (lines[i]) wait_peer_done(lines[i]);
      wait_until_quiet("after loads from an owing way");
    end
    expect_at_least("loads answered from a way owing data in O", loads_checked, rounds * 8);
  endtask

  // SNPRESP AFTER THE EVICT
  // The cache holds the line in E, and a peer's ReadShared snoops it. The home reads no RSP out
  // flit until a CBO flush has sent the Evict of the line, so the Evict arrives while the peer's
  // read is busy and the SnpResp S comes after it. The home must apply the Evict after the
  // snoop answer, and the next read of the cache must come from a non-holder.
  task automatic test_snpresp_after_evict(int unsigned rounds);
    longint unsigned evicts = u_home.evicts_on_busy;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 11 + 3) % NumSets, 3400 + r);
      longint unsigned start;
      longint unsigned evicts_seen;
      gl_tb_amo_item item;
      int latency;
      core_load(line, 0, latency);
      wait_until_quiet("after a load to take the line in E");
      expect_dir_state(line, MoesiE, "after the first load");

      u_home.hold_rsp = 1'b1;
      peer_asks(TlReadShared, line);
      start = cycle;
      while (!(u_home.rsp_held.size() != 0 && u_home.rsp_held[0].op == RspSnpResp)) begin
        @(posedge clk);
        if (cycle > start + 2000) begin
          tb_error($sformatf("round %0d: no SnpResp for the snoop of line %h", r, line));
          break;
        end
      end
      directed_checks++;
      if (u_home.rsp_held.size() != 0 && u_home.rsp_held[0].state != MoesiS)
        tb_error($sformatf("round %0d: SnpShared on line %h in E answered %s", r, line,
                           state_name(gl_moesi_e'(u_home.rsp_held[0].state))));

      evicts_seen = u_home.evicts_on_busy;
      maint_started++;
      amo_expect(AmoCboFlush, 1'b1, word_pa(line, 0), '0, LdOk, "CBO flush of a snooped line",
                 item);
      start = cycle;
      while (u_home.evicts_on_busy == evicts_seen && cycle < start + 2000) @(posedge clk);
      if (u_home.evicts_on_busy == evicts_seen)
        tb_error($sformatf("round %0d: no Evict of line %h reached the busy line", r, line));
      u_home.hold_rsp = 1'b0;
      wait_peer_done(line);
      wait_until_quiet("after the SnpResp behind an Evict");
      expect_dir_state(line, MoesiI, "after the SnpResp behind the Evict");
      core_load(line, 0, latency);
      wait_until_quiet("after the line was read again");
    end
    expect_at_least("Evicts that arrived while their line was busy", u_home.evicts_on_busy -
                    evicts, rounds);
  endtask

  // READSHARED HITS A DIRTY VICTIM
  // As snoop_hits_queued_victim, with the peer's read a ReadShared. The victim answers I with its
  // data, and the home must write that data to memory, so the line read again by the cache
  // afterwards carries the victim's data, which the reference model checks.
  task automatic test_readshared_hits_victim(int unsigned rounds);
    int latency;
    u_home.victim_snoop_shared = 1'b1;
    test_snoop_hits_victim(rounds);
    u_home.victim_snoop_shared = 1'b0;
    for (int r = 0; r < int'(rounds); r++) begin
      core_load(directed_line(40, 700 + r), r % NumPipes, latency);
      directed_checks++;
    end
    wait_until_quiet("after the victims were read again");
  endtask

  // SNPDATA BEFORE SNPRESP
  // A peer's read snoops a dirty line while the home reads no RSP out flit, so both SnpData beats
  // arrive before the SnpResp. The home must keep the data until the response is read.
  task automatic test_snpdata_before_snpresp(int unsigned rounds);
    longint unsigned early = u_home.data_before_resp;
    longint unsigned with_data = u_home.dirty_snoops;
    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] line = directed_line((r * 13 + 6) % NumSets, 3500 + r);
      longint unsigned early_seen = u_home.data_before_resp;
      longint unsigned start;
      int latency;
      store_now(line, 3'(r), 8'hff);
      wait_until_quiet("after a store to take the line in M");
      u_home.hold_rsp = 1'b1;
      peer_asks((r % 2 == 0) ? TlReadShared : TlReadUnique, line);
      start = cycle;
      while (u_home.data_before_resp == early_seen && cycle < start + 2000) @(posedge clk);
      if (u_home.data_before_resp == early_seen)
        tb_error($sformatf("round %0d: SnpData of line %h did not arrive ahead of its SnpResp", r,
                           line));
      u_home.hold_rsp = 1'b0;
      wait_peer_done(line);
      wait_until_quiet("after SnpData ahead of its SnpResp");
      core_load(line, 0, latency);
    end
    expect_at_least("SnpData complete before its SnpResp", u_home.data_before_resp - early,
                    rounds);
    expect_at_least("snoops answered with data", u_home.dirty_snoops - with_data, rounds);
  endtask

  // DISPATCH
  bit races_go;
  bit races_done;

  `define GL_RACES_DIRECTED(name, body) \
  initial begin \
    wait (races_go); \
    if (test == name) begin \
      body; \
      races_done = 1'b1; \
    end \
  end

  `GL_RACES_DIRECTED("owing_o_load", test_owing_o_load(rounds))
  `GL_RACES_DIRECTED("snpresp_after_evict", test_snpresp_after_evict(rounds))
  `GL_RACES_DIRECTED("readshared_hits_victim", test_readshared_hits_victim(rounds))
  `GL_RACES_DIRECTED("snpdata_before_snpresp", test_snpdata_before_snpresp(rounds))

  function automatic bit races_test(string name);
    return name inside {"owing_o_load", "snpresp_after_evict", "readshared_hits_victim",
                        "snpdata_before_snpresp"};
  endfunction

  task automatic run_directed_races();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    races_go = 1'b1;
    start = cycle;
    while (!races_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_until_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
