// State pipe T2: tag and state writes, buffer requests and messages.
module gl_coh_write
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type op_t = logic,
  parameter type dec_t = logic,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf,
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1,
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1,
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // FROM T1
  input logic                         advance_i,
  input op_t                          op_i,
  input dec_t                         dec_i,
  input logic [NumWays-1:0][TagW-1:0] row_i,

  // FILL BUFFER MICRO-TAGS AND MSHR ANSWER
  input logic         [NumFb-1:0][UtagW-1:0] fb_utag_i,
  input gl_miss_res_e                        perm_res_i,

  // T2 OCCUPANCY
  output logic            t2_valid_o,
  output logic [SetW-1:0] t2_set_o,
  output logic            row_write_o,
  output logic            owed_done_o,  // owed read-out in T2, of snoop snp_id_o

  // TAG ARRAY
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

  // INSTALLS, FILL BUFFER AND MSHRS
  output logic                      inst_done_o,
  output gl_inst_kind_e             inst_done_kind_o,
  output logic          [MshrW-1:0] inst_done_index_o,
  output logic                      inst_done_taken_o,    // target granted or handed over
  output logic                      amo_wait_write_o,     // the op that got AmoResWait writes
  output logic                      fill_written_o,       // first pass
  output logic                      resv_done_o,          // first pass or upgrade, REQ slot used
  output logic                      fill_drop_o,
  output logic                      fill_done_o,          // second pass
  output logic          [  FbW-1:0] fill_index_o,
  output logic          [ WayW-1:0] fill_way_o,
  output logic                      fb_snoop_o,
  output logic          [MshrW-1:0] fb_snoop_index_o,
  output gl_moesi_e                 fb_snoop_state_o,
  output logic                      upg_convert_o,
  output logic          [MshrW-1:0] upg_convert_index_o,
  output logic                      upg_lost_o,           // Comp for a line no longer in S or O

  // STORE PERMISSION
  output logic         st_res_valid_o,
  output gl_st_res_t   st_res_o,
  output logic         perm_valid_o,
  output gl_miss_req_t perm_req_o,
  output logic         perm_handover_o, // the Upgrade of an install for its target

  // ATOMIC UNIT
  output logic                    amo_res_valid_o,
  output gl_amo_res_t             amo_res_o,
  output logic                    touch_valid_o,
  output logic        [LineW-1:0] touch_line_o,

  // MESSAGES
  output logic                         rsp_push_o,
  output gl_rsp_out_flit_t             rsp_flit_o,
  output logic                         req_valid_o,
  output gl_req_flit_t                 req_o,
  output logic                         notice_push_o,
  output logic             [LineW-1:0] notice_line_o,
  output gl_evn_cause_e                notice_cause_o,

  // BUFFERS
  output logic [   VbW-1:0] vb_o,               // reserved victim buffer line
  output logic              vb_alloc_o,
  output logic [ LineW-1:0] vb_alloc_line_o,
  output logic              vb_alloc_clean_o,   // WriteClean entry, pins its way
  output logic [  WayW-1:0] vb_alloc_way_o,
  output logic              pin_stale_o,        // snoop took a pinned line
  output logic [   VbW-1:0] pin_stale_index_o,
  output logic              wbgo_done_o,        // WbGo pass in T2, entry vb_o
  output logic              vb_unused_o,        // no dirty victim, line given back
  output logic              vb_snoop_o,
  output logic [   VbW-1:0] vb_snoop_index_o,
  output logic [SnpIdW-1:0] snp_id_o,
  output logic              snp_data_o,
  output logic              bq_push_o,
  output logic              bq_vict_o,
  output logic              bq_rdvb_o,          // read into the victim buffer only
  output logic              bq_snoop_o,
  output logic [  RowW-1:0] bq_row_o,
  output logic [ MshrW-1:0] bq_fb_o,
  output logic              sdb_read_o,
  output logic              sdb_copy_o,
  output logic [  SdbW-1:0] sdb_index_o,
  output logic [   FbW-1:0] sdb_copy_fb_o,
  output logic              owed_set_o,         // snoop in T2 leaves its data owed
  output logic              owed_in_fb_o,
  output logic [  RowW-1:0] owed_row_o,
  output logic [   FbW-1:0] owed_fb_o
);

  // T2 REGISTER
  logic                         t2_valid_q;
  // The snoop type is decided on in T1 and not needed in T2.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                          t2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dec_t                         t2_dec_q;
  logic [NumWays-1:0][TagW-1:0] t2_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_valid_q <= 1'b0;
    end else begin
      t2_valid_q <= advance_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      t2_q     <= op_i;
      t2_dec_q <= dec_i;
      t2_row_q <= row_i;
    end
  end

  logic [ SetW-1:0] t2_set;
  logic [ RowW-1:0] t2_row_addr;
  logic [LineW-1:0] victim_line;
  logic             t2_fill;
  logic             t2_snoop;
  logic             t2_owed;
  logic             t2_store;
  logic             t2_amo;
  logic             t2_wbgo;
  logic             t2_resv;  // atomic op holding a victim buffer line and a REQ slot
  logic             t2_leave;
  logic             leave_dirty;
  logic             t2_clean;
  logic             victim_valid;
  logic             victim_dirty;
  logic             t2_grant;  // install grants its store or atomic target
  logic             t2_handover;  // install sends the target's Upgrade

  assign t2_set = t2_q.line[SetW-1:0];
  assign t2_row_addr = {t2_set, t2_dec_q.way};
  assign victim_line = {t2_row_q[t2_dec_q.way], t2_set};
  assign t2_fill = t2_valid_q & t2_q.kind == OpFill & ~t2_dec_q.drop;
  assign t2_snoop = t2_valid_q & t2_q.kind == OpSnoop;
  assign t2_owed = t2_valid_q & t2_q.kind == OpOwed;
  assign t2_store = t2_valid_q & t2_q.kind == OpStore;
  assign t2_amo = t2_valid_q & t2_q.kind == OpAmo;
  assign t2_wbgo = t2_valid_q & t2_q.kind == OpWbGo;
  assign t2_resv = t2_amo & t2_q.amo != AmoOpUnique;
  assign t2_leave = t2_amo & t2_dec_q.leave;
  assign leave_dirty = t2_leave & (t2_dec_q.old_state == MoesiM | t2_dec_q.old_state == MoesiO);
  assign t2_clean = t2_amo & t2_dec_q.clean;
  assign victim_valid = t2_fill & t2_dec_q.old_state != MoesiI;
  assign t2_grant = t2_valid_q & t2_dec_q.grant;
  assign t2_handover = t2_valid_q & t2_q.kind == OpFillDone & t2_dec_q.perm;
  assign victim_dirty = t2_fill & (t2_dec_q.old_state == MoesiM | t2_dec_q.old_state == MoesiO);

  assign t2_valid_o = t2_valid_q;
  assign t2_set_o = t2_set;
  assign row_write_o = t2_fill;
  assign owed_done_o = t2_owed;

  // TAG ROW
  // the T1 read with the new tag in the victim way
  always_comb begin
    row_wr_row_o = t2_row_q;
    row_wr_row_o[t2_dec_q.way] = t2_q.line[LineW-1:SetW];
  end

  assign row_wr_o = t2_fill;
  assign row_wr_set_o = t2_set;

  // LINE STATE
  // The victim goes to I here, before the fill data is written.
  logic store_to_m;

  assign store_to_m = ~t2_dec_q.perm & t2_dec_q.st_res == StGrant & t2_dec_q.old_state == MoesiE;
  assign state_wr_set_o = t2_set;
  assign state_wr_way_o = t2_dec_q.way;
  assign state_wr_o = t2_valid_q & (t2_q.kind == OpSnoop ? t2_dec_q.hit
                                  : t2_q.kind == OpOwed ? ~t2_q.in_fb
                                  : t2_q.kind == OpStore ? store_to_m
                                  : t2_q.kind == OpAmo ? t2_dec_q.leave | t2_dec_q.to_m
                                  : ~t2_dec_q.drop);
  assign state_wr_state_o = t2_q.kind == OpFill ? MoesiI : t2_dec_q.new_state;
  assign state_wr_owing_o = t2_snoop & t2_dec_q.owe;

  // MICRO-TAG AND PSEUDO-LRU
  assign utag_wr_o = t2_valid_q & t2_q.kind == OpFillDone;
  assign utag_wr_set_o = t2_set;
  assign utag_wr_way_o = t2_dec_q.way;
  assign utag_wr_hash_o = fb_utag_i[t2_q.index[FbW-1:0]];
  assign plru_fill_o = utag_wr_o;
  assign plru_fill_set_o = t2_set;
  assign plru_fill_way_o = t2_dec_q.way;

  // STORE RESULT
  // The MSHRs answer a permission miss in the same cycle.
  assign st_res_valid_o = t2_store | t2_grant & ~t2_q.perm.amo;
  assign perm_valid_o = (t2_store | t2_amo) & t2_dec_q.perm | t2_handover;

  always_comb begin
    st_res_o       = '0;
    st_res_o.kind  = t2_dec_q.st_res;
    st_res_o.entry = t2_q.entry;
    st_res_o.way   = t2_dec_q.way;
    if (t2_dec_q.perm) st_res_o.kind = perm_res_i == MissRetry ? StRetry : StWait;
    if (t2_grant) begin
      st_res_o.kind    = StGrant;
      st_res_o.entry   = t2_q.perm.entry;
      st_res_o.install = 1'b1;
    end
  end

  // Stores carry no virtual address, so the micro-tag comes from the PA.
  always_comb begin
    perm_req_o = '0;
    perm_req_o.line = t2_q.line;
    perm_req_o.unique_req = 1'b1;
    perm_req_o.upgrade = t2_dec_q.upgrade;
    perm_req_o.utag = utag_hash(t2_q.line[SetW+:VpnW]);
    perm_req_o.tgt.kind = t2_q.kind == OpAmo | t2_q.perm.amo ? TgtAmo : TgtStore;
    perm_req_o.tgt.id     = t2_q.kind == OpAmo | t2_q.perm.amo ? '0
                          : LdIdW'(t2_q.kind == OpFillDone ? t2_q.perm.entry : t2_q.entry);
  end

  // ATOMIC RESULT
  assign amo_res_valid_o = t2_amo | t2_grant & t2_q.perm.amo;

  always_comb begin
    amo_res_o      = '0;
    amo_res_o.kind = t2_dec_q.amo_res;
    amo_res_o.way  = t2_dec_q.way;
    if (t2_dec_q.perm) amo_res_o.kind = perm_res_i == MissRetry ? AmoResRetry : AmoResWait;
    if (t2_grant) begin
      amo_res_o.kind    = AmoResGrant;
      amo_res_o.install = 1'b1;
    end
  end

  // The MSHR target of the atomic unit carries no write bit, so the install
  // takes it from here.
  logic amo_wait_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_wait_write_q <= 1'b0;
    end else if (t2_amo & t2_dec_q.perm & perm_res_i != MissRetry) begin
      amo_wait_write_q <= t2_q.write;
    end
  end

  assign amo_wait_write_o = amo_wait_write_q;

  // a snoop on the line, or the line leaving a way
  assign touch_valid_o = t2_snoop | victim_valid | t2_leave;
  assign touch_line_o = victim_valid | t2_leave ? victim_line : t2_q.line;

  // INSTALL PASSES
  assign inst_done_o = t2_valid_q & (t2_q.kind == OpFillDone | t2_q.kind == OpUpgrade
                                     | (t2_q.kind == OpFill & t2_dec_q.drop));
  assign inst_done_kind_o = t2_q.kind == OpUpgrade ? InstUpgrade : InstFill;
  assign inst_done_taken_o = t2_grant | t2_handover & perm_res_i != MissRetry;
  assign perm_handover_o = t2_handover;
  assign inst_done_index_o = t2_q.index;
  assign fill_written_o = t2_valid_q & t2_q.kind == OpFill;
  assign resv_done_o = t2_valid_q & (t2_q.kind == OpFill | t2_q.kind == OpUpgrade) | t2_resv;
  assign fill_drop_o = t2_dec_q.drop;
  assign fill_done_o = t2_valid_q & t2_q.kind == OpFillDone;
  assign fill_index_o = t2_q.index[FbW-1:0];
  assign fill_way_o = t2_dec_q.way;
  assign upg_lost_o = t2_valid_q & t2_q.kind == OpUpgrade & ~t2_dec_q.hit;

  // SNOOP UPDATES
  assign fb_snoop_o = t2_snoop & t2_dec_q.fb_hit;
  assign fb_snoop_index_o = MshrW'(t2_dec_q.fb);
  assign fb_snoop_state_o = t2_dec_q.new_state;
  assign upg_convert_o = t2_snoop & t2_dec_q.convert;
  assign upg_convert_index_o = t2_dec_q.mshr;

  // SNOOP RESPONSE
  assign rsp_push_o = t2_snoop;
  assign rsp_flit_o = '{
          op: RspSnpResp,
          id: t2_q.snp_id,
          state: t2_dec_q.new_state,
          data: t2_dec_q.data
      };

  // WRITEBACK OR EVICT
  // A CBO or walk step sends the line out as a first pass sends its victim.
  assign req_valid_o = victim_valid | t2_leave | t2_clean;
  always_comb begin
    req_o      = '0;
    req_o.line = victim_line;
    req_o.op   = victim_dirty | leave_dirty ? ReqWriteBack : t2_clean ? ReqWriteClean : ReqEvict;
    req_o.txn  = victim_dirty | leave_dirty | t2_clean ? {1'b1, (TxnW - 1)'(t2_q.vb)} : '0;
  end

  // EVICTION NOTICE
  // for lines that leave a way or the fill buffer
  assign notice_push_o = victim_valid | t2_leave | (t2_snoop & (t2_dec_q.hit | t2_dec_q.fb_hit)
                                                    & t2_dec_q.old_state != MoesiI
                                                    & t2_dec_q.new_state == MoesiI);
  assign notice_line_o = victim_valid | t2_leave ? victim_line : t2_q.line;
  assign notice_cause_o = victim_valid ? EvnReplace : t2_leave ? EvnMaint : EvnSnoop;

  // VICTIM AND SNOOP DATA BUFFERS
  assign vb_o = t2_q.vb;
  assign vb_alloc_o = victim_dirty | leave_dirty | t2_clean;
  assign vb_alloc_line_o = victim_line;
  assign vb_alloc_clean_o = t2_clean;
  assign vb_alloc_way_o = t2_dec_q.way;
  // An upgrade took a victim buffer line and a REQ slot at T0, like every
  // install from the MSHRs, and gives both back here unused.
  assign vb_unused_o = t2_valid_q & (t2_q.kind == OpFill & ~victim_dirty | t2_q.kind == OpUpgrade)
                     | t2_resv & ~leave_dirty & ~t2_clean;
  assign pin_stale_o = t2_snoop & t2_dec_q.pin_hit & t2_dec_q.new_state == MoesiI;
  assign pin_stale_index_o = t2_dec_q.pin;
  assign wbgo_done_o = t2_wbgo;
  assign vb_snoop_o = t2_snoop & t2_dec_q.vb_hit;
  assign vb_snoop_index_o = t2_dec_q.vb;
  assign snp_id_o = t2_q.snp_id;
  assign snp_data_o = t2_dec_q.data;

  assign bq_push_o = t2_fill | (t2_snoop & t2_dec_q.to_sdb & t2_dec_q.hit) | (t2_owed & ~t2_q.in_fb)
                   | leave_dirty | t2_wbgo;
  assign bq_vict_o = victim_dirty;
  assign bq_rdvb_o = leave_dirty | t2_wbgo;
  assign bq_snoop_o = ~t2_fill & ~bq_rdvb_o;
  assign bq_row_o = t2_owed ? {t2_set, t2_q.way} : t2_row_addr;
  assign bq_fb_o = t2_q.index;
  assign sdb_read_o = (t2_snoop & t2_dec_q.to_sdb & t2_dec_q.hit) | (t2_owed & ~t2_q.in_fb);
  assign sdb_copy_o = (t2_snoop & t2_dec_q.to_sdb & ~t2_dec_q.hit) | (t2_owed & t2_q.in_fb);
  assign sdb_index_o = t2_owed ? t2_q.sdb : t2_dec_q.sdb;
  assign sdb_copy_fb_o = t2_dec_q.fb;

  // OWED DATA SLOT OF A SNOOP
  assign owed_set_o = t2_snoop & t2_dec_q.owe;
  assign owed_in_fb_o = t2_dec_q.fb_hit;
  assign owed_row_o = t2_row_addr;
  assign owed_fb_o = t2_dec_q.fb;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // an install with a waiting store or atomic grants it whenever its line is writable
  a_install_grants :
  assert property (disable iff (!rst_ni)
                   t2_valid_q && t2_q.perm.valid
                   && (t2_q.kind == OpUpgrade && t2_dec_q.hit
                       || t2_q.kind == OpFillDone
                          && (t2_dec_q.new_state == MoesiE || t2_dec_q.new_state == MoesiM))
                   |-> t2_grant);

  // and hands it to an Upgrade when the line is shared
  a_install_hands_over :
  assert property (disable iff (!rst_ni)
                   t2_valid_q && t2_q.perm.valid && t2_q.kind == OpFillDone
                   && (t2_dec_q.new_state == MoesiS || t2_dec_q.new_state == MoesiO)
                   |-> t2_handover && t2_dec_q.upgrade);

  a_grant_only_install :
  assert property (disable iff (!rst_ni)
                   t2_grant |-> t2_q.perm.valid && (t2_q.kind == OpFillDone || t2_q.kind == OpUpgrade));

  a_grant_writes_m :
  assert property (disable iff (!rst_ni)
                   t2_grant && t2_q.write |-> state_wr_o && state_wr_state_o == MoesiM);

  // a WriteClean or a dirty line leaving has a dirty line to send
  a_clean_dirty :
  assert property (disable iff (!rst_ni)
                   t2_clean |-> t2_dec_q.old_state == MoesiM || t2_dec_q.old_state == MoesiO);

  a_amo_one_message :
  assert property (disable iff (!rst_ni) !(t2_clean && t2_leave));

  // the WbGo pass writes E from M and S from O
  a_wbgo_state :
  assert property (disable iff (!rst_ni)
                   t2_wbgo
                   |-> (t2_dec_q.old_state == MoesiM && t2_dec_q.new_state == MoesiE)
                       || (t2_dec_q.old_state == MoesiO && t2_dec_q.new_state == MoesiS));

  // only an atomic op that reserved a victim buffer line allocates one
  a_amo_alloc_reserved :
  assert property (disable iff (!rst_ni) t2_amo & vb_alloc_o |-> t2_resv);
`endif

endmodule
