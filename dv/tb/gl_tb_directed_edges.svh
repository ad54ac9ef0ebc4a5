  bit edges_go;
  bit edges_done;

  // ATOMICS AROUND AN ERROR FILL
  // A load misses on line A and the home keeps its CompData, which carries the error flag, until a
  // planned cycle. An atomic to A transfers a chosen number of cycles before or after the last
  // beat of that CompData. From FillErrorAtomicLead cycles before the beat on, the atomic must
  // not be answered ERROR. Earlier ones may be, and the sweep must show some that were.
  localparam int AmoErrorOffsets[17] = '{-16, -12, -9, -7, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 5, 8,
                                         12};
  localparam int AmoBlockedOffsets[7] = '{-5, -4, -3, -2, -1, 0, 2};

  typedef enum int {
    EdgeAmo,
    EdgeLr,  // followed by an SC once answered
    EdgeSc   // without a reservation
  } edge_kind_e;

  int unsigned edge_before_error[3];
  int unsigned edge_before_ok[3];
  int unsigned edge_after_checked[3];

  function automatic string edge_kind_name(edge_kind_e kind);
    case (kind)
      EdgeAmo: return "AMO";
      EdgeLr:  return "LR";
      default: return "SC";
    endcase
  endfunction

  // The atomic driver takes a pushed atomic at the next edge and offers it after three quiet
  // cycles, so with no store about it transfers four edges after the edge before the push. The
  // home sends the first held beat at the edge after the release and the last beat one cycle
  // later, so that beat transfers three edges after the edge before the release.
  localparam int unsigned AmoPushLatency = 4;
  localparam int unsigned DatReleaseLatency = 3;

  task automatic amo_error_episode(edge_kind_e kind, int offset, bit blocked, int unsigned episode);
    int unsigned set = (episode * 7 + 3) % NumSets;
    int unsigned index = 12000 + episode * 64;
    logic [LineW-1:0] line = directed_line((set + 32) % NumSets, index + 50);
    int unsigned word = episode % 8;
    bit dword = episode % 3 != 1;
    logic [PaW-1:0] pa = word_pa(line, word * 8 + ((!dword && episode % 2 == 1) ? 4 : 0));
    gl_amo_op_e op;
    logic [63:0] operand;
    gl_tb_amo_item item;
    gl_tb_amo_item follow;
    logic [RegW-1:0] value;
    longint unsigned start;
    longint unsigned base;
    longint unsigned push_edge;
    longint unsigned release_edge;
    longint unsigned last_beat;
    int actual;
    int txn;
    int latency;
    bit pushed = 1'b0;
    bit late;
    string where = "";
    if (blocked) where = " beside a blocked set";
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);

    case (kind)
      EdgeAmo: begin
        op = gl_amo_op_e'(int'(AmoSwap) + episode % 9);
        operand = (op == AmoSwap) ? fresh_word(pa) : u_home.rng.next();
      end
      EdgeLr: begin
        op = AmoLr;
        operand = '0;
      end
      default: begin
        op = AmoSc;
        operand = fresh_word(pa);
      end
    endcase

    // fills waiting in every fill buffer line
    if (blocked) begin
      block_set_dirty(set, index);
      start = cycle;
      for (int i = 0; i < int'(Cfg.NumFillBuf); i++) load_start(directed_line(set, index + 20 + i));
      for (int i = 0; i < int'(Cfg.NumFillBuf); i++)
        wait_fill_done(directed_line(set, index + 20 + i), start);
      repeat (16) @(posedge clk);
    end

    // the error fill, held at the home
    start = cycle;
    u_home.hold_dat = 1'b1;
    u_home.error_next_read = 1'b1;
    load_start(line);
    wait_read_sent(line, start, txn);
    while (u_home.dat_ready() < 0) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("no CompData due for line %h", line))) give_up();
    end

    // push and release on the planned edges
    @(negedge clk);
    base = edge_cycle + 2;
    push_edge = base + ((offset > 1) ? 64'(offset - 1) : 0);
    release_edge = 64'(longint'(push_edge) + 1 - offset);
    while (!pushed || u_home.hold_dat) begin
      @(negedge clk);
      if (edge_cycle == push_edge) begin
        item = u_amo.push(op, dword, pa, operand);
        pushed = 1'b1;
      end
      if (edge_cycle == release_edge) u_home.hold_dat = 1'b0;
    end
    while (!(item.sent != 0 && error_last_beat.exists(line) && error_last_beat[line] > start)) begin
      @(posedge clk);
      if (timed_out(start, 2000, $sformatf("the atomic or the error fill of line %h never came",
                                           line)))
        give_up();
    end
    last_beat = error_last_beat[line];
    actual = int'(longint'(item.sent) - longint'(last_beat));
    directed_checks++;
    if (item.sent != push_edge + AmoPushLatency || last_beat != release_edge + DatReleaseLatency)
      tb_error($sformatf(
               "%s to line %h planned %0d cycles from the last error beat, sent in cycle %0d and the beat came in cycle %0d",
               edge_kind_name(kind), line, offset, item.sent, last_beat));

    if (blocked) begin
      while (cycle < last_beat + 150) @(posedge clk);
      release_dirty();
    end
    wait_amo_done(item);

    // outcome
    late = actual >= -int'(FillErrorAtomicLead);
    $display("[tb] %s%s op %0d %0d cycles from the last error beat (cycle %0d): status %0d data %h",
             edge_kind_name(kind), where, int'(op), actual, last_beat, int'(item.rsp.status),
             item.rsp.data);
    if (late) begin
      edge_after_checked[kind]++;
      if (item.rsp.status != LdOk)
        tb_error($sformatf(
                 "%s op %0d to %h sent in cycle %0d, %0d cycles from the last beat of the error fill of its line in cycle %0d, answered ERROR (lead %0d)",
                 edge_kind_name(kind), int'(op), pa, item.sent, actual, last_beat,
                 FillErrorAtomicLead));
    end else if (item.rsp.status == LdError) begin
      edge_before_error[kind]++;
    end else begin
      edge_before_ok[kind]++;
    end
    if (kind == EdgeSc && (item.rsp.status != LdOk || item.rsp.data != 64'd1) &&
        !(item.rsp.status == LdError && !late))
      tb_error($sformatf("SC without a reservation to %h answered status %0d data %0d", pa,
                         int'(item.rsp.status), item.rsp.data));

    // the result as seen afterwards
    if (kind == EdgeLr) begin
      bit success = item.rsp.status == LdOk;
      follow = u_amo.push(AmoSc, dword, pa, fresh_word(pa));
      wait_amo_done(follow);
      directed_checks++;
      if (follow.rsp.status != LdOk || follow.rsp.data != (success ? 64'd0 : 64'd1))
        tb_error($sformatf("SC after an LR answered %s to %h: status %0d data %0d, expected %s",
                           success ? "OK" : "ERROR", pa, int'(follow.rsp.status), follow.rsp.data,
                           success ? "success" : "failure"));
    end
    wait_until_quiet("after an atomic beside an error fill");
    word_load(line, word * 8, SizeD, latency);
    reg_read(RegErrStatus, value);
    reg_checks++;
    if (value[1] != 1'b1)
      tb_error($sformatf("ERR_STATUS %h after the error fill of line %h, FILL not set", value, line));
    take_lines_back("after an atomic beside an error fill");
  endtask

  task automatic test_amo_after_error_fill();
    int unsigned episode = 0;
    int unsigned late_offsets = 0;
    int unsigned blocked_late = 0;
    for (int i = 0; i < $size(AmoErrorOffsets); i++)
      if (AmoErrorOffsets[i] >= -int'(FillErrorAtomicLead)) late_offsets++;
    for (int i = 0; i < $size(AmoBlockedOffsets); i++)
      if (AmoBlockedOffsets[i] >= -int'(FillErrorAtomicLead)) blocked_late++;
    for (int k = 0; k < 3; k++)
      for (int i = 0; i < $size(AmoErrorOffsets); i++)
        amo_error_episode(edge_kind_e'(k), AmoErrorOffsets[i], 1'b0, episode++);
    for (int k = 0; k < 2; k++)
      for (int i = 0; i < $size(AmoBlockedOffsets); i++)
        amo_error_episode(edge_kind_e'(k), AmoBlockedOffsets[i], 1'b1, episode++);
    for (int k = 0; k < 3; k++)
      $display("[tb] %s: before the lead %0d ERROR and %0d OK, from the lead on %0d checked",
               edge_kind_name(edge_kind_e'(k)), edge_before_error[k], edge_before_ok[k],
               edge_after_checked[k]);

    // AMO and LR must reach the read before its last beat at the early offsets
    expect_at_least("AMOs sent before the lead and answered ERROR", edge_before_error[EdgeAmo], 1);
    expect_at_least("LRs sent before the lead and answered ERROR", edge_before_error[EdgeLr], 1);
    expect_at_least("AMOs sent from the lead on", edge_after_checked[EdgeAmo],
                    late_offsets + blocked_late);
    expect_at_least("LRs sent from the lead on", edge_after_checked[EdgeLr],
                    late_offsets + blocked_late);
    expect_at_least("SCs sent from the lead on", edge_after_checked[EdgeSc], late_offsets);
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
  endtask

  // SB_EMPTY AROUND MISALIGNED STORES
  // The level is checked at every edge. It must be low after any store transfer, and high when
  // no store transferred at the edge before and every aligned store has been seen performed.
  // While a held aligned store is known to wait, it must stay low.
  bit              sb_watch;
  bit              sb_held;  // an aligned store waits for an Upgrade that the home leaves unread
  int unsigned     sb_previous;  // store at the edge before: 0 none, 1 aligned, 2 misaligned
  int unsigned     sb_before;  // the same one edge earlier
  bit              sb_aligned_open;  // an aligned store transferred and no high level since
  longint unsigned sb_misaligned_seen;
  longint unsigned sb_one_cycle;  // misaligned stores low for one cycle and then high
  longint unsigned sb_levels_checked;
  longint unsigned sb_held_checked;
  longint unsigned sb_last_misaligned;

  function automatic bit mask_by_rule(logic [7:0] mask);
    return mask inside {8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80, 8'h03, 8'h0c,
                        8'h30, 8'hc0, 8'h0f, 8'hf0, 8'hff};
  endfunction

  function automatic void sb_watch_step();
    int unsigned now = 0;
    if (st_valid && !st_stop) now = mask_by_rule(st.mask) ? 1 : 2;
    if (sb_previous != 0) begin
      sb_levels_checked++;
      if (sb_empty && sb_previous == 2)
        tb_error("sb_empty_o high in the cycle after a misaligned store transferred");
      else if (sb_empty) tb_error("sb_empty_o high in the cycle after an aligned store transferred");
    end else if (sb_aligned_open) begin
      if (sb_held) begin
        sb_held_checked++;
        if (sb_empty) tb_error("sb_empty_o high while an aligned store waits for its Upgrade");
      end
    end else begin
      sb_levels_checked++;
      if (!sb_empty)
        tb_error($sformatf(
                 "sb_empty_o low with every store performed or dropped, the last misaligned store transferred in cycle %0d",
                 sb_last_misaligned));
      else if (sb_before == 2) sb_one_cycle++;
    end
    if (sb_empty) sb_aligned_open = 1'b0;
    if (now == 1) sb_aligned_open = 1'b1;
    if (now == 2) begin
      sb_misaligned_seen++;
      sb_last_misaligned = cycle;
    end
    sb_before   = sb_previous;
    sb_previous = now;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !sb_watch) begin
      sb_previous = 0;
      sb_before = 0;
      sb_aligned_open = 1'b0;
    end else begin
      sb_watch_step();
    end
  end

  localparam logic [7:0] MisalignedMasks[10] = '{
      8'h00, 8'h06, 8'h81, 8'h18, 8'h0e, 8'h3c, 8'hfe, 8'h7f, 8'h60, 8'h33
  };

  function automatic logic [7:0] misaligned_mask_at(int unsigned index);
    return MisalignedMasks[index%$size(MisalignedMasks)];
  endfunction

  // Stores pushed between edges, so the store model offers them at the next edge and each
  // transfers one edge later, whatever order the processes of an edge run in.
  task automatic push_after(int unsigned edges, logic [LineW-1:0] line, logic [2:0] word,
                            logic [7:0] mask);
    repeat (edges) @(negedge clk);
    u_store.push(line, word, mask);
  endtask

  task automatic wait_sb_quiet(string when);
    repeat (4) @(posedge clk);
    wait_until_quiet(when);
  endtask

  task automatic test_sb_empty_misaligned(int unsigned rounds);
    int unsigned mask_index = 0;
    logic [LineW-1:0] hot[$];
    int latency;
    for (int i = 0; i < $size(MisalignedMasks); i++)
      if (mask_by_rule(MisalignedMasks[i]))
        tb_error($sformatf("mask %02h of the misaligned list is aligned", MisalignedMasks[i]));
    for (int i = 0; i < 4; i++) begin
      hot.push_back(directed_line(10 + i * 5, 14000 + i));
      store_now(hot[i], 3'(i), 8'hff);
    end
    wait_until_quiet("after taking the lines in M");
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
    sb_watch = 1'b1;
    repeat (4) @(posedge clk);

    for (int r = 0; r < int'(rounds); r++) begin
      logic [LineW-1:0] absent = directed_line((r * 11 + 3) % NumSets, 14100 + r);
      logic [LineW-1:0] shared = directed_line((r * 11 + 7) % NumSets, 14200 + r);
      logic [LineW-1:0] line = hot[r%4];
      logic [2:0] word = 3'(r);

      // alone, to a line in M and to an absent line
      push_after(1, line, word, misaligned_mask_at(mask_index++));
      push_after(12, absent, word, misaligned_mask_at(mask_index++));
      wait_sb_quiet("after a lone misaligned store");

      // back to back, two to five of them, then with one idle cycle between
      for (int n = 0; n < 2 + r % 4; n++)
        u_store.push(hot[(r+n)%4], 3'(n), misaligned_mask_at(mask_index++));
      wait_sb_quiet("after misaligned stores back to back");
      push_after(1, line, word, misaligned_mask_at(mask_index++));
      push_after(2, line, word + 3'd1, misaligned_mask_at(mask_index++));
      push_after(3, line, word + 3'd2, misaligned_mask_at(mask_index++));
      wait_sb_quiet("after misaligned stores with idle cycles between");

      // mixed with aligned stores that hit, in both orders
      u_store.push(line, word, 8'hff);
      u_store.push(line, word, misaligned_mask_at(mask_index++));
      u_store.push(hot[(r+1)%4], word, misaligned_mask_at(mask_index++));
      u_store.push(hot[(r+1)%4], word + 3'd2, 8'h0f << (4 * (r % 2)));
      u_store.push(line, word + 3'd1, misaligned_mask_at(mask_index++));
      wait_sb_quiet("after mixed stores");
      word_load(line, int'(word) * 8, SizeD, latency);

      // a misaligned store some cycles behind an aligned one, so some meet its write
      push_after(1, line, word, (r % 2 == 0) ? 8'h30 : 8'hff);
      push_after(1 + r % 10, line, word, misaligned_mask_at(mask_index++));
      wait_sb_quiet("after a misaligned store behind an aligned one");

      // misaligned then aligned, to a line that misses
      u_store.push(absent, word, misaligned_mask_at(mask_index++));
      u_store.push(absent, word, 8'h0c);
      wait_sb_quiet("after a misaligned store ahead of a miss");
      word_load(absent, int'(word) * 8, SizeD, latency);

      // an aligned store held for its Upgrade, with misaligned stores to its word behind it
      share_line(shared);
      u_home.hold_req = 1'b1;
      store_now(shared, word, 8'hff);
      sb_held = 1'b1;
      for (int n = 0; n < 3; n++) push_after(n, shared, word, misaligned_mask_at(mask_index++));
      push_after(2, line, word, misaligned_mask_at(mask_index++));
      repeat (40) @(posedge clk);
      if (sb_empty) tb_error($sformatf("the store to line %h in S was performed with its Upgrade unread",
                                       shared));
      sb_held = 1'b0;
      u_home.hold_req = 1'b0;
      wait_sb_quiet("after a held store");
      word_load(shared, int'(word) * 8, SizeD, latency);
      take_lines_back("after a held store");
      foreach (hot[i]) store_now(hot[i], 3'(i + 1), 8'hff);
      wait_until_quiet("after taking the lines in M again");
    end
    sb_watch = 1'b0;
    $display("[tb] sb_empty_o: %0d levels checked, %0d while a store was held, %0d misaligned stores, %0d of them low for one cycle alone",
             sb_levels_checked, sb_held_checked, sb_misaligned_seen, sb_one_cycle);
    expect_at_least("misaligned stores transferred", sb_misaligned_seen, rounds * 15);
    expect_at_least("misaligned stores low for one cycle and high after it", sb_one_cycle,
                    rounds * 3);
    expect_at_least("cycles checked low while an aligned store was held", sb_held_checked,
                    rounds * 30);
    reg_expect(RegErrStatus, 64'h8, "ERR_STATUS after misaligned stores");
    reg_write(RegErrStatus, 64'hf);
    reg_write(RegErrAddr, 64'h8000_0000_0000_0000);
  endtask

  // DISPATCH
  `define GL_EDGES_DIRECTED(name, body) \
  initial begin \
    wait (edges_go); \
    if (test == name) begin \
      body; \
      edges_done = 1'b1; \
    end \
  end

  `GL_EDGES_DIRECTED("amo_after_error_fill", test_amo_after_error_fill())
  `GL_EDGES_DIRECTED("sb_empty_misaligned", test_sb_empty_misaligned(rounds))

  function automatic bit edges_test(string name);
    return name inside {"amo_after_error_fill", "sb_empty_misaligned"};
  endfunction

  task automatic run_directed_edges();
    longint unsigned start;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    while (!(link_req && link_ack)) @(posedge clk);
    repeat (20) @(posedge clk);
    edges_go = 1'b1;
    start = cycle;
    while (!edges_done) begin
      @(posedge clk);
      if (cycle > start + 400000) begin
        tb_error($sformatf("directed test %s did not end", test));
        finish_test();
      end
    end
    wait_atomics_quiet("at the end of the directed test");
    if (directed_checks == 0) tb_error("the directed test checked nothing");
  endtask
