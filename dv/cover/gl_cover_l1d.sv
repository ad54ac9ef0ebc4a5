// Cover points of the whole cache, bound into gl_l1d.
module gl_cover_l1d
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  localparam int unsigned NumPipes = Cfg.NumLdPipes,
  localparam int unsigned NumMshr = Cfg.NumMshr,
  localparam int unsigned NumTgt = Cfg.NumTargets
) (
  input logic clk_i,
  input logic rst_ni
);

  // FIRST RESET
  // The flops of the cache start from random values, so nothing is counted
  // before the first reset has ended.
  logic released;
  logic counting;

  initial released = 1'b0;
  always @(posedge rst_ni) released = 1'b1;

  assign counting = rst_ni && released;

  // FULL QUEUES
  logic mshrs_full;
  logic fill_buffer_full;
  logic victim_buffer_full;

  assign mshrs_full = &gl_l1d.mshr_valid;
  assign fill_buffer_full = &gl_l1d.u_mshr.fb_valid_o;
  assign victim_buffer_full = &gl_l1d.vb_valid;

  // ATOMICS
  logic       amo_fire;
  gl_amo_op_e amo_op;
  logic       amo_dword;

  assign amo_fire = gl_l1d.amo_req_valid_i && !gl_l1d.amo_req_stop_o;
  assign amo_op = gl_l1d.amo_req_i.op;
  assign amo_dword = gl_l1d.amo_req_i.dword;

  // ERRORS
  logic ld_error;
  logic amo_error;

  always_comb begin
    ld_error = 1'b0;
    for (int unsigned p = 0; p < NumPipes; p++) begin
      ld_error |= gl_l1d.ld_rsp_valid_o[p] && gl_l1d.ld_rsp_o[p].status == LdError;
    end
  end

  assign amo_error = gl_l1d.amo_rsp_valid_o && gl_l1d.amo_rsp_o.status == LdError;

  // The testbench turns assertions off around the stray flit of its protocol
  // error test, which stops cover properties too, so the sticky error causes
  // are sampled by a covergroup.
  logic error_protocol;
  logic error_fill;
  logic error_lost_store;
  logic error_misaligned;

  assign error_protocol = counting && gl_l1d.u_regs.err_set[gl_l1d.u_regs.CauseProto];
  assign error_fill = counting && gl_l1d.u_regs.err_set[gl_l1d.u_regs.CauseFill];
  assign error_lost_store = counting && gl_l1d.u_regs.err_set[gl_l1d.u_regs.CauseLost];
  assign error_misaligned = counting && gl_l1d.u_regs.err_set[gl_l1d.u_regs.CauseMisaligned];

  covergroup error_cg @(posedge clk_i);
    protocol: coverpoint error_protocol {bins set = {1'b1};}
    fill: coverpoint error_fill {bins set = {1'b1};}
    lost_store: coverpoint error_lost_store {bins set = {1'b1};}
    misaligned: coverpoint error_misaligned {bins set = {1'b1};}
  endgroup

  error_cg errors = new;

  // RARE ORDERINGS
  logic reservation_snooped;
  logic kill_in_flight;

  assign reservation_snooped = gl_l1d.u_amo.res_valid_q && gl_l1d.u_coh.u_write.t2_snoop
      && gl_l1d.u_coh.u_write.t2_q.line == gl_l1d.u_amo.res_line_q;

  // a load target first marked dead while its MSHR waits for CompData
  always_comb begin
    kill_in_flight = 1'b0;
    for (int unsigned i = 0; i < NumMshr; i++) begin
      for (int unsigned t = 0; t < NumTgt; t++) begin
        kill_in_flight |= gl_l1d.u_mshr.u_entry.wait_data_o[i]
            && gl_l1d.u_mshr.u_entry.miss_d[i].list.dead[t]
            && !gl_l1d.u_mshr.u_entry.miss_q[i].list.dead[t];
      end
    end
  end

  // RESET UNDER TRAFFIC
  // These flops have no reset, because they show what was busy in the cycle
  // before the reset was asserted.
  logic mshrs_full_q;
  logic miss_busy_q;
  logic store_busy_q;
  logic amo_busy_q;
  logic flush_busy_q;
  logic victim_busy_q;
  logic snoop_busy_q;

  always_ff @(posedge clk_i) begin
    mshrs_full_q  <= mshrs_full;
    miss_busy_q   <= |gl_l1d.mshr_valid;
    store_busy_q  <= !gl_l1d.sb_empty_o;
    amo_busy_q    <= !gl_l1d.u_amo.amo_idle;
    flush_busy_q  <= gl_l1d.flush_busy;
    victim_busy_q <= |gl_l1d.vb_valid;
    snoop_busy_q  <= gl_l1d.coh_snp_valid;
  end

  // COVER POINTS
  default clocking @(posedge clk_i);
  endclocking

  c_mshrs_full :
  cover property (disable iff (!counting) mshrs_full);
  c_store_buffer_full :
  cover property (disable iff (!counting) gl_l1d.u_st_buf.full);
  c_fill_buffer_full :
  cover property (disable iff (!counting) fill_buffer_full);
  c_victim_buffer_full :
  cover property (disable iff (!counting) victim_buffer_full);

  c_lr_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoLr && !amo_dword);
  c_lr_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoLr && amo_dword);
  c_sc_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoSc && !amo_dword);
  c_sc_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoSc && amo_dword);
  c_swap_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoSwap && !amo_dword);
  c_swap_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoSwap && amo_dword);
  c_add_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoAdd && !amo_dword);
  c_add_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoAdd && amo_dword);
  c_and_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoAnd && !amo_dword);
  c_and_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoAnd && amo_dword);
  c_or_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoOr && !amo_dword);
  c_or_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoOr && amo_dword);
  c_xor_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoXor && !amo_dword);
  c_xor_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoXor && amo_dword);
  c_min_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMin && !amo_dword);
  c_min_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMin && amo_dword);
  c_max_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMax && !amo_dword);
  c_max_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMax && amo_dword);
  c_minu_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMinu && !amo_dword);
  c_minu_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMinu && amo_dword);
  c_maxu_w :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMaxu && !amo_dword);
  c_maxu_d :
  cover property (disable iff (!counting) amo_fire && amo_op == AmoMaxu && amo_dword);

  c_error_load_response :
  cover property (disable iff (!counting) ld_error);
  c_error_amo_response :
  cover property (disable iff (!counting) amo_error);

  c_reservation_snooped :
  cover property (disable iff (!counting) reservation_snooped);
  c_kill_in_flight :
  cover property (disable iff (!counting) kill_in_flight);
  c_flush_with_misses :
  cover property (disable iff (!counting) gl_l1d.flush_start && |gl_l1d.mshr_valid);

  c_reset_mshrs_full :
  cover property (released && !rst_ni && mshrs_full_q);
  c_reset_misses :
  cover property (released && !rst_ni && miss_busy_q);
  c_reset_stores :
  cover property (released && !rst_ni && store_busy_q);
  c_reset_atomic :
  cover property (released && !rst_ni && amo_busy_q);
  c_reset_flush :
  cover property (released && !rst_ni && flush_busy_q);
  c_reset_victims :
  cover property (released && !rst_ni && victim_busy_q);
  c_reset_snoop :
  cover property (released && !rst_ni && snoop_busy_q);

endmodule

bind gl_l1d gl_cover_l1d #(
  .Cfg(Cfg)
) u_cover_l1d (
  .clk_i (clk_i),
  .rst_ni(rst_ni)
);
