// Tests of owed snoop data with many snoops open, and of snoops that meet owed data.

// Dirty lines in ways and in held fill buffer lines get one snoop for every
// snoop id, one every four cycles, while DAT out, REQ and the notice channel
// are stopped. Every SnpResp must come within the snoop bound, most of the
// data stays owed, and once DAT out opens every line leaves exactly once, with
// its own id and its latest data, which the SnpData monitor checks.
task automatic test_many_owed_lines();
  localparam int unsigned SnoopBound = 32;
  localparam int unsigned NumIds = 1 << SnpIdW;
  localparam int unsigned Gap = 4;
  int unsigned      way_lines = NumIds - NumFb;
  logic [LineW-1:0] lines            [$];
  int unsigned      sent_at          [int unsigned];
  int unsigned      next = 0;
  int unsigned      longest = 0;
  int unsigned      answers = 0;
  int unsigned      owing_ways = 0;
  int unsigned      data_before;

  // lines in M, two to a set, and one held fill of M per fill buffer line
  for (int k = 0; k < int'(way_lines); k++) begin
    lines.push_back(make_line(k % 32, 7000 + k / 32));
    fill(lines[k], MoesiM);
  end
  settle();
  inst_hold = 1;
  for (int e = 0; e < int'(NumFb); e++) begin
    lines.push_back(make_line(40 + e, 7100 + e));
    fill(lines[way_lines+e], MoesiM);
  end

  dat_hold = 1;
  req_stop_pct = 100;
  evn_stop_pct = 100;
  step(2);
  data_before = snp_data_seen;

  // a snoop every Gap cycles, each answer timed from its snoop's arrival
  for (int c = 0; next < lines.size() || exp_rsp.size() != 0; c++) begin
    if (c > int'(Gap * NumIds) + 500) begin
      fail("snoops still unanswered with DAT out held");
      break;
    end
    if (c % Gap == 0 && next < lines.size()) begin
      sent_at[next_snp_id] = cyc;
      snoop(lines[next], next % 2 ? SnpUnique : SnpShared);
      next++;
    end
    step();
    #1;
    if (rsp_valid && !rsp_stop && sent_at.exists(rsp.id)) begin
      int unsigned wait_cycles = cyc - sent_at[rsp.id];
      if (wait_cycles > longest) longest = wait_cycles;
      if (wait_cycles > SnoopBound)
        fail($sformatf("snoop %0d answered after %0d cycles with DAT out held", rsp.id,
                       wait_cycles));
      sent_at.delete(rsp.id);
      answers++;
    end
  end

  for (int s = 0; s < NumSets; s++) begin
    for (int w = 0; w < NumWays; w++) owing_ways += owe_mem[s][w];
  end
  $display("many_owed_lines: %0d snoops answered, longest %0d cycles, %0d ways owing",
           answers, longest, owing_ways);
  if (answers != NumIds) fail($sformatf("%0d of %0d SnpResp timed", answers, NumIds));
  if (owing_ways <= 8) fail($sformatf("only %0d ways owe data", owing_ways));
  if (snp_data_seen != data_before) fail("SnpData left DAT out while it was held");

  dat_hold = 0;
  req_stop_pct = 0;
  evn_stop_pct = 0;
  inst_hold = 0;
  settle(20000);
  if (snp_data_seen - data_before != NumIds)
    fail($sformatf("%0d SnpData for %0d snoops with data", snp_data_seen - data_before, NumIds));
endtask

// a way of the line's set with its tag and the owing flag, in any state
function automatic bit line_owes(logic [LineW-1:0] line);
  for (int w = 0; w < NumWays; w++) begin
    if (owe_mem[line[SetW-1:0]][w] && tag_mem[line[SetW-1:0]][w] == line[LineW-1:SetW]) return 1;
  end
  return 0;
endfunction

// Drops one snoop of a faulty home and waits for its protocol error. The
// state pipe asserts against every protocol error, so assertions are off
// around the drop.
task automatic drop_snoop(string what, logic [LineW-1:0] line, gl_snp_op_e op, int unsigned id);
  int unsigned waited = 0;
  proto_due = 1;
  $assertoff;
  bad_snoop(line, op, id);
  while (proto_due != 0 && waited < 20) begin
    step();
    waited++;
  end
  step(3);
  $asserton;
  if (snp_queue.size() != 0) fail($sformatf("%s: snoop not taken", what));
  if (proto_due != 0) fail($sformatf("%s: no protocol error flagged", what));
  proto_due = 0;
endtask

// Snoops that a home keeping H6 never sends meet owed data: an owing way in
// O, an owing way left in I, an owing fill buffer line, and the id of a snoop
// whose data is still owed, on a line in M elsewhere. Each is dropped with a
// protocol error and gets no SnpResp and no SnpData, the reference does not
// change for it, and the owed data still leaves once.
task automatic test_owing_snoop_dropped();
  localparam int unsigned NumIds = 1 << SnpIdW;
  int unsigned      held = Cfg.NumSnpDataBuf + 1;
  logic [LineW-1:0] line_o = make_line(50, 8000);
  logic [LineW-1:0] line_i = make_line(51, 8001);
  logic [LineW-1:0] line_fb = make_line(52, 8002);
  logic [LineW-1:0] line_m = make_line(53, 8003);
  int unsigned      id_o;
  int unsigned      data_before;
  int               way;

  fill(line_o, MoesiM);
  fill(line_i, MoesiM);
  fill(line_m, MoesiM);
  for (int i = 0; i < int'(held); i++) fill(make_line(40 + i, 8100 + i), MoesiM);
  settle();
  data_before = snp_data_seen;

  // DAT out held and the snoop data buffer full, so the next data stays owed
  dat_hold = 1;
  for (int i = 0; i < int'(held); i++) snoop(make_line(40 + i, 8100 + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  step(10);
  id_o = next_snp_id;
  snoop(line_o, SnpShared);
  snoop(line_i, SnpUnique);
  inst_hold = 1;
  fill(line_fb, MoesiM);
  step(2);
  snoop(line_fb, SnpUnique);
  while (exp_rsp.size() != 0) step();
  step(5);
  way = way_of(line_o);
  if (way < 0 || st_mem[50][way] != MoesiO || !owe_mem[50][way])
    fail("line in O does not owe its data");
  if (way_of(line_i) >= 0 || !line_owes(line_i)) fail("line left in I owes nothing");

  drop_snoop("owing way in O", line_o, SnpUnique, next_snp_id);
  next_snp_id = (next_snp_id + 1) % NumIds;
  drop_snoop("owing way in I", line_i, SnpShared, next_snp_id);
  next_snp_id = (next_snp_id + 1) % NumIds;
  drop_snoop("owing fill buffer line", line_fb, SnpShared, next_snp_id);
  next_snp_id = (next_snp_id + 1) % NumIds;
  drop_snoop("id with owed data", line_m, SnpUnique, id_o);

  inst_hold = 0;
  dat_hold = 0;
  settle();
  if (snp_data_seen - data_before != held + 3)
    fail($sformatf("%0d SnpData, expected %0d", snp_data_seen - data_before, held + 3));
  if (line_state(line_m) != MoesiM || way_of(line_m) < 0
      || st_mem[53][way_of(line_m)] != MoesiM)
    fail("the snoop with a reused id changed its line");

  // the dropped snoops gave their RSP slots back
  snoop(line_m, SnpShared);
  snoop(line_o, SnpUnique);
  settle();
endtask
