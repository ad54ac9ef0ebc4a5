// Cover points of the state pipe's T1 decisions, bound into gl_coh_decide.
module gl_cover_decide
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter int unsigned NumVb   = 2,
  parameter int unsigned NumMshr = 8
) (
  input logic clk_i,
  input logic rst_ni
);

  // FIRST RESET
  // The flops of the cache start from random values, so nothing is counted
  // before the first reset has ended.
  logic released;
  logic counting;

  initial released = 1'b0;
  always @(posedge rst_ni) released = 1'b1;

  assign counting = rst_ni && released;

  // CONDITION OF THE LINE
  logic snoop;
  logic decided;
  logic parked;
  logic shared;
  logic unique_snoop;
  logic invalid;
  logic read_wait;
  logic upgrade_s;
  logic upgrade_o;
  logic converted;
  logic install_wait;
  logic victim;
  logic clean_pin_m;
  logic clean_pin_o;
  logic converted_match;
  logic absent;

  assign snoop = gl_coh_decide.t1_q.kind == OpSnoop;
  assign decided = gl_coh_decide.advance_o && snoop;
  assign parked = gl_coh_decide.parks_o && snoop;
  assign shared = gl_coh_decide.t1_q.snp == SnpShared;
  assign unique_snoop = gl_coh_decide.t1_q.snp == SnpUnique;
  assign invalid = gl_coh_decide.t1_q.snp == SnpInvalid;

  // An Upgrade that a snoop converted waits for CompData with its op still
  // Upgrade, and nothing else in the MSHRs marks it.
  always_comb begin
    converted_match = 1'b0;
    for (int unsigned m = 0; m < NumMshr; m++) begin
      converted_match |= gl_coh_decide.mshr_valid_i[m]
          && gl_coh_decide.mshr_line_i[m] == gl_coh_decide.t1_q.line
          && gl_l1d.u_mshr.u_entry.wait_data_o[m] && gl_l1d.u_mshr.u_entry.op_o[m] == ReqUpgrade;
    end
  end

  assign absent = !gl_coh_decide.hit && !gl_coh_decide.fb_hit && !gl_coh_decide.vb_hit;
  assign read_wait = absent && gl_coh_decide.mshr_hit && !gl_coh_decide.upg_hit && !converted_match;
  assign converted = absent && converted_match;
  assign install_wait = !gl_coh_decide.hit && gl_coh_decide.fb_hit;
  assign victim = !gl_coh_decide.hit && !gl_coh_decide.fb_hit && gl_coh_decide.vb_hit;
  assign upgrade_s = gl_coh_decide.hit && gl_coh_decide.upg_hit
      && gl_coh_decide.hit_state == MoesiS;
  assign upgrade_o = gl_coh_decide.hit && gl_coh_decide.upg_hit
      && gl_coh_decide.hit_state == MoesiO;
  assign clean_pin_m = gl_coh_decide.hit && gl_coh_decide.pin_hit
      && gl_coh_decide.hit_state == MoesiM;
  assign clean_pin_o = gl_coh_decide.hit && gl_coh_decide.pin_hit
      && gl_coh_decide.hit_state == MoesiO;

  // CBO OPERATION AND LINE STATE
  logic      cbo;
  logic      cbo_clean;
  logic      cbo_inval;
  logic      cbo_flush;
  gl_moesi_e cbo_state;

  assign cbo = gl_coh_decide.advance_o && gl_coh_decide.t1_q.kind == OpAmo
      && (gl_coh_decide.t1_q.amo == AmoOpClean || gl_coh_decide.t1_q.amo == AmoOpFlush);
  assign cbo_clean = cbo && gl_l1d.u_amo.req_q.op == AmoCboClean;
  assign cbo_inval = cbo && gl_l1d.u_amo.req_q.op == AmoCboInval;
  assign cbo_flush = cbo && gl_l1d.u_amo.req_q.op == AmoCboFlush;
  assign cbo_state = gl_coh_decide.hit ? gl_coh_decide.hit_state : MoesiI;

  // STORE PERMISSION
  logic store_shared_fill;

  assign store_shared_fill = gl_coh_decide.t1_valid_q && gl_coh_decide.t1_q.kind == OpStore
      && gl_coh_decide.fb_hit && gl_coh_decide.fb_state == MoesiS;

  // COVER POINTS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!counting);

  // Some pairs have no point, because the home's grant rules of the protocol
  // chapter never send them. A line in S gets only SnpInvalid, so an Upgrade
  // from S meets no SnpShared or SnpUnique. SnpInvalid reaches only lines in
  // S or O, so it meets neither a clean pin in M nor a hold window or store
  // lock, which need E or M. A stale victim entry has no snoop, because the snoop that
  // made it stale removed the cache as holder, and loads and stores to the
  // line wait while the entry exists.
  c_read_wait_shared :
  cover property (decided && read_wait && shared);
  c_read_wait_unique :
  cover property (decided && read_wait && unique_snoop);
  c_read_wait_invalid :
  cover property (decided && read_wait && invalid);
  c_upgrade_s_invalid :
  cover property (decided && upgrade_s && invalid);
  c_upgrade_o_shared :
  cover property (decided && upgrade_o && shared);
  c_upgrade_o_unique :
  cover property (decided && upgrade_o && unique_snoop);
  c_upgrade_o_invalid :
  cover property (decided && upgrade_o && invalid);
  c_converted_shared :
  cover property (decided && converted && shared);
  c_converted_unique :
  cover property (decided && converted && unique_snoop);
  c_converted_invalid :
  cover property (decided && converted && invalid);
  c_install_wait_shared :
  cover property (decided && install_wait && shared);
  c_install_wait_unique :
  cover property (decided && install_wait && unique_snoop);
  c_install_wait_invalid :
  cover property (decided && install_wait && invalid);
  c_victim_shared :
  cover property (decided && victim && shared);
  c_victim_unique :
  cover property (decided && victim && unique_snoop);
  c_victim_invalid :
  cover property (decided && victim && invalid);
  c_clean_pin_m_shared :
  cover property (decided && clean_pin_m && shared);
  c_clean_pin_m_unique :
  cover property (decided && clean_pin_m && unique_snoop);
  c_clean_pin_o_shared :
  cover property (decided && clean_pin_o && shared);
  c_clean_pin_o_unique :
  cover property (decided && clean_pin_o && unique_snoop);
  c_clean_pin_o_invalid :
  cover property (decided && clean_pin_o && invalid);
  c_window_shared :
  cover property (parked && shared);
  c_window_unique :
  cover property (parked && unique_snoop);

  // use case 5: an Upgrade that a snoop turns into a ReadUnique
  c_upgrade_converted :
  cover property (decided && gl_coh_decide.dec.convert);

  // use case 5: a store that meets its line being filled shared
  c_store_meets_shared_fill :
  cover property (store_shared_fill);

  c_cbo_clean_i :
  cover property (cbo_clean && cbo_state == MoesiI);
  c_cbo_clean_s :
  cover property (cbo_clean && cbo_state == MoesiS);
  c_cbo_clean_e :
  cover property (cbo_clean && cbo_state == MoesiE);
  c_cbo_clean_o :
  cover property (cbo_clean && cbo_state == MoesiO);
  c_cbo_clean_m :
  cover property (cbo_clean && cbo_state == MoesiM);
  c_cbo_inval_i :
  cover property (cbo_inval && cbo_state == MoesiI);
  c_cbo_inval_s :
  cover property (cbo_inval && cbo_state == MoesiS);
  c_cbo_inval_e :
  cover property (cbo_inval && cbo_state == MoesiE);
  c_cbo_inval_o :
  cover property (cbo_inval && cbo_state == MoesiO);
  c_cbo_inval_m :
  cover property (cbo_inval && cbo_state == MoesiM);
  c_cbo_flush_i :
  cover property (cbo_flush && cbo_state == MoesiI);
  c_cbo_flush_s :
  cover property (cbo_flush && cbo_state == MoesiS);
  c_cbo_flush_e :
  cover property (cbo_flush && cbo_state == MoesiE);
  c_cbo_flush_o :
  cover property (cbo_flush && cbo_state == MoesiO);
  c_cbo_flush_m :
  cover property (cbo_flush && cbo_state == MoesiM);

endmodule

bind gl_coh_decide gl_cover_decide #(
  .NumVb  (NumVb),
  .NumMshr(NumMshr)
) u_cover_decide (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
