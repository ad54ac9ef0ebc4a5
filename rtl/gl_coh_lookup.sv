// T1 compares of the state pipe: ways, fill and victim buffers, MSHRs, victim choice.
module gl_coh_lookup
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned PlruW = NumWays - 1,
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1,
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1
) (
  input logic [LineW-1:0] line_i,

  // SET READ IN T1
  input logic      [NumWays-1:0][TagW-1:0] row_i,
  input gl_moesi_e [NumWays-1:0]           state_row_i,
  input logic      [NumWays-1:0]           owing_row_i,
  input logic      [  PlruW-1:0]           plru_bits_i,

  // BUFFERS AND MSHRS
  input logic      [   NumFb-1:0]            fb_valid_i,
  input logic      [   NumFb-1:0][LineW-1:0] fb_line_i,
  input gl_moesi_e [   NumFb-1:0]            fb_state_i,
  input logic      [   NumFb-1:0]            fb_filling_i,    // its way is taken
  input logic      [   NumFb-1:0][ WayW-1:0] fb_way_i,
  input logic      [   NumFb-1:0]            fb_owes_i,       // owes snoop data
  input logic      [   NumVb-1:0]            vb_live_i,
  input logic      [   NumVb-1:0]            vb_valid_i,      // stale lines too
  input logic      [   NumVb-1:0][LineW-1:0] vb_line_i,
  input logic      [ NumMshr-1:0]            mshr_valid_i,
  input logic      [ NumMshr-1:0][LineW-1:0] mshr_line_i,
  input logic      [ NumMshr-1:0]            mshr_upgrade_i,
  input logic      [NumLocks-1:0]            lock_valid_i,
  input logic      [NumLocks-1:0][LineW-1:0] lock_line_i,
  input logic      [NumLocks-1:0][ WayW-1:0] lock_way_i,
  input logic      [   NumVb-1:0]            vb_pinned_i,     // WriteClean entry pins its way
  input logic      [   NumVb-1:0][ WayW-1:0] vb_way_i,

  // RESULTS
  output logic      [NumWays-1:0] hit_vec_o,
  output logic                    hit_o,
  output logic      [   WayW-1:0] hit_way_o,
  output gl_moesi_e               hit_state_o,
  output logic                    fb_hit_o,
  output logic      [    FbW-1:0] fb_index_o,
  output gl_moesi_e               fb_state_o,
  output logic                    vb_hit_o,
  output logic      [    VbW-1:0] vb_index_o,
  output logic                    upg_hit_o,
  output logic      [  MshrW-1:0] upg_index_o,
  output logic                    locked_o,
  output logic                    locked_st_o,      // by a store buffer slot
  output logic                    mshr_hit_o,       // an MSHR is open for the line
  output logic                    pin_hit_o,
  output logic      [    VbW-1:0] pin_index_o,
  output logic      [NumWays-1:0] way_pinned_o,
  output logic      [NumWays-1:0] way_locked_st_o,
  output logic                    owe_hit_o,        // a way owes the line's data
  output logic                    fb_held_o,        // in any granted state
  output logic                    fb_owe_hit_o,     // a fill buffer line of the line owes data
  output logic                    vb_held_o,        // stale or not
  output logic                    victim_found_o,
  output logic      [   WayW-1:0] victim_way_o,
  output logic      [NumWays-1:0] victim_allowed_o
);

  localparam int unsigned Levels = $clog2(NumWays);

  function automatic logic [WayW-1:0] onehot_index(logic [NumWays-1:0] onehot);
    logic [WayW-1:0] index;
    index = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (onehot[w]) index |= WayW'(w);
    end
    return index;
  endfunction

  // Tree pseudo-LRU walk that skips subtrees without an allowed way. Nodes
  // are in heap order and a node bit of 1 points to the upper half.
  function automatic logic [WayW-1:0] plru_pick(logic [PlruW-1:0] bits,
                                                logic [NumWays-1:0] allowed);
    int unsigned node;
    int unsigned low;
    int unsigned span;
    logic        upper_ok;
    logic        lower_ok;
    logic        upper;
    node = 0;
    low  = 0;
    span = NumWays;
    for (int unsigned level = 0; level < Levels; level++) begin
      span     = span / 2;
      lower_ok = |((allowed >> low) & ((NumWays'(1) << span) - 1'b1));
      upper_ok = |((allowed >> (low + span)) & ((NumWays'(1) << span) - 1'b1));
      upper    = bits[node] ? upper_ok : !lower_ok;
      if (upper) low = low + span;
      node = 2 * node + 1 + 32'(upper);
    end
    return WayW'(low);
  endfunction

  logic [   SetW-1:0] set;
  logic [   TagW-1:0] tag;
  logic [  NumFb-1:0] fb_match;
  logic [  NumVb-1:0] vb_match;
  logic [NumMshr-1:0] mshr_match;
  logic [NumMshr-1:0] upg_match;
  logic [NumLocks-1:0] lock_match;
  logic [NumWays-1:0][NumLocks-1:0] lock_at_way;
  logic [NumMshr-1:0] upg_in_set;
  logic [NumWays-1:0] filling;
  logic [NumWays-1:0] way_locked;
  logic [  NumVb-1:0] pin_match;
  logic [NumWays-1:0] invalid_ways;
  logic [NumWays-1:0] valid_ways;
  logic [NumWays-1:0] invalid_first;

  assign set = line_i[SetW-1:0];
  assign tag = line_i[LineW-1:SetW];

  // LINE COMPARES
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      hit_vec_o[w] = row_i[w] == tag && state_row_i[w] != MoesiI;
    end
    for (int unsigned e = 0; e < NumFb; e++) begin
      fb_match[e] = fb_valid_i[e] && fb_line_i[e] == line_i && fb_state_i[e] != MoesiI;
    end
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_match[v] = vb_live_i[v] && vb_line_i[v] == line_i;
    end
    for (int unsigned m = 0; m < NumMshr; m++) begin
      mshr_match[m] = mshr_valid_i[m] && mshr_line_i[m] == line_i;
      upg_match[m]  = mshr_match[m] && mshr_upgrade_i[m];
      upg_in_set[m] = mshr_valid_i[m] && mshr_upgrade_i[m] && mshr_line_i[m][SetW-1:0] == set;
    end
    for (int unsigned l = 0; l < NumLocks; l++) begin
      lock_match[l] = lock_valid_i[l] && lock_line_i[l] == line_i;
    end
    for (int unsigned v = 0; v < NumVb; v++) begin
      pin_match[v] = vb_pinned_i[v] && vb_line_i[v] == line_i;
    end
  end

  assign hit_o = |hit_vec_o;
  assign hit_way_o = onehot_index(hit_vec_o);
  assign hit_state_o = state_row_i[hit_way_o];

  always_comb begin
    fb_index_o  = '0;
    fb_state_o  = MoesiI;
    vb_index_o  = '0;
    upg_index_o = '0;
    for (int unsigned e = 0; e < NumFb; e++) begin
      if (fb_match[e]) begin
        fb_index_o = FbW'(e);
        fb_state_o = fb_state_i[e];
      end
    end
    pin_index_o = '0;
    for (int unsigned v = 0; v < NumVb; v++) begin
      if (vb_match[v]) vb_index_o = VbW'(v);
      if (pin_match[v]) pin_index_o = VbW'(v);
    end
    for (int unsigned m = 0; m < NumMshr; m++) begin
      if (upg_match[m]) upg_index_o = MshrW'(m);
    end
  end

  // OWED AND HELD LINES
  always_comb begin
    owe_hit_o    = 1'b0;
    fb_held_o    = 1'b0;
    fb_owe_hit_o = 1'b0;
    vb_held_o    = 1'b0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      owe_hit_o |= owing_row_i[w] && row_i[w] == tag;
    end
    for (int unsigned e = 0; e < NumFb; e++) begin
      fb_held_o |= fb_valid_i[e] && fb_line_i[e] == line_i;
      fb_owe_hit_o |= fb_valid_i[e] && fb_line_i[e] == line_i && fb_owes_i[e];
    end
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_held_o |= vb_valid_i[v] && vb_line_i[v] == line_i;
    end
  end

  assign fb_hit_o = |fb_match;
  assign vb_hit_o = |vb_match;
  assign upg_hit_o = |upg_match;
  assign pin_hit_o = |pin_match;
  assign mshr_hit_o = |mshr_match;
  assign locked_o = |lock_match;
  assign locked_st_o = |lock_match[NumStLocks-1:0];

  // VICTIM CHOICE
  // A way in S or O is skipped while an MSHR of its set holds an Upgrade. The
  // set compare is cheaper than a tag compare per MSHR and way, and it only
  // ever skips more ways than needed. A way pinned by a WriteClean is skipped
  // too.
  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      filling[w] = 1'b0;
      for (int unsigned e = 0; e < NumFb; e++) begin
        filling[w] |= fb_filling_i[e] && fb_line_i[e][SetW-1:0] == set && fb_way_i[e] == WayW'(w);
      end
      for (int unsigned l = 0; l < NumLocks; l++) begin
        lock_at_way[w][l] = lock_valid_i[l] && lock_line_i[l][SetW-1:0] == set
                            && lock_way_i[l] == WayW'(w);
      end
      way_locked[w] = |lock_at_way[w];
      way_locked_st_o[w] = |lock_at_way[w][NumStLocks-1:0];
      way_pinned_o[w] = 1'b0;
      for (int unsigned v = 0; v < NumVb; v++) begin
        way_pinned_o[w] |= vb_pinned_i[v] && vb_line_i[v][SetW-1:0] == set
                           && vb_way_i[v] == WayW'(w);
      end
      invalid_ways[w] = state_row_i[w] == MoesiI && !owing_row_i[w] && !filling[w];
      valid_ways[w] = state_row_i[w] != MoesiI && !owing_row_i[w] && !filling[w]
                      && !way_locked[w] && !way_pinned_o[w]
                      && !(|upg_in_set && (state_row_i[w] == MoesiS
                                           || state_row_i[w] == MoesiO));
    end
  end

  gl_prio_arb #(
    .N(NumWays)
  ) u_invalid_arb (
    .req_i(invalid_ways),
    .gnt_o(invalid_first)
  );

  assign victim_found_o = |invalid_ways | |valid_ways;
  assign victim_way_o = |invalid_ways ? onehot_index(
      invalid_first
  ) : plru_pick(
      plru_bits_i, valid_ways
  );
  assign victim_allowed_o = |invalid_ways ? invalid_ways : valid_ways;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_victim_allowed :
    assert final (!victim_found_o || ((victim_allowed_o >> victim_way_o) & NumWays'(1)) != '0);
  end
`endif

endmodule
