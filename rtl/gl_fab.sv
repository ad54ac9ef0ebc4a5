// Fabric port: six credit links, the link handshake and the REQ order.
module gl_fab
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type req_flit_t = gl_req_flit_t,
  parameter type snp_flit_t = gl_snp_flit_t,
  parameter type rsp_out_flit_t = gl_rsp_out_flit_t,
  parameter type rsp_in_flit_t = gl_rsp_in_flit_t,
  parameter type dat_out_flit_t = gl_dat_out_flit_t,
  parameter type dat_in_flit_t = gl_dat_in_flit_t,
  parameter int unsigned MaxCredits = 16,  // most credits the home may give an outbound link
  parameter int unsigned ReqQueueDepth = CohReqDepth,
  localparam int unsigned ReqCountW = $clog2(ReqQueueDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // STATUS
  output logic link_up_o,
  output logic proto_err_o,

  // MSHRS
  input  logic      mshr_req_valid_i,
  input  req_flit_t mshr_req_i,
  output logic      mshr_req_stop_o,

  input  logic          mshr_ack_valid_i,
  input  rsp_out_flit_t mshr_ack_i,
  output logic          mshr_ack_stop_o,

  output logic         mshr_comp_valid_o,
  output rsp_in_flit_t mshr_comp_o,
  input  logic         mshr_comp_stop_i,

  output logic         mshr_dat_valid_o,
  output dat_in_flit_t mshr_dat_o,
  input  logic         mshr_dat_stop_i,

  output logic            mshr_dat_err_valid_o,  // a flagged beat was accepted last cycle
  output logic [TxnW-1:0] mshr_dat_err_txn_o,
  output logic            mshr_dat_err_beat_o,

  // STATE PIPE
  input logic coh_req_valid_i,
  input req_flit_t coh_req_i,
  output logic coh_req_stop_o,
  output logic [ReqCountW-1:0] coh_req_count_o,  // queue occupancy for the state pipe's reservations

  input  logic          coh_rsp_valid_i,
  input  rsp_out_flit_t coh_rsp_i,
  output logic          coh_rsp_stop_o,

  input  logic          coh_dat_valid_i,
  input  dat_out_flit_t coh_dat_i,
  output logic          coh_dat_stop_o,

  output logic      coh_snp_valid_o,
  output snp_flit_t coh_snp_o,
  input  logic      coh_snp_stop_i,

  output logic         coh_wb_valid_o,
  output rsp_in_flit_t coh_wb_o,
  input  logic         coh_wb_stop_i,

  // FABRIC LINK
  output logic link_req_o,
  input  logic link_ack_i,

  output logic      req_valid_o,
  output req_flit_t req_flit_o,
  input  logic      req_credit_i,

  input  logic      snp_valid_i,
  input  snp_flit_t snp_flit_i,
  output logic      snp_credit_o,

  output logic          rsp_out_valid_o,
  output rsp_out_flit_t rsp_out_flit_o,
  input  logic          rsp_out_credit_i,

  input  logic         rsp_in_valid_i,
  input  rsp_in_flit_t rsp_in_flit_i,
  output logic         rsp_in_credit_o,

  output logic          dat_out_valid_o,
  output dat_out_flit_t dat_out_flit_o,
  input  logic          dat_out_credit_i,

  input  logic         dat_in_valid_i,
  input  dat_in_flit_t dat_in_flit_i,
  output logic         dat_in_credit_o
);

  localparam int unsigned SnpDepth = Cfg.SnpInDepth;
  localparam int unsigned RspDepth = Cfg.RspInDepth;
  localparam int unsigned DatDepth = Cfg.DatInDepth;

  // LINK HANDSHAKE
  logic link_up;

  gl_fab_link u_link (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .link_req_o(link_req_o),
    .link_ack_i(link_ack_i),
    .link_up_o (link_up)
  );

  assign link_up_o = link_up;

  // CREDIT INPUTS
  // Credits are sampled like the acknowledge, so a credit sent in the cycle
  // the acknowledge rises lines up with the first cycle of the link.
  logic req_credit_q;
  logic rsp_out_credit_q;
  logic dat_out_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q     <= 1'b0;
      rsp_out_credit_q <= 1'b0;
      dat_out_credit_q <= 1'b0;
    end else begin
      req_credit_q     <= req_credit_i;
      rsp_out_credit_q <= rsp_out_credit_i;
      dat_out_credit_q <= dat_out_credit_i;
    end
  end

  // REQ OUT
  // The streaming-miss loop counts one cycle of the port on REQ, so reads go
  // from a bypass buffer through the Evict order straight into the flit
  // register.
  logic      req_tx_valid;
  req_flit_t req_tx;
  logic      req_tx_stop;

  gl_fab_req #(
    .req_flit_t(req_flit_t),
    .QueueDepth(ReqQueueDepth)
  ) u_req (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .read_valid_i(mshr_req_valid_i),
    .read_i      (mshr_req_i),
    .read_stop_o (mshr_req_stop_o),
    .pipe_valid_i(coh_req_valid_i),
    .pipe_i      (coh_req_i),
    .pipe_stop_o (coh_req_stop_o),
    .pipe_count_o(coh_req_count_o),
    .out_valid_o (req_tx_valid),
    .out_o       (req_tx),
    .out_stop_i  (req_tx_stop)
  );

  gl_credit_tx #(
    .T         (req_flit_t),
    .MaxCredits(MaxCredits)
  ) u_req_tx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (req_tx_valid),
    .data_i  (req_tx),
    .stop_o  (req_tx_stop),
    .valid_o (req_valid_o),
    .flit_o  (req_flit_o),
    .credit_i(req_credit_q)
  );

  // RSP OUT
  // SnpResp and CompAck meet only here, on a link of their own, so a snoop
  // answer never waits on REQ or DAT credits. Both pass their buffers in the
  // arrival cycle, so the RSP flit register is the only cycle added.
  localparam int unsigned RspCoh = 0;
  localparam int unsigned RspAck = 1;

  logic          [1:0] rsp_src_valid;
  rsp_out_flit_t [1:0] rsp_src;
  logic          [1:0] rsp_src_stop;
  logic          [1:0] rsp_grant;
  logic                rsp_grant_index;
  logic                rsp_tx_valid;
  rsp_out_flit_t       rsp_tx;
  logic                rsp_tx_stop;

  gl_fab_bypass #(
    .T(rsp_out_flit_t)
  ) u_snp_rsp_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(coh_rsp_valid_i),
    .data_i (coh_rsp_i),
    .stop_o (coh_rsp_stop_o),
    .valid_o(rsp_src_valid[RspCoh]),
    .data_o (rsp_src[RspCoh]),
    .stop_i (rsp_src_stop[RspCoh])
  );

  gl_fab_bypass #(
    .T(rsp_out_flit_t)
  ) u_ack_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(mshr_ack_valid_i),
    .data_i (mshr_ack_i),
    .stop_o (mshr_ack_stop_o),
    .valid_o(rsp_src_valid[RspAck]),
    .data_o (rsp_src[RspAck]),
    .stop_i (rsp_src_stop[RspAck])
  );

  gl_rr_arb #(
    .N(2)
  ) u_rsp_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (rsp_src_valid),
    .advance_i  (rsp_tx_valid),
    .gnt_o      (rsp_grant),
    .gnt_index_o(rsp_grant_index)
  );

  // Offered only when the link can take it, as the grant may move.
  assign rsp_tx_valid = (rsp_src_valid != '0) && !rsp_tx_stop;
  assign rsp_tx       = rsp_src[rsp_grant_index];
  assign rsp_src_stop = ~(rsp_grant &{2{!rsp_tx_stop}});

  gl_credit_tx #(
    .T         (rsp_out_flit_t),
    .MaxCredits(MaxCredits)
  ) u_rsp_tx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (rsp_tx_valid),
    .data_i  (rsp_tx),
    .stop_o  (rsp_tx_stop),
    .valid_o (rsp_out_valid_o),
    .flit_o  (rsp_out_flit_o),
    .credit_i(rsp_out_credit_q)
  );

  // DAT OUT
  logic          dat_tx_valid;
  dat_out_flit_t dat_tx;
  logic          dat_tx_stop;

  gl_eb #(
    .T(dat_out_flit_t)
  ) u_dat_eb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(coh_dat_valid_i),
    .data_i (coh_dat_i),
    .stop_o (coh_dat_stop_o),
    .valid_o(dat_tx_valid),
    .data_o (dat_tx),
    .stop_i (dat_tx_stop)
  );

  gl_credit_tx #(
    .T         (dat_out_flit_t),
    .MaxCredits(MaxCredits)
  ) u_dat_tx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (dat_tx_valid),
    .data_i  (dat_tx),
    .stop_o  (dat_tx_stop),
    .valid_o (dat_out_valid_o),
    .flit_o  (dat_out_flit_o),
    .credit_i(dat_out_credit_q)
  );

  // SNP IN
  logic      snp_rx_valid;
  logic      snp_credit_err;
  logic      snp_buf_valid;
  snp_flit_t snp_buf;
  logic      snp_buf_stop;
  logic      snp_op_ok;
  logic      snp_op_err;

  gl_fab_rx_guard #(
    .Depth(SnpDepth)
  ) u_snp_guard (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (snp_valid_i),
    .credit_i(snp_credit_o),
    .valid_o (snp_rx_valid),
    .error_o (snp_credit_err)
  );

  gl_credit_rx #(
    .T    (snp_flit_t),
    .Depth(SnpDepth)
  ) u_snp_rx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (snp_rx_valid),
    .flit_i  (snp_flit_i),
    .credit_o(snp_credit_o),
    .valid_o (snp_buf_valid),
    .data_o  (snp_buf),
    .stop_i  (snp_buf_stop)
  );

  // Unknown opcodes leave the buffer and return their credit, unseen. The
  // buffer empties in the cycle after a link drop, so it is hidden at once.
  assign snp_op_ok       = snp_buf.op inside {SnpShared, SnpUnique, SnpInvalid};
  assign snp_op_err      = link_up && snp_buf_valid && !snp_op_ok;
  assign coh_snp_valid_o = link_up && snp_buf_valid && snp_op_ok;
  assign coh_snp_o       = snp_buf;
  assign snp_buf_stop    = snp_op_ok && coh_snp_stop_i;

  // RSP IN
  logic rsp_rx_valid;
  logic rsp_credit_err;
  logic rsp_op_err;

  gl_fab_rx_guard #(
    .Depth(RspDepth)
  ) u_rsp_guard (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (rsp_in_valid_i),
    .credit_i(rsp_in_credit_o),
    .valid_o (rsp_rx_valid),
    .error_o (rsp_credit_err)
  );

  gl_fab_rsp_in #(
    .rsp_in_flit_t(rsp_in_flit_t),
    .Depth        (RspDepth)
  ) u_rsp_in (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (link_up),
    .valid_i     (rsp_rx_valid),
    .flit_i      (rsp_in_flit_i),
    .credit_o    (rsp_in_credit_o),
    .comp_valid_o(mshr_comp_valid_o),
    .comp_o      (mshr_comp_o),
    .comp_stop_i (mshr_comp_stop_i),
    .wb_valid_o  (coh_wb_valid_o),
    .wb_o        (coh_wb_o),
    .wb_stop_i   (coh_wb_stop_i),
    .error_o     (rsp_op_err)
  );

  // DAT IN
  logic         dat_rx_valid;
  logic         dat_credit_err;
  logic         dat_buf_valid;
  dat_in_flit_t dat_buf;
  logic         dat_buf_stop;

  gl_fab_rx_guard #(
    .Depth(DatDepth)
  ) u_dat_guard (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (dat_in_valid_i),
    .credit_i(dat_in_credit_o),
    .valid_o (dat_rx_valid),
    .error_o (dat_credit_err)
  );

  gl_credit_rx #(
    .T    (dat_in_flit_t),
    .Depth(DatDepth)
  ) u_dat_rx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(link_up),
    .valid_i (dat_rx_valid),
    .flit_i  (dat_in_flit_i),
    .credit_o(dat_in_credit_o),
    .valid_o (dat_buf_valid),
    .data_o  (dat_buf),
    .stop_i  (dat_buf_stop)
  );

  // Every CompData beat goes to the MSHRs, whatever its grant. A grant that
  // does not fit is taken and flagged there, because the home sends no second answer.
  assign mshr_dat_valid_o = link_up && dat_buf_valid;
  assign mshr_dat_o       = dat_buf;
  assign dat_buf_stop     = mshr_dat_stop_i;

  // DAT IN ERROR REPORT
  // A beat with the error flag is reported as it enters the receive buffer, so the MSHRs
  // see the failure however long the beat waits behind a first beat that has no fill buffer
  // line.
  logic            dat_err_valid_q;
  logic [TxnW-1:0] dat_err_txn_q;
  logic            dat_err_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_err_valid_q <= 1'b0;
      dat_err_txn_q   <= '0;
      dat_err_beat_q  <= 1'b0;
    end else begin
      dat_err_valid_q <= dat_rx_valid && dat_in_flit_i.error;
      if (dat_rx_valid) begin
        dat_err_txn_q  <= dat_in_flit_i.txn;
        dat_err_beat_q <= dat_in_flit_i.beat;
      end
    end
  end

  assign mshr_dat_err_valid_o = dat_err_valid_q;
  assign mshr_dat_err_txn_o   = dat_err_txn_q;
  assign mshr_dat_err_beat_o  = dat_err_beat_q;

  // PROTOCOL ERROR
  // A pulse in each cycle that drops a flit. The register file keeps the
  // sticky bit, and a held level would set it again after every clear.
  logic proto_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proto_err_q <= 1'b0;
    end else begin
      proto_err_q <= snp_credit_err || snp_op_err || rsp_credit_err || rsp_op_err || dat_credit_err;
    end
  end

  assign proto_err_o = proto_err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // Shadow counts of the credits the home has given on each outbound link
  localparam int unsigned ShadowW = $clog2(MaxCredits + 1);

  logic [ShadowW-1:0] req_shadow_q;
  logic [ShadowW-1:0] rsp_shadow_q;
  logic [ShadowW-1:0] dat_shadow_q;
  logic               link_up_q;
  logic               req_send;
  logic               rsp_send;
  logic               dat_send;

  assign req_send = req_tx_valid & ~req_tx_stop;
  assign rsp_send = rsp_tx_valid & ~rsp_tx_stop;
  assign dat_send = dat_tx_valid & ~dat_tx_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_shadow_q <= '0;
      rsp_shadow_q <= '0;
      dat_shadow_q <= '0;
      link_up_q    <= 1'b0;
    end else begin
      link_up_q <= link_up;
      if (!link_up) begin
        req_shadow_q <= '0;
        rsp_shadow_q <= '0;
        dat_shadow_q <= '0;
      end else begin
        req_shadow_q <= req_shadow_q + ShadowW'(req_credit_q) - ShadowW'(req_send);
        rsp_shadow_q <= rsp_shadow_q + ShadowW'(rsp_out_credit_q) - ShadowW'(rsp_send);
        dat_shadow_q <= dat_shadow_q + ShadowW'(dat_out_credit_q) - ShadowW'(dat_send);
      end
    end
  end

  a_req_send_with_credit :
  assert property (disable iff (!rst_ni) req_send |-> link_up && req_shadow_q != '0);

  a_rsp_send_with_credit :
  assert property (disable iff (!rst_ni) rsp_send |-> link_up && rsp_shadow_q != '0);

  a_dat_send_with_credit :
  assert property (disable iff (!rst_ni) dat_send |-> link_up && dat_shadow_q != '0);

  a_no_req_before_link :
  assert property (disable iff (!rst_ni) req_valid_o |-> link_up_q);

  a_no_rsp_before_link :
  assert property (disable iff (!rst_ni) rsp_out_valid_o |-> link_up_q);

  a_no_dat_before_link :
  assert property (disable iff (!rst_ni) dat_out_valid_o |-> link_up_q);

  a_no_credit_down :
  assert property (disable iff (!rst_ni)
    !link_up_q |-> !snp_credit_o && !rsp_in_credit_o && !dat_in_credit_o);

  // Receive buffers
  a_snp_rx_room :
  assert property (disable iff (!rst_ni) snp_rx_valid |-> int'(u_snp_rx.count_q) < int'(SnpDepth));

  a_dat_rx_room :
  assert property (disable iff (!rst_ni) dat_rx_valid |-> int'(u_dat_rx.count_q) < int'(DatDepth));

  // Inside outputs. A link drop may take a held flit away, so the checks
  // stop while it is down.
  logic link_off;
  logic snp_held;
  logic dat_held;
  logic comp_held;
  logic wb_held;

  assign link_off  = !rst_ni || !link_up;
  assign snp_held  = coh_snp_valid_o & coh_snp_stop_i;
  assign dat_held  = mshr_dat_valid_o & mshr_dat_stop_i;
  assign comp_held = mshr_comp_valid_o & mshr_comp_stop_i;
  assign wb_held   = coh_wb_valid_o & coh_wb_stop_i;

  a_snp_persist :
  assert property (disable iff (link_off) snp_held |=> coh_snp_valid_o && $stable(coh_snp_o));

  a_dat_persist :
  assert property (disable iff (link_off) dat_held |=> mshr_dat_valid_o && $stable(mshr_dat_o));

  a_comp_persist :
  assert property (disable iff (link_off) comp_held |=> mshr_comp_valid_o && $stable(mshr_comp_o));

  a_wb_persist :
  assert property (disable iff (link_off) wb_held |=> coh_wb_valid_o && $stable(coh_wb_o));

  a_comp_op :
  assert property (disable iff (!rst_ni) mshr_comp_valid_o |-> mshr_comp_o.op == RspComp);

  // every accepted beat with the error flag is reported in the next cycle, and no other
  a_dat_err_report :
  assert property (disable iff (!rst_ni) dat_rx_valid |=> mshr_dat_err_valid_o == $past(
      dat_in_flit_i.error
  ) && mshr_dat_err_txn_o == $past(
      dat_in_flit_i.txn
  ));
  a_dat_err_accepted :
  assert property (disable iff (!rst_ni) !dat_rx_valid |=> !mshr_dat_err_valid_o);

  a_wb_op :
  assert property (disable iff (!rst_ni) coh_wb_valid_o |-> coh_wb_o.op inside {RspWbGo, RspWbStale});

  // Inside inputs
  a_ack_op :
  assert property (disable iff (!rst_ni) mshr_ack_valid_i |-> mshr_ack_i.op == RspCompAck);

  a_snp_rsp_op :
  assert property (disable iff (!rst_ni) coh_rsp_valid_i |-> coh_rsp_i.op == RspSnpResp);
`endif

endmodule
