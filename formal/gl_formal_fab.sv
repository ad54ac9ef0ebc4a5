// Proof harness of the fabric port: snoops and their answers move while REQ and DAT out are stopped.
module gl_formal_fab
  import gl_pkg::*;
#(
  parameter int unsigned MaxCredits = 2,
  parameter int unsigned StimW = 64
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [StimW-1:0] stim_i
);

  localparam gl_cfg_t Cfg = GlCfgSmall;
  localparam int unsigned SnpDepth = Cfg.SnpInDepth;
  localparam int unsigned SnpCountW = $clog2(SnpDepth + 1);
  localparam int unsigned RspCreditW = $clog2(MaxCredits + 1);
  localparam int unsigned WaitW = 4;
  // At link start the port returns its SnpDepth credits one a cycle, and the
  // credit register and the home's count add a cycle each.
  localparam logic [WaitW-1:0] SnpCreditBound = WaitW'(SnpDepth + 2);
  // A SnpResp may lose the link to one CompAck, and the flit register adds a
  // cycle before it is seen on RSP out.
  localparam logic [WaitW-1:0] RspBound = WaitW'(3);

  localparam int unsigned ReqW = $bits(gl_req_flit_t);
  localparam int unsigned RspW = $bits(gl_rsp_out_flit_t);
  localparam int unsigned DatW = $bits(gl_dat_out_flit_t);
  localparam int unsigned SnpW = $bits(gl_snp_flit_t);

  // STIMULUS
  // Every source keeps an offered flit until it transfers. REQ and DAT out
  // never get a credit, so both stay stopped for the whole run.
  logic             mshr_req_valid;
  gl_req_flit_t     mshr_req;
  logic             mshr_req_stop;
  logic             coh_req_valid;
  gl_req_flit_t     coh_req;
  logic             coh_req_stop;
  logic             coh_dat_valid;
  gl_dat_out_flit_t coh_dat;
  logic             coh_dat_stop;
  logic             ack_valid;
  gl_rsp_out_flit_t ack;
  logic             ack_stop;
  logic             snp_rsp_valid;
  gl_rsp_out_flit_t snp_rsp;
  logic             snp_rsp_stop;
  gl_req_flit_t     free_read;
  gl_req_flit_t     free_evict;
  gl_rsp_out_flit_t free_ack;
  gl_rsp_out_flit_t free_snp_rsp;
  gl_dat_out_flit_t free_dat;
  logic             snp_take_stop;

  always_comb begin
    free_read       = '0;
    free_read.op    = (stim_i[6+:2] == 2'd3) ? ReqReadShared : gl_req_op_e'(3'(stim_i[6+:2]));
    free_evict      = '0;
    free_evict.op   = (stim_i[6+:2] == 2'd3) ? ReqEvict : gl_req_op_e'(3'(stim_i[6+:2]) + 3'd3);
    free_dat        = '0;
    free_ack        = '0;
    free_ack.op     = RspCompAck;
    free_ack.id     = SnpIdW'(stim_i[8+:2]);
    free_snp_rsp    = '0;
    free_snp_rsp.op = RspSnpResp;
    free_snp_rsp.id = SnpIdW'(stim_i[10+:2]);
    snp_take_stop   = stim_i[12];
  end

  gl_formal_source #(
    .DataW(ReqW)
  ) u_mshr_req_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[1]),
    .free_data_i (free_read),
    .valid_o     (mshr_req_valid),
    .data_o      (mshr_req),
    .stop_i      (mshr_req_stop)
  );

  gl_formal_source #(
    .DataW(ReqW)
  ) u_coh_req_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[2]),
    .free_data_i (free_evict),
    .valid_o     (coh_req_valid),
    .data_o      (coh_req),
    .stop_i      (coh_req_stop)
  );

  gl_formal_source #(
    .DataW(DatW)
  ) u_dat_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[3]),
    .free_data_i (free_dat),
    .valid_o     (coh_dat_valid),
    .data_o      (coh_dat),
    .stop_i      (coh_dat_stop)
  );

  gl_formal_source #(
    .DataW(RspW)
  ) u_ack_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[4]),
    .free_data_i (free_ack),
    .valid_o     (ack_valid),
    .data_o      (ack),
    .stop_i      (ack_stop)
  );

  gl_formal_source #(
    .DataW(RspW)
  ) u_snp_rsp_source (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .free_valid_i(stim_i[5]),
    .free_data_i (free_snp_rsp),
    .valid_o     (snp_rsp_valid),
    .data_o      (snp_rsp),
    .stop_i      (snp_rsp_stop)
  );

  // HOME
  // The home answers the link request one cycle later and never ends the
  // link. It sends a snoop only with a credit in hand and gives RSP out
  // credits for its own two entries, freeing an entry at any time after a
  // flit arrives.
  localparam int unsigned HomeRspDepth = 2;

  logic                              home_ack_q;
  logic             [ SnpCountW-1:0] home_snp_credits_q;
  logic             [RspCreditW-1:0] home_rsp_owed_q;
  logic                              link_req;
  logic                              snp_valid;
  gl_snp_flit_t                      snp_flit;
  logic                              snp_credit;
  logic                              rsp_out_valid;
  gl_rsp_out_flit_t                  rsp_out_flit;
  logic                              rsp_out_credit;

  assign snp_valid      = home_ack_q && home_snp_credits_q != '0 && stim_i[13];
  assign rsp_out_credit = home_ack_q && home_rsp_owed_q != '0 && stim_i[14];

  always_comb begin
    snp_flit        = '0;
    snp_flit.op     = (stim_i[15+:2] == 2'd3) ? SnpShared : gl_snp_op_e'(stim_i[15+:2]);
    snp_flit.snp_id = SnpIdW'(stim_i[17+:2]);
    snp_flit.line   = LineW'(stim_i[19+:2]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_ack_q         <= 1'b0;
      home_snp_credits_q <= '0;
      home_rsp_owed_q    <= RspCreditW'(HomeRspDepth);
    end else begin
      home_ack_q <= link_req;
      if (!home_ack_q) begin
        home_snp_credits_q <= '0;
        home_rsp_owed_q    <= RspCreditW'(HomeRspDepth);
      end else begin
        home_snp_credits_q <= home_snp_credits_q + SnpCountW'(snp_credit) - SnpCountW'(snp_valid);
        home_rsp_owed_q <= home_rsp_owed_q + RspCreditW'(rsp_out_valid) -
            RspCreditW'(rsp_out_credit);
      end
    end
  end

  // UNIT UNDER PROOF
  logic                                link_up;
  logic                                proto_err;
  logic                                coh_snp_valid;
  gl_snp_flit_t                        coh_snp;
  logic                                req_valid;
  gl_req_flit_t                        req_flit;
  logic                                dat_out_valid;
  gl_dat_out_flit_t                    dat_out_flit;
  logic                                mshr_comp_valid;
  gl_rsp_in_flit_t                     mshr_comp;
  logic                                mshr_dat_valid;
  gl_dat_in_flit_t                     mshr_dat;
  logic                                coh_wb_valid;
  gl_rsp_in_flit_t                     coh_wb;
  logic                                rsp_in_credit;
  logic                                dat_in_credit;
  logic             [CohReqCountW-1:0] coh_req_count;

  gl_fab #(
    .Cfg       (Cfg),
    .MaxCredits(MaxCredits)
  ) u_fab (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .link_up_o        (link_up),
    .proto_err_o      (proto_err),
    .mshr_req_valid_i (mshr_req_valid),
    .mshr_req_i       (mshr_req),
    .mshr_req_stop_o  (mshr_req_stop),
    .mshr_ack_valid_i (ack_valid),
    .mshr_ack_i       (ack),
    .mshr_ack_stop_o  (ack_stop),
    .mshr_comp_valid_o(mshr_comp_valid),
    .mshr_comp_o      (mshr_comp),
    .mshr_comp_stop_i (1'b0),
    .mshr_dat_valid_o (mshr_dat_valid),
    .mshr_dat_o       (mshr_dat),
    .mshr_dat_stop_i  (1'b0),
    .mshr_dat_err_valid_o(),
    .mshr_dat_err_txn_o  (),
    .mshr_dat_err_beat_o (),
    .coh_req_valid_i  (coh_req_valid),
    .coh_req_i        (coh_req),
    .coh_req_stop_o   (coh_req_stop),
    .coh_req_count_o  (coh_req_count),
    .coh_rsp_valid_i  (snp_rsp_valid),
    .coh_rsp_i        (snp_rsp),
    .coh_rsp_stop_o   (snp_rsp_stop),
    .coh_dat_valid_i  (coh_dat_valid),
    .coh_dat_i        (coh_dat),
    .coh_dat_stop_o   (coh_dat_stop),
    .coh_snp_valid_o  (coh_snp_valid),
    .coh_snp_o        (coh_snp),
    .coh_snp_stop_i   (snp_take_stop),
    .coh_wb_valid_o   (coh_wb_valid),
    .coh_wb_o         (coh_wb),
    .coh_wb_stop_i    (1'b0),
    .link_req_o       (link_req),
    .link_ack_i       (home_ack_q),
    .req_valid_o      (req_valid),
    .req_flit_o       (req_flit),
    .req_credit_i     (1'b0),
    .snp_valid_i      (snp_valid),
    .snp_flit_i       (snp_flit),
    .snp_credit_o     (snp_credit),
    .rsp_out_valid_o  (rsp_out_valid),
    .rsp_out_flit_o   (rsp_out_flit),
    .rsp_out_credit_i (rsp_out_credit),
    .rsp_in_valid_i   (1'b0),
    .rsp_in_flit_i    ('0),
    .rsp_in_credit_o  (rsp_in_credit),
    .dat_out_valid_o  (dat_out_valid),
    .dat_out_flit_o   (dat_out_flit),
    .dat_out_credit_i (1'b0),
    .dat_in_valid_i   (1'b0),
    .dat_in_flit_i    ('0),
    .dat_in_credit_o  (dat_in_credit)
  );

  // SHADOW STATE
  // Snoops sent by the home and not yet taken by the state pipe, the cycles
  // in which the home misses a snoop credit with no snoop in the port, and
  // the cycles in which a SnpResp waits although the RSP out link holds a
  // credit.
  logic [SnpCountW-1:0] snp_count_q;
  logic [    WaitW-1:0] credit_wait_q;
  logic [    WaitW-1:0] rsp_wait_q;
  logic [          2:0] rsp_count_q;  // two bypass entries and the flit register
  logic                 snp_take;
  logic                 rsp_take;
  logic                 rsp_send;
  logic                 rsp_waits;
  logic                 credit_owed;

  assign snp_take = coh_snp_valid & ~snp_take_stop;
  assign rsp_take = snp_rsp_valid & ~snp_rsp_stop;
  assign rsp_send = rsp_out_valid && rsp_out_flit.op == RspSnpResp;
  assign credit_owed = link_up && snp_count_q == '0 && 32'(home_snp_credits_q) < SnpDepth;
  assign rsp_waits = link_up && (snp_rsp_valid || rsp_count_q != '0) &&
      u_fab.u_rsp_tx.credit_q != '0 && !rsp_take && !rsp_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_count_q   <= '0;
      credit_wait_q <= '0;
      rsp_wait_q    <= '0;
      rsp_count_q   <= '0;
    end else begin
      snp_count_q   <= link_up ? snp_count_q + SnpCountW'(snp_valid) - SnpCountW'(snp_take) : '0;
      credit_wait_q <= credit_owed ? credit_wait_q + 1'b1 : '0;
      rsp_wait_q    <= rsp_waits ? rsp_wait_q + 1'b1 : '0;
      rsp_count_q   <= rsp_count_q + 3'(rsp_take) - 3'(rsp_send);
    end
  end

  // PROPERTIES
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_ni);
  end

  a_req_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid && !dat_out_valid);

  a_snp_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !proto_err);

  a_snp_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_count_q == '0 || coh_snp_valid);

  a_snp_credit_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_wait_q < SnpCreditBound);

  a_rsp_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_wait_q < RspBound);

  a_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_count_q <= 3'd3);
`else
  a_req_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_valid && !dat_out_valid);

  a_snp_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !proto_err);

  a_snp_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_count_q != '0 |-> coh_snp_valid);

  a_snp_credit_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_wait_q < SnpCreditBound);

  a_rsp_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_wait_q < RspBound);

  a_rsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_count_q <= 3'd3);

  // A run that never held REQ full while snoops went through proved little.
  int unsigned snoops_taken;
  int unsigned answers_sent;
  int unsigned snoops_req_full;

  initial begin
    snoops_taken    = 0;
    answers_sent    = 0;
    snoops_req_full = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && snp_take) snoops_taken <= snoops_taken + 1;
    if (rst_ni && rsp_send) answers_sent <= answers_sent + 1;
    if (rst_ni && snp_take && mshr_req_stop && coh_req_stop && coh_dat_stop)
      snoops_req_full <= snoops_req_full + 1;
  end

  final begin
    $display("%m: %0d snoops taken, %0d of them with REQ and DAT out full, %0d SnpResps sent",
             snoops_taken, snoops_req_full, answers_sent);
    if (snoops_req_full == 0 || answers_sent == 0)
      $error("no snoop went through with REQ full, or no SnpResp was sent");
  end
`endif

endmodule
