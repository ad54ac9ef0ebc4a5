// Atomic unit model of the state pipe testbench, included by gl_coh_tb.

// ------------------------------------------------------------------------
// ATOMIC UNIT MODEL
// One op open at a time, the lock and hold window that follow a grant, the
// writeback of a CBO and its done pulse. Results are checked against the
// reference state of the line when they arrive.
gl_amo_op_t                              amo_queue       [$];
bit                                      amo_open;
gl_amo_op_t                              amo_cur;
bit                                      amo_blocked;  // a retry reason held since the transfer
int unsigned                             amo_count       [8];
gl_amo_res_kind_e                        amo_last;
int unsigned                             amo_last_way;
int unsigned                             amo_results;
int unsigned                             amo_lock_cycles;  // grant to landed write
int unsigned                             lr_hold_cycles;  // LR hold window, 0 opens none
logic             [NumAmoLocks-1:0]            amo_lock_valid;
logic             [NumAmoLocks-1:0][LineW-1:0] amo_lock_line;
logic             [NumAmoLocks-1:0][ WayW-1:0] amo_lock_way;
longint unsigned                         amo_lock_end    [NumAmoLocks];
bit                                      amo_lock_write;
int                                      amo_last_set;  // set of the latest result
bit                                      amo_wb_open;  // AmoResWb given, done pulse due
line_t                                   amo_wb_line;
bit                                      amo_wb_req_seen;
bit                                      amo_waiting;  // AmoResWait seen, no op sent since
gl_amo_op_t                              amo_wait_op;
int unsigned                             amo_wb_done_seen;

// The atomic unit answers a CBO that got AmoResWb only after amo_wb_done_o
// and sends no op before that. The random tests keep this rule, and the
// directed tests send ops beside a pinned line on purpose.
bit amo_wb_wait;

assign amo_op_valid = rst_n && amo_queue.size() != 0 && !amo_open && !(amo_wb_wait && amo_wb_open);
assign amo_op = amo_queue.size() != 0 ? amo_queue[0] : '0;

function automatic bit amo_held_by_store(line_t line);
  for (int s = 0; s < NumStLocks; s++) begin
    if (dut_lock_valid[s] && dut_lock_line[s] == line) return 1;
  end
  return 0;
endfunction

function automatic bit amo_way_held_by_store(int unsigned set, int unsigned way);
  for (int s = 0; s < NumStLocks; s++) begin
    if (dut_lock_valid[s] && dut_lock_line[s][SetW-1:0] == SetW'(set) && dut_lock_way[s] == WayW'(way))
      return 1;
  end
  return 0;
endfunction

// the line owes snoop data in some way of its set
function automatic bit line_owing(line_t line);
  for (int w = 0; w < NumWays; w++) begin
    if (owe_mem[line[SetW-1:0]][w] && tag_mem[line[SetW-1:0]][w] == line[LineW-1:SetW]) return 1;
  end
  return 0;
endfunction

function automatic bit line_in_fb(line_t line);
  for (int e = 0; e < NumFb; e++) if (fb_valid[e] && fb_line[e] == line) return 1;
  return 0;
endfunction

function automatic bit line_in_mshr(line_t line);
  for (int m = 0; m < NumMshr; m++) if (mshr_valid[m] && mshr_line[m] == line) return 1;
  return 0;
endfunction

// The victim buffer keeps a line after the home has answered, until its
// WbData has left or its WbStale has been taken.
function automatic bit line_in_vb(line_t line);
  foreach (wb_queue_line[i]) if (wb_queue_line[i] == line) return 1;
  return (ref_loc.exists(line) && ref_loc[line] == LocVict) || clean_open.exists(line)
      || wb_go_open.exists(line);
endfunction

// a reason for AmoResRetry, from the reference and the test's own models
function automatic bit amo_blocked_now(gl_amo_op_t op);
  line_t       line = op.line;
  int unsigned set = op.line[SetW-1:0];
  case (op.kind)
    AmoOpUnique:
    return amo_held_by_store(line) || line_owing(line) || line_in_fb(line) || line_in_vb(line);
    AmoOpClean, AmoOpFlush:
    return amo_held_by_store(line) || line_owing(line) || line_in_fb(line) || line_in_vb(line)
        || line_in_mshr(line);
    default: begin
      line_t way_line = {tag_mem[set][op.way], SetW'(set)};
      return amo_way_held_by_store(set, op.way) || owe_mem[set][op.way]
          || (st_mem[set][op.way] != MoesiI && clean_open.exists(way_line));
    end
  endcase
endfunction

task automatic amo_send(gl_amo_op_kind_e kind, line_t line, bit write = 0, bit sc = 0,
                        int unsigned way = 0);
  gl_amo_op_t op;
  op.kind  = kind;
  op.line  = line;
  op.write = write;
  op.sc    = sc;
  op.way   = WayW'(way);
  amo_queue.push_back(op);
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    amo_lock_valid <= '0;
    amo_open = 0;
  end else begin
    // the locked write lands, then the lock drops; the hold window runs out
    if (amo_lock_valid[0] && cyc >= amo_lock_end[0]) begin
      automatic line_t       line = amo_lock_line[0];
      automatic int unsigned set = line[SetW-1:0];
      if (amo_lock_write) begin
        automatic int unsigned word = $urandom % NumBanks;
        automatic logic [WordW-1:0] value = {$urandom, $urandom};
        if (st_mem[set][amo_lock_way[0]] != MoesiM
            || tag_mem[set][amo_lock_way[0]] != line[LineW-1:SetW]) begin
          fail($sformatf("atomic write of line %h lands in way %0d holding %h in %s", line,
                         amo_lock_way[0], tag_mem[set][amo_lock_way[0]],
                         st_mem[set][amo_lock_way[0]].name()));
        end
        data_mem[{SetW'(set), amo_lock_way[0]}][word*WordW+:WordW] = value;
        if (ref_data.exists(line)) ref_data[line][word*WordW+:WordW] = value;
        landed_cycle[line] = cyc;
      end
      amo_lock_valid[0] <= 1'b0;
    end
    if (amo_lock_valid[1] && cyc >= amo_lock_end[1]) amo_lock_valid[1] <= 1'b0;

    if (amo_open) amo_blocked |= amo_blocked_now(amo_cur);

    // transfer
    if (amo_op_valid && !amo_op_stop) begin
      if (snp_wait && !amo_op.sc)
        fail($sformatf("atomic op on line %h admitted while a snoop waits", amo_op.line));
      amo_cur = amo_op;
      amo_open = 1;
      amo_waiting = 0;
      amo_woken = 0;
      amo_blocked = amo_blocked_now(amo_op);
      void'(amo_queue.pop_front());
      if (verbose) $display("%0d amo op %s line %h way %0d", cyc, amo_op.kind.name(), amo_op.line,
                            amo_op.way);
    end

    if (amo_res_valid && amo_res.install) amo_install_grant();
    else if (amo_res_valid) amo_result();

    // the writeback of the latest AmoResWb has ended
    if (amo_wb_done) begin
      amo_wb_done_seen++;
      if (!amo_wb_open) fail("amo_wb_done_o with no AmoResWb open");
      else if (!amo_wb_req_seen) fail($sformatf("amo_wb_done_o before the writeback of %h", amo_wb_line));
      else begin
        foreach (wb_waiting[i]) begin
          if (wb_waiting[i].line == amo_wb_line)
            fail($sformatf("amo_wb_done_o before the home answered the writeback of %h", amo_wb_line));
        end
      end
      amo_wb_open = 0;
    end
    if (req_valid && !req_stop && amo_wb_open && req.line == amo_wb_line
        && req.op inside {ReqWriteBack, ReqWriteClean})
      amo_wb_req_seen = 1;
  end
end

task automatic amo_result();
  gl_amo_op_t  op = amo_cur;
  line_t       line = op.line;
  gl_moesi_e   state = line_state(line);
  bit          dirty = state inside {MoesiM, MoesiO};
  bit          perm = perm_valid && perm_req.tgt.kind == TgtAmo;
  gl_amo_res_kind_e kind = amo_res.kind;
  if (!amo_open) begin
    fail("atomic result with no op open");
    return;
  end
  amo_open = 0;
  amo_last_set = int'(line[SetW-1:0]);
  amo_last = kind;
  amo_last_way = amo_res.way;
  amo_results++;
  amo_count[kind]++;
  if (verbose) $display("%0d amo result %s way %0d", cyc, kind.name(), amo_res.way);
  if (perm && kind != (perm_answer == MissRetry ? AmoResRetry : AmoResWait))
    fail($sformatf("line %h: %s after the MSHR answered %s", line, kind.name(), perm_answer.name()));
  if (perm && (perm_req.line != line || op.kind != AmoOpUnique))
    fail($sformatf("permission miss for %h does not belong to the atomic op", perm_req.line));
  if (perm && perm_req.upgrade != (state inside {MoesiS, MoesiO}))
    fail($sformatf("atomic permission miss for %h in %s with upgrade %0d", line, state.name(),
                   perm_req.upgrade));
  case (kind)
    AmoResGrant: begin
      if (op.kind != AmoOpUnique) fail($sformatf("AmoResGrant for a %s", op.kind.name()));
      else if (!(state inside {MoesiE, MoesiM}) || way_of(line) != int'(amo_res.way)) begin
        fail($sformatf("AmoResGrant for line %h in %s, way %0d, the line is in way %0d", line,
                       state.name(), amo_res.way, way_of(line)));
      end else begin
        if (op.write) ref_state[line] = MoesiM;
        amo_lock_valid[0] <= 1'b1;
        amo_lock_line[0]  <= line;
        amo_lock_way[0]   <= amo_res.way;
        amo_lock_end[0] = cyc + (op.write ? amo_lock_cycles : 2);
        amo_lock_write = op.write;
        if (op.sc) amo_lock_valid[1] <= 1'b0;
        if (!op.write && !op.sc && lr_hold_cycles != 0) begin
          amo_lock_valid[1] <= 1'b1;
          amo_lock_line[1]  <= line;
          amo_lock_way[1]   <= amo_res.way;
          amo_lock_end[1] = cyc + lr_hold_cycles;
        end
      end
    end
    AmoResFail: begin
      if (op.kind != AmoOpUnique || !op.sc || state inside {MoesiE, MoesiM})
        fail($sformatf("AmoResFail for %s sc %0d on line %h in %s", op.kind.name(), op.sc, line,
                       state.name()));
    end
    AmoResWait: begin
      if (!perm) fail($sformatf("AmoResWait for line %h with no permission miss", line));
      amo_waiting = 1;
      amo_wait_op = op;
    end
    AmoResRetry: begin
      if (!perm && !amo_blocked)
        fail($sformatf("AmoResRetry for %s on line %h in %s with nothing in the way",
                       op.kind.name(), line, state.name()));
    end
    AmoResWb: begin
      if (!(op.kind inside {AmoOpClean, AmoOpFlush}) || !dirty)
        fail($sformatf("AmoResWb for %s on line %h in %s", op.kind.name(), line, state.name()));
      if (amo_wb_open) fail("second AmoResWb before the done pulse");
      amo_wb_open = 1;
      amo_wb_line = line;
      amo_wb_req_seen = 0;
    end
    AmoResDone: begin
      if (op.kind == AmoOpUnique || (op.kind inside {AmoOpClean, AmoOpFlush} && dirty))
        fail($sformatf("AmoResDone for %s on line %h in %s", op.kind.name(), line, state.name()));
    end
    default: fail($sformatf("atomic result kind %0d", kind));
  endcase
endtask

// The install of the line the atomic waits on grants it: the line is
// written M for a writing op, or keeps its granted E or M, and locked.
task automatic amo_install_grant();
  gl_amo_op_t   op = amo_wait_op;
  line_t        line = op.line;
  gl_perm_tgt_t perm = done_perm();
  if (verbose) $display("%0d amo install grant way %0d", cyc, amo_res.way);
  if (!inst_done || !inst_done_taken || !perm.valid || !perm.amo || done_line() != line) begin
    fail($sformatf("install AmoResGrant outside the install of line %h", line));
    return;
  end
  if (!amo_waiting) begin
    fail("install AmoResGrant while the atomic unit does not wait");
    return;
  end
  if (amo_res.kind != AmoResGrant) begin
    fail($sformatf("install atomic result %s", amo_res.kind.name()));
    return;
  end
  if (!state_wr || state_wr_way != amo_res.way || tag_mem[line[SetW-1:0]][amo_res.way]
      != line[LineW-1:SetW] || !(state_wr_state inside {MoesiE, MoesiM})
      || (op.write && state_wr_state != MoesiM)) begin
    fail($sformatf("install AmoResGrant of %h in way %0d, %s written there", line, amo_res.way,
                   state_wr_state.name()));
    return;
  end
  amo_waiting = 0;
  inst_amo_grants++;
  grant_cycle[line] = cyc;
  if (op.write) ref_state[line] = MoesiM;
  amo_lock_valid[0] <= 1'b1;
  amo_lock_line[0]  <= line;
  amo_lock_way[0]   <= amo_res.way;
  amo_lock_end[0] = cyc + (op.write ? amo_lock_cycles : 2);
  amo_lock_write = op.write;
endtask

// one op and its result
task automatic amo_do(gl_amo_op_kind_e kind, line_t line, output gl_amo_res_kind_e res,
                      input bit write = 0, input bit sc = 0, input int unsigned way = 0,
                      input int unsigned limit = 300);
  int unsigned start = amo_results;
  int unsigned waited = 0;
  amo_send(kind, line, write, sc, way);
  while (amo_results == start && waited < limit) begin
    step();
    waited++;
  end
  if (amo_results == start) begin
    fail($sformatf("no result for the %s op on line %h", kind.name(), line));
    res = AmoResRetry;
  end else begin
    res = amo_last;
  end
endtask

task automatic expect_amo(string what, gl_amo_op_kind_e kind, line_t line, gl_amo_res_kind_e want,
                          bit write = 0, bit sc = 0, int unsigned way = 0);
  gl_amo_res_kind_e res;
  amo_do(kind, line, res, write, sc, way);
  if (res != want)
    fail($sformatf("%s on %s: %s, expected %s", kind.name(), what, res.name(), want.name()));
endtask
