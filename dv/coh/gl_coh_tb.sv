// Unit testbench of the state pipe with tag, data, fill buffer and home models.
module gl_coh_tb;
  import gl_pkg::*;

`ifdef GL_CFG_SMALL
  localparam gl_cfg_t Cfg = GlCfgSmall;
`else
  localparam gl_cfg_t Cfg = GlCfgLarge;
`endif
  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned NumFb = Cfg.NumFillBuf;
  localparam int unsigned NumVb = Cfg.NumVictBuf;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumPipes = Cfg.NumLdPipes;
  localparam int unsigned PlruW = NumWays - 1;
  localparam int unsigned RowW = SetW + WayW;
  localparam int unsigned Levels = $clog2(NumWays);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                                              snp_valid;
  gl_snp_flit_t                                      snp;
  logic                                              snp_stop;
  logic                                              rsp_valid;
  gl_rsp_out_flit_t                                  rsp;
  logic                                              rsp_stop;
  logic                                              req_valid;
  gl_req_flit_t                                      req;
  logic                                              req_stop;
  logic                                              coh_req_valid;
  gl_req_flit_t                                      coh_req;
  logic                                              coh_req_stop;
  logic             [CohReqCountW-1:0]               coh_req_count;
  logic                                              wb_valid;
  gl_rsp_in_flit_t                                   wb;
  logic                                              wb_stop;
  logic                                              dat_valid;
  gl_dat_out_flit_t                                  dat;
  logic                                              dat_stop;
  logic                                              inst_valid;
  gl_install_t                                       inst;
  logic                                              inst_stop;
  logic                                              inst_done;
  logic                                              inst_done_taken;
  gl_inst_kind_e                                     inst_done_kind;
  logic             [       MshrW-1:0]               inst_done_index;
  logic             [       NumFb-1:0]               fb_valid;
  logic             [       NumFb-1:0][   LineW-1:0] fb_line;
  gl_moesi_e        [       NumFb-1:0]               fb_state;
  logic             [       NumFb-1:0][LineBits-1:0] fb_data;
  logic                                              fb_snoop;
  logic             [       MshrW-1:0]               fb_snoop_index;
  gl_moesi_e                                         fb_snoop_state;
  logic             [     NumMshr-1:0]               mshr_valid;
  logic             [     NumMshr-1:0][   LineW-1:0] mshr_line;
  logic             [     NumMshr-1:0]               mshr_upgrade;
  logic                                              upg_convert;
  logic             [       MshrW-1:0]               upg_convert_index;
  logic             [       NumVb-1:0]               vb_valid;
  logic             [       NumVb-1:0][   LineW-1:0] vb_line;
  logic                                              vb_busy;
  logic                                              sh_rd;
  logic             [        SetW-1:0]               sh_rd_set;
  logic             [     NumWays-1:0][    TagW-1:0] sh_rd_row;
  logic                                              row_wr;
  logic             [        SetW-1:0]               row_wr_set;
  logic             [     NumWays-1:0][    TagW-1:0] row_wr_row;
  logic                                              state_wr;
  logic             [        SetW-1:0]               state_wr_set;
  logic             [        WayW-1:0]               state_wr_way;
  gl_moesi_e                                         state_wr_state;
  logic                                              state_wr_owing;
  logic                                              utag_wr;
  logic             [        SetW-1:0]               utag_wr_set;
  logic             [        WayW-1:0]               utag_wr_way;
  logic             [       UtagW-1:0]               utag_wr_hash;
  logic                                              plru_fill;
  logic             [        SetW-1:0]               plru_fill_set;
  logic             [        WayW-1:0]               plru_fill_way;
  logic             [        SetW-1:0]               plru_set;
  logic             [       PlruW-1:0]               plru_bits;
  logic             [        SetW-1:0]               coh_state_set;
  gl_moesi_e        [     NumWays-1:0]               coh_state_row;
  logic             [     NumWays-1:0]               coh_owing_row;
  logic                                              bank_req;
  logic                                              bank_write;
  logic             [        RowW-1:0]               bank_row;
  logic             [    NumBanks-1:0][   WordW-1:0] bank_wdata;
  logic                                              bank_gnt;
  logic             [    NumBanks-1:0][   WordW-1:0] bank_rdata;
  logic             [    NumLocks-1:0]               lock_valid;
  logic             [    NumLocks-1:0][   LineW-1:0] lock_line;
  logic             [    NumLocks-1:0][    WayW-1:0] lock_way;
  logic                                              snp_wait;
  logic                                              evn_valid;
  gl_evn_t                                           evn;
  logic                                              evn_stop;
  logic                                              notice_mark;
  logic             [    NumPipes-1:0]               notice_clear;
  logic                                              err_proto;
  logic                                              st_op_valid;
  gl_st_op_t                                         st_op;
  logic                                              st_op_stop;
  logic                                              st_res_valid;
  gl_st_res_t                                        st_res;
  logic                                              perm_valid;
  gl_miss_req_t                                      perm_req;
  gl_miss_res_e                                      perm_res;
  logic                                              perm_handover;
  logic             [       NumFb-1:0][   UtagW-1:0] fb_utag;
  gl_perm_tgt_t     [       NumFb-1:0]               fb_perm;
  logic                                              st_inst_room;
  logic             [    NumLocks-1:0]               dut_lock_valid;
  logic             [    NumLocks-1:0][   LineW-1:0] dut_lock_line;
  logic             [    NumLocks-1:0][    WayW-1:0] dut_lock_way;
  logic                                              amo_op_valid;
  gl_amo_op_t                                        amo_op;
  logic                                              amo_op_stop;
  logic                                              amo_res_valid;
  gl_amo_res_t                                       amo_res;
  logic                                              amo_wb_done;
  logic                                              touch_valid;
  logic             [       LineW-1:0]               touch_line;

  gl_coh #(
    .Cfg(Cfg)
  ) dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .snp_valid_i        (snp_valid),
    .snp_i              (snp),
    .snp_stop_o         (snp_stop),
    .rsp_valid_o        (rsp_valid),
    .rsp_o              (rsp),
    .rsp_stop_i         (rsp_stop),
    .req_valid_o        (coh_req_valid),
    .req_o              (coh_req),
    .req_stop_i         (coh_req_stop),
    .req_count_i        (coh_req_count),
    .wb_valid_i         (wb_valid),
    .wb_i               (wb),
    .wb_stop_o          (wb_stop),
    .dat_valid_o        (dat_valid),
    .dat_o              (dat),
    .dat_stop_i         (dat_stop),
    .inst_valid_i       (inst_valid),
    .inst_i             (inst),
    .inst_stop_o        (inst_stop),
    .inst_done_o        (inst_done),
    .inst_done_taken_o  (inst_done_taken),
    .inst_done_kind_o   (inst_done_kind),
    .inst_done_index_o  (inst_done_index),
    .fb_valid_i         (fb_valid),
    .fb_line_i          (fb_line),
    .fb_state_i         (fb_state),
    .fb_data_i          (fb_data),
    .fb_snoop_o         (fb_snoop),
    .fb_snoop_index_o   (fb_snoop_index),
    .fb_snoop_state_o   (fb_snoop_state),
    .mshr_valid_i       (mshr_valid),
    .mshr_line_i        (mshr_line),
    .mshr_upgrade_i     (mshr_upgrade),
    .upg_convert_o      (upg_convert),
    .upg_convert_index_o(upg_convert_index),
    .vb_valid_o         (vb_valid),
    .vb_line_o          (vb_line),
    .vb_busy_o          (vb_busy),
    .sh_rd_o            (sh_rd),
    .sh_rd_set_o        (sh_rd_set),
    .sh_rd_row_i        (sh_rd_row),
    .row_wr_o           (row_wr),
    .row_wr_set_o       (row_wr_set),
    .row_wr_row_o       (row_wr_row),
    .state_wr_o         (state_wr),
    .state_wr_set_o     (state_wr_set),
    .state_wr_way_o     (state_wr_way),
    .state_wr_state_o   (state_wr_state),
    .state_wr_owing_o   (state_wr_owing),
    .utag_wr_o          (utag_wr),
    .utag_wr_set_o      (utag_wr_set),
    .utag_wr_way_o      (utag_wr_way),
    .utag_wr_hash_o     (utag_wr_hash),
    .plru_fill_o        (plru_fill),
    .plru_fill_set_o    (plru_fill_set),
    .plru_fill_way_o    (plru_fill_way),
    .plru_set_o         (plru_set),
    .plru_bits_i        (plru_bits),
    .coh_state_set_o    (coh_state_set),
    .coh_state_row_i    (coh_state_row),
    .coh_owing_row_i    (coh_owing_row),
    .bank_req_o         (bank_req),
    .bank_write_o       (bank_write),
    .bank_row_o         (bank_row),
    .bank_wdata_o       (bank_wdata),
    .bank_gnt_i         (bank_gnt),
    .bank_rdata_i       (bank_rdata),
    .lock_valid_i       (dut_lock_valid),
    .lock_line_i        (dut_lock_line),
    .lock_way_i         (dut_lock_way),
    .snp_wait_o         (snp_wait),
    .evn_valid_o        (evn_valid),
    .evn_o              (evn),
    .evn_stop_i         (evn_stop),
    .notice_mark_o      (notice_mark),
    .notice_clear_i     (notice_clear),
    .err_proto_o        (err_proto),
    .st_op_valid_i      (st_op_valid),
    .st_op_i            (st_op),
    .st_op_stop_o       (st_op_stop),
    .st_res_valid_o     (st_res_valid),
    .st_res_o           (st_res),
    .st_inst_room_i     (st_inst_room),
    .perm_valid_o       (perm_valid),
    .perm_req_o         (perm_req),
    .perm_handover_o    (perm_handover),
    .perm_res_i         (perm_res),
    .amo_op_valid_i     (amo_op_valid),
    .amo_op_i           (amo_op),
    .amo_op_stop_o      (amo_op_stop),
    .amo_res_valid_o    (amo_res_valid),
    .amo_res_o          (amo_res),
    .amo_wb_done_o      (amo_wb_done),
    .touch_valid_o      (touch_valid),
    .touch_line_o       (touch_line),
    .fb_utag_i          (fb_utag),
    .fb_perm_i          (fb_perm)
  );

  // the fabric port's Evict and writeback queue, which the state pipe fills
  gl_fifo #(
    .T    (gl_req_flit_t),
    .Depth(CohReqDepth)
  ) u_req_queue (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(coh_req_valid),
    .data_i (coh_req),
    .stop_o (coh_req_stop),
    .valid_o(req_valid),
    .data_o (req),
    .stop_i (req_stop),
    .count_o(coh_req_count)
  );

  // ERRORS AND RANDOM
  int unsigned     errors;
  longint unsigned cyc;
  int unsigned     seed;
  string           test_name;
  bit              verbose;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int unsigned pct();
    return $urandom % 100;
  endfunction

  function automatic logic [LineBits-1:0] rand_line_data();
    logic [LineBits-1:0] value;
    for (int i = 0; i < LineBits / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LineW-1:0] make_line(int unsigned set, int unsigned tag);
    return {TagW'(tag), SetW'(set)};
  endfunction

  // backpressure and grant rates in percent, set per test
  int unsigned rsp_stop_pct;
  int unsigned req_stop_pct;
  int unsigned dat_stop_pct;
  int unsigned evn_stop_pct;
  int unsigned bank_gnt_pct;
  bit          dat_hold;  // DAT out stopped by the test
  bit          bank_hold;  // bank grants withheld by the test
  bit          bank_store;  // a store's bank access refuses the line port

  always @(posedge clk) cyc <= cyc + 1;

  // ------------------------------------------------------------------------
  // TAG ARRAY MODEL
  logic      [ TagW-1:0] tag_mem [NumSets] [NumWays];
  gl_moesi_e             st_mem  [NumSets] [NumWays];
  logic                  owe_mem [NumSets] [NumWays];
  logic      [PlruW-1:0] plru_mem[NumSets];

  always @(posedge clk) begin
    if (sh_rd) begin
      for (int w = 0; w < NumWays; w++) sh_rd_row[w] <= tag_mem[sh_rd_set][w];
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      coh_state_row[w] = st_mem[coh_state_set][w];
      coh_owing_row[w] = owe_mem[coh_state_set][w];
    end
    plru_bits = plru_mem[plru_set];
  end

  // a touch points every node on the way's path away from it
  function automatic logic [PlruW-1:0] plru_touch(logic [PlruW-1:0] bits, int unsigned way);
    int unsigned node;
    bit          upper;
    node = 0;
    for (int level = 0; level < Levels; level++) begin
      upper      = (way >> (Levels - 1 - level)) & 1;
      bits[node] = !upper;
      node       = 2 * node + 1 + upper;
    end
    return bits;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (sh_rd && row_wr) fail("shadow read and row write in one cycle");
      if (row_wr) begin
        for (int w = 0; w < NumWays; w++) tag_mem[row_wr_set][w] <= row_wr_row[w];
      end
      if (state_wr) begin
        st_mem[state_wr_set][state_wr_way]  <= state_wr_state;
        owe_mem[state_wr_set][state_wr_way] <= state_wr_owing;
      end
      if (plru_fill) plru_mem[plru_fill_set] <= plru_touch(plru_mem[plru_fill_set], plru_fill_way);
    end
  end

  // ------------------------------------------------------------------------
  // DATA ARRAY MODEL
  logic [LineBits-1:0] data_mem[NumSets*(1<<WayW)];

  logic bank_dice;

  always @(negedge clk) bank_dice <= pct() < bank_gnt_pct;
  assign bank_gnt = bank_req & !bank_hold & !bank_store & bank_dice;

  always @(posedge clk) begin
    if (bank_gnt) begin
      if (bank_write) data_mem[bank_row] <= bank_wdata;
      else bank_rdata <= data_mem[bank_row];
    end
  end

  typedef logic [LineW-1:0] line_t;

  // ------------------------------------------------------------------------
  // REFERENCE MODEL
  // Where each line is and in which state, kept from the stimulus and the
  // snoop table below, never from the design.
  typedef enum {
    LocNone,
    LocCache,  // in a way or the fill buffer
    LocVict    // in the victim buffer, WriteBack sent
  } loc_e;

  loc_e                     ref_loc  [line_t];
  gl_moesi_e                ref_state[line_t];
  logic      [LineBits-1:0] ref_data [line_t];
  bit                       ref_stale[line_t];

  function automatic gl_moesi_e tb_snoop_state(gl_moesi_e state, gl_snp_op_e op);
    case (op)
      SnpShared:
      case (state)
        MoesiM, MoesiO: return MoesiO;
        MoesiE, MoesiS: return MoesiS;
        default: return MoesiI;
      endcase
      default: return MoesiI;
    endcase
  endfunction

  function automatic bit tb_snoop_data(gl_moesi_e state, gl_snp_op_e op);
    if (op == SnpInvalid) return 0;
    return state == MoesiM || state == MoesiO;
  endfunction

  // A replaced line's notice and its Evict or WriteBack leave on separate
  // channels, so either may be seen first.
  function automatic void expect_replace_notice(line_t line);
    if (early_notice.exists(line)) begin
      if (--early_notice[line] == 0) early_notice.delete(line);
    end else begin
      exp_notice[line] = exp_notice.exists(line) ? exp_notice[line] + 1 : 1;
    end
  endfunction

  function automatic gl_moesi_e line_state(logic [LineW-1:0] line);
    if (!ref_loc.exists(line) || ref_loc[line] != LocCache) return MoesiI;
    return ref_state[line];
  endfunction

  // ------------------------------------------------------------------------
  // EXPECTED MESSAGES
  typedef struct {
    gl_moesi_e           state;
    bit                  data;
    logic [LineBits-1:0] line_data;
    logic [LineW-1:0]    line;
  } exp_rsp_t;

  exp_rsp_t                    exp_rsp        [int unsigned];  // by snoop id
  logic         [LineBits-1:0] exp_snp_data   [int unsigned];
  line_t                       exp_snp_line   [int unsigned];  // line of each SnpData due
  int unsigned                 exp_notice     [line_t];
  int unsigned                 early_notice   [line_t];  // seen ahead of its Evict or WriteBack
  int unsigned                 all_lines_seen;
  int unsigned                 snoops_sent;
  int unsigned                 rsp_seen;
  int unsigned                 snp_data_seen;
  int unsigned                 wb_data_seen;

  // ------------------------------------------------------------------------
  // SNOOP DRIVER
  gl_snp_flit_t                snp_queue      [     $];
  int unsigned                 next_snp_id;

  task automatic snoop(logic [LineW-1:0] line, gl_snp_op_e op);
    gl_snp_flit_t flit;
    exp_rsp_t     exp;
    gl_moesi_e    state;
    int unsigned  id;
    id          = next_snp_id;
    next_snp_id = (next_snp_id + 1) % (1 << SnpIdW);
    flit.op     = op;
    flit.snp_id = SnpIdW'(id);
    flit.line   = line;
    if (exp_rsp.exists(id) || exp_snp_data.exists(id))
      fail($sformatf("snoop id %0d still open", id));

    // the expected answer from the line's place and state
    state = line_state(line);
    exp.line = line;
    if (ref_loc.exists(line) && ref_loc[line] == LocVict && !ref_stale[line]) begin
      exp.state = MoesiI;
      exp.data = op != SnpInvalid;
      exp.line_data = ref_data[line];
      ref_stale[line] = 1;
    end else begin
      exp.state = tb_snoop_state(state, op);
      exp.data = tb_snoop_data(state, op);
      exp.line_data = ref_data.exists(line) ? ref_data[line] : '0;
      if (state != MoesiI) begin
        if (exp.state == MoesiI) begin
          ref_loc[line] = LocNone;
          exp_notice[line] = exp_notice.exists(line) ? exp_notice[line] + 1 : 1;
        end
        ref_state[line] = exp.state;
      end
    end
    exp_rsp[id] = exp;
    if (exp.data) begin
      exp_snp_data[id] = exp.line_data;
      exp_snp_line[id] = line;
    end
    exp_touch[line] = exp_touch.exists(line) ? exp_touch[line] + 1 : 1;
    snp_queue.push_back(flit);
    snoops_sent++;
  endtask

  // A snoop that a home keeping H6 never sends: on a line that still owes
  // data, or with the id of a snoop whose data is still owed. The pipe drops
  // it, so nothing is expected for it and the reference does not change.
  task automatic bad_snoop(logic [LineW-1:0] line, gl_snp_op_e op, int unsigned id);
    gl_snp_flit_t flit;
    flit.op     = op;
    flit.snp_id = SnpIdW'(id);
    flit.line   = line;
    snp_queue.push_back(flit);
  endtask

  assign snp_valid = rst_n && snp_queue.size() != 0;
  assign snp = snp_queue.size() != 0 ? snp_queue[0] : '0;

  always @(posedge clk) begin
    if (rst_n && snp_valid && !snp_stop) void'(snp_queue.pop_front());
  end

  // ------------------------------------------------------------------------
  // FILL BUFFER AND MSHR MODEL
  gl_install_t inst_queue[$];
  bit inst_hold;
  int unsigned fills_done;
  int unsigned upgrades_done;
  bit converted[NumMshr];
  gl_perm_tgt_t upg_perm[NumMshr];  // target granted by the upgrade's install
  longint unsigned inst_taken_cycle[logic [LineW-1:0]];  // install channel transfer
  longint unsigned fb_snoop_cycle[logic [LineW-1:0]];  // a snoop changed the fill buffer line

  function automatic int free_fb();
    for (int e = 0; e < NumFb; e++) begin
      if (!fb_valid[e]) begin
        bit queued = 0;
        foreach (inst_queue[i]) begin
          if (inst_queue[i].kind == InstFill && inst_queue[i].index == MshrW'(e)) queued = 1;
        end
        if (!queued) return e;
      end
    end
    return -1;
  endfunction

  // a line's last beat arrives: it waits in the fill buffer and is offered
  task automatic fill(logic [LineW-1:0] line, gl_moesi_e grant, gl_perm_tgt_t perm = '0);
    int          e;
    gl_install_t item;
    e = free_fb();
    while (e < 0) begin
      @(posedge clk);
      e = free_fb();
    end
    if (ref_loc.exists(line) && ref_loc[line] != LocNone)
      fail($sformatf("fill of held line %h", line));
    fb_valid[e] = 1'b1;
    fb_line[e] = line;
    fb_state[e] = grant;
    fb_data[e] = rand_line_data();
    fb_utag[e] = UtagW'($urandom);
    fb_perm[e] = perm;
    ref_loc[line] = LocCache;
    ref_state[line] = grant;
    ref_data[line] = fb_data[e];
    item.kind = InstFill;
    item.index = MshrW'(e);
    item.line = line;
    item.grant = grant;
    item.perm = perm;
    inst_queue.push_back(item);
  endtask

  task automatic open_upgrade(int unsigned index, logic [LineW-1:0] line);
    mshr_valid[index]   = 1'b1;
    mshr_line[index]    = line;
    mshr_upgrade[index] = 1'b1;
    converted[index]    = 0;
  endtask

  task automatic comp(int unsigned index, gl_perm_tgt_t perm = '0);
    gl_install_t item;
    item.kind = InstUpgrade;
    item.index = MshrW'(index);
    item.line = mshr_line[index];
    item.grant = MoesiM;
    item.perm = perm;
    upg_perm[index] = perm;
    ref_state[mshr_line[index]] = MoesiM;
    inst_queue.push_back(item);
  endtask

  assign inst_valid = rst_n && !inst_hold && inst_queue.size() != 0;
  assign inst = inst_queue.size() != 0 ? inst_queue[0] : '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (inst_valid && !inst_stop) begin
        inst_taken_cycle[inst.line] = cyc;
        void'(inst_queue.pop_front());
      end
      if (fb_snoop) fb_snoop_cycle[fb_line[fb_snoop_index[$clog2(NumFb)-1:0]]] = cyc;
      if (fb_snoop) fb_state[fb_snoop_index] <= fb_snoop_state;
      if (inst_done) inst_done_check();
      if (inst_done) begin
        if (inst_done_kind == InstFill) begin
          if (!fb_valid[inst_done_index]) fail("inst_done for a free fill buffer line");
          fb_perm[inst_done_index]  <= '0;
          fb_valid[inst_done_index] <= 1'b0;
          // a freed line's data is gone, so a late read of it shows
          fb_data[inst_done_index]  <= rand_line_data();
          fills_done++;
        end else begin
          if (!mshr_valid[inst_done_index] || !mshr_upgrade[inst_done_index]) begin
            fail("inst_done for an upgrade that is not open");
          end
          mshr_valid[inst_done_index] <= 1'b0;
          upgrades_done++;
        end
      end
      if (upg_convert) begin
        if (!mshr_upgrade[upg_convert_index]) fail("conversion of an MSHR without an Upgrade");
        mshr_upgrade[upg_convert_index] <= 1'b0;
        converted[upg_convert_index] = 1;
      end
    end
  end

  // ------------------------------------------------------------------------
  // FABRIC AND CORE SINKS
  typedef struct {
    logic [LineW-1:0] line;
    int unsigned      txn;
    bit               clean;  // WriteClean
  } wb_item_t;

  gl_rsp_in_flit_t wb_queue[$];
  wb_item_t wb_waiting[$];  // WriteBacks the home has not answered
  bit home_hold;  // the home holds its WriteBack answers
  int unsigned proto_due;  // stray flits whose protocol error is due
  logic [LineBits-1:0] dat_first[int unsigned];
  logic [LineBits-1:0] exp_wb_data[int unsigned][$];  // by txn, oldest WbGo first
  bit clean_open[line_t];  // WriteClean sent, entry not yet free
  int unsigned wb_go_open[line_t];  // WbGo sent, WbData not yet seen
  line_t wb_go_line[int unsigned][$];  // by txn, oldest WbGo first
  line_t wb_queue_line[$];  // line of each answer in wb_queue
  line_t clean_go_line[int unsigned];  // WriteClean answered with WbGo, by txn
  int unsigned exp_touch[line_t];  // snoops and lines leaving a way
  int unsigned touch_seen[line_t];

  always @(negedge clk) begin
    rsp_stop <= !rst_n || pct() < rsp_stop_pct;
    req_stop <= !rst_n || pct() < req_stop_pct;
    dat_stop <= !rst_n || dat_hold || pct() < dat_stop_pct;
    evn_stop <= !rst_n || pct() < evn_stop_pct;
  end

  assign wb_valid = rst_n && wb_queue.size() != 0;
  assign wb = wb_queue.size() != 0 ? wb_queue[0] : '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (wb_valid && !wb_stop) begin
        void'(wb_queue.pop_front());
        void'(wb_queue_line.pop_front());
      end
      if (touch_valid)
        touch_seen[touch_line] = touch_seen.exists(touch_line) ? touch_seen[touch_line] + 1 : 1;

      // SnpResp against the snoop table
      if (rsp_valid && !rsp_stop) begin
        automatic int unsigned id = rsp.id;
        rsp_seen++;
        if (rsp.op != RspSnpResp) fail("RSP out carries a CompAck");
        else if (race_open.exists(id)) begin
          rsp_cycle[id]  = cyc;
          race_state[id] = rsp.state;
          race_flag[id]  = rsp.data;
          race_open.delete(id);
        end else if (!exp_rsp.exists(id)) fail($sformatf("SnpResp for snoop %0d not expected", id));
        else begin
          if (rsp.state != exp_rsp[id].state || rsp.data != exp_rsp[id].data) begin
            fail($sformatf(
                 "snoop %0d line %h: SnpResp %s data %0d, expected %s data %0d",
                 id,
                 exp_rsp[id].line,
                 rsp.state.name(),
                 rsp.data,
                 exp_rsp[id].state.name(),
                 exp_rsp[id].data
                 ));
          end
          exp_rsp.delete(id);
        end
      end

      // Evict and WriteBack against the reference
      if (req_valid && !req_stop) begin
        automatic logic [LineW-1:0] line = req.line;
        if (!ref_loc.exists(line) || ref_loc[line] != LocCache) begin
          fail($sformatf("%s of line %h that is not held", req.op.name(), line));
        end else if (req.op == ReqEvict) begin
          if (!(ref_state[line] inside {MoesiS, MoesiE}))
            fail($sformatf("Evict of %h in %s", line, ref_state[line].name()));
          ref_loc[line] = LocNone;
          expect_replace_notice(line);
          exp_touch[line] = exp_touch.exists(line) ? exp_touch[line] + 1 : 1;
        end else if (req.op == ReqWriteClean) begin
          automatic wb_item_t item;
          if (!(ref_state[line] inside {MoesiM, MoesiO}))
            fail($sformatf("WriteClean of %h in %s", line, ref_state[line].name()));
          if (clean_open.exists(line)) fail($sformatf("second WriteClean of %h", line));
          clean_open[line] = 1;
          item.line = line;
          item.txn = req.txn;
          item.clean = 1;
          wb_waiting.push_back(item);
        end else if (req.op == ReqWriteBack) begin
          automatic wb_item_t item;
          if (!(ref_state[line] inside {MoesiM, MoesiO}))
            fail($sformatf("WriteBack of %h in %s", line, ref_state[line].name()));
          ref_loc[line] = LocVict;
          ref_stale[line] = 0;
          item.line = line;
          item.txn = req.txn;
          item.clean = 0;
          wb_waiting.push_back(item);
          expect_replace_notice(line);
          exp_touch[line] = exp_touch.exists(line) ? exp_touch[line] + 1 : 1;
        end else begin
          fail($sformatf("unexpected REQ %s", req.op.name()));
        end
      end

      // DAT out, two beats a line
      if (dat_valid && !dat_stop) begin
        automatic int unsigned key = {dat.op == DatSnpData, dat.id};
        if (dat.beat == 1'b0) begin
          if (dat_first.exists(key)) fail("first beat twice");
          dat_first[key] = {256'b0, dat.data};
        end else if (!dat_first.exists(key)) begin
          fail("second beat without a first");
        end else begin
          automatic logic [LineBits-1:0] line_data = {dat.data, dat_first[key][BeatW-1:0]};
          dat_first.delete(key);
          if (dat.op == DatSnpData) begin
            snp_data_seen++;
            if (race_ids.exists(dat.id)) race_data[dat.id] = line_data;
            else if (!exp_snp_data.exists(dat.id))
              fail($sformatf("SnpData for snoop %0d not due", dat.id));
            else if (exp_snp_data[dat.id] != line_data)
              fail($sformatf("SnpData %0d is stale", dat.id));
            exp_snp_data.delete(dat.id);
            exp_snp_line.delete(dat.id);
          end else begin
            wb_data_seen++;
            if (!exp_wb_data.exists(dat.id)) fail($sformatf("WbData %0d without WbGo", dat.id));
            else if (exp_wb_data[dat.id][0] != line_data)
              fail($sformatf("WbData %0d is stale", dat.id));
            if (exp_wb_data.exists(dat.id)) begin
              void'(exp_wb_data[dat.id].pop_front());
              if (exp_wb_data[dat.id].size() == 0) exp_wb_data.delete(dat.id);
            end
            if (wb_go_line.exists(dat.id)) begin
              automatic line_t gone = wb_go_line[dat.id].pop_front();
              if (wb_go_line[dat.id].size() == 0) wb_go_line.delete(dat.id);
              if (--wb_go_open[gone] == 0) wb_go_open.delete(gone);
            end
            if (clean_go_line.exists(dat.id)) begin
              clean_open.delete(clean_go_line[dat.id]);
              clean_go_line.delete(dat.id);
            end
          end
        end
      end

      // The home answers WriteBacks in order. A victim buffer line hands its
      // data to DAT out and may take a new WriteBack before the last beat has
      // left, so WbData is matched to the oldest WbGo of its txn.
      if (!home_hold && wb_waiting.size() != 0) begin
        automatic gl_rsp_in_flit_t answer;
        automatic wb_item_t item = wb_waiting.pop_front();
        answer.txn = TxnW'(item.txn);
        if (item.clean) begin
          // A WriteClean whose line a snoop took is stale. Otherwise the line
          // turns clean at WbGo and its data leaves.
          if (line_state(item.line) == MoesiI) begin
            answer.op = RspWbStale;
            clean_open.delete(item.line);
          end else begin
            answer.op = RspWbGo;
            exp_wb_data[item.txn].push_back(ref_data[item.line]);
            clean_go_line[item.txn] = item.line;
            ref_state[item.line] = ref_state[item.line] == MoesiM ? MoesiE : MoesiS;
          end
        end else begin
          if (ref_stale[item.line]) begin
            answer.op = RspWbStale;
          end else begin
            answer.op = RspWbGo;
            exp_wb_data[item.txn].push_back(ref_data[item.line]);
            wb_go_line[item.txn].push_back(item.line);
            wb_go_open[item.line] = wb_go_open.exists(item.line) ? wb_go_open[item.line] + 1 : 1;
          end
          ref_loc[item.line] = LocNone;
        end
        wb_queue.push_back(answer);
        wb_queue_line.push_back(item.line);
      end

      if (verbose) begin
        if (rsp_valid && !rsp_stop) $display("%0d rsp id %0d %s", cyc, rsp.id, rsp.state.name());
        if (req_valid && !req_stop) $display("%0d req %s %h", cyc, req.op.name(), req.line);
        if (evn_valid && !evn_stop) $display("%0d notice %h all %0d", cyc, evn.line, evn.all_lines);
        if (inst_valid && !inst_stop) $display("%0d inst %s %h", cyc, inst.kind.name(), inst.line);
        if (snp_valid && !snp_stop)
          $display("%0d snoop %0d %s %h", cyc, snp.snp_id, snp.op.name(), snp.line);
        if (inst_done) $display("%0d inst_done %0d", cyc, inst_done_index);
      end

      // eviction notices
      if (evn_valid && !evn_stop) begin
        // an all_lines notice stands for the lines that left before it
        if (evn.all_lines) begin
          all_lines_seen++;
        end else if (!exp_notice.exists(evn.line)) begin
          early_notice[evn.line] = early_notice.exists(evn.line) ? early_notice[evn.line] + 1 : 1;
        end else if (--exp_notice[evn.line] == 0) begin
          exp_notice.delete(evn.line);
        end
      end

      if (err_proto) begin
        if (proto_due != 0) proto_due--;
        else fail("protocol error flagged");
      end
    end
  end

  assign notice_clear = '1;

  // ------------------------------------------------------------------------
  // STORE BUFFER MODEL
  // Ops from store buffer entries, the MSHR's answer to permission misses, and
  // the lock and bank write that follow a grant.
  gl_st_op_t st_op_queue[$];
  logic [LineW-1:0] st_open[int unsigned];  // admitted ops by entry
  gl_st_res_kind_e st_result[int unsigned];  // last result by entry
  int unsigned st_result_way[int unsigned];
  bit st_perm[int unsigned];  // permission miss of the open op
  bit st_perm_upgrade[int unsigned];
  gl_miss_res_e perm_answer;
  int unsigned st_lock_cycles;  // lock shown from the cycle after the grant, at most 4
  logic [NumStLocks-1:0] sb_lock_valid;
  logic [NumStLocks-1:0][LineW-1:0] sb_lock_line;
  logic [NumStLocks-1:0][WayW-1:0] sb_lock_way;
  longint unsigned sb_release[NumStLocks];
  bit sb_busy[NumStLocks];
  int unsigned st_grants;
  int unsigned st_waits;
  int unsigned st_retries;
  int unsigned st_writes;
  int unsigned utag_checks;

  // snoops whose answer a test checks itself, because it races a store
  bit race_ids[int unsigned];
  bit race_open[int unsigned];
  gl_moesi_e race_state[int unsigned];
  bit race_flag[int unsigned];
  logic [LineBits-1:0] race_data[int unsigned];
  bit race_lines[line_t];  // the test checks their upgrade flag

  // INSTALL GRANT MODEL
  // The store buffer loads no op while an entry waits and a slot is in use,
  // and offers the install grant a slot while one is free.
  bit st_waiting[int unsigned];  // StWait seen, neither granted nor asked again
  bit st_op_shown;
  int unsigned inst_st_grants;
  int unsigned inst_amo_grants;
  int unsigned inst_wakes;
  bit perm_woken[int unsigned];  // store entries woken without a grant
  bit amo_woken;
  bit handed_over[line_t];  // install sent the target's Upgrade
  longint unsigned grant_cycle[line_t];  // install grant of the line
  longint unsigned landed_cycle[line_t];  // its locked write
  longint unsigned inst_done_cycle[line_t];
  longint unsigned rsp_cycle[int unsigned];  // SnpResp of a race snoop

  function automatic int unsigned st_slots_used();
    int unsigned used = st_open.size();
    for (int s = 0; s < NumStLocks; s++) used += sb_busy[s];
    return used;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      st_op_shown = 1'b0;
      st_inst_room <= 1'b0;
    end else begin
      if (!st_op_shown && st_op_queue.size() != 0
          && (st_waiting.size() == 0 || st_slots_used() == 0))
        st_op_shown = 1'b1;
      st_inst_room <= st_slots_used() + st_op_shown < NumStLocks;
    end
  end

  // target of the install done in this cycle
  function automatic gl_perm_tgt_t done_perm();
    if (inst_done_kind == InstFill) return fb_perm[inst_done_index[$clog2(NumFb)-1:0]];
    return upg_perm[inst_done_index];
  endfunction

  function automatic line_t done_line();
    if (inst_done_kind == InstFill) return fb_line[inst_done_index[$clog2(NumFb)-1:0]];
    return mshr_line[inst_done_index];
  endfunction

  // A target is granted when its line is installed in E or M, handed to an
  // Upgrade in S or O, and woken otherwise or when no MSHR takes the Upgrade.
  // The grant itself is checked by the store and atomic models.
  task automatic inst_done_check();
    gl_perm_tgt_t perm = done_perm();
    line_t        line = done_line();
    gl_moesi_e    state = MoesiM;
    bit           grant;
    bit           handover;
    if (inst_done_kind == InstFill) state = fb_state[inst_done_index[$clog2(NumFb)-1:0]];
    grant = perm.valid && state inside {MoesiE, MoesiM};
    handover = perm.valid && state inside {MoesiS, MoesiO};
    inst_done_cycle[line] = cyc;
    if (inst_done_taken != (grant || handover && perm_answer != MissRetry))
      fail($sformatf(
           "install of %h in %s with target %0d: taken %0d",
           line,
           state.name(),
           perm.valid,
           inst_done_taken
           ));
    if (grant && !(perm.amo ? amo_res_valid && amo_res.install : st_res_valid && st_res.install))
      fail($sformatf("install of %h grants, but no install result came", line));
    if (handover) begin
      if (!perm_valid || !perm_handover || !perm_req.upgrade || perm_req.line != line || !perm_req.unique_req
          || perm_req.tgt.kind != (perm.amo ? TgtAmo : TgtStore)
          || (!perm.amo && perm_req.tgt.id != LdIdW'(perm.entry)))
        fail($sformatf("install of %h in %s did not send its target's Upgrade", line, state.name()
             ));
      else if (perm_answer != MissRetry) handed_over[line] = 1;
    end
    if (perm.valid && !inst_done_taken) begin
      inst_wakes++;
      if (perm.amo) amo_woken = 1;
      else perm_woken[perm.entry] = 1;
    end
  endtask

  assign st_op_valid = rst_n && st_op_shown && st_op_queue.size() != 0;
  assign st_op = st_op_queue.size() != 0 ? st_op_queue[0] : '0;
  assign perm_res = perm_answer;

  // the store buffer's locks take slots below the test's own
  always_comb begin
    dut_lock_valid = lock_valid;
    dut_lock_line  = lock_line;
    dut_lock_way   = lock_way;
    for (int s = 0; s < NumStLocks; s++) begin
      if (sb_lock_valid[s]) begin
        dut_lock_valid[s] = 1'b1;
        dut_lock_line[s]  = sb_lock_line[s];
        dut_lock_way[s]   = sb_lock_way[s];
      end
    end
    for (int s = 0; s < NumAmoLocks; s++) begin
      if (amo_lock_valid[s]) begin
        dut_lock_valid[NumStLocks+s] = 1'b1;
        dut_lock_line[NumStLocks+s]  = amo_lock_line[s];
        dut_lock_way[NumStLocks+s]   = amo_lock_way[s];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sb_lock_valid <= '0;
      foreach (sb_busy[s]) sb_busy[s] = 0;
    end else begin
      // a granted write lands, then its lock drops
      for (int s = 0; s < NumStLocks; s++) begin
        if (sb_busy[s] && cyc >= sb_release[s]) begin
          automatic logic [LineW-1:0] line = sb_lock_line[s];
          automatic int unsigned set = line[SetW-1:0];
          automatic int unsigned word = $urandom % NumBanks;
          automatic logic [WordW-1:0] value = {$urandom, $urandom};
          if (st_mem[set][sb_lock_way[s]] != MoesiM || tag_mem[set][sb_lock_way[s]] != line[LineW-1:SetW]) begin
            fail($sformatf(
                 "locked write of line %h lands in way %0d holding %h in %s",
                 line,
                 sb_lock_way[s],
                 tag_mem[set][sb_lock_way[s]],
                 st_mem[set][sb_lock_way[s]].name()
                 ));
          end
          data_mem[{SetW'(set), sb_lock_way[s]}][word*WordW+:WordW] = value;
          if (ref_data.exists(line)) ref_data[line][word*WordW+:WordW] = value;
          landed_cycle[line] = cyc;
          sb_lock_valid[s] <= 1'b0;
          sb_busy[s] = 0;
          st_writes++;
        end
      end

      // admission
      if (st_op_valid && !st_op_stop) begin
        automatic int unsigned entry = st_op.entry;
        if (snp_wait)
          fail($sformatf("store op for line %h admitted while a snoop waits", st_op.line));
        if (st_open.exists(entry)) fail($sformatf("second op of entry %0d admitted", entry));
        st_open[entry] = st_op.line;
        st_waiting.delete(entry);
        perm_woken.delete(entry);
        st_op_shown = 1'b0;
        void'(st_op_queue.pop_front());
        if (verbose) $display("%0d store op entry %0d line %h", cyc, entry, st_op.line);
      end

      // permission miss, before the result it decides; an install's Upgrade
      // for its target is checked with the install
      if (perm_valid && !inst_done) begin
        automatic int unsigned             entry = perm_req.tgt.id;
        automatic logic        [LineW-1:0] line = perm_req.line;
        automatic bit                      held = line_state(line) inside {MoesiS, MoesiO};
        if (perm_handover) fail("a store or atomic op's permission miss is marked as a hand-over");
        if (verbose)
          $display(
              "%0d permission miss entry %0d line %h upgrade %0d",
              cyc,
              entry,
              line,
              perm_req.upgrade
          );
        // the atomic unit model checks the op behind its own misses
        if (!(perm_req.tgt.kind inside {TgtStore, TgtAmo})) begin
          fail("permission miss whose target is neither a store nor the atomic unit");
        end else if (perm_req.tgt.kind == TgtStore && (!st_open.exists(
                entry
            ) || st_open[entry] != line)) begin
          fail($sformatf("permission miss for line %h, entry %0d has no op on it", line, entry));
        end
        if (!perm_req.unique_req)
          fail($sformatf("permission miss for %h without unique_req", line));
        if (perm_req.upgrade != held && !race_lines.exists(line)) begin
          fail($sformatf(
               "permission miss for %h in %s with upgrade %0d",
               line,
               line_state(
                   line
               ).name(),
               perm_req.upgrade
               ));
        end
        if (perm_req.utag != utag_hash(line[21:6])) begin
          fail($sformatf(
               "permission miss for %h with micro-tag %h, expected %h",
               line,
               perm_req.utag,
               utag_hash(
                   line[21:6]
               )
               ));
        end
        if (perm_req.tgt.kind == TgtStore) begin
          st_perm[entry] = 1;
          st_perm_upgrade[entry] = perm_req.upgrade;
        end
      end

      // install grant of a waiting entry
      if (st_res_valid && st_res.install) begin
        automatic int unsigned entry = st_res.entry;
        automatic gl_perm_tgt_t perm = done_perm();
        automatic line_t line = done_line();
        automatic int free_slot = -1;
        if (verbose) $display("%0d install grant entry %0d way %0d", cyc, entry, st_res.way);
        if (!inst_done || !inst_done_taken || !perm.valid || perm.amo || perm.entry != st_res.entry)
          fail($sformatf("install StGrant for entry %0d outside the install of its line", entry));
        else if (st_res.kind != StGrant) fail($sformatf("install result %s", st_res.kind.name()));
        else if (!st_waiting.exists(entry))
          fail($sformatf("install grant for entry %0d, which does not wait", entry));
        else if (!state_wr || state_wr_state != MoesiM || state_wr_way != st_res.way
                 || tag_mem[line[SetW-1:0]][st_res.way] != line[LineW-1:SetW])
          fail($sformatf("install grant of %h in way %0d without M written there", line, st_res.way
               ));
        else begin
          st_waiting.delete(entry);
          st_result[entry] = StGrant;
          st_result_way[entry] = st_res.way;
          inst_st_grants++;
          grant_cycle[line] = cyc;
          for (int s = NumStLocks - 1; s >= 0; s--) if (!sb_busy[s]) free_slot = s;
          if (free_slot < 0) fail("install StGrant with both store lock slots in use");
          else begin
            sb_lock_valid[free_slot] <= 1'b1;
            sb_lock_line[free_slot]  <= line;
            sb_lock_way[free_slot]   <= st_res.way;
            sb_release[free_slot] = cyc + st_lock_cycles;
            sb_busy[free_slot] = 1;
          end
          ref_state[line] = MoesiM;
        end
      end

      // result
      if (st_res_valid && !st_res.install) begin
        automatic int unsigned entry = st_res.entry;
        if (verbose)
          $display(
              "%0d store result %s entry %0d way %0d", cyc, st_res.kind.name(), entry, st_res.way
          );
        if (!st_open.exists(entry)) begin
          fail($sformatf("store result for entry %0d with no op admitted", entry));
        end else begin
          automatic logic [LineW-1:0] line = st_open[entry];
          st_open.delete(entry);
          st_result[entry] = st_res.kind;
          st_result_way[entry] = st_res.way;
          if (st_perm.exists(entry)) begin
            automatic gl_st_res_kind_e want = perm_answer == MissRetry ? StRetry : StWait;
            if (st_res.kind != want) begin
              fail($sformatf(
                   "entry %0d: %s after the MSHR answered %s",
                   entry,
                   st_res.kind.name(),
                   perm_answer.name()
                   ));
            end
            st_perm.delete(entry);
          end else if (st_res.kind == StWait) begin
            fail($sformatf("entry %0d: StWait with no permission miss", entry));
          end
          case (st_res.kind)
            StGrant: begin
              automatic int free_slot = -1;
              st_grants++;
              if (!(line_state(line) inside {MoesiE, MoesiM})) begin
                fail($sformatf("StGrant for line %h in %s", line, line_state(line).name()));
              end
              if (way_of(line) != int'(st_res.way)) begin
                fail($sformatf(
                     "StGrant for line %h in way %0d, the line is in way %0d",
                     line,
                     st_res.way,
                     way_of(
                         line
                     )
                     ));
              end
              for (int s = NumStLocks - 1; s >= 0; s--) if (!sb_busy[s]) free_slot = s;
              if (free_slot < 0) fail("StGrant with both store lock slots in use");
              else begin
                sb_lock_valid[free_slot] <= 1'b1;
                sb_lock_line[free_slot]  <= line;
                sb_lock_way[free_slot]   <= st_res.way;
                sb_release[free_slot] = cyc + st_lock_cycles;
                sb_busy[free_slot] = 1;
              end
              if (ref_loc.exists(line) && ref_loc[line] == LocCache) ref_state[line] = MoesiM;
            end
            StWait: begin
              st_waits++;
              st_waiting[entry] = 1;
            end
            default: st_retries++;
          endcase
        end
      end

      // the second pass writes the fill buffer line's micro-tag
      if (utag_wr) begin
        automatic int found = -1;
        for (int e = 0; e < NumFb; e++) begin
          if (fb_valid[e] && fb_line[e][SetW-1:0] == utag_wr_set
              && fb_line[e][LineW-1:SetW] == tag_mem[utag_wr_set][utag_wr_way])
            found = e;
        end
        if (found < 0) begin
          fail($sformatf(
               "micro-tag write to set %0d way %0d with no fill buffer line there",
               utag_wr_set,
               utag_wr_way
               ));
        end else if (utag_wr_hash != fb_utag[found]) begin
          fail($sformatf(
               "micro-tag %h written for line %h, its fill buffer line carries %h",
               utag_wr_hash,
               fb_line[found],
               fb_utag[found]
               ));
        end
        utag_checks++;
      end
    end
  end

  `include "gl_coh_tb_amo.svh"

  // ------------------------------------------------------------------------
  // CHECKS
  // wait until nothing is in flight
  task automatic settle(int unsigned limit = 5000);
    int unsigned quiet = 0;
    int unsigned waited = 0;
    while (quiet < 20 && waited < limit) begin
      @(posedge clk);
      waited++;
      if (snp_queue.size() != 0 || inst_queue.size() != 0 || wb_queue.size() != 0
          || wb_waiting.size() != 0 || exp_rsp.size() != 0 || rsp_valid || req_valid
          || dat_valid || evn_valid || bank_req || inst_done || (|fb_valid)
          || exp_snp_data.size() != 0 || exp_wb_data.size() != 0 || vb_busy
          || st_op_queue.size() != 0 || st_open.size() != 0 || (|sb_lock_valid)
          || race_open.size() != 0 || amo_queue.size() != 0 || amo_open || (|amo_lock_valid)
          || amo_wb_open || clean_open.size() != 0) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    if (waited >= limit) begin
      fail($sformatf(
           "not settled: %0d snoops, %0d installs, %0d answers, %0d SnpData, %0d WbData open",
           snp_queue.size(),
           inst_queue.size(),
           exp_rsp.size(),
           exp_snp_data.size(),
           exp_wb_data.size()
           ));
    end
  endtask

  // every held line in exactly one way, in its state and with its data
  task automatic check_array();
    foreach (ref_loc[line]) begin
      automatic int unsigned set = line[SetW-1:0];
      automatic int          found = 0;
      for (int w = 0; w < NumWays; w++) begin
        if (st_mem[set][w] != MoesiI && tag_mem[set][w] == line[LineW-1:SetW]) begin
          found++;
          if (ref_loc[line] != LocCache) fail($sformatf("line %h still in way %0d", line, w));
          else if (st_mem[set][w] != ref_state[line]) begin
            fail($sformatf(
                 "line %h in %s, expected %s", line, st_mem[set][w].name(), ref_state[line].name()
                 ));
          end
          if (data_mem[{SetW'(set), WayW'(w)}] != ref_data[line]) begin
            fail($sformatf("line %h data wrong in way %0d", line, w));
          end
        end
      end
      if (ref_loc[line] == LocCache && ref_state[line] != MoesiI && found != 1) begin
        fail($sformatf("line %h found in %0d ways", line, found));
      end
    end
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        if (st_mem[s][w] != MoesiI) begin
          automatic logic [LineW-1:0] line = {tag_mem[s][w], SetW'(s)};
          if (!ref_loc.exists(line) || ref_loc[line] != LocCache) begin
            fail($sformatf("way %0d of set %0d holds line %h that left", w, s, line));
          end
        end
        if (owe_mem[s][w]) fail($sformatf("way %0d of set %0d still owes data", w, s));
      end
    end
    if (exp_notice.size() != 0 && all_lines_seen == 0) begin
      fail($sformatf("%0d lines left without a notice", exp_notice.size()));
    end
    foreach (early_notice[line]) fail($sformatf("notice for line %h that did not leave", line));
  endtask

  // every snoop and every line leaving a way touched its line once
  task automatic check_touch();
    foreach (exp_touch[line]) begin
      if (!touch_seen.exists(line) || touch_seen[line] != exp_touch[line]) begin
        fail($sformatf(
             "line %h: %0d touches, expected %0d",
             line,
             touch_seen.exists(
                 line
             ) ? touch_seen[line] : 0,
             exp_touch[line]
             ));
      end
    end
    foreach (touch_seen[line]) begin
      if (!exp_touch.exists(line)) fail($sformatf("touch of line %h with no snoop or leave", line));
    end
  endtask

  // ------------------------------------------------------------------------
  // TESTS
  `include "gl_coh_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "snoop_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    errors = 0;
    cyc = 0;
    rsp_stop_pct = 0;
    req_stop_pct = 0;
    dat_stop_pct = 0;
    evn_stop_pct = 0;
    bank_gnt_pct = 100;
    dat_hold = 0;
    bank_hold = 0;
    bank_store = 0;
    inst_hold = 0;
    home_hold = 0;
    proto_due = 0;
    fb_valid = '0;
    fb_line = '0;
    fb_state = {NumFb{MoesiI}};
    fb_data = '0;
    mshr_valid = '0;
    mshr_line = '0;
    mshr_upgrade = '0;
    lock_valid = '0;
    lock_line = '0;
    lock_way = '0;
    fb_utag = '0;
    perm_answer = MissAlloc;
    st_lock_cycles = 4;
    amo_lock_cycles = 3;
    lr_hold_cycles = 0;
    amo_wb_open = 0;
    amo_wb_wait = 0;
    amo_last_set = -1;
    // tags and data come out of reset unknown; states are reset
    for (int s = 0; s < NumSets; s++) begin
      plru_mem[s] = '0;
      for (int w = 0; w < NumWays; w++) begin
        tag_mem[s][w] = TagW'($urandom);
        st_mem[s][w]  = MoesiI;
        owe_mem[s][w] = 1'b0;
      end
    end
    foreach (data_mem[i]) data_mem[i] = rand_line_data();

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    run_test(test_name);
    settle();
    check_array();
    check_touch();
    if (exp_rsp.size() != 0) fail($sformatf("%0d snoops never answered", exp_rsp.size()));

    $display(
        "%s seed %0d: %0d snoops, %0d SnpResp, %0d SnpData, %0d WbData, %0d fills, %0d upgrades",
        test_name, seed, snoops_sent, rsp_seen, snp_data_seen, wb_data_seen, fills_done,
        upgrades_done);
    $display("%s seed %0d: %0d StGrant, %0d StWait, %0d StRetry, %0d locked writes, %0d micro-tags",
             test_name, seed, st_grants, st_waits, st_retries, st_writes, utag_checks);
    $display(
        "%s seed %0d: atomic results %0d Grant, %0d Wait, %0d Retry, %0d Done, %0d Wb, %0d Fail",
        test_name, seed, amo_count[AmoResGrant], amo_count[AmoResWait], amo_count[AmoResRetry],
        amo_count[AmoResDone], amo_count[AmoResWb], amo_count[AmoResFail]);
    if (errors == 0) $display("TEST PASSED %s seed %0d", test_name, seed);
    else $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
