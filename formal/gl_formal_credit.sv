// Proof harness of a credit link: gl_credit_tx feeding gl_credit_rx through wires.
module gl_formal_credit #(
  parameter int unsigned MaxCredits = 4,
  parameter int unsigned Depth = 4,
  parameter int unsigned DataW = 8,
  parameter int unsigned StimW = 4 + DataW
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam int unsigned CountW = $clog2(Depth + 2);
  localparam int unsigned CreditW = $clog2(MaxCredits + 2);

  typedef logic [DataW-1:0] data_t;

  // STIMULUS
  logic  enable;
  logic  in_valid;
  logic  out_stop;
  logic  pick;
  data_t in_data;
  logic  in_stop;

  assign enable   = stim_i[0];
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

  // LINK UNDER PROOF
  logic  wire_valid;
  data_t wire_flit;
  logic  wire_credit;
  logic  out_valid;
  data_t out_data;

  gl_credit_tx #(
    .T         (data_t),
    .MaxCredits(MaxCredits)
  ) u_tx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(enable),
    .valid_i (in_valid),
    .data_i  (in_data),
    .stop_o  (in_stop),
    .valid_o (wire_valid),
    .flit_o  (wire_flit),
    .credit_i(wire_credit)
  );

  gl_credit_rx #(
    .T    (data_t),
    .Depth(Depth)
  ) u_rx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(enable),
    .valid_i (wire_valid),
    .flit_i  (wire_flit),
    .credit_o(wire_credit),
    .valid_o (out_valid),
    .data_o  (out_data),
    .stop_i  (out_stop)
  );

  // SCOREBOARD
  // The link going down empties it, so the scoreboard starts again.
  logic              in_fire;
  logic              out_fire;
  logic [CountW-1:0] count;

  assign in_fire  = in_valid & ~in_stop;
  assign out_fire = out_valid & ~out_stop;

  gl_formal_order #(
    .DataW(DataW),
    .Depth(Depth)
  ) u_order (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (!enable),
    .pick_i    (pick),
    .in_fire_i (in_fire),
    .in_data_i (in_data),
    .out_fire_i(out_fire),
    .out_data_i(out_data),
    .count_o   (count)
  );

  // CREDITS AND RECEIVER SHADOWS
  logic [CreditW-1:0] credit_q;  // credits held by the sender
  logic [ CountW-1:0] rx_count_q;  // flits held by the receiver
  logic               arrive;
  logic [CreditW-1:0] credit_total;

  assign arrive = enable & wire_valid;
  assign credit_total = credit_q + CreditW'(wire_valid) + CreditW'(rx_count_q) + CreditW'(wire_credit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= '0;
      rx_count_q <= '0;
    end else if (!enable) begin
      credit_q   <= '0;
      rx_count_q <= '0;
    end else begin
      credit_q   <= credit_q + CreditW'(wire_credit) - CreditW'(in_fire);
      rx_count_q <= rx_count_q + CountW'(arrive) - CountW'(out_fire);
    end
  end

  // PROPERTIES
  // Credits held, flits on the wire, flits held and credits on the wire never
  // add up to more than the receiver's depth.
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_send_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !in_fire || credit_q != '0);

  a_no_send_when_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable || !in_fire);

  a_rx_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !arrive || rx_count_q < CountW'(Depth));

  a_credit_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_total <= CreditW'(Depth));

  a_path_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enable || count == CountW'(wire_valid) + rx_count_q);

  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !enable || out_valid == (rx_count_q != '0));
`else
  a_send_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_fire |-> credit_q != '0);

  a_no_send_when_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable |-> !in_fire);

  a_rx_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> rx_count_q < CountW'(Depth));

  a_credit_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_total <= CreditW'(Depth));

  a_path_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable |-> count == CountW'(wire_valid) + rx_count_q);

  a_offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable |-> out_valid == (rx_count_q != '0));
`endif

endmodule
