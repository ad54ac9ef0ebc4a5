// Same-cycle miss allocation: line compare, merge slot and entry choice for every requester.
module gl_mshr_alloc
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumReq = Cfg.NumLdPipes + 1,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumPend = Cfg.NumPendMiss,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumTgt = Cfg.NumTargets,
  localparam int unsigned IdxW = $clog2(NumMshr),
  localparam int unsigned SlotW = $clog2(NumTgt),
  localparam int unsigned CntW = $clog2(NumTgt + 1),
  localparam int unsigned PendIdxW = $clog2(NumPend),
  localparam int unsigned PendCntW = $clog2(NumPend + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // REQUESTS, PIPES FIRST, PERMISSION PORT LAST
  input  logic         [  NumReq-1:0]            req_valid_i,
  input  logic         [  NumReq-1:0][LineW-1:0] req_line_i,
  input  logic         [  NumReq-1:0]            req_load_i,
  input  logic         [  NumReq-1:0]            req_upgrade_i,
  // MSHRS
  input  logic         [ NumMshr-1:0]            mshr_free_i,
  input  logic         [ NumMshr-1:0]            mshr_busy_i,
  input  logic         [ NumMshr-1:0]            mshr_open_i,     // still takes targets
  input  logic         [ NumMshr-1:0]            mshr_upgrade_i,
  input  logic         [ NumMshr-1:0][LineW-1:0] mshr_line_i,
  input  logic         [ NumMshr-1:0][ CntW-1:0] mshr_count_i,
  // PENDING-MISS QUEUE
  input  logic         [ NumPend-1:0]            pend_valid_i,
  input  logic         [ NumPend-1:0][LineW-1:0] pend_line_i,
  input  logic         [ NumPend-1:0][ CntW-1:0] pend_count_i,
  input  logic         [PendIdxW-1:0]            pend_tail_i,
  input  logic         [PendCntW-1:0]            pend_used_i,
  input  logic                                   pend_claim_i,    // head takes a free MSHR
  // FILL BUFFER
  input  logic         [   NumFb-1:0]            fb_valid_i,
  input  logic         [   NumFb-1:0]            fb_open_i,       // first beat in, line incomplete
  input  logic         [   NumFb-1:0][LineW-1:0] fb_line_i,
  input  logic         [   NumFb-1:0][ CntW-1:0] fb_count_i,
  input  logic         [   NumFb-1:0]            perm_skip_fb_i,  // line that installs this cycle
  // VICTIM BUFFER
  input  logic         [   NumVb-1:0]            vb_valid_i,
  input  logic         [   NumVb-1:0][LineW-1:0] vb_line_i,
  // DECISIONS
  output gl_miss_res_e [  NumReq-1:0]            res_o,
  output logic         [  NumReq-1:0]            to_mshr_o,
  output logic         [  NumReq-1:0]            to_pend_o,
  output logic         [  NumReq-1:0]            to_fb_o,
  output logic         [  NumReq-1:0][ IdxW-1:0] index_o,
  output logic         [  NumReq-1:0][SlotW-1:0] slot_o,
  output logic         [  NumReq-1:0]            fresh_o,         // empty entry taken
  output logic         [    IdxW-1:0]            claim_index_o    // free MSHR for the queue head
);

  localparam int unsigned NumPick = NumReq + 1;
  localparam int unsigned ReqW = $clog2(NumReq + 1);
  localparam int unsigned PermReq = NumReq - 1;
  localparam int unsigned HoldCycles = 64;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // FREE MSHR PICKS
  logic [NumPick-1:0][IdxW-1:0] pick_index;
  logic [NumPick-1:0]           pick_valid;

  // lowest set bit, with a log-depth prefix OR
  function automatic logic [NumMshr-1:0] lowest(logic [NumMshr-1:0] vector);
    logic [NumMshr-1:0] below;
    below = vector << 1;
    for (int unsigned step = 1; step < NumMshr; step = step * 2) below = below | (below << step);
    return vector & ~below;
  endfunction

  always_comb begin
    logic [NumMshr-1:0] avail;
    logic [NumMshr-1:0] onehot;
    avail = mshr_free_i;
    for (int unsigned k = 0; k < NumPick; k++) begin
      onehot        = lowest(avail);
      pick_valid[k] = avail != '0;
      pick_index[k] = '0;
      for (int unsigned i = 0; i < NumMshr; i++) begin
        if (onehot[i]) pick_index[k] = pick_index[k] | IdxW'(i);
      end
      avail = avail & ~onehot;
    end
  end

  assign claim_index_o = pick_index[0];

  // LINE COMPARES
  logic [NumReq-1:0]           hit_vb;
  logic [NumReq-1:0]           hit_fb;
  logic [NumReq-1:0]           hit_fb_open;
  logic [NumReq-1:0]           hit_mshr;
  logic [NumReq-1:0]           hit_mshr_open;
  logic [NumReq-1:0]           hit_mshr_upgrade;
  logic [NumReq-1:0]           hit_pend;
  logic [NumReq-1:0][IdxW-1:0] hit_index;
  logic [NumReq-1:0][CntW-1:0] hit_count;

  always_comb begin
    logic [IdxW-1:0] fb_index;
    logic [CntW-1:0] fb_count;
    fb_index = '0;
    fb_count = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      hit_vb[r]           = 1'b0;
      hit_fb[r]           = 1'b0;
      hit_fb_open[r]      = 1'b0;
      hit_mshr[r]         = 1'b0;
      hit_mshr_open[r]    = 1'b0;
      hit_mshr_upgrade[r] = 1'b0;
      hit_pend[r]         = 1'b0;
      hit_index[r]        = '0;
      hit_count[r]        = '0;

      for (int unsigned v = 0; v < NumVb; v++) begin
        hit_vb[r] = hit_vb[r] | (vb_valid_i[v] && vb_line_i[v] == req_line_i[r]);
      end

      // The three structures never hold one line twice, so the AND-OR selects below take
      // exactly one source.
      for (int unsigned i = 0; i < NumMshr; i++) begin
        logic match;
        match               = mshr_busy_i[i] && mshr_line_i[i] == req_line_i[r];
        hit_mshr[r]         = hit_mshr[r] | match;
        hit_mshr_open[r]    = hit_mshr_open[r] | (match & mshr_open_i[i]);
        hit_mshr_upgrade[r] = hit_mshr_upgrade[r] | (match & mshr_upgrade_i[i]);
        hit_index[r]        = hit_index[r] | ({IdxW{match}} & IdxW'(i));
        hit_count[r]        = hit_count[r] | ({CntW{match}} & mshr_count_i[i]);
      end

      for (int unsigned q = 0; q < NumPend; q++) begin
        logic match;
        match        = pend_valid_i[q] && pend_line_i[q] == req_line_i[r];
        hit_pend[r]  = hit_pend[r] | match;
        hit_index[r] = hit_index[r] | ({IdxW{match}} & IdxW'(q));
        hit_count[r] = hit_count[r] | ({CntW{match}} & pend_count_i[q]);
      end

      // an open fill buffer line also matches its own MSHR, so it overrides that hit
      fb_index = '0;
      fb_count = '0;
      for (int unsigned f = 0; f < NumFb; f++) begin
        logic match;
        match          = fb_valid_i[f] && fb_line_i[f] == req_line_i[r];
        match          = match && !(r == NumReq - 1 && perm_skip_fb_i[f]);
        hit_fb[r]      = hit_fb[r] | match;
        hit_fb_open[r] = hit_fb_open[r] | (match & fb_open_i[f]);
        fb_index       = fb_index | ({IdxW{match}} & IdxW'(f));
        fb_count       = fb_count | ({CntW{match}} & fb_count_i[f]);
      end
      if (hit_fb_open[r]) begin
        hit_index[r] = fb_index;
        hit_count[r] = fb_count;
      end
    end
  end

  // LOAD HOLD
  // A permission miss refused for lack of room keeps load misses off new MSHRs and queue
  // entries until a permission miss takes one. Retried loads ask in almost every cycle and a
  // refused store only every few, so without the hold the loads take every entry that frees.
  // The hold lapses HoldCycles after the last refusal, because the refused miss may never
  // come back, for example an SC whose reservation is lost before it asks again.
  logic [ HoldW-1:0] hold_q;
  logic              hold;
  logic [NumReq-1:0] no_room;  // refused for lack of room
  logic              perm_no_room;
  logic              perm_entered;

  assign hold = hold_q != '0;

  // DECISIONS IN REQUESTER ORDER
  always_comb begin
    logic        [  ReqW-1:0] num_alloc;
    logic        [  ReqW-1:0] num_queue;
    logic        [NumReq-1:0] joined;  // earlier request of the same line holds a slot
    logic        [NumReq-1:0] same_earlier;
    logic        [    CntW:0] base;
    logic        [    CntW:0] slot;
    logic        [    CntW:0] earlier_slots;
    logic        [PendCntW:0] pend_room;
    int unsigned              pend_slot;

    num_alloc     = '0;
    num_queue     = '0;
    same_earlier  = '0;
    earlier_slots = '0;
    base          = '0;
    slot          = '0;
    pend_slot     = '0;
    pend_room     = (PendCntW + 1)'(NumPend) - (PendCntW + 1)'(pend_used_i);

    for (int unsigned r = 0; r < NumReq; r++) begin
      res_o[r]      = MissRetry;
      to_mshr_o[r]  = 1'b0;
      to_pend_o[r]  = 1'b0;
      to_fb_o[r]    = 1'b0;
      index_o[r]    = '0;
      slot_o[r]     = '0;
      fresh_o[r]    = 1'b0;
      joined[r]     = 1'b0;
      no_room[r]    = 1'b0;

      // Earlier requests of this line that got a slot in this cycle. A refused one does not
      // count, so a permission miss can still open the line that a held load was refused.
      same_earlier  = '0;
      earlier_slots = '0;
      for (int unsigned e = 0; e < r; e++) begin
        if (req_valid_i[e] && joined[e] && req_line_i[e] == req_line_i[r]) begin
          same_earlier[e] = 1'b1;
          earlier_slots   = earlier_slots + 1'b1;
        end
      end

      if (!req_valid_i[r]) begin
        res_o[r] = MissRetry;
      end else if (hit_vb[r] || (hit_fb[r] && !hit_fb_open[r])) begin
        res_o[r] = MissRetry;
      end else if (hit_fb[r] || hit_mshr[r] || hit_pend[r]) begin
        base = (CntW + 1)'(hit_count[r]);
        slot = base + earlier_slots;
        if (hit_fb[r]) begin
          to_fb_o[r] = 1'b1;
        end else if (hit_mshr[r]) begin
          to_mshr_o[r] = hit_mshr_open[r] && !(req_load_i[r] && hit_mshr_upgrade[r]);
        end else begin
          to_pend_o[r] = 1'b1;
        end
        if ((to_fb_o[r] || to_mshr_o[r] || to_pend_o[r]) && slot < (CntW + 1)'(NumTgt)) begin
          res_o[r]   = MissMerge;
          joined[r]  = 1'b1;
          index_o[r] = hit_index[r];
          slot_o[r]  = SlotW'(slot);
        end else begin
          to_fb_o[r]   = 1'b0;
          to_mshr_o[r] = 1'b0;
          to_pend_o[r] = 1'b0;
        end
      end else if (|same_earlier) begin
        // join the entry an earlier request opened this cycle
        for (int unsigned e = 0; e < r; e++) begin
          if (same_earlier[e] && joined[e] && fresh_o[e]) begin
            to_mshr_o[r] = to_mshr_o[e];
            to_pend_o[r] = to_pend_o[e];
            index_o[r]   = index_o[e];
          end
        end
        if ((to_mshr_o[r] || to_pend_o[r]) && earlier_slots < (CntW + 1)'(NumTgt)) begin
          res_o[r]  = MissMerge;
          joined[r] = 1'b1;
          slot_o[r] = SlotW'(earlier_slots);
        end else begin
          to_mshr_o[r] = 1'b0;
          to_pend_o[r] = 1'b0;
        end
      end else if (hold && req_load_i[r]) begin
        res_o[r] = MissRetry;
      end else if (pick_valid[num_alloc+ReqW'(pend_claim_i)]) begin
        res_o[r]     = MissAlloc;
        joined[r]    = 1'b1;
        fresh_o[r]   = 1'b1;
        to_mshr_o[r] = 1'b1;
        index_o[r]   = pick_index[num_alloc+ReqW'(pend_claim_i)];
        num_alloc    = num_alloc + 1'b1;
      end else if (!req_upgrade_i[r] && pend_room > (PendCntW + 1)'(num_queue)) begin
        // An Upgrade never waits in the queue, where the victim choice and snoops miss it.
        res_o[r]     = MissQueue;
        joined[r]    = 1'b1;
        fresh_o[r]   = 1'b1;
        to_pend_o[r] = 1'b1;
        pend_slot    = int'(pend_tail_i) + int'(num_queue);
        if (pend_slot >= NumPend) pend_slot = pend_slot - NumPend;
        index_o[r] = IdxW'(pend_slot);
        num_queue  = num_queue + 1'b1;
      end else begin
        no_room[r] = 1'b1;
      end
    end
  end

  assign perm_no_room = req_valid_i[PermReq] && no_room[PermReq];
  assign perm_entered = fresh_o[PermReq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= '0;
    else if (perm_entered) hold_q <= '0;
    else if (perm_no_room) hold_q <= HoldW'(HoldCycles);
    else if (hold) hold_q <= hold_q - 1'b1;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar r = 0; r < NumReq; r++) begin : gen_rules
    // an Upgrade is in an MSHR or nowhere
    a_upgrade_not_queued :
    assert property (req_valid_i[r] && req_upgrade_i[r] |-> !(to_pend_o[r] && fresh_o[r]));
    // held loads only merge
    a_hold_loads :
    assert property (hold && req_valid_i[r] && req_load_i[r] |-> !fresh_o[r]);
  end

  // loads are held from the cycle after a permission miss was refused for room
  a_hold_after_refusal :
  assert property (perm_no_room |=> hold);
  // a permission miss is refused for room only when the loads and the queue head took every
  // free MSHR
  int unsigned loads_opened;

  always_comb begin
    loads_opened = 0;
    for (int unsigned r = 0; r < PermReq; r++) begin
      if (to_mshr_o[r] && fresh_o[r]) loads_opened++;
    end
  end

  a_no_room_no_mshr :
  assert property (perm_no_room |-> $countones(mshr_free_i) <= loads_opened + 32'(pend_claim_i));
`endif

endmodule
