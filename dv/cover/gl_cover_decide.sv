// Cover points of the state pipe's T1 decisions, bound into gl_coh_decide.
module gl_cover_decide
  import gl_pkg::*;
  import gl_coh_pkg::*;
#(
  parameter int unsigned NumVb = 2
) (
  input logic clk_i,
  input logic rst_ni
);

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
  logic stale_entry;
  logic stale_match;
  logic absent;

  assign snoop = gl_coh_decide.t1_q.kind == OpSnoop;
  assign decided = gl_coh_decide.advance_o && snoop;
  assign parked = gl_coh_decide.parks_o && snoop;
  assign shared = gl_coh_decide.t1_q.snp == SnpShared;
  assign unique_snoop = gl_coh_decide.t1_q.snp == SnpUnique;
  assign invalid = gl_coh_decide.t1_q.snp == SnpInvalid;

  // The stale match repeats the lookup's victim buffer compare without the live qualifier.
  always_comb begin
    stale_match = 1'b0;
    for (int unsigned v = 0; v < NumVb; v++) begin
      stale_match |= gl_coh_decide.vb_valid_i[v] && !gl_coh_decide.vb_live_i[v]
          && gl_coh_decide.vb_line_i[v] == gl_coh_decide.t1_q.line;
    end
  end

  assign absent = !gl_coh_decide.hit && !gl_coh_decide.fb_hit && !gl_coh_decide.vb_hit;
  assign read_wait = absent && gl_coh_decide.mshr_hit && !gl_coh_decide.upg_hit;
  assign converted = absent && gl_coh_decide.upg_hit;
  assign stale_entry = absent && stale_match;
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
  default disable iff (!rst_ni);

  // A correct home never sends SnpInvalid to a line in M, so clean pin in M
  // has no SnpInvalid point.
  c_read_wait_shared :
  cover property (decided && read_wait && shared);
  c_read_wait_unique :
  cover property (decided && read_wait && unique_snoop);
  c_read_wait_invalid :
  cover property (decided && read_wait && invalid);
  c_upgrade_s_shared :
  cover property (decided && upgrade_s && shared);
  c_upgrade_s_unique :
  cover property (decided && upgrade_s && unique_snoop);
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
  c_stale_entry_shared :
  cover property (decided && stale_entry && shared);
  c_stale_entry_unique :
  cover property (decided && stale_entry && unique_snoop);
  c_stale_entry_invalid :
  cover property (decided && stale_entry && invalid);
  c_window_shared :
  cover property (parked && shared);
  c_window_unique :
  cover property (parked && unique_snoop);
  c_window_invalid :
  cover property (parked && invalid);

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
  .NumVb(NumVb)
) u_cover_decide (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
