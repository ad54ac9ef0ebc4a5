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
  // fixed number of cycles whatever the loads and the state pipe ask.
  localparam int unsigned SlotSt = 0;
  localparam int unsigned SlotAmo = 1;
  localparam int unsigned SlotReplay0 = 2;
  localparam int unsigned SlotReplay1 = 3;
  localparam int unsigned SlotCoh = 4;
  localparam int unsigned SlotS1 = 5;
  localparam int unsigned NumSlots = 6;

  // BANK REQUESTS
  // The line port takes all its banks or none, so it is qualified against the
  // raw requests that outrank it before it enters the bank arbiters. The store
  // port outranks everything and always gets all of its banks.
  logic [NumBanks-1:0][NumSlots-1:0] slot_req;
  logic [NumBanks-1:0][NumSlots-1:0] slot_gnt;
  logic [NumBanks-1:0][NumPipes-1:0] s1_bank_req;
  logic [NumBanks-1:0][NumPipes-1:0] s1_bank_gnt;
  logic [NumBanks-1:0]               above_coh;  // a requester that outranks the line port
  logic                              coh_ok;

  always_comb begin
    slot_req = '0;
    s1_bank_req = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        s1_bank_req[b][p] = s1_req_i[p] && s1_bank_i[p] == BankW'(b);
      end
      slot_req[b][SlotSt]      = st_req_i && st_sel_i[b];
      slot_req[b][SlotAmo]     = amo_req_i && amo_bank_i == BankW'(b);
      slot_req[b][SlotReplay0] = s2_req_i[0] && s2_bank_i[0] == BankW'(b);
      if (NumPipes > 1) begin
        slot_req[b][SlotReplay1] = s2_req_i[NumPipes-1] && s2_bank_i[NumPipes-1] == BankW'(b);
      end
      slot_req[b][SlotS1] = |s1_bank_req[b];

      above_coh[b] = slot_req[b][SlotSt] | slot_req[b][SlotAmo] | slot_req[b][SlotReplay0] |
          slot_req[b][SlotReplay1];
    end

    // LINE PORT
    coh_ok = coh_req_i && above_coh == '0;

    for (int unsigned b = 0; b < NumBanks; b++) begin
      slot_req[b][SlotCoh] = coh_ok;
    end
  end

  // ARBITERS
  localparam int unsigned PipeIndexW = (NumPipes > 1) ? $clog2(NumPipes) : 1;

  logic [NumBanks-1:0][PipeIndexW-1:0] s1_winner;

  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    gl_prio_arb #(
      .N(NumSlots)
    ) u_prio (
      .req_i(slot_req[b]),
      .gnt_o(slot_gnt[b])
    );

    // The pointer moves whenever an S1 read wins the bank, whether or not the
    // pipe then uses the data, so neither pipe can hold the bank for long.
    if (NumPipes > 1) begin : g_rr
      gl_rr_arb #(
        .N(NumPipes)
      ) u_s1_rr (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (s1_bank_req[b]),
        .advance_i  (slot_gnt[b][SlotS1]),
        .gnt_o      (s1_bank_gnt[b]),
        .gnt_index_o(s1_winner[b])
      );
    end else begin : g_single
      assign s1_bank_gnt[b] = s1_bank_req[b];
      assign s1_winner[b]   = '0;
    end
  end

  // GRANTS
  always_comb begin
    s1_gnt_o  = '0;
    s2_gnt_o  = '0;
    amo_gnt_o = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned p = 0; p < NumPipes; p++) begin
        s1_gnt_o[p] = s1_gnt_o[p] | (slot_gnt[b][SlotS1] & s1_bank_gnt[b][p]);
      end
      s2_gnt_o[0] = s2_gnt_o[0] | slot_gnt[b][SlotReplay0];
      if (NumPipes > 1) begin
        s2_gnt_o[NumPipes-1] = s2_gnt_o[NumPipes-1] | slot_gnt[b][SlotReplay1];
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
          (slot_gnt[b][SlotCoh] & coh_write_i);

      ram_row[b] = '0;
      ram_wdata[b] = '0;
      if (slot_gnt[b][SlotReplay0]) ram_row[b] = s2_row_i[0];
      if (slot_gnt[b][SlotReplay1]) ram_row[b] = s2_row_i[NumPipes-1];
      if (slot_gnt[b][SlotS1]) ram_row[b] = s1_row_i[s1_winner[b]];
      if (slot_gnt[b][SlotSt]) begin
        ram_row[b]   = st_row_i;
        ram_wdata[b] = st_wdata_i[b];
      end
      if (slot_gnt[b][SlotAmo]) begin
        ram_row[b]   = amo_i.row;
        ram_wdata[b] = amo_i.wdata;
      end
      if (slot_gnt[b][SlotCoh]) begin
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

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    a_one_user :
    assert property (disable iff (!rst_ni) $onehot0(bank_users[b]));

    a_slot_onehot :
    assert property (disable iff (!rst_ni) $onehot0(slot_gnt[b]));

    a_coh_whole :
    assert property (disable iff (!rst_ni) coh_gnt_o |-> slot_gnt[b][SlotCoh]);

    a_st_whole :
    assert property (disable iff (!rst_ni) st_gnt_o && st_sel_i[b] |-> slot_gnt[b][SlotSt]);

    a_replay0_first :
    assert property (disable iff (!rst_ni)
      slot_req[b][SlotReplay0] && !slot_req[b][SlotSt] && !slot_req[b][SlotAmo] |->
        slot_gnt[b][SlotReplay0]);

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
