// Coherence controller: the state pipe for snoops, installs, evictions, stores and atomics.
module gl_coh
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned PlruW = NumWays - 1,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // SNOOPS AND FABRIC MESSAGES
  input logic snp_valid_i,
  input gl_snp_flit_t snp_i,
  output logic snp_stop_o,
  output logic rsp_valid_o,
  output gl_rsp_out_flit_t rsp_o,
  input logic rsp_stop_i,
  output logic req_valid_o,
  output gl_req_flit_t req_o,
  // A push is reserved against the queue count at T0, so stop is only checked
  // by an assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic req_stop_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [CohReqCountW-1:0] req_count_i,  // fabric port's Evict and writeback queue
  input logic wb_valid_i,
  input gl_rsp_in_flit_t wb_i,
  output logic wb_stop_o,
  output logic dat_valid_o,
  output gl_dat_out_flit_t dat_o,
  input logic dat_stop_i,

  // INSTALLS FROM THE MSHRS
  input  logic                      inst_valid_i,
  input  gl_install_t               inst_i,
  output logic                      inst_stop_o,
  output logic                      inst_done_o,
  output gl_inst_kind_e             inst_done_kind_o,
  output logic          [MshrW-1:0] inst_done_index_o,
  output logic                      inst_done_taken_o,  // its store or atomic needs no wake
  input  gl_perm_tgt_t  [NumFb-1:0] fb_perm_i,

  // STORE PERMISSION
  input  logic         st_op_valid_i,
  input  gl_st_op_t    st_op_i,
  output logic         st_op_stop_o,
  output logic         st_res_valid_o,
  output gl_st_res_t   st_res_o,
  input  logic         st_inst_room_i,   // a store lock slot is free for an install grant
  output logic         perm_valid_o,
  output gl_miss_req_t perm_req_o,
  output logic         perm_handover_o,  // the Upgrade of an install for its target
  input  gl_miss_res_e perm_res_i,

  // ATOMIC UNIT
  input  logic                    amo_op_valid_i,
  input  gl_amo_op_t              amo_op_i,
  output logic                    amo_op_stop_o,
  output logic                    amo_res_valid_o,
  output gl_amo_res_t             amo_res_o,
  output logic                    amo_wb_done_o,    // writeback of the latest AmoResWb has ended
  output logic                    touch_valid_o,    // snoop on the line, or the line left a way
  output logic        [LineW-1:0] touch_line_o,

  // FILL BUFFER VIEW
  input  logic      [NumFb-1:0]               fb_valid_i,
  input  logic      [NumFb-1:0][   LineW-1:0] fb_line_i,
  input  gl_moesi_e [NumFb-1:0]               fb_state_i,
  input  logic      [NumFb-1:0][LineBits-1:0] fb_data_i,
  input  logic      [NumFb-1:0][   UtagW-1:0] fb_utag_i,
  output logic                                fb_snoop_o,
  output logic      [MshrW-1:0]               fb_snoop_index_o,
  output gl_moesi_e                           fb_snoop_state_o,

  // MSHR VIEW
  input  logic [NumMshr-1:0]            mshr_valid_i,
  input  logic [NumMshr-1:0][LineW-1:0] mshr_line_i,
  input  logic [NumMshr-1:0]            mshr_upgrade_i,
  output logic                          upg_convert_o,
  output logic [  MshrW-1:0]            upg_convert_index_o,

  // VICTIM BUFFER VIEW
  output logic [NumVb-1:0]            vb_valid_o,
  output logic [NumVb-1:0][LineW-1:0] vb_line_o,
  output logic                        vb_busy_o,

  // TAG ARRAY
  output logic                              sh_rd_o,
  output logic      [   SetW-1:0]           sh_rd_set_o,
  input  logic      [NumWays-1:0][TagW-1:0] sh_rd_row_i,
  output logic                              row_wr_o,
  output logic      [   SetW-1:0]           row_wr_set_o,
  output logic      [NumWays-1:0][TagW-1:0] row_wr_row_o,
  output logic                              state_wr_o,
  output logic      [   SetW-1:0]           state_wr_set_o,
  output logic      [   WayW-1:0]           state_wr_way_o,
  output gl_moesi_e                         state_wr_state_o,
  output logic                              state_wr_owing_o,
  output logic                              utag_wr_o,
  output logic      [   SetW-1:0]           utag_wr_set_o,
  output logic      [   WayW-1:0]           utag_wr_way_o,
  output logic      [  UtagW-1:0]           utag_wr_hash_o,
  output logic                              plru_fill_o,
  output logic      [   SetW-1:0]           plru_fill_set_o,
  output logic      [   WayW-1:0]           plru_fill_way_o,
  output logic      [   SetW-1:0]           plru_set_o,
  input  logic      [  PlruW-1:0]           plru_bits_i,
  output logic      [   SetW-1:0]           coh_state_set_o,
  input  gl_moesi_e [NumWays-1:0]           coh_state_row_i,
  input  logic      [NumWays-1:0]           coh_owing_row_i,

  // DATA ARRAY LINE PORT
  output logic                           bank_req_o,
  output logic                           bank_write_o,
  output logic [    RowW-1:0]            bank_row_o,
  output logic [NumBanks-1:0][WordW-1:0] bank_wdata_o,
  input  logic                           bank_gnt_i,
  input  logic [NumBanks-1:0][WordW-1:0] bank_rdata_i,

  // LINE LOCKS
  input  logic [NumLocks-1:0]            lock_valid_i,
  input  logic [NumLocks-1:0][LineW-1:0] lock_line_i,
  input  logic [NumLocks-1:0][ WayW-1:0] lock_way_i,
  output logic                           snp_wait_o,    // no new lock or hold window may open

  // EVICTION NOTICES
  output logic                   evn_valid_o,
  output gl_evn_t                evn_o,
  input  logic                   evn_stop_i,
  output logic                   notice_mark_o,
  input  logic    [NumPipes-1:0] notice_clear_i,

  output logic err_proto_o
);

  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf;
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1;
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1;
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1;

  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCntW = $clog2(RspDepth + 1);

  // OPERATIONS
  typedef struct packed {
    gl_coh_op_e        kind;
    logic [LineW-1:0]  line;
    gl_snp_op_e        snp;
    logic [SnpIdW-1:0] snp_id;
    logic [MshrW-1:0]  index;   // fill buffer line, or MSHR of an upgrade
    logic [WayW-1:0]   way;     // owing way of a read-out
    logic              in_fb;   // owed data is in the fill buffer line
    logic [VbW-1:0]    vb;      // reserved victim buffer line
    logic [SdbW-1:0]   sdb;     // reserved snoop data buffer line
    logic [StBufW-1:0] entry;   // store buffer entry
    gl_amo_op_kind_e   amo;
    logic              write;   // SC or AMO
    logic              sc;      // SC of a set reservation
    gl_perm_tgt_t      perm;    // store or atomic target of an install
  } op_t;

  // T1 decision, registered into T2
  typedef struct packed {
    logic             drop;       // fill with nothing left to install
    logic             hit;
    logic [WayW-1:0]  way;
    gl_moesi_e        old_state;
    gl_moesi_e        new_state;
    logic             data;       // SnpResp data flag
    logic             to_sdb;
    logic [SdbW-1:0]  sdb;
    logic             owe;
    logic             fb_hit;
    logic [FbW-1:0]   fb;
    logic             vb_hit;
    logic [VbW-1:0]   vb;
    logic             convert;
    logic [MshrW-1:0] mshr;
    gl_st_res_kind_e  st_res;     // store result without a permission miss
    logic             perm;       // store sends a permission miss
    logic             upgrade;    // from S or O
    gl_amo_res_kind_e amo_res;    // atomic result without a permission miss
    logic             leave;      // CBO or walk sends the line out of its way
    logic             clean;      // WriteClean, the way is pinned
    logic             to_m;       // atomic grant on E writes M
    logic             pin_hit;    // snoop on a pinned line
    logic [VbW-1:0]   pin;
    logic             grant;      // install grants its store or atomic target
  } dec_t;

  // T0 SIGNALS
  logic                                     t0_take;
  op_t                                      t0_op;
  op_t                                      t0_op_admit;
  logic             [  NumFb-1:0]           pass2_ready;
  logic                                     inst_admit_valid;
  logic                                     inst_admit_stop;
  logic                                     inst_no_room;
  logic                                     amo_wait_write;
  logic                                     t0_pass1;
  logic                                     t0_pass2;
  logic             [  NumVb-1:0]           vb_resv;
  logic             [ NumSdb-1:0]           sdb_first;
  logic             [ NumSdb-1:0]           sdb_owed_claim;
  logic                                     owed_take;

  // T1 SIGNALS
  // The T1 valid is read by the assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     t1_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  op_t                                      t1_op;
  logic                                     bounce;
  logic                                     t1_to_t2;
  logic                                     t1_parks;
  logic                                     fill_retry;
  logic                                     pass2_back;
  logic                                     wbgo_back;
  logic                                     snoop_drop;
  logic                                     snoop_err;
  logic                                     id_owed;
  dec_t                                     dec;
  logic             [ NumSdb-1:0]           t1_sdb_claim;

  // T2 SIGNALS
  logic                                     t2_valid;
  logic             [   SetW-1:0]           t2_set;
  logic                                     t2_row_write;
  logic                                     t2_owed;
  logic                                     fill_written;
  logic                                     resv_done;
  logic                                     fill_drop;
  logic                                     fill_done;
  logic             [    FbW-1:0]           fill_index;
  logic             [   WayW-1:0]           fill_way;
  logic                                     upg_lost;
  logic                                     notice_push;
  logic             [  LineW-1:0]           notice_line;
  gl_evn_cause_e                            notice_cause;
  logic             [    VbW-1:0]           t2_vb;
  logic                                     vb_alloc;
  logic             [  LineW-1:0]           vb_alloc_line;
  logic                                     vb_unused;
  logic                                     vb_snoop;
  logic                                     vb_alloc_clean;
  logic             [   WayW-1:0]           vb_alloc_way;
  logic                                     pin_stale;
  logic             [    VbW-1:0]           pin_stale_index;
  logic                                     wbgo_done;
  logic                                     bq_vict;
  logic                                     bq_rdvb;
  logic             [    VbW-1:0]           vb_snoop_index;
  logic             [ SnpIdW-1:0]           t2_snp_id;
  logic                                     t2_snp_data;
  logic                                     bq_push;
  logic                                     bq_snoop;
  logic             [   RowW-1:0]           bq_row;
  logic             [  MshrW-1:0]           bq_fb;
  logic                                     sdb_read;
  logic                                     sdb_copy;
  logic             [   SdbW-1:0]           sdb_index;
  logic             [    FbW-1:0]           sdb_copy_fb;
  logic                                     owed_set;
  logic                                     owed_in_fb_t2;
  logic             [   RowW-1:0]           owed_row_t2;
  logic             [    FbW-1:0]           owed_fb_t2;

  // BUFFER AND TRACKING SIGNALS
  logic             [  NumVb-1:0]           vb_free;
  logic             [  NumVb-1:0]           vb_live;
  logic             [  NumVb-1:0]           vb_release;
  logic             [  NumVb-1:0]           vb_pinned;
  logic             [  NumVb-1:0][WayW-1:0] vb_way;
  logic             [  NumVb-1:0]           wbgo_req;
  logic             [  NumVb-1:0]           wbgo_take;
  logic             [ NumSdb-1:0]           sdb_free;
  logic             [ NumSdb-1:0]           sdb_claim;
  logic                                     fill_landed;
  logic             [  MshrW-1:0]           fill_landed_index;
  logic                                     buf_err;
  logic             [  NumFb-1:0]           pass2_req;
  logic             [  NumFb-1:0]           retry_req;
  logic             [  NumFb-1:0]           fb_filling;
  logic             [  NumFb-1:0][WayW-1:0] fb_way;
  logic             [  NumFb-1:0]           fb_owes;
  logic                                     owed_req;
  logic             [ NumSdb-1:0]           sdb_free_snoop;
  logic                                     owed_in_fb;
  logic             [   RowW-1:0]           owed_row;
  logic             [    FbW-1:0]           owed_fb;
  logic             [ SnpIdW-1:0]           owed_id;

  // QUEUE SIGNALS
  logic                                     rsp_push;
  gl_rsp_out_flit_t                         rsp_flit;
  logic             [RspCntW-1:0]           rsp_count;
  // Reservations keep the RSP queue from filling, which only the assertions check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     rsp_in_stop;
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------
  // T0 ADMISSION
  gl_coh_admit #(
    .Cfg     (Cfg),
    .op_t    (op_t),
    .RspDepth(RspDepth)
  ) u_admit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .snp_valid_i     (snp_valid_i),
    .snp_i           (snp_i),
    .snp_stop_o      (snp_stop_o),
    .inst_valid_i    (inst_admit_valid),
    .inst_i          (inst_i),
    .inst_stop_o     (inst_admit_stop),
    .st_op_valid_i   (st_op_valid_i),
    .st_op_i         (st_op_i),
    .st_op_stop_o    (st_op_stop_o),
    .amo_op_valid_i  (amo_op_valid_i),
    .amo_op_i        (amo_op_i),
    .amo_op_stop_o   (amo_op_stop_o),
    .fb_line_i       (fb_line_i),
    .pass2_req_i     (pass2_ready),
    .retry_req_i     (retry_req),
    .owed_req_i      (owed_req),
    .owed_in_fb_i    (owed_in_fb),
    .owed_row_i      (owed_row),
    .owed_fb_i       (owed_fb),
    .owed_id_i       (owed_id),
    .wbgo_req_i      (wbgo_req),
    .vb_line_i       (vb_line_o),
    .vb_way_i        (vb_way),
    .vb_free_i       (vb_free),
    .sdb_free_i      (sdb_free),
    .rsp_count_i     (rsp_count),
    .req_count_i     (req_count_i),
    .rsp_sent_i      (rsp_push),
    .rsp_back_i      (snoop_drop),
    .req_back_i      (fill_retry),
    .req_used_i      (resv_done),
    .lock_valid_i    (lock_valid_i),
    .lock_line_i     (lock_line_i),
    .snp_wait_o      (snp_wait_o),
    .t1_op_i         (t1_op),
    .bounce_i        (bounce),
    .parks_i         (t1_parks),
    .t2_row_write_i  (t2_row_write),
    .take_o          (t0_take),
    .op_o            (t0_op_admit),
    .sh_rd_o         (sh_rd_o),
    .sh_rd_set_o     (sh_rd_set_o),
    .pass1_o         (t0_pass1),
    .pass2_o         (t0_pass2),
    .vb_resv_o       (vb_resv),
    .wbgo_take_o     (wbgo_take),
    .sdb_first_o     (sdb_first),
    .sdb_owed_claim_o(sdb_owed_claim),
    .owed_take_o     (owed_take)
  );

  // ------------------------------------------------------------------------
  // INSTALL GRANT RESERVATION
  // A pass that grants a store entry needs a store lock slot. One is admitted
  // only while the store buffer has a slot free and no other is between T0
  // and T2, because the slot is counted only from the cycle after its T2.
  logic st_grant_busy_q;
  logic st_grant_t2_q;
  logic st_room;
  logic t0_st_grant;

  assign st_room = st_inst_room_i & ~st_grant_busy_q;

  always_comb begin
    for (int unsigned e = 0; e < NumFb; e++) begin
      pass2_ready[e] = pass2_req[e] & (~fb_perm_i[e].valid | fb_perm_i[e].amo | st_room);
    end
  end

  assign inst_no_room = inst_i.kind == InstUpgrade & inst_i.perm.valid & ~inst_i.perm.amo
                        & ~st_room;
  assign inst_admit_valid = inst_valid_i & ~inst_no_room;
  assign inst_stop_o = inst_admit_stop | inst_no_room;

  // the target rides with the pass from T0
  always_comb begin
    gl_perm_tgt_t perm;
    perm  = '0;
    t0_op = t0_op_admit;
    if (t0_pass2) perm = fb_perm_i[t0_op_admit.index[FbW-1:0]];
    else if (inst_admit_valid & ~inst_admit_stop & inst_i.kind == InstUpgrade) perm = inst_i.perm;
    if (perm.valid) begin
      t0_op.perm  = perm;
      t0_op.write = perm.amo ? amo_wait_write : 1'b1;
    end
  end

  assign t0_st_grant = t0_take & t0_op.perm.valid & ~t0_op.perm.amo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_grant_busy_q <= 1'b0;
      st_grant_t2_q   <= 1'b0;
    end else begin
      st_grant_t2_q <= t1_to_t2 & t1_op.perm.valid & ~t1_op.perm.amo;
      if (t0_st_grant) begin
        st_grant_busy_q <= 1'b1;
      end else if (st_grant_t2_q | (pass2_back & t1_op.perm.valid & ~t1_op.perm.amo)) begin
        st_grant_busy_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------
  // T1 COMPARE AND DECISION
  gl_coh_decide #(
    .Cfg  (Cfg),
    .op_t (op_t),
    .dec_t(dec_t)
  ) u_decide (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_i        (t0_take),
    .op_i          (t0_op),
    .row_i         (sh_rd_row_i),
    .state_row_i   (coh_state_row_i),
    .owing_row_i   (coh_owing_row_i),
    .plru_bits_i   (plru_bits_i),
    .state_set_o   (coh_state_set_o),
    .plru_set_o    (plru_set_o),
    .fb_valid_i    (fb_valid_i),
    .fb_line_i     (fb_line_i),
    .fb_state_i    (fb_state_i),
    .fb_filling_i  (fb_filling),
    .fb_way_i      (fb_way),
    .fb_owes_i     (fb_owes),
    .vb_live_i     (vb_live),
    .vb_valid_i    (vb_valid_o),
    .vb_line_i     (vb_line_o),
    .vb_pinned_i   (vb_pinned),
    .vb_way_i      (vb_way),
    .mshr_valid_i  (mshr_valid_i),
    .mshr_line_i   (mshr_line_i),
    .mshr_upgrade_i(mshr_upgrade_i),
    .lock_valid_i  (lock_valid_i),
    .lock_line_i   (lock_line_i),
    .lock_way_i    (lock_way_i),
    .sdb_free_i    (sdb_free_snoop),
    .sdb_first_i   (sdb_first),
    .id_owed_i     (id_owed),
    .t2_valid_i    (t2_valid),
    .t2_set_i      (t2_set),
    .t1_valid_o    (t1_valid),
    .t1_op_o       (t1_op),
    .bounce_o      (bounce),
    .advance_o     (t1_to_t2),
    .parks_o       (t1_parks),
    .fill_retry_o  (fill_retry),
    .pass2_back_o  (pass2_back),
    .wbgo_back_o   (wbgo_back),
    .drop_o        (snoop_drop),
    .drop_err_o    (snoop_err),
    .dec_o         (dec),
    .sdb_claim_o   (t1_sdb_claim)
  );

  // ------------------------------------------------------------------------
  // T2 WRITES AND MESSAGES
  gl_coh_write #(
    .Cfg  (Cfg),
    .op_t (op_t),
    .dec_t(dec_t)
  ) u_write (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .advance_i          (t1_to_t2),
    .op_i               (t1_op),
    .dec_i              (dec),
    .row_i              (sh_rd_row_i),
    .fb_utag_i          (fb_utag_i),
    .perm_res_i         (perm_res_i),
    .t2_valid_o         (t2_valid),
    .t2_set_o           (t2_set),
    .row_write_o        (t2_row_write),
    .owed_done_o        (t2_owed),
    .row_wr_o           (row_wr_o),
    .row_wr_set_o       (row_wr_set_o),
    .row_wr_row_o       (row_wr_row_o),
    .state_wr_o         (state_wr_o),
    .state_wr_set_o     (state_wr_set_o),
    .state_wr_way_o     (state_wr_way_o),
    .state_wr_state_o   (state_wr_state_o),
    .state_wr_owing_o   (state_wr_owing_o),
    .utag_wr_o          (utag_wr_o),
    .utag_wr_set_o      (utag_wr_set_o),
    .utag_wr_way_o      (utag_wr_way_o),
    .utag_wr_hash_o     (utag_wr_hash_o),
    .plru_fill_o        (plru_fill_o),
    .plru_fill_set_o    (plru_fill_set_o),
    .plru_fill_way_o    (plru_fill_way_o),
    .inst_done_o        (inst_done_o),
    .inst_done_kind_o   (inst_done_kind_o),
    .inst_done_index_o  (inst_done_index_o),
    .inst_done_taken_o  (inst_done_taken_o),
    .amo_wait_write_o   (amo_wait_write),
    .fill_written_o     (fill_written),
    .resv_done_o        (resv_done),
    .fill_drop_o        (fill_drop),
    .fill_done_o        (fill_done),
    .fill_index_o       (fill_index),
    .fill_way_o         (fill_way),
    .fb_snoop_o         (fb_snoop_o),
    .fb_snoop_index_o   (fb_snoop_index_o),
    .fb_snoop_state_o   (fb_snoop_state_o),
    .upg_convert_o      (upg_convert_o),
    .upg_convert_index_o(upg_convert_index_o),
    .upg_lost_o         (upg_lost),
    .st_res_valid_o     (st_res_valid_o),
    .st_res_o           (st_res_o),
    .perm_valid_o       (perm_valid_o),
    .perm_req_o         (perm_req_o),
    .perm_handover_o    (perm_handover_o),
    .amo_res_valid_o    (amo_res_valid_o),
    .amo_res_o          (amo_res_o),
    .touch_valid_o      (touch_valid_o),
    .touch_line_o       (touch_line_o),
    .rsp_push_o         (rsp_push),
    .rsp_flit_o         (rsp_flit),
    .req_valid_o        (req_valid_o),
    .req_o              (req_o),
    .notice_push_o      (notice_push),
    .notice_line_o      (notice_line),
    .notice_cause_o     (notice_cause),
    .vb_o               (t2_vb),
    .vb_alloc_o         (vb_alloc),
    .vb_alloc_line_o    (vb_alloc_line),
    .vb_alloc_clean_o   (vb_alloc_clean),
    .vb_alloc_way_o     (vb_alloc_way),
    .pin_stale_o        (pin_stale),
    .pin_stale_index_o  (pin_stale_index),
    .wbgo_done_o        (wbgo_done),
    .vb_unused_o        (vb_unused),
    .vb_snoop_o         (vb_snoop),
    .vb_snoop_index_o   (vb_snoop_index),
    .snp_id_o           (t2_snp_id),
    .snp_data_o         (t2_snp_data),
    .bq_push_o          (bq_push),
    .bq_vict_o          (bq_vict),
    .bq_rdvb_o          (bq_rdvb),
    .bq_snoop_o         (bq_snoop),
    .bq_row_o           (bq_row),
    .bq_fb_o            (bq_fb),
    .sdb_read_o         (sdb_read),
    .sdb_copy_o         (sdb_copy),
    .sdb_index_o        (sdb_index),
    .sdb_copy_fb_o      (sdb_copy_fb),
    .owed_set_o         (owed_set),
    .owed_in_fb_o       (owed_in_fb_t2),
    .owed_row_o         (owed_row_t2),
    .owed_fb_o          (owed_fb_t2)
  );

  // ------------------------------------------------------------------------
  // BUFFERS
  // a first pass that found no victim gives its line back in T1
  always_comb begin
    vb_release = '0;
    if (fill_retry) vb_release[t1_op.vb] = 1'b1;
    if (vb_unused) vb_release[t2_vb] = 1'b1;
  end

  assign sdb_claim = t1_sdb_claim | sdb_owed_claim;

  gl_coh_buf #(
    .Cfg(Cfg)
  ) u_buf (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .vb_resv_i          (vb_resv),
    .vb_release_i       (vb_release),
    .vb_alloc_i         (vb_alloc),
    .vb_alloc_index_i   (t2_vb),
    .vb_alloc_line_i    (vb_alloc_line),
    .vb_alloc_clean_i   (vb_alloc_clean),
    .vb_alloc_way_i     (vb_alloc_way),
    .pin_stale_i        (pin_stale),
    .pin_stale_index_i  (pin_stale_index),
    .wbgo_take_i        (wbgo_take),
    .wbgo_back_i        (wbgo_back),
    .wbgo_done_i        (wbgo_done),
    .wbgo_index_i       (wbgo_back ? t1_op.vb : t2_vb),
    .vb_snoop_i         (vb_snoop),
    .vb_snoop_index_i   (vb_snoop_index),
    .vb_snoop_id_i      (t2_snp_id),
    .vb_snoop_data_i    (t2_snp_data),
    .vb_free_o          (vb_free),
    .vb_valid_o         (vb_valid_o),
    .vb_live_o          (vb_live),
    .vb_line_o          (vb_line_o),
    .vb_busy_o          (vb_busy_o),
    .vb_pinned_o        (vb_pinned),
    .vb_way_o           (vb_way),
    .wbgo_req_o         (wbgo_req),
    .sdb_claim_i        (sdb_claim),
    .sdb_read_i         (sdb_read),
    .sdb_copy_i         (sdb_copy),
    .sdb_index_i        (sdb_index),
    .sdb_id_i           (t2_snp_id),
    .sdb_copy_data_i    (fb_data_i[sdb_copy_fb]),
    .sdb_free_o         (sdb_free),
    .bq_push_i          (bq_push),
    .bq_vict_i          (bq_vict),
    .bq_rdvb_i          (bq_rdvb),
    .bq_snoop_i         (bq_snoop),
    .bq_row_i           (bq_row),
    .bq_fb_i            (bq_fb),
    .bq_vb_i            (t2_vb),
    .bq_sdb_i           (sdb_index),
    .fill_landed_o      (fill_landed),
    .fill_landed_index_o(fill_landed_index),
    .fb_data_i          (fb_data_i),
    .bank_req_o         (bank_req_o),
    .bank_write_o       (bank_write_o),
    .bank_row_o         (bank_row_o),
    .bank_wdata_o       (bank_wdata_o),
    .bank_gnt_i         (bank_gnt_i),
    .bank_rdata_i       (bank_rdata_i),
    .wb_valid_i         (wb_valid_i),
    .wb_i               (wb_i),
    .wb_stop_o          (wb_stop_o),
    .dat_valid_o        (dat_valid_o),
    .dat_o              (dat_o),
    .dat_stop_i         (dat_stop_i),
    .err_proto_o        (buf_err)
  );

  gl_coh_track #(
    .Cfg(Cfg)
  ) u_track (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .pass1_i         (t0_pass1),
    .pass1_index_i   (t0_op.index),
    .pass2_i         (t0_pass2),
    .pass2_index_i   (t0_op.index[FbW-1:0]),
    .retry_i         (fill_retry),
    .retry_index_i   (t1_op.index[FbW-1:0]),
    .back_i          (pass2_back),
    .back_index_i    (t1_op.index[FbW-1:0]),
    .written_i       (fill_written),
    .written_drop_i  (fill_drop),
    .written_index_i (fill_index),
    .written_way_i   (fill_way),
    .landed_i        (fill_landed),
    .landed_index_i  (fill_landed_index),
    .done_i          (fill_done),
    .done_index_i    (fill_index),
    .pass2_req_o     (pass2_req),
    .retry_req_o     (retry_req),
    .filling_o       (fb_filling),
    .way_o           (fb_way),
    .owes_o          (fb_owes),
    .owed_set_i      (owed_set),
    .owed_set_id_i   (t2_snp_id),
    .owed_set_in_fb_i(owed_in_fb_t2),
    .owed_set_row_i  (owed_row_t2),
    .owed_set_fb_i   (owed_fb_t2),
    .owed_take_i     (owed_take),
    .owed_req_o      (owed_req),
    .owed_in_fb_o    (owed_in_fb),
    .owed_row_o      (owed_row),
    .owed_fb_o       (owed_fb),
    .owed_id_o       (owed_id),
    .owed_done_i     (t2_owed),
    .owed_done_id_i  (t2_snp_id),
    .check_id_i      (t1_op.snp_id),
    .check_owed_o    (id_owed)
  );

  // ------------------------------------------------------------------------
  // RSP QUEUE
  gl_fifo #(
    .T    (gl_rsp_out_flit_t),
    .Depth(RspDepth)
  ) u_rsp_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(rsp_push),
    .data_i (rsp_flit),
    .stop_o (rsp_in_stop),
    .valid_o(rsp_valid_o),
    .data_o (rsp_o),
    .stop_i (rsp_stop_i),
    .count_o(rsp_count)
  );

  // Evicts and writebacks go straight into the fabric port's queue, which
  // holds reads back behind a queued Evict of their line. A queue of our own
  // would hide those Evicts from that compare. Its room is reserved at T0.

  // EVICTION NOTICES
  gl_coh_notice #(
    .Cfg(Cfg)
  ) u_notice (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (notice_push),
    .push_line_i   (notice_line),
    .push_cause_i  (notice_cause),
    .notice_mark_o (notice_mark_o),
    .notice_clear_i(notice_clear_i),
    .evn_valid_o   (evn_valid_o),
    .evn_o         (evn_o),
    .evn_stop_i    (evn_stop_i)
  );

  // ------------------------------------------------------------------------
  // RESULTS
  gl_coh_result #(
    .Cfg(Cfg)
  ) u_result (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .st_op_valid_i  (st_op_valid_i),
    .st_op_i        (st_op_i),
    .st_op_stop_i   (st_op_stop_o),
    .st_res_valid_i (st_res_valid_o & ~st_res_o.install),
    .st_res_i       (st_res_o),
    .snp_wait_i     (snp_wait_o),
    .amo_op_valid_i (amo_op_valid_i),
    .amo_op_i       (amo_op_i),
    .amo_op_stop_i  (amo_op_stop_o),
    .vb_alloc_i     (vb_alloc),
    .amo_res_valid_i(amo_res_valid_o & ~amo_res_o.install),
    .amo_res_kind_i (amo_res_o.kind),
    .res_vb_i       (t2_vb),
    .vb_free_i      (vb_free),
    .amo_wb_done_o  (amo_wb_done_o)
  );

  // A snoop in T1 takes no snoop data buffer line while an owed line waits, so
  // it cannot take the line that the older owed data is due.
  assign sdb_free_snoop = owed_req ? '0 : sdb_free;

  // A WbGo or WbStale out of turn, a Comp for a line no longer in S or O, or
  // a snoop dropped in T1.
  assign err_proto_o = buf_err | upg_lost | snoop_err;

  // ------------------------------------------------------------------------
  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_rsp_persist :
  assert property (disable iff (!rst_ni) rsp_valid_o & rsp_stop_i |=> rsp_valid_o && $stable(
      rsp_o
  ));

  a_rsp_room :
  assert property (disable iff (!rst_ni) rsp_push |-> !rsp_in_stop);

  a_req_room :
  assert property (disable iff (!rst_ni) req_valid_o |-> !req_stop_i);

  a_no_proto_err :
  assert property (disable iff (!rst_ni) !err_proto_o);

  // A pinned way is never an install's victim, and only a snoop, which
  // makes the entry stale, writes it I.
  logic install_pinned;
  logic pinned_to_i;

  always_comb begin
    install_pinned = 1'b0;
    pinned_to_i    = 1'b0;
    for (int unsigned v = 0; v < NumVb; v++) begin
      install_pinned |= row_wr_o && vb_pinned[v] && vb_line_o[v][SetW-1:0] == row_wr_set_o
                        && vb_way[v] == state_wr_way_o;
      pinned_to_i |= state_wr_o && state_wr_state_o == MoesiI && vb_pinned[v]
                     && vb_line_o[v][SetW-1:0] == state_wr_set_o && vb_way[v] == state_wr_way_o;
    end
  end

  // one atomic op in T1 and T2 at most, so each result matches its op
  a_amo_one_in_pipe :
  assert property (disable iff (!rst_ni) !(t1_valid && t1_op.kind == OpAmo && amo_res_valid_o));

  // An install grant of a store entry shows its lock from the next cycle,
  // whatever snoops wait, and its pass had its slot at T0. The atomic unit
  // checks its own, since an SC whose reservation has gone takes no lock.
  logic            install_grant_q;
  logic [SetW-1:0] install_set_q;
  logic [WayW-1:0] install_way_q;
  logic            install_locked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_grant_q <= 1'b0;
      install_set_q   <= '0;
      install_way_q   <= '0;
    end else begin
      install_grant_q <= st_res_valid_o & st_res_o.install;
      install_set_q   <= state_wr_set_o;
      install_way_q   <= state_wr_way_o;
    end
  end

  always_comb begin
    install_locked = 1'b0;
    for (int unsigned l = 0; l < NumLocks; l++) begin
      install_locked |= lock_valid_i[l] && lock_line_i[l][SetW-1:0] == install_set_q
                        && lock_way_i[l] == install_way_q;
    end
  end

  a_install_grant_locked :
  assert property (disable iff (!rst_ni) install_grant_q |-> install_locked);

  // a replayed pass keeps the slot of its first admission
  a_install_grant_room :
  assert property (disable iff (!rst_ni)
                   t0_st_grant & (t0_pass2 | inst_admit_valid & ~inst_admit_stop)
                   |-> st_inst_room_i && !st_grant_busy_q);

  a_install_grant_result :
  assert property (disable iff (!rst_ni)
                   st_res_valid_o & st_res_o.install | amo_res_valid_o & amo_res_o.install
                   |-> inst_done_o && inst_done_taken_o);

  a_pinned_not_victim :
  assert property (disable iff (!rst_ni) !install_pinned);

  a_pinned_to_i_by_snoop :
  assert property (disable iff (!rst_ni) pinned_to_i |-> pin_stale);

  // OWED DATA BOUND
  // Counted per snoop id over the cycles since the line became owed, leaving
  // out the stalls: a refused line port request, or a stopped beat on DAT
  // out. The terms are those of the state pipe chapter.
  localparam int unsigned NumSnpIds = 2 ** SnpIdW;
  localparam int unsigned OwedOccupy = 2 * NumFb + NumVb + NumSdb + 13;
  localparam int unsigned OwedGap = 3 * NumLocks + 5;
  localparam int unsigned OwedRounds = (NumSnpIds + NumSdb - 1) / NumSdb;
  localparam int unsigned OwedBound = (OwedRounds + 1) * OwedOccupy + OwedRounds * OwedGap;
  localparam int unsigned OwedAgeW = 16;

  logic [NumSnpIds-1:0]               owed_open_q;
  logic [NumSnpIds-1:0][OwedAgeW-1:0] owed_age_q;
  logic                               owed_stall;
  logic                               owed_leaves;
  logic                               owed_late;

  assign owed_stall  = dat_valid_o && dat_stop_i || bank_req_o && !bank_gnt_i;
  assign owed_leaves = dat_valid_o && !dat_stop_i && dat_o.op == DatSnpData && dat_o.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_open_q <= '0;
      owed_age_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NumSnpIds; i++) begin
        if (owed_open_q[i] && !owed_stall) owed_age_q[i] <= owed_age_q[i] + 1'b1;
      end
      if (owed_leaves) owed_open_q[dat_o.id] <= 1'b0;
      if (owed_set) begin
        owed_open_q[t2_snp_id] <= 1'b1;
        owed_age_q[t2_snp_id]  <= '0;
      end
    end
  end

  always_comb begin
    owed_late = 1'b0;
    for (int unsigned i = 0; i < NumSnpIds; i++) begin
      if (owed_open_q[i] && 32'(owed_age_q[i]) > OwedBound) owed_late = 1'b1;
    end
  end

  // owed data leaves within its bound
  a_owed_bound :
  assert property (disable iff (!rst_ni) !owed_late);
  // One owner per locked line. The atomic unit's two slots may share a line
  // (an LR's read lock and its hold window), but no store slot shares a line
  // with another store slot or with an atomic slot.
  logic lock_shared;

  always_comb begin
    lock_shared = 1'b0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      for (int unsigned k = s + 1; k < NumLocks; k++) begin
        lock_shared |= lock_valid_i[s] && lock_valid_i[k] && lock_line_i[s] == lock_line_i[k];
      end
    end
  end

  a_one_lock_owner :
  assert property (disable iff (!rst_ni) !lock_shared);
`endif

endmodule
