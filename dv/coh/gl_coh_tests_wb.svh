// WBGO AND WBSTALE OUT OF TURN

// A dirty line of the set that one more fill replaces while the home holds
// its answer, and the txn of its WriteBack.
task automatic hold_victim(int unsigned set, int unsigned tag, output line_t line,
                           output int unsigned txn);
  int unsigned queued = wb_waiting.size();
  home_hold = 1;
  for (int i = 0; i < NumWays; i++) fill(make_line(set, tag + i), MoesiM);
  wait_installs();
  fill(make_line(set, tag + NumWays), MoesiE);
  while (wb_waiting.size() == queued) step();
  line = wb_waiting[queued].line;
  txn  = wb_waiting[queued].txn;
  wait_installs();
endtask

// A WbGo or WbStale that no entry expects must set PROTOCOL and be dropped.
task automatic stray_wb(gl_rsp_in_op_e op, int unsigned txn, line_t line);
  gl_rsp_in_flit_t flit = '0;
  while (wb_queue.size() != 0) step();
  flit.op   = op;
  flit.txn  = TxnW'(txn);
  proto_due = 1;

  // the state pipe's own assertion on the stray flit is expected, so assertions pause around it
  $assertoff;
  wb_queue.push_back(flit);
  wb_queue_line.push_back(line);
  while (wb_queue.size() != 0) step();
  step();
  $asserton;

  if (proto_due != 0) fail($sformatf("%s on txn %0d did not set PROTOCOL", op.name(), txn));
  proto_due = 0;
endtask

function automatic void expect_entry(int unsigned index, line_t line, string what);
  if (!vb_valid[index] || vb_line[index] != line)
    fail($sformatf("victim buffer line %0d no longer holds %h after %s", index, line, what));
endfunction

// WbGo and WbStale for a WriteBack entry in every condition that makes them
// errors. Each is dropped, and the entry's own answer later works as usual.
task automatic test_wb_stray_victim();
  line_t       line;
  line_t       filler = make_line(25, 6500);
  int unsigned txn;
  int unsigned index;
  int unsigned wb_before;

  // txn with the victim bit low, or naming an entry this build lacks
  hold_victim(20, 6000, line, txn);
  index = txn % (1 << (TxnW - 1));
  stray_wb(RspWbGo, index, line);
  stray_wb(RspWbStale, index, line);
  stray_wb(RspWbGo, txn + NumVb, line);
  stray_wb(RspWbStale, txn + NumVb, line);
  stray_wb(RspWbGo, (1 << TxnW) - 1, line);
  step(20);
  expect_entry(index, line, "WbGo and WbStale on other txns");
  home_hold = 0;
  settle();

  // WbStale for a live entry, then its WbGo
  hold_victim(21, 6100, line, txn);
  index = txn % (1 << (TxnW - 1));
  wb_before = wb_data_seen;
  stray_wb(RspWbStale, txn, line);
  step(20);
  expect_entry(index, line, "WbStale for a live entry");
  home_hold = 0;
  settle();
  if (wb_data_seen != wb_before + 1) fail("WbGo after a dropped WbStale sent no WbData");

  // WbGo and WbStale after the WbGo, while bank grants hold the victim read
  for (int i = 0; i < NumWays; i++) fill(make_line(22, 6200 + i), MoesiM);
  wait_installs();
  home_hold = 1;
  bank_hold = 1;
  fill(make_line(22, 6200 + NumWays), MoesiE);
  while (wb_waiting.size() == 0) step();
  line = wb_waiting[0].line;
  txn = wb_waiting[0].txn;
  index = txn % (1 << (TxnW - 1));
  wb_before = wb_data_seen;
  home_hold = 0;
  while (wb_waiting.size() != 0 || wb_queue.size() != 0) step();
  step(5);
  stray_wb(RspWbGo, txn, line);
  stray_wb(RspWbStale, txn, line);
  step(20);
  expect_entry(index, line, "WbGo and WbStale after its WbGo");
  bank_hold = 0;
  settle();
  if (wb_data_seen != wb_before + 1) fail("not exactly one WbData for one WbGo");

  // WbGo and WbStale for a free entry, once its WbData has left
  hold_victim(23, 6300, line, txn);
  home_hold = 0;
  settle();
  wb_before = wb_data_seen;
  stray_wb(RspWbGo, txn, line);
  stray_wb(RspWbStale, txn, line);
  settle();
  if (wb_data_seen != wb_before) fail("WbGo for a free entry sent WbData");

  // WbGo for a stale entry
  fill(filler, MoesiM);
  hold_victim(24, 6400, line, txn);
  index = txn % (1 << (TxnW - 1));
  snoop(line, SnpShared);
  wait_answers();
  stray_wb(RspWbGo, txn, line);
  step(20);
  expect_entry(index, line, "WbGo for a stale entry");
  home_hold = 0;
  settle();

  // WbStale and WbGo for a stale entry after its WbStale, its SnpData owed
  // behind the filler's on a stopped DAT out
  hold_victim(26, 6600, line, txn);
  index = txn % (1 << (TxnW - 1));
  dat_hold = 1;
  snoop(filler, SnpShared);
  step(20);
  snoop(line, SnpShared);
  while (exp_rsp.size() != 0) step();
  step(5);
  home_hold = 0;
  while (wb_waiting.size() != 0 || wb_queue.size() != 0) step();
  step(5);
  stray_wb(RspWbStale, txn, line);
  stray_wb(RspWbGo, txn, line);
  step(20);
  expect_entry(index, line, "WbStale and WbGo after its WbStale");
  dat_hold = 0;
  settle();
endtask

// WbGo and WbStale for a WriteClean entry that expects neither.
task automatic test_wb_stray_clean();
  line_t       line = make_line(27, 6700);
  int          way;
  int unsigned txn;
  int unsigned index;
  int unsigned wb_before;
  int unsigned done_before;

  // WbStale for a live entry, then its WbGo
  fill(line, MoesiM);
  settle();
  done_before = amo_wb_done_seen;
  wb_before = wb_data_seen;
  pin_line(line);
  txn   = wb_waiting[0].txn;
  index = txn % (1 << (TxnW - 1));
  stray_wb(RspWbStale, txn, line);
  step(20);
  expect_entry(index, line, "WbStale for a live WriteClean");
  if (amo_wb_done_seen != done_before) fail("WbStale for a live WriteClean ended the CBO");
  home_hold = 0;
  settle();
  if (amo_wb_done_seen != done_before + 1) fail("no done pulse after the WriteClean's WbData");
  if (wb_data_seen != wb_before + 1) fail("WbGo after a dropped WbStale sent no WbData");

  // WbGo and WbStale after the WbGo, while a lock sends its pass back
  line = make_line(28, 6800);
  fill(line, MoesiM);
  settle();
  way = way_of(line);
  done_before = amo_wb_done_seen;
  wb_before = wb_data_seen;
  pin_line(line);
  txn = wb_waiting[0].txn;
  index = txn % (1 << (TxnW - 1));
  lock_valid[0] = 1'b1;
  lock_line[0] = line;
  lock_way[0] = WayW'(way);
  home_hold = 0;
  while (wb_waiting.size() != 0 || wb_queue.size() != 0) step();
  step(10);
  stray_wb(RspWbGo, txn, line);
  stray_wb(RspWbStale, txn, line);
  step(20);
  expect_entry(index, line, "WbGo and WbStale after the WriteClean's WbGo");
  if (amo_wb_done_seen != done_before) fail("CBO ended while its WbGo pass was held back");
  lock_valid[0] = 1'b0;
  settle();
  if (amo_wb_done_seen != done_before + 1) fail("no done pulse after the WriteClean's WbData");
  if (wb_data_seen != wb_before + 1) fail("not exactly one WbData for the WriteClean");
  if (st_mem[28][way] != MoesiE) fail("WbGo did not turn the pinned M into E");
endtask

// WbStale for a stale victim whose owed SnpData leaves DAT out's buffer
// around it, one offset a set. The entry must free in every case.
task automatic test_wb_stale_race();
  for (int offset = 0; offset < 10; offset++) begin
    line_t       filler = make_line(40 + offset, 7000 + offset);
    line_t       line;
    int unsigned txn;
    fill(filler, MoesiM);
    hold_victim(30 + offset, 7100 + 100 * offset, line, txn);
    dat_hold = 1;
    snoop(filler, SnpShared);
    step(20);
    snoop(line, SnpShared);
    while (exp_rsp.size() != 0) step();
    step(5);
    dat_hold = 0;
    step(offset);
    home_hold = 0;
    settle();
    if (vb_valid[txn%(1<<(TxnW-1))])
      fail($sformatf("victim buffer line held after WbStale %0d cycles into the drain", offset));
  end
endtask
