// L1 data cache top: core channels, registers, eviction notices and the fabric port.
module gl_l1d
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg            = GlCfgLarge,
  parameter type     ld_req_t       = gl_ld_req_t,
  parameter type     ld_pa_t        = gl_ld_pa_t,
  parameter type     ld_rsp_t       = gl_ld_rsp_t,
  parameter type     ld_kill_t      = gl_ld_kill_t,
  parameter type     st_req_t       = gl_st_req_t,
  parameter type     amo_req_t      = gl_amo_req_t,
  parameter type     amo_rsp_t      = gl_amo_rsp_t,
  parameter type     reg_req_t      = gl_reg_req_t,
  parameter type     reg_rsp_t      = gl_reg_rsp_t,
  parameter type     evn_t          = gl_evn_t,
  parameter type     req_flit_t     = gl_req_flit_t,
  parameter type     snp_flit_t     = gl_snp_flit_t,
  parameter type     rsp_out_flit_t = gl_rsp_out_flit_t,
  parameter type     rsp_in_flit_t  = gl_rsp_in_flit_t,
  parameter type     dat_out_flit_t = gl_dat_out_flit_t,
  parameter type     dat_in_flit_t  = gl_dat_in_flit_t,
  localparam int unsigned NumPipes  = Cfg.NumLdPipes
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // LOAD PORTS
  input  logic    [NumPipes-1:0] ld_req_valid_i,
  input  ld_req_t [NumPipes-1:0] ld_req_i,
  output logic    [NumPipes-1:0] ld_req_stop_o,
  input  logic    [NumPipes-1:0] ld_pa_valid_i,
  input  ld_pa_t  [NumPipes-1:0] ld_pa_i,
  output logic    [NumPipes-1:0] ld_pa_stop_o,
  output logic    [NumPipes-1:0] ld_rsp_valid_o,
  output ld_rsp_t [NumPipes-1:0] ld_rsp_o,
  input  logic    [NumPipes-1:0] ld_rsp_stop_i,
  input  logic                   ld_kill_valid_i,
  input  ld_kill_t               ld_kill_i,

  // COMMITTED STORES
  input  logic                   st_valid_i,
  input  st_req_t                st_i,
  output logic                   st_stop_o,

  // ATOMICS AND CBOS
  input  logic                   amo_req_valid_i,
  input  amo_req_t               amo_req_i,
  output logic                   amo_req_stop_o,
  output logic                   amo_rsp_valid_o,
  output amo_rsp_t               amo_rsp_o,
  input  logic                   amo_rsp_stop_i,

  // REGISTERS
  input  logic                   reg_req_valid_i,
  input  reg_req_t               reg_req_i,
  output logic                   reg_req_stop_o,
  output logic                   reg_rsp_valid_o,
  output reg_rsp_t               reg_rsp_o,
  input  logic                   reg_rsp_stop_i,

  // EVICTION NOTICES AND STATUS
  output logic                   evn_valid_o,
  output evn_t                   evn_o,
  input  logic                   evn_stop_i,
  output logic                   sb_empty_o,
  output logic                   err_irq_o,

  // FABRIC LINK
  output logic                   link_req_o,
  input  logic                   link_ack_i,

  output logic                   req_valid_o,
  output req_flit_t              req_flit_o,
  input  logic                   req_credit_i,

  input  logic                   snp_valid_i,
  input  snp_flit_t              snp_flit_i,
  output logic                   snp_credit_o,

  output logic                   rsp_out_valid_o,
  output rsp_out_flit_t          rsp_out_flit_o,
  input  logic                   rsp_out_credit_i,

  input  logic                   rsp_in_valid_i,
  input  rsp_in_flit_t           rsp_in_flit_i,
  output logic                   rsp_in_credit_o,

  output logic                   dat_out_valid_o,
  output dat_out_flit_t          dat_out_flit_o,
  input  logic                   dat_out_credit_i,

  input  logic                   dat_in_valid_i,
  input  dat_in_flit_t           dat_in_flit_i,
  output logic                   dat_in_credit_o
);

endmodule
