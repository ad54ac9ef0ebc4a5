// RSP in receiver with one queue per destination and a shared credit pool.
module gl_fab_rsp_in
  import gl_pkg::*;
#(
  parameter type rsp_in_flit_t = gl_rsp_in_flit_t,
  parameter int unsigned Depth = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // LINK
  input  logic         valid_i,
  input  rsp_in_flit_t flit_i,
  output logic         credit_o,

  // COMP TO THE MSHRS
  output logic         comp_valid_o,
  output rsp_in_flit_t comp_o,
  input  logic         comp_stop_i,

  // WBGO AND WBSTALE TO THE STATE PIPE
  output logic         wb_valid_o,
  output rsp_in_flit_t wb_o,
  input  logic         wb_stop_i,

  output logic error_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  // INPUT REGISTER
  logic         in_valid_q;
  rsp_in_flit_t in_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= enable_i & valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) in_flit_q <= flit_i;
  end

  // DEMULTIPLEX
  // Each queue holds the whole credit pool, so a stopped destination never
  // blocks the other one and a push never finds its queue full.
  logic is_comp;
  logic is_wb;
  logic push_comp;
  logic push_wb;
  logic drop;

  assign is_comp   = in_flit_q.op == RspComp;
  assign is_wb     = in_flit_q.op inside {RspWbGo, RspWbStale};
  assign push_comp = enable_i & in_valid_q & is_comp;
  assign push_wb   = enable_i & in_valid_q & is_wb;
  assign drop      = enable_i & in_valid_q & ~is_comp & ~is_wb;
  assign error_o   = drop;

  // DESTINATION QUEUES
  logic                      comp_queue_valid;
  logic                      wb_queue_valid;
  logic                      comp_stop_in;
  logic                      wb_stop_in;
  logic         [CountW-1:0] comp_count;
  logic         [CountW-1:0] wb_count;
  logic         [ Depth-1:0] comp_slot_valid;
  rsp_in_flit_t [ Depth-1:0] comp_slot_data;
  logic         [ Depth-1:0] wb_slot_valid;
  rsp_in_flit_t [ Depth-1:0] wb_slot_data;

  gl_fab_queue #(
    .T    (rsp_in_flit_t),
    .Depth(Depth)
  ) u_comp_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (~enable_i),
    .valid_i     (push_comp),
    .data_i      (in_flit_q),
    .stop_o      (comp_stop_in),
    .valid_o     (comp_queue_valid),
    .data_o      (comp_o),
    .stop_i      (comp_stop_i),
    .count_o     (comp_count),
    .slot_valid_o(comp_slot_valid),
    .slot_data_o (comp_slot_data)
  );

  gl_fab_queue #(
    .T    (rsp_in_flit_t),
    .Depth(Depth)
  ) u_wb_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (~enable_i),
    .valid_i     (push_wb),
    .data_i      (in_flit_q),
    .stop_o      (wb_stop_in),
    .valid_o     (wb_queue_valid),
    .data_o      (wb_o),
    .stop_i      (wb_stop_i),
    .count_o     (wb_count),
    .slot_valid_o(wb_slot_valid),
    .slot_data_o (wb_slot_data)
  );

  // Both queues empty in the cycle after a link drop, so they are hidden at once.
  assign comp_valid_o = enable_i & comp_queue_valid;
  assign wb_valid_o   = enable_i & wb_queue_valid;

  // CREDIT RETURN
  // Credits owed start at Depth while the link is down, so the link comes up
  // with the full pool returned one a cycle. A freed entry returns its credit
  // in the same cycle, as in gl_credit_rx.
  logic              comp_pop;
  logic              wb_pop;
  logic              give;
  logic [CountW-1:0] owed_q;
  logic              credit_q;

  assign comp_pop = comp_valid_o & ~comp_stop_i;
  assign wb_pop   = wb_valid_o & ~wb_stop_i;
  assign give     = enable_i & (comp_pop | wb_pop | drop | (owed_q != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= Full;
      credit_q <= 1'b0;
    end else if (!enable_i) begin
      owed_q   <= Full;
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_q + CountW'(comp_pop) + CountW'(wb_pop) + CountW'(drop) - CountW'(give);
      credit_q <= give;
    end
  end

  assign credit_o = credit_q;

  // Full flags and counts are read only by assertions, and the slot view
  // only by the REQ queue compare.
  logic unused_queue_view;
  assign unused_queue_view = ^{comp_stop_in, wb_stop_in, comp_count, wb_count,
                               comp_slot_valid, comp_slot_data, wb_slot_valid, wb_slot_data};

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic link_off;
  logic comp_held;
  logic wb_held;

  assign link_off  = !rst_ni || !enable_i;
  assign comp_held = comp_valid_o & comp_stop_i;
  assign wb_held   = wb_valid_o & wb_stop_i;

  a_comp_no_overflow :
  assert property (disable iff (!rst_ni) push_comp |-> !comp_stop_in);

  a_wb_no_overflow :
  assert property (disable iff (!rst_ni) push_wb |-> !wb_stop_in);

  a_pool_bound :
  assert property (disable iff (!rst_ni || !enable_i)
    int'(owed_q) + int'(comp_count) + int'(wb_count) + int'(in_valid_q) <= int'(Depth));

  // A link drop may take a held flit away, so the checks stop while it is down.
  a_comp_persist :
  assert property (disable iff (link_off) comp_held |=> comp_valid_o && $stable(comp_o));

  a_wb_persist :
  assert property (disable iff (link_off) wb_held |=> wb_valid_o && $stable(wb_o));
`endif

endmodule
