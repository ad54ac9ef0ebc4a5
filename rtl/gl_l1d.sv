// L1 data cache top: core channels, registers, eviction notices and the fabric port.
module gl_l1d
  import gl_pkg::*;
#(
  parameter  gl_cfg_t     Cfg            = GlCfgLarge,
  parameter  type         ld_req_t       = gl_ld_req_t,
  parameter  type         ld_pa_t        = gl_ld_pa_t,
  parameter  type         ld_rsp_t       = gl_ld_rsp_t,
  parameter  type         ld_kill_t      = gl_ld_kill_t,
  parameter  type         st_req_t       = gl_st_req_t,
  parameter  type         amo_req_t      = gl_amo_req_t,
  parameter  type         amo_rsp_t      = gl_amo_rsp_t,
  parameter  type         reg_req_t      = gl_reg_req_t,
  parameter  type         reg_rsp_t      = gl_reg_rsp_t,
  parameter  type         evn_t          = gl_evn_t,
  parameter  type         req_flit_t     = gl_req_flit_t,
  parameter  type         snp_flit_t     = gl_snp_flit_t,
  parameter  type         rsp_out_flit_t = gl_rsp_out_flit_t,
  parameter  type         rsp_in_flit_t  = gl_rsp_in_flit_t,
  parameter  type         dat_out_flit_t = gl_dat_out_flit_t,
  parameter  type         dat_in_flit_t  = gl_dat_in_flit_t,
  localparam int unsigned NumPipes       = Cfg.NumLdPipes
) (
  input logic clk_i,
  input logic rst_ni,

  // LOAD PORTS
  input  logic     [NumPipes-1:0] ld_req_valid_i,
  input  ld_req_t  [NumPipes-1:0] ld_req_i,
  output logic     [NumPipes-1:0] ld_req_stop_o,
  input  logic     [NumPipes-1:0] ld_pa_valid_i,
  input  ld_pa_t   [NumPipes-1:0] ld_pa_i,
  output logic     [NumPipes-1:0] ld_pa_stop_o,
  output logic     [NumPipes-1:0] ld_rsp_valid_o,
  output ld_rsp_t  [NumPipes-1:0] ld_rsp_o,
  input  logic     [NumPipes-1:0] ld_rsp_stop_i,
  input  logic                    ld_kill_valid_i,
  input  ld_kill_t                ld_kill_i,

  // COMMITTED STORES
  input  logic    st_valid_i,
  input  st_req_t st_i,
  output logic    st_stop_o,

  // ATOMICS AND CBOS
  input  logic     amo_req_valid_i,
  input  amo_req_t amo_req_i,
  output logic     amo_req_stop_o,
  output logic     amo_rsp_valid_o,
  output amo_rsp_t amo_rsp_o,
  input  logic     amo_rsp_stop_i,

  // REGISTERS
  input  logic     reg_req_valid_i,
  input  reg_req_t reg_req_i,
  output logic     reg_req_stop_o,
  output logic     reg_rsp_valid_o,
  output reg_rsp_t reg_rsp_o,
  input  logic     reg_rsp_stop_i,

  // EVICTION NOTICES AND STATUS
  output logic evn_valid_o,
  output evn_t evn_o,
  input  logic evn_stop_i,
  output logic sb_empty_o,
  output logic err_irq_o,

  // FABRIC LINK
  output logic link_req_o,
  input  logic link_ack_i,

  output logic      req_valid_o,
  output req_flit_t req_flit_o,
  input  logic      req_credit_i,

  input  logic      snp_valid_i,
  input  snp_flit_t snp_flit_i,
  output logic      snp_credit_o,

  output logic          rsp_out_valid_o,
  output rsp_out_flit_t rsp_out_flit_o,
  input  logic          rsp_out_credit_i,

  input  logic         rsp_in_valid_i,
  input  rsp_in_flit_t rsp_in_flit_i,
  output logic         rsp_in_credit_o,

  output logic          dat_out_valid_o,
  output dat_out_flit_t dat_out_flit_o,
  input  logic          dat_out_credit_i,

  input  logic         dat_in_valid_i,
  input  dat_in_flit_t dat_in_flit_i,
  output logic         dat_in_credit_o
);

  localparam int unsigned NumWays = Cfg.NumWays;
  localparam int unsigned NumMshr = Cfg.NumMshr;
  localparam int unsigned NumFb = Cfg.NumFillBuf;
  localparam int unsigned NumVb = Cfg.NumVictBuf;
  localparam int unsigned NumSt = Cfg.NumStBuf;
  localparam int unsigned PlruW = NumWays - 1;
  localparam int unsigned RowW = SetW + WayW;

  // TAG ARRAY WIRES
  logic             [    NumPipes-1:0]                          tag_rd;
  logic             [    NumPipes-1:0][    SetW-1:0]            tag_rd_set;
  logic             [    NumPipes-1:0]                          tag_rd_gnt;
  logic             [    NumPipes-1:0][ NumWays-1:0][ TagW-1:0] tag_rd_row;
  logic             [    NumPipes-1:0][    SetW-1:0]            utag_set;
  logic             [    NumPipes-1:0][ NumWays-1:0][UtagW-1:0] utag_row;
  logic             [    NumPipes-1:0][ NumWays-1:0]            utag_valid;
  logic             [    NumPipes-1:0]                          utag_train;
  logic             [    NumPipes-1:0][    SetW-1:0]            utag_train_set;
  logic             [    NumPipes-1:0][    WayW-1:0]            utag_train_way;
  logic             [    NumPipes-1:0][   UtagW-1:0]            utag_train_hash;
  logic             [    NumPipes-1:0][    SetW-1:0]            state_set;
  gl_moesi_e        [    NumPipes-1:0][ NumWays-1:0]            state_row;
  logic             [    NumPipes-1:0]                          plru_hit;
  logic             [    NumPipes-1:0][    SetW-1:0]            plru_hit_set;
  logic             [    NumPipes-1:0][    WayW-1:0]            plru_hit_way;

  logic                                                         sh_rd;
  logic             [        SetW-1:0]                          sh_rd_set;
  logic             [     NumWays-1:0][    TagW-1:0]            sh_rd_row;
  logic                                                         row_wr;
  logic             [        SetW-1:0]                          row_wr_set;
  logic             [     NumWays-1:0][    TagW-1:0]            row_wr_row;
  logic                                                         state_wr;
  logic             [        SetW-1:0]                          state_wr_set;
  logic             [        WayW-1:0]                          state_wr_way;
  gl_moesi_e                                                    state_wr_state;
  logic                                                         state_wr_owing;
  logic                                                         utag_wr;
  logic             [        SetW-1:0]                          utag_wr_set;
  logic             [        WayW-1:0]                          utag_wr_way;
  logic             [       UtagW-1:0]                          utag_wr_hash;
  logic                                                         plru_fill;
  logic             [        SetW-1:0]                          plru_fill_set;
  logic             [        WayW-1:0]                          plru_fill_way;
  logic             [        SetW-1:0]                          plru_set;
  logic             [       PlruW-1:0]                          plru_bits;
  logic             [        SetW-1:0]                          coh_state_set;
  gl_moesi_e        [     NumWays-1:0]                          coh_state_row;
  logic             [     NumWays-1:0]                          coh_owing_row;

  // DATA ARRAY WIRES
  logic             [    NumPipes-1:0]                          s1_req;
  logic             [    NumPipes-1:0][   BankW-1:0]            s1_bank;
  logic             [    NumPipes-1:0][    RowW-1:0]            s1_row;
  logic             [    NumPipes-1:0]                          s1_gnt;
  logic             [    NumPipes-1:0][   WordW-1:0]            s1_rdata;
  logic             [    NumPipes-1:0]                          s2_req;
  logic             [    NumPipes-1:0][   BankW-1:0]            s2_bank;
  logic             [    NumPipes-1:0][    RowW-1:0]            s2_row;
  logic             [    NumPipes-1:0]                          s2_gnt;
  logic             [    NumPipes-1:0][   WordW-1:0]            s2_rdata;
  logic                                                         coh_bank_req;
  logic                                                         coh_bank_write;
  logic             [        RowW-1:0]                          coh_bank_row;
  logic             [    NumBanks-1:0][   WordW-1:0]            coh_bank_wdata;
  logic                                                         coh_bank_gnt;
  logic             [    NumBanks-1:0][   WordW-1:0]            coh_bank_rdata;

  // MSHR WIRES
  logic             [    NumPipes-1:0]                          miss_valid;
  gl_miss_req_t     [    NumPipes-1:0]                          miss_req;
  gl_miss_res_e     [    NumPipes-1:0]                          miss_res;
  logic             [    NumPipes-1:0]                          fill_valid;
  gl_fill_rsp_t     [    NumPipes-1:0]                          fill_rsp;
  logic             [    NumPipes-1:0]                          fill_stop;

  logic                                                         inst_valid;
  gl_install_t                                                  inst;
  logic                                                         inst_stop;
  logic                                                         inst_done;
  gl_inst_kind_e                                                inst_done_kind;
  logic             [       MshrW-1:0]                          inst_done_index;
  logic                                                         inst_done_taken;
  logic             [       NumFb-1:0]                          fb_valid;
  logic             [       NumFb-1:0][   LineW-1:0]            fb_line;
  gl_moesi_e        [       NumFb-1:0]                          fb_state;
  logic             [       NumFb-1:0][LineBits-1:0]            fb_data;
  logic                                                         fb_snoop;
  logic             [       MshrW-1:0]                          fb_snoop_index;
  gl_moesi_e                                                    fb_snoop_state;
  logic             [     NumMshr-1:0]                          mshr_valid;
  logic             [     NumMshr-1:0][   LineW-1:0]            mshr_line;
  logic             [     NumMshr-1:0]                          mshr_upgrade;
  logic                                                         upg_convert;
  logic             [       MshrW-1:0]                          upg_convert_index;
  logic             [       NumVb-1:0]                          vb_valid;
  logic             [       NumVb-1:0][   LineW-1:0]            vb_line;
  logic                                                         vb_busy;
  logic             [       NumSt-1:0]                          st_wake;
  logic             [       NumSt-1:0]                          st_wake_err;
  logic                                                         amo_wake;
  logic                                                         amo_wake_err;
  logic                                                         mshr_busy;
  logic                                                         err_fill;
  logic             [       LineW-1:0]                          err_fill_line;
  logic                                                         mshr_err_proto;

  // FABRIC PORT WIRES
  logic                                                         link_up;
  logic                                                         fab_err_proto;
  logic                                                         mshr_req_valid;
  gl_req_flit_t                                                 mshr_req;
  logic                                                         mshr_req_stop;
  logic                                                         mshr_ack_valid;
  gl_rsp_out_flit_t                                             mshr_ack;
  logic                                                         mshr_ack_stop;
  logic                                                         mshr_comp_valid;
  gl_rsp_in_flit_t                                              mshr_comp;
  logic                                                         mshr_comp_stop;
  logic                                                         mshr_dat_valid;
  gl_dat_in_flit_t                                              mshr_dat;
  logic                                                         mshr_dat_stop;
  logic                                                         mshr_dat_err_valid;
  logic             [        TxnW-1:0]                          mshr_dat_err_txn;
  logic                                                         mshr_dat_err_beat;
  logic                                                         coh_req_valid;
  gl_req_flit_t                                                 coh_req;
  logic                                                         coh_req_stop;
  logic             [CohReqCountW-1:0]                          coh_req_count;
  logic                                                         coh_rsp_valid;
  gl_rsp_out_flit_t                                             coh_rsp;
  logic                                                         coh_rsp_stop;
  logic                                                         coh_dat_valid;
  gl_dat_out_flit_t                                             coh_dat;
  logic                                                         coh_dat_stop;
  logic                                                         coh_snp_valid;
  gl_snp_flit_t                                                 coh_snp;
  logic                                                         coh_snp_stop;
  logic                                                         coh_wb_valid;
  gl_rsp_in_flit_t                                              coh_wb;
  logic                                                         coh_wb_stop;

  // STATE PIPE WIRES
  logic                                                         notice_mark;
  logic             [    NumPipes-1:0]                          notice_clear;
  logic                                                         fill_notice_mark;
  logic                                                         fill_notice_hold;
  logic             [    NumPipes-1:0]                          pipe_notice_clear;
  logic                                                         snp_wait;
  logic                                                         coh_err_proto;


  // REGISTER FILE WIRES
  logic                                                         wp_enable;
  logic             [             4:0]                          lr_hold;
  logic                                                         flush_start;
  logic                                                         err_proto;

  // STORE PATH WIRES
  logic             [    NumPipes-1:0][     PaW-1:3]            fwd_wpa;
  logic             [    NumPipes-1:0][         7:0]            fwd_mask;
  logic             [    NumPipes-1:0][   WordW-1:0]            fwd_data;
  logic                                                         st_op_valid;
  gl_st_op_t                                                    st_op;
  logic                                                         st_op_stop;
  logic                                                         st_res_valid;
  gl_st_res_t                                                   st_res;
  logic                                                         st_inst_room;
  logic                                                         perm_valid;
  gl_miss_req_t                                                 perm_req;
  gl_miss_res_e                                                 perm_res;
  logic                                                         perm_handover;
  logic             [  NumStLocks-1:0]                          st_lock_valid;
  logic             [  NumStLocks-1:0][   LineW-1:0]            st_lock_line;
  logic             [  NumStLocks-1:0][    WayW-1:0]            st_lock_way;
  logic             [    NumLocks-1:0]                          lock_valid;
  logic             [    NumLocks-1:0][   LineW-1:0]            lock_line;
  logic             [    NumLocks-1:0][    WayW-1:0]            lock_way;
  logic                                                         st_bank_req;
  logic                                                         st_bank_write;
  logic             [        RowW-1:0]                          st_bank_row;
  logic             [    NumBanks-1:0]                          st_bank_sel;
  logic             [    NumBanks-1:0][   WordW-1:0]            st_bank_wdata;
  logic                                                         st_bank_gnt;
  logic             [    NumBanks-1:0][   WordW-1:0]            st_bank_rdata;
  logic                                                         err_lost;
  logic             [       LineW-1:0]                          err_lost_line;
  logic                                                         err_misaligned;
  logic             [         PaW-1:3]                          err_misaligned_wpa;
  logic             [       NumFb-1:0][   UtagW-1:0]            fb_utag;
  gl_perm_tgt_t     [       NumFb-1:0]                          fb_perm;

  // ATOMIC UNIT WIRES
  logic                                                         amo_bank_req;
  logic             [       BankW-1:0]                          amo_bank;
  gl_bank_req_t                                                 amo_bank_access;
  logic                                                         amo_bank_gnt;
  logic             [       WordW-1:0]                          amo_bank_rdata;
  logic                                                         amo_op_valid;
  gl_amo_op_t                                                   amo_op;
  logic                                                         amo_op_stop;
  logic                                                         amo_res_valid;
  gl_amo_res_t                                                  amo_res;
  logic                                                         amo_wb_done;
  logic                                                         touch_valid;
  logic             [       LineW-1:0]                          touch_line;
  logic             [ NumAmoLocks-1:0]                          amo_lock_valid;
  logic             [ NumAmoLocks-1:0][   LineW-1:0]            amo_lock_line;
  logic             [ NumAmoLocks-1:0][    WayW-1:0]            amo_lock_way;
  logic                                                         flush_busy;
  logic                                                         st_hold;
  logic                                                         ld_hold;
  logic             [    NumPipes-1:0]                          ld_idle;

  // REGISTERS
  assign err_proto = mshr_err_proto | fab_err_proto | coh_err_proto;

  gl_amo_regs #(
    .Cfg      (Cfg),
    .reg_req_t(reg_req_t),
    .reg_rsp_t(reg_rsp_t)
  ) u_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .reg_req_valid_i     (reg_req_valid_i),
    .reg_req_i           (reg_req_i),
    .reg_req_stop_o      (reg_req_stop_o),
    .reg_rsp_valid_o     (reg_rsp_valid_o),
    .reg_rsp_o           (reg_rsp_o),
    .reg_rsp_stop_i      (reg_rsp_stop_i),
    .wp_enable_o         (wp_enable),
    .lr_hold_o           (lr_hold),
    .flush_start_o       (flush_start),
    .flush_busy_i        (flush_busy),
    .sb_empty_i          (sb_empty_o),
    .link_up_i           (link_up),
    .err_proto_i         (err_proto),
    .err_fill_i          (err_fill),
    .err_fill_line_i     (err_fill_line),
    .err_lost_i          (err_lost),
    .err_lost_line_i     (err_lost_line),
    .err_misaligned_i    (err_misaligned),
    .err_misaligned_wpa_i(err_misaligned_wpa),
    .err_irq_o           (err_irq_o)
  );

  // STORE BUFFER
  gl_st_buf #(
    .Cfg(Cfg)
  ) u_st_buf (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .st_valid_i          (st_valid_i),
    .st_i                (st_i),
    .st_stop_o           (st_stop_o),
    .hold_i              (st_hold),
    .fwd_wpa_i           (fwd_wpa),
    .fwd_mask_o          (fwd_mask),
    .fwd_data_o          (fwd_data),
    .op_valid_o          (st_op_valid),
    .op_o                (st_op),
    .op_stop_i           (st_op_stop),
    .res_valid_i         (st_res_valid),
    .res_i               (st_res),
    .wake_i              (st_wake),
    .wake_err_i          (st_wake_err),
    .inst_room_o         (st_inst_room),
    .lock_valid_o        (st_lock_valid),
    .lock_line_o         (st_lock_line),
    .lock_way_o          (st_lock_way),
    .bank_req_o          (st_bank_req),
    .bank_write_o        (st_bank_write),
    .bank_row_o          (st_bank_row),
    .bank_sel_o          (st_bank_sel),
    .bank_wdata_o        (st_bank_wdata),
    .bank_gnt_i          (st_bank_gnt),
    .bank_rdata_i        (st_bank_rdata),
    .empty_o             (sb_empty_o),
    .err_lost_o          (err_lost),
    .err_lost_line_o     (err_lost_line),
    .err_misaligned_o    (err_misaligned),
    .err_misaligned_wpa_o(err_misaligned_wpa)
  );

  // the store buffer's locks first, the atomic unit's after them
  assign lock_valid = {amo_lock_valid, st_lock_valid};
  assign lock_line  = {amo_lock_line, st_lock_line};
  assign lock_way   = {amo_lock_way, st_lock_way};

  // ATOMIC UNIT
  logic coh_dat_fire;

  assign coh_dat_fire = coh_dat_valid & ~coh_dat_stop;

  gl_amo #(
    .Cfg      (Cfg),
    .amo_req_t(amo_req_t),
    .amo_rsp_t(amo_rsp_t)
  ) u_amo (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .amo_req_valid_i(amo_req_valid_i),
    .amo_req_i      (amo_req_i),
    .amo_req_stop_o (amo_req_stop_o),
    .amo_rsp_valid_o(amo_rsp_valid_o),
    .amo_rsp_o      (amo_rsp_o),
    .amo_rsp_stop_i (amo_rsp_stop_i),
    .lr_hold_i      (lr_hold),
    .flush_start_i  (flush_start),
    .flush_busy_o   (flush_busy),
    .st_hold_o      (st_hold),
    .st_empty_i     (sb_empty_o),
    .ld_hold_o      (ld_hold),
    .ld_idle_i      (ld_idle),
    .mshr_busy_i    (mshr_busy),
    .vb_busy_i      (vb_busy),
    .op_valid_o     (amo_op_valid),
    .op_o           (amo_op),
    .op_stop_i      (amo_op_stop),
    .res_valid_i    (amo_res_valid),
    .res_i          (amo_res),
    .wb_done_i      (amo_wb_done),
    .dat_held_i     (coh_dat_valid),
    .dat_push_i     (coh_dat_fire),
    .dat_sent_i     (dat_out_valid_o),
    .touch_valid_i  (touch_valid),
    .touch_line_i   (touch_line),
    .snp_wait_i     (snp_wait),
    .wake_i         (amo_wake),
    .wake_err_i     (amo_wake_err),
    .lock_valid_o   (amo_lock_valid),
    .lock_line_o    (amo_lock_line),
    .lock_way_o     (amo_lock_way),
    .bank_req_o     (amo_bank_req),
    .bank_o         (amo_bank),
    .bank_access_o  (amo_bank_access),
    .bank_gnt_i     (amo_bank_gnt),
    .bank_rdata_i   (amo_bank_rdata)
  );

  // LOAD PIPES
  for (genvar p = 0; p < NumPipes; p++) begin : g_pipe
    gl_ld_pipe #(
      .Cfg      (Cfg),
      .PipeIndex(p),
      .ld_req_t (ld_req_t),
      .ld_pa_t  (ld_pa_t),
      .ld_rsp_t (ld_rsp_t),
      .ld_kill_t(ld_kill_t)
    ) u_ld_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ld_req_valid_i   (ld_req_valid_i[p]),
      .ld_req_i         (ld_req_i[p]),
      .ld_req_stop_o    (ld_req_stop_o[p]),
      .ld_pa_valid_i    (ld_pa_valid_i[p]),
      .ld_pa_i          (ld_pa_i[p]),
      .ld_pa_stop_o     (ld_pa_stop_o[p]),
      .ld_rsp_valid_o   (ld_rsp_valid_o[p]),
      .ld_rsp_o         (ld_rsp_o[p]),
      .ld_rsp_stop_i    (ld_rsp_stop_i[p]),
      .ld_kill_valid_i  (ld_kill_valid_i),
      .ld_kill_i        (ld_kill_i),
      .wp_enable_i      (wp_enable),
      .hold_i           (ld_hold),
      .idle_o           (ld_idle[p]),
      .tag_rd_o         (tag_rd[p]),
      .tag_rd_set_o     (tag_rd_set[p]),
      .tag_rd_gnt_i     (tag_rd_gnt[p]),
      .tag_rd_row_i     (tag_rd_row[p]),
      .utag_set_o       (utag_set[p]),
      .utag_row_i       (utag_row[p]),
      .utag_valid_i     (utag_valid[p]),
      .utag_train_o     (utag_train[p]),
      .utag_train_set_o (utag_train_set[p]),
      .utag_train_way_o (utag_train_way[p]),
      .utag_train_hash_o(utag_train_hash[p]),
      .state_set_o      (state_set[p]),
      .state_row_i      (state_row[p]),
      .plru_hit_o       (plru_hit[p]),
      .plru_hit_set_o   (plru_hit_set[p]),
      .plru_hit_way_o   (plru_hit_way[p]),
      .s1_req_o         (s1_req[p]),
      .s1_bank_o        (s1_bank[p]),
      .s1_row_o         (s1_row[p]),
      .s1_gnt_i         (s1_gnt[p]),
      .s1_rdata_i       (s1_rdata[p]),
      .s2_req_o         (s2_req[p]),
      .s2_bank_o        (s2_bank[p]),
      .s2_row_o         (s2_row[p]),
      .s2_gnt_i         (s2_gnt[p]),
      .s2_rdata_i       (s2_rdata[p]),
      .fwd_wpa_o        (fwd_wpa[p]),
      .fwd_mask_i       (fwd_mask[p]),
      .fwd_data_i       (fwd_data[p]),
      .miss_valid_o     (miss_valid[p]),
      .miss_req_o       (miss_req[p]),
      .miss_res_i       (miss_res[p]),
      .fill_valid_i     (fill_valid[p]),
      .fill_rsp_i       (fill_rsp[p]),
      .fill_stop_o      (fill_stop[p]),
      .notice_mark_i    (fill_notice_mark),
      .notice_clear_o   (pipe_notice_clear[p])
    );
  end

  // TAG ARRAY
  gl_tag_arr #(
    .Cfg(Cfg)
  ) u_tag_arr (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tag_rd_i         (tag_rd),
    .tag_rd_set_i     (tag_rd_set),
    .tag_rd_gnt_o     (tag_rd_gnt),
    .tag_rd_row_o     (tag_rd_row),
    .utag_set_i       (utag_set),
    .utag_row_o       (utag_row),
    .utag_valid_o     (utag_valid),
    .utag_train_i     (utag_train),
    .utag_train_set_i (utag_train_set),
    .utag_train_way_i (utag_train_way),
    .utag_train_hash_i(utag_train_hash),
    .state_set_i      (state_set),
    .state_row_o      (state_row),
    .plru_hit_i       (plru_hit),
    .plru_hit_set_i   (plru_hit_set),
    .plru_hit_way_i   (plru_hit_way),
    .sh_rd_i          (sh_rd),
    .sh_rd_set_i      (sh_rd_set),
    .sh_rd_row_o      (sh_rd_row),
    .row_wr_i         (row_wr),
    .row_wr_set_i     (row_wr_set),
    .row_wr_row_i     (row_wr_row),
    .state_wr_i       (state_wr),
    .state_wr_set_i   (state_wr_set),
    .state_wr_way_i   (state_wr_way),
    .state_wr_state_i (state_wr_state),
    .state_wr_owing_i (state_wr_owing),
    .utag_wr_i        (utag_wr),
    .utag_wr_set_i    (utag_wr_set),
    .utag_wr_way_i    (utag_wr_way),
    .utag_wr_hash_i   (utag_wr_hash),
    .plru_fill_i      (plru_fill),
    .plru_fill_set_i  (plru_fill_set),
    .plru_fill_way_i  (plru_fill_way),
    .plru_set_i       (plru_set),
    .plru_bits_o      (plru_bits),
    .coh_state_set_i  (coh_state_set),
    .coh_state_row_o  (coh_state_row),
    .coh_owing_row_o  (coh_owing_row)
  );

  // DATA ARRAY
  gl_data_arr #(
    .Cfg(Cfg)
  ) u_data_arr (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .s1_req_i   (s1_req),
    .s1_bank_i  (s1_bank),
    .s1_row_i   (s1_row),
    .s1_gnt_o   (s1_gnt),
    .s1_rdata_o (s1_rdata),
    .s2_req_i   (s2_req),
    .s2_bank_i  (s2_bank),
    .s2_row_i   (s2_row),
    .s2_gnt_o   (s2_gnt),
    .s2_rdata_o (s2_rdata),
    .st_req_i   (st_bank_req),
    .st_write_i (st_bank_write),
    .st_row_i   (st_bank_row),
    .st_sel_i   (st_bank_sel),
    .st_wdata_i (st_bank_wdata),
    .st_gnt_o   (st_bank_gnt),
    .st_rdata_o (st_bank_rdata),
    .amo_req_i  (amo_bank_req),
    .amo_bank_i (amo_bank),
    .amo_i      (amo_bank_access),
    .amo_gnt_o  (amo_bank_gnt),
    .amo_rdata_o(amo_bank_rdata),
    .coh_req_i  (coh_bank_req),
    .coh_write_i(coh_bank_write),
    .coh_row_i  (coh_bank_row),
    .coh_wdata_i(coh_bank_wdata),
    .coh_gnt_o  (coh_bank_gnt),
    .coh_rdata_o(coh_bank_rdata)
  );

  // MSHRS AND FILL BUFFER
  gl_mshr #(
    .Cfg(Cfg)
  ) u_mshr (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .miss_valid_i       (miss_valid),
    .miss_req_i         (miss_req),
    .miss_res_o         (miss_res),
    .perm_valid_i       (perm_valid),
    .perm_req_i         (perm_req),
    .perm_res_o         (perm_res),
    .perm_handover_i    (perm_handover),
    .vb_valid_i         (vb_valid),
    .vb_line_i          (vb_line),
    .ld_kill_valid_i    (ld_kill_valid_i),
    .ld_kill_i          (ld_kill_i),
    .fill_valid_o       (fill_valid),
    .fill_rsp_o         (fill_rsp),
    .fill_stop_i        (fill_stop),
    .notice_mark_i      (notice_mark),
    .notice_mark_o      (fill_notice_mark),
    .notice_hold_o      (fill_notice_hold),
    .req_valid_o        (mshr_req_valid),
    .req_flit_o         (mshr_req),
    .req_stop_i         (mshr_req_stop),
    .dat_valid_i        (mshr_dat_valid),
    .dat_flit_i         (mshr_dat),
    .dat_stop_o         (mshr_dat_stop),
    .dat_err_valid_i    (mshr_dat_err_valid),
    .dat_err_txn_i      (mshr_dat_err_txn),
    .dat_err_beat_i     (mshr_dat_err_beat),
    .comp_valid_i       (mshr_comp_valid),
    .comp_flit_i        (mshr_comp),
    .comp_stop_o        (mshr_comp_stop),
    .ack_valid_o        (mshr_ack_valid),
    .ack_flit_o         (mshr_ack),
    .ack_stop_i         (mshr_ack_stop),
    .inst_valid_o       (inst_valid),
    .inst_o             (inst),
    .inst_stop_i        (inst_stop),
    .inst_done_i        (inst_done),
    .inst_done_kind_i   (inst_done_kind),
    .inst_done_index_i  (inst_done_index),
    .inst_done_taken_i  (inst_done_taken),
    .fb_valid_o         (fb_valid),
    .fb_line_o          (fb_line),
    .fb_state_o         (fb_state),
    .fb_data_o          (fb_data),
    .fb_utag_o          (fb_utag),
    .fb_perm_o          (fb_perm),
    .fb_snoop_i         (fb_snoop),
    .fb_snoop_index_i   (fb_snoop_index),
    .fb_snoop_state_i   (fb_snoop_state),
    .mshr_valid_o       (mshr_valid),
    .mshr_line_o        (mshr_line),
    .mshr_upgrade_o     (mshr_upgrade),
    .upg_convert_i      (upg_convert),
    .upg_convert_index_i(upg_convert_index),
    .st_wake_o          (st_wake),
    .st_wake_err_o      (st_wake_err),
    .amo_wake_o         (amo_wake),
    .amo_wake_err_o     (amo_wake_err),
    .busy_o             (mshr_busy),
    .err_fill_o         (err_fill),
    .err_fill_line_o    (err_fill_line),
    .err_proto_o        (mshr_err_proto)
  );

  // EVICTION NOTICE ORDER
  // The pipes do not count fill answers still in the miss file, so their clear is held low
  // until the miss file has handed over every answer that a mark covers.
  assign notice_clear = pipe_notice_clear & {NumPipes{~fill_notice_hold}};

  // STATE PIPE
  gl_coh #(
    .Cfg(Cfg)
  ) u_coh (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .snp_valid_i        (coh_snp_valid),
    .snp_i              (coh_snp),
    .snp_stop_o         (coh_snp_stop),
    .rsp_valid_o        (coh_rsp_valid),
    .rsp_o              (coh_rsp),
    .rsp_stop_i         (coh_rsp_stop),
    .req_valid_o        (coh_req_valid),
    .req_o              (coh_req),
    .req_stop_i         (coh_req_stop),
    .req_count_i        (coh_req_count),
    .wb_valid_i         (coh_wb_valid),
    .wb_i               (coh_wb),
    .wb_stop_o          (coh_wb_stop),
    .dat_valid_o        (coh_dat_valid),
    .dat_o              (coh_dat),
    .dat_stop_i         (coh_dat_stop),
    .inst_valid_i       (inst_valid),
    .inst_i             (inst),
    .inst_stop_o        (inst_stop),
    .st_op_valid_i      (st_op_valid),
    .st_op_i            (st_op),
    .st_op_stop_o       (st_op_stop),
    .st_res_valid_o     (st_res_valid),
    .st_res_o           (st_res),
    .st_inst_room_i     (st_inst_room),
    .amo_op_valid_i     (amo_op_valid),
    .amo_op_i           (amo_op),
    .amo_op_stop_o      (amo_op_stop),
    .amo_res_valid_o    (amo_res_valid),
    .amo_res_o          (amo_res),
    .amo_wb_done_o      (amo_wb_done),
    .touch_valid_o      (touch_valid),
    .touch_line_o       (touch_line),
    .perm_valid_o       (perm_valid),
    .perm_req_o         (perm_req),
    .perm_handover_o    (perm_handover),
    .perm_res_i         (perm_res),
    .inst_done_o        (inst_done),
    .inst_done_kind_o   (inst_done_kind),
    .inst_done_index_o  (inst_done_index),
    .inst_done_taken_o  (inst_done_taken),
    .fb_valid_i         (fb_valid),
    .fb_line_i          (fb_line),
    .fb_state_i         (fb_state),
    .fb_data_i          (fb_data),
    .fb_utag_i          (fb_utag),
    .fb_perm_i          (fb_perm),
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
    .bank_req_o         (coh_bank_req),
    .bank_write_o       (coh_bank_write),
    .bank_row_o         (coh_bank_row),
    .bank_wdata_o       (coh_bank_wdata),
    .bank_gnt_i         (coh_bank_gnt),
    .bank_rdata_i       (coh_bank_rdata),
    .lock_valid_i       (lock_valid),
    .lock_line_i        (lock_line),
    .lock_way_i         (lock_way),
    .snp_wait_o         (snp_wait),
    .evn_valid_o        (evn_valid_o),
    .evn_o              (evn_o),
    .evn_stop_i         (evn_stop_i),
    .notice_mark_o      (notice_mark),
    .notice_clear_i     (notice_clear),
    .err_proto_o        (coh_err_proto)
  );

  // FABRIC PORT
  gl_fab #(
    .Cfg           (Cfg),
    .req_flit_t    (req_flit_t),
    .snp_flit_t    (snp_flit_t),
    .rsp_out_flit_t(rsp_out_flit_t),
    .rsp_in_flit_t (rsp_in_flit_t),
    .dat_out_flit_t(dat_out_flit_t),
    .dat_in_flit_t (dat_in_flit_t)
  ) u_fab (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .link_up_o           (link_up),
    .proto_err_o         (fab_err_proto),
    .mshr_req_valid_i    (mshr_req_valid),
    .mshr_req_i          (mshr_req),
    .mshr_req_stop_o     (mshr_req_stop),
    .mshr_ack_valid_i    (mshr_ack_valid),
    .mshr_ack_i          (mshr_ack),
    .mshr_ack_stop_o     (mshr_ack_stop),
    .mshr_comp_valid_o   (mshr_comp_valid),
    .mshr_comp_o         (mshr_comp),
    .mshr_comp_stop_i    (mshr_comp_stop),
    .mshr_dat_valid_o    (mshr_dat_valid),
    .mshr_dat_o          (mshr_dat),
    .mshr_dat_stop_i     (mshr_dat_stop),
    .mshr_dat_err_valid_o(mshr_dat_err_valid),
    .mshr_dat_err_txn_o  (mshr_dat_err_txn),
    .mshr_dat_err_beat_o (mshr_dat_err_beat),
    .coh_req_valid_i     (coh_req_valid),
    .coh_req_i           (coh_req),
    .coh_req_stop_o      (coh_req_stop),
    .coh_req_count_o     (coh_req_count),
    .coh_rsp_valid_i     (coh_rsp_valid),
    .coh_rsp_i           (coh_rsp),
    .coh_rsp_stop_o      (coh_rsp_stop),
    .coh_dat_valid_i     (coh_dat_valid),
    .coh_dat_i           (coh_dat),
    .coh_dat_stop_o      (coh_dat_stop),
    .coh_snp_valid_o     (coh_snp_valid),
    .coh_snp_o           (coh_snp),
    .coh_snp_stop_i      (coh_snp_stop),
    .coh_wb_valid_o      (coh_wb_valid),
    .coh_wb_o            (coh_wb),
    .coh_wb_stop_i       (coh_wb_stop),
    .link_req_o          (link_req_o),
    .link_ack_i          (link_ack_i),
    .req_valid_o         (req_valid_o),
    .req_flit_o          (req_flit_o),
    .req_credit_i        (req_credit_i),
    .snp_valid_i         (snp_valid_i),
    .snp_flit_i          (snp_flit_i),
    .snp_credit_o        (snp_credit_o),
    .rsp_out_valid_o     (rsp_out_valid_o),
    .rsp_out_flit_o      (rsp_out_flit_o),
    .rsp_out_credit_i    (rsp_out_credit_i),
    .rsp_in_valid_i      (rsp_in_valid_i),
    .rsp_in_flit_i       (rsp_in_flit_i),
    .rsp_in_credit_o     (rsp_in_credit_o),
    .dat_out_valid_o     (dat_out_valid_o),
    .dat_out_flit_o      (dat_out_flit_o),
    .dat_out_credit_i    (dat_out_credit_i),
    .dat_in_valid_i      (dat_in_valid_i),
    .dat_in_flit_i       (dat_in_flit_i),
    .dat_in_credit_o     (dat_in_credit_o)
  );

endmodule
