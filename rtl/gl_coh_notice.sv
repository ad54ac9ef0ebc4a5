// Eviction notice queue of the state pipe, ordered after load responses.
module gl_coh_notice
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned Depth = Cfg.NumNotice,
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // LINES LEAVING, FROM T2
  input logic                      push_i,
  input logic          [LineW-1:0] push_line_i,
  input gl_evn_cause_e             push_cause_i,

  // LOAD RESPONSE ORDER
  output logic                notice_mark_o,
  input  logic [NumPipes-1:0] notice_clear_i,

  // NOTICES TO THE CORE
  output logic    evn_valid_o,
  output gl_evn_t evn_o,
  input  logic    evn_stop_i
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  typedef struct packed {
    logic [LineW-1:0] line;
    gl_evn_cause_e    cause;
  } entry_t;

  // STATE
  entry_t               mem_q                                             [Depth];
  logic    [  PtrW-1:0] wr_ptr_q;
  logic    [  PtrW-1:0] rd_ptr_q;
  logic    [CountW-1:0] count_q;
  logic    [CountW-1:0] released_q;  // entries at the head that may leave
  logic                 all_q;  // an all_lines notice is pending
  logic                 all_released_q;

  logic                 all_clear;
  logic                 collapse;
  logic                 push;
  logic                 pop;
  logic                 out_valid;
  gl_evn_t              out_notice;
  logic                 eb_stop;

  // The mark goes out in the cycle T2 writes the state, so a load that read
  // the line in that cycle is ordered before the notice.
  assign notice_mark_o = push_i;
  assign all_clear = &notice_clear_i;

  // A full queue folds into one notice for every line.
  assign collapse = push_i & (count_q == Full);
  assign push = push_i & ~collapse;

  // OFFER TO THE OUTPUT BUFFER
  // The offer is made only when the buffer takes it, so a collapse never
  // withdraws a notice that is on offer.
  always_comb begin
    out_notice = '0;
    if (all_q) begin
      out_valid            = all_released_q & ~eb_stop;
      out_notice.all_lines = 1'b1;
      out_notice.cause     = EvnSnoop;
    end else begin
      out_valid        = (released_q != '0) & ~eb_stop;
      out_notice.line  = mem_q[rd_ptr_q].line;
      out_notice.cause = mem_q[rd_ptr_q].cause;
    end
  end

  assign pop = out_valid & ~all_q;

  // QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      released_q     <= '0;
      all_q          <= 1'b0;
      all_released_q <= 1'b0;
    end else if (collapse) begin
      wr_ptr_q       <= '0;
      rd_ptr_q       <= '0;
      count_q        <= '0;
      released_q     <= '0;
      all_q          <= 1'b1;
      all_released_q <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      count_q <= count_q + CountW'(push) - CountW'(pop);

      // Every entry queued before this cycle is covered by a clear.
      released_q <= (all_clear ? count_q : released_q) - CountW'(pop);

      if (all_q) begin
        all_released_q <= all_released_q | all_clear;
        if (out_valid) begin
          all_q          <= 1'b0;
          all_released_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= '{line: push_line_i, cause: push_cause_i};
  end

  // OUTPUT BUFFER
  gl_eb #(
    .T(gl_evn_t)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(out_valid),
    .data_i (out_notice),
    .stop_o (eb_stop),
    .valid_o(evn_valid_o),
    .data_o (evn_o),
    .stop_i (evn_stop_i)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_count_bound :
  assert property (disable iff (!rst_ni) count_q <= Full);

  a_released_bound :
  assert property (disable iff (!rst_ni) released_q <= count_q);

  a_evn_persist :
  assert property (disable iff (!rst_ni) evn_valid_o & evn_stop_i |=> evn_valid_o && $stable(
      evn_o
  ));
`endif

endmodule
