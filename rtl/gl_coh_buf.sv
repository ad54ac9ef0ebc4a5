// Victim and snoop data buffers of the state pipe, its bank queue and DAT out.
module gl_coh_buf
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumFb = Cfg.NumFillBuf,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned NumSdb = Cfg.NumSnpDataBuf,
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1,
  localparam int unsigned SdbW = (NumSdb > 1) ? $clog2(NumSdb) : 1,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // VICTIM BUFFER FROM THE PIPE
  input  logic [ NumVb-1:0]            vb_resv_i,          // T0 reservation
  input  logic [ NumVb-1:0]            vb_release_i,       // reservation not used
  input  logic                         vb_alloc_i,         // T2 dirty victim
  input  logic [   VbW-1:0]            vb_alloc_index_i,
  input  logic [ LineW-1:0]            vb_alloc_line_i,
  input  logic                         vb_alloc_clean_i,   // WriteClean: no data until WbGo
  input  logic [  WayW-1:0]            vb_alloc_way_i,
  input  logic                         pin_stale_i,        // T2 snoop left a pinned line I
  input  logic [   VbW-1:0]            pin_stale_index_i,
  input  logic [ NumVb-1:0]            wbgo_take_i,        // T0 admits the WbGo pass
  input  logic                         wbgo_back_i,        // T1 sends it back to waiting
  input  logic                         wbgo_done_i,        // T2 of the pass
  input  logic [   VbW-1:0]            wbgo_index_i,       // of wbgo_back_i or wbgo_done_i
  input  logic                         vb_snoop_i,         // T2 snoop hit
  input  logic [   VbW-1:0]            vb_snoop_index_i,
  input  logic [SnpIdW-1:0]            vb_snoop_id_i,
  input  logic                         vb_snoop_data_i,
  output logic [ NumVb-1:0]            vb_free_o,
  output logic [ NumVb-1:0]            vb_valid_o,         // line held, for the MSHR compare
  output logic [ NumVb-1:0]            vb_live_o,          // line held and not stale, for snoops
  output logic [ NumVb-1:0][LineW-1:0] vb_line_o,
  output logic                         vb_busy_o,
  output logic [ NumVb-1:0]            vb_pinned_o,
  output logic [ NumVb-1:0][ WayW-1:0] vb_way_o,
  output logic [ NumVb-1:0]            wbgo_req_o,         // WbGo pass wanted

  // SNOOP DATA BUFFER FROM THE PIPE
  input  logic [  NumSdb-1:0] sdb_claim_i,
  input  logic                sdb_read_i,       // data from the banks
  input  logic                sdb_copy_i,       // data from a fill buffer line
  input  logic [    SdbW-1:0] sdb_index_i,
  input  logic [  SnpIdW-1:0] sdb_id_i,
  input  logic [LineBits-1:0] sdb_copy_data_i,
  output logic [  NumSdb-1:0] sdb_free_o,

  // BANK QUEUE FROM THE PIPE
  input  logic             bq_push_i,
  input  logic             bq_vict_i,           // read the victim, then write the fill
  input  logic             bq_rdvb_i,           // read into the victim buffer line only
  input  logic             bq_snoop_i,          // read into a snoop data buffer line
  input  logic [ RowW-1:0] bq_row_i,
  input  logic [MshrW-1:0] bq_fb_i,
  input  logic [  VbW-1:0] bq_vb_i,
  input  logic [ SdbW-1:0] bq_sdb_i,
  output logic             fill_landed_o,
  output logic [MshrW-1:0] fill_landed_index_o,

  // FILL DATA
  input logic [NumFb-1:0][LineBits-1:0] fb_data_i,

  // DATA ARRAY LINE PORT
  output logic                           bank_req_o,
  output logic                           bank_write_o,
  output logic [    RowW-1:0]            bank_row_o,
  output logic [NumBanks-1:0][WordW-1:0] bank_wdata_o,
  input  logic                           bank_gnt_i,
  input  logic [NumBanks-1:0][WordW-1:0] bank_rdata_i,

  // WBGO AND WBSTALE
  input  logic            wb_valid_i,
  input  gl_rsp_in_flit_t wb_i,
  output logic            wb_stop_o,

  // DAT OUT
  output logic             dat_valid_o,
  output gl_dat_out_flit_t dat_o,
  input  logic             dat_stop_i,

  output logic err_proto_o
);

  localparam int unsigned BqDepth = NumFb + NumVb + NumSdb;
  localparam int unsigned SrcW = (NumSdb + NumVb > 1) ? $clog2(NumSdb + NumVb) : 1;

  typedef enum logic [2:0] {
    VbFree,
    VbResv,
    VbWait,  // WriteBack sent, waiting for WbGo or WbStale
    VbGo,  // sending WbData
    VbStale,  // WbStale taken, snoop data still to send
    VbClean,  // WriteClean sent, way pinned, waiting for WbGo or WbStale
    VbCleanGo,  // WbGo taken, state pipe pass wanted
    VbCleanPass  // pass in the pipe
  } vb_phase_e;

  typedef enum logic [1:0] {
    SdbFree,
    SdbResv,
    SdbRead,
    SdbFull
  } sdb_phase_e;

  typedef struct packed {
    logic             vict;
    logic             rdvb;
    logic             snoop;
    logic [RowW-1:0]  row;
    logic [MshrW-1:0] fb;
    logic [VbW-1:0]   vb;
    logic [SdbW-1:0]  sdb;
  } bq_entry_t;

  // VICTIM BUFFER STATE
  vb_phase_e [NumVb-1:0] vb_phase_q;
  logic [NumVb-1:0][LineW-1:0] vb_line_q;
  logic [NumVb-1:0][WayW-1:0] vb_way_q;
  logic [NumVb-1:0] vb_have_q;
  logic [NumVb-1:0] vb_stale_q;
  logic [NumVb-1:0] vb_owed_q;  // SnpData due from this line
  logic [NumVb-1:0][SnpIdW-1:0] vb_snp_id_q;
  logic [NumVb-1:0][LineBits-1:0] vb_data_q;

  // SNOOP DATA BUFFER STATE
  sdb_phase_e [NumSdb-1:0] sdb_phase_q;
  logic [NumSdb-1:0][SnpIdW-1:0] sdb_id_q;
  logic [NumSdb-1:0][LineBits-1:0] sdb_data_q;

  // BANK QUEUE
  // The queue has an entry for every buffer line, so it never fills; only
  // the assertions read its stop and count.
  /* verilator lint_off UNUSEDSIGNAL */
  logic bq_in_stop;
  logic [$clog2(BqDepth+1)-1:0] bq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bq_valid;
  bq_entry_t bq_head;
  logic bq_pop;
  logic head_read_done_q;  // victim read of the head done, its fill write next
  logic head_read;
  logic rd_valid_q;
  logic rd_to_vb_q;
  logic [VbW-1:0] rd_vb_q;
  logic [SdbW-1:0] rd_sdb_q;

  gl_fifo #(
    .T    (bq_entry_t),
    .Depth(BqDepth)
  ) u_bank_queue (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid_i(bq_push_i),
    .data_i(
    '{
        vict: bq_vict_i,
        rdvb: bq_rdvb_i,
        snoop: bq_snoop_i,
        row: bq_row_i,
        fb: bq_fb_i,
        vb: bq_vb_i,
        sdb: bq_sdb_i
    }
    ),
    .stop_o(bq_in_stop),
    .valid_o(bq_valid),
    .data_o(bq_head),
    .stop_i(~bq_pop),
    .count_o(bq_count)
  );

  // Line operations are granted whole, one row on all eight banks.
  assign head_read = bq_head.snoop | bq_head.rdvb | (bq_head.vict & ~head_read_done_q);
  assign bank_req_o = bq_valid;
  assign bank_write_o = ~head_read;
  assign bank_row_o = bq_head.row;
  assign bank_wdata_o = fb_data_i[bq_head.fb[$clog2(NumFb)-1:0]];
  assign bq_pop = bq_valid & bank_gnt_i & (~head_read | bq_head.snoop | bq_head.rdvb);

  assign fill_landed_o = bq_valid & bank_gnt_i & ~head_read;
  assign fill_landed_index_o = bq_head.fb;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_read_done_q <= 1'b0;
      rd_valid_q       <= 1'b0;
      rd_to_vb_q       <= 1'b0;
      rd_vb_q          <= '0;
      rd_sdb_q         <= '0;
    end else begin
      if (bq_pop) head_read_done_q <= 1'b0;
      else if (bq_valid && bank_gnt_i && head_read) head_read_done_q <= 1'b1;
      rd_valid_q <= bq_valid & bank_gnt_i & head_read;
      rd_to_vb_q <= ~bq_head.snoop;
      rd_vb_q    <= bq_head.vb;
      rd_sdb_q   <= bq_head.sdb;
    end
  end

  // DAT OUT SELECTION
  // Snoop data goes ahead of writebacks. A line's two beats leave together.
  logic             [NumSdb+NumVb-1:0] dat_req;
  logic             [NumSdb+NumVb-1:0] dat_gnt;
  logic                                dat_busy_q;
  logic             [        SrcW-1:0] dat_src_q;
  logic                                dat_beat_q;
  logic             [        SrcW-1:0] dat_src;
  logic                                dat_any;
  logic                                eb_stop;
  logic                                out_valid;
  gl_dat_out_flit_t                    out_flit;
  logic             [    LineBits-1:0] out_line;
  logic                                out_snoop;
  logic             [      SnpIdW-1:0] out_id;
  logic                                line_sent;

  always_comb begin
    for (int unsigned s = 0; s < NumSdb; s++) begin
      dat_req[s] = sdb_phase_q[s] == SdbFull;
    end
    for (int unsigned v = 0; v < NumVb; v++) begin
      dat_req[NumSdb+v] = vb_have_q[v] & (vb_owed_q[v] | vb_phase_q[v] == VbGo);
    end
  end

  gl_prio_arb #(
    .N(NumSdb + NumVb)
  ) u_dat_arb (
    .req_i(dat_req),
    .gnt_o(dat_gnt)
  );

  always_comb begin
    dat_src = '0;
    for (int unsigned i = 0; i < NumSdb + NumVb; i++) begin
      if (dat_gnt[i]) dat_src = SrcW'(i);
    end
    if (dat_busy_q) dat_src = dat_src_q;
    dat_any = dat_busy_q | (|dat_req);
  end

  always_comb begin
    if (32'(dat_src) < NumSdb) begin
      out_line  = sdb_data_q[dat_src[SdbW-1:0]];
      out_snoop = 1'b1;
      out_id    = sdb_id_q[dat_src[SdbW-1:0]];
    end else begin
      out_line = vb_data_q[VbW'(32'(dat_src)-NumSdb)];
      out_snoop = vb_owed_q[VbW'(32'(dat_src)-NumSdb)];
      // WbData carries the WriteBack's txn, {1, victim buffer line}
      out_id    = out_snoop ? vb_snp_id_q[VbW'(32'(dat_src) - NumSdb)]
                            : SnpIdW'({1'b1, (TxnW - 1)'(32'(dat_src) - NumSdb)});
    end
    out_flit.op   = out_snoop ? DatSnpData : DatWbData;
    out_flit.id   = out_id;
    out_flit.beat = dat_beat_q;
    out_flit.data = dat_beat_q ? out_line[LineBits-1:BeatW] : out_line[BeatW-1:0];
  end

  // The offer is made only when the buffer takes it.
  assign out_valid = dat_any & ~eb_stop;
  assign line_sent = out_valid & dat_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_busy_q <= 1'b0;
      dat_src_q  <= '0;
      dat_beat_q <= 1'b0;
    end else if (out_valid) begin
      dat_busy_q <= ~dat_beat_q;
      dat_src_q  <= dat_src;
      dat_beat_q <= ~dat_beat_q;
    end
  end

  gl_eb #(
    .T(gl_dat_out_flit_t)
  ) u_dat_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid),
    .data_i (out_flit),
    .stop_o (eb_stop),
    .valid_o(dat_valid_o),
    .data_o (dat_o),
    .stop_i (dat_stop_i)
  );

  // WBGO AND WBSTALE
  // An entry that waits for its answer takes WbGo while it is live and
  // WbStale once a snoop has made it stale. Every other flit is dropped.
  logic [VbW-1:0] wb_index;
  logic           wb_named;  // txn names an entry of this build
  logic           wb_waits;
  logic           wb_take;
  logic           wb_go;
  logic           wb_stale;
  logic           wb_ready_q;

  assign wb_index    = wb_i.txn[VbW-1:0];
  assign wb_named    = wb_i.txn[TxnW-1] && wb_i.txn[TxnW-2:0] < (TxnW - 1)'(NumVb);
  assign wb_waits    = vb_phase_q[wb_index] inside {VbWait, VbClean};
  assign wb_stop_o   = ~wb_ready_q;
  assign wb_take     = wb_valid_i & wb_ready_q;
  assign wb_go       = wb_take & wb_named & wb_waits & wb_i.op == RspWbGo & ~vb_stale_q[wb_index];
  assign wb_stale    = wb_take & wb_named & wb_waits & wb_i.op == RspWbStale & vb_stale_q[wb_index];
  assign err_proto_o = wb_take & ~wb_go & ~wb_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wb_ready_q <= 1'b0;
    else wb_ready_q <= 1'b1;
  end

  // VICTIM BUFFER
  logic [NumVb-1:0] vb_sent;  // the entry's line enters DAT out

  always_comb begin
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_sent[v] = line_sent && 32'(dat_src) == NumSdb + v;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_phase_q  <= {NumVb{VbFree}};
      vb_line_q   <= '0;
      vb_way_q    <= '0;
      vb_have_q   <= '0;
      vb_stale_q  <= '0;
      vb_owed_q   <= '0;
      vb_snp_id_q <= '0;
    end else begin
      for (int unsigned v = 0; v < NumVb; v++) begin
        if (vb_resv_i[v]) vb_phase_q[v] <= VbResv;
        if (vb_release_i[v]) vb_phase_q[v] <= VbFree;

        if (vb_alloc_i && vb_alloc_index_i == VbW'(v)) begin
          vb_phase_q[v] <= vb_alloc_clean_i ? VbClean : VbWait;
          vb_line_q[v]  <= vb_alloc_line_i;
          vb_way_q[v]   <= vb_alloc_way_i;
          vb_have_q[v]  <= 1'b0;
          vb_stale_q[v] <= 1'b0;
          vb_owed_q[v]  <= 1'b0;
        end

        // WriteClean: the pass reads the way in T2, then WbData leaves
        if (pin_stale_i && pin_stale_index_i == VbW'(v)) vb_stale_q[v] <= 1'b1;
        if (wbgo_take_i[v]) vb_phase_q[v] <= VbCleanPass;
        if (wbgo_back_i && wbgo_index_i == VbW'(v)) vb_phase_q[v] <= VbCleanGo;
        if (wbgo_done_i && wbgo_index_i == VbW'(v)) begin
          vb_phase_q[v] <= VbGo;
          vb_have_q[v]  <= 1'b0;
        end

        if (rd_valid_q && rd_to_vb_q && rd_vb_q == VbW'(v)) vb_have_q[v] <= 1'b1;

        if (vb_snoop_i && vb_snoop_index_i == VbW'(v)) begin
          vb_stale_q[v]  <= 1'b1;
          vb_owed_q[v]   <= vb_snoop_data_i;
          vb_snp_id_q[v] <= vb_snoop_id_i;
        end

        if (wb_go && wb_index == VbW'(v)) begin
          vb_phase_q[v] <= vb_phase_q[v] == VbClean ? VbCleanGo : VbGo;
        end

        // The owed SnpData may enter DAT out in the cycle of the WbStale, and
        // the entry then frees at once.
        if (wb_stale && wb_index == VbW'(v)) begin
          vb_phase_q[v] <= vb_owed_q[v] && !vb_sent[v] ? VbStale : VbFree;
        end

        // a line leaves DAT out: SnpData first, then WbData
        if (vb_sent[v]) begin
          if (vb_owed_q[v]) begin
            vb_owed_q[v] <= 1'b0;
            if (vb_phase_q[v] == VbStale) vb_phase_q[v] <= VbFree;
          end else begin
            vb_phase_q[v] <= VbFree;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned v = 0; v < NumVb; v++) begin
      if (rd_valid_q && rd_to_vb_q && rd_vb_q == VbW'(v)) vb_data_q[v] <= bank_rdata_i;
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_free_o[v] = vb_phase_q[v] == VbFree;
      vb_valid_o[v] = vb_phase_q[v] != VbFree && vb_phase_q[v] != VbResv;
      vb_live_o[v] = vb_phase_q[v] == VbWait && !vb_stale_q[v];
      vb_pinned_o[v] = vb_phase_q[v] == VbClean && !vb_stale_q[v]
                       || vb_phase_q[v] == VbCleanGo || vb_phase_q[v] == VbCleanPass;
      wbgo_req_o[v] = vb_phase_q[v] == VbCleanGo;
    end
  end

  assign vb_line_o = vb_line_q;
  assign vb_way_o  = vb_way_q;
  assign vb_busy_o = |vb_valid_o;

  // SNOOP DATA BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sdb_phase_q <= {NumSdb{SdbFree}};
      sdb_id_q    <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSdb; s++) begin
        if (sdb_claim_i[s]) sdb_phase_q[s] <= SdbResv;
        if (sdb_index_i == SdbW'(s)) begin
          if (sdb_read_i) begin
            sdb_phase_q[s] <= SdbRead;
            sdb_id_q[s]    <= sdb_id_i;
          end
          if (sdb_copy_i) begin
            sdb_phase_q[s] <= SdbFull;
            sdb_id_q[s]    <= sdb_id_i;
          end
        end
        if (rd_valid_q && !rd_to_vb_q && rd_sdb_q == SdbW'(s)) sdb_phase_q[s] <= SdbFull;
        if (line_sent && 32'(dat_src) == s) sdb_phase_q[s] <= SdbFree;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSdb; s++) begin
      if (sdb_copy_i && sdb_index_i == SdbW'(s)) sdb_data_q[s] <= sdb_copy_data_i;
      if (rd_valid_q && !rd_to_vb_q && rd_sdb_q == SdbW'(s)) sdb_data_q[s] <= bank_rdata_i;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSdb; s++) begin
      sdb_free_o[s] = sdb_phase_q[s] == SdbFree;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_bank_queue_room :
  assert property (disable iff (!rst_ni) bq_push_i |-> !bq_in_stop);

  a_bank_queue_bound :
  assert property (disable iff (!rst_ni) 32'(bq_count) <= BqDepth);

  a_dat_onehot :
  assert property (disable iff (!rst_ni) $onehot0(dat_gnt));

  a_dat_persist :
  assert property (disable iff (!rst_ni) dat_valid_o & dat_stop_i |=> dat_valid_o && $stable(
      dat_o
  ));

  a_second_beat_ready :
  assert property (disable iff (!rst_ni) dat_busy_q |-> dat_any);

  a_vb_alloc_reserved :
  assert property (disable iff (!rst_ni) vb_alloc_i |-> vb_phase_q[vb_alloc_index_i] == VbResv);

  a_vb_resv_free :
  assert property (disable iff (!rst_ni) (vb_resv_i & ~vb_free_o) == '0);

  a_sdb_claim_free :
  assert property (disable iff (!rst_ni) (sdb_claim_i & ~sdb_free_o) == '0);

  a_sdb_fill_claimed :
  assert property (disable iff (!rst_ni)
                   (sdb_read_i | sdb_copy_i) |-> sdb_phase_q[sdb_index_i] == SdbResv);

  a_vb_snoop_live :
  assert property (disable iff (!rst_ni) vb_snoop_i |-> vb_live_o[vb_snoop_index_i]);

  a_wb_expected :
  assert property (disable iff (!rst_ni) !err_proto_o);

  logic [NumVb-1:0] vb_stale_idle;  // WbStale taken, no SnpData left to send

  always_comb begin
    for (int unsigned v = 0; v < NumVb; v++) begin
      vb_stale_idle[v] = vb_phase_q[v] == VbStale && !vb_owed_q[v];
    end
  end

  a_vb_stale_owes :
  assert property (disable iff (!rst_ni) vb_stale_idle == '0);

  // a WriteClean entry holds no data until its pass, and sends no SnpData
  a_clean_no_snoop_data :
  assert property (disable iff (!rst_ni)
                   vb_phase_q[pin_stale_index_i] == VbClean |-> !vb_owed_q[pin_stale_index_i]);

  // a snoop leaves a pinned line I only before WbGo
  a_pin_stale_before_go :
  assert property (disable iff (!rst_ni) pin_stale_i |-> vb_phase_q[pin_stale_index_i] == VbClean);

  a_wbgo_take_wanted :
  assert property (disable iff (!rst_ni) (wbgo_take_i & ~wbgo_req_o) == '0);

  a_wbgo_in_pass :
  assert property (disable iff (!rst_ni)
                   wbgo_back_i | wbgo_done_i |-> vb_phase_q[wbgo_index_i] == VbCleanPass);

  a_rdvb_alone :
  assert property (disable iff (!rst_ni) bq_push_i & bq_rdvb_i |-> !bq_vict_i && !bq_snoop_i);
`endif

endmodule
