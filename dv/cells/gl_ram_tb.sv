// Test of the RAM wrapper built as synthesized, on its macro tiles.
module gl_ram_tb;

  localparam int unsigned NumRams = 6;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned MinReads = 3000;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned reads    [NumRams];
  int unsigned errors   [NumRams];
  int unsigned failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Data banks of both builds, tag rows of both builds, one 128-row array and
  // one array small enough to stay in flops.
  localparam int unsigned RamRows[NumRams] = '{1024, 512, 64, 64, 128, 40};
  localparam int unsigned RamWidth[NumRams] = '{64, 64, 704, 352, 64, 24};

  for (genvar i = 0; i < NumRams; i++) begin : g_ram
    gl_ram_check #(
      .Rows (RamRows[i]),
      .Width(RamWidth[i]),
      .Salt (i + 1)
    ) u_check (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .seed_i  (seed),
      .reads_o (reads[i]),
      .errors_o(errors[i])
    );
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("gl_ram_tb: seed %0d", seed);
    failures = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(negedge clk);

    for (int unsigned i = 0; i < NumRams; i++) begin
      $display("ram %4dx%-3d reads %6d errors %0d", RamRows[i], RamWidth[i], reads[i], errors[i]);
      if (errors[i] != 0 || reads[i] < MinReads) failures++;
    end

    if (failures == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d RAMs failed", failures);
      $fatal(1);
    end
  end

endmodule
