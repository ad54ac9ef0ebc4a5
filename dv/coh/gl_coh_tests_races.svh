// RACES ON ONE LINE

// An Upgrade from O meets a SnpShared. The way answers O with its data, the
// Upgrade stays open, and Comp then writes M.
task automatic test_upgrade_from_o_snpshared();
  logic [LineW-1:0] line = make_line(47, 5100);
  int unsigned      index = 2;
  int               way;
  fill(line, MoesiM);
  settle();
  snoop(line, SnpShared);
  settle();
  way = way_of(line);

  open_upgrade(index, line);
  step(3);
  snoop(line, SnpShared);
  wait_answers();
  step(5);
  if (converted[index] || !mshr_upgrade[index]) fail("SnpShared converted an Upgrade from O");
  if (way_of(line) != way || st_mem[47][way] != MoesiO)
    fail("SnpShared on a line upgrading from O did not leave it in O");

  comp(index);
  settle();
  if (upgrades_done != 1) fail("Comp after the SnpShared not installed");
  if (way_of(line) != way || st_mem[47][way] != MoesiM) fail("Comp did not write M");
endtask

// A line written after the WbGo of its WriteClean. WbGo reads the way and
// turns M into E, and a store is granted while the WbData waits on DAT out.
// The WbData must carry the data read at WbGo, and the way the newer data.
task automatic test_writeclean_then_store();
  logic [LineW-1:0]    line = make_line(46, 5000);
  int                  way;
  int unsigned         waited = 0;
  int unsigned         wb_before;
  logic [LineBits-1:0] cleaned;
  fill(line, MoesiM);
  settle();
  way = way_of(line);
  pin_line(line);

  // WbGo with DAT out held
  dat_hold  = 1;
  wb_before = wb_data_seen;
  cleaned   = ref_data[line];
  home_hold = 0;
  while (st_mem[46][way] != MoesiE && waited < 200) begin
    step();
    waited++;
  end
  if (st_mem[46][way] != MoesiE) fail("WbGo of the WriteClean did not turn M into E");

  // store into the cleaned line
  expect_store("a line cleaned by WbGo", line, 0, StGrant);
  waited = 0;
  while (!landed_cycle.exists(line) && waited < 100) begin
    step();
    waited++;
  end
  if (!landed_cycle.exists(line)) fail("store write into the cleaned line did not land");
  if (wb_data_seen != wb_before) fail("WbData left before the store, so the race was not met");
  if (ref_data[line] == cleaned) fail("store left the line data unchanged");

  dat_hold = 0;
  settle();
  if (wb_data_seen != wb_before + 1) fail("no WbData for the WriteClean");
  if (st_mem[46][way] != MoesiM) fail("stored line not in M after the WbData left");
endtask

// An Evict waits on REQ when a snoop for its line arrives. The line has
// already left its way, so the snoop is answered I without data.
task automatic test_evict_in_flight_snoop();
  gl_snp_op_e ops[2] = '{SnpShared, SnpUnique};
  int unsigned set = 44;
  for (int i = 0; i < NumWays; i++) fill(make_line(set, 5200 + i), MoesiE);
  settle();
  foreach (ops[o]) begin
    logic [LineW-1:0] line;
    int unsigned      id;
    int unsigned      waited = 0;
    req_stop_pct = 100;
    fill(make_line(set, 5300 + o), MoesiE);
    while (!(req_valid && req.op == ReqEvict) && waited < 500) begin
      step();
      waited++;
    end
    if (!(req_valid && req.op == ReqEvict)) begin
      fail("no Evict queued on REQ");
      req_stop_pct = 0;
      continue;
    end
    line = req.line;

    race_snoop(line, ops[o], id);
    while (race_open.exists(id) && waited < 1000) begin
      step();
      waited++;
    end
    if (race_open.exists(id)) fail($sformatf("%s on line %h not answered", ops[o].name(), line));
    else if (race_state[id] != MoesiI || race_flag[id])
      fail($sformatf(
           "%s on line %h with its Evict in flight: %s data %0d, expected I without data",
           ops[o].name(),
           line,
           race_state[id].name(),
           race_flag[id]
           ));
    if (!(req_valid && req.op == ReqEvict && req.line == line))
      fail("Evict left REQ before the snoop was answered");
    race_ids.delete(id);
    req_stop_pct = 0;
    settle();
  end
endtask

// A SnpUnique on a dirty line finds no snoop data buffer line free. It is
// answered I at once, and the way keeps the data with the owing flag. The
// owing way is no victim for the installs that follow, and the owed data
// leaves once DAT out opens.
task automatic test_snoop_owes_data_in_i();
  int unsigned      held = Cfg.NumSnpDataBuf + 1;
  int unsigned      set = 58;
  logic [LineW-1:0] line = make_line(set, 5400);
  int               way;
  fill(line, MoesiM);
  for (int i = 0; i < held; i++) fill(make_line(40 + i, 5500 + i), MoesiM);
  settle();
  way = way_of(line);

  dat_hold = 1;
  for (int i = 0; i < held; i++) snoop(make_line(40 + i, 5500 + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  step(10);
  snoop(line, SnpUnique);
  while (exp_rsp.size() != 0) step();
  step(5);
  if (st_mem[set][way] != MoesiI || !owe_mem[set][way])
    fail($sformatf(
         "way %0d after SnpUnique with no snoop data buffer free: %s, owing %0d",
         way,
         st_mem[set][way].name(),
         owe_mem[set][way]
         ));
  if (!exp_snp_data.exists((next_snp_id + (1 << SnpIdW) - 1) % (1 << SnpIdW)))
    fail("owed SnpData left with DAT out held");

  // installs to the set pass over the owing way
  for (int i = 0; i < NumWays + 2; i++) fill(make_line(set, 5600 + i), MoesiE);
  wait_installs();
  if (!owe_mem[set][way] || tag_mem[set][way] != line[LineW-1:SetW])
    fail("an install took the way that owes snoop data");

  dat_hold = 0;
  settle();
  if (owe_mem[set][way]) fail("way still owes data after DAT out opened");
endtask
