// Eight one-port data banks, each with its own arbiter.
module gl_data_arr
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned RowW = SetW + WayW
) (
  input logic clk_i,
  input logic rst_ni,

  // S1 READS
  input  logic [NumPipes-1:0]            s1_req_i,
  input  logic [NumPipes-1:0][BankW-1:0] s1_bank_i,
  input  logic [NumPipes-1:0][ RowW-1:0] s1_row_i,
  output logic [NumPipes-1:0]            s1_gnt_o,
  output logic [NumPipes-1:0][WordW-1:0] s1_rdata_o,

  // S2 REPLAY READS
  input  logic [NumPipes-1:0]            s2_req_i,
  input  logic [NumPipes-1:0][BankW-1:0] s2_bank_i,
  input  logic [NumPipes-1:0][ RowW-1:0] s2_row_i,
  output logic [NumPipes-1:0]            s2_gnt_o,
  output logic [NumPipes-1:0][WordW-1:0] s2_rdata_o,

  // STORE LINE PORT
  input  logic                           st_req_i,
  input  logic                           st_write_i,
  input  logic [    RowW-1:0]            st_row_i,
  input  logic [NumBanks-1:0]            st_sel_i,
  input  logic [NumBanks-1:0][WordW-1:0] st_wdata_i,
  output logic                           st_gnt_o,
  output logic [NumBanks-1:0][WordW-1:0] st_rdata_o,

  // ATOMIC WORD PORT
  input  logic                     amo_req_i,
  input  logic         [BankW-1:0] amo_bank_i,
  input  gl_bank_req_t             amo_i,
  output logic                     amo_gnt_o,
  output logic         [WordW-1:0] amo_rdata_o,

  // STATE PIPE LINE PORT
  input  logic                           coh_req_i,
  input  logic                           coh_write_i,
  input  logic [    RowW-1:0]            coh_row_i,
  input  logic [NumBanks-1:0][WordW-1:0] coh_wdata_i,
  output logic                           coh_gnt_o,
  output logic [NumBanks-1:0][WordW-1:0] coh_rdata_o
);

  localparam int unsigned NumRows = NumSets * Cfg.NumWays;
  localparam int unsigned WaySelW = $clog2(Cfg.NumWays);
  localparam int unsigned AddrW = SetW + WaySelW;

  // Requester slots of one bank, highest priority first. The locked accesses
  // of the store buffer and the atomic unit go first, so a line lock lasts a
  // fixed number of cycles whatever the loads and the state pipe ask. A
  // requester refused often enough in a row is raised above the plain ranks.
  localparam int unsigned SlotSt = 0;
  localparam int unsigned SlotAmo = 1;
  localparam int unsigned SlotCohRaised = 2;
  localparam int unsigned SlotReplayRaised = 3;
  localparam int unsigned SlotS1Raised = 4;
  localparam int unsigned SlotReplay = 5;
  localparam int unsigned SlotCoh = 6;
  localparam int unsigned SlotS1 = 7;
  localparam int unsigned NumSlots = 8;

  // Refusals that raise a requester. The replay count is in asks, the others
  // in cycles. A replay raise of 3 keeps the raised replays of one pipe four
  // cycles apart, which the S1 bound needs.
  localparam int unsigned CohRaise = 3;
  localparam int unsigned ReplayRaise = 3;
  localparam int unsigned S1Raise = 3;
  localparam int unsigned RaiseW = 2;

  // RAISE COUNTERS
  logic [  RaiseW-1:0]             coh_refused_q;
  logic                            coh_raised;

  logic [NumPipes-1:0][RaiseW-1:0] replay_refused_q;
  logic [NumPipes-1:0]             replay_asked_q;  // asked in the last cycle
  logic [NumPipes-1:0]             replay_raised;

  logic [NumPipes-1:0][RaiseW-1:0] s1_refused_q;
  logic [NumPipes-1:0]             s1_raised;

  assign coh_raised = coh_refused_q == RaiseW'(CohRaise);

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      replay_raised[p] = replay_refused_q[p] == RaiseW'(ReplayRaise);
      s1_raised[p]     = s1_refused_q[p] == RaiseW'(S1Raise);
    end
  end

  // A refused replay asks again only after S2 has read its tags once more, so
  // its count is kept over one quiet cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_refused_q    <= '0;
      replay_refused_q <= '0;
      replay_asked_q   <= '0;
      s1_refused_q     <= '0;
    end else begin
      if (!coh_req_i || coh_gnt_o) coh_refused_q <= '0;
      else if (!coh_raised) coh_refused_q <= coh_refused_q + 1'b1;

      for (int unsigned p = 0; p < NumPipes; p++) begin
        if (s2_gnt_o[p] || (!s2_req_i[p] && !replay_asked_q[p])) replay_refused_q[p] <= '0;
        else if (s2_req_i[p] && !replay_raised[p])
          replay_refused_q[p] <= replay_refused_q[p] + 1'b1;

        if (!s1_req_i[p] || s1_gnt_o[p]) s1_refused_q[p] <= '0;
        else if (!s1_raised[p]) s1_refused_q[p] <= s1_refused_q[p] + 1'b1;
      end
      replay_asked_q <= s2_req_i;
    end
  end

  // BANK REQUESTS
  // The line port takes all its banks or none, so it is qualified against the
  // raw requests that outrank it before it enters the bank arbiters. The store
  // port outranks everything and always gets all of its banks.
  logic [NumBanks-1:0][NumSlots-1:0] slot_req;
  logic [NumBanks-1:0][NumSlots-1:0] slot_gnt;
  logic [NumBanks-1:0][NumPipes-1:0] s1_bank_req;
  logic [NumBanks-1:0][NumPipes-1:0] s1_bank_gnt;
  logic [NumBanks-1:0][NumPipes-1:0] s2_bank_req;
  logic [NumBanks-1:0][NumPipes-1:0] s2_bank_gnt;
  logic [NumBanks-1:0]               locked_req;
  logic [NumBanks-1:0]               above_coh;  // a requester that outranks the plain line port
  logic                              coh_ok;

  always_comb begin
    slot_req = '0;
    s1_bank_req = '0;
    s2_bank_req = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        s1_bank_req[b][p] = s1_req_i[p] && s1_bank_i[p] == BankW'(b);
        s2_bank_req[b][p] = s2_req_i[p] && s2_bank_i[p] == BankW'(b);
      end
      slot_req[b][SlotSt] = st_req_i && st_sel_i[b];
      slot_req[b][SlotAmo] = amo_req_i && amo_bank_i == BankW'(b);
      slot_req[b][SlotReplayRaised] = |(s2_bank_req[b] & replay_raised);
      slot_req[b][SlotS1Raised] = |(s1_bank_req[b] & s1_raised);
      slot_req[b][SlotReplay] = |s2_bank_req[b];
      slot_req[b][SlotS1] = |s1_bank_req[b];

      locked_req[b] = slot_req[b][SlotSt] | slot_req[b][SlotAmo];
      above_coh[b] = locked_req[b] | slot_req[b][SlotReplay] | slot_req[b][SlotS1Raised];
    end

    // LINE PORT
    coh_ok = coh_req_i && (coh_raised ? locked_req == '0 : above_coh == '0);

    for (int unsigned b = 0; b < NumBanks; b++) begin
      slot_req[b][SlotCohRaised] = coh_ok && coh_raised;
      slot_req[b][SlotCoh] = coh_ok && !coh_raised;
    end
  end

  // ARBITERS
  // A raised requester is preferred over a plain one of the same kind, and
  // the pointers move past every winner whatever its rank.
  localparam int unsigned PipeIndexW = (NumPipes > 1) ? $clog2(NumPipes) : 1;

  logic [NumBanks-1:0][PipeIndexW-1:0] s1_winner;
  logic [NumBanks-1:0][PipeIndexW-1:0] s2_winner;
  logic [NumBanks-1:0][  NumPipes-1:0] s1_pick_req;
  logic [NumBanks-1:0][  NumPipes-1:0] s2_pick_req;
  logic [NumBanks-1:0]                 s1_slot_gnt;
  logic [NumBanks-1:0]                 s2_slot_gnt;
  logic [NumBanks-1:0]                 coh_slot_gnt;

  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    gl_prio_arb #(
      .N(NumSlots)
    ) u_prio (
      .req_i(slot_req[b]),
      .gnt_o(slot_gnt[b])
    );

    assign s1_pick_req[b] = slot_req[b][SlotS1Raised] ? s1_bank_req[b] & s1_raised : s1_bank_req[b];
    assign s2_pick_req[b] = slot_req[b][SlotReplayRaised] ?
        s2_bank_req[b] & replay_raised : s2_bank_req[b];
    assign s1_slot_gnt[b] = slot_gnt[b][SlotS1Raised] | slot_gnt[b][SlotS1];
    assign s2_slot_gnt[b] = slot_gnt[b][SlotReplayRaised] | slot_gnt[b][SlotReplay];
    assign coh_slot_gnt[b] = slot_gnt[b][SlotCohRaised] | slot_gnt[b][SlotCoh];

    // The pointer moves whenever an S1 read wins the bank, whether or not the
    // pipe then uses the data, so neither pipe can hold the bank for long.
    if (NumPipes > 1) begin : g_rr
      gl_rr_arb #(
        .N(NumPipes)
      ) u_s1_rr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (s1_pick_req[b]),
        .advance_i  (s1_slot_gnt[b]),
        .gnt_o      (s1_bank_gnt[b]),
        .gnt_index_o(s1_winner[b])
      );

      gl_rr_arb #(
        .N(NumPipes)
      ) u_s2_rr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (s2_pick_req[b]),
        .advance_i  (s2_slot_gnt[b]),
        .gnt_o      (s2_bank_gnt[b]),
        .gnt_index_o(s2_winner[b])
      );
    end else begin : g_single
      assign s1_bank_gnt[b] = s1_pick_req[b];
      assign s1_winner[b]   = '0;
      assign s2_bank_gnt[b] = s2_pick_req[b];
      assign s2_winner[b]   = '0;
    end
  end

  // GRANTS
  always_comb begin
    s1_gnt_o  = '0;
    s2_gnt_o  = '0;
    amo_gnt_o = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        s1_gnt_o[p] = s1_gnt_o[p] | (s1_slot_gnt[b] & s1_bank_gnt[b][p]);
        s2_gnt_o[p] = s2_gnt_o[p] | (s2_slot_gnt[b] & s2_bank_gnt[b][p]);
      end
      amo_gnt_o = amo_gnt_o | slot_gnt[b][SlotAmo];
    end
  end

  assign coh_gnt_o = coh_ok;
  assign st_gnt_o  = st_req_i;

  // BANK PORTS
  logic [NumBanks-1:0]            ram_req;
  logic [NumBanks-1:0]            ram_we;
  logic [NumBanks-1:0][ RowW-1:0] ram_row;
  logic [NumBanks-1:0][WordW-1:0] ram_wdata;
  logic [NumBanks-1:0][WordW-1:0] ram_rdata;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ram_req[b] = |slot_gnt[b];
      ram_we[b] = (slot_gnt[b][SlotSt] & st_write_i) | (slot_gnt[b][SlotAmo] & amo_i.write) |
          (coh_slot_gnt[b] & coh_write_i);

      ram_row[b] = '0;
      ram_wdata[b] = '0;
      if (s2_slot_gnt[b]) ram_row[b] = s2_row_i[s2_winner[b]];
      if (s1_slot_gnt[b]) ram_row[b] = s1_row_i[s1_winner[b]];
      if (slot_gnt[b][SlotSt]) begin
        ram_row[b]   = st_row_i;
        ram_wdata[b] = st_wdata_i[b];
      end
      if (slot_gnt[b][SlotAmo]) begin
        ram_row[b]   = amo_i.row;
        ram_wdata[b] = amo_i.wdata;
      end
      if (coh_slot_gnt[b]) begin
        ram_row[b]   = coh_row_i;
        ram_wdata[b] = coh_wdata_i[b];
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [AddrW-1:0] addr;

    // The row is {set, way}; the small build drops the unused way bit.
    assign addr = {ram_row[b][RowW-1-:SetW], ram_row[b][WaySelW-1:0]};

    gl_ram_1p #(
      .Rows (NumRows),
      .Width(WordW)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req[b]),
      .we_i   (ram_we[b]),
      .addr_i (addr),
      .wdata_i(ram_wdata[b]),
      .rdata_o(ram_rdata[b])
    );
  end

  // READ RETURN
  logic [NumPipes-1:0][BankW-1:0] s1_bank_q;
  logic [NumPipes-1:0][BankW-1:0] s2_bank_q;
  logic [   BankW-1:0]            amo_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_bank_q  <= '0;
      s2_bank_q  <= '0;
      amo_bank_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        if (s1_gnt_o[p]) s1_bank_q[p] <= s1_bank_i[p];
        if (s2_gnt_o[p]) s2_bank_q[p] <= s2_bank_i[p];
      end
      if (amo_gnt_o) amo_bank_q <= amo_bank_i;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      s1_rdata_o[p] = ram_rdata[s1_bank_q[p]];
      s2_rdata_o[p] = ram_rdata[s2_bank_q[p]];
    end
  end

  assign st_rdata_o  = ram_rdata;
  assign amo_rdata_o = ram_rdata[amo_bank_q];
  assign coh_rdata_o = ram_rdata;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // Every grant of one bank, by external port.
  logic [NumBanks-1:0][2*NumPipes+2:0] bank_users;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        bank_users[b][p] = s1_gnt_o[p] && s1_bank_i[p] == BankW'(b);
        bank_users[b][NumPipes+p] = s2_gnt_o[p] && s2_bank_i[p] == BankW'(b);
      end
      bank_users[b][2*NumPipes]   = st_gnt_o && st_sel_i[b];
      bank_users[b][2*NumPipes+1] = amo_gnt_o && amo_bank_i == BankW'(b);
      bank_users[b][2*NumPipes+2] = coh_gnt_o;
    end
  end

  // LONGEST WAITS
  // Every count restarts in a cycle in which a locked access asks for the
  // bank (any bank for the line port), because the locked ports may refuse
  // anything for as long as their own runs last.
  localparam int unsigned LockedRunMax = 4;  // store port cycles in a row
  localparam int unsigned CohWaitMax = CohRaise;
  localparam int unsigned CohRunMax = CohRaise + LockedRunMax;
  localparam int unsigned ReplayWaitMax = ReplayRaise + 3;
  localparam int unsigned S1WaitMax = S1Raise + 7;

  int unsigned coh_wait_q;  // refused cycles since the last locked access
  int unsigned coh_run_q;  // refused cycles in a row
  int unsigned replay_wait_q[NumPipes];  // refused asks since the last locked access
  int unsigned s1_wait_q[NumPipes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_wait_q <= 0;
      coh_run_q  <= 0;
      for (int unsigned p = 0; p < NumPipes; p++) begin
        replay_wait_q[p] <= 0;
        s1_wait_q[p]     <= 0;
      end
    end else begin
      if (!coh_req_i || coh_gnt_o) begin
        coh_wait_q <= 0;
        coh_run_q  <= 0;
      end else begin
        coh_wait_q <= (locked_req != '0) ? 0 : coh_wait_q + 1;
        coh_run_q  <= coh_run_q + 1;
      end

      for (int unsigned p = 0; p < NumPipes; p++) begin
        if (s2_gnt_o[p] || (!s2_req_i[p] && !replay_asked_q[p])) replay_wait_q[p] <= 0;
        else if (s2_req_i[p])
          replay_wait_q[p] <= locked_req[s2_bank_i[p]] ? 0 : replay_wait_q[p] + 1;

        if (!s1_req_i[p] || s1_gnt_o[p]) s1_wait_q[p] <= 0;
        else s1_wait_q[p] <= locked_req[s1_bank_i[p]] ? 0 : s1_wait_q[p] + 1;
      end
    end
  end

  a_coh_wait :
  assert property (disable iff (!rst_ni) coh_wait_q <= CohWaitMax);

  a_coh_run :
  assert property (disable iff (!rst_ni) coh_run_q <= CohRunMax);

  a_coh_raised_first :
  assert property (disable iff (!rst_ni) coh_req_i && coh_raised && locked_req == '0 |-> coh_gnt_o);

  for (genvar p = 0; p < NumPipes; p++) begin : g_pipe_check
    a_replay_wait :
    assert property (disable iff (!rst_ni) replay_wait_q[p] <= ReplayWaitMax);

    a_s1_wait :
    assert property (disable iff (!rst_ni) s1_wait_q[p] <= S1WaitMax);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    a_one_user :
    assert property (disable iff (!rst_ni) $onehot0(bank_users[b]));

    a_slot_onehot :
    assert property (disable iff (!rst_ni) $onehot0(slot_gnt[b]));

    a_coh_whole :
    assert property (disable iff (!rst_ni) coh_gnt_o |-> coh_slot_gnt[b]);

    a_st_whole :
    assert property (disable iff (!rst_ni) st_gnt_o && st_sel_i[b] |-> slot_gnt[b][SlotSt]);

    a_busy_bank_used :
    assert property (disable iff (!rst_ni) (slot_req[b] != '0) |-> ram_req[b]);

    a_way_range :
    assert property (disable iff (!rst_ni)
      ram_req[b] |-> int'(ram_row[b][WayW-1:0]) < int'(Cfg.NumWays));
  end

  a_s1_gnt_req :
  assert property (disable iff (!rst_ni) (s1_gnt_o & ~s1_req_i) == '0);

  a_s2_gnt_req :
  assert property (disable iff (!rst_ni) (s2_gnt_o & ~s2_req_i) == '0);

  a_st_gnt_req :
  assert property (disable iff (!rst_ni) st_gnt_o |-> st_req_i && st_sel_i != '0);

  a_amo_gnt_req :
  assert property (disable iff (!rst_ni) amo_gnt_o |-> amo_req_i);

  a_coh_gnt_req :
  assert property (disable iff (!rst_ni) coh_gnt_o |-> coh_req_i);

  // The atomic unit starts only on an empty store buffer and holds it empty,
  // so the two locked ports never meet and neither is ever refused.
  a_locked_apart :
  assert property (disable iff (!rst_ni) !(st_req_i && amo_req_i));

  a_amo_granted :
  assert property (disable iff (!rst_ni) amo_req_i |-> amo_gnt_o);

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown(
      {s1_req_i, s2_req_i, st_req_i, amo_req_i, coh_req_i}
  ));
`endif

endmodule
