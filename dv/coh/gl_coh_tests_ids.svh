// ------------------------------------------------------------------------
// ANSWERS BY SNOOP ID
int unsigned         id_rsp_count [int unsigned];
gl_moesi_e           id_rsp_state [int unsigned];
bit                  id_rsp_data  [int unsigned];
int unsigned         id_dat_count [int unsigned];
logic [LineBits-1:0] id_dat_value [int unsigned];
logic [   BeatW-1:0] id_dat_first [int unsigned];
int unsigned         proto_pulses;
bit                  owed_bypass_seen;  // a snoop dropped in T1 while T2 writes its id's slot

always @(posedge clk) begin
  if (rst_n) begin
    if (rsp_valid && !rsp_stop && rsp.op == RspSnpResp) begin
      automatic int unsigned id = rsp.id;
      id_rsp_count[id] = id_rsp_count.exists(id) ? id_rsp_count[id] + 1 : 1;
      id_rsp_state[id] = rsp.state;
      id_rsp_data[id]  = rsp.data;
    end
    if (dat_valid && !dat_stop && dat.op == DatSnpData) begin
      automatic int unsigned id = dat.id;
      if (!dat.beat) begin
        id_dat_first[id] = dat.data;
      end else begin
        id_dat_count[id] = id_dat_count.exists(id) ? id_dat_count[id] + 1 : 1;
        id_dat_value[id] = {dat.data, id_dat_first[id]};
      end
    end
    if (err_proto) proto_pulses++;
    if (dut.snoop_drop && dut.u_track.owed_set_i && dut.u_track.owed_set_id_i == dut.t1_op.snp_id)
      owed_bypass_seen = 1;
  end
end

function automatic void clear_id_log();
  id_rsp_count.delete();
  id_rsp_state.delete();
  id_rsp_data.delete();
  id_dat_count.delete();
  id_dat_value.delete();
  id_dat_first.delete();
  proto_pulses     = 0;
  owed_bypass_seen = 0;
endfunction

function automatic void expect_answers(string what, int unsigned id, int unsigned answers,
                                       int unsigned lines);
  int unsigned rsp_count = id_rsp_count.exists(id) ? id_rsp_count[id] : 0;
  int unsigned dat_count = id_dat_count.exists(id) ? id_dat_count[id] : 0;
  if (rsp_count != answers || dat_count != lines)
    fail($sformatf("%s: id %0d has %0d SnpResp and %0d SnpData, expected %0d and %0d", what, id,
                   rsp_count, dat_count, answers, lines));
endfunction

function automatic void expect_answer(string what, int unsigned id, gl_moesi_e state, bit data);
  if (!id_rsp_state.exists(id)) return;
  if (id_rsp_state[id] != state || id_rsp_data[id] != data)
    fail($sformatf("%s: id %0d answered %s data %0d, expected %s data %0d", what, id,
                   id_rsp_state[id].name(), id_rsp_data[id], state.name(), data));
endfunction

function automatic void expect_line_data(string what, int unsigned id,
                                         logic [LineBits-1:0] value);
  if (id_dat_value.exists(id) && id_dat_value[id] != value)
    fail($sformatf("%s: SnpData of id %0d does not carry the line's data", what, id));
endfunction

// line still in the way it had, in the state given, owing nothing
function automatic void expect_untouched(string what, line_t line, int way, gl_moesi_e state);
  int unsigned set = line[SetW-1:0];
  if (way < 0 || tag_mem[set][way] != line[LineW-1:SetW] || st_mem[set][way] != state
      || owe_mem[set][way])
    fail($sformatf("%s: line %h changed by the dropped snoop", what, line));
endfunction

// DAT out held, with the output buffer and every snoop data buffer line
// taken, so the next snoop with data leaves it owed
task automatic fill_data_out(int unsigned base, int unsigned tag);
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  dat_hold = 1;
  for (int i = 0; i < int'(held); i++) snoop(make_line(base + i, tag + i), SnpShared);
  while (exp_rsp.size() != 0) step();
  step(10);
endtask

task automatic wait_proto(string what, int unsigned limit = 40);
  int unsigned waited = 0;
  while (proto_due != 0 && waited < limit) begin
    step();
    waited++;
  end
  if (proto_due != 0) fail($sformatf("%s: no protocol error flagged", what));
  proto_due = 0;
endtask

// ------------------------------------------------------------------------
// TWO SNOOPS WITH ONE ID

// Snoop A waits in a slot on a locked line. Snoop B, with A's id, passes T1
// first and leaves its data owed. When the lock drops, A reaches T1 second
// and is dropped, although it arrived first.
task automatic same_id_parked(line_t line_a, line_t line_b);
  int unsigned         id;
  int                  way_a = way_of(line_a);
  logic [LineBits-1:0] data_b = ref_data[line_b];
  int unsigned         waited = 0;

  clear_id_log();
  fill_data_out(40, 9100);
  id = next_snp_id;

  // A parks on the locked line
  lock_valid[0] = 1'b1;
  lock_line[0]  = line_a;
  lock_way[0]   = WayW'(way_a);
  bad_snoop(line_a, SnpUnique, id);
  while (!snp_wait && waited < 40) begin
    step();
    waited++;
  end
  if (!snp_wait) fail("snoop on a locked line did not wait in a slot");
  step(5);

  // B answers and owes its data under the same id
  snoop(line_b, SnpShared);
  while (exp_rsp.size() != 0) step();
  step(5);
  if (!line_owes(line_b)) fail("the later snoop did not leave its data owed");
  if (!snp_wait) fail("the parked snoop left its slot while its line was locked");
  expect_answers("later snoop answered", id, 1, 0);
  expect_answer("later snoop answered", id, MoesiO, 1);

  // the lock drops, and A meets the slot in use
  proto_due = 1;
  $assertoff;
  lock_valid[0] = 1'b0;
  wait_proto("parked snoop behind an owed id");
  step(5);
  $asserton;
  if (snp_wait) fail("snp_wait_o still high after the parked snoop was dropped");
  expect_untouched("parked snoop", line_a, way_a, MoesiM);
  expect_answers("parked snoop dropped", id, 1, 0);
  expect_answer("parked snoop dropped", id, MoesiO, 1);

  // B's data leaves once, with its own line's data
  dat_hold = 0;
  wait_answers();
  step(20);
  expect_answers("owed data sent", id, 1, 1);
  expect_line_data("owed data sent", id, data_b);
  if (proto_pulses != 1) fail($sformatf("%0d protocol errors, expected 1", proto_pulses));

  // a fresh snoop with the id is answered from the table
  next_snp_id = id;
  snoop(line_a, SnpShared);
  wait_answers();
  step(20);
  expect_answers("fresh snoop", id, 2, 2);
  expect_answer("fresh snoop", id, MoesiO, 1);
  expect_line_data("fresh snoop", id, ref_data[line_a]);
endtask

// Snoop A reaches T1 first and leaves its data owed. B follows with the same
// id after gap cycles on a line in M, then C with the same id on a locked
// line. Both are dropped, and C never waits in a slot, because the id is
// checked ahead of the lock. With no gap B is in T1 while A's T2 writes the
// slot.
task automatic same_id_in_order(line_t line_a, line_t line_b, line_t line_c, int unsigned gap);
  int unsigned         id;
  int                  way_b = way_of(line_b);
  int                  way_c = way_of(line_c);
  logic [LineBits-1:0] data_a = ref_data[line_a];

  clear_id_log();
  fill_data_out(40, 9100);
  id = next_snp_id;
  proto_due = 1;
  $assertoff;
  snoop(line_a, SnpUnique);
  step(gap);
  bad_snoop(line_b, SnpShared, id);
  wait_proto($sformatf("second snoop %0d cycles behind", gap));
  while (exp_rsp.size() != 0) step();
  step(5);
  if (gap == 0 && !owed_bypass_seen)
    fail("the second snoop did not meet the owing T2 write in T1");

  // C on a locked line
  lock_valid[0] = 1'b1;
  lock_line[0]  = line_c;
  lock_way[0]   = WayW'(way_c);
  proto_due     = 1;
  bad_snoop(line_c, SnpUnique, id);
  for (int c = 0; c < 20; c++) begin
    step();
    if (snp_wait) fail("snoop with an owed id waited in a slot");
  end
  wait_proto("snoop with an owed id on a locked line");
  $asserton;
  lock_valid[0] = 1'b0;

  if (!line_owes(line_a)) fail("the first snoop did not leave its data owed");
  expect_answers("first snoop answered", id, 1, 0);
  expect_answer("first snoop answered", id, MoesiI, 1);
  expect_untouched("second snoop", line_b, way_b, MoesiM);
  expect_untouched("snoop on a locked line", line_c, way_c, MoesiM);

  dat_hold = 0;
  wait_answers();
  step(20);
  expect_answers("owed data sent", id, 1, 1);
  expect_line_data("owed data sent", id, data_a);
  if (proto_pulses != 2) fail($sformatf("%0d protocol errors, expected 2", proto_pulses));

  next_snp_id = id;
  snoop(line_b, SnpUnique);
  wait_answers();
  step(20);
  expect_answers("fresh snoop", id, 2, 2);
  expect_answer("fresh snoop", id, MoesiI, 1);
  expect_line_data("fresh snoop", id, ref_data[line_b]);
endtask

task automatic test_same_id_wait_slot();
  int unsigned held = Cfg.NumSnpDataBuf + 1;
  line_t       lines[8];

  for (int i = 0; i < 8; i++) begin
    lines[i] = make_line(50 + i, 9000 + i);
    fill(lines[i], MoesiM);
  end
  for (int i = 0; i < int'(held); i++) fill(make_line(40 + i, 9100 + i), MoesiM);
  settle();

  same_id_parked(lines[0], lines[1]);
  settle();
  same_id_in_order(lines[2], lines[3], lines[4], 0);
  settle();
  same_id_in_order(lines[5], lines[6], lines[7], 3);
  settle();
endtask

// ------------------------------------------------------------------------
// OWED DATA ACROSS A RESET

// Asserted between two edges and released on a falling one. Outside the
// state pipe the reset clears the tag array's states, owing flags and LRU
// bits, the MSHRs and the fill buffer, so their models are cleared too, and
// no answer or notice from before the reset is expected any more.
task automatic pulse_reset(int unsigned cycles);
  step();
  #2;
  rst_n = 1'b0;
  snp_queue.delete();
  inst_queue.delete();
  fb_valid     = '0;
  fb_line      = '0;
  fb_state     = {NumFb{MoesiI}};
  fb_perm      = '0;
  mshr_valid   = '0;
  mshr_upgrade = '0;
  exp_rsp.delete();
  exp_snp_data.delete();
  exp_snp_line.delete();
  exp_notice.delete();
  dat_first.delete();
  id_dat_first.delete();
  ref_loc.delete();
  ref_state.delete();
  ref_data.delete();
  ref_stale.delete();
  for (int s = 0; s < NumSets; s++) begin
    plru_mem[s] = '0;
    for (int w = 0; w < NumWays; w++) begin
      st_mem[s][w]  = MoesiI;
      owe_mem[s][w] = 1'b0;
    end
  end

  repeat (cycles) begin
    step();
    if (rsp_valid || dat_valid || evn_valid || coh_req_valid)
      fail("a valid output is high during reset");
  end
  rst_n = 1'b1;
endtask

function automatic void expect_no_owed(string when);
  if (dut.u_track.owed_valid_q != '0)
    fail($sformatf("%s: %0d owed data slots in use", when,
                   $countones(dut.u_track.owed_valid_q)));
  if (dut.u_track.owes_o != '0) fail($sformatf("%s: a fill buffer line owes data", when));
  if (dut.u_track.owed_req_o) fail($sformatf("%s: an owed read-out waits", when));
endfunction

// Fillers take DAT out and the snoop data buffer, then two ways (one left in
// O, one in I) and a held fill buffer line owe data, and a last owing snoop
// has its SnpResp held on RSP out. Returns the id of the first snoop.
task automatic leave_owed(line_t owing[3], line_t held_fill, line_t last, bit hold_rsp,
                          output int unsigned first_id);
  foreach (owing[i]) fill(owing[i], MoesiM);
  fill(last, MoesiM);
  for (int i = 0; i < int'(Cfg.NumSnpDataBuf + 1); i++)
    fill(make_line(40 + i, 9300 + i), MoesiM);
  settle();
  inst_hold = 1;
  fill(held_fill, MoesiM);
  step(2);

  first_id = next_snp_id;
  fill_data_out(40, 9300);
  snoop(owing[0], SnpShared);
  snoop(owing[1], SnpUnique);
  snoop(owing[2], SnpShared);
  snoop(held_fill, SnpUnique);
  while (exp_rsp.size() != 0) step();
  step(5);
  if (hold_rsp) rsp_stop_pct = 100;
  snoop(last, SnpShared);
  step(8);
endtask

// Data is left owed under several ids with DAT out held. DAT out opens
// offset cycles before the reset, or stays held (offset negative), so the
// reset meets owed lines before and during their read-out. After the reset
// nothing leaves until new snoops arrive, every owed slot and owing flag
// reads clear, and snoops with the same ids on the same lines are answered
// from the table, owe their data again and send it once, with no protocol
// error.
task automatic test_owed_reset();
  localparam int unsigned NumIds = 1 << SnpIdW;
  int          offsets[$] = '{-1};
  line_t       owing[3];
  line_t       held_fill = make_line(53, 9203);
  line_t       last = make_line(54, 9204);
  int unsigned first_id;
  int unsigned count;
  int unsigned data_before;
  int unsigned owed_at_reset;
  int unsigned sent_at_reset;

  foreach (owing[i]) owing[i] = make_line(50 + i, 9200 + i);
  for (int offset = 0; offset <= 24; offset += 2) offsets.push_back(offset);

  foreach (offsets[k]) begin
    leave_owed(owing, held_fill, last, 1, first_id);
    count = (next_snp_id + NumIds - first_id) % NumIds;
    if (!line_owes(owing[0]) || !line_owes(owing[1]) || !line_owes(owing[2]) || !line_owes(last))
      fail("a way does not owe its data before the reset");
    if (dut.u_track.owes_o == '0) fail("the held fill buffer line does not owe its data");
    if (!rsp_valid) fail("the last SnpResp is not held on RSP out");

    data_before = snp_data_seen;
    if (offsets[k] >= 0) begin
      dat_hold = 0;
      step(offsets[k]);
    end
    owed_at_reset = $countones(dut.u_track.owed_valid_q);
    sent_at_reset = snp_data_seen - data_before;
    if (offsets[k] < 0 && owed_at_reset != 5)
      fail($sformatf("%0d owed data slots in use at the reset, expected 5", owed_at_reset));
    pulse_reset(3);
    clear_id_log();
    expect_no_owed("first cycle after reset");

    // nothing from before the reset leaves
    inst_hold = 0;
    dat_hold = 0;
    rsp_stop_pct = 0;
    data_before = snp_data_seen;
    for (int c = 0; c < 100; c++) begin
      step();
      if (dat_valid) fail("DAT out sends after reset with no snoop since");
      if (rsp_valid) fail("RSP out sends after reset with no snoop since");
      if (bank_req || state_wr || row_wr) fail("the state pipe acts after reset with no input");
    end
    expect_no_owed("100 cycles after reset");

    // the same ids on the same lines owe their data again
    next_snp_id = first_id;
    leave_owed(owing, held_fill, last, 0, first_id);
    if (!line_owes(owing[0]) || !line_owes(owing[1]) || !line_owes(owing[2]) || !line_owes(last))
      fail("a way does not owe its data after the reset");
    if (dut.u_track.owes_o == '0)
      fail("the held fill buffer line does not owe its data after the reset");
    inst_hold = 0;
    dat_hold = 0;
    settle();
    if (snp_data_seen - data_before != count)
      fail($sformatf("%0d SnpData after reset for %0d snoops with data",
                     snp_data_seen - data_before, count));
    for (int i = 0; i < int'(count); i++)
      expect_answers("after reset", (first_id + i) % NumIds, 1, 1);
    if (proto_pulses != 0) fail("protocol error for a snoop after reset");
    $display("owed_reset: DAT out open %0d cycles, %0d SnpData sent and %0d slots owed at reset",
             offsets[k], sent_at_reset, owed_at_reset);

    // every line leaves, so the next round starts empty
    foreach (owing[i]) snoop(owing[i], SnpUnique);
    snoop(last, SnpUnique);
    snoop(held_fill, SnpUnique);
    for (int i = 0; i < int'(Cfg.NumSnpDataBuf + 1); i++)
      snoop(make_line(40 + i, 9300 + i), SnpUnique);
    settle();
  end
endtask
