// State pipe T1: compare the set and the buffers, and decide the transition.
module gl_coh_decide
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type op_t = logic,
  parameter type dec_t = logic,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf,
  localparam int unsigned PlruW = NumWays - 1
) (
  input logic clk_i,
  input logic rst_ni,

  // FROM T0
  input logic take_i,
  input op_t  op_i,

  // SET READ
  input  logic      [NumWays-1:0][TagW-1:0] row_i,
  input  gl_moesi_e [NumWays-1:0]           state_row_i,
  input  logic      [NumWays-1:0]           owing_row_i,
  input  logic      [  PlruW-1:0]           plru_bits_i,
  output logic      [   SetW-1:0]           state_set_o,
  output logic      [   SetW-1:0]           plru_set_o,

  // BUFFERS, MSHRS AND LOCKS
  input logic      [   NumFb-1:0]            fb_valid_i,
  input logic      [   NumFb-1:0][LineW-1:0] fb_line_i,
  input gl_moesi_e [   NumFb-1:0]            fb_state_i,
  input logic      [   NumFb-1:0]            fb_filling_i,
  input logic      [   NumFb-1:0][ WayW-1:0] fb_way_i,
  input logic      [   NumFb-1:0]            fb_owes_i,
  input logic      [   NumVb-1:0]            vb_live_i,
  input logic      [   NumVb-1:0]            vb_valid_i,
  input logic      [   NumVb-1:0][LineW-1:0] vb_line_i,
  input logic      [   NumVb-1:0]            vb_pinned_i,
  input logic      [   NumVb-1:0][ WayW-1:0] vb_way_i,
  input logic      [ NumMshr-1:0]            mshr_valid_i,
  input logic      [ NumMshr-1:0][LineW-1:0] mshr_line_i,
  input logic      [ NumMshr-1:0]            mshr_upgrade_i,
  input logic      [NumLocks-1:0]            lock_valid_i,
  input logic      [NumLocks-1:0][LineW-1:0] lock_line_i,
  input logic      [NumLocks-1:0][ WayW-1:0] lock_way_i,
  input logic      [  NumSdb-1:0]            sdb_free_i,
  input logic      [  NumSdb-1:0]            sdb_first_i,
  input logic                                id_owed_i,       // the snoop's id has owed data

  // T2 OCCUPANCY
  input logic            t2_valid_i,
  input logic [SetW-1:0] t2_set_i,

  // OUTCOME
  output logic              t1_valid_o,
  output op_t               t1_op_o,
  output logic              bounce_o,      // same set as T2, back to T0
  output logic              advance_o,     // on to T2 with dec_o
  output logic              parks_o,       // snoop to a wait slot
  output logic              fill_retry_o,  // first pass found no victim
  output logic              pass2_back_o,  // second pass found owed data
  output logic              wbgo_back_o,   // WbGo pass met a lock or owed data
  output logic              drop_o,        // snoop dropped as a protocol error
  output logic              drop_err_o,    // registered drop_o
  output dec_t              dec_o,
  output logic [NumSdb-1:0] sdb_claim_o
);

  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1;
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1;
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1;
  localparam int unsigned WayIdxW = $clog2(NumWays);

  // SNOOP TABLE
  function automatic gl_moesi_e snoop_next(gl_moesi_e state, gl_snp_op_e op);
    if (op != SnpShared || state == MoesiI) return MoesiI;
    if (state == MoesiM || state == MoesiO) return MoesiO;
    return MoesiS;
  endfunction

  function automatic logic snoop_data(gl_moesi_e state, gl_snp_op_e op);
    return op != SnpInvalid && (state == MoesiM || state == MoesiO);
  endfunction

  // T1 REGISTER
  logic t1_valid_q;
  op_t  t1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) t1_q <= op_i;
  end

  assign t1_valid_o = t1_valid_q;
  assign t1_op_o = t1_q;
  assign bounce_o = t1_valid_q & t2_valid_i & t1_q.line[SetW-1:0] == t2_set_i;

  // COMPARES
  logic             [NumWays-1:0] hit_vec;
  // The allowed victims are read by the assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [NumWays-1:0] victim_allowed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           hit;
  logic             [   WayW-1:0] hit_way;
  gl_moesi_e                      hit_state;
  logic                           fb_hit;
  logic             [    FbW-1:0] fb_index;
  gl_moesi_e                      fb_state;
  logic                           vb_hit;
  logic             [    VbW-1:0] vb_index;
  logic                           upg_hit;
  logic             [  MshrW-1:0] upg_index;
  logic                           t1_locked;
  logic                           locked_st;
  logic                           mshr_hit;
  logic                           pin_hit;
  logic             [    VbW-1:0] pin_index;
  logic             [NumWays-1:0] way_pinned;
  logic             [NumWays-1:0] way_locked_st;
  logic                           maint_retry;
  gl_amo_res_kind_e               maint_res;
  logic                           maint_perm;
  logic                           maint_upgrade;
  logic                           maint_leave;
  logic                           maint_clean;
  logic                           maint_to_m;
  logic             [   WayW-1:0] maint_way;
  gl_moesi_e                      maint_old;
  gl_moesi_e                      maint_new;
  logic                           owe_hit;
  logic                           hit_owing;
  logic                           fb_held;
  logic                           fb_owe_hit;
  logic                           vb_held;
  logic                           victim_found;
  logic             [   WayW-1:0] victim_way;
  logic             [    FbW-1:0] t1_fb;
  logic                           t1_wait;
  logic                           t1_retry;
  logic                           t1_drop;
  logic             [ NumSdb-1:0] t1_sdb_claim;
  dec_t                           dec;

  assign t1_fb = t1_q.index[FbW-1:0];
  assign hit_owing = |(hit_vec & owing_row_i);
  assign state_set_o = t1_q.line[SetW-1:0];
  assign plru_set_o = t1_q.line[SetW-1:0];

  gl_coh_lookup #(
    .Cfg(Cfg)
  ) u_lookup (
    .line_i          (t1_q.line),
    .row_i           (row_i),
    .state_row_i     (state_row_i),
    .owing_row_i     (owing_row_i),
    .plru_bits_i     (plru_bits_i),
    .fb_valid_i      (fb_valid_i),
    .fb_line_i       (fb_line_i),
    .fb_state_i      (fb_state_i),
    .fb_filling_i    (fb_filling_i),
    .fb_way_i        (fb_way_i),
    .fb_owes_i       (fb_owes_i),
    .vb_live_i       (vb_live_i),
    .vb_valid_i      (vb_valid_i),
    .vb_line_i       (vb_line_i),
    .mshr_valid_i    (mshr_valid_i),
    .mshr_line_i     (mshr_line_i),
    .mshr_upgrade_i  (mshr_upgrade_i),
    .lock_valid_i    (lock_valid_i),
    .lock_line_i     (lock_line_i),
    .lock_way_i      (lock_way_i),
    .vb_pinned_i     (vb_pinned_i),
    .vb_way_i        (vb_way_i),
    .hit_vec_o       (hit_vec),
    .hit_o           (hit),
    .hit_way_o       (hit_way),
    .hit_state_o     (hit_state),
    .fb_hit_o        (fb_hit),
    .fb_index_o      (fb_index),
    .fb_state_o      (fb_state),
    .vb_hit_o        (vb_hit),
    .vb_index_o      (vb_index),
    .upg_hit_o       (upg_hit),
    .upg_index_o     (upg_index),
    .locked_o        (t1_locked),
    .locked_st_o     (locked_st),
    .mshr_hit_o      (mshr_hit),
    .pin_hit_o       (pin_hit),
    .pin_index_o     (pin_index),
    .way_pinned_o    (way_pinned),
    .way_locked_st_o (way_locked_st),
    .owe_hit_o       (owe_hit),
    .fb_held_o       (fb_held),
    .fb_owe_hit_o    (fb_owe_hit),
    .vb_held_o       (vb_held),
    .victim_found_o  (victim_found),
    .victim_way_o    (victim_way),
    .victim_allowed_o(victim_allowed)
  );

  gl_coh_maint u_maint (
    .amo_i          (t1_q.kind == OpAmo),
    .kind_i         (t1_q.amo),
    .write_i        (t1_q.write),
    .sc_i           (t1_q.sc),
    .way_i          (t1_q.way),
    .hit_i          (hit),
    .hit_way_i      (hit_way),
    .hit_state_i    (hit_state),
    .hit_owing_i    (hit_owing),
    .owe_hit_i      (owe_hit),
    .fb_held_i      (fb_held),
    .vb_held_i      (vb_held),
    .mshr_hit_i     (mshr_hit),
    .locked_i       (t1_locked),
    .locked_st_i    (locked_st),
    .pin_hit_i      (pin_hit),
    .way_state_i    (state_row_i[t1_q.way]),
    .way_owing_i    (owing_row_i[t1_q.way[WayIdxW-1:0]]),
    .way_locked_st_i(way_locked_st[t1_q.way[WayIdxW-1:0]]),
    .way_pinned_i   (way_pinned[t1_q.way[WayIdxW-1:0]]),
    .retry_o        (maint_retry),
    .res_o          (maint_res),
    .perm_o         (maint_perm),
    .upgrade_o      (maint_upgrade),
    .leave_o        (maint_leave),
    .clean_o        (maint_clean),
    .to_m_o         (maint_to_m),
    .way_o          (maint_way),
    .old_state_o    (maint_old),
    .new_state_o    (maint_new)
  );

  // DECISION
  always_comb begin
    dec          = '0;
    t1_wait      = 1'b0;
    t1_retry     = 1'b0;
    t1_drop      = 1'b0;
    t1_sdb_claim = '0;
    dec.hit      = hit;
    dec.way      = hit_way;
    dec.fb       = t1_fb;
    dec.mshr     = upg_index;

    case (t1_q.kind)
      // A snoop on a line that owes data, or with the id of owed data, breaks
      // H6 and is dropped. Otherwise a way, then the fill buffer, then the
      // victim buffer answers.
      OpSnoop: begin
        dec.old_state = MoesiI;
        if (owe_hit || fb_owe_hit || id_owed_i) begin
          t1_drop = 1'b1;
        end else if (t1_locked) begin
          t1_wait = 1'b1;
        end else if (hit) begin
          dec.old_state = hit_state;
        end else if (fb_hit) begin
          dec.fb_hit    = 1'b1;
          dec.fb        = fb_index;
          dec.old_state = fb_state;
        end else if (vb_hit) begin
          dec.vb_hit = 1'b1;
          dec.vb     = vb_index;
        end
        dec.new_state = snoop_next(dec.old_state, t1_q.snp);
        dec.data = snoop_data(dec.old_state, t1_q.snp) |
            (vb_hit & ~hit & ~fb_hit & t1_q.snp != SnpInvalid);
        dec.convert = hit & upg_hit & dec.new_state == MoesiI;
        dec.pin_hit = hit & pin_hit & ~t1_wait;
        dec.pin = pin_index;

        // data goes to a free snoop data buffer line, or stays where it is
        if (dec.data && !dec.vb_hit && !t1_wait && !t1_drop) begin
          if (|sdb_free_i) begin
            dec.to_sdb = 1'b1;
            for (int unsigned s = 0; s < NumSdb; s++) begin
              if (sdb_first_i[s]) dec.sdb = SdbW'(s);
            end
            t1_sdb_claim = sdb_first_i;
          end else begin
            dec.owe = 1'b1;
          end
        end
      end

      OpFill: begin
        if (fb_owes_i[t1_fb] || (fb_state_i[t1_fb] != MoesiI && !victim_found)) begin
          t1_retry = 1'b1;
        end else if (fb_state_i[t1_fb] == MoesiI) begin
          dec.drop = 1'b1;
        end else begin
          dec.way       = victim_way;
          dec.old_state = state_row_i[victim_way];
        end
      end

      // A snoop may have left owed data in the line since admission. A store
      // or atomic waiting on the fill is granted on E or M and handed to an
      // Upgrade on S or O.
      OpFillDone: begin
        t1_retry      = fb_owes_i[t1_fb];
        dec.way       = fb_way_i[t1_fb];
        dec.new_state = fb_state_i[t1_fb];
        if (t1_q.perm.valid) begin
          if (fb_state_i[t1_fb] == MoesiE || fb_state_i[t1_fb] == MoesiM) begin
            dec.grant = 1'b1;
            if (t1_q.write) dec.new_state = MoesiM;
          end else if (fb_state_i[t1_fb] != MoesiI) begin
            dec.perm    = 1'b1;
            dec.upgrade = 1'b1;
          end
        end
      end

      OpUpgrade: begin
        dec.old_state = hit_state;
        dec.new_state = MoesiM;
        dec.grant     = t1_q.perm.valid & hit;
      end

      OpOwed: begin
        dec.way       = t1_q.way;
        dec.old_state = state_row_i[t1_q.way];
        dec.new_state = state_row_i[t1_q.way];
        dec.fb        = t1_q.index[FbW-1:0];
      end

      // E or M grants, S or O upgrades, an absent line asks for a unique copy
      OpStore: begin
        dec.st_res = StRetry;
        if (!t1_locked && hit && !hit_owing) begin
          if (hit_state == MoesiE || hit_state == MoesiM) begin
            dec.st_res    = StGrant;
            dec.old_state = hit_state;
            dec.new_state = MoesiM;
          end else if (!pin_hit) begin
            dec.perm    = 1'b1;
            dec.upgrade = 1'b1;
          end
        end else if (!t1_locked && !owe_hit && !fb_held && !vb_held) begin
          dec.perm = 1'b1;
        end
      end

      OpAmo, OpWbGo: begin
        t1_retry      = maint_retry;
        dec.amo_res   = maint_res;
        dec.perm      = maint_perm;
        dec.upgrade   = maint_upgrade;
        dec.leave     = maint_leave;
        dec.clean     = maint_clean;
        dec.to_m      = maint_to_m;
        dec.way       = maint_way;
        dec.old_state = maint_old;
        dec.new_state = maint_new;
      end

      default: ;
    endcase
  end

  assign dec_o        = dec;

  // OUTCOME
  assign advance_o    = t1_valid_q & ~bounce_o & ~t1_wait & ~t1_retry & ~t1_drop;
  assign parks_o      = t1_valid_q & ~bounce_o & t1_wait;
  assign drop_o       = t1_valid_q & ~bounce_o & t1_drop;
  assign fill_retry_o = t1_valid_q & ~bounce_o & t1_retry & t1_q.kind == OpFill;
  assign pass2_back_o = t1_valid_q & ~bounce_o & t1_retry & t1_q.kind == OpFillDone;
  assign wbgo_back_o  = t1_valid_q & ~bounce_o & t1_retry & t1_q.kind == OpWbGo;
  assign sdb_claim_o  = t1_valid_q & ~bounce_o & t1_q.kind == OpSnoop ? t1_sdb_claim : '0;

  // PROTOCOL ERROR
  logic drop_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_err_q <= 1'b0;
    end else begin
      drop_err_q <= drop_o;
    end
  end

  assign drop_err_o = drop_err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // A second pass may have been admitted without a row read.
  logic t1_row_read;

  assign t1_row_read = t1_valid_q & t1_q.kind != OpFillDone;

  a_one_way_per_line :
  assert property (disable iff (!rst_ni) t1_row_read |-> $onehot0(hit_vec));

  a_way_or_fill_buffer :
  assert property (disable iff (!rst_ni) t1_valid_q & t1_q.kind == OpSnoop |-> !(hit && fb_hit));

  a_fill_not_held :
  assert property (disable iff (!rst_ni) t1_valid_q & t1_q.kind == OpFill |-> !hit);

  a_upgrade_held :
  assert property (disable iff (!rst_ni)
                   t1_valid_q & t1_q.kind == OpUpgrade
                   |-> hit && (hit_state == MoesiS || hit_state == MoesiO));

  // A grant needs E or M, no lock or hold window and no owed data, checked
  // here against the inputs rather than the lookup.
  logic store_grant;
  logic store_line_locked;
  logic store_way_owing;

  assign store_grant = advance_o & t1_q.kind == OpStore & dec.st_res == StGrant & ~dec.perm;

  always_comb begin
    store_line_locked = 1'b0;
    for (int unsigned l = 0; l < NumLocks; l++) begin
      store_line_locked |= lock_valid_i[l] && lock_line_i[l] == t1_q.line;
    end
    store_way_owing = 1'b0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      store_way_owing |= owing_row_i[w] && row_i[w] == t1_q.line[LineW-1:SetW];
    end
  end

  a_store_grant_unique :
  assert property (disable iff (!rst_ni)
                   store_grant
                   |-> row_i[dec.way] == t1_q.line[LineW-1:SetW]
                       && (state_row_i[dec.way] == MoesiE || state_row_i[dec.way] == MoesiM));

  a_store_grant_free :
  assert property (disable iff (!rst_ni) store_grant |-> !store_line_locked && !store_way_owing);

  a_victim_allowed :
  assert property (disable iff (!rst_ni)
                   advance_o & t1_q.kind == OpFill & ~dec.drop
                   |-> ((victim_allowed >> dec.way) & NumWays'(1)) != '0);

  // a first pass never takes a pinned way
  a_victim_not_pinned :
  assert property (disable iff (!rst_ni)
                   advance_o & t1_q.kind == OpFill & ~dec.drop
                   |-> ((way_pinned >> dec.way) & NumWays'(1)) == '0);

  // the WbGo pass finds its line dirty in the pinned way
  a_wbgo_pinned :
  assert property (disable iff (!rst_ni)
                   advance_o & t1_q.kind == OpWbGo
                   |-> row_i[t1_q.way] == t1_q.line[LineW-1:SetW]
                       && (state_row_i[t1_q.way] == MoesiM || state_row_i[t1_q.way] == MoesiO)
                       && ((way_pinned >> t1_q.way) & NumWays'(1)) != '0);

  // an atomic grant has the line in E or M with no store lock and no owed data
  a_amo_grant_unique :
  assert property (disable iff (!rst_ni)
                   advance_o & t1_q.kind == OpAmo & dec.amo_res == AmoResGrant & ~dec.perm
                   |-> row_i[dec.way] == t1_q.line[LineW-1:SetW]
                       && (state_row_i[dec.way] == MoesiE || state_row_i[dec.way] == MoesiM)
                       && !store_way_owing && !locked_st);

  // a line leaves by CBO or walk only when no store lock or owed data holds it
  a_leave_free :
  assert property (disable iff (!rst_ni)
                   advance_o & t1_q.kind == OpAmo & dec.leave
                   |-> !owing_row_i[dec.way[WayIdxW-1:0]] && state_row_i[dec.way] != MoesiI
                       && ((way_locked_st >> dec.way) & NumWays'(1)) == '0
                       && ((way_pinned >> dec.way) & NumWays'(1)) == '0);

  // an atomic op never waits in a slot
  a_amo_never_parks :
  assert property (disable iff (!rst_ni) parks_o |-> t1_q.kind == OpSnoop);

  a_drop_snoop_only :
  assert property (disable iff (!rst_ni) drop_o |-> t1_q.kind == OpSnoop && sdb_claim_o == '0);
`endif

endmodule
