// Random reads and writes on one RAM wrapper against a reference array.
module gl_ram_check
  import gl_cells_tb_pkg::*;
#(
  parameter int unsigned Rows  = 64,
  parameter int unsigned Width = 64,
  parameter int unsigned Salt  = 0
) (
  input logic        clk_i,
  input logic        rst_ni,
  input int unsigned seed_i,

  output int unsigned reads_o,
  output int unsigned errors_o
);

  localparam int unsigned AddrW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned Words = (Width + 31) / 32;

  logic [     31:0] rand_q;
  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  logic [Width-1:0] model    [Rows];
  logic             written  [Rows];
  logic [Width-1:0] expect_q;
  logic             check_q;

  gl_ram_1p #(
    .Rows (Rows),
    .Width(Width)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  // STIMULUS
  logic [Words*32-1:0] wide;

  always_comb begin
    logic [31:0] x;
    x = rand_q;
    for (int unsigned w = 0; w < Words; w++) begin
      x = next_rand(x);
      wide[w*32+:32] = x;
    end
  end

  assign wdata = wide[Width-1:0];
  assign req = rand_q[0] | rand_q[1];
  assign we = rand_q[2] & rand_q[3];
  assign addr = AddrW'(rand_q[31:8] % Rows);

  // REFERENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rand_q   <= seed_state(seed_i, Salt);
      check_q  <= 1'b0;
      reads_o  <= 0;
      errors_o <= 0;
      for (int unsigned r = 0; r < Rows; r++) written[r] <= 1'b0;
    end else begin
      rand_q <= next_rand(next_rand(rand_q));
      if (check_q && rdata !== expect_q) begin
        errors_o <= errors_o + 1;
        $display("ram %0dx%0d: read %h, expected %h at %0t", Rows, Width, rdata, expect_q, $time);
      end
      if (req && we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end
      if (req && !we) begin
        expect_q <= model[addr];
        check_q  <= written[addr];
        reads_o  <= reads_o + 1;
      end
    end
  end

endmodule
