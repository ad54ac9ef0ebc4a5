// Build top of the 32 KiB 8-way one-pipe cache.
module gl_l1d_small
  import gl_pkg::*;
#(
  localparam gl_cfg_t Cfg = GlCfgSmall,
  localparam int unsigned NumPipes = Cfg.NumLdPipes
) (
  input logic clk_i,
  input logic rst_ni,

  // LOAD PORTS
  input  logic        [NumPipes-1:0] ld_req_valid_i,
  input  gl_ld_req_t  [NumPipes-1:0] ld_req_i,
  output logic        [NumPipes-1:0] ld_req_stop_o,
  input  logic        [NumPipes-1:0] ld_pa_valid_i,
  input  gl_ld_pa_t   [NumPipes-1:0] ld_pa_i,
  output logic        [NumPipes-1:0] ld_pa_stop_o,
  output logic        [NumPipes-1:0] ld_rsp_valid_o,
  output gl_ld_rsp_t  [NumPipes-1:0] ld_rsp_o,
  input  logic        [NumPipes-1:0] ld_rsp_stop_i,
  input  logic                       ld_kill_valid_i,
  input  gl_ld_kill_t                ld_kill_i,

  // COMMITTED STORES
  input  logic       st_valid_i,
  input  gl_st_req_t st_i,
  output logic       st_stop_o,

  // ATOMICS AND CBOS
  input  logic        amo_req_valid_i,
  input  gl_amo_req_t amo_req_i,
  output logic        amo_req_stop_o,
  output logic        amo_rsp_valid_o,
  output gl_amo_rsp_t amo_rsp_o,
  input  logic        amo_rsp_stop_i,

  // REGISTERS
  input  logic        reg_req_valid_i,
  input  gl_reg_req_t reg_req_i,
  output logic        reg_req_stop_o,
  output logic        reg_rsp_valid_o,
  output gl_reg_rsp_t reg_rsp_o,
  input  logic        reg_rsp_stop_i,

  // EVICTION NOTICES AND STATUS
  output logic    evn_valid_o,
  output gl_evn_t evn_o,
  input  logic    evn_stop_i,
  output logic    sb_empty_o,
  output logic    err_irq_o,

  // FABRIC LINK
  output logic link_req_o,
  input  logic link_ack_i,

  output logic         req_valid_o,
  output gl_req_flit_t req_flit_o,
  input  logic         req_credit_i,

  input  logic         snp_valid_i,
  input  gl_snp_flit_t snp_flit_i,
  output logic         snp_credit_o,

  output logic             rsp_out_valid_o,
  output gl_rsp_out_flit_t rsp_out_flit_o,
  input  logic             rsp_out_credit_i,

  input  logic            rsp_in_valid_i,
  input  gl_rsp_in_flit_t rsp_in_flit_i,
  output logic            rsp_in_credit_o,

  output logic             dat_out_valid_o,
  output gl_dat_out_flit_t dat_out_flit_o,
  input  logic             dat_out_credit_i,

  input  logic            dat_in_valid_i,
  input  gl_dat_in_flit_t dat_in_flit_i,
  output logic            dat_in_credit_o

);

  gl_l1d #(
    .Cfg(Cfg)
  ) u_l1d (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ld_req_valid_i(ld_req_valid_i),
    .ld_req_i(ld_req_i),
    .ld_req_stop_o(ld_req_stop_o),
    .ld_pa_valid_i(ld_pa_valid_i),
    .ld_pa_i(ld_pa_i),
    .ld_pa_stop_o(ld_pa_stop_o),
    .ld_rsp_valid_o(ld_rsp_valid_o),
    .ld_rsp_o(ld_rsp_o),
    .ld_rsp_stop_i(ld_rsp_stop_i),
    .ld_kill_valid_i(ld_kill_valid_i),
    .ld_kill_i(ld_kill_i),
    .st_valid_i(st_valid_i),
    .st_i(st_i),
    .st_stop_o(st_stop_o),
    .amo_req_valid_i(amo_req_valid_i),
    .amo_req_i(amo_req_i),
    .amo_req_stop_o(amo_req_stop_o),
    .amo_rsp_valid_o(amo_rsp_valid_o),
    .amo_rsp_o(amo_rsp_o),
    .amo_rsp_stop_i(amo_rsp_stop_i),
    .reg_req_valid_i(reg_req_valid_i),
    .reg_req_i(reg_req_i),
    .reg_req_stop_o(reg_req_stop_o),
    .reg_rsp_valid_o(reg_rsp_valid_o),
    .reg_rsp_o(reg_rsp_o),
    .reg_rsp_stop_i(reg_rsp_stop_i),
    .evn_valid_o(evn_valid_o),
    .evn_o(evn_o),
    .evn_stop_i(evn_stop_i),
    .sb_empty_o(sb_empty_o),
    .err_irq_o(err_irq_o),
    .link_req_o(link_req_o),
    .link_ack_i(link_ack_i),
    .req_valid_o(req_valid_o),
    .req_flit_o(req_flit_o),
    .req_credit_i(req_credit_i),
    .snp_valid_i(snp_valid_i),
    .snp_flit_i(snp_flit_i),
    .snp_credit_o(snp_credit_o),
    .rsp_out_valid_o(rsp_out_valid_o),
    .rsp_out_flit_o(rsp_out_flit_o),
    .rsp_out_credit_i(rsp_out_credit_i),
    .rsp_in_valid_i(rsp_in_valid_i),
    .rsp_in_flit_i(rsp_in_flit_i),
    .rsp_in_credit_o(rsp_in_credit_o),
    .dat_out_valid_o(dat_out_valid_o),
    .dat_out_flit_o(dat_out_flit_o),
    .dat_out_credit_i(dat_out_credit_i),
    .dat_in_valid_i(dat_in_valid_i),
    .dat_in_flit_i(dat_in_flit_i),
    .dat_in_credit_o(dat_in_credit_o)
  );

endmodule
