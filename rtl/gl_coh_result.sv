// Results of the store and atomic sources, and the end of the atomic unit's writeback.
module gl_coh_result
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumVb = Cfg.NumVictBuf,
  localparam int unsigned VbW = (NumVb > 1) ? $clog2(NumVb) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // The sources' handshakes and results are read by the assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic       st_op_valid_i,
  input gl_st_op_t  st_op_i,
  input logic       st_op_stop_i,
  input logic       st_res_valid_i,
  input gl_st_res_t st_res_i,
  input logic       snp_wait_i,
  input logic       amo_op_valid_i,
  input gl_amo_op_t amo_op_i,
  input logic       amo_op_stop_i,
  input logic       vb_alloc_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // ATOMIC WRITEBACK
  input  logic                         amo_res_valid_i,
  input  gl_amo_res_kind_e             amo_res_kind_i,
  input  logic             [  VbW-1:0] res_vb_i,         // victim buffer line of the op in T2
  input  logic             [NumVb-1:0] vb_free_i,
  output logic                         amo_wb_done_o
);

  // ATOMIC WRITEBACK
  // The entry of an AmoResWb is allocated in the same T2. It is not free
  // again until its WbData has left or WbStale has come, and it stays free
  // for at least the cycle after, so the pulse is taken from the free flag.
  logic           wb_open_q;
  logic [VbW-1:0] wb_vb_q;
  logic           amo_wb;

  assign amo_wb = amo_res_valid_i & amo_res_kind_i == AmoResWb;
  assign amo_wb_done_o = wb_open_q & vb_free_i[wb_vb_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= 1'b0;
      wb_vb_q   <= '0;
    end else if (amo_wb) begin
      wb_open_q <= 1'b1;
      wb_vb_q   <= res_vb_i;
    end else if (amo_wb_done_o) begin
      wb_open_q <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // STORE RESULTS
  // An admitted store op is answered two cycles later, or four after a
  // bounce. Its entry sends no second op before that.
  localparam int unsigned StAgeW = 3;

  logic                            st_take;
  logic [MaxStBuf-1:0]             st_open_q;
  logic [MaxStBuf-1:0][StAgeW-1:0] st_age_q;
  logic [MaxStBuf-1:0]             st_late;

  assign st_take = st_op_valid_i & ~st_op_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_open_q <= '0;
      st_age_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < MaxStBuf; e++) begin
        if (st_res_valid_i && st_res_i.entry == StBufW'(e)) st_open_q[e] <= 1'b0;
        if (st_take && st_op_i.entry == StBufW'(e)) begin
          st_open_q[e] <= 1'b1;
          st_age_q[e]  <= '0;
        end else if (st_open_q[e] && st_age_q[e] != '1) begin
          st_age_q[e] <= st_age_q[e] + StAgeW'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < MaxStBuf; e++) begin
      st_late[e] = st_open_q[e] && st_age_q[e] > StAgeW'(3);
    end
  end

  a_store_op_once :
  assert property (disable iff (!rst_ni) st_take |-> !st_open_q[st_op_i.entry]);

  a_store_result_open :
  assert property (disable iff (!rst_ni) st_res_valid_i |-> st_open_q[st_res_i.entry]);

  a_store_result_bound :
  assert property (disable iff (!rst_ni) st_late == '0);

  a_store_no_snoop_wait :
  assert property (disable iff (!rst_ni) st_take |-> !snp_wait_i);

  // ATOMIC RESULTS
  // One op is open at a time, answered two cycles after its transfer or four
  // after a bounce, like a store op.
  logic              amo_take;
  logic              amo_open_q;
  logic [StAgeW-1:0] amo_age_q;
  logic [ NumVb-1:0] amo_owned_q;  // entry allocated for an AmoResWb

  assign amo_take = amo_op_valid_i & ~amo_op_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_open_q  <= 1'b0;
      amo_age_q   <= '0;
      amo_owned_q <= '0;
    end else begin
      if (amo_res_valid_i) amo_open_q <= 1'b0;
      if (amo_take) begin
        amo_open_q <= 1'b1;
        amo_age_q  <= '0;
      end else if (amo_open_q && amo_age_q != '1) begin
        amo_age_q <= amo_age_q + StAgeW'(1);
      end
      amo_owned_q <= amo_owned_q & ~vb_free_i;
      if (amo_wb) amo_owned_q[res_vb_i] <= 1'b1;
    end
  end

  a_amo_op_once :
  assert property (disable iff (!rst_ni) amo_take |-> !amo_open_q);

  a_amo_result_open :
  assert property (disable iff (!rst_ni) amo_res_valid_i |-> amo_open_q);

  a_amo_result_bound :
  assert property (disable iff (!rst_ni) !(amo_open_q && amo_age_q > StAgeW'(3)));

  a_amo_sc_only_past_snoop :
  assert property (disable iff (!rst_ni) amo_take & snp_wait_i |-> amo_op_i.sc);

  // an AmoResWb owns the line it allocated, and only one is open
  a_amo_wb_alloc :
  assert property (disable iff (!rst_ni) amo_wb |-> vb_alloc_i);

  a_amo_wb_one :
  assert property (disable iff (!rst_ni) amo_wb |-> !wb_open_q);

  a_amo_wb_done_owned :
  assert property (disable iff (!rst_ni) amo_wb_done_o |-> amo_owned_q[wb_vb_q]);
`endif

endmodule
