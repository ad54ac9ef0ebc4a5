// Lock slots of granted store buffer entries and their read-modify-write on the data banks.
module gl_st_buf_rmw
  import gl_pkg::*;
#(
  localparam int unsigned RowW = SetW + WayW,
  localparam int unsigned LockCountW = $clog2(NumStLocks + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // GRANTS
  input logic                 res_valid_i,  // a result on its way, before its kind is known
  input logic [   StBufW-1:0] res_entry_i,
  input logic [     WayW-1:0] res_way_i,
  input logic [    LineW-1:0] res_line_i,
  input logic                 grant_i,      // the registered result is an StGrant
  input logic [LineBytes-1:0] grant_mask_i,

  // HEAD ENTRY
  output logic [    StBufW-1:0] head_entry_o,
  input  logic [ LineBytes-1:0] head_mask_i,
  input  logic [  LineBits-1:0] head_data_i,
  output logic                  landed_o,
  output logic [LockCountW-1:0] locks_used_o,

  // LINE LOCKS
  output logic [NumStLocks-1:0]            lock_valid_o,
  output logic [NumStLocks-1:0][LineW-1:0] lock_line_o,
  output logic [NumStLocks-1:0][ WayW-1:0] lock_way_o,

  // DATA ARRAY
  output logic                           bank_req_o,
  output logic                           bank_write_o,
  output logic [    RowW-1:0]            bank_row_o,
  output logic [NumBanks-1:0]            bank_sel_o,
  output logic [NumBanks-1:0][WordW-1:0] bank_wdata_o,
  input  logic                           bank_gnt_i,
  input  logic [NumBanks-1:0][WordW-1:0] bank_rdata_i
);

  localparam int unsigned SlotW = $clog2(NumStLocks);

  // SLOTS
  // Slots fill and drain in grant order, so the head is always the oldest grant.
  logic [NumStLocks-1:0]               slot_valid_q;
  logic [NumStLocks-1:0][  StBufW-1:0] slot_entry_q;
  logic [NumStLocks-1:0][    WayW-1:0] slot_way_q;
  logic [NumStLocks-1:0][   LineW-1:0] slot_line_q;
  logic [NumStLocks-1:0][NumBanks-1:0] slot_partial_q;  // words to read before the write
  logic [NumStLocks-1:0][NumBanks-1:0] slot_touched_q;  // words to write
  logic [     SlotW-1:0]               head_q;
  logic [     SlotW-1:0]               tail_q;

  logic                                read_done_q;  // the head's read has been granted

  logic                                head_valid;
  logic                                need_read;
  logic [     SlotW-1:0]               fill_slot;
  logic [  NumBanks-1:0]               grant_partial;
  logic [  NumBanks-1:0]               grant_touched;

  // WORD CLASSES
  always_comb begin
    for (int unsigned w = 0; w < NumBanks; w++) begin
      grant_touched[w] = |grant_mask_i[w*8+:8];
      grant_partial[w] = grant_touched[w] & ~&grant_mask_i[w*8+:8];
    end
  end

  // BANK REQUEST
  assign head_valid   = slot_valid_q[head_q];
  assign need_read    = slot_partial_q[head_q] != '0 && !read_done_q;

  assign bank_req_o   = head_valid;
  assign bank_write_o = !need_read;
  assign bank_row_o   = {slot_line_q[head_q][SetW-1:0], slot_way_q[head_q]};
  assign bank_sel_o   = need_read ? slot_partial_q[head_q] : slot_touched_q[head_q];
  assign landed_o     = head_valid && !need_read && bank_gnt_i;
  assign head_entry_o = slot_entry_q[head_q];

  // MERGE
  // The store port outranks every other bank requester, so the write always
  // follows its read in the next cycle and merges the read data straight from
  // the banks. No copy of it is kept.
  always_comb begin
    for (int unsigned w = 0; w < NumBanks; w++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        bank_wdata_o[w][k*8+:8] = head_mask_i[w*8+k] ? head_data_i[(w*8+k)*8+:8] :
            bank_rdata_i[w][k*8+:8];
      end
    end
  end

  // SLOT STATE
  // The line, way and entry of every result are written into the slot that
  // the next grant takes, a cycle before the grant is known. The slot is
  // free then, and the lock can be shown from plain flops in the grant cycle.
  assign fill_slot = grant_i ? tail_q + 1'b1 : tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q   <= '0;
      slot_entry_q   <= '0;
      slot_way_q     <= '0;
      slot_line_q    <= '0;
      slot_partial_q <= '0;
      slot_touched_q <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      read_done_q    <= 1'b0;
    end else begin
      if (head_valid && need_read && bank_gnt_i) read_done_q <= 1'b1;

      if (landed_o) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + 1'b1;
        read_done_q          <= 1'b0;
      end

      if (res_valid_i) begin
        slot_entry_q[fill_slot] <= res_entry_i;
        slot_way_q[fill_slot]   <= res_way_i;
        slot_line_q[fill_slot]  <= res_line_i;
      end

      if (grant_i) begin
        slot_valid_q[tail_q]   <= 1'b1;
        slot_partial_q[tail_q] <= grant_partial;
        slot_touched_q[tail_q] <= grant_touched;
        tail_q                 <= tail_q + 1'b1;
      end
    end
  end

  // LOCKS
  always_comb begin
    lock_valid_o = slot_valid_q;
    if (grant_i) lock_valid_o[tail_q] = 1'b1;
  end

  assign lock_line_o = slot_line_q;
  assign lock_way_o  = slot_way_q;

  always_comb begin
    locks_used_o = '0;
    for (int unsigned s = 0; s < NumStLocks; s++) begin
      locks_used_o += LockCountW'(slot_valid_q[s]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  if (NumStLocks != 2 ** SlotW) begin : g_slot_check
    $error("the slot pointers wrap only for a power of two");
  end

  a_grant_slot_free :
  assert property (disable iff (!rst_ni) grant_i |-> !slot_valid_q[tail_q]);

  // no result writes a slot that shows a lock, from its flops or the register
  a_result_slot_unlocked :
  assert property (disable iff (!rst_ni) res_valid_i |-> !lock_valid_o[fill_slot]);

  logic             written_q;
  logic [SlotW-1:0] written_slot_q;  // slot that the last result wrote

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= 1'b0;
      written_slot_q <= '0;
    end else begin
      written_q      <= res_valid_i;
      written_slot_q <= fill_slot;
    end
  end

  // the next cycle shows a lock there only for the result's own grant
  a_result_slot_next :
  assert property (disable iff (!rst_ni)
    written_q |-> !slot_valid_q[written_slot_q] && tail_q == written_slot_q);

  a_grant_writes :
  assert property (disable iff (!rst_ni) grant_i |-> grant_touched != '0);

  a_slots_in_order :
  assert property (disable iff (!rst_ni) !head_valid |-> slot_valid_q == '0);

  // The merge takes the read data from the banks, so a read must be followed
  // by its write in the very next cycle.
  a_bank_granted :
  assert property (disable iff (!rst_ni) bank_req_o |-> bank_gnt_i);

  a_write_after_read :
  assert property (disable iff (!rst_ni)
    bank_req_o && !bank_write_o |=> bank_req_o && bank_write_o && $stable(
      {bank_row_o, head_q}
  ));

  // LOCK LIFETIME
  // A lock is shown from the cycle after the StGrant result, while the grant
  // is registered, and then by its slot. It lasts at most StLockShown cycles:
  // that cycle, one behind the older slot's write, a read and a write
  // (chapter "State pipe", section "Line locks").
  localparam int unsigned StLockShown = 4;
  localparam int unsigned AgeW = 3;

  logic [NumStLocks-1:0][AgeW-1:0] lock_age_q;  // cycles the slot has shown its lock

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_age_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumStLocks; s++) begin
        lock_age_q[s] <= lock_valid_o[s] ? lock_age_q[s] + 1'b1 : '0;
      end
    end
  end

  for (genvar s = 0; s < NumStLocks; s++) begin : g_lock_check
    a_lock_bound :
    assert property (disable iff (!rst_ni) lock_valid_o[s] |-> lock_age_q[s] < AgeW'(StLockShown));

    a_lock_held :
    assert property (disable iff (!rst_ni) lock_valid_o[s] |=> !lock_valid_o[s] || $stable(
        {slot_line_q[s], slot_way_q[s], slot_entry_q[s]}
    ));
  end

  a_write_known :
  assert property (disable iff (!rst_ni) bank_req_o && bank_write_o |-> !$isunknown(
      {bank_row_o, bank_sel_o, head_mask_i}
  ));
`endif

endmodule
