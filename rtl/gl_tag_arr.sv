// Tag SRAM copies, line state, micro-tags and pseudo-LRU of every set.
module gl_tag_arr
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumWays = Cfg.NumWays,
  localparam int unsigned PlruW = NumWays - 1
) (
  input logic clk_i,
  input logic rst_ni,

  // LOAD PIPE TAG READS
  input  logic [NumPipes-1:0]                        tag_rd_i,
  input  logic [NumPipes-1:0][   SetW-1:0]           tag_rd_set_i,
  output logic [NumPipes-1:0]                        tag_rd_gnt_o,
  output logic [NumPipes-1:0][NumWays-1:0][TagW-1:0] tag_rd_row_o,

  // LOAD PIPE MICRO-TAGS
  input  logic [NumPipes-1:0][   SetW-1:0]            utag_set_i,
  output logic [NumPipes-1:0][NumWays-1:0][UtagW-1:0] utag_row_o,
  output logic [NumPipes-1:0][NumWays-1:0]            utag_valid_o,
  input  logic [NumPipes-1:0]                         utag_train_i,
  input  logic [NumPipes-1:0][   SetW-1:0]            utag_train_set_i,
  input  logic [NumPipes-1:0][   WayW-1:0]            utag_train_way_i,
  input  logic [NumPipes-1:0][  UtagW-1:0]            utag_train_hash_i,

  // LOAD PIPE STATE AND HIT TOUCH
  input  logic      [NumPipes-1:0][   SetW-1:0] state_set_i,
  output gl_moesi_e [NumPipes-1:0][NumWays-1:0] state_row_o,
  input  logic      [NumPipes-1:0]              plru_hit_i,
  input  logic      [NumPipes-1:0][   SetW-1:0] plru_hit_set_i,
  input  logic      [NumPipes-1:0][   WayW-1:0] plru_hit_way_i,

  // SHADOW READ
  input  logic                         sh_rd_i,
  input  logic [   SetW-1:0]           sh_rd_set_i,
  output logic [NumWays-1:0][TagW-1:0] sh_rd_row_o,

  // STATE PIPE WRITES
  input logic                              row_wr_i,
  input logic      [   SetW-1:0]           row_wr_set_i,
  input logic      [NumWays-1:0][TagW-1:0] row_wr_row_i,
  input logic                              state_wr_i,
  input logic      [   SetW-1:0]           state_wr_set_i,
  input logic      [   WayW-1:0]           state_wr_way_i,
  input gl_moesi_e                         state_wr_state_i,
  input logic                              state_wr_owing_i,
  input logic                              utag_wr_i,
  input logic      [   SetW-1:0]           utag_wr_set_i,
  input logic      [   WayW-1:0]           utag_wr_way_i,
  input logic      [  UtagW-1:0]           utag_wr_hash_i,
  input logic                              plru_fill_i,
  input logic      [   SetW-1:0]           plru_fill_set_i,
  input logic      [   WayW-1:0]           plru_fill_way_i,

  // VICTIM CHOICE
  input  logic      [   SetW-1:0] plru_set_i,
  output logic      [  PlruW-1:0] plru_bits_o,
  input  logic      [   SetW-1:0] coh_state_set_i,
  output gl_moesi_e [NumWays-1:0] coh_state_row_o,
  output logic      [NumWays-1:0] coh_owing_row_o
);

  localparam int unsigned NumCopies = NumPipes + 1;
  localparam int unsigned RowBits = NumWays * TagW;
  localparam int unsigned WaySelW = unsigned'($clog2(NumWays));  // also the tree depth
  localparam int unsigned NumTouch = NumPipes + 1;  // hits of each pipe, then the install

  typedef logic [NumWays-1:0][TagW-1:0] tag_row_t;

  // TAG SRAM COPIES
  // Copy p serves load pipe p and the last copy is the shadow for the state
  // pipe. A row write goes to every copy and refuses the pipes' reads.
  logic [NumCopies-1:0]              copy_rd;
  logic [NumCopies-1:0][   SetW-1:0] copy_rd_set;
  logic [NumCopies-1:0][RowBits-1:0] copy_rdata;

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      copy_rd[p]     = tag_rd_i[p];
      copy_rd_set[p] = tag_rd_set_i[p];
    end
    copy_rd[NumPipes]     = sh_rd_i;
    copy_rd_set[NumPipes] = sh_rd_set_i;
  end

  for (genvar c = 0; c < NumCopies; c++) begin : g_copy
    gl_ram_1p #(
      .Rows (NumSets),
      .Width(RowBits)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (row_wr_i | copy_rd[c]),
      .we_i   (row_wr_i),
      .addr_i (row_wr_i ? row_wr_set_i : copy_rd_set[c]),
      .wdata_i(RowBits'(row_wr_row_i)),
      .rdata_o(copy_rdata[c])
    );
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      tag_rd_gnt_o[p] = !row_wr_i;
      tag_rd_row_o[p] = tag_row_t'(copy_rdata[p]);
    end
  end

  assign sh_rd_row_o = tag_row_t'(copy_rdata[NumPipes]);

  // WRITE DECODE
  // Every write is decoded to one enable per set and way, so each flop takes
  // its own enable rather than a shift of the whole array by a variable index.
  logic [NumSets-1:0] state_wr_sets;
  logic [NumWays-1:0] state_wr_ways;
  logic [NumSets-1:0] utag_wr_sets;
  logic [NumWays-1:0] utag_wr_ways;
  logic [NumPipes-1:0][NumSets-1:0] train_sets;
  logic [NumPipes-1:0][NumWays-1:0] train_ways;

  always_comb begin
    for (int unsigned s = 0; s < NumSets; s++) begin
      state_wr_sets[s] = state_wr_i && state_wr_set_i == SetW'(s);
      utag_wr_sets[s]  = utag_wr_i && utag_wr_set_i == SetW'(s);
      for (int unsigned p = 0; p < NumPipes; p++) begin
        train_sets[p][s] = utag_train_i[p] && utag_train_set_i[p] == SetW'(s);
      end
    end
    for (int unsigned w = 0; w < NumWays; w++) begin
      state_wr_ways[w] = state_wr_way_i == WayW'(w);
      utag_wr_ways[w]  = utag_wr_way_i == WayW'(w);
      for (int unsigned p = 0; p < NumPipes; p++) begin
        train_ways[p][w] = utag_train_way_i[p][WaySelW-1:0] == WaySelW'(w);
      end
    end
  end

  // LINE STATE
  gl_moesi_e [NumSets-1:0][NumWays-1:0] state_q;
  logic      [NumSets-1:0][NumWays-1:0] owing_q;

  for (genvar s = 0; s < NumSets; s++) begin : g_state_set
    for (genvar w = 0; w < NumWays; w++) begin : g_state_way
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          state_q[s][w] <= MoesiI;
          owing_q[s][w] <= 1'b0;
        end else if (state_wr_sets[s] && state_wr_ways[w]) begin
          state_q[s][w] <= state_wr_state_i;
          owing_q[s][w] <= state_wr_owing_i;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      state_row_o[p] = state_q[state_set_i[p]];
    end
  end

  assign coh_state_row_o = state_q[coh_state_set_i];
  assign coh_owing_row_o = owing_q[coh_state_set_i];

  // MICRO-TAGS
  // The install's hash wins over a pipe's training of the same way, and pipe
  // 1 wins over pipe 0. The array is not reset, since a way's hash is written
  // at its install and a way in I never predicts.
  logic [NumSets-1:0][NumWays-1:0][UtagW-1:0] utag_q;

  for (genvar s = 0; s < NumSets; s++) begin : g_utag_set
    for (genvar w = 0; w < NumWays; w++) begin : g_utag_way
      logic             write;
      logic [UtagW-1:0] hash;

      always_comb begin
        write = utag_wr_sets[s] && utag_wr_ways[w];
        hash  = utag_wr_hash_i;
        for (int unsigned p = 0; p < NumPipes; p++) begin
          if (!(utag_wr_sets[s] && utag_wr_ways[w]) && train_sets[p][s] && train_ways[p][w]) begin
            write = 1'b1;
            hash  = utag_train_hash_i[p];
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (write) utag_q[s][w] <= hash;
      end
    end
  end

  // A way in I never predicts, so a stale micro-tag cannot shadow the way
  // that holds the line.
  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      utag_row_o[p] = utag_q[utag_set_i[p]];
      for (int unsigned w = 0; w < NumWays; w++) begin
        utag_valid_o[p][w] = state_q[utag_set_i[p]][w] != MoesiI;
      end
    end
  end

  // PSEUDO-LRU
  // Tree nodes are in heap order (root 0, children 2n+1 and 2n+2). A node bit
  // of 1 sends the victim search to the upper half of its ways. A touch sets
  // every node on the way's path to point away from it.
  logic [NumTouch-1:0]            touch;
  logic [NumTouch-1:0][ SetW-1:0] touch_set;
  logic [NumTouch-1:0][ WayW-1:0] touch_way;
  logic [NumTouch-1:0][PlruW-1:0] touch_mask;
  logic [NumTouch-1:0][PlruW-1:0] touch_value;
  logic [ NumSets-1:0][PlruW-1:0] plru_q;
  logic [ NumSets-1:0][PlruW-1:0] plru_d;

  always_comb begin
    for (int unsigned p = 0; p < NumPipes; p++) begin
      touch[p]     = plru_hit_i[p];
      touch_set[p] = plru_hit_set_i[p];
      touch_way[p] = plru_hit_way_i[p];
    end
    touch[NumPipes]     = plru_fill_i;
    touch_set[NumPipes] = plru_fill_set_i;
    touch_way[NumPipes] = plru_fill_way_i;
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTouch; t++) begin
      int unsigned node;
      logic        upper;

      touch_mask[t]  = '0;
      touch_value[t] = '0;
      node           = 0;
      for (int unsigned level = 0; level < WaySelW; level++) begin
        upper                = touch_way[t][WaySelW-1-level];
        touch_mask[t][node]  = 1'b1;
        touch_value[t][node] = !upper;
        node                 = 2 * node + 1 + 32'(upper);
      end
    end
  end

  // Touches to one set in one cycle apply in order, so both pipes' hits and
  // the install all leave their mark.
  always_comb begin
    plru_d = plru_q;
    for (int unsigned s = 0; s < NumSets; s++) begin
      for (int unsigned t = 0; t < NumTouch; t++) begin
        if (touch[t] && touch_set[t] == SetW'(s)) begin
          plru_d[s] = (plru_d[s] & ~touch_mask[t]) | touch_value[t];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else begin
      plru_q <= plru_d;
    end
  end

  assign plru_bits_o = plru_q[plru_set_i];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_shadow_no_write :
  assert property (disable iff (!rst_ni) !(sh_rd_i && row_wr_i));

  a_owing_state :
  assert property (disable iff (!rst_ni)
    state_wr_i && state_wr_owing_i |-> state_wr_state_i inside {MoesiI, MoesiO});

  a_state_way :
  assert property (disable iff (!rst_ni) state_wr_i |-> int'(state_wr_way_i) < int'(NumWays));

  a_utag_way :
  assert property (disable iff (!rst_ni) utag_wr_i |-> int'(utag_wr_way_i) < int'(NumWays));

  for (genvar t = 0; t < NumTouch; t++) begin : g_touch_check
    a_touch_way :
    assert property (disable iff (!rst_ni) touch[t] |-> int'(touch_way[t]) < int'(NumWays));
  end

  for (genvar p = 0; p < NumPipes; p++) begin : g_pipe_check
    a_train_way :
    assert property (disable iff (!rst_ni)
      utag_train_i[p] |-> int'(utag_train_way_i[p]) < int'(NumWays));
  end

  a_known_reads :
  assert property (disable iff (!rst_ni) !$isunknown({tag_rd_i, sh_rd_i, row_wr_i}));

  a_known_writes :
  assert property (disable iff (!rst_ni) !$isunknown(
      {state_wr_i, utag_wr_i, utag_train_i, plru_hit_i, plru_fill_i}
  ));
`endif

endmodule
