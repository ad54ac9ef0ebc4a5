  // NOTICE WATCH
  // A response shown with an id that the kill of this cycle or of the last one covers is an
  // error whatever the stop. The cache lowers it in the kill's own cycle, and a load that reuses
  // the id transfers in the next cycle at the earliest, too early to be answered.
  localparam int unsigned NoticeBound = 200;  // no bound is specified, so far above the pipe

  bit                notice_watch;
  gl_ld_kill_t       notice_kill_last;
  bit                notice_kill_last_valid;
  longint unsigned   notice_shown_covered;
  longint unsigned   notice_all_lines;
  longint unsigned   notice_snoop_at[logic [LineW-1:0]][$];  // arrivals on SNP
  longint unsigned   notice_answer_at[logic [LineW-1:0]][$];  // SnpResp on RSP out
  logic [LineW-1:0]  notice_snoop_line[int];  // open snoop id to its line
  longint unsigned   notice_leave_cycles[$];  // Evict or WriteBack on REQ
  logic [LineW-1:0]  notice_leave_lines[$];
  longint unsigned   notice_reads[logic [LineW-1:0]];  // ReadShared and ReadUnique on REQ
  longint unsigned   notice_kill_cycles[$];
  longint unsigned   notice_take_cycles[$];  // snoops that find the line listed for the cache
  int                notice_base[logic [LineW-1:0]];  // balance left by an all_lines notice
  int unsigned       notice_checks;
  longint unsigned   notice_all_checked;  // all_lines notices already rebased

  function automatic bit notice_younger(logic [LdIdW-1:0] x, logic [LdIdW-1:0] k);
    if (x[LdIdW-1] == k[LdIdW-1]) return x[LdIdW-2:0] > k[LdIdW-2:0];
    return x[LdIdW-2:0] < k[LdIdW-2:0];
  endfunction

  function automatic bit notice_covers(logic [LdIdW-1:0] x, gl_ld_kill_t kill);
    return x == kill.id || (kill.younger && notice_younger(x, kill.id));
  endfunction

  always @(posedge clk) notice_step();

  function automatic void notice_step();
    if (!rst_n) begin
      notice_kill_last_valid = 1'b0;
      notice_snoop_line.delete();
      return;
    end
    if (!notice_watch) return;

    // responses against the kill
    for (int p = 0; p < NumPipes; p++) begin
      if (!ld_rsp_valid[p]) continue;
      if (ld_kill_valid && notice_covers(ld_rsp[p].id, ld_kill)) begin
        notice_shown_covered++;
        tb_error($sformatf("port %0d shows a response for load id %0d in the cycle of the kill of id %0d younger %0d",
                           p, ld_rsp[p].id, ld_kill.id, ld_kill.younger));
      end else if (notice_kill_last_valid && notice_covers(ld_rsp[p].id, notice_kill_last)) begin
        notice_shown_covered++;
        tb_error($sformatf("port %0d shows a response for load id %0d in the cycle after the kill of id %0d younger %0d",
                           p, ld_rsp[p].id, notice_kill_last.id, notice_kill_last.younger));
      end
    end
    notice_kill_last_valid = ld_kill_valid;
    notice_kill_last = ld_kill;
    if (ld_kill_valid) notice_kill_cycles.push_back(cycle);

    // notices and the fabric
    if (evn_valid && !evn_stop && evn.all_lines) notice_all_lines++;
    if (snp_valid) begin
      notice_snoop_at[snp_flit.line].push_back(cycle);
      notice_snoop_line[int'(snp_flit.snp_id)] = snp_flit.line;
      if (snp_flit.op != SnpShared && u_home.dir.exists(snp_flit.line) &&
          u_home.dir[snp_flit.line].state[0] != MoesiI)
        notice_take_cycles.push_back(cycle);
    end
    if (rsp_out_valid && rsp_out_flit.op == RspSnpResp &&
        notice_snoop_line.exists(int'(rsp_out_flit.id))) begin
      notice_answer_at[notice_snoop_line[int'(rsp_out_flit.id)]].push_back(cycle);
      notice_snoop_line.delete(int'(rsp_out_flit.id));
    end
    if (req_valid && req_flit.op inside {ReqEvict, ReqWriteBack}) begin
      notice_leave_cycles.push_back(cycle);
      notice_leave_lines.push_back(req_flit.line);
    end
    if (req_valid && req_flit.op inside {ReqReadShared, ReqReadUnique}) begin
      if (!notice_reads.exists(req_flit.line)) notice_reads[req_flit.line] = 0;
      notice_reads[req_flit.line]++;
    end
  endfunction

  // NOTICE BALANCE
  // Every granted copy of a line ends with exactly one notice. Once the cache and the home are
  // quiet, a line has one copy without its notice while the home lists the cache as a holder,
  // and none otherwise.
  function automatic int notice_debt(logic [LineW-1:0] line);
    int granted = copies_granted.exists(line) ? int'(copies_granted[line]) : 0;
    int noticed = copies_noticed.exists(line) ? int'(copies_noticed[line]) : 0;
    int held = (u_home.dut_state(line) != MoesiI) ? 1 : 0;
    return granted - noticed - held - (notice_base.exists(line) ? notice_base[line] : 0);
  endfunction

  function automatic int unsigned notice_unbalanced(output string text);
    int unsigned count = 0;
    logic [LineW-1:0] lines[$];
    text = "";
    foreach (copies_granted[line]) lines.push_back(line);
    foreach (copies_noticed[line]) if (!copies_granted.exists(line)) lines.push_back(line);
    foreach (lines[i]) begin
      int debt = notice_debt(lines[i]);
      if (debt == 0) continue;
      count++;
      if (count <= 4)
        text = {text, $sformatf(" line %h owes %0d notices (%s held);", lines[i], debt,
                                state_name(u_home.dut_state(lines[i])))};
    end
    return count;
  endfunction

  // An all_lines notice covers what left before it, so the balance starts again from here.
  function automatic void notice_rebase();
    foreach (copies_granted[line]) begin
      int debt = notice_debt(line);
      if (!notice_base.exists(line)) notice_base[line] = 0;
      notice_base[line] += debt;
    end
  endfunction

  task automatic notice_wait(string when);
    string text;
    longint unsigned start = cycle;
    if (u_home.teardowns != 0) return;
    while (notice_all_lines == notice_all_checked && notice_unbalanced(text) != 0) begin
      if (cycle >= start + NoticeBound) begin
        tb_error({$sformatf("notices missing %0d cycles after %s, with every load answered or killed:",
                            NoticeBound, when), text});
        notice_rebase();
        return;
      end
      @(posedge clk);
    end

    // the queue overflowed since the last check, so count again once it has drained
    if (notice_all_lines != notice_all_checked) begin
      int unsigned quiet = 0;
      while (quiet < 16) begin
        @(posedge clk);
        quiet = evn_valid ? 0 : quiet + 1;
      end
      notice_rebase();
      notice_all_checked = notice_all_lines;
      return;
    end
    notice_checks++;
  endtask

  // kills with a notice source within six cycles on either side
  function automatic int unsigned kills_near(longint unsigned events[$]);
    int unsigned count = 0;
    int unsigned next = 0;
    foreach (notice_kill_cycles[k]) begin
      longint unsigned at = notice_kill_cycles[k];
      while (next < events.size() && events[next] + 6 < at) next++;
      if (next < events.size() && events[next] <= at + 6) count++;
    end
    return count;
  endfunction

  int unsigned notice_pause;
  int unsigned notice_least_near;

  // called by finish_test
  function automatic void kill_notice_report();
    if (!notice_watch) return;
    $display("[tb] notice balance checks: %0d, all_lines notices: %0d, responses shown for covered ids: %0d",
             notice_checks, notice_all_lines, notice_shown_covered);
    if (notice_pause == 0) return;
    expect_at_least("notice balance checks at pauses", notice_checks,
                    u_core.num_loads / notice_pause / 2);
    expect_at_least("kills within 6 cycles of a snoop that takes a listed line",
                    kills_near(notice_take_cycles), notice_least_near);
    expect_at_least("kills within 6 cycles of an Evict or WriteBack", kills_near(notice_leave_cycles),
                    notice_least_near);
  endfunction

  // RANDOM PAUSES
  // Loads and peers stop every so many loads until the cache and the home are quiet, and then
  // every notice owed must arrive.
  task automatic notice_pause_loop();
    longint unsigned mark = notice_pause;
    forever begin
      longint unsigned start = cycle;
      int unsigned quiet = 0;
      int unsigned ghosts;
      while (u_core.in_queue < mark && !(u_core.in_queue >= u_core.num_loads && u_core.done()))
        @(posedge clk);
      u_core.paused = 1'b1;
      peer_traffic = 1'b0;
      ghosts = u_home.ghost_period;
      u_home.ghost_period = 0;
      while (quiet < 8) begin
        @(posedge clk);
        quiet = (u_core.done() && u_home.idle() && !req_valid) ? quiet + 1 : 0;
        if (cycle > start + 20000) begin
          tb_error({"cache and home never became quiet at a pause:", u_home.busy_reason()});
          give_up();
        end
      end
      notice_wait($sformatf("the pause at load %0d", u_core.in_queue));
      if (u_core.in_queue >= u_core.num_loads) break;
      u_core.paused = 1'b0;
      peer_traffic = (u_home.num_peers != 0);
      u_home.ghost_period = ghosts;
      mark += notice_pause;
    end
    u_core.paused = 1'b0;
  endtask

  initial begin
    notice_watch = $test$plusargs("notice_watch");
    if (!$value$plusargs("min_near=%d", notice_least_near)) notice_least_near = 0;
    if (!$value$plusargs("notice_pause=%d", notice_pause)) notice_pause = 0;
    if (notice_pause != 0) begin
      wait (link_req && link_ack);
      notice_pause_loop();
    end
  end

  // EPISODE HELPERS
  // Every load of these tests names its PA delay, so the core's script stays aligned.
  function automatic int notice_load(logic [LineW-1:0] line, int unsigned word, int port,
                                     longint unsigned at, int unsigned pa_delay = 0);
    u_core.script_pa_delays.push_back(pa_delay);
    return kill_load(line, word, port, at);
  endfunction

  // first Evict or WriteBack on REQ after a cycle, -1 when none
  function automatic int leave_after(longint unsigned from);
    foreach (notice_leave_cycles[i]) if (notice_leave_cycles[i] > from) return i;
    return -1;
  endfunction

  function automatic longint last_at(longint unsigned at[$], longint unsigned from);
    longint found = -1;
    foreach (at[i]) if (at[i] >= from) found = longint'(at[i]);
    return found;
  endfunction

  // covered targets that the ports still show waiting at the kill
  function automatic bit all_waiting(int ids[$], longint unsigned kill_cycle);
    foreach (ids[i]) begin
      longint answered = answer_of(ids[i]);
      if (!watch_sent_at.exists(ids[i]) || watch_sent_at[ids[i]][0] >= kill_cycle) return 1'b0;
      if (answered >= 0 && answered < longint'(kill_cycle)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic snoop_when_granted(logic [LineW-1:0] line, gl_snp_op_e op, int unsigned limit);
    longint unsigned start = cycle;
    while (u_home.dut_state(line) == MoesiI) begin
      @(posedge clk);
      if (cycle > start + limit) return;
    end
    snoop_cache(line, op);
  endtask

  // KILLS AROUND A SNOOP
  // Two targets miss on a line, and a snoop takes that line after its CompAck or another line
  // just after the last beat. The first target, or both through a younger kill, is killed in a
  // cycle swept from three before the snoop's arrival to two after its SnpResp. Some rounds stop
  // the responses across the sweep, and some also fill port 0's response buffer with hits to the
  // other line first, so answers wait in the MSHRs. The snooped line's notice must follow every
  // response with its data and must arrive once the loads are answered or killed.
  task automatic test_kill_notice_snoop(int unsigned rounds);
    int unsigned before_answer = 0;
    int unsigned after_answer = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned style = r % 3;
      gl_snp_op_e op = (r % 2 == 0) ? SnpInvalid : SnpUnique;
      for (int mode = 0; mode < 4; mode++) begin
        bit same_line = mode[0];
        bit younger = mode[1];
        int arrive_offset = 0;
        int answer_offset = 0;
        for (int d = -4; d <= answer_offset + 2; d++) begin
          logic [LineW-1:0] line = kill_line();
          logic [LineW-1:0] other = kill_line();
          logic [LineW-1:0] snooped = same_line ? line : other;
          longint unsigned beat, read_at, kill_cycle;
          longint arrive, answer;
          int backlog[$];
          int targets[$];
          int covered[$];
          int unsigned crit = 3'(r + mode);
          bit calibrate = d == -4;

          kill_episode_begin();
          void'(notice_load(other, 0, 0, cycle + 2));
          wait_until_quiet("after the other line's fill");
          if (style != 0) u_core.hold_until = cycle + 60;
          if (style == 2)
            for (int i = 0; i < 3; i++)
              backlog.push_back(notice_load(other, i + 1, 0, cycle + 2 + i));
          targets.push_back(notice_load(line, crit, 0, cycle + 6));
          targets.push_back(notice_load(line, crit ^ 3'b101, 1, cycle + 7));
          wait_read_of(line, beat);
          read_at = watch_read_at[line];
          kill_cycle = shift(read_at, arrive_offset + d);
          if (!calibrate) kill_at(kill_cycle, targets[0], younger);
          if (style != 0) u_core.hold_until = calibrate ? beat + 16 : kill_cycle + 3;

          if (same_line) begin
            snoop_when_granted(line, op, 200);
          end else begin
            while (cycle < beat + 1) @(posedge clk);
            snoop_cache(other, op);
          end
          kill_episode_end(line);
          notice_wait("a snoop episode");

          arrive = -1;
          answer = -1;
          if (notice_snoop_at.exists(snooped)) arrive = last_at(notice_snoop_at[snooped], read_at);
          if (notice_answer_at.exists(snooped)) answer = last_at(notice_answer_at[snooped], read_at);
          if (arrive < 0 || answer < 0) begin
            tb_error($sformatf("line %h: no snoop or no SnpResp seen", snooped));
            continue;
          end
          foreach (backlog[i])
            if (answer_of(backlog[i]) < 0)
              tb_error($sformatf("hit id %0d to line %h not answered", backlog[i], other));
          if (calibrate) begin
            arrive_offset = int'(arrive - longint'(read_at));
            answer_offset = int'(answer - arrive);
            count_case($sformatf("%s line, SnpResp at snoop +%0d", same_line ? "same" : "other",
                                 answer_offset));
            continue;
          end
          if (!younger && answer_of(targets[1]) < 0)
            tb_error($sformatf("load id %0d beside the killed target was not answered", targets[1]));
          if (watch_kill_at.size() == 0) continue;
          kill_cycle = watch_kill_at[0];

          // the case: every target still waiting is covered, and the line's beats are in
          covered.push_back(targets[0]);
          if (younger || answer_of(targets[1]) < 0 || answer_of(targets[1]) >= longint'(kill_cycle))
            covered.push_back(targets[1]);
          if (!younger && covered.size() == 2) continue;
          if (!all_waiting(covered, kill_cycle) || !watch_last_at.exists(line) ||
              watch_last_at[line] >= kill_cycle)
            continue;
          count_case($sformatf("%s line, %0d covered waiting, kill at snoop %s",
                               same_line ? "same" : "other",
                               covered.size(), offset_text(signed_offset(kill_cycle, arrive))));
          if (kill_cycle + 1 >= arrive && kill_cycle < answer) before_answer++;
          else if (kill_cycle >= answer && kill_cycle <= answer + 2) after_answer++;
        end
      end
    end
    show_cases("kills around a snoop notice");
    expect_at_least("waiting targets all killed between the snoop's arrival and its SnpResp",
                    before_answer, rounds);
    expect_at_least("waiting targets all killed just after the SnpResp", after_answer, rounds);
  endtask

  // KILLS AROUND A REPLACEMENT
  // A set is filled first, so every later miss in it replaces a line. Two targets miss on a new
  // line of the set, and the first one, or both, is killed in a cycle swept around the victim's
  // Evict on REQ. The victim's notice must arrive once the loads are answered or killed.
  task automatic test_kill_notice_replace(int unsigned rounds);
    int unsigned set = 23;
    int unsigned fresh = 0;
    int unsigned before_leave = 0;
    int unsigned after_leave = 0;
    logic [LineW-1:0] recent;
    kill_episode_begin();
    for (int w = 0; w < int'(Cfg.NumWays); w++) begin
      recent = directed_line(set, 7000 + fresh);
      fresh++;
      void'(notice_load(recent, w, w, cycle + 2 + w));
    end
    wait_until_quiet("after the set was filled");
    for (int r = 0; r < int'(rounds); r++) begin
      int unsigned style = r % 3;
      for (int mode = 0; mode < 2; mode++) begin
        bit younger = mode[0];
        int leave_offset = 0;
        for (int d = -8; d <= 3; d++) begin
          logic [LineW-1:0] line = directed_line(set, 7000 + fresh);
          longint unsigned beat, read_at, kill_cycle;
          int backlog[$];
          int targets[$];
          int covered[$];
          int leave;
          int unsigned crit = 3'(r * 3 + mode);
          bit calibrate = d == -8;
          fresh++;

          kill_episode_begin();
          if (style != 0) u_core.hold_until = cycle + 60;
          if (style == 2)
            for (int i = 0; i < 3; i++)
              backlog.push_back(notice_load(recent, i, 0, cycle + 2 + i));
          targets.push_back(notice_load(line, crit, 0, cycle + 6));
          targets.push_back(notice_load(line, crit ^ 3'b011, 1, cycle + 7));
          wait_read_of(line, beat);
          read_at = watch_read_at[line];
          kill_cycle = shift(read_at, leave_offset + d);
          if (!calibrate) kill_at(kill_cycle, targets[0], younger);
          if (style != 0) u_core.hold_until = calibrate ? beat + 16 : kill_cycle + 3;
          kill_episode_end(line);
          notice_wait("a replacement episode");
          recent = line;

          leave = leave_after(read_at);
          if (leave < 0) begin
            tb_error($sformatf("the install of line %h in a full set sent no Evict", line));
            continue;
          end
          foreach (backlog[i])
            if (answer_of(backlog[i]) < 0)
              tb_error($sformatf("hit id %0d not answered", backlog[i]));
          if (calibrate) begin
            leave_offset = signed_offset(notice_leave_cycles[leave], read_at);
            count_case($sformatf("Evict at read +%0d", leave_offset));
            continue;
          end
          if (!younger && answer_of(targets[1]) < 0)
            tb_error($sformatf("load id %0d beside the killed target was not answered", targets[1]));
          if (watch_kill_at.size() == 0) continue;
          kill_cycle = watch_kill_at[0];

          covered.push_back(targets[0]);
          if (younger || answer_of(targets[1]) < 0 || answer_of(targets[1]) >= longint'(kill_cycle))
            covered.push_back(targets[1]);
          if (!younger && covered.size() == 2) continue;
          if (!all_waiting(covered, kill_cycle) || !watch_last_at.exists(line) ||
              watch_last_at[line] >= kill_cycle)
            continue;
          count_case($sformatf("%0d covered waiting, kill at Evict %s", covered.size(),
                               offset_text(signed_offset(kill_cycle, notice_leave_cycles[leave]))));
          if (kill_cycle < notice_leave_cycles[leave]) before_leave++;
          else after_leave++;
        end
      end
    end
    show_cases("kills around a replacement notice");
    expect_at_least("waiting targets all killed before the victim's Evict", before_leave, rounds);
    expect_at_least("waiting targets all killed from the victim's Evict on", after_leave, rounds);
  endtask

  // READS OF KILLED LOADS
  // One load to a new line, its PA beat 0 to 3 cycles late, is killed 0 to 6 cycles after its
  // request, by its own id or by a younger kill from the id before it. A request killed before
  // its PA beat transfers leaves an anti-token that absorbs the beat without effect, so it must
  // send no read. Other kills may send one, which is counted. A line that was read is then
  // snooped, and its notice must arrive, or loaded again, which must not read it a second time.
  int unsigned killed_reads[string];
  int unsigned killed_tries[string];

  task automatic test_kill_read_count(int unsigned rounds);
    int unsigned sent_reads = 0;
    int unsigned rule_episodes = 0;
    int unsigned loaded_again = 0;
    int unsigned snooped = 0;
    for (int r = 0; r < int'(rounds); r++) begin
      for (int pa = 0; pa < 4; pa++) begin
        for (int k = 0; k < 7; k++) begin
          logic [LineW-1:0] line = kill_line();
          longint unsigned sent, request, pa_beat, kill_cycle;
          longint unsigned reads;
          int id;
          int port = (r + k) % NumPipes;
          bit younger = r % 2 == 1;
          string key;

          kill_episode_begin();
          sent = cycle + 4;
          id = notice_load(line, 3'(k + pa), port, sent, pa);
          if (younger) kill_at(sent + k, (id + (1 << LdIdW) - 1) % (1 << LdIdW), 1'b1);
          else kill_at(sent + k, id, 1'b0);
          if ((r + k + pa) % 2 == 0) snoop_when_granted(line, SnpUnique, u_home.fill_latency + 60);
          wait_until_quiet("after a killed load");
          notice_wait("a killed load");

          if (!watch_sent_at.exists(id) || !watch_pa_at.exists(id) || watch_kill_at.size() == 0)
          begin
            tb_error($sformatf("load id %0d: request, PA beat or kill not seen", id));
            continue;
          end
          request = watch_sent_at[id][0];
          pa_beat = watch_pa_at[id][0];
          kill_cycle = watch_kill_at[0];
          reads = notice_reads.exists(line) ? notice_reads[line] : 0;
          if (kill_cycle < pa_beat) begin
            rule_episodes++;
            if (reads != 0)
              tb_error($sformatf("load id %0d to line %h, killed in cycle %0d before its PA beat in cycle %0d, sent a read",
                                 id, line, kill_cycle, pa_beat));
          end
          key = $sformatf("PA at request %s, kill at PA %s (miss %s)",
                          offset_text(signed_offset(pa_beat, request)),
                          offset_text(signed_offset(kill_cycle, pa_beat)),
                          offset_text(signed_offset(kill_cycle, pa_beat + 1)));
          if (!killed_tries.exists(key)) begin
            killed_tries[key] = 0;
            killed_reads[key] = 0;
          end
          killed_tries[key]++;
          if (reads != 0) begin
            killed_reads[key]++;
            sent_reads++;
            if ((r + k + pa) % 2 == 0) snooped++;
          end

          // a read sent for a killed load installs its line
          if (reads != 0 && (r + k + pa) % 2 == 1) begin
            int latency;
            core_load(line, port, latency);
            wait_until_quiet("after a load to a killed load's line");
            if (notice_reads[line] != reads)
              tb_error($sformatf("line %h, read for a killed load, was read again by the next load",
                                 line));
            notice_wait("a load after a killed load's read");
            loaded_again++;
          end
        end
      end
    end
    $display("[tb] killed loads that sent a read: %0d of %0d", sent_reads, kill_episodes);
    foreach (killed_tries[key])
      $display("[tb]   %s: %0d of %0d sent a read", key, killed_reads[key], killed_tries[key]);
    expect_at_least("loads killed before their PA beat", rule_episodes, 2 * rounds);
    expect_at_least("lines read for a killed load, snooped and noticed", snooped, rounds);
    expect_at_least("lines read for a killed load and loaded again without a second read", loaded_again, rounds);
  endtask

  // DISPATCH
  bit kill_notice_go;
  bit kill_notice_done;

  `define GL_KILL_NOTICE_DIRECTED(name, body) \
  initial begin \
    wait (kill_notice_go); \
    if (test == name) begin \
      body; \
      kill_notice_done = 1'b1; \
    end \
  end

  `GL_KILL_NOTICE_DIRECTED("kill_notice_snoop", test_kill_notice_snoop(rounds))
  `GL_KILL_NOTICE_DIRECTED("kill_notice_replace", test_kill_notice_replace(rounds))
  `GL_KILL_NOTICE_DIRECTED("kill_read_count", test_kill_read_count(rounds))

  function automatic bit kill_notice_test(string name);
    return name inside {"kill_notice_snoop", "kill_notice_replace", "kill_read_count"};
  endfunction

  // The plans count cycles from a read on REQ, so the home answers with a fixed latency.
  task automatic run_directed_kill_notice();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    if (u_home.fill_latency < 12) begin
      tb_error("the kill notice tests need +fill_latency of at least 12 cycles");
      finish_test();
    end
    kill_lag = u_home.fill_latency - 1;
    kill_watch = 1'b1;
    notice_watch = 1'b1;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    kill_notice_go = 1'b1;
    start = cycle;
    while (!kill_notice_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_until_quiet("at the end of the directed test");
    notice_wait("the end of the directed test");
    $display("[tb] responses of covered loads seen at the port: %0d", watch_late);
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
