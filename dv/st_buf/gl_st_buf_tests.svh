task automatic wait_drained(int unsigned limit = 5000);
  int unsigned waited = 0;
  while ((model.pending != 0 || st_presented || st_queue.size() != 0) && waited < limit) begin
    step();
    waited++;
  end
  if (waited >= limit) fail_at("stores did not land");
endtask

function automatic gl_st_req_t make_store(logic [LineW-1:0] line, int unsigned word,
                                          logic [7:0] mask);
  gl_st_req_t req;
  req.wpa  = {line, 3'(word)};
  req.mask = mask;
  req.data = rand_word();
  return req;
endfunction

function automatic void require(bit condition, string what);
  if (!condition) fail($sformatf("test %s never happened", what));
endfunction

// Every aligned mask on every word, first one store at a time, then back to
// back so they merge, then misaligned masks between aligned ones.
task automatic test_directed();
  logic [7:0] masks[15] = '{
      8'h01,
      8'h02,
      8'h04,
      8'h08,
      8'h10,
      8'h20,
      8'h40,
      8'h80,
      8'h03,
      8'h0c,
      8'h30,
      8'hc0,
      8'h0f,
      8'hf0,
      8'hff
  };
  logic [7:0] bad[10] = '{8'h00, 8'h05, 8'h06, 8'h18, 8'h3c, 8'h0e, 8'hfe, 8'h81, 8'h7f, 8'h60};
  grant_weight = 1;
  wait_weight  = 0;
  retry_weight = 0;
  op_stop_pct  = 0;

  for (int w = 0; w < 8; w++) begin
    foreach (masks[m]) begin
      st_queue.push_back(make_store(pool[0], w, masks[m]));
      wait_drained();
    end
  end

  for (int w = 0; w < 8; w++)
    foreach (masks[m]) st_queue.push_back(make_store(pool[1], w, masks[m]));
  wait_drained();

  foreach (bad[i]) begin
    st_queue.push_back(make_store(pool[2], i % 8, bad[i]));
    st_queue.push_back(make_store(pool[2], (i + 3) % 8, masks[i]));
  end
  wait_drained();
  require(mis_pulses == 10, "ten misaligned pulses");
endtask

// The state pipe stops ops for long stretches, so stores to two words of
// few lines pile up in open entries.
task automatic test_coalesce();
  word_span = 2;
  st_pct = 70;
  store_source = 1;
  for (int round = 0; round < 10; round++) begin
    op_hold = 1;
    step(100 + $urandom % 200);
    op_hold = 0;
    step(100 + $urandom % 200);
  end
  require(model.merged_stores > 100, "stores merging");
endtask

// Stores to a line arrive in the cycle of its StGrant, and one before and
// after, so the boundary of the open entry is hit from both sides.
task automatic test_grant_race();
  store_source = 1;
  st_pct = 20;
  race_pct = 80;
  word_span = 4;
  res_extra = 0;
  step(6000);
  require(grant_race_hits > 50, "store in the cycle its line's StGrant is taken");
endtask

// A mix of results, delays, wakes, error wakes and misaligned stores.
task automatic test_random();
  store_source = 1;
  misaligned_pct = 3;
  wake_err_pct = 5;
  race_pct = 20;
  step(15000);
  require(model.dropped_segs != 0, "entries dropped");
endtask

// Ops are withheld, or answered late, until every entry is taken, over more
// lines than entries.
task automatic test_full();
  make_pool(2 * NumSt + 4, 4);
  st_pct = 90;
  store_source = 1;
  for (int round = 0; round < 8; round++) begin
    if (round % 2 == 0) op_hold = 1;
    else res_extra = 30;
    step(200 + $urandom % 200);
    op_hold = 0;
    res_extra = 3;
    load_pct = round % 3 == 0 ? 90 : 50;
    step(100 + $urandom % 300);
  end
  require(stop_full_cycles != 0, "buffer full");
endtask

// Most entries wait on an MSHR, and a third of the wakes carry the fill error.
task automatic test_wait_error();
  store_source = 1;
  grant_weight = 2;
  wait_weight  = 6;
  retry_weight = 1;
  wake_err_pct = 30;
  step(10000);
  require(lost_pulses > 20, "lost stores");
  require(drop_race_hits > 0, "store in the cycle its entry's error wake arrives");
endtask

// Most ops are answered StRetry.
task automatic test_retry();
  store_source = 1;
  grant_weight = 1;
  wait_weight = 0;
  retry_weight = 5;
  res_extra = 6;
  step(8000);
endtask

// Reset in mid-traffic at random points of the cycle, with a store kept
// valid through it so that it meets the first cycle after reset.
task automatic test_reset();
  int unsigned first_cycle_stores = 0;
  store_source   = 1;
  misaligned_pct = 2;
  wake_err_pct   = 5;
  for (int round = 0; round < 25; round++) begin
    step(50 + $urandom % 400);
    // never on the clock edge itself
    #($urandom % 4 + 1 + 5 * ($urandom % 2));
    rst_n = 1'b0;
    if (verbose) $display("%0d reset at %0t", cyc, $time);
    // reset spans at least one rising edge
    @(posedge clk);
    repeat (1 + $urandom % 4) @(negedge clk);
    if (!st_presented) begin
      st_queue.push_back(rand_store());
      step();
    end
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!st_presented) first_cycle_stores++;
  end
  step(500);
  require(first_cycle_stores >= 20, "store taken in the first cycle after reset");
endtask

// Reset lands in the cycle after a store write, or one later, or in the
// cycle of a grant.
task automatic test_reset_landing();
  store_source = 1;
  st_pct = 70;
  for (int round = 0; round < 30; round++) begin
    step(30 + $urandom % 100);
    if (round % 3 == 2) @(posedge clk iff res_valid && res.kind == StGrant);
    else @(posedge clk iff bank_gnt && bank_write);
    repeat (round % 3 == 1) @(posedge clk);
    #($urandom % 4 + 1);
    rst_n = 1'b0;
    @(posedge clk);
    repeat (1 + $urandom % 3) @(negedge clk);
    rst_n = 1'b1;
  end
  step(300);
endtask

// hold_i flips every few cycles.
task automatic test_hold();
  store_source = 1;
  st_pct = 70;
  hold_pct = 15;
  step(8000);
endtask

// Every op is granted at once, so a second grant often comes while the
// first store still reads and writes, and both lock slots fill.
task automatic test_locks();
  make_pool(12, 6);
  store_source = 1;
  st_pct = 60;
  grant_weight = 1;
  wait_weight = 0;
  retry_weight = 0;
  op_stop_pct = 0;
  res_extra = 0;
  step(8000);
  require(both_locks_cycles != 0, "both lock slots in use");
endtask

// Both load pipes ask for S1 and replay reads, and the line port asks, in
// every cycle, all on the two banks that the stores use. Every grant is
// answered at once, so both lock slots fill. Each store must still write
// within its bound after its StGrant, which the monitor checks for every
// write, and loads must get the banks between the store accesses.
task automatic test_busy_bank();
  make_pool(12, 6);
  store_source = 1;
  st_pct = 60;
  word_span = 2;
  load_pct = 100;
  load_on_stores = 1;
  grant_weight = 1;
  wait_weight = 0;
  retry_weight = 0;
  op_stop_pct = 0;
  res_extra = 0;
  step(8000);
  require(grants > 1000, "a thousand grants");
  require(both_locks_cycles != 0, "both lock slots in use");
  require(store_refused_loads > 1000, "loads refused by the store port");
  require(run_max == StRunMax, "the longest store port run");
  require(s1_granted > 1000, "S1 reads granted between store accesses");
endtask

// Half the permission misses are granted by their install instead of woken,
// with stores to the waiting lines arriving meanwhile. Ops still load, one at
// a time while an entry waits, and every install grant finds a free slot.
task automatic test_install_grant();
  store_source = 1;
  st_pct = 40;
  wait_weight = 5;
  install_pct = 60;
  race_pct = 10;
  wake_max = 20;
  step(15000);
  require(inst_grants > 200, "install grants");
  $display("install_grant: %0d install grants of %0d grants", inst_grants, grants);
endtask

// Every pipe asks for a replay read of bank 0 and the line port asks for all
// banks, in every cycle, with no stores. The line port must be raised after
// exactly its bound of refusals, and the replays must still share the bank.
task automatic test_replay_flood();
  replay_flood = 1;
  step(8000);
  require(coh_run_max == CohRaise, "a line port wait of the full bound");
  require(coh_granted > 1000, "a thousand line port grants");
  for (int p = 0; p < NumPipes; p++) require(replay_granted[p] > 1000, "a thousand replays per pipe");
  $display("replay_flood: line port refused at most %0d cycles in a row (bound %0d), %0d grants",
           coh_run_max, CohWaitMax, coh_granted);
endtask

task automatic run_test(string name);
  case (name)
    "directed": test_directed();
    "coalesce": test_coalesce();
    "grant_race": test_grant_race();
    "random": test_random();
    "full": test_full();
    "wait_error": test_wait_error();
    "retry": test_retry();
    "reset": test_reset();
    "reset_landing": test_reset_landing();
    "hold": test_hold();
    "locks": test_locks();
    "busy_bank": test_busy_bank();
    "replay_flood": test_replay_flood();
    "install_grant": test_install_grant();
    default: fail($sformatf("no test %s", name));
  endcase
endtask
