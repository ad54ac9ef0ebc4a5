// Proof harness of the flop FIFO against the order scoreboard.
module gl_formal_fifo #(
  parameter int unsigned Depth = 2,
  parameter int unsigned DataW = 8,
  parameter int unsigned StimW = 4 + DataW
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ShadowW = $clog2(Depth + 2);

  typedef logic [DataW-1:0] data_t;

  // STIMULUS
  logic  in_valid;
  logic  out_stop;
  logic  pick;
  data_t in_data;
  logic  in_stop;

  assign out_stop = stim_i[2];
  assign pick     = stim_i[3];

  gl_formal_source #(
    .DataW(DataW)
  ) u_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[1]),
    .free_data_i (stim_i[4+:DataW]),
    .valid_o     (in_valid),
    .data_o      (in_data),
    .stop_i      (in_stop)
  );

  // UNIT UNDER PROOF
  logic               out_valid;
  data_t              out_data;
  logic  [CountW-1:0] fifo_count;

  gl_fifo #(
    .T    (data_t),
    .Depth(Depth)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(in_valid),
    .data_i (in_data),
    .stop_o (in_stop),
    .valid_o(out_valid),
    .data_o (out_data),
    .stop_i (out_stop),
    .count_o(fifo_count)
  );

  // SCOREBOARD
  logic               in_fire;
  logic               out_fire;
  logic [ShadowW-1:0] count;

  assign in_fire  = in_valid & ~in_stop;
  assign out_fire = out_valid & ~out_stop;

  gl_formal_order #(
    .DataW(DataW),
    .Depth(Depth)
  ) u_order (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (1'b0),
    .pick_i    (pick),
    .in_fire_i (in_fire),
    .in_data_i (in_data),
    .out_fire_i(out_fire),
    .out_data_i(out_data),
    .count_o   (count)
  );

  // PROPERTIES
  // An item in flight is always offered, every entry is used before the input
  // stops, and the count port agrees with the scoreboard.
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == (count != '0));

  a_stop_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stop == (count == ShadowW'(Depth)));

  a_count_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ShadowW'(fifo_count) == count);
`else
  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count != '0 |-> out_valid);

  a_no_empty_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == '0 |-> !out_valid);

  a_stop_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_stop |-> count == ShadowW'(Depth));

  a_accept_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == ShadowW'(Depth) |-> in_stop);

  a_count_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ShadowW'(fifo_count) == count);
`endif

endmodule
