// State pipe T1 decisions of the atomic unit's operations and of the WbGo pass.
module gl_coh_maint
  import gl_pkg::*;
(
  // OPERATION IN T1
  input logic                       amo_i,    // atomic unit op, else WbGo pass
  input gl_amo_op_kind_e            kind_i,
  input logic                       write_i,
  input logic                       sc_i,
  input logic            [WayW-1:0] way_i,    // walk step, or pinned way of the WbGo pass

  // LINE COMPARES
  input logic                 hit_i,
  input logic      [WayW-1:0] hit_way_i,
  input gl_moesi_e            hit_state_i,
  input logic                 hit_owing_i,
  input logic                 owe_hit_i,    // some way owes the line's data
  input logic                 fb_held_i,
  input logic                 vb_held_i,
  input logic                 mshr_hit_i,
  input logic                 locked_i,     // any lock slot
  input logic                 locked_st_i,  // a store buffer slot
  input logic                 pin_hit_i,

  // THE NAMED WAY
  input gl_moesi_e way_state_i,
  input logic      way_owing_i,
  input logic      way_locked_st_i,
  input logic      way_pinned_i,

  // DECISION
  output logic retry_o,  // WbGo pass back to waiting
  output gl_amo_res_kind_e res_o,  // result without a permission miss
  output logic perm_o,
  output logic upgrade_o,
  output logic leave_o,  // line leaves its way: Evict, or WriteBack if dirty
  output logic clean_o,  // WriteClean, the way is pinned
  output logic to_m_o,  // grant writes M
  output logic [WayW-1:0] way_o,
  output gl_moesi_e old_state_o,
  output gl_moesi_e new_state_o
);

  logic unique_held;
  logic dirty;
  logic busy;

  assign unique_held = hit_i & ~hit_owing_i & (hit_state_i == MoesiE | hit_state_i == MoesiM);
  assign dirty = hit_state_i == MoesiM | hit_state_i == MoesiO;
  assign busy = locked_st_i | owe_hit_i | pin_hit_i | fb_held_i | vb_held_i | mshr_hit_i;

  always_comb begin
    retry_o     = 1'b0;
    res_o       = AmoResDone;
    perm_o      = 1'b0;
    upgrade_o   = 1'b0;
    leave_o     = 1'b0;
    clean_o     = 1'b0;
    to_m_o      = 1'b0;
    way_o       = hit_way_i;
    old_state_o = hit_i ? hit_state_i : MoesiI;
    new_state_o = MoesiI;

    if (!amo_i) begin
      // WBGO PASS
      // A locked write may still land in the way, and owed data must keep its
      // owing flag, so the pass waits for both to end.
      way_o       = way_i;
      old_state_o = way_state_i;
      new_state_o = way_state_i == MoesiM ? MoesiE : way_state_i == MoesiO ? MoesiS : way_state_i;
      retry_o     = locked_i | way_owing_i;
    end else begin
      case (kind_i)
        // LR, SC, AMO
        AmoOpUnique: begin
          // A pinned line in O waits for its WriteClean, as a store does.
          if (locked_st_i) begin
            res_o = AmoResRetry;
          end else if (unique_held) begin
            res_o       = AmoResGrant;
            to_m_o      = write_i & hit_state_i == MoesiE;
            new_state_o = MoesiM;
          end else if (sc_i) begin
            res_o = AmoResFail;
          end else if (owe_hit_i || fb_held_i || vb_held_i || (hit_i && pin_hit_i)) begin
            res_o = AmoResRetry;
          end else begin
            perm_o    = 1'b1;
            upgrade_o = hit_i;
          end
        end

        // CBO clean, flush and inval
        AmoOpClean, AmoOpFlush: begin
          if (busy) begin
            res_o = AmoResRetry;
          end else if (hit_i && dirty) begin
            res_o   = AmoResWb;
            clean_o = kind_i == AmoOpClean;
            leave_o = kind_i == AmoOpFlush;
          end else if (hit_i && kind_i == AmoOpFlush) begin
            leave_o = 1'b1;
          end
        end

        // flush-all: one way of one set
        default: begin
          way_o       = way_i;
          old_state_o = way_state_i;
          if (way_locked_st_i || way_owing_i || way_pinned_i) begin
            res_o = AmoResRetry;
          end else if (way_state_i != MoesiI) begin
            leave_o = 1'b1;
          end
        end
      endcase
    end
  end

endmodule
