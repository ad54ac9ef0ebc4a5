// Scoreboard of one channel path: every item leaves once, in order, with its data.
module gl_formal_order #(
  parameter  int unsigned DataW  = 8,
  parameter  int unsigned Depth  = 2,
  localparam int unsigned CountW = $clog2(Depth + 2)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,  // path emptied, as by a link going down
  input logic pick_i,   // tag the item that enters in this cycle

  input logic             in_fire_i,
  input logic [DataW-1:0] in_data_i,
  input logic             out_fire_i,
  input logic [DataW-1:0] out_data_i,

  output logic [CountW-1:0] count_o
);

  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // SHADOW STATE
  logic [CountW-1:0] count_q;  // items in flight
  logic              tagged_q;
  logic [CountW-1:0] ahead_q;  // items in flight ahead of the tagged one
  logic [ DataW-1:0] tag_data_q;

  logic              tag_start;
  logic              tag_leave;

  // A new tag is taken only when none is in flight. The items ahead of it are
  // those in flight now, less one that leaves in this cycle.
  assign tag_start = !tagged_q && in_fire_i && pick_i;
  assign tag_leave = tagged_q && out_fire_i && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      tagged_q <= 1'b0;
      ahead_q  <= '0;
    end else if (clear_i) begin
      count_q  <= '0;
      tagged_q <= 1'b0;
      ahead_q  <= '0;
    end else begin
      count_q <= count_q + CountW'(in_fire_i) - CountW'(out_fire_i);
      if (tag_start) begin
        tagged_q <= 1'b1;
        ahead_q  <= count_q - CountW'(out_fire_i);
      end else if (tag_leave) begin
        tagged_q <= 1'b0;
      end else if (tagged_q && out_fire_i) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_start) tag_data_q <= in_data_i;
  end

  assign count_o = count_q;

  // PROPERTIES
  // The path under test has at least one cycle of latency, so an item that
  // leaves while the shadow count is zero was never accepted.
`ifdef FORMAL
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);

  a_no_extra_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i || !out_fire_i || count_q != '0);

  a_tag_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i || !tag_leave || out_data_i == tag_data_q);

  a_tag_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tagged_q || ahead_q < count_q);
`else
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= Full);

  a_no_extra_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i && out_fire_i |-> count_q != '0);

  a_tag_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_i && tag_leave |-> out_data_i == tag_data_q);

  a_tag_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tagged_q |-> ahead_q < count_q);


  // A run that never checked a tagged item queued behind others proved little.
  int unsigned items_out;
  int unsigned tags_checked;
  int unsigned tags_behind;
  logic        behind_q;

  initial begin
    items_out    = 0;
    tags_checked = 0;
    tags_behind  = 0;
    behind_q     = 1'b0;
  end

  always @(posedge clk_i) begin
    if (tag_start) behind_q <= count_q > CountW'(out_fire_i);
    if (rst_ni && !clear_i && out_fire_i) items_out <= items_out + 1;
    if (rst_ni && !clear_i && tag_leave && tag_data_q == out_data_i) begin
      tags_checked <= tags_checked + 1;
      if (behind_q) tags_behind <= tags_behind + 1;
    end
  end

  final begin
    $display("%m: %0d items out, %0d tagged items checked, %0d of them behind others", items_out,
             tags_checked, tags_behind);
    if (tags_behind == 0) $error("no tagged item behind others was checked");
  end
`endif

endmodule
