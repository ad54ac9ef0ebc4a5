// Forwarding lookup of one load pipe: the youngest store buffer byte for each byte of a word.
module gl_st_buf_fwd
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumSt = Cfg.NumStBuf
) (
  // ENTRIES
  input logic [NumSt-1:0]                present_i,
  input logic [NumSt-1:0][    LineW-1:0] line_i,
  input logic [NumSt-1:0][LineBytes-1:0] mask_i,
  input logic [NumSt-1:0][ LineBits-1:0] data_i,
  input logic [NumSt-1:0][    NumSt-1:0] older_i,    // [i][j]: entry i is older than entry j

  // LOOKUP
  input  logic [  PaW-1:3] wpa_i,
  output logic [      7:0] mask_o,
  output logic [WordW-1:0] data_o
);

  logic [      2:0]            word;
  logic [NumSt-1:0]            hit;
  logic [NumSt-1:0][      7:0] bytes;  // matching bytes of each entry
  logic [NumSt-1:0][WordW-1:0] words;
  logic [      7:0][NumSt-1:0] winner;

  assign word = wpa_i[OffW-1:3];

  // LINE COMPARE
  always_comb begin
    for (int unsigned i = 0; i < NumSt; i++) begin
      hit[i]   = present_i[i] && line_i[i] == wpa_i[PaW-1:OffW];
      bytes[i] = hit[i] ? mask_i[i][word*8+:8] : 8'h00;
      words[i] = data_i[i][word*WordW+:WordW];
    end
  end

  // YOUNGEST PER BYTE
  // Every candidate of a byte holds the same line, so the age matrix orders them.
  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      for (int unsigned i = 0; i < NumSt; i++) begin
        logic younger_has;
        younger_has = 1'b0;
        for (int unsigned j = 0; j < NumSt; j++) begin
          if (j != i) younger_has |= bytes[j][b] & older_i[i][j];
        end
        winner[b][i] = bytes[i][b] & ~younger_has;
      end
    end
  end

  // BYTE SELECT
  always_comb begin
    mask_o = '0;
    data_o = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      for (int unsigned i = 0; i < NumSt; i++) begin
        mask_o[b] |= bytes[i][b];
        data_o[b*8+:8] |= winner[b][i] ? words[i][b*8+:8] : 8'h00;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      a_one_winner : assert final ($onehot0(winner[b]));
      a_winner_if_any : assert final ((winner[b] != '0) == mask_o[b]);
    end
  end
`endif

endmodule
