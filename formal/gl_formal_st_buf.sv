// Proof harness of the store buffer: one open entry and one lock per line, and each line drains in program order.
module gl_formal_st_buf
  import gl_pkg::*;
#(
  parameter int unsigned NumSt = 4,
  parameter int unsigned NarrowLines = 0,  // draw lines from a small set, for simulation
  parameter int unsigned StimW = 128
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam int unsigned IdxW = $clog2(NumSt);
  localparam int unsigned RowW = SetW + WayW;
  localparam int unsigned NarrowW = 2;
  localparam int unsigned StW = $bits(gl_st_req_t);

  function automatic gl_cfg_t proof_cfg();
    gl_cfg_t cfg;
    cfg          = GlCfgSmall;
    cfg.NumStBuf = NumSt;
    return cfg;
  endfunction

  localparam gl_cfg_t Cfg = proof_cfg();
  localparam int unsigned NumPipes = Cfg.NumLdPipes;

  // STIMULUS FIELDS
  localparam int unsigned AtStore = 1;
  localparam int unsigned AtRes = AtStore + 1 + 8 + 3 + LineW;
  localparam int unsigned AtWake = AtRes + 2 + IdxW + 3;
  localparam int unsigned AtMisc = AtWake + 2 * (IdxW + 1) + 3;
  localparam int unsigned StimUsed = AtMisc + 3;

  if (StimW < StimUsed) begin : g_stim_check
    $error("gl_formal_st_buf needs StimW of at least %0d", StimUsed);
  end

  // Rare events in simulation take three free bits, which the proof does not mind.
  function automatic logic rare(logic [2:0] bits);
    return &bits;
  endfunction

  // COMMITTED STORES
  // Data is left out because no property reads it.
  gl_st_req_t free_store;
  logic       st_valid;
  gl_st_req_t st_req;
  logic       st_stop;
  logic       hold;
  logic       op_stop;
  logic       bank_gnt;
  logic       bank_req;

  always_comb begin
    free_store = '0;
    free_store.mask = stim_i[AtStore+1+:8];
    free_store.wpa[OffW-1:3] = stim_i[AtStore+9+:3];
    if (NarrowLines != 0) free_store.wpa[PaW-1:OffW] = LineW'(stim_i[AtStore+12+:NarrowW]);
    else free_store.wpa[PaW-1:OffW] = stim_i[AtStore+12+:LineW];
    hold     = stim_i[AtMisc];
    op_stop  = stim_i[AtMisc+1];
    // The store port ranks first at the banks, so it is granted whenever it asks.
    bank_gnt = bank_req;
  end

  gl_formal_source #(
    .DataW(StW)
  ) u_store_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[AtStore]),
    .free_data_i (free_store),
    .valid_o     (st_valid),
    .data_o      (st_req),
    .stop_i      (st_stop)
  );

  // STATE PIPE
  // An op that has transferred is answered in any later cycle with a grant,
  // a wait or a retry, one result a cycle. An entry told to wait is woken,
  // or dropped with an error, in the same cycle or later.
  logic                   op_valid;
  gl_st_op_t              op;
  logic                   op_fire;
  logic                   res_valid;
  gl_st_res_t             res;
  logic       [ IdxW-1:0] res_index;
  logic       [ IdxW-1:0] wake_index;
  logic       [NumSt-1:0] asked_q;
  logic       [NumSt-1:0] waiting_q;
  logic       [NumSt-1:0] waiting_now;
  logic       [NumSt-1:0] wake;
  logic       [NumSt-1:0] wake_err;

  assign op_fire = op_valid & ~op_stop;

  always_comb begin
    res_index   = stim_i[AtRes+2+:IdxW];
    res         = '0;
    res.kind    = (stim_i[AtRes+:2] == 2'd3) ? StGrant : gl_st_res_kind_e'(stim_i[AtRes+:2]);
    res.entry   = StBufW'(res_index);
    res.way     = WayW'(stim_i[AtRes+2+IdxW+:2]);
    res_valid   = stim_i[AtRes+2+IdxW+2] && asked_q[res_index];

    waiting_now = waiting_q;
    if (res_valid && res.kind == StWait) waiting_now[res_index] = 1'b1;
    wake_index = stim_i[AtWake+:IdxW];
    wake       = '0;
    wake_err   = '0;
    if (stim_i[AtWake+IdxW] && waiting_now[wake_index]) begin
      if (rare(stim_i[AtWake+2*(IdxW+1)+:3])) wake_err[wake_index] = 1'b1;
      else wake[wake_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q   <= '0;
      waiting_q <= '0;
    end else begin
      if (res_valid) asked_q[res_index] <= 1'b0;
      if (op_fire) asked_q[op.entry[IdxW-1:0]] <= 1'b1;
      waiting_q <= waiting_now & ~wake & ~wake_err;
    end
  end

  // UNIT UNDER PROOF
  logic [  NumPipes-1:0][      7:0] fwd_mask;
  logic [  NumPipes-1:0][WordW-1:0] fwd_data;
  logic [NumStLocks-1:0]            lock_valid;
  logic [NumStLocks-1:0][LineW-1:0] lock_line;
  logic [NumStLocks-1:0][ WayW-1:0] lock_way;
  logic                             bank_write;
  logic [      RowW-1:0]            bank_row;
  logic [  NumBanks-1:0]            bank_sel;
  logic [  NumBanks-1:0][WordW-1:0] bank_wdata;
  logic                             inst_room;
  logic                             empty;
  logic                             err_lost;
  logic [     LineW-1:0]            err_lost_line;
  logic                             err_misaligned;
  logic [       PaW-1:3]            err_misaligned_wpa;

  gl_st_buf #(
    .Cfg(Cfg)
  ) u_st_buf (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .st_valid_i          (st_valid),
    .st_i                (st_req),
    .st_stop_o           (st_stop),
    .hold_i              (hold),
    .fwd_wpa_i           ('0),
    .fwd_mask_o          (fwd_mask),
    .fwd_data_o          (fwd_data),
    .op_valid_o          (op_valid),
    .op_o                (op),
    .op_stop_i           (op_stop),
    .res_valid_i         (res_valid),
    .res_i               (res),
    .wake_i              (wake),
    .wake_err_i          (wake_err),
    .inst_room_o         (inst_room),
    .lock_valid_o        (lock_valid),
    .lock_line_o         (lock_line),
    .lock_way_o          (lock_way),
    .bank_req_o          (bank_req),
    .bank_write_o        (bank_write),
    .bank_row_o          (bank_row),
    .bank_sel_o          (bank_sel),
    .bank_wdata_o        (bank_wdata),
    .bank_gnt_i          (bank_gnt),
    .bank_rdata_i        ('0),
    .empty_o             (empty),
    .err_lost_o          (err_lost),
    .err_lost_line_o     (err_lost_line),
    .err_misaligned_o    (err_misaligned),
    .err_misaligned_wpa_o(err_misaligned_wpa)
  );

  // PROGRAM ORDER
  // The harness keeps its own order of the entries: an entry is behind
  // every entry present when it was taken. Entry states are read inside the
  // unit, with the encodings of gl_st_buf repeated because Verilator cannot
  // name an enum item through the hierarchy.
  localparam logic [2:0] EntFree = 3'd0;
  localparam logic [2:0] EntReady = 3'd1;
  localparam logic [2:0] EntBackoff = 3'd4;

  logic [NumSt-1:0]            present;
  logic [NumSt-1:0]            open;
  logic [NumSt-1:0]            taken;
  logic [NumSt-1:0][LineW-1:0] line;
  logic [NumSt-1:0][NumSt-1:0] behind_q;  // [i][j]: entry i was taken while entry j was present
  logic                        open_twice;
  logic                        ask_past_older;
  logic                        grant_past_older;
  logic [ IdxW-1:0]            op_index;

  assign op_index = op.entry[IdxW-1:0];

  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      present[i] = 3'(u_st_buf.state_q[i]) != EntFree;
      open[i] = 3'(u_st_buf.state_q[i]) >= EntReady && 3'(u_st_buf.state_q[i]) <= EntBackoff;
      taken[i] = u_st_buf.st_alloc[i];
      line[i] = u_st_buf.line_q[i];
    end

    open_twice       = 1'b0;
    ask_past_older   = 1'b0;
    grant_past_older = 1'b0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      for (int unsigned j = 0; j < NumSt; j++) begin
        if (j > i && open[i] && open[j] && line[i] == line[j]) open_twice = 1'b1;
        if (j != i && present[j] && behind_q[i][j] && line[i] == line[j]) begin
          if (op_fire && op_index == IdxW'(i)) ask_past_older = 1'b1;
          if (res_valid && res.kind == StGrant && res_index == IdxW'(i)) grant_past_older = 1'b1;
        end
      end
    end
  end

  // A taken entry is behind every present one and ahead of none.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSt; i++) begin
        if (taken[i]) begin
          behind_q[i] <= present;
          for (int unsigned j = 0; j < NumSt; j++) begin
            if (j != i) behind_q[j][i] <= 1'b0;
          end
        end
      end
    end
  end

  // STORE LOCKS
  logic lock_twice;

  always_comb begin
    lock_twice = 1'b0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      for (int unsigned t = s + 1; t < NumStLocks; t++) begin
        if (lock_valid[s] && lock_valid[t] && lock_line[s] == lock_line[t]) lock_twice = 1'b1;
      end
    end
  end

  // HELPER INVARIANTS
  // They tie the entries, the lock slots and the state pipe above to the
  // harness's order, so that induction starts only from states that agree.
  // They are asserted like the rest.
  localparam logic [2:0] EntAsked = 3'd2;
  localparam logic [2:0] EntWaiting = 3'd3;
  localparam logic [2:0] EntGranted = 3'd5;
  localparam int unsigned SlotW = $clog2(NumStLocks);

  logic [NumStLocks-1:0] slot_valid;
  logic [IdxW-1:0] pend_index;  // entry of the result the unit has registered
  logic order_bad;
  logic wait_bad;
  logic pipe_bad;
  logic slot_bad;

  assign slot_valid = u_st_buf.u_rmw.slot_valid_q;
  assign pend_index = u_st_buf.res_entry_q[IdxW-1:0];

  always_comb begin
    logic [NumSt-1:0] asked_state;
    int unsigned asked_count;
    int unsigned slot_count;
    order_bad   = 1'b0;
    wait_bad    = 1'b0;
    pipe_bad    = 1'b0;
    slot_bad    = 1'b0;
    asked_count = 0;
    slot_count  = 0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      asked_state[i] = 3'(u_st_buf.state_q[i]) == EntAsked;
      asked_count += 32'(asked_state[i]);
      if (3'(u_st_buf.state_q[i]) > 3'd6) order_bad = 1'b1;
      if (behind_q[i][i]) order_bad = 1'b1;
      for (int unsigned j = 0; j < NumSt; j++) begin
        if (j != i && present[i] && present[j] && behind_q[i][j] == behind_q[j][i])
          order_bad = 1'b1;
        if (j != i && present[i] && present[j] && u_st_buf.older_q[j][i] != behind_q[i][j])
          order_bad = 1'b1;
        for (int unsigned k = 0; k < NumSt; k++) begin
          if (present[i] && present[j] && present[k] && behind_q[i][j] && behind_q[j][k] &&
              !behind_q[i][k])
            order_bad = 1'b1;
        end
        if (j != i && present[j] && behind_q[i][j] && line[i] == line[j]) begin
          if (3'(u_st_buf.state_q[i]) == EntReady && !u_st_buf.wait_on_q[i][j]) wait_bad = 1'b1;
          if (3'(u_st_buf.state_q[i]) > EntReady) order_bad = 1'b1;
        end
        if (u_st_buf.wait_on_q[i][j] && !(present[j] && behind_q[i][j] && line[i] == line[j]))
          wait_bad = 1'b1;
      end
      if (asked_q[i] && !asked_state[i]) pipe_bad = 1'b1;
      if (asked_q[i] && u_st_buf.op_valid_q && op_index == IdxW'(i)) pipe_bad = 1'b1;
      if (waiting_q[i] != (3'(u_st_buf.state_d[i]) == EntWaiting)) pipe_bad = 1'b1;
      if (asked_state[i] && !asked_q[i] && !(u_st_buf.op_valid_q && op_index == IdxW'(i))
          && !(u_st_buf.res_valid_q && pend_index == IdxW'(i)))
        pipe_bad = 1'b1;
    end
    if (u_st_buf.op_valid_q && !asked_state[op_index]) pipe_bad = 1'b1;
    if (u_st_buf.res_valid_q) begin
      if (!asked_state[pend_index] || asked_q[pend_index]) pipe_bad = 1'b1;
      if (u_st_buf.op_valid_q && op_index == pend_index) pipe_bad = 1'b1;
      if (32'(u_st_buf.res_entry_q) >= NumSt || u_st_buf.res_install_q) pipe_bad = 1'b1;
      if (slot_valid[u_st_buf.u_rmw.tail_q]) slot_bad = 1'b1;
      if (u_st_buf.u_rmw.slot_entry_q[u_st_buf.u_rmw.tail_q] != u_st_buf.res_entry_q)
        slot_bad = 1'b1;
      if (lock_line[u_st_buf.u_rmw.tail_q] != line[pend_index]) slot_bad = 1'b1;
    end
    if (32'(op.entry) >= NumSt) pipe_bad = 1'b1;
    if (32'(u_st_buf.inflight_q) != asked_count) pipe_bad = 1'b1;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      logic [IdxW-1:0] owner;
      owner = u_st_buf.u_rmw.slot_entry_q[s][IdxW-1:0];
      slot_count += 32'(slot_valid[s]);
      if (slot_valid[s]) begin
        if (32'(u_st_buf.u_rmw.slot_entry_q[s]) >= NumSt) slot_bad = 1'b1;
        if (3'(u_st_buf.state_q[owner]) != EntGranted) slot_bad = 1'b1;
        if (lock_line[s] != line[owner]) slot_bad = 1'b1;
        for (int unsigned t = s + 1; t < NumStLocks; t++) begin
          if (slot_valid[t] && u_st_buf.u_rmw.slot_entry_q[t] == u_st_buf.u_rmw.slot_entry_q[s])
            slot_bad = 1'b1;
        end
      end
    end
    for (int unsigned i = 0; i < NumSt; i++) begin
      logic held;
      held = 1'b0;
      for (int unsigned s = 0; s < NumStLocks; s++) begin
        if (slot_valid[s] && u_st_buf.u_rmw.slot_entry_q[s][IdxW-1:0] == IdxW'(i)) held = 1'b1;
      end
      if ((3'(u_st_buf.state_q[i]) == EntGranted) != held) slot_bad = 1'b1;
    end
    if (asked_count + slot_count > NumStLocks) slot_bad = 1'b1;
    if (u_st_buf.u_rmw.head_q == u_st_buf.u_rmw.tail_q) begin
      if (slot_count != 0 && slot_count != NumStLocks) slot_bad = 1'b1;
    end else if (!slot_valid[u_st_buf.u_rmw.head_q] || slot_valid[u_st_buf.u_rmw.tail_q]) begin
      slot_bad = 1'b1;
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_one_open_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_twice);

  a_ask_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ask_past_older);

  a_grant_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_past_older);

  a_one_lock_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_twice);

  a_order_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_bad);

  a_wait_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_bad);

  a_pipe_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pipe_bad);

  a_slots_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_bad);
`else
  a_one_open_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_twice);

  a_ask_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_fire |-> !ask_past_older);

  a_grant_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      res_valid && res.kind == StGrant |-> !grant_past_older);

  a_one_lock_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_twice);

  a_order_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_bad);

  a_wait_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_bad);

  a_pipe_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pipe_bad);

  a_slots_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_bad);

  // A run in which no entry waited behind an older one of its line proved little.
  int unsigned grants;
  int unsigned merges;
  int unsigned taken_behind;

  initial begin
    grants       = 0;
    merges       = 0;
    taken_behind = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && res_valid && res.kind == StGrant) grants <= grants + 1;
    if (rst_ni && u_st_buf.st_merge != '0) merges <= merges + 1;
    if (rst_ni && taken != '0 && (present & u_st_buf.st_same_line) != '0)
      taken_behind <= taken_behind + 1;
  end

  final begin
    $display("%m: %0d grants, %0d merged stores, %0d entries taken behind one of their line",
             grants, merges, taken_behind);
    if (grants == 0 || merges == 0 || taken_behind == 0)
      $error("no grant, no merge or no entry behind one of its line");
  end
`endif

endmodule
