// Top-level testbench of the L1 data cache with core, home and peer models.
module gl_tb_top
  import gl_pkg::*;
  import gl_tb_pkg::*;
;

`ifdef GL_SMALL
  `define GL_DUT gl_l1d_small
  localparam gl_cfg_t Cfg = GlCfgSmall;
  localparam string BuildName = "small";
`else
  `define GL_DUT gl_l1d_large
  localparam gl_cfg_t Cfg = GlCfgLarge;
  localparam string BuildName = "large";
`endif
  localparam int unsigned NumPipes = Cfg.NumLdPipes;
  localparam real StreamLoop = 43.0;  // fill latency plus the three cycles of the MSHR loop

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  // CORE CHANNELS
  logic             [NumPipes-1:0] ld_req_valid;
  gl_ld_req_t       [NumPipes-1:0] ld_req;
  logic             [NumPipes-1:0] ld_req_stop;
  logic             [NumPipes-1:0] ld_pa_valid;
  gl_ld_pa_t        [NumPipes-1:0] ld_pa;
  logic             [NumPipes-1:0] ld_pa_stop;
  logic             [NumPipes-1:0] ld_rsp_valid;
  gl_ld_rsp_t       [NumPipes-1:0] ld_rsp;
  logic             [NumPipes-1:0] ld_rsp_stop;
  logic                            ld_kill_valid;
  gl_ld_kill_t                     ld_kill;
  logic                            st_valid;
  gl_st_req_t                      st;
  logic                            st_stop;
  logic                            amo_req_valid;
  gl_amo_req_t                     amo_req;
  logic                            amo_req_stop;
  logic                            amo_rsp_valid;
  gl_amo_rsp_t                     amo_rsp;
  logic                            amo_rsp_stop;
  logic                            reg_req_valid;
  gl_reg_req_t                     reg_req;
  logic                            reg_req_stop;
  logic                            reg_rsp_valid;
  gl_reg_rsp_t                     reg_rsp;
  logic                            reg_rsp_stop;
  logic                            evn_valid;
  gl_evn_t                         evn;
  logic                            evn_stop;
  logic                            sb_empty;
  logic                            err_irq;

  // FABRIC
  logic                            link_req;
  logic                            link_ack;
  logic                            req_valid;
  gl_req_flit_t                    req_flit;
  logic                            req_credit;
  logic                            snp_valid;
  gl_snp_flit_t                    snp_flit;
  logic                            snp_credit;
  logic                            rsp_out_valid;
  gl_rsp_out_flit_t                rsp_out_flit;
  logic                            rsp_out_credit;
  logic                            rsp_in_valid;
  gl_rsp_in_flit_t                 rsp_in_flit;
  logic                            rsp_in_credit;
  logic                            dat_out_valid;
  gl_dat_out_flit_t                dat_out_flit;
  logic                            dat_out_credit;
  logic                            dat_in_valid;
  gl_dat_in_flit_t                 dat_in_flit;
  logic                            dat_in_credit;

  // CACHE UNDER TEST
  `GL_DUT u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .ld_req_valid_i  (ld_req_valid),
    .ld_req_i        (ld_req),
    .ld_req_stop_o   (ld_req_stop),
    .ld_pa_valid_i   (ld_pa_valid),
    .ld_pa_i         (ld_pa),
    .ld_pa_stop_o    (ld_pa_stop),
    .ld_rsp_valid_o  (ld_rsp_valid),
    .ld_rsp_o        (ld_rsp),
    .ld_rsp_stop_i   (ld_rsp_stop),
    .ld_kill_valid_i (ld_kill_valid),
    .ld_kill_i       (ld_kill),
    .st_valid_i      (st_valid),
    .st_i            (st),
    .st_stop_o       (st_stop),
    .amo_req_valid_i (amo_req_valid),
    .amo_req_i       (amo_req),
    .amo_req_stop_o  (amo_req_stop),
    .amo_rsp_valid_o (amo_rsp_valid),
    .amo_rsp_o       (amo_rsp),
    .amo_rsp_stop_i  (amo_rsp_stop),
    .reg_req_valid_i (reg_req_valid),
    .reg_req_i       (reg_req),
    .reg_req_stop_o  (reg_req_stop),
    .reg_rsp_valid_o (reg_rsp_valid),
    .reg_rsp_o       (reg_rsp),
    .reg_rsp_stop_i  (reg_rsp_stop),
    .evn_valid_o     (evn_valid),
    .evn_o           (evn),
    .evn_stop_i      (evn_stop),
    .sb_empty_o      (sb_empty),
    .err_irq_o       (err_irq),
    .link_req_o      (link_req),
    .link_ack_i      (link_ack),
    .req_valid_o     (req_valid),
    .req_flit_o      (req_flit),
    .req_credit_i    (req_credit),
    .snp_valid_i     (snp_valid),
    .snp_flit_i      (snp_flit),
    .snp_credit_o    (snp_credit),
    .rsp_out_valid_o (rsp_out_valid),
    .rsp_out_flit_o  (rsp_out_flit),
    .rsp_out_credit_i(rsp_out_credit),
    .rsp_in_valid_i  (rsp_in_valid),
    .rsp_in_flit_i   (rsp_in_flit),
    .rsp_in_credit_o (rsp_in_credit),
    .dat_out_valid_o (dat_out_valid),
    .dat_out_flit_o  (dat_out_flit),
    .dat_out_credit_i(dat_out_credit),
    .dat_in_valid_i  (dat_in_valid),
    .dat_in_flit_i   (dat_in_flit),
    .dat_in_credit_o (dat_in_credit)
  );

  // MODELS
  logic peer_traffic;

  gl_tb_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i          (clk),
    .dut_rst_ni     (rst_n),
    .ld_req_valid_o (ld_req_valid),
    .ld_req_o       (ld_req),
    .ld_req_stop_i  (ld_req_stop),
    .ld_pa_valid_o  (ld_pa_valid),
    .ld_pa_o        (ld_pa),
    .ld_pa_stop_i   (ld_pa_stop),
    .ld_rsp_valid_i (ld_rsp_valid),
    .ld_rsp_i       (ld_rsp),
    .ld_rsp_stop_o  (ld_rsp_stop),
    .ld_kill_valid_o(ld_kill_valid),
    .ld_kill_o      (ld_kill)
  );

  gl_tb_home #(
    .Cfg(Cfg)
  ) u_home (
    .clk_i           (clk),
    .dut_rst_ni      (rst_n),
    .traffic_i       (peer_traffic),
    .link_req_i      (link_req),
    .link_ack_o      (link_ack),
    .req_valid_i     (req_valid),
    .req_flit_i      (req_flit),
    .req_credit_o    (req_credit),
    .snp_valid_o     (snp_valid),
    .snp_flit_o      (snp_flit),
    .snp_credit_i    (snp_credit),
    .rsp_out_valid_i (rsp_out_valid),
    .rsp_out_flit_i  (rsp_out_flit),
    .rsp_out_credit_o(rsp_out_credit),
    .rsp_in_valid_o  (rsp_in_valid),
    .rsp_in_flit_o   (rsp_in_flit),
    .rsp_in_credit_i (rsp_in_credit),
    .dat_out_valid_i (dat_out_valid),
    .dat_out_flit_i  (dat_out_flit),
    .dat_out_credit_o(dat_out_credit),
    .dat_in_valid_o  (dat_in_valid),
    .dat_in_flit_o   (dat_in_flit),
    .dat_in_credit_i (dat_in_credit)
  );

  gl_tb_store #(
    .Cfg(Cfg)
  ) u_store (
    .clk_i     (clk),
    .dut_rst_ni(rst_n),
    .st_valid_o(st_valid),
    .st_o      (st),
    .st_stop_i (st_stop),
    .sb_empty_i(sb_empty)
  );

  // ATOMICS
  logic amo_hold_stores;
  logic store_idle;
  bit   quiesce_stores;  // a pause holds new stores back

  gl_tb_amo u_amo (
    .clk_i          (clk),
    .dut_rst_ni     (rst_n),
    .store_idle_i   (store_idle),
    .hold_stores_o  (amo_hold_stores),
    .amo_req_valid_o(amo_req_valid),
    .amo_req_o      (amo_req),
    .amo_req_stop_i (amo_req_stop),
    .amo_rsp_valid_i(amo_rsp_valid),
    .amo_rsp_i      (amo_rsp),
    .amo_rsp_stop_o (amo_rsp_stop)
  );

  always @(negedge clk) begin
    store_idle = u_store.offer == null && u_store.script.size() == 0 && !st_valid;
    u_store.paused = quiesce_stores || amo_hold_stores;
  end

  // REGISTER CHANNEL
  logic reg_valid_q = 1'b0;
  gl_reg_req_t reg_req_q = '0;
  logic reg_rsp_stop_q = 1'b0;
  int unsigned reg_stop_pct;
  gl_reg_req_t reg_sent[$];  // requests that transferred, waiting for responses
  gl_reg_rsp_t reg_answers[$];
  logic reg_rsp_held = 1'b0;
  gl_reg_rsp_t reg_rsp_last;
  int unsigned reg_resets;  // cycles in reset seen by the register channel

  assign reg_req_valid = reg_valid_q;
  assign reg_req       = reg_req_q;
  assign reg_rsp_stop  = reg_rsp_stop_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_sent.delete();
      reg_answers.delete();
      reg_rsp_held <= 1'b0;
      reg_valid_q  <= 1'b0;
      reg_resets++;
    end else begin
      if (reg_rsp_held && (!reg_rsp_valid || reg_rsp != reg_rsp_last))
        tb_error("register response withdrawn or changed before its transfer");
      reg_rsp_held <= reg_rsp_valid && reg_rsp_stop_q;
      reg_rsp_last <= reg_rsp;
      if (reg_valid_q && !reg_req_stop) begin
        reg_sent.push_back(reg_req_q);
        reg_valid_q <= 1'b0;
      end
      if (reg_rsp_valid && !reg_rsp_stop_q) begin
        if (reg_sent.size() == 0) tb_error("register response without a request");
        else void'(reg_sent.pop_front());
        reg_answers.push_back(reg_rsp);
      end
    end
    reg_rsp_stop_q <= ($urandom_range(99) < reg_stop_pct);
  end

  // one register access, from the request to its response
  task automatic reg_access(bit write, logic [RegAddrW-1:0] addr, logic [RegW-1:0] wdata,
                            output gl_reg_rsp_t rsp, output longint unsigned sent_cycle);
    longint unsigned start = cycle;
    int unsigned resets_before;
    // A request offered in a reset cycle can outlive the clear, transfer just after the reset
    // and leave its response for the next access, so it is offered only out of reset.
    @(posedge clk);
    while (!rst_n) @(posedge clk);
    resets_before = reg_resets;
    reg_valid_q <= 1'b1;
    reg_req_q.addr <= addr;
    reg_req_q.write <= write;
    reg_req_q.wdata <= wdata;
    @(posedge clk);
    while (reg_valid_q && reg_req_stop) @(posedge clk);
    sent_cycle = cycle;
    while (reg_answers.size() == 0) begin
      @(posedge clk);
      // a reset took the request or its response
      if (reg_resets != resets_before) begin
        rsp = '0;
        return;
      end
      if (cycle > start + 2000) begin
        tb_error($sformatf("register access to %02h got no response", addr));
        rsp = '0;
        return;
      end
    end
    rsp = reg_answers.pop_front();
    if (write && addr == 8'h08 && !rsp.error)
      u_amo.lr_hold = (wdata[12:8] > LrHoldMax) ? LrHoldMax : wdata[12:8];
  endtask

  function automatic logic [RegW-1:0] reg_expect_id();
    return (BuildName == "large") ? 64'h0000_0100_1010_0210 : 64'h0000_0100_0808_0108;
  endfunction

  int unsigned reg_checks;

  task automatic reg_read(logic [RegAddrW-1:0] addr, output logic [RegW-1:0] value);
    gl_reg_rsp_t rsp;
    longint unsigned sent;
    reg_access(1'b0, addr, '0, rsp, sent);
    if (rsp.error) tb_error($sformatf("register read of %02h answered with error", addr));
    value = rsp.rdata;
  endtask

  task automatic reg_write(logic [RegAddrW-1:0] addr, logic [RegW-1:0] value);
    gl_reg_rsp_t rsp;
    longint unsigned sent;
    reg_access(1'b1, addr, value, rsp, sent);
    if (rsp.error) tb_error($sformatf("register write of %02h answered with error", addr));
    if (rsp.rdata != '0)
      tb_error($sformatf("register write of %02h answered with rdata %h", addr, rsp.rdata));
  endtask

  task automatic reg_expect(logic [RegAddrW-1:0] addr, logic [RegW-1:0] expected, string what);
    logic [RegW-1:0] value;
    reg_read(addr, value);
    reg_checks++;
    if (value !== expected)
      tb_error($sformatf("%s: register %02h reads %h, expected %h", what, addr, value, expected));
  endtask

  // EVICTION NOTICE SINK
  int unsigned evn_stop_pct;
  longint unsigned notices;

  bit all_lines_seen;
  longint unsigned snoop_notices;
  int unsigned replace_notices[logic [LineW-1:0]];
  int unsigned maint_notices[logic [LineW-1:0]];
  longint unsigned maint_started;  // CBO flush or inval and flush-all requests so far

  // Notices are counted at the falling edge, ahead of the load responses of the same cycle,
  // because a response in the notice's own cycle does not come before it.
  always @(negedge clk) begin
    if (rst_n && evn_valid && !evn_stop) begin
      notices++;
      tb_note(2, $sformatf(
              "notice line %h cause %0d all %0d", evn.line, int'(evn.cause), evn.all_lines));
      // An all_lines notice covers only lines that had left, which the ports do not show, so it
      // counts for no line and the check after it is weaker, never wrong.
      if (evn.all_lines) begin
        all_lines_seen = 1'b1;
      end else begin
        if (!copies_noticed.exists(evn.line)) copies_noticed[evn.line] = 0;
        copies_noticed[evn.line]++;
        if (evn.cause == EvnReplace) begin
          if (!replace_notices.exists(evn.line)) replace_notices[evn.line] = 0;
          replace_notices[evn.line]++;
        end else if (evn.cause == EvnSnoop) begin
          snoop_notices++;
        end else if (evn.cause == EvnMaint) begin
          if (!maint_notices.exists(evn.line)) maint_notices[evn.line] = 0;
          maint_notices[evn.line]++;
          if (maint_started == 0)
            tb_error($sformatf(
                     "eviction notice EvnMaint for line %h with no CBO or flush-all", evn.line));
        end else begin
          tb_error($sformatf("eviction notice with cause %0d for line %h", int'(evn.cause), evn.line
                   ));
        end
      end
    end
  end

  bit starve_notices;  // notices stay stopped while the home starves REQ and DAT out

  always @(posedge clk)
    evn_stop <= ($urandom_range(
        99
    ) < evn_stop_pct) || (starve_notices && u_home.starve);

  // PORT CHECKS
  bit                        store_port;  // the test needs the store channel
  bit                        reg_port;  // the test needs the register channel
  bit                        amo_port;  // the test needs the atomic channel

  logic       [NumPipes-1:0] rsp_held;
  gl_ld_rsp_t [NumPipes-1:0] rsp_last;
  logic                      evn_held;
  logic                      rst_was_high = 1'b0;
  gl_evn_t                   evn_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ld_req_stop != '1 || ld_pa_stop != '1 || !st_stop || !amo_req_stop || !reg_req_stop)
        tb_error("an inbound core channel is not stopped during reset");
      if (ld_rsp_valid != '0 || amo_rsp_valid || reg_rsp_valid || evn_valid)
        tb_error("an outbound core channel is valid during reset");
      if (link_req || req_valid || rsp_out_valid || dat_out_valid)
        tb_error("link request or a fabric flit during reset");
      if (snp_credit || rsp_in_credit || dat_in_credit) tb_error("a credit returned during reset");
      rsp_held <= '0;
      evn_held <= 1'b0;
    end else begin
      if (!rst_was_high && (ld_req_stop != '0 || ld_pa_stop != '0))
        tb_error("a load port is stopped in the first cycle after reset");
      if (!rst_was_high && store_port && st_stop)
        tb_error("the store channel is stopped in the first cycle after reset");
      if (!rst_was_high && reg_port && reg_req_stop)
        tb_error("the register channel is stopped in the first cycle after reset");
      if (!rst_was_high && !sb_empty) tb_error("sb_empty_o is low in the first cycle after reset");
      if (!rst_was_high && amo_port && amo_req_stop)
        tb_error("the atomic channel is stopped in the first cycle after reset");

      // persistence of valid and data until the transfer
      for (int p = 0; p < NumPipes; p++) begin
        // a kill may withdraw a response it covers, in the kill's own cycle
        if (rsp_held[p] && (!ld_rsp_valid[p] || ld_rsp[p] != rsp_last[p]) &&
            !(ld_kill_valid && (rsp_last[p].id == ld_kill.id ||
                                (ld_kill.younger && ld_younger(
                rsp_last[p].id, ld_kill.id
            )))))
          tb_error($sformatf("port %0d load response withdrawn or changed before its transfer", p));
        rsp_held[p] <= ld_rsp_valid[p] && ld_rsp_stop[p];
        rsp_last[p] <= ld_rsp[p];
      end
      if (evn_held && (!evn_valid || evn != evn_last))
        tb_error("eviction notice withdrawn or changed before its transfer");
      evn_held <= evn_valid && evn_stop;
      evn_last <= evn;
    end
    rst_was_high <= rst_n;
  end

  // TEST CONTROL
  string           test;
  longint unsigned seed;
  int unsigned     pool_sets;
  int unsigned     pool_tags;
  int unsigned     contend;
  int unsigned     stream;
  int unsigned     resets;
  int unsigned     reset_len;
  string           reset_when;
  int unsigned     watchdog;
  longint unsigned max_cycles;
  string           measure;
  int unsigned     min_errors;
  int unsigned     min_retries;
  int unsigned     min_kills;
  int unsigned     min_snoops;
  int              expect_reads;
  int unsigned     snoop_bound;
  int unsigned     starve_period;
  bit              one_read;
  int unsigned     follow_window;
  int unsigned     min_probes_full;
  int unsigned     quiesce_every;
  bit              directed;
  longint unsigned set_checks;
  int unsigned     most_in_set;

  function automatic void build_pool();
    gl_tb_rng pool_rng = new(seed, 7);
    int unsigned first_set = pool_rng.below(NumSets);
    for (int t = 0; t < int'(pool_tags); t++) begin
      logic [LineW-SetW-1:0] tag = (LineW - SetW)'(pool_rng.next()) | (LineW - SetW)'(1);
      for (int s = 0; s < int'(pool_sets); s++) begin
        logic [LineW-1:0] line = {tag, SetW'((first_set + s * 7) % NumSets)};
        u_core.pool.push_back(line);
        ensure_line(line);
      end
    end
    for (int i = 0; i < int'(contend) && i < u_core.pool.size(); i++) begin
      for (int p = 0; p < MaxPeers; p++) u_home.peers[p].pool.push_back(u_core.pool[i]);
    end
  endfunction

  function automatic int unsigned reads_waiting();
    return u_home.reads_waiting();
  endfunction

  longint unsigned last_reset_cycle;

  // asserted between edges, released at an edge
  task automatic reset_cache(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    last_reset_cycle = cycle;
    if (store_port && u_store.pool.size() != 0) u_store.push(u_store.pool[0], 3'd0, 8'hff);
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A hang is a failure: the run stops when no load is answered for too long.
  task automatic check_watchdog();
    if (tb_errors + gl_ref_errors() > 200) begin
      $display("[tb] stopping after %0d errors", tb_errors + gl_ref_errors());
      finish_test(1'b0);
    end
    if (cycle > u_core.last_progress + watchdog && !u_core.done()) begin
      tb_error($sformatf(
               "watchdog: no load answered for %0d cycles, %0d loads in flight;%s",
               watchdog,
               u_core.in_flight(),
               u_home.busy_reason()
               ));
      finish_test();
    end
    if (u_store.offer != null && st_stop && cycle > u_store.offer_cycle + watchdog) begin
      tb_error($sformatf(
               "watchdog: a store has waited %0d cycles for the store channel;%s",
               watchdog,
               u_home.busy_reason()
               ));
      give_up();
    end
    if (cycle > max_cycles) begin
      tb_error($sformatf("cycle limit %0d reached", max_cycles));
      finish_test();
    end
  endtask

  // a run cut short by its error count does not look for lost loads and messages
  task automatic finish_test(bit complete = 1'b1);
    int ref_errors;
    u_core.write_trace();
    ref_errors = gl_ref_final(64'(cycle), int'(complete));
    $display(
        "[tb] %s build, test %s seed %0d: %0d cycles, %0d loads issued, %0d answered, %0d retries, %0d errors, %0d kills (%0d loads), %0d cancels",
        BuildName, test, seed, cycle, u_core.issued, u_core.answered, u_core.retries,
        u_core.errors_seen, u_core.kills, u_core.killed_loads, u_core.cancels);
    $display(
        "[tb] home: %0d reads, %0d fills, %0d error fills, %0d snoops, %0d teardowns, %0d lines lost, %0d notices",
        u_home.dut_reads_seen, u_home.dut_fills, u_home.error_fills, u_home.snoops_sent,
        u_home.teardowns, u_home.lost_lines, notices);
    if (u_amo.sent != 0 || num_atomics != 0)
      $display(
          "[tb] atomics: %0d sent, %0d answered, %0d ERROR, %0d lost to resets, %0d cycles stopped, %0d flush-alls",
          u_amo.sent,
          u_amo.answered,
          u_amo.errors_seen,
          u_amo.lost,
          u_amo.stop_cycles,
          flushes_done
      );
    if (complete && num_atomics != 0 && u_amo.answered + u_amo.lost < num_atomics)
      tb_error($sformatf("only %0d of %0d atomics answered", u_amo.answered, num_atomics));
    if (u_core.errors_seen < min_errors)
      tb_error($sformatf(
               "expected at least %0d ERROR responses, saw %0d", min_errors, u_core.errors_seen));
    if (u_core.retries < min_retries)
      tb_error($sformatf(
               "expected at least %0d RETRY responses, saw %0d", min_retries, u_core.retries));
    if (u_core.kills < min_kills)
      tb_error($sformatf("expected at least %0d kills, sent %0d", min_kills, u_core.kills));
    $display("[tb] longest snoop answer: %0d cycles", u_home.max_snoop_latency);
    $display("[tb] cache %s", u_home.coverage_text());
    if (snoop_bound != 0 && u_home.max_snoop_latency > snoop_bound)
      tb_error($sformatf(
               "a snoop took %0d cycles to answer, bound %0d", u_home.max_snoop_latency, snoop_bound
               ));
    if (expect_reads >= 0 && u_home.dut_reads_seen != longint'(expect_reads))
      tb_error(
          $sformatf(
          "expected %0d reads on REQ, one per line, saw %0d", expect_reads, u_home.dut_reads_seen));
    if (u_home.snoops_sent < min_snoops)
      tb_error($sformatf("expected at least %0d snoops, sent %0d", min_snoops, u_home.snoops_sent));
    kill_notice_report();
    if (tb_errors == 0 && ref_errors == 0) begin
      $display("[tb] PASS");
      $finish;
    end else begin
      $display("[tb] FAIL: %0d testbench errors, %0d reference model errors", tb_errors,
               ref_errors);
      $fatal(1, "test failed");
    end
    // nothing runs past the end of the test
    forever @(posedge clk);
  endtask

  // A replaced line's notice can leave before a reset that clears its Evict, so the notices
  // still without an Evict at each reset are allowed for.
  typedef int unsigned line_count_t[logic [LineW-1:0]];
  line_count_t lost_leaves;
  bit          reset_seen_q;

  // replacement and maintenance notices per line
  function automatic line_count_t leave_notices();
    line_count_t counts = replace_notices;
    foreach (maint_notices[line]) begin
      if (!counts.exists(line)) counts[line] = 0;
      counts[line] += maint_notices[line];
    end
    return counts;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && !reset_seen_q) begin
      line_count_t waiting;
      waiting = leave_notices();
      foreach (waiting[line]) begin
        int unsigned sent = u_home.evicted.exists(line) ? u_home.evicted[line] : 0;
        int unsigned lost = lost_leaves.exists(line) ? lost_leaves[line] : 0;
        if (waiting[line] > sent + lost) lost_leaves[line] = waiting[line] - sent;
      end
    end
    reset_seen_q <= !rst_n;
  end

  // every replaced line gets exactly one notice, unless a reset or an overflow swallowed some
  function automatic void check_notices();
    bool_exact : begin
      bit exact = !all_lines_seen && u_home.teardowns == 0;
      line_count_t left_notices = leave_notices();
      foreach (left_notices[line]) begin
        int unsigned sent = u_home.evicted.exists(line) ? u_home.evicted[line] : 0;
        if (lost_leaves.exists(line)) sent += lost_leaves[line];
        if (left_notices[line] > sent)
          tb_error($sformatf(
                   "%0d replacement and maintenance notices for line %h, which left %0d times or lost its Evict to a reset",
                   left_notices[line],
                   line,
                   sent
                   ));
      end
      if (exact) begin
        foreach (u_home.evicted[line]) begin
          int unsigned seen = left_notices.exists(line) ? left_notices[line] : 0;
          if (seen != u_home.evicted[line])
            tb_error($sformatf(
                     "line %h left %0d times with %0d replacement and maintenance notices",
                     line,
                     u_home.evicted[line],
                     seen
                     ));
        end
      end
      if (snoop_notices > u_home.snoop_leaves)
        tb_error(
            $sformatf(
            "%0d snoop notices for %0d snoops that took a line", snoop_notices, u_home.snoop_leaves
            ));
    end
  endfunction

  // DIRECTED CASE CHECKS
  always @(negedge clk) u_core.mshrs_full = (u_home.reads_waiting() >= Cfg.NumMshr);

  // Every line the program touched is read exactly once. This holds only while no line
  // leaves the cache, so an eviction voids the check and is reported as an error.
  function automatic void check_one_read();
    int unsigned lines = 0;
    if (u_home.evicted.size() != 0 || u_home.snoop_leaves != 0 || u_home.error_fills != 0)
      tb_error($sformatf(
               "one-read check void: %0d lines evicted, %0d taken by snoops, %0d error fills",
               u_home.evicted.size(),
               u_home.snoop_leaves,
               u_home.error_fills
               ));
    foreach (u_core.planned_lines[line]) begin
      int unsigned reads = u_home.reads_of_line.exists(line) ? u_home.reads_of_line[line] : 0;
      lines++;
      if (reads != 1)
        tb_error($sformatf("line %h was read %0d times on REQ, not once", line, reads));
    end
    foreach (u_home.reads_of_line[line])
    if (!u_core.planned_lines.exists(line))
      tb_error($sformatf("read on REQ for line %h, which no load asked for", line));
    $display(
        "[tb] one read per line: %0d lines, %0d reads, %0d loads to a shared line sent while every MSHR was busy",
        lines, u_home.dut_reads_seen, u_core.probes_while_full);
    if (u_core.probes_while_full < min_probes_full)
      tb_error($sformatf(
               "expected at least %0d loads to a shared line while every MSHR was busy, saw %0d",
               min_probes_full,
               u_core.probes_while_full
               ));
  endfunction

  // A load sent after a line's last beat gets RETRY until the install has written the state, so
  // the first such load answered OK bounds the install. A load to the line should wait at a port
  // on every cycle from the last beat up to that load. The port may stop it, because replayed
  // targets share the pipe.
  function automatic void check_follow_window();
    longint unsigned hits        [];
    int unsigned     fills = 0;
    int unsigned     whole = 0;
    int unsigned     longest = 0;
    hits = new[follow_window];
    foreach (u_home.last_beat_cycle[line]) begin
      foreach (u_home.last_beat_cycle[line][b]) begin
        longint unsigned beat;
        longint unsigned bound;
        bit              found;
        bit              every;
        beat  = u_home.last_beat_cycle[line][b];
        found = 1'b0;
        fills++;
        if (u_core.probe_hits.exists(line)) begin
          foreach (u_core.probe_hits[line][h]) begin
            if (u_core.probe_hits[line][h] >= beat && (!found || u_core.probe_hits[line][h] < bound))
            begin
              bound = u_core.probe_hits[line][h];
              found = 1'b1;
            end
          end
        end
        if (!found) continue;
        if (bound - beat > longest) longest = int'(bound - beat);
        every = 1'b1;
        for (longint unsigned at = beat; at < bound; at++)
        if (!u_core.probe_offers.exists(line) || !u_core.probe_offers[line].exists(at))
          every = 1'b0;
        foreach (u_core.probe_transfers[line][t]) begin
          longint unsigned sent = u_core.probe_transfers[line][t];
          if (sent >= beat && sent < beat + follow_window) hits[sent-beat]++;
        end
        if (every) whole++;
      end
    end
    for (int d = 0; d < int'(follow_window); d++) begin
      $display("[tb] loads to a line %0d cycles after its last beat: %0d", d, hits[d]);
      if (hits[d] == 0) tb_error($sformatf("no load to a line %0d cycles after its last beat", d));
    end
    $display(
        "[tb] %0d of %0d fills had a load waiting on every cycle from the last beat to the first hit, longest %0d cycles",
        whole, fills, longest);
    if (whole == 0)
      tb_error("no fill had a load waiting on every cycle from its last beat to its first hit");
  endfunction

  // lines of the stream's set that the directory lists for the cache
  function automatic void check_set_holders(string when);
    int unsigned held = 0;
    logic [SetW-1:0] set = u_core.stream_base[SetW-1:0];
    foreach (u_home.dir[line])
    if (line[SetW-1:0] == set && u_home.dir[line].state[0] != MoesiI) held++;
    set_checks++;
    if (held > most_in_set) most_in_set = held;
    if (held > Cfg.NumWays)
      tb_error($sformatf(
               "%s: the directory lists %0d lines of set %0d in the cache, more than its %0d ways",
               when,
               held,
               set,
               Cfg.NumWays
               ));
  endfunction

  // Pauses the loads and peers, waits until the cache and the home are quiet, and counts the
  // set's holders. The wait includes 64 cycles without a REQ flit so that a victim's Evict has
  // left the cache.
  bit draining;  // the final drain has started, so a pause must not restart traffic

  task automatic quiesce_loop();
    longint unsigned mark = quiesce_every;
    forever begin
      int unsigned     quiet = 0;
      int unsigned     ghosts;
      longint unsigned start;
      while (u_core.in_queue < mark) @(posedge clk);
      u_core.paused = 1'b1;
      quiesce_stores = 1'b1;
      peer_traffic = 1'b0;
      ghosts = u_home.ghost_period;
      u_home.ghost_period = 0;
      start = cycle;
      while (quiet < 64) begin
        @(posedge clk);
        quiet = (u_core.done() && u_store.offer == null && sb_empty && u_home.idle() && !req_valid) ?
            quiet + 1 : 0;
        if (cycle > start + 20000) begin
          tb_error({"cache and home never became quiet at a pause:", u_home.busy_reason()});
          finish_test();
        end
      end
      check_set_holders($sformatf("pause at cycle %0d", cycle));
      if (!draining) begin
        u_home.ghost_period = ghosts;
        peer_traffic = (u_home.num_peers != 0);
      end
      u_core.paused  = 1'b0;
      quiesce_stores = 1'b0;
      mark += quiesce_every;
    end
  endtask

  // A stuck step ends the test from its own process, so the long end-of-test task is not copied
  // into every step that can give up.
  bit abort_test;

  task automatic give_up();
    abort_test = 1'b1;
    forever @(posedge clk);
  endtask

  initial begin
    wait (abort_test);
    finish_test();
  end

  // STORE CHECKS
  int unsigned store_lines;  // stores go to the first lines of the pool, 0 for all of it

  // every store transferred is performed or dropped, and sb_empty_o says so
  task automatic wait_store_buffer(string when);
    longint unsigned start = cycle;
    while (!(u_store.offer == null && sb_empty)) begin
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error($sformatf(
                 "sb_empty_o still low 20000 cycles after %s;%s", when, u_home.busy_reason()));
        give_up();
      end
    end
  endtask

  // Snoops take every line the cache holds, so the data of each store it performed reaches the
  // home and the reference model can look for lost stores.
  task automatic final_sweep();
    longint unsigned start = cycle;
    wait_store_buffer("the traffic");
    draining = 1'b1;
    peer_traffic = 1'b0;
    u_home.ghost_period = 0;
    u_home.starve = 1'b0;
    u_home.hold_req = 1'b0;
    u_home.hold_dat = 1'b0;
    while (u_home.lines_held() != 0 || !u_home.idle()) begin
      if (u_home.idle()) u_home.sweep_step();
      @(posedge clk);
      if (cycle > start + 20000) begin
        tb_error({"the final sweep never took every line from the cache:", u_home.busy_reason()});
        give_up();
      end
    end
    $display(
        "[tb] stores: %0d transferred (%0d misaligned), %0d cycles stopped, sb_empty_o rose %0d times; %0d ReadUnique, %0d Upgrade with Comp, %0d converted, %0d WbData, %0d WbStale, %0d dirty snoops, %0d sweep snoops",
        u_store.transferred, u_store.misaligned_sent, u_store.stop_cycles, u_store.empty_rises,
        u_home.unique_reads, u_home.upgrades_comp, u_home.upgrades_converted, u_home.wb_data_lines,
        u_home.wb_stale_sent, u_home.dirty_snoops, u_home.direct_snoops);
  endtask

  // MEASUREMENTS
  task automatic report_stream();
    real rate, bound, target;
    bound  = real'(Cfg.NumMshr) / StreamLoop;
    target = (NumPipes == 2) ? 0.36 : 0.18;
    if (u_home.dut_fills < 2 || u_home.last_fill_cycle <= u_home.first_fill_cycle) begin
      tb_error("streaming: too few fills to measure");
      return;
    end
    rate = real'(u_home.dut_fills - 1) / real'(u_home.last_fill_cycle - u_home.first_fill_cycle);
    $display("[tb] streaming misses: %0.3f fills per cycle, bound %0d/43 = %0.3f, target %0.2f",
             rate, Cfg.NumMshr, bound, target);
    $display(
        "[tb]   %0d cycles of fills moved for a free DAT in slot, %0d cycles a due beat had no credit",
        u_home.fills_shifted_cycles, u_home.beats_without_credit);
    for (int i = 0; i < 64; i++)
      if (u_home.fill_latency_hist[i] != 0)
        $display("[tb]   fill latency %0d cycles: %0d fills", i, u_home.fill_latency_hist[i]);
    if (rate < target) tb_error($sformatf("streaming rate %0.3f below target %0.2f", rate, target));
  endtask

  function automatic real hit_rate(longint unsigned answered_before, longint unsigned start);
    return real'(u_core.answered - answered_before) / real'(u_core.last_rsp_cycle - start);
  endfunction

  task automatic report_hits(longint unsigned answered_before, longint unsigned start);
    real rate, target;
    target = (NumPipes == 2) ? 1.7 : 0.95;
    rate   = hit_rate(answered_before, start);
    $display("[tb] hits: %0.3f loads per cycle, target %0.2f", rate, target);
    for (int i = 0; i < 16; i++)
      if (u_core.latency_hist[i] != 0)
        $display("[tb]   latency %0d cycles: %0d loads", i, u_core.latency_hist[i]);
    if (rate < target) tb_error($sformatf("hit rate %0.3f below target %0.2f", rate, target));
    begin
      int unsigned most = 0;
      for (int i = 0; i < 16; i++) if (u_core.latency_hist[i] > u_core.latency_hist[most]) most = i;
      if (most != 3) tb_error($sformatf("the most common hit latency is %0d cycles, not 3", most));
    end
    for (int i = 0; i < 3; i++)
      if (u_core.latency_hist[i] != 0)
        tb_error($sformatf("%0d loads answered in %0d cycles", u_core.latency_hist[i], i));
  endtask

  initial begin
    longint unsigned answered_before;
    longint unsigned measure_start;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("pool_sets=%d", pool_sets)) pool_sets = 4;
    if (!$value$plusargs("pool_tags=%d", pool_tags)) pool_tags = 6;
    if (!$value$plusargs("contend=%d", contend)) contend = 8;
    if (!$value$plusargs("stream=%d", stream)) stream = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = 5;
    if (!$value$plusargs("reset_when=%s", reset_when)) reset_when = "random";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 5000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    if (!$value$plusargs("measure=%s", measure)) measure = "";
    if (!$value$plusargs("evn_stop_pct=%d", evn_stop_pct)) evn_stop_pct = 0;
    if (!$value$plusargs("verbose=%d", verbosity)) verbosity = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("min_retries=%d", min_retries)) min_retries = 0;
    if (!$value$plusargs("min_kills=%d", min_kills)) min_kills = 0;
    if (!$value$plusargs("min_snoops=%d", min_snoops)) min_snoops = 0;
    if (!$value$plusargs("expect_reads=%d", expect_reads)) expect_reads = -1;
    if (!$value$plusargs("snoop_bound=%d", snoop_bound)) snoop_bound = 0;
    if (!$value$plusargs("starve_period=%d", starve_period)) starve_period = 0;
    one_read = $test$plusargs("one_read");
    if (!$value$plusargs("follow_window=%d", follow_window)) follow_window = 0;
    if (!$value$plusargs("min_probes_full=%d", min_probes_full)) min_probes_full = 0;
    if (!$value$plusargs("quiesce_every=%d", quiesce_every)) quiesce_every = 0;
    directed = $test$plusargs("directed");
    if (!$value$plusargs("atomics=%d", num_atomics)) num_atomics = 0;
    if (!$value$plusargs("atomic_gap=%d", atomic_gap)) atomic_gap = 20;
    if (!$value$plusargs("flush_every=%d", flush_every)) flush_every = 0;
    if (!$value$plusargs("bad_atomic_pct=%d", bad_atomic_pct)) bad_atomic_pct = 0;
    if (!$value$plusargs("lrsc_pct=%d", lrsc_pct)) lrsc_pct = 25;
    if (!$value$plusargs("cbo_pct=%d", cbo_pct)) cbo_pct = 20;
    starve_notices = $test$plusargs("starve_notices");
    void'($urandom(int'(seed)));
    gl_ref_init(MaxAgents, int'(verbosity));
    gl_ref_fill_error_bound(int'(FillErrorBound), int'(FillErrorAtomicLead));

    // reset is asserted at time zero, and the models set themselves up before the first edge
    rst_n = 1'b0;
    @(negedge clk);
    peer_traffic = 1'b0;
    u_core.reset_load_ready = 1'b1;
    u_core.squash = $test$plusargs("squash");
    u_core.sweep = $test$plusargs("sweep");
    u_core.warm_pool = u_core.sweep;
    build_pool();
    store_port = $test$plusargs("store_port") || u_store.num_stores != 0;
    reg_port   = $test$plusargs("reg_port");
    amo_port   = $test$plusargs("amo_port");
    if (!$value$plusargs("store_lines=%d", store_lines)) store_lines = 0;
    if (!$value$plusargs("reg_stop_pct=%d", reg_stop_pct)) reg_stop_pct = 0;
    u_home.victim_snoop = $test$plusargs("victim_snoop");
    foreach (u_core.pool[i])
    if (store_lines == 0 || i < store_lines) u_store.pool.push_back(u_core.pool[i]);
    if (starve_period != 0) begin
      fork
        while (starve_period != 0) begin
          wait_cycles(starve_period);
          if (starve_period != 0) u_home.starve = !u_home.starve;
        end
      join_none
    end
    if (stream != 0 || u_core.sweep || u_core.queue_burst != 0) begin
      u_core.stream_base  = {(LineW - SetW)'(64'h5_0000), SetW'(0)};
      u_core.stream_lines = stream;
    end

    // peers contend for the first lines of a one-set stream
    if (u_core.same_set && stream != 0) begin
      for (int p = 0; p < MaxPeers; p++) begin
        u_home.peers[p].pool.delete();
        for (int i = 0; i < int'(contend) && i < int'(stream); i++) begin
          u_home.peers[p].pool.push_back(u_core.stream_base + LineW'(i * NumSets));
          ensure_line(u_home.peers[p].pool[i]);
        end
      end
      u_store.pool.delete();
      for (int i = 0; i < int'(stream); i++) begin
        u_store.pool.push_back(u_core.stream_base + LineW'(i * NumSets));
        ensure_line(u_store.pool[i]);
      end
    end

    // first reset, from whatever state the cache powers up in
    u_core.traffic  = 1'b1;
    u_store.traffic = 1'b1;
    wait_cycles(10);
    rst_n <= 1'b1;
    peer_traffic = (u_home.num_peers != 0);
    if (quiesce_every != 0) begin
      fork
        quiesce_loop();
      join_none
    end
    if (num_atomics != 0) begin
      fork
        amo_traffic();
      join_none
    end

    // hits: one pass over the pool installs it, then the measured pass
    if (measure == "hits" || measure == "hits_snoops") begin
      u_core.warm_pool = 1'b1;
      u_core.num_loads = u_core.pool.size();
      while (!(u_core.in_queue >= u_core.num_loads && u_core.done())) begin
        @(posedge clk);
        check_watchdog();
      end
      answered_before = u_core.answered;
      measure_start   = cycle;
      for (int i = 0; i < 16; i++) u_core.latency_hist[i] = 0;
      if (!$value$plusargs("loads=%d", u_core.num_loads)) u_core.num_loads = 4000;
      u_core.num_loads += u_core.in_queue;
    end

    // the same hit traffic again with a missing snoop every 4 cycles
    if (measure == "hits_snoops") begin
      real quiet_rate, snooped_rate;
      while (!(u_core.in_queue >= u_core.num_loads && u_core.done())) begin
        @(posedge clk);
        check_watchdog();
      end
      quiet_rate = hit_rate(answered_before, measure_start);
      u_home.ghost_period = 4;
      answered_before = u_core.answered;
      measure_start = cycle;
      u_core.num_loads += u_core.num_loads - u_core.pool.size();
      while (!(u_core.in_queue >= u_core.num_loads && u_core.done())) begin
        @(posedge clk);
        check_watchdog();
      end
      u_home.ghost_period = 0;
      snooped_rate = hit_rate(answered_before, measure_start);
      $display(
          "[tb] hits: %0.3f loads per cycle alone, %0.3f with a missing snoop every 4 cycles (%0d snoops)",
          quiet_rate, snooped_rate, u_home.ghost_count);
      if (quiet_rate < ((NumPipes == 2) ? 1.7 : 0.95))
        tb_error($sformatf("hit rate %0.3f below target", quiet_rate));
      if (snooped_rate < 0.95 * quiet_rate)
        tb_error("hit rate with snoops more than 5% below the rate without");
    end

    // resets in mid-traffic
    for (int r = 0; r < int'(resets); r++) begin
      if (reset_when == "busy") begin
        // every MSHR busy and, where it can be had, a snoop open at the cache
        longint unsigned start;
        start = cycle;
        // A short reset ends before the home has torn the old link down, and its reads still
        // count until then, so the count starts on the new link.
        while (!(link_req && link_ack)) @(posedge clk);
        while (!(reads_waiting() >= Cfg.NumMshr && (u_home.dut_snoop.size() != 0 || cycle > start + 2000))) begin
          @(posedge clk);
          check_watchdog();
          if (cycle > start + 20000) begin
            tb_error($sformatf("reset %0d: never saw %0d reads in flight", r, Cfg.NumMshr));
            finish_test();
          end
        end
        $display("[tb] reset %0d at cycle %0d: %0d reads in flight, %0d snoops open at the cache",
                 r, cycle, reads_waiting(), u_home.dut_snoop.size());
      end else if (reset_when == "atomic") begin
        wait_atomic_reset(r);
      end else begin
        wait_cycles(200 + $urandom_range(800));
        $display("[tb] reset %0d at cycle %0d", r, cycle);
      end
      reset_cache(reset_len);
    end

    if (directed) begin
      if (progress_test(test)) run_directed_progress();
      else if (races_test(test)) run_directed_races();
      else if (checks_test(test)) run_directed_checks();
      else if (amo_test(test)) run_directed_amo();
      else if (kills_test(test)) run_directed_kills();
      else if (fabric_test(test)) run_directed_fabric();
      else if (bounds_test(test)) run_directed_bounds();
      else if (edges_test(test)) run_directed_edges();
      else if (owed_test(test)) run_directed_owed();
      else if (kill_notice_test(test)) run_directed_kill_notice();
      else run_directed();
    end

    // drain
    // The core model adds its load for the first cycle after a reset on a reset edge, so no
    // reset edge counts as drained.
    while (!(rst_n && u_core.in_queue >= u_core.num_loads && u_core.done() && u_store.done() &&
             (num_atomics == 0 || (atomics_drawn && u_amo.done())))) begin
      @(posedge clk);
      check_watchdog();
    end
    wait_store_buffer("the last store");
    draining = 1'b1;
    peer_traffic = 1'b0;
    starve_period = 0;
    u_home.starve = 1'b0;
    u_home.ghost_period = 0;
    begin
      longint unsigned start;
      start = cycle;
      while (!u_home.idle()) begin
        @(posedge clk);
        if (cycle > start + 20000) begin
          tb_error({"home never became idle after the last load:", u_home.busy_reason()});
          finish_test();
        end
      end
    end
    // notices still queued drain once the channel has been quiet for a while
    begin
      int unsigned quiet;
      quiet = 0;
      while (quiet < 64) begin
        @(posedge clk);
        quiet = evn_valid ? 0 : quiet + 1;
      end
    end
    check_notices();
    if (one_read) check_one_read();
    if (follow_window != 0) check_follow_window();
    if (u_core.same_set) begin
      check_set_holders("end of test");
      $display("[tb] set holders: %0d checks, at most %0d lines of the set held", set_checks,
               most_in_set);
    end
    if (measure == "stream") report_stream();
    if (measure == "hits") report_hits(answered_before, measure_start);
    if (store_port) final_sweep();
    finish_test();
  end

  `include "gl_tb_directed.svh"
  `include "gl_tb_directed_progress.svh"
  `include "gl_tb_directed_amo.svh"
  `include "gl_tb_directed_checks.svh"
  `include "gl_tb_directed_grants.svh"
  `include "gl_tb_directed_races.svh"
  `include "gl_tb_directed_kills.svh"
  `include "gl_tb_directed_fabric.svh"
  `include "gl_tb_directed_bounds.svh"
  `include "gl_tb_directed_edges.svh"
  `include "gl_tb_directed_owed.svh"
  `include "gl_tb_directed_kill_notice.svh"

endmodule
