// Random stimulus for one proof harness, so its properties also run in simulation.
module gl_formal_tb #(
  parameter string Harness = "eb",
  parameter int unsigned Depth = 2,
  parameter int unsigned MaxCredits = 4,
  parameter int unsigned Cycles = 100000
);

  localparam int unsigned StimW = 1024;
  localparam int unsigned PhaseCycles = 512;

  logic             clk;
  logic             rst_n;
  logic [StimW-1:0] stim;

  // HARNESS
  if (Harness == "eb") begin : g_eb
    gl_formal_eb #(
      .StimW(StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "fifo") begin : g_fifo
    gl_formal_fifo #(
      .Depth(Depth),
      .StimW(StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "credit") begin : g_credit
    gl_formal_credit #(
      .MaxCredits(MaxCredits),
      .Depth     (Depth),
      .StimW     (StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "mshr") begin : g_mshr
    gl_formal_mshr #(
      .NarrowLines(1),
      .StimW      (StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "fab") begin : g_fab
    gl_formal_fab #(
      .MaxCredits(MaxCredits),
      .StimW     (StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "st_buf") begin : g_st_buf
    gl_formal_st_buf #(
      .NumSt      (Depth),
      .NarrowLines(1),
      .StimW      (StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else if (Harness == "coh_lock" || Harness == "coh_lock_large") begin : g_coh_lock
    gl_formal_coh_lock #(
      .NumSt     (Depth),
      .LargeBuild(Harness == "coh_lock_large"),
      .StimW     (StimW)
    ) u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .stim_i(stim)
    );
  end else begin : g_unknown
    $error("unknown harness");
  end

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  // Each phase draws every free bit with one density, so that full and empty
  // paths both occur. Bit 0 is a slow control (the link enable): it drops
  // rarely and comes back soon.
  function automatic logic draw(int unsigned density);
    return ($urandom_range(7) < density);
  endfunction

  int unsigned density;
  int unsigned reset_left;

  // Reset falls after time zero so that the asynchronous resets see an edge
  // before the first clock.
  initial begin
    rst_n = 1'b1;
    stim  = '0;
    #1 rst_n = 1'b0;
    density    = 4;
    reset_left = 3;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % PhaseCycles == 0) density = $urandom_range(7, 1);

      // mid-traffic reset, now and then
      if (reset_left != 0) reset_left--;
      else if ($urandom_range(3999) == 0) reset_left = $urandom_range(3, 1);
      rst_n = (reset_left == 0);

      for (int unsigned bit_index = 1; bit_index < StimW; bit_index++) begin
        stim[bit_index] = draw(density);
      end
      if (stim[0]) stim[0] = ($urandom_range(299) != 0);
      else stim[0] = ($urandom_range(7) == 0);
    end
    $display("%s harness: %0d cycles", Harness, Cycles);
    $finish;
  end

endmodule
