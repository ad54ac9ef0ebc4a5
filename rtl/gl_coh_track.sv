// Install passes of the fill buffer lines and the owed snoop data slots.
module gl_coh_track
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // FILL BUFFER LINES
  input  logic                       pass1_i,          // T0 admits a first pass
  input  logic [MshrW-1:0]           pass1_index_i,
  input  logic                       pass2_i,          // T0 admits a second pass
  input  logic [  FbW-1:0]           pass2_index_i,
  input  logic                       retry_i,          // T1 found no victim
  input  logic [  FbW-1:0]           retry_index_i,
  input  logic                       back_i,           // T1 found owed data in the line
  input  logic [  FbW-1:0]           back_index_i,
  input  logic                       written_i,        // T2 of a first pass
  input  logic                       written_drop_i,
  input  logic [  FbW-1:0]           written_index_i,
  input  logic [ WayW-1:0]           written_way_i,
  input  logic                       landed_i,         // fill write landed
  input  logic [MshrW-1:0]           landed_index_i,
  input  logic                       done_i,           // T2 of a second pass
  input  logic [  FbW-1:0]           done_index_i,
  output logic [NumFb-1:0]           pass2_req_o,
  output logic [NumFb-1:0]           retry_req_o,
  output logic [NumFb-1:0]           filling_o,
  output logic [NumFb-1:0][WayW-1:0] way_o,
  output logic [NumFb-1:0]           owes_o,

  // OWED DATA SLOTS, ONE PER SNOOP ID
  input  logic              owed_set_i,        // T2 leaves a snoop's data owed
  input  logic [SnpIdW-1:0] owed_set_id_i,
  input  logic              owed_set_in_fb_i,
  input  logic [  RowW-1:0] owed_set_row_i,
  input  logic [   FbW-1:0] owed_set_fb_i,
  input  logic              owed_take_i,       // T0 admits the read-out of the oldest
  output logic              owed_req_o,
  output logic              owed_in_fb_o,
  output logic [  RowW-1:0] owed_row_o,
  output logic [   FbW-1:0] owed_fb_o,
  output logic [SnpIdW-1:0] owed_id_o,
  input  logic              owed_done_i,       // T2 of the read-out
  input  logic [SnpIdW-1:0] owed_done_id_i,
  input  logic [SnpIdW-1:0] check_id_i,        // snoop in T1
  output logic              check_owed_o       // its id has a slot in use
);

  typedef enum logic [2:0] {
    FbIdle,
    FbRetry,  // no victim yet, first pass again
    FbPass1,
    FbWrite,  // fill write queued
    FbReady,  // data landed
    FbPass2
  } fb_phase_e;

  localparam int unsigned NumIds = 2 ** SnpIdW;

  fb_phase_e [ NumFb-1:0]           fb_phase_q;
  logic      [ NumFb-1:0][WayW-1:0] fb_way_q;
  logic      [ NumFb-1:0]           fb_owes_q;
  logic      [NumIds-1:0]           owed_valid_q;
  logic      [NumIds-1:0]           owed_in_fb_q;
  logic      [NumIds-1:0][RowW-1:0] owed_place_q;  // set and way, or set and fill buffer line

  // FILL BUFFER LINES
  always_comb begin
    for (int unsigned e = 0; e < NumFb; e++) begin
      // A line that owes snoop data stays out of both passes until its
      // read-out, which ranks below them at T0, has copied the data out.
      pass2_req_o[e] = fb_phase_q[e] == FbReady && !fb_owes_q[e];
      retry_req_o[e] = fb_phase_q[e] == FbRetry && !fb_owes_q[e];
      filling_o[e]   = fb_phase_q[e] == FbWrite || fb_phase_q[e] == FbReady
                       || fb_phase_q[e] == FbPass2;
    end
  end

  assign way_o  = fb_way_q;
  assign owes_o = fb_owes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fb_phase_q <= {NumFb{FbIdle}};
      fb_way_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < NumFb; e++) begin
        if (pass1_i && pass1_index_i == MshrW'(e)) fb_phase_q[e] <= FbPass1;
        if (pass2_i && pass2_index_i == FbW'(e)) fb_phase_q[e] <= FbPass2;
        if (retry_i && retry_index_i == FbW'(e)) fb_phase_q[e] <= FbRetry;
        if (back_i && back_index_i == FbW'(e)) fb_phase_q[e] <= FbReady;
        if (written_i && written_index_i == FbW'(e)) begin
          fb_phase_q[e] <= written_drop_i ? FbIdle : FbWrite;
          fb_way_q[e]   <= written_way_i;
        end
        if (landed_i && landed_index_i == MshrW'(e)) fb_phase_q[e] <= FbReady;
        if (done_i && done_index_i == FbW'(e)) fb_phase_q[e] <= FbIdle;
      end
    end
  end

  // OWED DATA SLOTS
  // The home has one snoop open per id at most, so a snoop always finds its
  // slot free. The set and the read-out are both T2 writes, never in one cycle.
  logic           done_in_fb;
  logic [FbW-1:0] done_fb;

  assign done_in_fb = owed_in_fb_q[owed_done_id_i];
  assign done_fb    = owed_place_q[owed_done_id_i][FbW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_valid_q <= '0;
      fb_owes_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (owed_set_i && owed_set_id_i == SnpIdW'(i)) owed_valid_q[i] <= 1'b1;
        if (owed_done_i && owed_done_id_i == SnpIdW'(i)) owed_valid_q[i] <= 1'b0;
      end
      for (int unsigned e = 0; e < NumFb; e++) begin
        if (owed_set_i && owed_set_in_fb_i && owed_set_fb_i == FbW'(e)) fb_owes_q[e] <= 1'b1;
        if (owed_done_i && done_in_fb && done_fb == FbW'(e)) fb_owes_q[e] <= 1'b0;
      end
    end
  end

  // a fill buffer line's place keeps the set, with the line in the way bits
  logic [RowW-1:0] set_place;

  assign set_place = owed_set_in_fb_i ? {owed_set_row_i[RowW-1:WayW], WayW'(owed_set_fb_i)}
                                      : owed_set_row_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumIds; i++) begin
      if (owed_set_i && owed_set_id_i == SnpIdW'(i)) begin
        owed_in_fb_q[i] <= owed_set_in_fb_i;
        owed_place_q[i] <= set_place;
      end
    end
  end

  // The check sees the slot that T2 writes in this cycle too, because a snoop
  // on another set is not sent back from T1 to read it a cycle later.
  assign check_owed_o = owed_valid_q[check_id_i] | (owed_set_i & owed_set_id_i == check_id_i);

  // READ-OUT ORDER
  // Snoop ids in the order of the T2 writes that left them owed. The head
  // leaves when its read-out is admitted, since a read-out is never sent back
  // to waiting. Every id is in the FIFO at most once, so it never fills.
  logic [SnpIdW-1:0] head_id;
  // The count is read by the assertions only, and the input never stops.
  /* verilator lint_off UNUSEDSIGNAL */
  logic              order_full;
  logic [  SnpIdW:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gl_fifo #(
    .T    (logic [SnpIdW-1:0]),
    .Depth(NumIds)
  ) u_owed_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(owed_set_i),
    .data_i (owed_set_id_i),
    .stop_o (order_full),
    .valid_o(owed_req_o),
    .data_o (head_id),
    .stop_i (~owed_take_i),
    .count_o(order_count)
  );

  assign owed_id_o    = head_id;
  assign owed_in_fb_o = owed_in_fb_q[head_id];
  assign owed_row_o   = owed_place_q[head_id];
  assign owed_fb_o    = owed_place_q[head_id][FbW-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_pass1_idle :
  assert property (disable iff (!rst_ni)
                   pass1_i |-> fb_phase_q[pass1_index_i[FbW-1:0]] inside {FbIdle, FbRetry});

  a_pass2_ready :
  assert property (disable iff (!rst_ni) pass2_i |-> fb_phase_q[pass2_index_i] == FbReady);

  a_landed_written :
  assert property (disable iff (!rst_ni) landed_i |-> fb_phase_q[landed_index_i[FbW-1:0]] == FbWrite);

  a_owed_set_free :
  assert property (disable iff (!rst_ni) owed_set_i |-> !owed_valid_q[owed_set_id_i]);

  a_owed_take_ready :
  assert property (disable iff (!rst_ni) owed_take_i |-> owed_req_o);

  a_owed_done_valid :
  assert property (disable iff (!rst_ni) owed_done_i |-> owed_valid_q[owed_done_id_i]);

  a_owed_one_t2 :
  assert property (disable iff (!rst_ni) !(owed_set_i && owed_done_i));

  a_owed_order_room :
  assert property (disable iff (!rst_ni) owed_set_i |-> !order_full);

  // every id waiting for its read-out has its slot
  a_owed_head_valid :
  assert property (disable iff (!rst_ni) owed_req_o |-> owed_valid_q[head_id]);

  a_owed_order_count :
  assert property (disable iff (!rst_ni) 32'(order_count) <= $countones(owed_valid_q));

  a_fb_owes_set_free :
  assert property (disable iff (!rst_ni)
                   owed_set_i && owed_set_in_fb_i |-> !fb_owes_q[owed_set_fb_i]);
`endif

endmodule
