// Install passes of the fill buffer lines and the owed snoop data slots.
module gl_coh_track
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter int unsigned NumOwed = 8,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned FbW = (NumFb > 1) ? $clog2(NumFb) : 1,
  localparam int unsigned OwedW = $clog2(NumOwed),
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

  // OWED DATA SLOTS
  input  logic               owed_resv_i,        // T0 admits a snoop
  output logic               owed_room_o,
  output logic [  OwedW-1:0] owed_free_index_o,
  input  logic               owed_set_i,         // T2 of a snoop
  input  logic [  OwedW-1:0] owed_set_index_i,
  input  logic               owed_set_owe_i,
  input  logic               owed_set_in_fb_i,
  input  logic [   RowW-1:0] owed_set_row_i,
  input  logic [    FbW-1:0] owed_set_fb_i,
  input  logic [ SnpIdW-1:0] owed_set_id_i,
  input  logic [NumOwed-1:0] owed_busy_i,        // its read-out is in the pipe
  output logic               owed_req_o,
  output logic [  OwedW-1:0] owed_index_o,
  output logic               owed_in_fb_o,
  output logic [   RowW-1:0] owed_row_o,
  output logic [    FbW-1:0] owed_fb_o,
  output logic [ SnpIdW-1:0] owed_id_o,
  input  logic               owed_done_i,        // T2 of the read-out
  input  logic [  OwedW-1:0] owed_done_index_i
);

  typedef enum logic [2:0] {
    FbIdle,
    FbRetry,  // no victim yet, first pass again
    FbPass1,
    FbWrite,  // fill write queued
    FbReady,  // data landed
    FbPass2
  } fb_phase_e;

  typedef enum logic [1:0] {
    OwedFree,
    OwedResv,
    OwedWay,
    OwedFb
  } owed_phase_e;

  fb_phase_e   [  NumFb-1:0]             fb_phase_q;
  logic        [  NumFb-1:0][  WayW-1:0] fb_way_q;
  owed_phase_e [NumOwed-1:0]             owed_phase_q;
  logic        [NumOwed-1:0][  RowW-1:0] owed_row_q;
  logic        [NumOwed-1:0][   FbW-1:0] owed_fb_q;
  logic        [NumOwed-1:0][SnpIdW-1:0] owed_id_q;

  logic        [NumOwed-1:0]             owed_free;
  logic        [NumOwed-1:0]             owed_free_first;
  logic        [NumOwed-1:0]             owed_ready;
  logic        [NumOwed-1:0]             owed_ready_first;

  // FILL BUFFER LINES
  always_comb begin
    for (int unsigned e = 0; e < NumFb; e++) begin
      owes_o[e] = 1'b0;
      for (int unsigned o = 0; o < NumOwed; o++) begin
        owes_o[e] |= owed_phase_q[o] == OwedFb && owed_fb_q[o] == FbW'(e);
      end
      // A line that owes snoop data stays out of both passes until its
      // read-out, which ranks below them at T0, has copied the data out.
      pass2_req_o[e] = fb_phase_q[e] == FbReady && !owes_o[e];
      retry_req_o[e] = fb_phase_q[e] == FbRetry && !owes_o[e];
      filling_o[e]   = fb_phase_q[e] == FbWrite || fb_phase_q[e] == FbReady
                       || fb_phase_q[e] == FbPass2;
    end
  end

  assign way_o = fb_way_q;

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
  always_comb begin
    for (int unsigned o = 0; o < NumOwed; o++) begin
      owed_free[o]  = owed_phase_q[o] == OwedFree;
      owed_ready[o] = (owed_phase_q[o] == OwedWay || owed_phase_q[o] == OwedFb) && !owed_busy_i[o];
    end
  end

  gl_prio_arb #(
    .N(NumOwed)
  ) u_free_arb (
    .req_i(owed_free),
    .gnt_o(owed_free_first)
  );

  // OLDEST READY LINE
  logic [NumOwed-1:0][NumOwed-1:0] owed_older_q;  // [o][k]: o became owed before k

  always_comb begin
    for (int unsigned o = 0; o < NumOwed; o++) begin
      owed_ready_first[o] = owed_ready[o];
      for (int unsigned k = 0; k < NumOwed; k++) begin
        if (k != o && owed_ready[k] && owed_older_q[k][o]) owed_ready_first[o] = 1'b0;
      end
    end
  end

  always_comb begin
    owed_free_index_o = '0;
    owed_index_o      = '0;
    for (int unsigned o = 0; o < NumOwed; o++) begin
      if (owed_free_first[o]) owed_free_index_o = OwedW'(o);
      if (owed_ready_first[o]) owed_index_o = OwedW'(o);
    end
  end

  assign owed_room_o = |owed_free;
  assign owed_req_o = |owed_ready;
  assign owed_in_fb_o = owed_phase_q[owed_index_o] == OwedFb;
  assign owed_row_o = owed_row_q[owed_index_o];
  assign owed_fb_o = owed_fb_q[owed_index_o];
  assign owed_id_o = owed_id_q[owed_index_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_phase_q <= {NumOwed{OwedFree}};
      owed_row_q   <= '0;
      owed_fb_q    <= '0;
      owed_id_q    <= '0;
    end else begin
      for (int unsigned o = 0; o < NumOwed; o++) begin
        if (owed_resv_i && owed_free_first[o]) owed_phase_q[o] <= OwedResv;
        if (owed_set_i && owed_set_index_i == OwedW'(o)) begin
          if (!owed_set_owe_i) owed_phase_q[o] <= OwedFree;
          else owed_phase_q[o] <= owed_set_in_fb_i ? OwedFb : OwedWay;
          owed_row_q[o] <= owed_set_row_i;
          owed_fb_q[o]  <= owed_set_fb_i;
          owed_id_q[o]  <= owed_set_id_i;
        end
        if (owed_done_i && owed_done_index_i == OwedW'(o)) owed_phase_q[o] <= OwedFree;
      end
    end
  end

  // OWED AGE
  // A slot that becomes owed is younger than every other slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_older_q <= '0;
    end else if (owed_set_i && owed_set_owe_i) begin
      for (int unsigned k = 0; k < NumOwed; k++) begin
        owed_older_q[owed_set_index_i][k] <= 1'b0;
        owed_older_q[k][owed_set_index_i] <= OwedW'(k) != owed_set_index_i;
      end
    end
  end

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

  a_owed_resv_room :
  assert property (disable iff (!rst_ni) owed_resv_i |-> owed_room_o);

  a_owed_set_reserved :
  assert property (disable iff (!rst_ni) owed_set_i |-> owed_phase_q[owed_set_index_i] == OwedResv);

  // exactly one oldest ready line
  a_owed_oldest_one :
  assert property (disable iff (!rst_ni) owed_req_o |-> $onehot(owed_ready_first));

  a_owed_done_owing :
  assert property (disable iff (!rst_ni)
                   owed_done_i |-> owed_phase_q[owed_done_index_i] inside {OwedWay, OwedFb});
`endif

endmodule
