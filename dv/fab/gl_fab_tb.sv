// Unit testbench of the fabric port with a home-side link model and scoreboards.
module gl_fab_tb;
  import gl_pkg::*;

`ifdef GL_CFG_SMALL
  localparam gl_cfg_t Cfg = GlCfgSmall;
`else
  localparam gl_cfg_t Cfg = GlCfgLarge;
`endif
  localparam int unsigned MaxCredits = 16;
  localparam int unsigned ReqQueueDepth = 4;
  localparam int unsigned NumLinks = 3;

  // Outbound and inbound link numbers on the home side
  localparam int unsigned LinkReq = 0;
  localparam int unsigned LinkRsp = 1;
  localparam int unsigned LinkDat = 2;
  localparam int unsigned LinkSnp = 0;
  localparam int unsigned LinkRspIn = 1;
  localparam int unsigned LinkDatIn = 2;

  int unsigned InDepth[NumLinks];
  initial begin
    InDepth[LinkSnp]   = Cfg.SnpInDepth;
    InDepth[LinkRspIn] = Cfg.RspInDepth;
    InDepth[LinkDatIn] = Cfg.DatInDepth;
  end

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                        link_up;
  logic                        proto_err;

  logic                        mshr_req_valid;
  gl_req_flit_t                mshr_req;
  logic                        mshr_req_stop;
  logic                        mshr_ack_valid;
  gl_rsp_out_flit_t            mshr_ack;
  logic                        mshr_ack_stop;
  logic                        mshr_comp_valid;
  gl_rsp_in_flit_t             mshr_comp;
  logic                        mshr_comp_stop;
  logic                        mshr_dat_valid;
  gl_dat_in_flit_t             mshr_dat;
  logic                        mshr_dat_stop;
  logic                        mshr_dat_err_valid;
  logic             [TxnW-1:0] mshr_dat_err_txn;
  logic                        mshr_dat_err_beat;

  logic                        coh_req_valid;
  gl_req_flit_t                coh_req;
  logic                        coh_req_stop;
  logic             [     2:0] coh_req_count;
  logic                        coh_rsp_valid;
  gl_rsp_out_flit_t            coh_rsp;
  logic                        coh_rsp_stop;
  logic                        coh_dat_valid;
  gl_dat_out_flit_t            coh_dat;
  logic                        coh_dat_stop;
  logic                        coh_snp_valid;
  gl_snp_flit_t                coh_snp;
  logic                        coh_snp_stop;
  logic                        coh_wb_valid;
  gl_rsp_in_flit_t             coh_wb;
  logic                        coh_wb_stop;

  logic                        link_req;
  logic                        link_ack;
  logic                        req_valid;
  gl_req_flit_t                req_flit;
  logic                        req_credit;
  logic                        snp_valid;
  gl_snp_flit_t                snp_flit;
  logic                        snp_credit;
  logic                        rsp_out_valid;
  gl_rsp_out_flit_t            rsp_out_flit;
  logic                        rsp_out_credit;
  logic                        rsp_in_valid;
  gl_rsp_in_flit_t             rsp_in_flit;
  logic                        rsp_in_credit;
  logic                        dat_out_valid;
  gl_dat_out_flit_t            dat_out_flit;
  logic                        dat_out_credit;
  logic                        dat_in_valid;
  gl_dat_in_flit_t             dat_in_flit;
  logic                        dat_in_credit;

  gl_fab #(
    .Cfg          (Cfg),
    .MaxCredits   (MaxCredits),
    .ReqQueueDepth(ReqQueueDepth)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .link_up_o           (link_up),
    .proto_err_o         (proto_err),
    .mshr_req_valid_i    (mshr_req_valid),
    .mshr_req_i          (mshr_req),
    .mshr_req_stop_o     (mshr_req_stop),
    .mshr_ack_valid_i    (mshr_ack_valid),
    .mshr_ack_i          (mshr_ack),
    .mshr_ack_stop_o     (mshr_ack_stop),
    .mshr_comp_valid_o   (mshr_comp_valid),
    .mshr_comp_o         (mshr_comp),
    .mshr_comp_stop_i    (mshr_comp_stop),
    .mshr_dat_valid_o    (mshr_dat_valid),
    .mshr_dat_o          (mshr_dat),
    .mshr_dat_stop_i     (mshr_dat_stop),
    .mshr_dat_err_valid_o(mshr_dat_err_valid),
    .mshr_dat_err_txn_o  (mshr_dat_err_txn),
    .mshr_dat_err_beat_o (mshr_dat_err_beat),
    .coh_req_valid_i     (coh_req_valid),
    .coh_req_i           (coh_req),
    .coh_req_stop_o      (coh_req_stop),
    .coh_req_count_o     (coh_req_count),
    .coh_rsp_valid_i     (coh_rsp_valid),
    .coh_rsp_i           (coh_rsp),
    .coh_rsp_stop_o      (coh_rsp_stop),
    .coh_dat_valid_i     (coh_dat_valid),
    .coh_dat_i           (coh_dat),
    .coh_dat_stop_o      (coh_dat_stop),
    .coh_snp_valid_o     (coh_snp_valid),
    .coh_snp_o           (coh_snp),
    .coh_snp_stop_i      (coh_snp_stop),
    .coh_wb_valid_o      (coh_wb_valid),
    .coh_wb_o            (coh_wb),
    .coh_wb_stop_i       (coh_wb_stop),
    .link_req_o          (link_req),
    .link_ack_i          (link_ack),
    .req_valid_o         (req_valid),
    .req_flit_o          (req_flit),
    .req_credit_i        (req_credit),
    .snp_valid_i         (snp_valid),
    .snp_flit_i          (snp_flit),
    .snp_credit_o        (snp_credit),
    .rsp_out_valid_o     (rsp_out_valid),
    .rsp_out_flit_o      (rsp_out_flit),
    .rsp_out_credit_i    (rsp_out_credit),
    .rsp_in_valid_i      (rsp_in_valid),
    .rsp_in_flit_i       (rsp_in_flit),
    .rsp_in_credit_o     (rsp_in_credit),
    .dat_out_valid_o     (dat_out_valid),
    .dat_out_flit_o      (dat_out_flit),
    .dat_out_credit_i    (dat_out_credit),
    .dat_in_valid_i      (dat_in_valid),
    .dat_in_flit_i       (dat_in_flit),
    .dat_in_credit_o     (dat_in_credit)
  );

  // TEST KNOBS
  string              test_name;
  int unsigned        seed;
  int unsigned        traffic_cycles;
  int unsigned        src_pct;  // chance an idle inside source offers an item
  int unsigned        read_pct;  // the same for MSHR reads
  int unsigned        pipe_pct;  // the same for state pipe requests
  int unsigned        ack_pct;  // the same for CompAck
  int unsigned        stop_pct;  // chance an inside sink stops
  int unsigned        send_pct;  // chance the home sends on an inbound link
  int unsigned        drain_pct;  // chance a home receive buffer frees an entry
  int unsigned        credit_pct;  // chance the home returns an owed credit
  int unsigned        evict_pct;  // share of Evicts among state pipe requests
  int unsigned        num_lines;  // line addresses used on REQ

  int unsigned        resets_left;
  int unsigned        drops_left;
  int unsigned        proto_kind;  // 1 SNP op, 2 RSP op, 4 SNP overrun
  bit                 any_grant;  // DAT in grants drawn from every code
  bit                 withhold;  // REQ and DAT out get no credits
  bit                 withhold_test;
  bit                 noise_down;  // random flits and credits while the link is down
  bit                 tput_mode;
  bit                 edge_all;  // check the bypass buffers after reset too

  // Receive depth of each outbound link at the home
  int unsigned        home_cap                                                       [NumLinks];

  // RANDOM NUMBERS
  logic        [63:0] rng_state;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32] ^ rng_state[31:0];
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    return low + (rand32() % (high - low + 1));
  endfunction

  function automatic logic [BeatW-1:0] rand_beat();
    logic [BeatW-1:0] value;
    for (int i = 0; i < BeatW / 32; i++) value[i*32+:32] = rand32();
    return value;
  endfunction

  // ERRORS
  int unsigned errors;
  longint unsigned cyc;
  longint unsigned up_at;  // cycle of the last link-up at the home

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // SCOREBOARD QUEUES
  typedef struct {
    gl_req_flit_t    flit;
    longint unsigned present;
    bit              constrained;  // an Evict of its line was waiting when presented
  } read_item_t;

  typedef struct {
    logic [LineW-1:0] line;
    longint unsigned  present;
  } evict_item_t;

  read_item_t       exp_read            [       $];
  gl_req_flit_t     exp_pipe            [       $];
  gl_rsp_out_flit_t exp_snp_rsp         [       $];
  gl_rsp_out_flit_t exp_ack             [       $];
  gl_dat_out_flit_t exp_dat_out         [       $];
  gl_snp_flit_t     exp_snp             [       $];
  gl_rsp_in_flit_t  exp_comp            [       $];
  gl_rsp_in_flit_t  exp_wb              [       $];
  gl_dat_in_flit_t  exp_dat_in          [       $];
  evict_item_t      evicts_waiting      [       $];  // presented, not yet at the home
  longint unsigned  snp_sent_at         [       $];
  longint unsigned  snp_rsp_present_at  [       $];

  longint unsigned  got_out             [NumLinks];
  longint unsigned  got_snp;
  longint unsigned  got_comp;
  longint unsigned  got_wb;
  longint unsigned  got_dat_in;
  longint unsigned  constrained_reads;
  longint unsigned  max_snp_latency;
  longint unsigned  max_snp_rsp_latency;
  longint unsigned  ack_present_at      [       $];
  longint unsigned  max_ack_latency;
  longint unsigned  got_snp_rsp;
  longint unsigned  got_ack;
  longint unsigned  pipe_present_at     [       $];
  longint unsigned  max_pipe_latency;
  longint unsigned  max_read_latency;

  // Latency of an outbound item from its presentation to the home. Items
  // that waited for the link to come up are left out.
  function automatic void note_latency(ref longint unsigned present_at[$],
                                       ref longint unsigned max_latency);
    longint unsigned present;
    if (present_at.size() == 0) return;
    present = present_at.pop_front();
    if (present > up_at + 20 && cyc - present > max_latency) max_latency = cyc - present;
  endfunction

  // INSIDE SOURCES
  logic            [7:0] seq;
  bit                    traffic_on;
  longint unsigned       read_present;

  function automatic logic [LineW-1:0] wide_line();
    logic [63:0] value;
    value = {rand32(), rand32()};
    return value[LineW-1:0];
  endfunction

  function automatic logic [LineW-1:0] pick_line();
    if (chance(80)) return LineW'(rand32() % num_lines);
    return wide_line();
  endfunction

  function automatic bit read_waiting(logic [LineW-1:0] line);
    if (mshr_req_valid && mshr_req.line == line) return 1'b1;
    foreach (exp_read[i]) begin
      if (exp_read[i].flit.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // On the last reset cycle every source offers an item, so it is present in
  // the first cycle after reset. Nothing can have transferred then.
  task automatic drive_sources(bit reset_release);
    gl_req_op_e  read_ops  [3];
    gl_req_op_e  pipe_ops  [2];
    gl_moesi_e   rsp_states[3];
    int unsigned pct;
    read_ops = '{ReqReadShared, ReqReadUnique, ReqUpgrade};
    pipe_ops = '{ReqWriteBack, ReqWriteClean};
    rsp_states = '{MoesiI, MoesiS, MoesiO};
    pct = reset_release ? 100 : src_pct;

    // MSHR reads
    if (mshr_req_valid && !mshr_req_stop && !reset_release) begin
      read_item_t item;
      item.flit        = mshr_req;
      item.present     = read_present;
      item.constrained = 1'b0;
      foreach (evicts_waiting[i]) begin
        if (evicts_waiting[i].line == mshr_req.line && evicts_waiting[i].present <= read_present) begin
          item.constrained = 1'b1;
        end
      end
      exp_read.push_back(item);
      mshr_req_valid <= 1'b0;
    end
    if ((!mshr_req_valid || !mshr_req_stop || reset_release) && traffic_on && chance(
            reset_release ? 100 : read_pct
        )) begin
      gl_req_flit_t flit;
      flit.op        = read_ops[rand32()%3];
      flit.txn       = TxnW'(seq);
      flit.line      = pick_line();
      flit.crit_beat = rand32() [0];
      seq++;
      mshr_req_valid <= 1'b1;
      mshr_req       <= flit;
      read_present = cyc;
    end

    // State pipe requests
    if (coh_req_valid && !coh_req_stop && !reset_release) begin
      exp_pipe.push_back(coh_req);
      coh_req_valid <= 1'b0;
    end
    if ((!coh_req_valid || !coh_req_stop || reset_release) && traffic_on && chance(
            reset_release ? 100 : pipe_pct
        )) begin
      gl_req_flit_t flit;
      flit.op   = chance(evict_pct) ? ReqEvict : pipe_ops[rand32()%2];
      flit.line = pick_line();
      // The state pipe cannot evict a line again while a read of it waits,
      // so no Evict is made for a line with a read still on its way.
      if (flit.op == ReqEvict && read_waiting(flit.line)) flit.op = pipe_ops[rand32()%2];
      flit.txn       = (flit.op == ReqEvict) ? '0 : TxnW'(seq);
      flit.crit_beat = 1'b0;
      seq++;
      coh_req_valid <= 1'b1;
      coh_req       <= flit;
      if (flit.op == ReqEvict) evicts_waiting.push_back('{line: flit.line, present: cyc});
      pipe_present_at.push_back(cyc);
    end

    // SnpResp
    if (coh_rsp_valid && !coh_rsp_stop && !reset_release) begin
      exp_snp_rsp.push_back(coh_rsp);
      coh_rsp_valid <= 1'b0;
    end
    if ((!coh_rsp_valid || !coh_rsp_stop || reset_release) && traffic_on && chance(pct)) begin
      gl_rsp_out_flit_t flit;
      flit.op    = RspSnpResp;
      flit.id    = SnpIdW'(seq);
      flit.state = rsp_states[rand32()%3];
      flit.data  = rand32()[0];
      seq++;
      coh_rsp_valid <= 1'b1;
      coh_rsp       <= flit;
      snp_rsp_present_at.push_back(cyc);
    end

    // CompAck
    if (mshr_ack_valid && !mshr_ack_stop && !reset_release) begin
      exp_ack.push_back(mshr_ack);
      mshr_ack_valid <= 1'b0;
    end
    if ((!mshr_ack_valid || !mshr_ack_stop || reset_release) && traffic_on && chance(
            reset_release ? 100 : ack_pct
        )) begin
      gl_rsp_out_flit_t flit;
      flit.op = RspCompAck;
      ack_present_at.push_back(cyc);
      flit.id    = SnpIdW'(seq);
      flit.state = MoesiI;
      flit.data  = 1'b0;
      seq++;
      mshr_ack_valid <= 1'b1;
      mshr_ack       <= flit;
    end

    // DAT out
    if (coh_dat_valid && !coh_dat_stop && !reset_release) begin
      exp_dat_out.push_back(coh_dat);
      coh_dat_valid <= 1'b0;
    end
    if ((!coh_dat_valid || !coh_dat_stop || reset_release) && traffic_on && chance(pct)) begin
      gl_dat_out_flit_t flit;
      flit.op   = rand32() [0] ? DatSnpData : DatWbData;
      flit.id   = SnpIdW'(seq);
      flit.beat = rand32() [0];
      flit.data = rand_beat();
      seq++;
      coh_dat_valid <= 1'b1;
      coh_dat       <= flit;
    end
  endtask

  task automatic clear_sources();
    mshr_req_valid <= 1'b0;
    coh_req_valid  <= 1'b0;
    coh_rsp_valid  <= 1'b0;
    mshr_ack_valid <= 1'b0;
    coh_dat_valid  <= 1'b0;
  endtask

  // INSIDE SINKS
  logic            prev_snp_hold;
  gl_snp_flit_t    prev_snp;
  logic            prev_comp_hold;
  gl_rsp_in_flit_t prev_comp;
  logic            prev_wb_hold;
  gl_rsp_in_flit_t prev_wb;
  logic            prev_dat_hold;
  gl_dat_in_flit_t prev_dat;

  // DAT IN ERROR REPORT
  // A beat that the home sent with a credit while the link was up, and that carries the
  // error flag, is reported in the next cycle with its txn and beat, and nothing else is.
  bit              dat_sent_expected;  // the home sent a DAT in beat with a credit
  bit              report_expect;
  gl_dat_in_flit_t report_flit;
  longint unsigned dat_err_reports;

  task automatic check_dat_err();
    if (in_reset) report_expect = 1'b0;
    if (mshr_dat_err_valid != report_expect) begin
      fail($sformatf("DAT in error report %0b, expected %0b", mshr_dat_err_valid, report_expect));
    end else if (report_expect && (mshr_dat_err_txn != report_flit.txn ||
                                   mshr_dat_err_beat != report_flit.beat)) begin
      fail("DAT in error report names the wrong txn or beat");
    end
    if (report_expect) dat_err_reports++;
    report_expect = !in_reset && link_up && dat_in_valid && dat_sent_expected && dat_in_flit.error;
    report_flit   = dat_in_flit;
  endtask

  task automatic check_sinks();
    // Persistence while the link stays up
    if (link_up) begin
      if (prev_snp_hold && !(coh_snp_valid && coh_snp == prev_snp))
        fail("SNP output changed while stopped");
      if (prev_comp_hold && !(mshr_comp_valid && mshr_comp == prev_comp))
        fail("Comp output changed while stopped");
      if (prev_wb_hold && !(coh_wb_valid && coh_wb == prev_wb))
        fail("WbGo output changed while stopped");
      if (prev_dat_hold && !(mshr_dat_valid && mshr_dat == prev_dat))
        fail("CompData output changed while stopped");
    end
    prev_snp_hold  = coh_snp_valid && coh_snp_stop && link_up;
    prev_snp       = coh_snp;
    prev_comp_hold = mshr_comp_valid && mshr_comp_stop && link_up;
    prev_comp      = mshr_comp;
    prev_wb_hold   = coh_wb_valid && coh_wb_stop && link_up;
    prev_wb        = coh_wb;
    prev_dat_hold  = mshr_dat_valid && mshr_dat_stop && link_up;
    prev_dat       = mshr_dat;

    if (coh_snp_valid && !coh_snp_stop) begin
      got_snp++;
      if (exp_snp.size() == 0) fail("SNP delivered with none expected");
      else begin
        if (coh_snp != exp_snp[0])
          fail($sformatf("SNP mismatch: got %h expected %h", coh_snp, exp_snp[0]));
        void'(exp_snp.pop_front());
        if (snp_sent_at.size() != 0) begin
          longint unsigned latency = cyc - snp_sent_at.pop_front();
          if (latency > max_snp_latency) max_snp_latency = latency;
        end
      end
    end
    if (mshr_comp_valid && !mshr_comp_stop) begin
      got_comp++;
      if (exp_comp.size() == 0) fail("Comp delivered with none expected");
      else begin
        if (mshr_comp != exp_comp[0])
          fail($sformatf("Comp mismatch: got %h expected %h", mshr_comp, exp_comp[0]));
        void'(exp_comp.pop_front());
      end
    end
    if (coh_wb_valid && !coh_wb_stop) begin
      got_wb++;
      if (exp_wb.size() == 0) fail("WbGo/WbStale delivered with none expected");
      else begin
        if (coh_wb != exp_wb[0])
          fail($sformatf("WbGo mismatch: got %h expected %h", coh_wb, exp_wb[0]));
        void'(exp_wb.pop_front());
      end
    end
    if (mshr_dat_valid && !mshr_dat_stop) begin
      got_dat_in++;
      if (exp_dat_in.size() == 0) fail("CompData delivered with none expected");
      else begin
        if (mshr_dat != exp_dat_in[0]) fail("CompData mismatch");
        void'(exp_dat_in.pop_front());
      end
    end

    // Flits still in the cache's buffers are lost when its link goes down.
    if (!link_up) begin
      exp_snp.delete();
      exp_comp.delete();
      exp_wb.delete();
      exp_dat_in.delete();
      snp_sent_at.delete();
    end
  endtask

  task automatic drive_stops();
    int unsigned pct;
    pct = stop_pct;
    coh_snp_stop   <= chance(pct);
    mshr_comp_stop <= chance(pct);
    coh_wb_stop    <= chance(pct);
    mshr_dat_stop  <= tput_mode ? 1'b0 : chance(pct);
  endtask

  // HOME LINK MODEL
  typedef enum int {
    HomeDown,
    HomeUp,
    HomeTeardown
  } home_state_e;

  home_state_e home_state;
  int unsigned ack_delay;
  int unsigned teardown_left;
  bit need_req_low;  // the home ended the link and waits for the request to drop
  longint unsigned ended_at;
  bit up_checked;

  // Home receive side of REQ, RSP out and DAT out
  int unsigned held[NumLinks];  // credits the cache holds
  int unsigned occupancy[NumLinks];
  int unsigned owed[NumLinks];

  // Home send side of SNP, RSP in and DAT in
  int unsigned cache_credits[NumLinks];
  logic credit_reg[NumLinks];  // one-cycle credit wire register

  longint unsigned tput_beats;
  longint unsigned tput_start;
  bit proto_injected;
  longint unsigned proto_at;
  bit overrun_phase;
  int unsigned overrun_wait;

  task automatic home_clear();
    for (int l = 0; l < NumLinks; l++) begin
      held[l]          = 0;
      occupancy[l]     = 0;
      owed[l]          = 0;
      cache_credits[l] = 0;
      credit_reg[l]    = 1'b0;
    end
    req_credit     <= 1'b0;
    rsp_out_credit <= 1'b0;
    dat_out_credit <= 1'b0;
    snp_valid      <= 1'b0;
    rsp_in_valid   <= 1'b0;
    dat_in_valid   <= 1'b0;
  endtask

  // A flit from the cache arriving at the home
  task automatic home_receive(int unsigned link, bit counted);
    if (counted) begin
      if (held[link] == 0) fail($sformatf("flit on outbound link %0d without a credit", link));
      else held[link]--;
      occupancy[link]++;
    end
    got_out[link]++;
    unique case (link)
      LinkReq: begin
        gl_req_flit_t flit = req_flit;
        if (flit.op inside {ReqReadShared, ReqReadUnique, ReqUpgrade}) begin
          if (exp_read.size() == 0 || exp_read[0].flit != flit) begin
            fail($sformatf("REQ read %h not the next read", flit));
          end else begin
            read_item_t item = exp_read.pop_front();
            if (item.present > up_at + 20 && cyc - item.present > max_read_latency) begin
              max_read_latency = cyc - item.present;
            end
            foreach (evicts_waiting[i]) begin
              if (evicts_waiting[i].line == flit.line && evicts_waiting[i].present <= item.present) begin
                fail($sformatf("read of line %h passed an Evict of its line", flit.line));
              end
            end
            if (item.constrained) constrained_reads++;
          end
        end else begin
          if (exp_pipe.size() == 0 || exp_pipe[0] != flit) begin
            fail($sformatf("REQ %h not the next state pipe request", flit));
          end else begin
            void'(exp_pipe.pop_front());
            note_latency(pipe_present_at, max_pipe_latency);
            if (flit.op == ReqEvict) begin
              if (evicts_waiting.size() == 0 || evicts_waiting[0].line != flit.line)
                fail("Evict list out of step");
              else void'(evicts_waiting.pop_front());
            end
          end
        end
      end
      LinkRsp: begin
        gl_rsp_out_flit_t flit = rsp_out_flit;
        if (flit.op == RspSnpResp) got_snp_rsp++;
        else got_ack++;
        if (flit.op == RspSnpResp) begin
          if (exp_snp_rsp.size() == 0 || exp_snp_rsp[0] != flit)
            fail($sformatf("SnpResp %h out of order", flit));
          else begin
            void'(exp_snp_rsp.pop_front());
            note_latency(snp_rsp_present_at, max_snp_rsp_latency);
          end
        end else begin
          if (exp_ack.size() == 0 || exp_ack[0] != flit)
            fail($sformatf("CompAck %h out of order", flit));
          else begin
            void'(exp_ack.pop_front());
            note_latency(ack_present_at, max_ack_latency);
          end
        end
      end
      default: begin
        if (exp_dat_out.size() == 0 || exp_dat_out[0] != dat_out_flit)
          fail("DAT out flit out of order");
        else void'(exp_dat_out.pop_front());
      end
    endcase
  endtask

  // A bad flit carries an opcode not valid on its link. A spare flit is
  // sent without a credit. Neither may reach the inside.
  task automatic home_send(int unsigned link, bit bad, bit spare);
    bit expected;
    expected = !bad && !spare;
    unique case (link)
      LinkSnp: begin
        gl_snp_flit_t flit;
        gl_snp_op_e   ops  [3];
        ops         = '{SnpShared, SnpUnique, SnpInvalid};
        flit.op     = bad ? gl_snp_op_e'(2'd3) : ops[rand32()%3];
        flit.snp_id = SnpIdW'(seq);
        flit.line   = wide_line();
        seq++;
        snp_valid <= 1'b1;
        snp_flit  <= flit;
        if (expected) begin
          exp_snp.push_back(flit);
          snp_sent_at.push_back(cyc);
        end
      end
      LinkRspIn: begin
        gl_rsp_in_flit_t flit;
        gl_rsp_in_op_e   ops  [3];
        ops = '{RspComp, RspWbGo, RspWbStale};
        flit.op = bad ? gl_rsp_in_op_e'(2'd3) : ops[rand32()%3];
        flit.txn = TxnW'(seq);
        seq++;
        rsp_in_valid <= 1'b1;
        rsp_in_flit  <= flit;
        if (expected) begin
          if (flit.op == RspComp) exp_comp.push_back(flit);
          else exp_wb.push_back(flit);
        end
      end
      default: begin
        gl_dat_in_flit_t flit;
        gl_moesi_e grants[3];
        grants = '{MoesiS, MoesiE, MoesiM};
        flit.txn = TxnW'(seq);
        flit.error = chance(10);
        flit.grant = any_grant ? gl_moesi_e'(rand32() % 8) : grants[rand32()%3];
        flit.beat = rand32() [0];
        flit.data = rand_beat();
        seq++;
        dat_in_valid <= 1'b1;
        dat_in_flit  <= flit;
        dat_sent_expected = expected;
        if (expected) exp_dat_in.push_back(flit);
      end
    endcase
  endtask

  task automatic home_step();
    logic cache_valid [NumLinks];
    logic cache_credit[NumLinks];
    cache_valid[LinkReq] = req_valid;
    cache_valid[LinkRsp] = rsp_out_valid;
    cache_valid[LinkDat] = dat_out_valid;
    cache_credit[LinkSnp] = snp_credit;
    cache_credit[LinkRspIn] = rsp_in_credit;
    cache_credit[LinkDatIn] = dat_in_credit;

    req_credit     <= 1'b0;
    rsp_out_credit <= 1'b0;
    dat_out_credit <= 1'b0;
    snp_valid      <= 1'b0;
    rsp_in_valid   <= 1'b0;
    dat_in_valid   <= 1'b0;

    // Nothing may pass outside an acknowledged link, apart from what was on
    // the wires in the cycles after the home ended it.
    if (home_state != HomeUp) begin
      bit grace;
      grace = (home_state == HomeDown) && (cyc - ended_at <= 3);
      for (int l = 0; l < NumLinks; l++) begin
        if (cache_valid[l]) begin
          if (grace) home_receive(l, 1'b0);
          else fail($sformatf("cache sent on link %0d with the link down", l));
        end
        if (cache_credit[l] && !grace)
          fail($sformatf("cache returned a credit on link %0d with the link down", l));
      end

      // Flits and credits that arrive while the link is down must be dropped
      // without an error, so noise goes on the wires then.
      if (noise_down && !grace && chance(10)) begin
        logic [63:0] bits;
        bits = {rand32(), rand32()};
        snp_valid      <= bits[0];
        snp_flit       <= bits[63:6];
        rsp_in_valid   <= bits[1];
        rsp_in_flit    <= bits[62:56];
        dat_in_valid   <= bits[2];
        dat_in_flit    <= {bits[9:0], rand_beat()};
        req_credit     <= bits[3];
        rsp_out_credit <= bits[4];
        dat_out_credit <= bits[5];
      end
    end

    unique case (home_state)
      HomeDown: begin
        if (!link_req) need_req_low = 1'b0;
        if (link_req && !need_req_low) begin
          if (ack_delay == 0) begin
            link_ack <= 1'b1;
            home_state = HomeUp;
            home_clear();
            for (int l = 0; l < NumLinks; l++) owed[l] = home_cap[l];
            // The home may return its first credit with the acknowledge.
            if (chance(50) && !withhold) begin
              req_credit     <= 1'b1;
              rsp_out_credit <= 1'b1;
              dat_out_credit <= 1'b1;
              for (int l = 0; l < NumLinks; l++) begin
                owed[l]--;
                held[l]++;
              end
            end
            up_at      = cyc;
            up_checked = 1'b0;
          end else begin
            ack_delay--;
          end
        end
      end
      HomeTeardown: begin
        if (link_req) fail("cache raised its request while the old acknowledge was still high");
        if (teardown_left == 0) begin
          link_ack <= 1'b0;
          home_state = HomeDown;
          ack_delay  = range(0, 20);
        end else begin
          teardown_left--;
        end
      end
      default: begin
        if (!link_req) begin
          // The cache was reset. Tear down slowly with the acknowledge high.
          home_state    = HomeTeardown;
          teardown_left = range(100, 400);
          home_clear();
        end else if (drops_left != 0 && traffic_on && chance(1) && cyc - up_at > 300) begin
          // Flits on the wires in the last cycle still arrive.
          for (int l = 0; l < NumLinks; l++) begin
            if (cache_valid[l]) home_receive(l, 1'b1);
          end
          drops_left--;
          $display("cycle %0d: home ends the link", cyc);
          link_ack <= 1'b0;
          home_state   = HomeDown;
          need_req_low = 1'b1;
          ended_at     = cyc;
          ack_delay    = range(0, 20);
          home_clear();
        end else begin
          home_up_step(cache_valid, cache_credit);
        end
      end
    endcase
  endtask

  task automatic home_up_step(logic cache_valid[NumLinks], logic cache_credit[NumLinks]);
    logic out_credit [NumLinks];
    bit   allow_send;

    // Credits the home has given are in the cache's counter, on the credit
    // wire or its input register, or spent on a flit now on the wire. This
    // looks into the cache, so a credit lost at any link-up is seen. The input
    // register counts only while the link is up, since it drops what it holds
    // otherwise.
    begin
      int unsigned cache_side [NumLinks];
      logic        wire_credit[NumLinks];
      wire_credit[LinkReq] = req_credit;
      wire_credit[LinkRsp] = rsp_out_credit;
      wire_credit[LinkDat] = dat_out_credit;
      cache_side[LinkReq]  = 32'(u_dut.u_req_tx.credit_q) + 32'(link_up && u_dut.req_credit_q);
      cache_side[LinkRsp]  = 32'(u_dut.u_rsp_tx.credit_q) + 32'(link_up && u_dut.rsp_out_credit_q);
      cache_side[LinkDat]  = 32'(u_dut.u_dat_tx.credit_q) + 32'(link_up && u_dut.dat_out_credit_q);
      for (int l = 0; l < NumLinks; l++) begin
        if (held[l] != cache_side[l] + 32'(wire_credit[l]) + 32'(cache_valid[l])) begin
          fail($sformatf(
               "outbound link %0d: home gave %0d credits, cache accounts for %0d",
               l,
               held[l],
               cache_side[l] + 32'(wire_credit[l]) + 32'(cache_valid[l])
               ));
        end
      end
    end

    // Outbound links into the home
    for (int l = 0; l < NumLinks; l++) begin
      if (cache_valid[l]) home_receive(l, 1'b1);
      if (occupancy[l] != 0 && chance(drain_pct)) begin
        occupancy[l]--;
        owed[l]++;
      end
      out_credit[l] = 1'b0;
      if (owed[l] != 0 && !(withhold && l != LinkRsp) && chance(credit_pct)) begin
        owed[l]--;
        held[l]++;
        out_credit[l] = 1'b1;
      end
    end
    req_credit     <= out_credit[LinkReq];
    rsp_out_credit <= out_credit[LinkRsp];
    dat_out_credit <= out_credit[LinkDat];

    // Inbound links from the home
    allow_send = (cyc - up_at > 12);
    for (int l = 0; l < NumLinks; l++) begin
      cache_credits[l] += credit_reg[l];
      credit_reg[l] = cache_credit[l];
      if (cache_credits[l] > InDepth[l])
        fail($sformatf("cache returned more than its depth on link %0d", l));
    end
    if (allow_send && !up_checked) begin
      up_checked = 1'b1;
      for (int l = 0; l < NumLinks; l++) begin
        if (cache_credits[l] != InDepth[l]) begin
          fail($sformatf(
               "link %0d returned %0d credits after link-up, expected %0d",
               l,
               cache_credits[l],
               InDepth[l]
               ));
        end
      end
    end
    if (!allow_send) return;

    if (tput_mode) begin
      if (cache_credits[LinkDatIn] != 0 && traffic_on) begin
        cache_credits[LinkDatIn]--;
        home_send(LinkDatIn, 1'b0, 1'b0);
      end
      return;
    end

    // Protocol error injection
    if (proto_kind != 0 && !proto_injected && cyc > 2000) begin
      if (proto_kind == 4) begin
        // Send the whole SNP pool with the state pipe stopped, then one more.
        if (!overrun_phase) begin
          overrun_phase = 1'b1;
          overrun_wait  = 0;
        end
        if (cache_credits[LinkSnp] != 0) begin
          cache_credits[LinkSnp]--;
          home_send(LinkSnp, 1'b0, 1'b0);
          overrun_wait = 0;
        end else if (overrun_wait++ > 20) begin
          home_send(LinkSnp, 1'b0, 1'b1);
          proto_injected = 1'b1;
          proto_at       = cyc;
          overrun_phase  = 1'b0;
        end
        return;
      end
      if (cache_credits[proto_kind-1] != 0) begin
        cache_credits[proto_kind-1]--;
        home_send(proto_kind - 1, 1'b1, 1'b0);
        proto_injected = 1'b1;
        proto_at       = cyc;
        return;
      end
    end

    if (!traffic_on) return;
    for (int l = 0; l < NumLinks; l++) begin
      if (cache_credits[l] != 0 && chance(send_pct)) begin
        cache_credits[l]--;
        home_send(l, 1'b0, 1'b0);
      end
    end
  endtask

  // RESET DRIVER
  // Reset is asserted between clock edges and released just after one.
  event            reset_assert;
  event            reset_release;
  int unsigned     reset_cycles_left;
  bit              reset_pending;
  longint unsigned last_reset_at;
  logic            in_reset;
  logic            was_reset;

  initial begin
    #1 rst_n = 1'b0;
    forever begin
      @(reset_release);
      #2 rst_n = 1'b1;
      @(reset_assert);
      #3 rst_n = 1'b0;
      #1 if (link_req) fail("link request high right after reset");
    end
  end

  // RESET AND LINK EDGES
  // Every source offers on the last reset cycle, so each must be taken in the
  // first cycle after reset. The receive buffers must go quiet in the cycle
  // the link drops, before they are emptied.
  int unsigned first_cycles;
  int unsigned loaded_drops;
  int unsigned proto_pulses;
  logic        link_up_seen;

  task automatic check_edges();
    if (was_reset && !in_reset) begin
      first_cycles++;
      if (!(coh_req_valid && mshr_req_valid && coh_rsp_valid && mshr_ack_valid && coh_dat_valid))
        fail("a source was idle in the first cycle after reset");
      if (coh_req_stop) fail("state pipe request not taken in the first cycle after reset");
      if (coh_dat_stop) fail("DAT out not taken in the first cycle after reset");
      if (edge_all) begin
        if (mshr_req_stop) fail("MSHR read not taken in the first cycle after reset");
        if (coh_rsp_stop) fail("SnpResp not taken in the first cycle after reset");
        if (mshr_ack_stop) fail("CompAck not taken in the first cycle after reset");
      end
    end

    if (!link_up) begin
      if (u_dut.u_snp_rx.valid_o) fail("SNP buffer offers a flit with the link down");
      if (u_dut.u_dat_rx.valid_o) fail("DAT in buffer offers a flit with the link down");
      if (u_dut.u_rsp_in.comp_queue_valid) fail("Comp queue offers a flit with the link down");
      if (u_dut.u_rsp_in.wb_queue_valid) fail("WbGo queue offers a flit with the link down");
      if (link_up_seen && rst_n && (u_dut.u_snp_rx.count_q != 0 || u_dut.u_dat_rx.count_q != 0
          || u_dut.u_rsp_in.comp_count != 0 || u_dut.u_rsp_in.wb_count != 0)) begin
        loaded_drops++;
      end
    end
    link_up_seen = link_up;
  endtask

  // MAIN LOOP
  longint unsigned last_progress;
  longint unsigned progress_count;
  longint unsigned prev_progress_count;

  always @(posedge clk) begin
    cyc++;
    was_reset = in_reset;
    in_reset  = !rst_n;
    if (cyc == 1) begin
      link_ack       <= 1'b1;
      coh_snp_stop   <= 1'b0;
      mshr_comp_stop <= 1'b0;
      coh_wb_stop    <= 1'b0;
      mshr_dat_stop  <= 1'b0;
      home_clear();
      clear_sources();
    end

    // Scoreboard checks on the cycle that just ended
    check_edges();
    check_sinks();
    check_dat_err();
    dat_sent_expected = 1'b0;
    home_step();

    if (in_reset) begin
      if (link_req) fail("link request high during reset");
      if (snp_credit || rsp_in_credit || dat_in_credit) fail("credit returned during reset");
      if (req_valid || rsp_out_valid || dat_out_valid) fail("flit sent during reset");
      clear_sources();
      exp_read.delete();
      exp_pipe.delete();
      exp_snp_rsp.delete();
      exp_ack.delete();
      exp_dat_out.delete();
      evicts_waiting.delete();
      snp_rsp_present_at.delete();
      ack_present_at.delete();
      pipe_present_at.delete();
      if (reset_cycles_left != 0) reset_cycles_left--;
      if (reset_pending && reset_cycles_left == 0) begin
        reset_pending = 1'b0;
        ->reset_release;
        drive_sources(1'b1);
      end
    end else begin
      drive_sources(1'b0);
    end
    drive_stops();

    // Reset of the cache alone, in mid-traffic
    // Resets land anywhere, also during a handshake or a teardown.
    if (resets_left != 0 && traffic_on && rst_n && chance(1) && cyc - last_reset_at > 300) begin
      resets_left--;
      last_reset_at     = cyc;
      reset_pending     = 1'b1;
      reset_cycles_left = range(1, 6);
      ->reset_assert;
      $display("cycle %0d: cache reset for %0d cycles", cyc, reset_cycles_left);
    end

    if (proto_kind == 4 && overrun_phase) coh_snp_stop <= 1'b1;
    if (proto_err) proto_pulses++;
    if (!proto_injected && proto_err && rst_n) fail("protocol error raised with no fault injected");
    if (proto_injected && proto_pulses == 0 && cyc - proto_at == 16)
      fail("protocol error not raised within 16 cycles");

    // The state pipe reserves REQ queue slots by the count, so the queue
    // must stop exactly when the count reaches its depth.
    if (!in_reset && coh_req_stop != (coh_req_count == 3'(ReqQueueDepth))) begin
      fail($sformatf("REQ queue stop %0b with count %0d", coh_req_stop, coh_req_count));
    end

    progress_count = got_out[0] + got_out[1] + got_out[2] + got_snp + got_comp + got_wb + got_dat_in;
    if (progress_count != prev_progress_count || home_state != HomeUp) last_progress = cyc;
    prev_progress_count = progress_count;
    if (cyc - last_progress > 3000) begin
      fail("no transfer for 3000 cycles");
      last_progress = cyc;
    end
  end

  // TEST SEQUENCE
  function automatic int unsigned pending_items();
    return exp_read.size() + exp_pipe.size() + exp_snp_rsp.size() + exp_ack.size() + exp_dat_out.size()
           + exp_snp.size() + exp_comp.size() + exp_wb.size() + exp_dat_in.size();
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'h2545_f491_4f6c_dd1d);
    void'(rand32());

    traffic_cycles = 20000;
    src_pct        = 40;
    stop_pct       = 30;
    send_pct       = 40;
    drain_pct      = 50;
    credit_pct     = 60;
    evict_pct      = 50;
    num_lines      = 8;
    for (int l = 0; l < NumLinks; l++) home_cap[l] = range(2, MaxCredits);
    resets_left = 0;
    drops_left  = 0;
    proto_kind  = 0;
    any_grant   = 1'b0;
    withhold    = 1'b0;
    tput_mode   = 1'b0;
    edge_all    = 1'b0;

    read_pct = src_pct;
    pipe_pct = src_pct;
    ack_pct  = src_pct;
    unique case (test_name)
      "random": begin
      end
      "busy": begin
        src_pct   = 90;
        read_pct  = 90;
        pipe_pct  = 90;
        ack_pct   = 90;
        send_pct  = 90;
        stop_pct  = 60;
        drain_pct = 30;
      end
      "evict_order": begin
        evict_pct = 80;
        num_lines = 4;
        src_pct = 70;
        read_pct = 10;
        pipe_pct = 70;
        ack_pct = 70;
        home_cap[LinkReq] = 4;
        credit_pct = 30;
        drain_pct = 50;
      end
      "reset": begin
        resets_left = 12;
        noise_down = 1'b1;
        traffic_cycles = 30000;
      end
      "reset_edge": begin
        resets_left = 12;
        edge_all = 1'b1;
        traffic_cycles = 30000;
      end
      "drop": begin
        drops_left = 4;
        noise_down = 1'b1;
        traffic_cycles = 30000;
      end
      "proto_snp_op": proto_kind = 1;
      "proto_rsp_op": proto_kind = 2;
      "dat_any_grant": any_grant = 1'b1;
      "proto_snp_overrun": proto_kind = 4;
      "snoop_path": begin
        withhold = 1'b1;
        stop_pct = 0;
        credit_pct = 100;
        drain_pct = 100;
        send_pct = 25;
        src_pct = 25;
        read_pct = 25;
        pipe_pct = 25;
        ack_pct = 25;
        home_cap[LinkRsp] = 4;
      end
      "rsp_fair": begin
        src_pct = 100;
        read_pct = 20;
        pipe_pct = 100;
        ack_pct = 100;
        home_cap[LinkRsp] = 3;
      end
      "latency": begin
        read_pct   = 5;
        pipe_pct   = 0;
        ack_pct    = 0;
        src_pct    = 5;
        credit_pct = 100;
        drain_pct  = 100;
        for (int l = 0; l < NumLinks; l++) home_cap[l] = MaxCredits;
      end
      "read_flood": begin
        read_pct   = 100;
        src_pct    = 5;
        pipe_pct   = 5;
        ack_pct    = 5;
        credit_pct = 100;
        drain_pct  = 100;
        stop_pct   = 0;
        home_cap[LinkReq] = 8;
      end
      "dat_tput": begin
        tput_mode = 1'b1;
        traffic_cycles = 4000;
        src_pct = 0;
        read_pct = 0;
        pipe_pct = 0;
        ack_pct = 0;
        stop_pct = 0;
      end
      default: begin
        $display("unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    $display("test %s seed %0d caps REQ %0d RSP %0d DAT %0d", test_name, seed, home_cap[LinkReq],
             home_cap[LinkRsp], home_cap[LinkDat]);

    // The home starts with its acknowledge high, as if an old link were
    // still being torn down.
    home_state    = HomeTeardown;
    teardown_left = 50;
    ended_at      = 0;
    need_req_low  = 1'b0;
    traffic_on    = 1'b0;
    #1;

    traffic_on        = 1'b1;
    reset_pending     = 1'b1;
    reset_cycles_left = 5;
    // A wait on rst_n here stops Verilator 5.052 from seeing its falling
    // edge in the DUT, so poll on the clock instead.
    do @(posedge clk); while (!rst_n);

    if (tput_mode) begin
      do @(posedge clk); while (!link_up);
      repeat (300) @(posedge clk);
      tput_start = cyc;
      tput_beats = got_dat_in;
      repeat (traffic_cycles) @(posedge clk);
      begin
        real rate;
        rate = real'(got_dat_in - tput_beats) / real'(cyc - tput_start);
        $display("DAT in throughput: %0.3f beats/cycle over %0d cycles (target 0.75)", rate,
                 cyc - tput_start);
        if (rate < 0.75) fail("DAT in throughput below 0.75 beats/cycle");
      end
    end else begin
      repeat (traffic_cycles) @(posedge clk);
    end

    // Drain
    withhold_test = withhold;
    traffic_on = 1'b0;
    withhold = 1'b0;
    stop_pct = 0;
    credit_pct = 100;
    drain_pct = 100;
    repeat (4) @(posedge clk);
    for (int i = 0; i < 5000 && (pending_items() != 0 || home_state != HomeUp); i++) @(posedge clk);
    repeat (20) @(posedge clk);
    if (pending_items() != 0) begin
      fail($sformatf(
           "not drained: read %0d pipe %0d snpresp %0d ack %0d datout %0d snp %0d comp %0d wb %0d datin %0d",
           exp_read.size(),
           exp_pipe.size(),
           exp_snp_rsp.size(),
           exp_ack.size(),
           exp_dat_out.size(),
           exp_snp.size(),
           exp_comp.size(),
           exp_wb.size(),
           exp_dat_in.size()
           ));
    end
    if (evicts_waiting.size() != 0) fail("Evicts never reached the home");

    // Every credit is back where it started once the links are idle.
    for (int l = 0; l < NumLinks; l++) begin
      if (cache_credits[l] + 32'(credit_reg[l]) != InDepth[l]) begin
        fail($sformatf(
             "home holds %0d credits of inbound link %0d after the drain, expected %0d",
             cache_credits[l],
             l,
             InDepth[l]
             ));
      end
      if (occupancy[l] != 0 || owed[l] != 0)
        fail($sformatf("home buffer of outbound link %0d not empty", l));
    end
    if (int'(u_dut.u_req_tx.credit_q) != int'(held[LinkReq])) fail("REQ credits lost or made up");
    if (int'(u_dut.u_rsp_tx.credit_q) != int'(held[LinkRsp]))
      fail("RSP out credits lost or made up");
    if (int'(u_dut.u_dat_tx.credit_q) != int'(held[LinkDat]))
      fail("DAT out credits lost or made up");
    // One flit is dropped per injected fault, so the error pulses once.
    if (proto_kind != 0) begin
      if (!proto_injected) fail("protocol fault was never injected");
      else if (proto_pulses != 1)
        fail($sformatf("protocol error high for %0d cycles, expected 1", proto_pulses));
    end
    $display("first cycles after reset checked: %0d, link drops with flits held: %0d",
             first_cycles, loaded_drops);
    if (first_cycles == 0) fail("no first cycle after reset was checked");
    if (test_name == "drop" && loaded_drops == 0) fail("no link drop met a held flit");

    $display("transfers: REQ %0d RSP out %0d DAT out %0d SNP %0d Comp %0d WbGo %0d DAT in %0d",
             got_out[LinkReq], got_out[LinkRsp], got_out[LinkDat], got_snp, got_comp, got_wb,
             got_dat_in);
    $display("reads held behind an Evict of their line: %0d", constrained_reads);
    $display("DAT in beats reported with the error flag: %0d", dat_err_reports);
    if (got_dat_in >= 50 && dat_err_reports == 0)
      fail("no DAT in beat with the error flag was reported");
    $display("max latency SNP in %0d, SnpResp out %0d, CompAck out %0d, state pipe REQ %0d cycles",
             max_snp_latency, max_snp_rsp_latency, max_ack_latency, max_pipe_latency);

    // Each test must have moved traffic on the links it covers.
    if (!tput_mode) begin
      if (got_out[LinkRsp] < 50 || got_snp < 50) fail("too little snoop traffic");
      if (!withhold_test && (got_out[LinkReq] < 50 || got_out[LinkDat] < 50 || got_comp < 20 || got_wb < 20 || got_dat_in < 50)) begin
        fail("too little traffic");
      end
    end
    if (test_name == "evict_order" && constrained_reads < 20)
      fail("too few reads met a waiting Evict");

    // With credits to spare the port adds only its flit register, which the
    // streaming-miss loop counts: a read presented in cycle t is on the wire
    // in cycle t + 1 and counted by the home at the edge after it.
    if (test_name == "latency") begin
      $display("REQ read latency %0d, SnpResp latency %0d (presentation to the home)",
               max_read_latency, max_snp_rsp_latency);
      if (max_read_latency > 2) fail("REQ adds more than its flit register");
      if (max_snp_rsp_latency > 2) fail("RSP out adds more than its flit register");
    end

    // SnpResp and CompAck share RSP out evenly when both are always waiting.
    if (test_name == "rsp_fair") begin
      $display("RSP out share: SnpResp %0d CompAck %0d", got_snp_rsp, got_ack);
      if (got_snp_rsp * 4 < got_ack * 3 || got_ack * 4 < got_snp_rsp * 3)
        fail("RSP out arbitration is not fair");
    end

    // A lone WriteBack among back-to-back reads must still get out.
    if (test_name == "read_flood" && max_pipe_latency > 64)
      fail("state pipe requests held behind reads");
    if (withhold_test) begin
      if (max_snp_latency > 8) fail("snoops waited behind REQ or DAT");
      if (max_snp_rsp_latency > 24) fail("SnpResp waited behind REQ or DAT");
      if (max_ack_latency > 24) fail("CompAck waited too long behind SnpResp");
    end

    if (errors != 0) begin
      $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
      $fatal(1, "test failed");
    end
    $display("PASS %s seed %0d", test_name, seed);
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 200000);
    $display("FAIL watchdog at cycle %0d", cyc);
    $fatal(1, "watchdog");
  end

endmodule
