// Testbench source of numbered items with random bubbles and persistent valid.
module gl_cells_src
  import gl_cells_tb_pkg::*;
#(
  parameter int unsigned Salt = 0
) (
  input logic        clk_i,
  input logic        rst_ni,
  input int unsigned seed_i,
  input int unsigned bubble_pct_i,
  input logic        hold_i,

  output logic  valid_o,
  output item_t data_o,
  input  logic  stop_i,

  output int unsigned sent_o
);

  logic [31:0] rand_q;
  logic [31:0] seq_q;
  logic        offer;

  assign offer  = !hold_i && ((rand_q % 100) >= bubble_pct_i);
  assign data_o = make_item(seq_q);
  assign sent_o = seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rand_q  <= seed_state(seed_i, Salt);
      seq_q   <= '0;
      valid_o <= 1'b0;
    end else begin
      rand_q <= next_rand(rand_q);
      if (valid_o && !stop_i) begin
        seq_q   <= seq_q + 1;
        valid_o <= offer;
      end else if (!valid_o) begin
        valid_o <= offer;
      end
    end
  end

endmodule
