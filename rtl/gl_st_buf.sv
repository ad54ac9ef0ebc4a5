// Store buffer of committed stores, one line an entry, drained through the state pipe.
module gl_st_buf
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumSt = Cfg.NumStBuf,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // COMMITTED STORES
  input  logic       st_valid_i,
  input  gl_st_req_t st_i,
  output logic       st_stop_o,
  input  logic       hold_i,

  // FORWARDING
  input  logic [NumPipes-1:0][  PaW-1:3] fwd_wpa_i,
  output logic [NumPipes-1:0][      7:0] fwd_mask_o,
  output logic [NumPipes-1:0][WordW-1:0] fwd_data_o,

  // STATE PIPE
  output logic       op_valid_o,
  output gl_st_op_t  op_o,
  input  logic       op_stop_i,
  input  logic       res_valid_i,
  input  gl_st_res_t res_i,

  // MSHR WAKES
  input  logic [NumSt-1:0] wake_i,
  input  logic [NumSt-1:0] wake_err_i,
  output logic             inst_room_o, // a lock slot is free for an install grant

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
  input  logic [NumBanks-1:0][WordW-1:0] bank_rdata_i,

  // STATUS AND ERRORS
  output logic             empty_o,
  output logic             err_lost_o,
  output logic [LineW-1:0] err_lost_line_o,
  output logic             err_misaligned_o,
  output logic [  PaW-1:3] err_misaligned_wpa_o
);

  localparam int unsigned CountW = 2;
  localparam logic [CountW-1:0] RetryWait = 2'd3;  // cycles of back-off after StRetry, minus one
  localparam logic [CountW-1:0] LandedHold = 2'd1;  // lookup cycles after the write, minus one
  localparam int unsigned LockCountW = $clog2(NumStLocks + 1);
  localparam int unsigned ReserveW = LockCountW + 1;
  localparam int unsigned IdxW = $clog2(NumSt);

  typedef enum logic [2:0] {
    EntFree    = 3'd0,
    EntReady   = 3'd1,  // open, may ask once older entries of its line are gone
    EntAsked   = 3'd2,  // open, op in the op register or in the state pipe
    EntWaiting = 3'd3,  // open, target of an MSHR
    EntBackoff = 3'd4,  // open, after StRetry
    EntGranted = 3'd5,  // closed, holds a lock slot until its write lands
    EntLanded  = 3'd6   // closed, written, still answers lookups
  } entry_state_e;

  // ENTRIES
  entry_state_e [NumSt-1:0]                state_q;
  entry_state_e [NumSt-1:0]                state_d;
  logic         [NumSt-1:0][   CountW-1:0] count_q;
  logic         [NumSt-1:0][   CountW-1:0] count_d;
  logic         [NumSt-1:0][    LineW-1:0] line_q;
  logic         [NumSt-1:0][LineBytes-1:0] mask_q;
  logic         [NumSt-1:0][ LineBits-1:0] data_q;
  logic         [NumSt-1:0][    NumSt-1:0] wait_on_q;  // older entries of the same line
  logic         [NumSt-1:0][    NumSt-1:0] wait_on_d;
  logic         [NumSt-1:0][    NumSt-1:0] older_q;  // [i][j]: entry i is older than entry j
  logic         [NumSt-1:0][    NumSt-1:0] older_d;

  logic         [NumSt-1:0]                present;
  logic         [NumSt-1:0]                open;
  logic                                    full;

  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      present[i] = state_q[i] != EntFree;
      open[i]    = state_q[i] inside {EntReady, EntAsked, EntWaiting, EntBackoff};
    end
  end

  assign full = present == '1;

  // RESULTS AND WAKES
  // The result and the wakes are registered before any entry acts on them.
  // A permission miss gets its StWait or StRetry from the MSHR allocation
  // late in the T2 cycle, and that path must not reach the entry masks.
  logic                         res_valid_q;
  gl_st_res_kind_e              res_kind_q;
  logic            [StBufW-1:0] res_entry_q;
  logic                         res_install_q;
  logic            [ NumSt-1:0] wake_q;
  logic            [ NumSt-1:0] wake_err_q;
  logic            [ NumSt-1:0] res_hit;
  logic            [ NumSt-1:0] closing;  // granted or dropped this cycle, takes no more stores
  logic            [ NumSt-1:0] dropping;
  logic            [ NumSt-1:0] freeing;
  logic                         grant;
  logic                         op_res;  // result of an op, not an install grant
  logic                         install_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q   <= 1'b0;
      res_kind_q    <= StGrant;
      res_entry_q   <= '0;
      res_install_q <= 1'b0;
      wake_q        <= '0;
      wake_err_q    <= '0;
    end else begin
      res_valid_q <= res_valid_i;
      if (res_valid_i) begin
        res_kind_q    <= res_i.kind;
        res_entry_q   <= res_i.entry;
        res_install_q <= res_i.install;
      end
      wake_q     <= wake_i;
      wake_err_q <= wake_err_i;
    end
  end

  assign grant           = res_valid_q && res_kind_q == StGrant;
  assign op_res          = res_valid_q && !res_install_q;
  assign install_pending = res_valid_q && res_install_q;

  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      res_hit[i] = res_valid_q && res_entry_q == StBufW'(i);
      dropping[i] = wake_err_q[i] &&
          (state_q[i] == EntWaiting || (res_hit[i] && res_kind_q == StWait));
      closing[i] = (res_hit[i] && res_kind_q == StGrant) || dropping[i];
      freeing[i] = dropping[i] || (state_q[i] == EntLanded && count_q[i] == '0);
    end
  end

  // STORE INPUT
  logic                 st_fire;
  logic                 st_aligned;
  logic [LineBytes-1:0] st_line_mask;
  logic [    NumSt-1:0] st_same_line;
  logic [    NumSt-1:0] st_merge;
  logic [    NumSt-1:0] st_alloc;
  logic [    NumSt-1:0] st_write;

  assign st_stop_o  = !rst_ni || hold_i || full;
  assign st_fire    = st_valid_i && !st_stop_o;
  assign st_aligned = st_mask_aligned(st_i.mask);

  always_comb begin
    st_line_mask = '0;
    st_line_mask[st_i.wpa[OffW-1:3]*8+:8] = st_i.mask;
  end

  // An entry closing in this cycle is passed over, so the store takes a new entry.
  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      st_same_line[i] = line_q[i] == st_i.wpa[PaW-1:OffW];
      st_merge[i]     = st_fire && st_aligned && open[i] && !closing[i] && st_same_line[i];
    end
  end

  // lowest free entry
  always_comb begin
    logic taken;
    taken    = st_merge != '0 || !st_fire || !st_aligned;
    st_alloc = '0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      if (!present[i] && !taken) begin
        st_alloc[i] = 1'b1;
        taken       = 1'b1;
      end
    end
  end

  assign st_write = st_merge | st_alloc;

  // DRAIN PICK
  // An op reserves a lock slot from the cycle it is loaded until its result,
  // or until the write lands when the result is a grant. While an entry waits
  // on an MSHR, one slot is kept for the install grant that can end the wait.
  logic      [     NumSt-1:0] eligible;
  logic      [     NumSt-1:0] pick;
  logic      [    StBufW-1:0] pick_entry;
  logic      [      IdxW-1:0] pick_index;
  logic                       op_valid_q;
  gl_st_op_t                  op_q;
  logic                       op_load;
  logic      [LockCountW-1:0] inflight_q;
  logic      [LockCountW-1:0] locks_used;
  logic      [  ReserveW-1:0] reserved;  // slots held by ops, locks and an install grant
  logic                       any_waiting;
  logic      [LockCountW-1:0] op_slots;

  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      eligible[i] = state_q[i] == EntReady && wait_on_q[i] == '0;
    end
    for (int unsigned i = 0; i < NumSt; i++) begin
      logic older_eligible;
      older_eligible = 1'b0;
      for (int unsigned j = 0; j < NumSt; j++) begin
        if (j != i) older_eligible |= eligible[j] & older_q[j][i];
      end
      pick[i] = eligible[i] & ~older_eligible;
    end
    pick_entry = '0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      pick_entry |= pick[i] ? StBufW'(i) : '0;
    end
  end

  assign pick_index = pick_entry[IdxW-1:0];

  // A registered StWait counts as waiting already, so the slot for its
  // install grant is kept from the cycle the result is taken.
  always_comb begin
    any_waiting = 1'b0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      any_waiting |= state_q[i] == EntWaiting || (res_hit[i] && res_kind_q == StWait);
    end
  end

  assign reserved = ReserveW'(inflight_q) + ReserveW'(locks_used) + ReserveW'(install_pending);
  assign op_slots = any_waiting ? LockCountW'(1) : LockCountW'(NumStLocks);
  assign op_load = (!op_valid_q || !op_stop_i) && eligible != '0 && reserved < ReserveW'(op_slots);
  assign inst_room_o = 32'(reserved) < NumStLocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q       <= '0;
      inflight_q <= '0;
    end else begin
      if (op_load) begin
        op_valid_q <= 1'b1;
        op_q.line  <= line_q[pick_index];
        op_q.entry <= pick_entry;
      end else if (!op_stop_i) begin
        op_valid_q <= 1'b0;
      end
      inflight_q <= inflight_q + LockCountW'(op_load) - LockCountW'(op_res);
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o       = op_q;

  // READ-MODIFY-WRITE
  logic [StBufW-1:0] head_entry;
  logic              landed;
  logic [  IdxW-1:0] arrive_index;
  logic [  IdxW-1:0] res_index;
  logic [  IdxW-1:0] head_index;

  assign arrive_index = res_i.entry[IdxW-1:0];
  assign res_index    = res_entry_q[IdxW-1:0];
  assign head_index   = head_entry[IdxW-1:0];

  gl_st_buf_rmw u_rmw (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .res_valid_i (res_valid_i),
    .res_entry_i (res_i.entry),
    .res_way_i   (res_i.way),
    .res_line_i  (line_q[arrive_index]),
    .grant_i     (grant),
    .grant_mask_i(mask_q[res_index]),
    .head_entry_o(head_entry),
    .head_mask_i (mask_q[head_index]),
    .head_data_i (data_q[head_index]),
    .landed_o    (landed),
    .locks_used_o(locks_used),
    .lock_valid_o(lock_valid_o),
    .lock_line_o (lock_line_o),
    .lock_way_o  (lock_way_o),
    .bank_req_o  (bank_req_o),
    .bank_write_o(bank_write_o),
    .bank_row_o  (bank_row_o),
    .bank_sel_o  (bank_sel_o),
    .bank_wdata_o(bank_wdata_o),
    .bank_gnt_i  (bank_gnt_i),
    .bank_rdata_i(bank_rdata_i)
  );

  // ENTRY STATE
  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      state_d[i] = state_q[i];
      count_d[i] = count_q[i];

      case (state_q[i])
        EntFree: begin
          if (st_alloc[i]) state_d[i] = EntReady;
        end
        EntReady: begin
          if (op_load && pick[i]) state_d[i] = EntAsked;
        end
        EntAsked: begin
          if (res_hit[i]) begin
            case (res_kind_q)
              StGrant: state_d[i] = EntGranted;
              StWait: begin
                if (dropping[i]) state_d[i] = EntFree;
                else if (wake_q[i]) state_d[i] = EntReady;
                else state_d[i] = EntWaiting;
              end
              default: begin
                state_d[i] = EntBackoff;
                count_d[i] = RetryWait;
              end
            endcase
          end
        end
        EntWaiting: begin
          if (dropping[i]) state_d[i] = EntFree;
          else if (res_hit[i] && res_install_q) state_d[i] = EntGranted;
          else if (wake_q[i]) state_d[i] = EntReady;
        end
        EntBackoff: begin
          if (count_q[i] == '0) state_d[i] = EntReady;
          else count_d[i] = count_q[i] - CountW'(1);
        end
        EntGranted: begin
          if (landed && head_entry == StBufW'(i)) begin
            state_d[i] = EntLanded;
            count_d[i] = LandedHold;
          end
        end
        EntLanded: begin
          if (count_q[i] == '0) state_d[i] = EntFree;
          else count_d[i] = count_q[i] - CountW'(1);
        end
        default: state_d[i] = EntFree;
      endcase
    end
  end

  // LINE ORDER AND AGE
  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      wait_on_d[i] = wait_on_q[i] & ~freeing;
      if (st_alloc[i]) wait_on_d[i] = present & st_same_line & ~freeing;
    end

    older_d = older_q;
    for (int unsigned n = 0; n < NumSt; n++) begin
      if (st_alloc[n]) begin
        for (int unsigned j = 0; j < NumSt; j++) begin
          older_d[n][j] = 1'b0;
          older_d[j][n] = j != n;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NumSt{EntFree}};
      count_q   <= '0;
      line_q    <= '0;
      mask_q    <= '0;
      wait_on_q <= '0;
      older_q   <= '0;
    end else begin
      state_q   <= state_d;
      count_q   <= count_d;
      wait_on_q <= wait_on_d;
      older_q   <= older_d;
      for (int unsigned i = 0; i < NumSt; i++) begin
        if (st_alloc[i]) begin
          line_q[i] <= st_i.wpa[PaW-1:OffW];
          mask_q[i] <= st_line_mask;
        end else if (st_merge[i]) begin
          mask_q[i] <= mask_q[i] | st_line_mask;
        end
      end
    end
  end

  // STORE DATA
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      for (int unsigned b = 0; b < LineBytes; b++) begin
        if (st_write[i] && st_line_mask[b]) data_q[i][b*8+:8] <= st_i.data[(b%8)*8+:8];
      end
    end
  end

  // FORWARDING
  for (genvar p = 0; p < NumPipes; p++) begin : g_fwd
    gl_st_buf_fwd #(
      .Cfg(Cfg)
    ) u_fwd (
      .present_i(present),
      .line_i   (line_q),
      .mask_i   (mask_q),
      .data_i   (data_q),
      .older_i  (older_q),
      .wpa_i    (fwd_wpa_i[p]),
      .mask_o   (fwd_mask_o[p]),
      .data_o   (fwd_data_o[p])
    );
  end

  // STATUS AND ERRORS
  logic             empty_q;
  logic             err_lost_q;
  logic [LineW-1:0] err_lost_line_q;
  logic             err_misaligned_q;
  logic [  PaW-1:3] err_misaligned_wpa_q;
  logic [LineW-1:0] drop_line;

  always_comb begin
    drop_line = '0;
    for (int i = int'(NumSt) - 1; i >= 0; i--) begin
      if (dropping[i]) drop_line = line_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q              <= 1'b1;
      err_lost_q           <= 1'b0;
      err_lost_line_q      <= '0;
      err_misaligned_q     <= 1'b0;
      err_misaligned_wpa_q <= '0;
    end else begin
      empty_q          <= state_d == {NumSt{EntFree}} && !st_fire;
      err_lost_q       <= dropping != '0;
      err_misaligned_q <= st_fire && !st_aligned;
      if (dropping != '0) err_lost_line_q <= drop_line;
      if (st_fire && !st_aligned) err_misaligned_wpa_q <= st_i.wpa;
    end
  end

  assign empty_o              = empty_q;
  assign err_lost_o           = err_lost_q;
  assign err_lost_line_o      = err_lost_line_q;
  assign err_misaligned_o     = err_misaligned_q;
  assign err_misaligned_wpa_o = err_misaligned_wpa_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic open_twice;
  logic [NumSt-1:0] granted;

  always_comb begin
    open_twice = 1'b0;
    for (int unsigned i = 0; i < NumSt; i++) begin
      granted[i] = state_q[i] == EntGranted;
      for (int unsigned j = i + 1; j < NumSt; j++) begin
        open_twice |= open[i] && open[j] && line_q[i] == line_q[j];
      end
    end
  end

  a_one_open_per_line :
  assert property (disable iff (!rst_ni) !open_twice);

  a_res_entry :
  assert property (disable iff (!rst_ni) res_valid_q |-> 32'(res_entry_q) < NumSt);

  a_res_once :
  assert property (disable iff (!rst_ni)
    op_res |-> state_q[res_index] == EntAsked && !(op_valid_q && op_q.entry == res_entry_q));

  // an install grant goes to a waiting entry and always finds a free lock slot
  a_install_waiting :
  assert property (disable iff (!rst_ni)
    install_pending |-> res_kind_q == StGrant && state_q[res_index] == EntWaiting
                        && !wake_q[res_index] && !wake_err_q[res_index]);

  a_install_slot :
  assert property (disable iff (!rst_ni)
    install_pending |-> 32'(inflight_q) + 32'(locks_used) < NumStLocks);

  // while an entry waits, an op loads only with every slot free
  a_op_keeps_slot :
  assert property (disable iff (!rst_ni) op_load && any_waiting |-> reserved == '0);

  // A StWait may meet the wake of its own entry, which the entry takes as a wake.
  a_res_wake_apart :
  assert property (disable iff (!rst_ni)
    res_valid_q && res_kind_q != StWait |-> !wake_q[res_index] && !wake_err_q[res_index]);

  a_res_kind :
  assert property (disable iff (!rst_ni) res_valid_q |-> res_kind_q != 2'd3);

  a_slot_reserved :
  assert property (disable iff (!rst_ni) 32'(reserved) <= NumStLocks);

  a_res_in_flight :
  assert property (disable iff (!rst_ni) op_res |-> inflight_q != '0);

  a_locks_granted :
  assert property (disable iff (!rst_ni) $countones(granted) == 32'(locks_used));

  a_head_granted :
  assert property (disable iff (!rst_ni) bank_req_o |-> granted[head_index]);

  a_lock_line :
  assert property (disable iff (!rst_ni)
    bank_req_o |-> bank_row_o[RowW-1-:SetW] == line_q[head_index][SetW-1:0]);

  a_op_persist :
  assert property (disable iff (!rst_ni) op_valid_o && op_stop_i |=> op_valid_o && $stable(op_o));

  a_op_asked :
  assert property (disable iff (!rst_ni) op_valid_o |-> state_q[op_o.entry[IdxW-1:0]] == EntAsked);

  a_st_persist :
  assert property (disable iff (!rst_ni) st_valid_i && st_stop_o |=> st_valid_i && $stable(st_i));

  a_st_known :
  assert property (disable iff (!rst_ni) st_valid_i |-> !$isunknown({st_i.wpa, st_i.mask}));

  a_op_known :
  assert property (disable iff (!rst_ni) !$isunknown({op_valid_o, bank_req_o, st_stop_o}));

  for (genvar i = 0; i < NumSt; i++) begin : g_entry_check
    logic [LineBytes-1:0] mask_bits;
    logic [ LineBits-1:0] data_bits;

    always_comb begin
      for (int unsigned b = 0; b < LineBytes; b++) begin
        mask_bits[b]      = mask_q[i][b];
        data_bits[b*8+:8] = mask_q[i][b] ? data_q[i][b*8+:8] : 8'h00;
      end
    end

    a_mask_known :
    assert property (disable iff (!rst_ni) present[i] |-> !$isunknown(
        mask_bits
    ) && mask_bits != '0);

    a_data_known :
    assert property (disable iff (!rst_ni) present[i] |-> !$isunknown(data_bits));

    a_wake_waiting :
    assert property (disable iff (!rst_ni)
      wake_q[i] || wake_err_q[i] |-> state_q[i] == EntWaiting || (res_hit[i] && res_kind_q == StWait));

    a_wake_ungranted :
    assert property (disable iff (!rst_ni)
      wake_q[i] || wake_err_q[i] |-> !(res_hit[i] && res_kind_q == StGrant));

    a_no_free_before_landed :
    assert property (disable iff (!rst_ni) state_q[i] == EntGranted |=> state_q[i] != EntFree);

    a_granted_until_landed :
    assert property (disable iff (!rst_ni)
      state_q[i] == EntGranted && !(landed && head_entry == StBufW'(i)) |=> state_q[i] == EntGranted);

    a_no_wait_on_self :
    assert property (disable iff (!rst_ni) !wait_on_q[i][i]);

    a_no_grant_while_older :
    assert property (disable iff (!rst_ni) state_q[i] == EntGranted |-> wait_on_q[i] == '0);
  end
`endif

endmodule
