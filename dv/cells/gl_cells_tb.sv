// Random, throughput and reset-edge test of the common cells, fabric queue and RAM model.
module gl_cells_tb;
  import gl_cells_tb_pkg::*;

  localparam int unsigned NumPipes = 6;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned WarmCycles = 50;
  localparam int unsigned WindowCycles = 1000;
  localparam int unsigned DrainCycles = 100;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned MinItems = 1000;
  localparam int unsigned StepCycles = 300;

  // Pipe order: EB, FIFO depth 3, FIFO depth 4, credit links of depth 2, 4 and 6.
  localparam string PipeName[NumPipes] = '{"eb", "fifo3", "fifo4", "credit2", "credit4", "credit6"};
  // Items per window of WindowCycles with no bubble and no stop. The credit
  // loop is four cycles (flit register, buffer, credit register, counter), so
  // a link with two credits carries one item every other cycle.
  localparam int unsigned RateMin[NumPipes] = '{1000, 1000, 1000, 495, 1000, 1000};
  localparam int unsigned RateMax[NumPipes] = '{1000, 1000, 1000, 505, 1000, 1000};

  localparam int unsigned PctTable[8] = '{0, 10, 30, 50, 70, 90, 20, 0};

  // CLOCK AND CONTROL
  logic        clk;
  logic        env_rst_n;
  logic        dut_rst_n;
  logic        link_en;
  logic        hold;
  int unsigned bubble_pct;
  int unsigned stop_pct;
  int unsigned seed;
  logic        loss_dut;
  logic        loss_link;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // PIPES UNDER TEST
  logic        src_valid[NumPipes];
  item_t       src_data [NumPipes];
  logic        src_stop [NumPipes];
  logic        snk_valid[NumPipes];
  item_t       snk_data [NumPipes];
  logic        snk_stop [NumPipes];
  int unsigned sent     [NumPipes];
  int unsigned received [NumPipes];
  int unsigned expected [NumPipes];
  int unsigned lost     [NumPipes];
  int unsigned errors   [NumPipes];

  gl_eb #(
    .T(item_t)
  ) u_eb (
    .clk_i  (clk),
    .rst_ni (dut_rst_n),
    .valid_i(src_valid[0]),
    .data_i (src_data[0]),
    .stop_o (src_stop[0]),
    .valid_o(snk_valid[0]),
    .data_o (snk_data[0]),
    .stop_i (snk_stop[0])
  );

  logic [1:0] fifo3_count;
  logic [2:0] fifo4_count;

  gl_fifo #(
    .T    (item_t),
    .Depth(3)
  ) u_fifo3 (
    .clk_i  (clk),
    .rst_ni (dut_rst_n),
    .valid_i(src_valid[1]),
    .data_i (src_data[1]),
    .stop_o (src_stop[1]),
    .valid_o(snk_valid[1]),
    .data_o (snk_data[1]),
    .stop_i (snk_stop[1]),
    .count_o(fifo3_count)
  );

  gl_fifo #(
    .T    (item_t),
    .Depth(4)
  ) u_fifo4 (
    .clk_i  (clk),
    .rst_ni (dut_rst_n),
    .valid_i(src_valid[2]),
    .data_i (src_data[2]),
    .stop_o (src_stop[2]),
    .valid_o(snk_valid[2]),
    .data_o (snk_data[2]),
    .stop_i (snk_stop[2]),
    .count_o(fifo4_count)
  );

  localparam int unsigned LinkDepth[3] = '{2, 4, 6};

  for (genvar l = 0; l < 3; l++) begin : g_link
    logic  wire_valid;
    item_t wire_flit;
    logic  wire_credit;

    gl_credit_tx #(
      .T         (item_t),
      .MaxCredits(LinkDepth[l])
    ) u_tx (
      .clk_i   (clk),
      .rst_ni  (dut_rst_n),
      .enable_i(link_en),
      .valid_i (src_valid[3+l]),
      .data_i  (src_data[3+l]),
      .stop_o  (src_stop[3+l]),
      .valid_o (wire_valid),
      .flit_o  (wire_flit),
      .credit_i(wire_credit)
    );

    gl_credit_rx #(
      .T    (item_t),
      .Depth(LinkDepth[l])
    ) u_rx (
      .clk_i   (clk),
      .rst_ni  (dut_rst_n),
      .enable_i(link_en),
      .valid_i (wire_valid),
      .flit_i  (wire_flit),
      .credit_o(wire_credit),
      .valid_o (snk_valid[3+l]),
      .data_o  (snk_data[3+l]),
      .stop_i  (snk_stop[3+l])
    );
  end

  // SOURCES AND SINKS
  localparam int unsigned MaxLoss[NumPipes] = '{2, 3, 4, 3, 5, 7};

  for (genvar p = 0; p < NumPipes; p++) begin : g_env
    gl_cells_src #(
      .Salt(2 * p + 1)
    ) u_src (
      .clk_i       (clk),
      .rst_ni      (env_rst_n),
      .seed_i      (seed),
      .bubble_pct_i(bubble_pct),
      .hold_i      (hold),
      .valid_o     (src_valid[p]),
      .data_o      (src_data[p]),
      .stop_i      (src_stop[p]),
      .sent_o      (sent[p])
    );

    gl_cells_sink #(
      .Name   (PipeName[p]),
      .Salt   (2 * p + 2),
      .MaxLoss(MaxLoss[p])
    ) u_sink (
      .clk_i       (clk),
      .rst_ni      (env_rst_n),
      .seed_i      (seed),
      .stop_pct_i  (stop_pct),
      .loss_event_i(loss_dut || (p >= 3 && loss_link)),
      .valid_i     (snk_valid[p]),
      .data_i      (snk_data[p]),
      .stop_o      (snk_stop[p]),
      .received_o  (received[p]),
      .expected_o  (expected[p]),
      .lost_o      (lost[p]),
      .errors_o    (errors[p])
    );
  end

  // FIFO COUNT CHECK
  int unsigned fifo_in      [2];
  int unsigned fifo_out     [2];
  int unsigned count_errors;

  always_ff @(posedge clk) begin
    if (!env_rst_n || !dut_rst_n) begin
      fifo_in  <= '{0, 0};
      fifo_out <= '{0, 0};
      if (!env_rst_n) count_errors <= 0;
    end else begin
      for (int unsigned f = 0; f < 2; f++) begin
        if (src_valid[1+f] && !src_stop[1+f]) fifo_in[f] <= fifo_in[f] + 1;
        if (snk_valid[1+f] && !snk_stop[1+f]) fifo_out[f] <= fifo_out[f] + 1;
      end
      if (int'(fifo3_count) != int'(fifo_in[0] - fifo_out[0]) ||
          int'(fifo4_count) != int'(fifo_in[1] - fifo_out[1])) begin
        count_errors <= count_errors + 1;
        $display("fifo: count_o %0d and %0d, expected %0d and %0d at %0t", fifo3_count,
                 fifo4_count, fifo_in[0] - fifo_out[0], fifo_in[1] - fifo_out[1], $time);
      end
    end
  end

  // RESET AND LINK EDGE CHECKS
  // The sources are busy around the reset of the cells, so the EB and FIFOs
  // get an item in the first cycle after it.
  logic        dut_rst_q;
  int unsigned edge_errors;
  int unsigned first_cycle_items;

  always_ff @(posedge clk) begin
    if (!env_rst_n) begin
      dut_rst_q         <= 1'b0;
      edge_errors       <= 0;
      first_cycle_items <= 0;
    end else begin
      dut_rst_q <= dut_rst_n;
      for (int unsigned p = 0; p < NumPipes; p++) begin
        if (!dut_rst_n && snk_valid[p]) begin
          edge_errors <= edge_errors + 1;
          $display("%s: valid offered in reset at %0t", PipeName[p], $time);
        end
        if (!dut_rst_n && src_valid[p] && !src_stop[p]) begin
          edge_errors <= edge_errors + 1;
          $display("%s: item taken in reset at %0t", PipeName[p], $time);
        end
        if (p >= 3 && !link_en && snk_valid[p]) begin
          edge_errors <= edge_errors + 1;
          $display("%s: valid offered with the link down at %0t", PipeName[p], $time);
        end
      end
      if (dut_rst_n && !dut_rst_q) begin
        for (int unsigned p = 0; p < 3; p++) begin
          if (src_valid[p] && src_stop[p]) begin
            edge_errors <= edge_errors + 1;
            $display("%s: item not taken in the first cycle after reset at %0t", PipeName[p],
                     $time);
          end
        end
        first_cycle_items <= first_cycle_items + int'(src_valid[0]) + int'(src_valid[1])
                             + int'(src_valid[2]);
      end
    end
  end

  // ARBITER REFERENCE
  localparam int unsigned ArbN = 5;

  logic        [        ArbN-1:0] rr_req;
  logic                           rr_advance;
  logic        [        ArbN-1:0] rr_gnt;
  logic        [$clog2(ArbN)-1:0] rr_index;
  logic        [        ArbN-1:0] prio_gnt;
  logic        [            31:0] arb_rand;
  int unsigned                    rr_ptr;
  int unsigned                    arb_errors;
  int unsigned                    rr_grants;

  gl_rr_arb #(
    .N(ArbN)
  ) u_rr (
    .clk_i      (clk),
    .rst_ni     (dut_rst_n),
    .req_i      (rr_req),
    .advance_i  (rr_advance),
    .gnt_o      (rr_gnt),
    .gnt_index_o(rr_index)
  );

  gl_prio_arb #(
    .N(ArbN)
  ) u_prio (
    .req_i(rr_req),
    .gnt_o(prio_gnt)
  );

  assign rr_req     = arb_rand[ArbN-1:0] & arb_rand[2*ArbN-1:ArbN];
  assign rr_advance = (rr_req != '0) && arb_rand[20];

  function automatic int rr_pick(logic [ArbN-1:0] req, int unsigned ptr);
    for (int unsigned k = 0; k < ArbN; k++) begin
      if (req[(ptr+k)%ArbN]) return int'((ptr + k) % ArbN);
    end
    return -1;
  endfunction

  function automatic int prio_pick(logic [ArbN-1:0] req);
    for (int unsigned k = 0; k < ArbN; k++) begin
      if (req[k]) return int'(k);
    end
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    int winner;
    int first;
    if (!env_rst_n) begin
      arb_rand   <= seed_state(seed, 101);
      rr_ptr     <= 0;
      arb_errors <= 0;
      rr_grants  <= 0;
    end else if (!dut_rst_n) begin
      arb_rand <= next_rand(arb_rand);
      rr_ptr   <= 0;
    end else begin
      arb_rand <= next_rand(arb_rand);
      winner = rr_pick(rr_req, rr_ptr);
      first  = prio_pick(rr_req);
      if (winner < 0 ? rr_gnt != '0 : rr_gnt != ArbN'(1) << winner || int'(rr_index) != winner)
      begin
        arb_errors <= arb_errors + 1;
        $display("rr_arb: req %b ptr %0d gave %b index %0d, expected %0d at %0t", rr_req, rr_ptr,
                 rr_gnt, rr_index, winner, $time);
      end
      if (first < 0 ? prio_gnt != '0 : prio_gnt != ArbN'(1) << first) begin
        arb_errors <= arb_errors + 1;
        $display("prio_arb: req %b gave %b, expected %0d at %0t", rr_req, prio_gnt, first, $time);
      end
      if (rr_advance && winner >= 0) begin
        rr_ptr    <= (int'(winner) + 1) % ArbN;
        rr_grants <= rr_grants + 1;
      end
    end
  end

  // RAM REFERENCE
  localparam int unsigned RamRows = 40;
  localparam int unsigned RamWidth = 24;

  logic                              ram_req;
  logic                              ram_we;
  logic        [$clog2(RamRows)-1:0] ram_addr;
  logic        [       RamWidth-1:0] ram_wdata;
  logic        [       RamWidth-1:0] ram_rdata;
  logic        [               31:0] ram_rand;
  logic        [       RamWidth-1:0] ram_model     [RamRows];
  logic                              ram_written   [RamRows];
  logic        [       RamWidth-1:0] ram_expect;
  logic                              ram_expect_ok;
  int unsigned                       ram_errors;
  int unsigned                       ram_reads;

  gl_ram_1p #(
    .Rows (RamRows),
    .Width(RamWidth)
  ) u_ram (
    .clk_i  (clk),
    .rst_ni (dut_rst_n),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  assign ram_req   = ram_rand[0] | ram_rand[1];
  assign ram_we    = ram_rand[2] & ram_rand[3];
  assign ram_addr  = $clog2(RamRows)'(ram_rand[15:8] % RamRows);
  assign ram_wdata = next_rand(ram_rand)[RamWidth-1:0];

  always_ff @(posedge clk) begin
    if (!env_rst_n) begin
      ram_rand      <= seed_state(seed, 202);
      ram_expect_ok <= 1'b0;
      ram_errors    <= 0;
      ram_reads     <= 0;
      for (int unsigned r = 0; r < RamRows; r++) ram_written[r] <= 1'b0;
    end else begin
      ram_rand <= next_rand(next_rand(ram_rand));
      if (ram_expect_ok && ram_rdata !== ram_expect) begin
        ram_errors <= ram_errors + 1;
        $display("ram: read %h, expected %h at %0t", ram_rdata, ram_expect, $time);
      end
      if (ram_req && ram_we) begin
        ram_model[ram_addr]   <= ram_wdata;
        ram_written[ram_addr] <= 1'b1;
      end
      if (ram_req && !ram_we) begin
        ram_expect    <= ram_model[ram_addr];
        ram_expect_ok <= ram_written[ram_addr];
        ram_reads     <= ram_reads + 1;
      end
    end
  end

  // LONE RECEIVE BUFFER AND QUEUE
  // Driven by the test itself, so that a flit can arrive in the first cycle
  // after reset and items are held when the enable drops.
  localparam int unsigned EdgeDepth = 4;

  logic                        edge_rst_n;
  logic                        edge_en;
  logic                        edge_valid;
  item_t                       edge_data;
  logic                        edge_stop;
  logic                        rx_valid;
  item_t                       rx_data;
  logic                        rx_credit;
  logic                        queue_stop;
  logic                        queue_valid;
  item_t                       queue_data;
  logic        [          2:0] queue_count;
  logic        [EdgeDepth-1:0] queue_slot_valid;
  item_t       [EdgeDepth-1:0] queue_slot_data;
  int unsigned                 directed_errors;

  gl_credit_rx #(
    .T    (item_t),
    .Depth(EdgeDepth)
  ) u_edge_rx (
    .clk_i   (clk),
    .rst_ni  (edge_rst_n),
    .enable_i(edge_en),
    .valid_i (edge_valid),
    .flit_i  (edge_data),
    .credit_o(rx_credit),
    .valid_o (rx_valid),
    .data_o  (rx_data),
    .stop_i  (edge_stop)
  );

  gl_fab_queue #(
    .T    (item_t),
    .Depth(EdgeDepth)
  ) u_edge_queue (
    .clk_i       (clk),
    .rst_ni      (edge_rst_n),
    .clear_i     (!edge_en),
    .valid_i     (edge_valid),
    .data_i      (edge_data),
    .stop_o      (queue_stop),
    .valid_o     (queue_valid),
    .data_o      (queue_data),
    .stop_i      (edge_stop),
    .count_o     (queue_count),
    .slot_valid_o(queue_slot_valid),
    .slot_data_o (queue_slot_data)
  );

  function automatic void expect_edge(bit ok, string what);
    if (!ok) begin
      directed_errors++;
      $display("edge: %s at %0t", what, $time);
    end
  endfunction

  // STIMULUS
  int unsigned reset_at;
  int unsigned reset_len;
  int unsigned link_down_left;
  logic [31:0] ctl_rand;
  int unsigned window_start[NumPipes];
  int unsigned window_items[NumPipes];
  int unsigned failures;

  task automatic step(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Reset and enable edges of the lone buffer and queue. Inputs change and
  // outputs are checked at the falling edge.
  task automatic edge_test();
    directed_errors = 0;
    edge_en    = 1'b1;
    edge_stop  = 1'b1;
    edge_valid = 1'b1;
    edge_data  = make_item(100);
    edge_rst_n = 1'b0;
    step(3);
    expect_edge(!rx_valid && !queue_valid, "valid offered in reset");
    expect_edge(queue_stop, "queue takes an item in reset");

    // an item offered in the first cycle after reset
    edge_rst_n = 1'b1;
    edge_data  = make_item(101);
    #1;
    expect_edge(!queue_stop, "queue stops in the first cycle after reset");
    step(1);
    edge_data = make_item(102);
    step(1);
    edge_valid = 1'b0;
    expect_edge(rx_valid && rx_data == make_item(101),
                "buffer lost the flit of the first cycle after reset");
    expect_edge(queue_valid && queue_data == make_item(101) && queue_count == 3'd2,
                "queue lost the item of the first cycle after reset");

    // enable drops with both items held
    step(2);
    edge_en = 1'b0;
    #1;
    expect_edge(!rx_valid, "buffer offers a flit in the cycle its enable drops");
    expect_edge(!queue_valid && queue_stop, "queue offers or takes an item while cleared");
    step(1);
    edge_en    = 1'b1;
    edge_stop  = 1'b0;
    edge_valid = 1'b1;
    edge_data  = make_item(103);
    #1;
    expect_edge(!rx_valid && !queue_valid, "items left after the enable dropped");
    expect_edge(!queue_stop, "queue stops in the first cycle after the enable returns");
    step(1);
    edge_valid = 1'b0;
    expect_edge(rx_valid && rx_data == make_item(103), "buffer lost the flit after the enable");
    expect_edge(queue_valid && queue_data == make_item(103),
                "queue lost the item after the enable");
    step(1);
    expect_edge(!rx_valid && !queue_valid, "item offered twice");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("gl_cells_tb: seed %0d", seed);
    env_rst_n      = 1'b0;
    dut_rst_n      = 1'b0;
    edge_rst_n     = 1'b0;
    edge_en        = 1'b1;
    edge_valid     = 1'b0;
    edge_data      = make_item(0);
    edge_stop      = 1'b1;
    link_en        = 1'b1;
    hold           = 1'b0;
    bubble_pct     = 0;
    stop_pct       = 0;
    loss_dut       = 1'b0;
    loss_link      = 1'b0;
    failures       = 0;
    link_down_left = 0;
    ctl_rand       = seed_state(seed, 303);
    reset_at       = RandomCycles / 3 + ctl_rand % (RandomCycles / 3);
    reset_len      = 1 + int'(ctl_rand[9:8]);
    $display("cells reset at cycle %0d for %0d cycles", reset_at, reset_len);
    step(5);
    env_rst_n = 1'b1;
    dut_rst_n = 1'b1;

    // random traffic with link drops and one reset of the cells
    for (int unsigned c = 0; c < RandomCycles; c++) begin
      ctl_rand  = next_rand(ctl_rand);
      loss_dut  = 1'b0;
      loss_link = 1'b0;
      if (c % StepCycles == 0) begin
        bubble_pct = PctTable[(c/StepCycles)%8];
        stop_pct   = PctTable[(c/StepCycles+3)%8];
      end

      // Sources are kept busy around the reset so that an item is offered
      // in the first cycle after it ends.
      if (c + 8 >= reset_at && c < reset_at + 8) begin
        bubble_pct = 0;
        stop_pct   = 0;
      end
      if (c == reset_at) begin
        dut_rst_n = 1'b0;
        loss_dut  = 1'b1;
      end
      if (c == reset_at + reset_len) dut_rst_n = 1'b1;

      if (link_down_left != 0) begin
        link_down_left--;
        if (link_down_left == 0) link_en = 1'b1;
      end else if (ctl_rand[31:24] == 8'd7) begin
        link_en        = 1'b0;
        loss_link      = 1'b1;
        link_down_left = 1 + int'(ctl_rand[4:0]) % 24;
      end
      step(1);
    end
    link_en    = 1'b1;
    loss_dut   = 1'b0;
    loss_link  = 1'b0;

    // full rate
    bubble_pct = 0;
    stop_pct   = 0;
    step(WarmCycles);
    for (int unsigned p = 0; p < NumPipes; p++) window_start[p] = received[p];
    step(WindowCycles);
    for (int unsigned p = 0; p < NumPipes; p++) window_items[p] = received[p] - window_start[p];

    // drain
    hold = 1'b1;
    step(DrainCycles);

    edge_test();

    // RESULTS
    for (int unsigned p = 0; p < NumPipes; p++) begin
      $display("%-8s received %6d lost %3d errors %0d, full rate %4d items in %0d cycles",
               PipeName[p], received[p], lost[p], errors[p], window_items[p], WindowCycles);
      if (errors[p] != 0) failures++;
      if (expected[p] != sent[p]) begin
        $display("%s: %0d items sent but the last one received was %0d", PipeName[p], sent[p],
                 int'(expected[p]) - 1);
        failures++;
      end
      if (received[p] < MinItems) begin
        $display("%s: only %0d items received", PipeName[p], received[p]);
        failures++;
      end
      if (window_items[p] < RateMin[p] || window_items[p] > RateMax[p]) begin
        $display("%s: full rate %0d outside %0d to %0d", PipeName[p], window_items[p], RateMin[p],
                 RateMax[p]);
        failures++;
      end
    end
    $display("rr_arb and prio_arb: %0d grants advanced, %0d errors", rr_grants, arb_errors);
    $display("ram_1p: %0d reads, %0d errors", ram_reads, ram_errors);
    if (arb_errors != 0 || rr_grants < MinItems) failures++;
    if (ram_errors != 0 || ram_reads < MinItems) failures++;
    if (count_errors != 0) failures++;
    $display(
        "edges: %0d errors, %0d items offered in the first cycle after reset, %0d directed errors",
        edge_errors, first_cycle_items, directed_errors);
    if (edge_errors != 0 || directed_errors != 0) failures++;
    if (first_cycle_items < 3) failures++;

    if (failures == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d checks failed", failures);
      $fatal(1);
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

endmodule
