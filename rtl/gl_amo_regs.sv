// Software-visible control, status and error registers of the cache.
module gl_amo_regs
  import gl_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge,
  parameter type reg_req_t = gl_reg_req_t,
  parameter type reg_rsp_t = gl_reg_rsp_t,
  localparam int unsigned LrHoldW = 5
) (
  input logic clk_i,
  input logic rst_ni,

  // REGISTER CHANNEL
  input  logic     reg_req_valid_i,
  input  reg_req_t reg_req_i,
  output logic     reg_req_stop_o,
  output logic     reg_rsp_valid_o,
  output reg_rsp_t reg_rsp_o,
  input  logic     reg_rsp_stop_i,

  // CONTROL
  output logic               wp_enable_o,
  output logic [LrHoldW-1:0] lr_hold_o,

  // FLUSH-ALL
  output logic flush_start_o,
  input  logic flush_busy_i,

  // STATUS
  input logic sb_empty_i,
  input logic link_up_i,

  // ERRORS
  input  logic             err_proto_i,
  input  logic             err_fill_i,
  input  logic [LineW-1:0] err_fill_line_i,
  input  logic             err_lost_i,
  input  logic [LineW-1:0] err_lost_line_i,
  input  logic             err_misaligned_i,
  input  logic [  PaW-1:3] err_misaligned_wpa_i,
  output logic             err_irq_o
);

  // ADDRESS MAP
  localparam logic [RegAddrW-1:0] AddrId = 8'h00;
  localparam logic [RegAddrW-1:0] AddrControl = 8'h08;
  localparam logic [RegAddrW-1:0] AddrFlush = 8'h10;
  localparam logic [RegAddrW-1:0] AddrStatus = 8'h18;
  localparam logic [RegAddrW-1:0] AddrErrStatus = 8'h20;
  localparam logic [RegAddrW-1:0] AddrErrAddr = 8'h28;

  // FIELDS
  localparam int unsigned CtrlWpEnBit = 0;
  localparam int unsigned CtrlLrHoldLsb = 8;
  localparam int unsigned CtrlErrIrqEnBit = 16;
  localparam int unsigned FlushStartBit = 0;
  localparam int unsigned FlushBusyBit = 1;
  localparam int unsigned StatusSbEmptyBit = 0;
  localparam int unsigned StatusFlushBusyBit = 1;
  localparam int unsigned StatusLinkUpBit = 2;
  localparam int unsigned ErrAddrCauseLsb = 56;
  localparam int unsigned ErrAddrValidBit = 63;

  localparam logic [LrHoldW-1:0] LrHoldMax = 5'd12;

  // ERR_STATUS bit numbers, also the CAUSE values of ERR_ADDR
  localparam int unsigned NumCauses = 4;
  localparam int unsigned CauseW = 2;
  localparam int unsigned CauseProto = 0;
  localparam int unsigned CauseFill = 1;
  localparam int unsigned CauseLost = 2;
  localparam int unsigned CauseMisaligned = 3;

  // RELEASE
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  localparam logic [RegW-1:0] IdValue = {
    16'd0,
    VersionMajor,
    VersionMinor,
    8'(Cfg.NumStBuf),
    8'(Cfg.NumMshr),
    8'(Cfg.NumLdPipes),
    8'(Cfg.NumWays)
  };

  // STATE
  logic                 wp_enable_q;
  logic [  LrHoldW-1:0] lr_hold_q;
  logic                 err_irq_enable_q;
  logic                 flush_start_q;
  logic                 flush_pending_q;  // START taken, walker not yet busy
  logic [NumCauses-1:0] err_status_q;
  logic                 err_addr_valid_q;
  logic [   CauseW-1:0] err_addr_cause_q;
  logic [      PaW-1:0] err_addr_q;
  logic                 err_irq_q;

  // REQUEST DECODE
  logic                 rsp_stop;
  logic                 req_fire;
  logic [ RegAddrW-1:0] req_addr;
  logic [     RegW-1:0] wdata;
  logic                 addr_ok;
  logic                 write_fire;
  logic                 control_write;
  logic                 flush_write;
  logic                 err_status_write;
  logic                 err_addr_write;

  assign req_fire = reg_req_valid_i & ~rsp_stop;
  assign req_addr = reg_req_i.addr;
  assign wdata = reg_req_i.wdata;
  assign addr_ok = (req_addr[2:0] == 3'd0) && (req_addr <= AddrErrAddr);
  assign write_fire = req_fire & reg_req_i.write & addr_ok;

  assign control_write = write_fire & (req_addr == AddrControl);
  assign flush_write = write_fire & (req_addr == AddrFlush);
  assign err_status_write = write_fire & (req_addr == AddrErrStatus);
  assign err_addr_write = write_fire & (req_addr == AddrErrAddr);

  // CONTROL
  logic [LrHoldW-1:0] lr_hold_written;
  logic [LrHoldW-1:0] lr_hold_clamped;

  assign lr_hold_written = wdata[CtrlLrHoldLsb+:LrHoldW];
  assign lr_hold_clamped = (lr_hold_written > LrHoldMax) ? LrHoldMax : lr_hold_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_enable_q      <= 1'b1;
      lr_hold_q        <= LrHoldMax;
      err_irq_enable_q <= 1'b0;
    end else if (control_write) begin
      wp_enable_q      <= wdata[CtrlWpEnBit];
      lr_hold_q        <= lr_hold_clamped;
      err_irq_enable_q <= wdata[CtrlErrIrqEnBit];
    end
  end

  assign wp_enable_o = wp_enable_q;
  assign lr_hold_o   = lr_hold_q;

  // FLUSH-ALL
  // BUSY is held from the START write until the walker raises flush_busy_i,
  // so a read behind the write sees 1 whatever the walker's start latency.
  logic flush_busy;
  logic flush_go;

  assign flush_busy = flush_pending_q | flush_busy_i;
  assign flush_go   = flush_write & wdata[FlushStartBit] & ~flush_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_start_q   <= 1'b0;
      flush_pending_q <= 1'b0;
    end else begin
      flush_start_q   <= flush_go;
      flush_pending_q <= flush_go | (flush_pending_q & ~flush_busy_i);
    end
  end

  assign flush_start_o = flush_start_q;

  // ERROR STATUS
  logic [NumCauses-1:0] err_set;
  logic [NumCauses-1:0] err_clear;

  always_comb begin
    err_set                  = '0;
    err_set[CauseProto]      = err_proto_i;
    err_set[CauseFill]       = err_fill_i;
    err_set[CauseLost]       = err_lost_i;
    err_set[CauseMisaligned] = err_misaligned_i;
  end

  assign err_clear = err_status_write ? wdata[NumCauses-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;
    end
  end

  // ERROR ADDRESS
  // An error in the cycle that clears VALID is captured, to avoid a set
  // status bit with no address behind it.
  logic              err_addr_clear;
  logic              err_capture;
  logic [CauseW-1:0] capture_cause;
  logic [   PaW-1:0] capture_addr;

  assign err_addr_clear = err_addr_write & wdata[ErrAddrValidBit];
  assign err_capture = (~err_addr_valid_q | err_addr_clear)
                     & (err_fill_i | err_lost_i | err_misaligned_i);

  always_comb begin
    if (err_fill_i) begin
      capture_cause = CauseW'(CauseFill);
      capture_addr  = {err_fill_line_i, OffW'(0)};
    end else if (err_lost_i) begin
      capture_cause = CauseW'(CauseLost);
      capture_addr  = {err_lost_line_i, OffW'(0)};
    end else begin
      capture_cause = CauseW'(CauseMisaligned);
      capture_addr  = {err_misaligned_wpa_i, 3'd0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_addr_valid_q <= 1'b0;
      err_addr_cause_q <= '0;
      err_addr_q       <= '0;
    end else if (err_capture) begin
      err_addr_valid_q <= 1'b1;
      err_addr_cause_q <= capture_cause;
      err_addr_q       <= capture_addr;
    end else if (err_addr_clear) begin
      err_addr_valid_q <= 1'b0;
      err_addr_cause_q <= '0;
      err_addr_q       <= '0;
    end
  end

  // INTERRUPT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_irq_q <= 1'b0;
    end else begin
      err_irq_q <= err_irq_enable_q & (|err_status_q);
    end
  end

  assign err_irq_o = err_irq_q;

  // READ DATA
  logic     [RegW-1:0] rdata;
  reg_rsp_t            rsp;

  always_comb begin
    rdata = '0;
    case (req_addr)
      AddrId:        rdata = IdValue;
      AddrControl: begin
        rdata[CtrlWpEnBit]            = wp_enable_q;
        rdata[CtrlLrHoldLsb+:LrHoldW] = lr_hold_q;
        rdata[CtrlErrIrqEnBit]        = err_irq_enable_q;
      end
      AddrFlush:     rdata[FlushBusyBit] = flush_busy;
      AddrStatus: begin
        rdata[StatusSbEmptyBit]   = sb_empty_i;
        rdata[StatusFlushBusyBit] = flush_busy;
        rdata[StatusLinkUpBit]    = link_up_i;
      end
      AddrErrStatus: rdata[NumCauses-1:0] = err_status_q;
      AddrErrAddr: begin
        rdata[PaW-1:0]                 = err_addr_q;
        rdata[ErrAddrCauseLsb+:CauseW] = err_addr_cause_q;
        rdata[ErrAddrValidBit]         = err_addr_valid_q;
      end
      default:       ;
    endcase
  end

  always_comb begin
    rsp       = '0;
    rsp.rdata = (addr_ok && !reg_req_i.write) ? rdata : '0;
    rsp.error = ~addr_ok;
  end

  // RESPONSE BUFFER
  // The response is offered only in its request's transfer cycle, because
  // the read data may change while a request waits.
  gl_eb #(
    .T(reg_rsp_t)
  ) u_rsp_eb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(req_fire),
    .data_i (rsp),
    .stop_o (rsp_stop),
    .valid_o(reg_rsp_valid_o),
    .data_o (reg_rsp_o),
    .stop_i (reg_rsp_stop_i)
  );

  assign reg_req_stop_o = rsp_stop;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  logic       rsp_fire;
  logic [1:0] open_q;  // requests without a transferred response

  assign rsp_fire = reg_rsp_valid_o & ~reg_rsp_stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + 2'(req_fire) - 2'(rsp_fire);
    end
  end

  a_stop_in_reset :
  assert property (!rst_ni |-> reg_req_stop_o);

  a_req_persist :
  assert property (disable iff (!rst_ni)
    reg_req_valid_i && reg_req_stop_o |=> reg_req_valid_i && $stable(
      reg_req_i
  ));

  a_rsp_persist :
  assert property (disable iff (!rst_ni)
    reg_rsp_valid_o && reg_rsp_stop_i |=> reg_rsp_valid_o && $stable(
      reg_rsp_o
  ));

  a_open_bound :
  assert property (disable iff (!rst_ni) open_q <= 2'd2);

  a_rsp_has_req :
  assert property (disable iff (!rst_ni) reg_rsp_valid_o |-> open_q != 2'd0);

  a_lr_hold_max :
  assert property (disable iff (!rst_ni) lr_hold_o <= LrHoldMax);

  a_flush_pulse :
  assert property (disable iff (!rst_ni) flush_start_o |=> !flush_start_o);

  a_flush_busy_after_start :
  assert property (disable iff (!rst_ni) flush_start_o |-> flush_busy);

  a_err_sticky :
  assert property (disable iff (!rst_ni) err_set != '0 |=> (err_status_q & $past(
      err_set
  )) == $past(
      err_set
  ));

  a_err_addr_empty :
  assert property (disable iff (!rst_ni)
    !err_addr_valid_q |-> err_addr_q == '0 && err_addr_cause_q == '0);

  a_err_addr_cause :
  assert property (disable iff (!rst_ni)
    err_addr_valid_q |-> err_addr_cause_q != CauseW'(CauseProto));

  a_irq_follows :
  assert property (disable iff (!rst_ni) err_irq_o == $past(
      err_irq_enable_q && err_status_q != '0
  ));

  a_known :
  assert property (disable iff (!rst_ni) !$isunknown(
      {reg_req_stop_o, reg_rsp_valid_o, wp_enable_o, lr_hold_o, flush_start_o, err_irq_o}
  ));
`endif

endmodule
