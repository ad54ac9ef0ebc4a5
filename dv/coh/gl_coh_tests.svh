// Directed and random tests of the state pipe, included by gl_coh_tb.

task automatic step(int unsigned cycles = 1);
  repeat (cycles) @(negedge clk);
endtask

// wait until every snoop so far has been answered, data included
task automatic wait_answers(int unsigned limit = 2000);
  int unsigned waited = 0;
  while ((exp_rsp.size() != 0 || exp_snp_data.size() != 0 || snp_queue.size() != 0)
         && waited < limit) begin
    step();
    waited++;
  end
  if (waited >= limit) fail("snoop answers did not arrive");
endtask

task automatic wait_installs(int unsigned limit = 2000);
  int unsigned waited = 0;
  while ((inst_queue.size() != 0 || (|fb_valid)) && waited < limit) begin
    step();
    waited++;
  end
  if (waited >= limit) fail("installs did not finish");
endtask

function automatic int way_of(logic [LineW-1:0] line);
  for (int w = 0; w < NumWays; w++) begin
    if (st_mem[line[SetW-1:0]][w] != MoesiI && tag_mem[line[SetW-1:0]][w] == line[LineW-1:SetW]) begin
      return w;
    end
  end
  return -1;
endfunction

// Every stable state meets every snoop it can get. SnpInvalid goes only to
// caches that the home does not record as owner.
task automatic test_snoop_table();
  gl_moesi_e grants[3] = '{MoesiS, MoesiE, MoesiM};
  gl_snp_op_e ops[3] = '{SnpShared, SnpUnique, SnpInvalid};
  int unsigned tag = 1;
  foreach (grants[g]) begin
    foreach (ops[o]) begin
      logic [LineW-1:0] line = make_line((g * 3 + o) % NumSets, tag++);
      if (ops[o] == SnpInvalid && grants[g] != MoesiS) continue;
      fill(line, grants[g]);
      settle();
      snoop(line, ops[o]);
      settle();
      // O and S meet a second snoop
      if (line_state(line) == MoesiO) snoop(line, SnpShared);
      settle();
      if (line_state(line) != MoesiI) snoop(line, SnpUnique);
      settle();
    end
  end
  snoop(make_line(5, 999), SnpShared);
  snoop(make_line(6, 998), SnpUnique);
  snoop(make_line(7, 997), SnpInvalid);
  settle();
endtask

// A full set takes more fills: clean victims send Evict, dirty ones
// WriteBack with the latest data.
task automatic test_evict();
  gl_moesi_e grants[3] = '{MoesiS, MoesiE, MoesiM};
  for (int i = 0; i < NumWays + 6; i++) begin
    fill(make_line(3, 100 + i), grants[i%3]);
    if (i % 4 == 3) settle();
  end
  settle();
  check_array();
endtask

// A snoop meets a dirty line that waits in the victim buffer: I with the
// data, and the home answers the WriteBack with WbStale.
task automatic test_victim_snoop();
  logic [LineW-1:0] line;
  home_hold = 1;
  for (int i = 0; i < NumWays; i++) fill(make_line(9, 200 + i), MoesiM);
  wait_installs();
  fill(make_line(9, 300), MoesiE);
  while (wb_waiting.size() == 0) step();
  line = wb_waiting[0].line;
  snoop(line, SnpShared);
  wait_answers();
  home_hold = 0;
  settle();
  if (snp_data_seen != 1) fail("victim buffer hit sent no SnpData");
endtask

// A snoop meets the line in the fill buffer, before the install and between
// its two passes.
task automatic test_fill_buffer_snoop();
  logic [LineW-1:0] line_a = make_line(12, 400);
  logic [LineW-1:0] line_b = make_line(12, 401);
  logic [LineW-1:0] line_c = make_line(13, 402);

  inst_hold = 1;
  fill(line_a, MoesiM);
  step(3);
  snoop(line_a, SnpShared);
  wait_answers();
  inst_hold = 0;
  settle();
  if (line_state(line_a) != MoesiO) fail("fill buffer snoop did not leave O");

  inst_hold = 1;
  fill(line_b, MoesiE);
  step(3);
  snoop(line_b, SnpUnique);
  wait_answers();
  inst_hold = 0;
  settle();

  // hold the fill write so the line sits between the passes
  bank_hold = 1;
  fill(line_c, MoesiM);
  step(10);
  snoop(line_c, SnpUnique);
  step(10);
  bank_hold = 0;
  settle();
endtask

// Installs to one set back to back, with snoops to the set between them. A
// row written from a stale read would bring back an old tag.
task automatic test_same_set();
  for (int i = 0; i < NumWays / 2; i++) fill(make_line(20, 500 + i), MoesiE);
  settle();
  for (int round = 0; round < 4; round++) begin
    for (int e = 0; e < NumFb; e++) fill(make_line(20, 600 + round * NumFb + e), MoesiM);
    snoop(make_line(20, 500 + round), SnpShared);
    snoop(make_line(20, 700 + round), SnpUnique);
    wait_installs();
    check_array();
  end
  settle();
endtask

// Comp writes M and signals the MSHR.
task automatic test_upgrade();
  logic [LineW-1:0] line = make_line(30, 800);
  fill(line, MoesiS);
  settle();
  open_upgrade(3, line);
  step(5);
  comp(3);
  settle();
  if (upgrades_done != 1) fail("upgrade not done");
  if (line_state(line) != MoesiM) fail("reference not in M after upgrade");
endtask

// A snoop that removes a line with an open Upgrade converts it.
task automatic test_upgrade_convert();
  logic [LineW-1:0] line_s = make_line(31, 810);
  logic [LineW-1:0] line_o = make_line(32, 811);
  fill(line_s, MoesiS);
  fill(line_o, MoesiM);
  settle();
  snoop(line_o, SnpShared);
  settle();
  open_upgrade(4, line_s);
  open_upgrade(5, line_o);
  snoop(line_s, SnpUnique);
  snoop(line_o, SnpUnique);
  settle();
  if (!converted[4] || !converted[5]) fail("upgrade not converted");
  mshr_valid[4] = 1'b0;
  mshr_valid[5] = 1'b0;
endtask

// A line with an open Upgrade is never a victim.
task automatic test_upgrade_not_victim();
  logic [LineW-1:0] line = make_line(33, 820);
  fill(line, MoesiS);
  settle();
  open_upgrade(6, line);
  for (int i = 0; i < NumWays + 2; i++) fill(make_line(33, 900 + i), MoesiE);
  settle();
  if (way_of(line) < 0) fail("line with an open Upgrade was replaced");
  comp(6);
  settle();
endtask

// An upgrade gives back the victim buffer line it reserved at T0. One more
// upgrade than there are victim buffer lines is run, because a leaked line
// then stops the last upgrade or the fill that follows.
task automatic test_upgrade_then_fill();
  int unsigned      rounds = NumVb + 1;
  int unsigned      fills_before;
  logic [LineW-1:0] line;

  for (int round = 0; round < rounds; round++) begin
    line = make_line(34 + round, 830 + round);
    fill(line, MoesiS);
    settle();
    if (way_of(line) < 0) fail($sformatf("round %0d: line %h not installed", round, line));
    open_upgrade(round, line);
    step(5);
    comp(round);
    settle();
    if (upgrades_done != round + 1) begin
      fail($sformatf("round %0d: %0d upgrades done", round, upgrades_done));
    end
    if (way_of(line) < 0 || st_mem[line[SetW-1:0]][way_of(line)] != MoesiM) begin
      fail($sformatf("round %0d: line %h not in M", round, line));
    end
  end

  // install after the upgrades
  fills_before = fills_done;
  line = make_line(34 + rounds, 830 + rounds);
  fill(line, MoesiE);
  settle();
  if (fills_done != fills_before + 1) fail("fill after the upgrades not done");
  if (way_of(line) < 0) fail($sformatf("line %h not installed after the upgrades", line));
  $display("upgrade_then_fill: %0d upgrades of %0d victim buffer lines, then one fill",
           upgrades_done, NumVb);
endtask

// With DAT out stopped, snoops are still answered at once. DAT out holds one
// line in its output buffer and the snoop data buffer the next ones; data
// beyond that stays owed in its way or fill buffer line.
task automatic test_owed_data();
  int unsigned owing;
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  for (int i = 0; i < held + 2; i++) fill(make_line(40 + i, 1000 + i), MoesiM);
  settle();
  dat_hold = 1;
  for (int i = 0; i < held + 2; i++) snoop(make_line(40 + i, 1000 + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  step(5);
  owing = 0;
  for (int i = 0; i < held + 2; i++) begin
    int w = way_of(make_line(40 + i, 1000 + i));
    if (w >= 0 && owe_mem[40+i][w]) owing++;
  end
  if (owing != 2) fail($sformatf("%0d ways owe data, expected 2", owing));

  // owed data in the fill buffer holds up its install
  inst_hold = 1;
  fill(make_line(48, 1100), MoesiM);
  step(2);
  snoop(make_line(48, 1100), SnpUnique);
  while (exp_rsp.size() != 0) step();
  inst_hold = 0;
  step(50);
  if (!fb_valid[0] && !fb_valid[1]) fail("install went ahead of owed data");
  dat_hold = 0;
  settle();
endtask

// A snoop meets a line whose second install pass is already in the pipe,
// while DAT out is stopped, so its data stays owed in the fill buffer line.
// The bank grant is released at every offset from the snoop.
task automatic test_second_pass_snoop();
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  for (int offset = 0; offset < 8; offset++) begin
    logic [LineW-1:0] line = make_line(63, 1700 + offset);
    for (int i = 0; i < held; i++) fill(make_line(60 + i, 1600 + offset * held + i), MoesiM);
    settle();
    dat_hold = 1;
    for (int i = 0; i < held; i++) snoop(make_line(60 + i, 1600 + offset * held + i), SnpUnique);
    while (exp_rsp.size() != 0) step();
    bank_hold = 1;
    fill(line, MoesiM);
    step(8);
    if (offset < 4) begin
      bank_hold = 0;
      step(offset);
      snoop(line, SnpShared);
    end else begin
      snoop(line, SnpShared);
      step(offset - 4);
      bank_hold = 0;
    end
    while (exp_rsp.size() != 0) step();
    step(20);
    dat_hold = 0;
    settle();
  end
endtask

// A snoop on a locked line waits in a slot, and a locked way is no victim.
task automatic test_lock_wait();
  logic [LineW-1:0] line = make_line(50, 1200);
  int w;
  fill(line, MoesiM);
  settle();
  w = way_of(line);
  lock_valid[0] = 1'b1;
  lock_line[0] = line;
  lock_way[0] = WayW'(w);
  snoop(line, SnpUnique);
  step(40);
  if (!exp_rsp.exists((next_snp_id + (1 << SnpIdW) - 1) % (1 << SnpIdW))) begin
    fail("snoop answered on a locked line");
  end
  if (!snp_wait) fail("snp_wait_o low with a snoop waiting");

  // other snoops and installs go on meanwhile
  for (int i = 0; i < NumWays + 2; i++) fill(make_line(50, 1300 + i), MoesiE);
  snoop(make_line(51, 1400), SnpShared);
  step(200);
  lock_valid[0] = 1'b0;
  settle();
endtask

// Snoops that miss keep SNP in valid in every cycle, on the set of waiting
// installs. The installs still finish, because a snoop may pass a waiting
// install only so many times.
task automatic test_snoop_flood();
  int unsigned start;
  int unsigned waited = 0;
  settle();
  start = fills_done;
  for (int e = 0; e < NumFb; e++) fill(make_line(60, 1600 + e), MoesiE);
  while (fills_done < start + NumFb && waited < 2000) begin
    if (snp_queue.size() < 2) snoop(make_line(60, 1700 + waited % 256), SnpShared);
    step();
    waited++;
  end
  if (fills_done < start + NumFb) begin
    fail($sformatf(
         "%0d of %0d installs done after %0d cycles of same-set snoops",
         fills_done - start,
         NumFb,
         waited
         ));
  end
  wait_answers();
  settle();
endtask

// A snoop that owes data is offered in every cycle while DAT out accepts in
// every cycle. Every line must leave DAT out within the owed data bound of
// the state pipe chapter, counted here from the snoop's entry in the SNP in
// queue of the testbench, which is earlier than its T2.
task automatic test_owed_bound();
  localparam int unsigned NumLines = 48;
  localparam int unsigned FloodCycles = 4000;
  int unsigned rounds;  // read-outs each snoop data buffer line takes ahead of a line
  int unsigned bound;
  int unsigned sent_at[int unsigned];  // cycle of the snoop call by snoop id
  int unsigned line_id[NumLines];
  bit line_open[NumLines];
  int unsigned next = 0;
  int unsigned longest = 0;
  int unsigned owed_writes = 0;
  int unsigned lines_out = 0;
  rounds = ((1 << SnpIdW) + Cfg.NumSnpDataBuf - 1) / Cfg.NumSnpDataBuf;
  bound = (rounds + 1) * (2 * NumFb + NumVb + Cfg.NumSnpDataBuf + 13) + rounds * (3 * NumLocks + 5);

  // dirty lines on 24 sets, two to a set
  for (int k = 0; k < NumLines; k++) begin
    fill(make_line(k % 24, 2000 + k / 24), MoesiM);
    line_open[k] = 0;
  end
  settle();

  for (int c = 0; c < FloodCycles || snp_queue.size() != 0 || exp_snp_data.size() != 0; c++) begin
    if (c > FloodCycles + 2000) begin
      fail("owed snoop data did not drain");
      break;
    end

    // a SnpShared to a line in O or M whose last snoop has completed
    for (int k = 0; k < NumLines; k++) begin
      if (line_open[k] && !exp_rsp.exists(line_id[k]) && !exp_snp_data.exists(line_id[k]))
        line_open[k] = 0;
    end
    // a snoop id is used again only once its snoop is complete
    if (c < FloodCycles && snp_queue.size() < 2 && !exp_rsp.exists(next_snp_id)
        && !exp_snp_data.exists(next_snp_id)) begin
      for (int n = 0; n < NumLines; n++) begin
        int unsigned k = (next + n) % NumLines;
        if (!line_open[k]) begin
          line_id[k] = next_snp_id;
          line_open[k] = 1;
          sent_at[next_snp_id] = cyc;
          snoop(make_line(k % 24, 2000 + k / 24), SnpShared);
          next = k + 1;
          break;
        end
      end
    end

    step();
    #1;
    if (state_wr && state_wr_owing) owed_writes++;
    if (dat_valid && !dat_stop && dat.op == DatSnpData && dat.beat) begin
      if (!sent_at.exists(dat.id)) begin
        fail($sformatf("SnpData %0d before its snoop", dat.id));
      end else begin
        if (cyc - sent_at[dat.id] > longest) longest = cyc - sent_at[dat.id];
        sent_at.delete(dat.id);
        lines_out++;
      end
    end
  end

  $display(
      "owed snoop data: %0d lines sent, %0d left owed, longest from the snoop to its last beat %0d cycles, bound %0d",
      lines_out, owed_writes, longest, bound);
  if (owed_writes == 0) fail("the flood left no data owed");
  if (longest > bound) fail("owed snoop data waited past its bound");
  settle();
  owed_bound_stalls(bound);
endtask

// The same flood while a partial-word store to a random bank takes the banks
// every 20 cycles (its read, and its write three cycles later) and DAT out
// stops at random. An owed line is measured from the state write that left it
// owed to its last SnpData beat, and the stalls seen at the ports in between
// are taken off: a refused line port request, or a stopped beat on DAT out.
task automatic owed_bound_stalls(int unsigned bound);
  localparam int unsigned NumLines = 48;
  localparam int unsigned FloodCycles = 4000;
  localparam int unsigned StoreGap = 20;
  localparam int unsigned WriteDelay = 3;
  int unsigned line_id[NumLines];
  bit line_open[NumLines];
  int unsigned owed_at[int unsigned];  // cycle of the owing write by snoop id
  int unsigned owed_stalls[int unsigned];  // stalls since then
  int unsigned bank_hits[8];
  int unsigned next = 0;
  int unsigned longest = 0;
  int unsigned longest_raw = 0;
  int unsigned owed_lines = 0;
  int unsigned refusals = 0;
  int unsigned stops = 0;
  int unsigned store_at = 0;
  int unsigned store_bank = 0;

  dat_stop_pct = 30;
  for (int c = 0; c < FloodCycles || snp_queue.size() != 0 || exp_snp_data.size() != 0; c++) begin
    if (c > FloodCycles + 4000) begin
      fail("owed snoop data did not drain under stalls");
      break;
    end

    for (int k = 0; k < NumLines; k++) begin
      if (line_open[k] && !exp_rsp.exists(line_id[k]) && !exp_snp_data.exists(line_id[k]))
        line_open[k] = 0;
    end
    if (c < FloodCycles && snp_queue.size() < 2 && !exp_rsp.exists(next_snp_id)
        && !exp_snp_data.exists(next_snp_id) && !owed_at.exists(next_snp_id)) begin
      for (int n = 0; n < NumLines; n++) begin
        int unsigned k = (next + n) % NumLines;
        if (!line_open[k]) begin
          line_id[k] = next_snp_id;
          line_open[k] = 1;
          snoop(make_line(k % 24, 2000 + k / 24), SnpShared);
          next = k + 1;
          break;
        end
      end
    end

    step();
    // the store's read, then its write, refuse the line port
    if (c < FloodCycles && c % StoreGap == 0) begin
      store_at   = c;
      store_bank = $urandom % 8;
      bank_hits[store_bank]++;
    end
    bank_store = c < FloodCycles + StoreGap && (c == store_at || c == store_at + WriteDelay);
    #1;
    if (bank_req && !bank_gnt) refusals++;
    if (dat_valid && dat_stop) stops++;
    foreach (owed_at[id]) begin
      if (bank_req && !bank_gnt || dat_valid && dat_stop) owed_stalls[id]++;
    end
    if (state_wr && state_wr_owing) begin
      int unsigned tag = int'(tag_mem[state_wr_set][state_wr_way]);
      int unsigned k = (tag - 2000) * 24 + int'(state_wr_set);
      if (tag < 2000 || k >= NumLines || !line_open[k]) begin
        fail($sformatf("owing write to set %0d way %0d, which no open snoop names",
                       state_wr_set, state_wr_way));
      end else begin
        owed_at[line_id[k]] = cyc;
        owed_stalls[line_id[k]] = 0;
        owed_lines++;
      end
    end
    if (dat_valid && !dat_stop && dat.op == DatSnpData && dat.beat && owed_at.exists(dat.id)) begin
      int unsigned raw = cyc - owed_at[dat.id];
      if (raw > longest_raw) longest_raw = raw;
      if (raw - owed_stalls[dat.id] > longest) longest = raw - owed_stalls[dat.id];
      owed_at.delete(dat.id);
      owed_stalls.delete(dat.id);
    end
  end
  bank_store = 0;
  dat_stop_pct = 0;

  $display(
      "owed snoop data under stalls: %0d lines left owed, %0d line port refusals, %0d DAT out stops, stores per bank %0d %0d %0d %0d %0d %0d %0d %0d",
      owed_lines, refusals, stops, bank_hits[0], bank_hits[1], bank_hits[2], bank_hits[3],
      bank_hits[4], bank_hits[5], bank_hits[6], bank_hits[7]);
  $display(
      "longest from the owing write to its last beat %0d cycles, %0d without the stalls, bound %0d plus the stalls",
      longest_raw, longest, bound);
  if (owed_lines == 0 || refusals == 0 || stops == 0) fail("the stalled flood missed a case");
  if (owed_at.size() != 0) fail("owed lines never left DAT out");
  if (longest > bound) fail("owed snoop data waited past its bound and its stalls");
  settle();
endtask

// More lines leave than the notice queue holds while notices are stopped.
task automatic test_notice_overflow();
  for (int i = 0; i < 12; i++) fill(make_line(55 + i % 2, 1500 + i), MoesiS);
  settle();
  evn_stop_pct = 100;
  for (int i = 0; i < 12; i++) snoop(make_line(55 + i % 2, 1500 + i), SnpUnique);
  wait_answers();
  step(20);
  evn_stop_pct = 0;
  settle();
  if (all_lines_seen == 0) fail("no all_lines notice after overflow");
endtask

// Random fills and snoops over few lines, with backpressure on every channel,
// and store ops when store_pct is set. Atomic ops are mixed in when the
// plusarg amo_pct is set, which draws no random numbers while it is 0, so
// the traffic of the older seeds stays as it was. Two operations are never
// open on one set at once, so the reference can tell every answer without
// knowing the victim choice.
task automatic test_random(int unsigned store_pct = 0);
  int unsigned sets[2] = '{2, 34};
  int unsigned entry = 0;
  int unsigned amo_pct = 0;
  gl_moesi_e grants[3] = '{MoesiS, MoesiE, MoesiM};
  void'($value$plusargs("amo_pct=%d", amo_pct));
  amo_wb_wait = 1;
  rsp_stop_pct = 30;
  req_stop_pct = 30;
  dat_stop_pct = 30;
  evn_stop_pct = 30;
  bank_gnt_pct = 60;
  for (int n = 0; n < 600; n++) begin
    int unsigned             set = sets[$urandom%2];
    logic        [LineW-1:0] line = make_line(set, 1 + $urandom % (NumWays + 6));
    bit                      busy = 0;
    foreach (inst_queue[i]) if (inst_queue[i].line[SetW-1:0] == SetW'(set)) busy = 1;
    for (int e = 0; e < NumFb; e++) if (fb_valid[e] && fb_line[e][SetW-1:0] == SetW'(set)) busy = 1;
    foreach (exp_rsp[id]) if (exp_rsp[id].line[SetW-1:0] == SetW'(set)) busy = 1;
    foreach (exp_snp_line[id]) if (exp_snp_line[id][SetW-1:0] == SetW'(set)) busy = 1;
    foreach (wb_waiting[i]) if (wb_waiting[i].line[SetW-1:0] == SetW'(set)) busy = 1;
    foreach (st_op_queue[i]) if (st_op_queue[i].line[SetW-1:0] == SetW'(set)) busy = 1;
    foreach (st_open[e]) if (st_open[e][SetW-1:0] == SetW'(set)) busy = 1;
    for (int s = 0; s < NumStLocks; s++)
    if (sb_busy[s] && sb_lock_line[s][SetW-1:0] == SetW'(set)) busy = 1;
    if (amo_open && amo_cur.line[SetW-1:0] == SetW'(set)) busy = 1;
    foreach (amo_queue[i]) if (amo_queue[i].line[SetW-1:0] == SetW'(set)) busy = 1;
    for (int s = 0; s < NumAmoLocks; s++)
    if (amo_lock_valid[s] && amo_lock_line[s][SetW-1:0] == SetW'(set)) busy = 1;
    foreach (clean_open[l]) if (l[SetW-1:0] == SetW'(set)) busy = 1;
    if (amo_wb_open && amo_wb_line[SetW-1:0] == SetW'(set)) busy = 1;
    // A CBO or walk step is answered before its Evict or WriteBack has left
    // the REQ queue, and a victim buffer line holds its line until WbData.
    if (amo_pct != 0) begin
      if (amo_last_set == int'(set) && (req_valid || coh_req_count != 0)) busy = 1;
      foreach (wb_go_open[l]) if (l[SetW-1:0] == SetW'(set)) busy = 1;
      foreach (wb_queue_line[i]) if (wb_queue_line[i][SetW-1:0] == SetW'(set)) busy = 1;
    end
    if (busy) begin
      step(1 + $urandom % 4);
      continue;
    end
    if (amo_pct != 0 && $urandom % 100 < amo_pct) begin
      case ($urandom % 6)
        0: amo_send(AmoOpUnique, line);
        1: amo_send(AmoOpUnique, line, 1);
        2: amo_send(AmoOpUnique, line, 1, 1);
        3: amo_send(AmoOpClean, line);
        4: amo_send(AmoOpFlush, line);
        default: amo_send(AmoOpWalk, make_line(set, 0), 0, 0, $urandom % NumWays);
      endcase
    end else if (line_state(
            line
        ) == MoesiI && !(ref_loc.exists(
            line
        ) && ref_loc[line] == LocVict) && $urandom % 8 != 0 && free_fb() >= 0) begin
      fill(line, grants[$urandom%3]);
    end else if ($urandom % 100 < store_pct) begin
      store_op(line, entry);
      entry = (entry + 1) % Cfg.NumStBuf;
    end else begin
      gl_snp_op_e op = $urandom % 2 ? SnpShared : SnpUnique;
      if (line_state(line) inside {MoesiS, MoesiI} && $urandom % 4 == 0) op = SnpInvalid;
      snoop(line, op);
    end
    step($urandom % 6);
  end
  settle(20000);
endtask

// ------------------------------------------------------------------------
// STORE SOURCE

task automatic store_op(logic [LineW-1:0] line, int unsigned entry);
  gl_st_op_t item;
  item.line  = line;
  item.entry = StBufW'(entry);
  st_op_queue.push_back(item);
endtask

// one op and its result
task automatic store_result(logic [LineW-1:0] line, int unsigned entry,
                            output gl_st_res_kind_e kind, input int unsigned limit = 300);
  int unsigned waited = 0;
  st_result.delete(entry);
  st_perm_upgrade.delete(entry);
  store_op(line, entry);
  while (!st_result.exists(
      entry
  ) && waited < limit) begin
    step();
    waited++;
  end
  if (!st_result.exists(entry)) begin
    fail($sformatf("no result for the store op of entry %0d on line %h", entry, line));
    kind = StRetry;
  end else begin
    kind = st_result[entry];
  end
endtask

task automatic expect_store(string what, logic [LineW-1:0] line, int unsigned entry,
                            gl_st_res_kind_e want, int upgrade = -1);
  gl_st_res_kind_e kind;
  store_result(line, entry, kind);
  if (kind != want) fail($sformatf("store on %s: %s, expected %s", what, kind.name(), want.name()));
  else if (upgrade >= 0 && (!st_perm_upgrade.exists(
          entry
      ) || st_perm_upgrade[entry] != upgrade)) begin
    fail($sformatf("store on %s: permission miss upgrade flag not %0d", what, upgrade));
  end
endtask

// a snoop whose answer the test works out from the order the pipe chose
task automatic race_snoop(logic [LineW-1:0] line, gl_snp_op_e op, output int unsigned id);
  gl_snp_flit_t flit;
  id            = next_snp_id;
  next_snp_id   = (next_snp_id + 1) % (1 << SnpIdW);
  flit.op       = op;
  flit.snp_id   = SnpIdW'(id);
  flit.line     = line;
  race_ids[id]  = 1;
  race_open[id] = 1;
  exp_touch[line] = exp_touch.exists(line) ? exp_touch[line] + 1 : 1;
  race_state.delete(id);
  race_data.delete(id);
  snp_queue.push_back(flit);
  snoops_sent++;
endtask

// the notice may have gone out before the test knew the line left
function automatic void leave_line(logic [LineW-1:0] line);
  ref_loc[line] = LocNone;
  expect_replace_notice(line);
endfunction

// A store op on every stable state, then on the lines made writable.
task automatic test_store_states();
  logic [LineW-1:0] line_e = make_line(10, 2000);
  logic [LineW-1:0] line_m = make_line(11, 2001);
  logic [LineW-1:0] line_s = make_line(12, 2002);
  logic [LineW-1:0] line_o = make_line(13, 2003);
  logic [LineW-1:0] line_i = make_line(14, 2004);
  logic [LineW-1:0] line_j = make_line(14, 2005);
  fill(line_e, MoesiE);
  fill(line_m, MoesiM);
  fill(line_s, MoesiS);
  fill(line_o, MoesiM);
  settle();
  snoop(line_o, SnpShared);
  settle();

  expect_store("E", line_e, 0, StGrant);
  settle();
  if (st_mem[10][way_of(line_e)] != MoesiM) fail("store grant on E did not write M");
  expect_store("M", line_m, 1, StGrant);
  expect_store("S", line_s, 2, StWait, 1);
  expect_store("O", line_o, 3, StWait, 1);
  expect_store("I", line_i, 4, StWait, 0);
  settle();
  if (line_state(line_s) != MoesiS || line_state(line_o) != MoesiO)
    fail("permission miss changed a state");

  // the upgrade is granted and the woken store asks again
  open_upgrade(2, line_s);
  comp(2);
  settle();
  expect_store("S after Comp", line_s, 2, StGrant);

  // the ReadUnique fills and the store asks again
  fill(line_i, MoesiM);
  settle();
  expect_store("I after its fill", line_i, 4, StGrant);

  // every MSHR answer to a miss of an absent line
  perm_answer = MissMerge;
  expect_store("I, MSHR merges", line_j, 5, StWait, 0);
  perm_answer = MissQueue;
  expect_store("I, MSHR queues", line_j, 5, StWait, 0);
  perm_answer = MissRetry;
  expect_store("I, MSHR retries", line_j, 5, StRetry, 0);
  perm_answer = MissAlloc;
  settle();
endtask

// A line that is in the fill buffer, the victim buffer, owes snoop data or
// is locked gets StRetry, and a grant once that has ended.
task automatic test_store_blocked();
  logic [LineW-1:0] line_fb = make_line(20, 2100);
  logic [LineW-1:0] line_lk = make_line(21, 2101);
  logic [LineW-1:0] line_vb;
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  int unsigned owing_found = 0;
  int w;

  // fill buffer
  inst_hold = 1;
  fill(line_fb, MoesiE);
  step(3);
  expect_store("a line in the fill buffer", line_fb, 0, StRetry);
  inst_hold = 0;
  settle();
  expect_store("the installed line", line_fb, 0, StGrant);
  settle();

  // victim buffer
  home_hold = 1;
  for (int i = 0; i < NumWays; i++) fill(make_line(22, 2200 + i), MoesiM);
  wait_installs();
  fill(make_line(22, 2300), MoesiE);
  while (wb_waiting.size() == 0) step();
  line_vb = wb_waiting[0].line;
  expect_store("a line in the victim buffer", line_vb, 1, StRetry);
  home_hold = 0;
  settle();

  // owing snoop data, in O
  for (int i = 0; i < held + 2; i++) fill(make_line(40 + i, 2400 + i), MoesiM);
  settle();
  dat_hold = 1;
  for (int i = 0; i < held + 2; i++) snoop(make_line(40 + i, 2400 + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  step(5);
  for (int i = 0; i < held + 2; i++) begin
    logic [LineW-1:0] line = make_line(40 + i, 2400 + i);
    w = way_of(line);
    if (w >= 0 && owe_mem[40+i][w]) begin
      owing_found++;
      expect_store("a way owing data", line, 2, StRetry);
    end
  end
  if (owing_found == 0) fail("no way owes data");
  dat_hold = 0;
  settle();

  // locked by the atomic unit
  fill(line_lk, MoesiE);
  settle();
  lock_valid[2] = 1'b1;
  lock_line[2]  = line_lk;
  lock_way[2]   = WayW'(way_of(line_lk));
  expect_store("a locked line", line_lk, 3, StRetry);
  lock_valid[2] = 1'b0;
  step(2);
  expect_store("the unlocked line", line_lk, 3, StGrant);
  settle();
endtask

// While a snoop waits on a locked line, no store op is admitted.
task automatic test_store_snoop_wait();
  logic [LineW-1:0] line_x = make_line(25, 2500);
  logic [LineW-1:0] line_y = make_line(26, 2501);
  fill(line_x, MoesiM);
  fill(line_y, MoesiE);
  settle();
  lock_valid[3] = 1'b1;
  lock_line[3]  = line_x;
  lock_way[3]   = WayW'(way_of(line_x));
  snoop(line_x, SnpUnique);
  while (!snp_wait) step();
  st_result.delete(6);
  store_op(line_y, 6);
  step(40);
  if (st_op_queue.size() == 0 || st_open.exists(6) || st_result.exists(6)) begin
    fail("store op admitted while a snoop waits");
  end
  if (!st_op_stop) fail("st_op_stop_o low while a snoop waits");
  lock_valid[3] = 1'b0;
  settle();
  if (!st_result.exists(6) || st_result[6] != StGrant) fail("store op after the snoop not granted");
endtask

// A store op and a snoop on the same line, the snoop 0 to 4 cycles later.
// Whichever goes first, the snoop sees the store's write or the store asks
// for the line again. A snoop to another line of the set meets the store too.
task automatic test_store_snoop_race();
  gl_snp_op_e ops   [2] = '{SnpUnique, SnpShared};
  gl_moesi_e  states[2] = '{MoesiE, MoesiM};
  int unsigned tag = 2600;
  int unsigned store_first = 0;
  int unsigned snoop_first = 0;
  foreach (ops[o]) begin
    foreach (states[g]) begin
      for (int offset = 0; offset <= 4; offset++) begin
        logic            [LineW-1:0] line = make_line(30, tag++);
        logic            [LineW-1:0] other = make_line(30, tag++);
        gl_st_res_kind_e             kind;
        gl_moesi_e                   want_state;
        bit                          want_data;
        int unsigned                 id;
        int unsigned                 waited = 0;
        fill(line, states[g]);
        fill(other, MoesiS);
        settle();
        st_result.delete(7);
        st_perm_upgrade.delete(7);
        race_lines[line] = 1;
        store_op(line, 7);
        step(offset);
        race_snoop(line, ops[o], id);
        snoop(other, SnpUnique);
        while ((!st_result.exists(
            7
        ) || race_open.exists(
            id
        )) && waited < 500) begin
          step();
          waited++;
        end
        settle();
        if (!st_result.exists(7) || !race_state.exists(id)) begin
          fail($sformatf("offset %0d: store result or SnpResp missing", offset));
          continue;
        end
        kind = st_result[7];
        if (kind == StGrant) begin
          // the store went first: the snoop waited for its write
          store_first++;
          want_state = ops[o] == SnpShared ? MoesiO : MoesiI;
          want_data  = 1;
        end else if (kind == StWait) begin
          snoop_first++;
          want_state = tb_snoop_state(states[g], ops[o]);
          want_data  = tb_snoop_data(states[g], ops[o]);
          if (!st_perm_upgrade.exists(7) || st_perm_upgrade[7] != (want_state != MoesiI))
            fail($sformatf("offset %0d: permission miss upgrade flag wrong after the snoop", offset
                 ));
        end else begin
          fail($sformatf(
               "%s on %s, offset %0d: store got %s",
               ops[o].name(),
               states[g].name(),
               offset,
               kind.name()
               ));
          continue;
        end
        if (race_state[id] != want_state || race_flag[id] != want_data) begin
          fail($sformatf(
               "%s on %s, offset %0d, store %s: SnpResp %s data %0d, expected %s data %0d",
               ops[o].name(),
               states[g].name(),
               offset,
               kind.name(),
               race_state[id].name(),
               race_flag[id],
               want_state.name(),
               want_data
               ));
        end else if (want_data && (!race_data.exists(id) || race_data[id] != ref_data[line])) begin
          fail($sformatf(
               "%s on %s, offset %0d, store %s: SnpData is not the latest line",
               ops[o].name(),
               states[g].name(),
               offset,
               kind.name()
               ));
        end
        if (want_state == MoesiI) leave_line(line);
        else ref_state[line] = want_state;
        race_ids.delete(id);
        race_lines.delete(line);
      end
    end
  end
  if (store_first == 0 || snoop_first == 0) begin
    fail($sformatf(
         "race orders not both seen: store first %0d, snoop first %0d", store_first, snoop_first));
  end
endtask

// Installs into a full set while two store locks and two atomic locks are
// held. No locked way is chosen as victim.
task automatic test_store_victim_lock();
  logic [LineW-1:0] locked[4];
  for (int i = 0; i < NumWays; i++) fill(make_line(35, 2700 + i), MoesiE);
  settle();
  for (int i = 0; i < 4; i++) locked[i] = make_line(35, 2700 + i * (NumWays / 4));
  st_lock_cycles = 600;
  store_op(locked[0], 6);
  store_op(locked[1], 7);
  for (int i = 2; i < 4; i++) begin
    lock_valid[i] = 1'b1;
    lock_line[i]  = locked[i];
    lock_way[i]   = WayW'(way_of(locked[i]));
  end
  step(10);
  if (!st_result.exists(
          6
      ) || st_result[6] != StGrant || !st_result.exists(
          7
      ) || st_result[7] != StGrant)
    fail("store ops on the set not granted");
  for (int i = 0; i < NumWays + 4; i++) fill(make_line(35, 2800 + i), MoesiE);
  wait_installs();
  foreach (locked[i]) begin
    if (way_of(locked[i]) < 0) fail($sformatf("locked line %h replaced", locked[i]));
  end
  for (int i = 2; i < 4; i++) lock_valid[i] = 1'b0;
  st_lock_cycles = 4;
  settle(8000);
endtask

// Every install writes the micro-tag that its fill buffer line carries.
task automatic test_fill_utag();
  int unsigned start = utag_checks;
  for (int i = 0; i < 3 * NumFb; i++) fill(make_line(45 + i % 4, 2900 + i), MoesiE);
  settle();
  if (utag_checks - start != 3 * NumFb) begin
    fail($sformatf("%0d micro-tag writes for %0d installs", utag_checks - start, 3 * NumFb));
  end
endtask

// ------------------------------------------------------------------------
// ATOMIC UNIT SOURCE

// Snoop data held back on DAT out until a SnpShared on line leaves it owed
// in its way. The lines of sets base to base + NumSnpDataBuf fill the output
// buffer and the snoop data buffer first.
task automatic make_owing(logic [LineW-1:0] line, int unsigned base, int unsigned tag);
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  for (int i = 0; i < held; i++) fill(make_line(base + i, tag + i), MoesiM);
  settle();
  dat_hold = 1;
  for (int i = 0; i < held; i++) snoop(make_line(base + i, tag + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  // the last filler may owe too, until its read-out takes the line freed by DAT out
  step(10);
  snoop(line, SnpShared);
  while (exp_rsp.size() != 0) step();
  step(5);
  if (way_of(line) < 0 || !owe_mem[line[SetW-1:0]][way_of(line)])
    fail($sformatf("line %h does not owe its data", line));
endtask

// a WriteClean whose answer the home holds, so its way stays pinned
task automatic pin_line(logic [LineW-1:0] line);
  home_hold = 1;
  expect_amo("a line to pin", AmoOpClean, line, AmoResWb);
  while (!clean_open.exists(line)) step();
endtask

// Every decision row of LR, SC and AMO ops.
task automatic test_amo_unique();
  logic [LineW-1:0] line_e = make_line(10, 3000);
  logic [LineW-1:0] line_m = make_line(11, 3001);
  logic [LineW-1:0] line_s = make_line(12, 3002);
  logic [LineW-1:0] line_o = make_line(13, 3003);
  logic [LineW-1:0] line_i = make_line(14, 3004);
  logic [LineW-1:0] line_w = make_line(15, 3005);
  logic [LineW-1:0] line_p = make_line(16, 3006);
  logic [LineW-1:0] line_fb = make_line(17, 3007);
  logic [LineW-1:0] line_vb;
  logic [LineW-1:0] line_ow = make_line(18, 3008);
  fill(line_e, MoesiE);
  fill(line_m, MoesiM);
  fill(line_s, MoesiS);
  fill(line_o, MoesiM);
  fill(line_w, MoesiE);
  fill(line_p, MoesiM);
  settle();
  snoop(line_o, SnpShared);
  settle();

  // LR keeps E, an AMO writes M, M is granted as it is
  expect_amo("E, LR", AmoOpUnique, line_e, AmoResGrant);
  settle();
  if (st_mem[10][way_of(line_e)] != MoesiE) fail("LR changed the state of its line");
  expect_amo("E, AMO", AmoOpUnique, line_e, AmoResGrant, 1);
  settle();
  if (st_mem[10][way_of(line_e)] != MoesiM) fail("AMO grant on E did not write M");
  expect_amo("M, AMO", AmoOpUnique, line_m, AmoResGrant, 1);
  settle();

  // a store lock retries, the unit's own lock slots are ignored
  lock_valid[0] = 1'b1;
  lock_line[0]  = line_w;
  lock_way[0]   = WayW'(way_of(line_w));
  expect_amo("a line locked by a store", AmoOpUnique, line_w, AmoResRetry, 1);
  expect_amo("a line locked by a store, SC", AmoOpUnique, line_w, AmoResRetry, 1, 1);
  lock_valid[0] = 1'b0;
  for (int s = NumStLocks; s < NumLocks; s++) begin
    lock_valid[s] = 1'b1;
    lock_line[s]  = line_w;
    lock_way[s]   = WayW'(way_of(line_w));
  end
  expect_amo("a line in the unit's own lock slots", AmoOpUnique, line_w, AmoResGrant, 1);
  for (int s = NumStLocks; s < NumLocks; s++) lock_valid[s] = 1'b0;
  settle();

  // an SC without the line in E or M fails and sends nothing
  expect_amo("S, SC", AmoOpUnique, line_s, AmoResFail, 1, 1);
  expect_amo("O, SC", AmoOpUnique, line_o, AmoResFail, 1, 1);
  expect_amo("I, SC", AmoOpUnique, line_i, AmoResFail, 1, 1);
  expect_amo("E now M, SC", AmoOpUnique, line_e, AmoResGrant, 1, 1);
  settle();

  // permission misses
  expect_amo("S", AmoOpUnique, line_s, AmoResWait, 1);
  expect_amo("O", AmoOpUnique, line_o, AmoResWait, 1);
  expect_amo("I", AmoOpUnique, line_i, AmoResWait, 1);
  perm_answer = MissRetry;
  expect_amo("S, MSHR retries", AmoOpUnique, line_s, AmoResRetry, 1);
  expect_amo("I, MSHR retries", AmoOpUnique, line_i, AmoResRetry);
  perm_answer = MissAlloc;
  settle();

  // the upgrade and the fill are granted, and the op asks again
  open_upgrade(2, line_s);
  comp(2);
  settle();
  expect_amo("S after Comp", AmoOpUnique, line_s, AmoResGrant, 1);
  fill(line_i, MoesiM);
  settle();
  expect_amo("I after its fill", AmoOpUnique, line_i, AmoResGrant, 1);
  settle();

  // fill buffer, victim buffer, owing, pinned in O
  inst_hold = 1;
  fill(line_fb, MoesiE);
  step(3);
  expect_amo("a line in the fill buffer", AmoOpUnique, line_fb, AmoResRetry, 1);
  inst_hold = 0;
  settle();

  home_hold = 1;
  for (int i = 0; i < NumWays; i++) fill(make_line(22, 3100 + i), MoesiM);
  wait_installs();
  fill(make_line(22, 3200), MoesiE);
  while (wb_waiting.size() == 0) step();
  line_vb = wb_waiting[0].line;
  expect_amo("a line in the victim buffer", AmoOpUnique, line_vb, AmoResRetry, 1);
  expect_amo("a line in the victim buffer, SC", AmoOpUnique, line_vb, AmoResFail, 1, 1);
  home_hold = 0;
  settle();

  fill(line_ow, MoesiM);
  settle();
  make_owing(line_ow, 40, 3300);
  expect_amo("a way owing data", AmoOpUnique, line_ow, AmoResRetry, 1);
  dat_hold = 0;
  settle();

  snoop(line_p, SnpShared);
  settle();
  pin_line(line_p);
  expect_amo("a pinned line in O", AmoOpUnique, line_p, AmoResRetry, 1);
  home_hold = 0;
  settle();
  if (line_state(line_p) != MoesiS) fail("WriteClean of O did not leave S");
endtask

// CBO clean and flush of lines in M, O, E, S and absent, and every reason to
// retry.
task automatic test_amo_cbo();
  gl_moesi_e        states[5] = '{MoesiM, MoesiO, MoesiE, MoesiS, MoesiI};
  gl_moesi_e        cleaned[5] = '{MoesiE, MoesiS, MoesiE, MoesiS, MoesiI};
  gl_amo_op_kind_e  kinds[2] = '{AmoOpClean, AmoOpFlush};
  int unsigned      done_before;
  int unsigned      wb_before;
  logic [LineW-1:0] line;
  logic [LineW-1:0] line_fb = make_line(30, 3500);
  logic [LineW-1:0] line_ow = make_line(31, 3501);
  logic [LineW-1:0] line_mshr = make_line(32, 3502);
  logic [LineW-1:0] line_vb;
  logic [LineW-1:0] line_lk = make_line(33, 3503);
  logic [LineW-1:0] line_pin = make_line(34, 3504);

  foreach (kinds[k]) begin
    foreach (states[g]) begin
      gl_amo_res_kind_e want;
      line = make_line(20 + k * 5 + g, 3400 + k * 5 + g);
      if (states[g] != MoesiI) begin
        fill(line, states[g] == MoesiO ? MoesiM : states[g]);
        settle();
        if (states[g] == MoesiO) snoop(line, SnpShared);
        settle();
      end
      want = states[g] inside {MoesiM, MoesiO} ? AmoResWb : AmoResDone;
      done_before = amo_wb_done_seen;
      wb_before = wb_data_seen;
      expect_amo(states[g].name(), kinds[k], line, want);
      settle();
      if (want == AmoResWb && amo_wb_done_seen != done_before + 1)
        fail($sformatf("%s of %s: no done pulse", kinds[k].name(), states[g].name()));
      if (want == AmoResWb && wb_data_seen != wb_before + 1)
        fail($sformatf("%s of %s: no WbData", kinds[k].name(), states[g].name()));
      if (want == AmoResDone && wb_data_seen != wb_before)
        fail($sformatf("%s of %s: WbData sent", kinds[k].name(), states[g].name()));
      if (kinds[k] == AmoOpClean && line_state(line) != cleaned[g])
        fail($sformatf("clean of %s left %s", states[g].name(), line_state(line).name()));
      if (kinds[k] == AmoOpFlush && (line_state(line) != MoesiI || way_of(line) >= 0))
        fail($sformatf("flush of %s left the line in the cache", states[g].name()));
    end
  end

  // every reason to retry, for both kinds
  fill(line_ow, MoesiM);
  fill(line_lk, MoesiM);
  fill(line_pin, MoesiM);
  settle();
  foreach (kinds[k]) begin
    inst_hold = 1;
    fill(line_fb, MoesiM);
    step(3);
    expect_amo("a line in the fill buffer", kinds[k], line_fb, AmoResRetry);
    inst_hold = 0;
    settle();
    expect_amo("a line that left the fill buffer", AmoOpFlush, line_fb, AmoResWb);
    settle();

    lock_valid[1] = 1'b1;
    lock_line[1]  = line_lk;
    lock_way[1]   = WayW'(way_of(line_lk));
    expect_amo("a line locked by a store", kinds[k], line_lk, AmoResRetry);
    lock_valid[1] = 1'b0;
    lock_valid[NumStLocks] = 1'b1;
    lock_line[NumStLocks]  = line_lk;
    lock_way[NumStLocks]   = WayW'(way_of(line_lk));
    lock_valid[NumStLocks+1] = 1'b1;
    lock_line[NumStLocks+1]  = line_lk;
    lock_way[NumStLocks+1]   = WayW'(way_of(line_lk));
    expect_amo("a line in the unit's own lock slots", kinds[k], line_lk,
               line_state(line_lk) inside {MoesiM, MoesiO} ? AmoResWb : AmoResDone);
    lock_valid[NumStLocks] = 1'b0;
    lock_valid[NumStLocks+1] = 1'b0;
    settle();

    mshr_valid[7]   = 1'b1;
    mshr_line[7]    = line_mshr;
    mshr_upgrade[7] = 1'b0;
    expect_amo("a line with an MSHR open", kinds[k], line_mshr, AmoResRetry);
    mshr_valid[7] = 1'b0;

    pin_line(line_pin);
    expect_amo("a pinned line", kinds[k], line_pin, AmoResRetry);
    home_hold = 0;
    settle();
    snoop(line_pin, SnpShared);
    settle();
    if (line_state(line_pin) != MoesiS) fail("pinned line not in S");
    snoop(line_pin, SnpUnique);
    settle();
    fill(line_pin, MoesiM);
    settle();
  end

  home_hold = 1;
  for (int i = 0; i < NumWays; i++) fill(make_line(36, 3600 + i), MoesiM);
  wait_installs();
  fill(make_line(36, 3700), MoesiE);
  while (wb_waiting.size() == 0) step();
  line_vb = wb_waiting[0].line;
  expect_amo("a line in the victim buffer", AmoOpClean, line_vb, AmoResRetry);
  expect_amo("a line in the victim buffer", AmoOpFlush, line_vb, AmoResRetry);
  home_hold = 0;
  settle();

  make_owing(line_ow, 40, 3800);
  expect_amo("a way owing data", AmoOpClean, line_ow, AmoResRetry);
  expect_amo("a way owing data", AmoOpFlush, line_ow, AmoResRetry);
  dat_hold = 0;
  settle();
  expect_amo("the line once its data left", AmoOpFlush, line_ow, AmoResWb);
  settle();
endtask

// WriteClean meets SnpUnique before WbGo: the way answers with its data, the
// entry turns stale and frees at WbStale, with the done pulse and no WbData.
task automatic test_amo_clean_stale();
  logic [LineW-1:0] line = make_line(40, 3900);
  int unsigned done_before;
  int unsigned wb_before;
  fill(line, MoesiM);
  settle();
  done_before = amo_wb_done_seen;
  wb_before = wb_data_seen;
  pin_line(line);
  snoop(line, SnpUnique);
  wait_answers();
  if (amo_wb_done_seen != done_before) fail("done pulse before WbStale");
  home_hold = 0;
  settle();
  if (amo_wb_done_seen != done_before + 1) fail("no done pulse after WbStale");
  if (wb_data_seen != wb_before) fail("WbData sent for a stale WriteClean");
  if (snp_data_seen != 1) fail("SnpUnique on the pinned line sent no SnpData");
endtask

// SnpShared before WbGo turns the pinned M into O, and WbGo then O into S.
task automatic test_amo_clean_shared();
  logic [LineW-1:0] line = make_line(41, 3910);
  int unsigned done_before;
  fill(line, MoesiM);
  settle();
  done_before = amo_wb_done_seen;
  pin_line(line);
  snoop(line, SnpShared);
  wait_answers();
  step(5);
  if (st_mem[41][way_of(line)] != MoesiO) fail("pinned M not O after SnpShared");
  home_hold = 0;
  settle();
  if (st_mem[41][way_of(line)] != MoesiS) fail("WbGo did not turn O into S");
  if (amo_wb_done_seen != done_before + 1) fail("no done pulse after WbData");
  if (wb_data_seen != 1 || snp_data_seen != 1) fail("WbData or SnpData missing");
endtask

// Installs fill the set of a pinned way, which is never their victim, and a
// walk step and a flush retry on it.
task automatic test_amo_clean_pinned();
  logic [LineW-1:0] line = make_line(42, 3920);
  int way;
  fill(line, MoesiM);
  settle();
  way = way_of(line);
  pin_line(line);
  for (int i = 0; i < 2 * NumWays; i++) begin
    fill(make_line(42, 4000 + i), MoesiE);
    if (i % NumFb == NumFb - 1) wait_installs();
    if (way_of(line) != way || st_mem[42][way] != MoesiM)
      fail($sformatf("pinned line left way %0d after %0d installs", way, i));
  end
  wait_installs();
  if (way_of(line) != way) fail("pinned line replaced");
  expect_amo("a pinned way", AmoOpWalk, make_line(42, 0), AmoResRetry, 0, 0, way);
  expect_amo("a pinned line", AmoOpFlush, line, AmoResRetry);
  home_hold = 0;
  settle();
  if (st_mem[42][way] != MoesiE) fail("WbGo did not turn M into E");
  // unpinned now, so the next installs may take it
  for (int i = 0; i < NumWays; i++) fill(make_line(42, 4100 + i), MoesiE);
  settle();
endtask

// A walk over one set with a way in every state and one owing data.
task automatic test_amo_walk();
  int unsigned      set = 50;
  logic [LineW-1:0] line_m = make_line(set, 4200);
  logic [LineW-1:0] line_o = make_line(set, 4201);
  logic [LineW-1:0] line_e = make_line(set, 4202);
  logic [LineW-1:0] line_s = make_line(set, 4203);
  logic [LineW-1:0] line_ow = make_line(set, 4204);
  int               owing_way;
  gl_amo_res_kind_e res;
  fill(line_m, MoesiM);
  fill(line_o, MoesiM);
  fill(line_e, MoesiE);
  fill(line_s, MoesiS);
  fill(line_ow, MoesiM);
  settle();
  snoop(line_o, SnpShared);
  settle();
  make_owing(line_ow, 52, 4300);
  owing_way = way_of(line_ow);

  // The owing way is retried first, while DAT out is stopped. The dirty
  // lines need DAT out to free their victim buffer lines.
  expect_amo("the owing way", AmoOpWalk, make_line(set, 0), AmoResRetry, 0, 0, owing_way);
  dat_hold = 0;
  settle();

  // a store lock on one way retries too
  lock_valid[0] = 1'b1;
  lock_line[0]  = line_e;
  lock_way[0]   = WayW'(way_of(line_e));
  expect_amo("a way locked by a store", AmoOpWalk, make_line(set, 0), AmoResRetry, 0, 0,
             way_of(line_e));
  lock_valid[0] = 1'b0;

  for (int w = 0; w < NumWays; w++) begin
    amo_do(AmoOpWalk, make_line(set, 0), res, 0, 0, w);
    if (res != AmoResDone) fail($sformatf("walk of way %0d: %s", w, res.name()));
  end
  settle();
  for (int w = 0; w < NumWays; w++) begin
    if (st_mem[set][w] != MoesiI) fail($sformatf("way %0d of the walked set in %s", w,
                                                  st_mem[set][w].name()));
  end
endtask

// An LR opens its hold window, a snoop on the line waits in a slot, and an
// SC of the reservation is still admitted and granted. The snoop is
// answered after the SC's write has landed, with the written data.
task automatic test_amo_sc_snoop();
  logic [LineW-1:0] line = make_line(55, 4400);
  int unsigned      id;
  int unsigned      waited = 0;
  fill(line, MoesiE);
  settle();
  lr_hold_cycles = 16;
  amo_lock_cycles = 3;
  expect_amo("E, LR", AmoOpUnique, line, AmoResGrant);
  race_snoop(line, SnpUnique, id);
  while (!snp_wait && waited < 50) begin
    step();
    waited++;
  end
  if (!snp_wait) fail("snoop on the held line did not wait");
  expect_amo("the held line, SC", AmoOpUnique, line, AmoResGrant, 1, 1);
  if (!race_open.exists(id)) fail("snoop answered before the SC's write");
  while (race_open.exists(id) && waited < 500) begin
    step();
    waited++;
  end
  settle();
  if (!race_state.exists(id) || race_state[id] != MoesiI || !race_flag[id]) begin
    fail("snoop after the SC not answered I with data");
  end else if (!race_data.exists(id) || race_data[id] != ref_data[line]) begin
    fail("SnpData after the SC does not carry the SC's write");
  end
  leave_line(line);
  race_ids.delete(id);
  lr_hold_cycles = 0;
endtask

// ------------------------------------------------------------------------
// INSTALL GRANT

typedef enum {
  PermStore,
  PermRead,  // LR
  PermWrite  // SC or AMO
} perm_kind_e;

typedef enum {
  InstE,
  InstM,
  InstS,
  InstComp
} inst_case_e;

// A store or atomic waits on a fill or an upgrade, and a snoop on its line
// arrives offset cycles after the fill is offered or the Comp is taken. The
// install grants the target unless the snoop changed the fill first, and a
// granted target writes before the snoop is answered.
task automatic install_case(perm_kind_e kind, inst_case_e inst, int unsigned offset,
                            gl_snp_op_e op, logic [LineW-1:0] line, output bit granted);
  int unsigned      entry = 5;
  int unsigned      index = 3;
  int unsigned      id;
  int unsigned      waited = 0;
  gl_perm_tgt_t     perm;
  gl_moesi_e        grant;
  gl_moesi_e        held_state;
  gl_moesi_e        want_state;
  bit               want_data;
  bit               write = kind != PermRead;
  bit               handed;
  bit               woken;
  gl_amo_res_kind_e amo_kind;
  string            what;
  what = $sformatf("%s on %s, %s at offset %0d", kind.name(), inst.name(), op.name(), offset);
  granted = 0;
  grant = inst == InstE ? MoesiE : inst == InstS ? MoesiS : MoesiM;

  // the line in S for an upgrade, absent for a fill
  if (inst == InstComp) begin
    fill(line, MoesiS);
    settle();
  end

  inst_taken_cycle.delete(line);
  inst_done_cycle.delete(line);
  fb_snoop_cycle.delete(line);

  // the store or atomic waits on the miss
  perm.valid = 1'b1;
  perm.amo   = kind != PermStore;
  perm.entry = kind == PermStore ? StBufW'(entry) : '0;
  if (kind == PermStore) begin
    expect_store(what, line, entry, StWait, inst == InstComp);
  end else begin
    amo_do(AmoOpUnique, line, amo_kind, write);
    if (amo_kind != AmoResWait) fail($sformatf("%s: %s, expected AmoResWait", what, amo_kind.name()));
  end
  step(2);

  // the install and the snoop
  if (inst == InstComp) begin
    open_upgrade(index, line);
    comp(index, perm);
    while (!inst_taken_cycle.exists(line) && waited < 200) begin
      step();
      waited++;
    end
  end else begin
    fill(line, grant, perm);
  end
  step(offset);
  race_snoop(line, op, id);
  waited = 0;
  while ((race_open.exists(id) || !inst_done_cycle.exists(line)) && waited < 500) begin
    step();
    waited++;
  end
  settle();
  if (!race_state.exists(id) || !inst_done_cycle.exists(line)) begin
    fail($sformatf("%s: SnpResp or install missing", what));
    race_ids.delete(id);
    return;
  end

  // which went first, and the answer it implies
  granted = grant_cycle.exists(line);
  held_state = grant;
  if (granted) begin
    if (inst == InstS) fail($sformatf("%s: a line installed in S granted its target", what));
    if (write) held_state = MoesiM;
    if (rsp_cycle[id] <= grant_cycle[line])
      fail($sformatf("%s: SnpResp in cycle %0d, not after the grant in %0d", what, rsp_cycle[id],
                     grant_cycle[line]));
    if (write && (!landed_cycle.exists(line) || rsp_cycle[id] <= landed_cycle[line]))
      fail($sformatf("%s: SnpResp before the granted write landed", what));
  end else begin
    // the snoop changed the fill first, or the fill was shared: the target
    // was handed to an Upgrade, or woken where the line was left I
    if (inst == InstComp) fail($sformatf("%s: the upgrade did not grant its target", what));
    if (inst != InstS && (!fb_snoop_cycle.exists(line)
                          || fb_snoop_cycle[line] >= inst_done_cycle[line]))
      fail($sformatf("%s: no grant, but no snoop changed the fill buffer line first", what));
    handed = handed_over.exists(line);
    woken  = kind == PermStore ? perm_woken.exists(entry) : amo_woken;
    if (handed == woken)
      fail($sformatf("%s: target handed over %0d and woken %0d", what, handed, woken));
  end
  want_state = tb_snoop_state(held_state, op);
  want_data  = tb_snoop_data(held_state, op);
  if (race_state[id] != want_state || race_flag[id] != want_data) begin
    fail($sformatf("%s, granted %0d: SnpResp %s data %0d, expected %s data %0d", what, granted,
                   race_state[id].name(), race_flag[id], want_state.name(), want_data));
  end else if (want_data && (!race_data.exists(id) || race_data[id] != ref_data[line])) begin
    fail($sformatf("%s, granted %0d: SnpData is not the latest line", what, granted));
  end
  if (want_state == MoesiI) leave_line(line);
  else ref_state[line] = want_state;
  race_ids.delete(id);
  if (inst == InstComp) mshr_valid[index] = 1'b0;

  // The Upgrade that took the target is answered: Comp while the line is
  // still shared, or, once a snoop took the line, CompData for the converted
  // request. Its install grants the target.
  if (handed) begin
    if (want_state == MoesiI) begin
      fill(line, MoesiM, perm);
    end else begin
      open_upgrade(index, line);
      comp(index, perm);
    end
    settle();
    if (!grant_cycle.exists(line))
      fail($sformatf("%s: the Upgrade that took the target did not grant it", what));
    mshr_valid[index] = 1'b0;
  end
endtask

task automatic test_install_grant();
  perm_kind_e  kinds[3] = '{PermStore, PermRead, PermWrite};
  inst_case_e  insts[4] = '{InstE, InstM, InstS, InstComp};
  int unsigned tag = 3000;
  int unsigned first[2] = '{0, 0};  // fills E or M: snoop first, install first
  int unsigned start_st = inst_st_grants;
  int unsigned start_amo = inst_amo_grants;
  foreach (kinds[k]) begin
    foreach (insts[i]) begin
      for (int unsigned offset = 0; offset <= 14; offset++) begin
        gl_snp_op_e op = offset % 2 ? SnpShared : SnpUnique;
        bit granted;
        install_case(kinds[k], insts[i], offset, op, make_line(50 + offset % 8, tag++), granted);
        if (insts[i] inside {InstE, InstM}) first[granted]++;
      end
    end
  end
  if (first[0] == 0 || first[1] == 0)
    fail($sformatf("fill orders not both seen: snoop first %0d, install first %0d", first[0],
                   first[1]));
  if (inst_st_grants == start_st || inst_amo_grants == start_amo)
    fail("no install grant of a store or of the atomic unit");
  $display("install_grant: %0d store and %0d atomic install grants, %0d wakes, snoop first %0d",
           inst_st_grants - start_st, inst_amo_grants - start_amo, inst_wakes, first[0]);
endtask

// With both store lock slots held by granted stores, a second pass that
// grants a store entry waits at T0. It is admitted once a slot is free, and
// its grant then finds that slot.
task automatic test_install_room();
  logic [LineW-1:0] held[2];
  logic [LineW-1:0] line = make_line(60, 3200);
  gl_perm_tgt_t     perm;
  longint unsigned  freed;
  held[0] = make_line(61, 3201);
  held[1] = make_line(62, 3202);
  fill(held[0], MoesiE);
  fill(held[1], MoesiE);
  settle();

  // both slots locked for a long write, then the entry waits on its miss
  st_lock_cycles = 80;
  store_op(held[0], 6);
  store_op(held[1], 7);
  step(8);
  if (!sb_busy[0] || !sb_busy[1]) fail("the two store ops did not take both lock slots");
  expect_store("the install's own line", line, 5, StWait, 0);
  if (st_inst_room) fail("st_inst_room_i high with both slots locked");
  perm.valid = 1'b1;
  perm.amo   = 1'b0;
  perm.entry = StBufW'(5);
  fill(line, MoesiE, perm);
  step(40);
  if (inst_done_cycle.exists(line)) fail("install granted a store entry with no free lock slot");
  if (grant_cycle.exists(line)) fail("install grant while both lock slots were held");

  // the first slot frees, and the grant follows
  while (sb_busy[0] && sb_busy[1]) step();
  freed = cyc;
  st_lock_cycles = 4;
  while (!inst_done_cycle.exists(line) && cyc < freed + 100) step();
  settle(8000);
  if (!grant_cycle.exists(line)) fail("install did not grant the waiting store once a slot freed");
  else if (grant_cycle[line] < freed) fail("install grant before a lock slot freed");
  else $display("install_room: grant %0d cycles after a slot freed", grant_cycle[line] - freed);
endtask

`include "gl_coh_tests_races.svh"
`include "gl_coh_tests_owed.svh"
`include "gl_coh_tests_wb.svh"
`include "gl_coh_tests_ids.svh"

task automatic run_test(string name);
  case (name)
    "snoop_table": test_snoop_table();
    "evict": test_evict();
    "victim_snoop": test_victim_snoop();
    "fill_buffer_snoop": test_fill_buffer_snoop();
    "same_set": test_same_set();
    "upgrade": test_upgrade();
    "upgrade_convert": test_upgrade_convert();
    "upgrade_not_victim": test_upgrade_not_victim();
    "upgrade_then_fill": test_upgrade_then_fill();
    "owed_data": test_owed_data();
    "lock_wait": test_lock_wait();
    "second_pass_snoop": test_second_pass_snoop();
    "notice_overflow": test_notice_overflow();
    "snoop_flood": test_snoop_flood();
    "owed_bound": test_owed_bound();
    "random": test_random();
    "store_random": test_random(30);
    "store_states": test_store_states();
    "store_blocked": test_store_blocked();
    "store_snoop_wait": test_store_snoop_wait();
    "store_snoop_race": test_store_snoop_race();
    "store_victim_lock": test_store_victim_lock();
    "fill_utag": test_fill_utag();
    "amo_unique": test_amo_unique();
    "amo_cbo": test_amo_cbo();
    "amo_clean_stale": test_amo_clean_stale();
    "amo_clean_shared": test_amo_clean_shared();
    "amo_clean_pinned": test_amo_clean_pinned();
    "amo_walk": test_amo_walk();
    "amo_sc_snoop": test_amo_sc_snoop();
    "install_grant": test_install_grant();
    "install_room": test_install_room();
    "upgrade_from_o_snpshared": test_upgrade_from_o_snpshared();
    "writeclean_then_store": test_writeclean_then_store();
    "evict_in_flight_snoop": test_evict_in_flight_snoop();
    "snoop_owes_data_in_i": test_snoop_owes_data_in_i();
    "many_owed_lines": test_many_owed_lines();
    "owing_snoop_dropped": test_owing_snoop_dropped();
    "wb_stray_victim": test_wb_stray_victim();
    "wb_stray_clean": test_wb_stray_clean();
    "wb_stale_race": test_wb_stale_race();
    "same_id_wait_slot": test_same_id_wait_slot();
    "owed_reset": test_owed_reset();
    default: fail($sformatf("no test %s", name));
  endcase
endtask
