// Core model of the atomic channel, one atomic at a time, checked against the reference model.
module gl_tb_amo
  import gl_pkg::*;
  import gl_tb_pkg::*;
(
  input  logic clk_i,
  input  logic dut_rst_ni,
  input  logic store_idle_i,  // no committed store is offered or waiting to be
  output logic hold_stores_o, // new stores wait while an atomic is offered

  output logic        amo_req_valid_o,
  output gl_amo_req_t amo_req_o,
  input  logic        amo_req_stop_i,
  input  logic        amo_rsp_valid_i,
  input  gl_amo_rsp_t amo_rsp_i,
  output logic        amo_rsp_stop_o
);

  typedef enum int {
    AmoIdle,
    AmoQuiet,    // waiting for the store channel to fall quiet
    AmoOffered,
    AmoOpen
  } amo_phase_e;

  // SETTINGS
  longint unsigned seed;
  int unsigned bubble_pct;
  int unsigned rsp_stop_pct;
  int unsigned lr_hold;  // CONTROL.LR_HOLD as last written
  int unsigned quiet_min;  // cycles without a store offer before an atomic is offered

  // STATE
  gl_tb_rng time_rng;
  gl_tb_amo_item script[$];
  gl_tb_amo_item cur;
  gl_tb_amo_item answer;  // answered at the last edge
  amo_phase_e phase;
  int unsigned quiet_cycles;
  int unsigned next_id;
  bit was_reset;
  logic rsp_held;
  gl_amo_rsp_t rsp_last;

  // STATISTICS
  longint unsigned sent;
  longint unsigned answered;
  longint unsigned errors_seen;
  longint unsigned lost;
  longint unsigned stop_cycles;
  longint unsigned per_op[16];
  longint unsigned last_rsp_cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("amo_bubble_pct=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("amo_rsp_stop_pct=%d", rsp_stop_pct)) rsp_stop_pct = 0;
    time_rng = new(seed, 30);
    lr_hold = LrHoldMax;
    quiet_min = 3;
    cur = null;
    answer = null;
    phase = AmoIdle;
    next_id = 0;
    amo_req_valid_o = 1'b0;
    amo_req_o = '0;
    amo_rsp_stop_o = 1'b0;
    hold_stores_o = 1'b0;
    rsp_held = 1'b0;
  end

  // the id of an atomic is drawn by the driver, so tests give only the operation
  function automatic gl_tb_amo_item push(gl_amo_op_e op, bit dword, logic [PaW-1:0] pa,
                                         logic [63:0] data);
    gl_tb_amo_item item = new;
    item.req.id = AmoIdW'(next_id);
    next_id = (next_id + 1 + time_rng.below(3)) % (1 << AmoIdW);
    item.req.op = op;
    item.req.dword = dword;
    item.req.pa = pa;
    item.req.data = data;
    ensure_line(pa[PaW-1:OffW]);
    script.push_back(item);
    return item;
  endfunction

  function automatic bit done();
    return cur == null && answer == null && script.size() == 0;
  endfunction

  always @(posedge clk_i) step();

  task automatic step();
    // IN RESET
    // The atomic in flight is lost with no response, and one offered is offered again.
    if (!dut_rst_ni) begin
      if (answer != null) begin
        gl_ref_amo_owed(int'(gl_tb_top.u_home.data_owed(answer.req.pa[PaW-1:OffW])));
        answer.bad = gl_ref_amo_response(int'(answer.rsp.id), int'(answer.rsp.status),
                                         64'(answer.rsp.data), 64'(answer.answered));
        answer.done = 1'b1;
        answer = null;
      end
      if (!was_reset) begin
        gl_ref_amo_reset(64'(cycle));
        if (cur != null && phase == AmoOpen) begin
          cur.lost = 1'b1;
          cur.done = 1'b1;
          lost++;
          cur   = null;
          phase = AmoIdle;
        end else if (cur != null) begin
          phase = AmoQuiet;
          quiet_cycles = 0;
        end
        lr_hold = LrHoldMax;
      end
      was_reset = 1'b1;
      amo_req_valid_o <= 1'b0;
      rsp_held <= 1'b0;
      amo_rsp_stop_o <= 1'b0;
      return;
    end
    was_reset = 1'b0;

    // RESPONSE
    if (rsp_held && (!amo_rsp_valid_i || amo_rsp_i != rsp_last))
      tb_error("atomic response withdrawn or changed before its transfer");
    rsp_held <= amo_rsp_valid_i && amo_rsp_stop_o;
    rsp_last <= amo_rsp_i;
    // The reference model hears of a response one edge late, with its own cycle, so the home
    // model has taken every flit of that edge (a WbData in the response's cycle) first.
    if (answer != null) begin
      gl_ref_amo_owed(int'(gl_tb_top.u_home.data_owed(answer.req.pa[PaW-1:OffW])));
      answer.bad = gl_ref_amo_response(int'(answer.rsp.id), int'(answer.rsp.status),
                                       64'(answer.rsp.data), 64'(answer.answered));
      answer.done = 1'b1;
      answer = null;
    end
    if (amo_rsp_valid_i && !amo_rsp_stop_o) begin
      if (cur == null || phase != AmoOpen) begin
        tb_error($sformatf("atomic response id %0d with no atomic open", amo_rsp_i.id));
      end else begin
        cur.rsp = amo_rsp_i;
        cur.answered = cycle;
        answer = cur;
        answered++;
        last_rsp_cycle = cycle;
        if (amo_rsp_i.status == LdError) errors_seen++;
        tb_note(2, $sformatf(
                "atomic id %0d op %0d pa %h answered status %0d data %h",
                cur.req.id,
                int'(cur.req.op),
                cur.req.pa,
                int'(amo_rsp_i.status),
                amo_rsp_i.data
                ));
        cur   = null;
        phase = AmoIdle;
      end
    end

    // REQUEST
    if (amo_req_valid_o && amo_req_stop_i) stop_cycles++;
    if (amo_req_valid_o && !amo_req_stop_i) begin
      cur.sent = cycle;
      sent++;
      per_op[cur.req.op]++;
      gl_ref_amo_request(int'(cur.req.id), int'(cur.req.op), int'(cur.req.dword), 64'(cur.req.pa),
                         64'(cur.req.data), int'(lr_hold), 64'(cycle));
      tb_note(2, $sformatf(
              "atomic id %0d op %0d dword %0d pa %h data %h sent",
              cur.req.id,
              int'(cur.req.op),
              cur.req.dword,
              cur.req.pa,
              cur.req.data
              ));
      amo_req_valid_o <= 1'b0;
      hold_stores_o   <= 1'b0;
      phase = AmoOpen;
    end

    // NEXT ATOMIC
    // Stores are held back first, so that no store transfers in the atomic's cycle and every
    // store listed before it in the reference model has transferred.
    if (phase == AmoIdle && script.size() != 0) begin
      cur = script.pop_front();
      phase = AmoQuiet;
      quiet_cycles = 0;
      hold_stores_o <= 1'b1;
    end
    if (phase == AmoQuiet) begin
      quiet_cycles = store_idle_i ? quiet_cycles + 1 : 0;
      if (quiet_cycles >= quiet_min && !time_rng.chance(bubble_pct)) begin
        cur.offered = cycle;
        amo_req_valid_o <= 1'b1;
        amo_req_o <= cur.req;
        phase = AmoOffered;
      end
    end
    amo_rsp_stop_o <= time_rng.chance(rsp_stop_pct);
  endtask

endmodule
