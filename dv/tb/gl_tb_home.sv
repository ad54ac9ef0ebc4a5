// Home node model: directory, memory, peer caches and the cache's side of the fabric link.
module gl_tb_home
  import gl_pkg::*;
  import gl_tb_pkg::*;
#(
  parameter gl_cfg_t Cfg = GlCfgLarge
) (
  input logic clk_i,
  input logic dut_rst_ni,
  input logic traffic_i,   // peers may start new work

  input  logic link_req_i,
  output logic link_ack_o,

  input  logic         req_valid_i,
  input  gl_req_flit_t req_flit_i,
  output logic         req_credit_o,

  output logic         snp_valid_o,
  output gl_snp_flit_t snp_flit_o,
  input  logic         snp_credit_i,

  input  logic             rsp_out_valid_i,
  input  gl_rsp_out_flit_t rsp_out_flit_i,
  output logic             rsp_out_credit_o,

  output logic            rsp_in_valid_o,
  output gl_rsp_in_flit_t rsp_in_flit_o,
  input  logic            rsp_in_credit_i,

  input  logic             dat_out_valid_i,
  input  gl_dat_out_flit_t dat_out_flit_i,
  output logic             dat_out_credit_o,

  output logic            dat_in_valid_o,
  output gl_dat_in_flit_t dat_in_flit_o,
  input  logic            dat_in_credit_i
);

  // DIRECTORY ENTRY AND TRANSACTIONS
  class gl_tb_txn;
    gl_tb_msg        req;
    int              snoops_open;
    bit              dirty;
    bit              orphan;
    bit              waiting_ack;
    bit              waiting_wb;
    bit              upgrade_holder;
    bit              bad_grant;  // answered with bad_grant_code
    longint unsigned accept;
  endclass

  class gl_tb_dir;
    gl_moesi_e state[MaxAgents];
    line_data_t mem;
    gl_tb_txn cur;
    gl_tb_msg q[$];
  endclass

  class gl_tb_snoop;  // one snoop open at the cache
    logic            [   LineW-1:0] line;
    gl_snp_op_e                     op;
    gl_moesi_e                      dir_state;
    bit                             answered;
    bit                             ghost;  // a line nobody holds, answered I without data
    bit              [NumBeats-1:0] beat_mask;  // SnpData beats in
    longint unsigned                sent;  // cycle the flit reached the cache
    int                             beats_owed;
    line_data_t                     data;
    longint unsigned                answer_cycle;  // SnpResp taken by the home
    longint unsigned                data_cycle;  // last SnpData beat taken, 0 before
    gl_moesi_e                      answer;  // state in the SnpResp
    bit                             answer_data;
    bit                             crossed_drop;  // open when the home dropped the link
  endclass

  class gl_tb_read;  // a read of the cache waiting for its data and CompAck
    logic [LineW-1:0] line;
    bit               data_sent;
  endclass

  class gl_tb_beat;
    gl_dat_in_flit_t             flit;
    longint unsigned             due;
    longint unsigned             accept;
    bit                          last;
    bit                          first_error;  // first beat of the fill with the error flag
    bit                          error_seen;  // this or an earlier beat of the fill has the flag
    logic            [LineW-1:0] line;
  endclass

  typedef enum int {
    LinkDown,
    LinkUp,
    LinkTeardown,
    LinkDropped  // the home dropped its acknowledge and waits for the request to fall
  } link_e;

  // SETTINGS
  int unsigned num_peers;
  int unsigned fill_latency;  // 0 draws one per request
  int unsigned err_pct;
  int unsigned req_depth;
  int unsigned sink_depth;
  int unsigned teardown_delay;
  int unsigned ack_delay;
  int unsigned bubble_pct;
  int unsigned credit_delay;
  int unsigned peer_pct;
  longint unsigned seed;

  // STATE
  gl_tb_rng rng;
  gl_tb_dir dir[logic [LineW-1:0]];
  gl_tb_peer peers[MaxPeers];
  gl_tb_pipe from_peer[MaxPeers];
  gl_tb_pipe to_peer[MaxPeers];
  gl_tb_snoop dut_snoop[int];
  gl_tb_read dut_reads[int][$];  // txn -> reads waiting for CompAck, oldest first
  // A victim txn may carry a new WriteBack before the last one's data has arrived, so each
  // txn keeps its lines owed data in WbGo order.
  logic [LineW-1:0] dut_wb[int][$];  // victim txn -> lines owed data, oldest first
  line_data_t dut_wb_data[int];
  int dut_wb_beats[int];
  gl_req_flit_t req_rx[$];
  longint unsigned req_rx_cycle[$];
  gl_snp_flit_t snp_q[$];
  gl_rsp_in_flit_t rsp_q[$];
  gl_tb_beat dat_q[$];
  bit dat_slot[longint unsigned];  // DAT in cycles taken by a beat
  bit dat_interleave;
  longint unsigned credit_due[3][$];  // REQ, RSP out, DAT out credits to return
  int unsigned credits[3];  // SNP, RSP in, DAT in credits held
  int unsigned credit_limit[3];
  link_e link;
  int unsigned link_timer;
  int unsigned next_snp_id;

  // STATISTICS
  longint unsigned dut_fills;
  longint unsigned dut_reads_seen;
  longint unsigned first_fill_cycle;
  longint unsigned last_fill_cycle;
  longint unsigned lost_lines;
  longint unsigned snoops_sent;
  longint unsigned error_fills;
  longint unsigned teardowns;
  longint unsigned home_drops;
  longint unsigned max_snoop_latency;
  longint unsigned fill_latency_hist[64];  // REQ transfer to last beat, in cycles
  longint unsigned fills_shifted_cycles;  // cycles fills moved to find free DAT in cycles
  longint unsigned beats_without_credit;  // cycles a due beat waited for a DAT in credit
  longint unsigned grants_seen[8];  // grants to the cache by state
  longint unsigned snoops_seen[4][8];  // snoops to the cache by op and held state
  int unsigned ghost_period;  // a missing snoop every this many cycles, 0 for none
  int ghost_set;  // set of the missing snoops' lines, -1 to spread them
  longint unsigned ghost_count;
  int unsigned reads_of_line[logic [LineW-1:0]];
  longint unsigned last_beat_cycle[logic [LineW-1:0]][$];  // cycles the cache took last beats
  bit starve;  // no REQ or DAT out credits are returned
  longint unsigned snoop_leaves;  // snoops that took a held line to I
  int unsigned evicted[logic [LineW-1:0]];  // Evicts and WriteBacks per line
  longint unsigned upgrades_comp;  // Upgrades of the cache answered by Comp
  longint unsigned upgrades_converted;  // Upgrades of the cache from a non-holder, answered by CompData
  longint unsigned unique_reads;  // ReadUniques of the cache
  longint unsigned wb_stale_sent;  // WbStale to the cache
  longint unsigned wb_data_lines;  // complete WbData from the cache
  longint unsigned dirty_snoops;  // snoops of the cache answered with data
  longint unsigned direct_snoops;
  longint unsigned last_snp_resp;  // cycle of the cache's last SnpResp
  bit snoop_log_on;  // answered snoops are kept in snoop_log
  gl_tb_snoop snoop_log[$];

  // DIRECTED CONTROLS
  bit hold_req;  // the cache's REQ flits stay unread
  bit hold_dat;  // no CompData beat is sent
  bit hold_dat_out;  // no DAT out credit is returned, REQ credits still are
  bit hold_comp;  // Comps to the cache wait here, other responses go on
  bit hold_snp;  // snoops to the cache wait here, as if slow in the fabric
  gl_rsp_in_flit_t comp_held[$];
  bit victim_snoop;  // a peer reads the line of every WriteBack before the home takes it
  longint unsigned req_hold_until;
  tl_kind_e after_comp_kind;  // a peer request that follows every Comp to the cache
  bit after_comp;
  longint unsigned after_comp_fired;
  bit hold_wb;  // WbGo and WbStale to the cache wait here, other responses go on
  gl_rsp_in_flit_t wb_held[$];
  bit victim_snoop_shared;  // the peer read of victim_snoop is a ReadShared
  bit hold_rsp;  // the cache's RSP out flits wait here unread, and keep their credits
  bit hold_rsp_credit;  // no RSP out credit is returned
  // The acknowledge falls while the link is up, as when the home's link alone is reset. The
  // directory, the transactions and every snoop open at the cache are kept. Tests set it only
  // while no flit or credit of the cache is in flight.
  bit drop_link;
  gl_rsp_out_flit_t rsp_held[$];
  longint unsigned data_before_resp;  // SnpData complete before its SnpResp was read
  longint unsigned evicts_on_busy;  // Evicts of the cache that arrived on a busy line
  int unsigned req_ops[logic [LineW-1:0]][8];
  longint unsigned write_cleans;  // REQ flits of the cache per line and op
  longint unsigned wb_end_cycle[logic [LineW-1:0]];  // last WbData complete or WbStale sent
  line_data_t snoop_data_seen[logic [LineW-1:0]];  // data of the last dirty snoop answer
  logic [LineW-1:0] wbstale_line[int];  // victim txn -> line of its WbStale
  longint unsigned wbgo_cycle[int][$];  // victim txn -> cycles its WbGos reached the cache
  longint unsigned wbgo_mark[int][$];  // the reference model's performed mark at each
  bit error_next_read;
  gl_rsp_in_flit_t stray_rsp[$];  // flits the cache does not expect, sent without bookkeeping  // the next read of the cache answered from memory gets the error flag
  gl_dat_in_flit_t stray_dat[$];  // CompData beats the cache does not expect, sent without bookkeeping
  gl_snp_flit_t stray_snp[$];  // snoops that break H6, sent without bookkeeping
  longint unsigned strays_sent;  // flits sent from the three stray queues
  longint unsigned stray_arrival;  // cycle the last of them reached the cache

  // GRANT FAULTS
  // The next read of the cache for bad_grant_line is answered with a grant that does not fit it.
  // The home snoops as for a ReadUnique when it grants M and as for a ReadShared when it grants
  // S, and it lists the cache as the chapter on grant checks says the cache installs: O for M to
  // a ReadShared, S for S to a ReadUnique or converted upgrade, and nothing for I, O or an unused
  // code.
  bit bad_grant_armed;
  logic [LineW-1:0] bad_grant_line;
  logic [2:0] bad_grant_code;
  logic [2:0] bad_grant_second;  // grant of the second beat
  bit bad_grant_error;  // the CompData carries the error flag as well
  int bad_error_beat;  // the one beat, in sending order, with the error flag; -1 for both
  bit bad_grant_comp;  // a Comp answers the read, and no CompData follows
  longint unsigned bad_grants_sent;
  longint unsigned bad_grant_acked;  // cycle of the last CompAck for bad_grant_line
  // Outputs are driven from these and registered at the clock edge.
  logic ack_d;
  logic req_credit_d;
  logic rsp_out_credit_d;
  logic dat_out_credit_d;
  logic snp_valid_d;
  gl_snp_flit_t snp_flit_d;
  logic rsp_in_valid_d;
  gl_rsp_in_flit_t rsp_in_flit_d;
  logic dat_in_valid_d;
  gl_dat_in_flit_t dat_in_flit_d;

  // SETUP
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("peers=%d", num_peers)) num_peers = 2;
    if (!$value$plusargs("fill_latency=%d", fill_latency)) fill_latency = 0;
    if (!$value$plusargs("err_pct=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("req_depth=%d", req_depth)) req_depth = 8;
    if (!$value$plusargs("teardown_delay=%d", teardown_delay)) teardown_delay = 6;
    if (!$value$plusargs("ack_delay=%d", ack_delay)) ack_delay = 3;
    if (!$value$plusargs("home_bubble_pct=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("peer_pct=%d", peer_pct)) peer_pct = 20;
    dat_interleave = $test$plusargs("dat_interleave");
    if (!$value$plusargs("ghost_period=%d", ghost_period)) ghost_period = 0;
    if (!$value$plusargs("ghost_set=%d", ghost_set)) ghost_set = -1;
    if (num_peers > MaxPeers) num_peers = MaxPeers;
    sink_depth = 4;
    credit_delay = 1;
    credit_limit[0] = Cfg.SnpInDepth;
    credit_limit[1] = Cfg.RspInDepth;
    credit_limit[2] = Cfg.DatInDepth;
    rng = new(seed, 1);
    for (int p = 0; p < MaxPeers; p++) begin
      from_peer[p] = new;
      to_peer[p] = new;
      peers[p] = new(p + 1, seed, from_peer[p]);
      peers[p].active_pct = peer_pct;
      if (!$value$plusargs("peer_load_pct=%d", peers[p].load_pct)) peers[p].load_pct = 40;
      if (!$value$plusargs("peer_store_pct=%d", peers[p].store_pct)) peers[p].store_pct = 35;
      if (!$value$plusargs("peer_delay=%d", peers[p].max_delay)) peers[p].max_delay = 4;
    end
    link = LinkDown;
    link_timer = 0;
    next_snp_id = 0;
    ack_d = 1'b0;
    req_credit_d = 1'b0;
    rsp_out_credit_d = 1'b0;
    dat_out_credit_d = 1'b0;
    snp_valid_d = 1'b0;
    snp_flit_d = '0;
    rsp_in_valid_d = 1'b0;
    rsp_in_flit_d = '0;
    dat_in_valid_d = 1'b0;
    dat_in_flit_d = '0;
  end

  assign link_ack_o       = ack_d;
  assign req_credit_o     = req_credit_d;
  assign rsp_out_credit_o = rsp_out_credit_d;
  assign dat_out_credit_o = dat_out_credit_d;
  assign snp_valid_o      = snp_valid_d;
  assign snp_flit_o       = snp_flit_d;
  assign rsp_in_valid_o   = rsp_in_valid_d;
  assign rsp_in_flit_o    = rsp_in_flit_d;
  assign dat_in_valid_o   = dat_in_valid_d;
  assign dat_in_flit_o    = dat_in_flit_d;

  // DIRECTORY HELPERS
  function automatic gl_tb_dir get_dir(logic [LineW-1:0] line);
    if (!dir.exists(line)) begin
      gl_tb_dir entry = new;
      for (int a = 0; a < MaxAgents; a++) entry.state[a] = MoesiI;
      entry.mem = initial_line(line);
      dir[line] = entry;
    end
    return dir[line];
  endfunction

  function automatic void set_dut_state(logic [LineW-1:0] line, gl_moesi_e value);
    gl_tb_dir entry = get_dir(line);
    entry.state[0] = value;
    gl_ref_state(0, 64'(line), int'(value), 64'(cycle));
  endfunction

  function automatic bit holder(gl_moesi_e value);
    return value != MoesiI;
  endfunction

  // the cache lost dirty data: the line falls back to memory
  function automatic void lose_line(logic [LineW-1:0] line);
    lost_lines++;
    tb_note(1, $sformatf("home: dirty data of line %h lost with the cache's link", line));
    gl_ref_version(64'(line), get_dir(line).mem, 64'(cycle));
  endfunction

  // SENDING
  function automatic void send_peer(int agent, gl_tb_msg msg);
    msg.agent = agent;
    to_peer[agent-1].push(msg, 1 + rng.below(4));
  endfunction

  // snoops that miss, to lines outside every pool
  function automatic void ghost_snoop();
    gl_tb_snoop rec = new;
    gl_snp_flit_t flit;
    int id = -1;
    for (int i = 0; i < (1 << SnpIdW); i++) begin
      if (!dut_snoop.exists((next_snp_id + i) % (1 << SnpIdW))) begin
        id = (next_snp_id + i) % (1 << SnpIdW);
        break;
      end
    end
    if (id < 0) return;
    next_snp_id = (id + 1) % (1 << SnpIdW);
    ghost_count++;
    rec.line = {
      (LineW - SetW)'(64'h7_0000) + (LineW - SetW)'(ghost_count),
      (ghost_set < 0) ? SetW'(ghost_count) : SetW'(ghost_set)
    };
    rec.op = gl_snp_op_e'(rng.below(3));
    rec.dir_state = MoesiI;
    rec.ghost = 1'b1;
    dut_snoop[id] = rec;
    flit.op = rec.op;
    flit.snp_id = SnpIdW'(id);
    flit.line = rec.line;
    snp_q.push_back(flit);
    snoops_sent++;
  endfunction

  // A snoop of a line that the directory does not list for the cache. The cache must answer I
  // without data, as for a ghost.
  function automatic bit absent_snoop(logic [LineW-1:0] line, gl_snp_op_e op);
    gl_tb_snoop rec = new;
    gl_snp_flit_t flit;
    int id = -1;
    gl_tb_dir entry = get_dir(line);
    if (holder(entry.state[0]) || entry.cur != null || entry.q.size() != 0 || link != LinkUp)
      return 1'b0;
    for (int i = 0; i < (1 << SnpIdW); i++) begin
      if (!dut_snoop.exists((next_snp_id + i) % (1 << SnpIdW))) begin
        id = (next_snp_id + i) % (1 << SnpIdW);
        break;
      end
    end
    if (id < 0) return 1'b0;
    next_snp_id = (id + 1) % (1 << SnpIdW);
    rec.line = line;
    rec.op = op;
    rec.dir_state = MoesiI;
    rec.ghost = 1'b1;
    dut_snoop[id] = rec;
    flit.op = op;
    flit.snp_id = SnpIdW'(id);
    flit.line = line;
    snp_q.push_back(flit);
    snoops_sent++;
    return 1'b1;
  endfunction

  function automatic void send_snoop(int agent, logic [LineW-1:0] line, gl_snp_op_e op);
    gl_tb_dir entry = get_dir(line);
    snoops_sent++;
    if (agent == 0) begin
      gl_tb_snoop rec = new;
      gl_snp_flit_t flit;
      int id;
      id = -1;
      for (int i = 0; i < (1 << SnpIdW); i++) begin
        int candidate = (next_snp_id + i) % (1 << SnpIdW);
        if (!dut_snoop.exists(candidate)) begin
          id = candidate;
          break;
        end
      end
      if (id < 0) begin
        tb_error("home: out of snoop ids");
        return;
      end
      next_snp_id = (id + 1) % (1 << SnpIdW);
      rec.line = line;
      rec.op = op;
      rec.dir_state = entry.state[0];
      snoops_seen[op][entry.state[0]]++;
      dut_snoop[id] = rec;
      flit.op = op;
      flit.snp_id = SnpIdW'(id);
      flit.line = line;
      snp_q.push_back(flit);
      tb_note(2, $sformatf("home: snoop %0d op %0d line %h to the cache", id, int'(op), line));
    end else begin
      gl_tb_msg msg = new;
      msg.kind   = TlSnoop;
      msg.line   = line;
      msg.snp_op = op;
      send_peer(agent, msg);
    end
  endfunction

  function automatic int unsigned draw_latency();
    if (fill_latency != 0) return fill_latency;
    return 4 + rng.below(40);
  endfunction

  // data and grant to the requester
  function automatic void grant(gl_tb_dir entry, gl_tb_txn t);
    gl_tb_msg req = t.req;
    gl_moesi_e state;
    bit others;
    others = 1'b0;
    for (int a = 0; a < MaxAgents; a++) if (a != req.agent && holder(entry.state[a])) others = 1'b1;
    case (req.kind)
      TlReadShared: state = others ? MoesiS : MoesiE;
      TlReadUnique: state = t.dirty ? MoesiM : MoesiE;
      default:      state = (t.upgrade_holder || t.dirty) ? MoesiM : MoesiE;
    endcase
    if (t.orphan) begin
      entry.cur = null;
      return;
    end
    t.waiting_ack = 1'b1;

    // cache under test
    if (req.agent == 0) begin
      bit error = !t.dirty && (rng.chance(
          err_pct
      ) || error_next_read);  // passed data never carries the error
      logic [2:0] sent_grant = 3'(state);
      gl_moesi_e recorded = state;
      if (t.bad_grant) begin
        error = bad_grant_error;
        sent_grant = bad_grant_code;
        recorded = installed_state(req.kind, bad_grant_code);
        bad_grants_sent++;
        tb_note(1, $sformatf(
                "home: grant code %0d then %0d for line %h, error %0d, Comp %0d",
                bad_grant_code,
                bad_grant_second,
                req.line,
                error,
                bad_grant_comp
                ));
      end
      if (t.bad_grant && bad_grant_comp) begin
        gl_rsp_in_flit_t flit;
        flit.op  = RspComp;
        flit.txn = TxnW'(req.id);
        rsp_q.push_back(flit);
        // the cache answers the loads ERROR, since the Comp brings no data
        gl_ref_error_fill(64'(req.line), 64'(cycle));
      end else if (req.kind == TlUpgrade && t.upgrade_holder) begin
        gl_rsp_in_flit_t flit;
        flit.op  = RspComp;
        flit.txn = TxnW'(req.id);
        if (hold_comp) comp_held.push_back(flit);
        else rsp_q.push_back(flit);
        set_dut_state(req.line, MoesiM);
        if (after_comp && peer_request(after_comp_kind, req.line)) after_comp_fired++;
      end else begin
        longint unsigned last_due = t.accept + 64'(draw_latency()) - 1;
        longint unsigned slots[NumBeats];
        bit flagged = 1'b0;
        if (last_due < cycle + 2) last_due = cycle + 2;
        if (error) error_fills++;
        if (error) error_next_read = 1'b0;

        // Each beat owns a DAT in cycle, so one late fill does not push the next. By default the
        // beats of a fill take consecutive cycles. With interleaving the last beat keeps the
        // latency and the first takes the latest free cycle before it, which may fall between
        // the beats of another fill.
        if (dat_interleave) begin
          while (dat_slot.exists(last_due)) last_due++;
          slots[NumBeats-1] = last_due;
          for (int i = NumBeats - 2; i >= 0; i--) begin
            longint unsigned slot = slots[i+1] - 1;
            while (slot > cycle && dat_slot.exists(slot)) slot--;
            if (slot <= cycle) slot = slots[i+1];
            slots[i] = slot;
          end
        end else begin
          while (dat_slot.exists(
              last_due
          ) || dat_slot.exists(
              last_due - 1
          )) begin
            last_due++;
            fills_shifted_cycles++;
          end
          for (int i = 0; i < NumBeats; i++) slots[i] = last_due - 64'(NumBeats - 1 - i);
        end
        foreach (slots[i]) dat_slot[slots[i]] = 1'b1;
        for (int i = 0; i < NumBeats; i++) begin
          gl_tb_beat beat = new;
          logic beat_index = req.crit_beat ^ i[0];
          bit beat_error = error;
          if (t.bad_grant && error && bad_error_beat >= 0) beat_error = i == bad_error_beat;
          beat.first_error = beat_error && (i == 0 || (t.bad_grant && bad_error_beat >= 0));
          flagged = flagged || beat_error;
          beat.error_seen = flagged;
          beat.flit.txn = TxnW'(req.id);
          beat.flit.grant = (error && !t.bad_grant) ? MoesiI : gl_moesi_e'(sent_grant);
          if (t.bad_grant && i != 0) beat.flit.grant = gl_moesi_e'(bad_grant_second);
          beat.flit.beat = beat_index;
          beat.flit.error = beat_error;
          beat.flit.data = entry.mem[beat_index*BeatW+:BeatW];
          beat.due = slots[i];
          beat.accept = t.accept;
          beat.last = (i == NumBeats - 1);
          beat.line = req.line;
          dat_q.push_back(beat);
        end
        if (!error) set_dut_state(req.line, recorded);
        if (!error && !t.bad_grant) grants_seen[state]++;
      end

      // peer
    end else begin
      gl_tb_msg msg = new;
      msg.line = req.line;
      if (req.kind == TlUpgrade && t.upgrade_holder) begin
        msg.kind = TlComp;
      end else begin
        msg.kind  = TlCompData;
        msg.state = state;
        msg.data  = entry.mem;
      end
      entry.state[req.agent] = state;
      send_peer(req.agent, msg);
    end
  endfunction

  // The state the cache installs for a grant to a read, after the table of the grant checks. A
  // converted upgrade counts as a ReadUnique.
  function automatic gl_moesi_e installed_state(tl_kind_e kind, logic [2:0] code);
    case (code)
      3'(MoesiS): return MoesiS;
      3'(MoesiE): return MoesiE;
      3'(MoesiM): return (kind == TlReadShared) ? MoesiO : MoesiM;
      default:    return MoesiI;
    endcase
  endfunction

  // TRANSACTIONS
  function automatic void start(gl_tb_dir entry, gl_tb_msg req);
    gl_moesi_e own = entry.state[req.agent];
    gl_tb_txn  t;
    bit        shared_snoops;
    case (req.kind)
      TlEvict: begin
        if (holder(own)) begin
          if (req.agent == 0 && (own == MoesiM || own == MoesiO))
            tb_error($sformatf(
                     "home: Evict from the cache for line %h held in %s", req.line, state_name(own)
                     ));
          if (req.agent == 0) set_dut_state(req.line, MoesiI);
          else entry.state[req.agent] = MoesiI;
        end
        return;
      end
      TlWriteBack, TlWriteClean: begin
        if (own == MoesiE || own == MoesiO || own == MoesiM) begin
          t = new;
          t.req = req;
          t.waiting_wb = 1'b1;
          t.accept = cycle;
          entry.cur = t;
          if (req.agent == 0) begin
            gl_rsp_in_flit_t flit;
            flit.op  = RspWbGo;
            flit.txn = TxnW'(req.id);
            if (hold_wb) wb_held.push_back(flit);
            else rsp_q.push_back(flit);
            if (!dut_wb.exists(req.id) || dut_wb[req.id].size() == 0) dut_wb_beats[req.id] = 0;
            dut_wb[req.id].push_back(req.line);
          end else begin
            gl_tb_msg msg = new;
            msg.kind = TlWbGo;
            msg.line = req.line;
            send_peer(req.agent, msg);
          end
        end else begin
          if (req.agent == 0) begin
            gl_rsp_in_flit_t flit;
            flit.op = RspWbStale;
            wb_stale_sent++;
            flit.txn = TxnW'(req.id);
            wbstale_line[req.id] = req.line;
            if (hold_wb) wb_held.push_back(flit);
            else rsp_q.push_back(flit);
          end else begin
            gl_tb_msg msg = new;
            msg.kind = TlWbStale;
            msg.line = req.line;
            send_peer(req.agent, msg);
          end
        end
        return;
      end
      default: ;
    endcase

    // reads and upgrades
    if (req.kind != TlUpgrade && holder(own)) begin
      if (req.agent == 0)
        tb_error($sformatf(
                 "home: read %0d for line %h from the cache, which holds it in %s (an Evict overtaken or lost)",
                 int'(req.kind),
                 req.line,
                 state_name(
                     own
                 )
                 ));
      else tb_error($sformatf("home: peer %0d read for line %h it holds", req.agent, req.line));
    end
    t = new;
    t.req = req;
    t.accept = req.due;
    t.upgrade_holder = (req.kind == TlUpgrade) && (own == MoesiS || own == MoesiO);
    if (bad_grant_armed && req.agent == 0 && req.line == bad_grant_line && !t.upgrade_holder) begin
      bad_grant_armed = 1'b0;
      t.bad_grant = 1'b1;
    end
    shared_snoops = req.kind == TlReadShared;
    if (t.bad_grant && bad_grant_code == 3'(MoesiM)) shared_snoops = 1'b0;
    if (t.bad_grant && bad_grant_code == 3'(MoesiS)) shared_snoops = 1'b1;
    if (req.agent == 0 && req.kind == TlUpgrade) begin
      if (t.upgrade_holder) upgrades_comp++;
      else upgrades_converted++;
    end
    if (req.agent == 0 && req.kind == TlReadUnique) unique_reads++;
    entry.cur = t;
    for (int a = 0; a < MaxAgents; a++) begin
      gl_moesi_e other = entry.state[a];
      if (a == req.agent || !holder(other)) continue;
      if (a == 0 && link != LinkUp) continue;
      // SnpShared to the owner of a ReadShared, SnpInvalid to every other holder of an
      // upgrading holder, otherwise SnpUnique to the owner and SnpInvalid to sharers
      if (shared_snoops) begin
        if (other == MoesiS) continue;
        send_snoop(a, req.line, SnpShared);
      end else if (t.upgrade_holder || other == MoesiS) begin
        send_snoop(a, req.line, SnpInvalid);
      end else begin
        send_snoop(a, req.line, SnpUnique);
      end
      t.snoops_open++;
    end
    if (t.snoops_open == 0) grant(entry, t);
  endfunction

  function automatic void snoop_done(logic [LineW-1:0] line, int agent, gl_moesi_e final_state,
                                     bit has_data, line_data_t value);
    gl_tb_dir entry = get_dir(line);
    gl_tb_txn t = entry.cur;
    if (agent == 0) set_dut_state(line, final_state);
    else entry.state[agent] = final_state;
    if (has_data) entry.mem = value;
    if (t == null) begin
      tb_error($sformatf("home: snoop answer for line %h with no transaction", line));
      return;
    end
    if (has_data) t.dirty = 1'b1;
    t.snoops_open--;
    if (t.snoops_open == 0) grant(entry, t);
  endfunction

  function automatic void finish(gl_tb_dir entry);
    entry.cur = null;
  endfunction

  // MESSAGES FROM PEERS
  function automatic void from_peer_msg(gl_tb_msg msg);
    gl_tb_dir entry = get_dir(msg.line);
    case (msg.kind)
      TlReadShared, TlReadUnique, TlUpgrade, TlWriteBack, TlWriteClean, TlEvict:
      entry.q.push_back(msg);
      TlSnpResp: snoop_done(msg.line, msg.agent, msg.state, msg.has_data, msg.data);
      TlCompAck: begin
        if (entry.cur == null || entry.cur.req.agent != msg.agent || !entry.cur.waiting_ack)
          tb_error($sformatf("home: stray CompAck from peer %0d", msg.agent));
        else finish(entry);
      end
      TlWbData: begin
        if (entry.cur == null || entry.cur.req.agent != msg.agent || !entry.cur.waiting_wb) begin
          tb_error($sformatf("home: stray WbData from peer %0d", msg.agent));
        end else begin
          entry.mem = msg.data;
          entry.state[msg.agent] = (entry.cur.req.kind == TlWriteBack) ? MoesiI : MoesiE;
          finish(entry);
        end
      end
      default: tb_error("home: unknown peer message");
    endcase
  endfunction

  // FLITS FROM THE CACHE
  function automatic void dut_request(gl_req_flit_t flit, longint unsigned arrival);
    gl_tb_msg msg = new;
    msg.agent = 0;
    msg.line = flit.line;
    msg.id = int'(flit.txn);
    msg.crit_beat = flit.crit_beat;
    msg.due = arrival;
    case (flit.op)
      ReqReadShared: msg.kind = TlReadShared;
      ReqReadUnique: msg.kind = TlReadUnique;
      ReqUpgrade:    msg.kind = TlUpgrade;
      ReqWriteBack:  msg.kind = TlWriteBack;
      ReqWriteClean: msg.kind = TlWriteClean;
      ReqEvict:      msg.kind = TlEvict;
      default: begin
        tb_error($sformatf("home: undefined REQ op %0d", int'(flit.op)));
        return;
      end
    endcase
    tb_note(2, $sformatf("home: REQ op %0d txn %0d line %h", int'(flit.op), flit.txn, flit.line));
    req_ops[flit.line][flit.op]++;
    if (msg.kind == TlWriteClean) write_cleans++;
    if (msg.kind inside {TlWriteBack, TlEvict})
      gl_ref_line_event(64'(flit.line), int'(EvLeave), 64'(arrival));
    if (msg.kind inside {TlReadShared, TlReadUnique, TlUpgrade})
      gl_ref_line_event(64'(flit.line), int'(EvFetch), 64'(arrival));
    if (msg.kind inside {TlReadShared, TlReadUnique, TlUpgrade}) begin
      gl_tb_read read = new;
      // no two MSHRs on one line, no txn reused before its fill went out
      foreach (dut_reads[key]) begin
        foreach (dut_reads[key][i]) begin
          if (!dut_reads[key][i].data_sent && dut_reads[key][i].line == flit.line)
            tb_error($sformatf(
                     "home: second read for line %h while txn %0d has no fill yet", flit.line, key
                     ));
          else if (!dut_reads[key][i].data_sent && key == msg.id)
            tb_error($sformatf("home: txn %0d reused for line %h before its fill", key, flit.line));
        end
      end
      dut_reads_seen++;
      if (!reads_of_line.exists(flit.line)) reads_of_line[flit.line] = 0;
      reads_of_line[flit.line]++;
      if (reads_waiting() >= Cfg.NumMshr)
        tb_error($sformatf(
                 "home: read for line %h with %0d reads already waiting for data, more than the MSHRs",
                 flit.line,
                 reads_waiting()
                 ));
      read.line = flit.line;
      dut_reads[msg.id].push_back(read);
      gl_ref_msg_open(MsgReadAck, msg.id, 1, 0, 64'(cycle));
    end
    if (msg.kind == TlWriteBack) gl_ref_state(0, 64'(flit.line), int'(MoesiI), 64'(cycle));
    if (msg.kind == TlEvict) void'(gl_ref_cache_clean(64'(flit.line), 64'(cycle)));
    if (msg.kind == TlWriteBack || msg.kind == TlEvict) begin
      if (!evicted.exists(flit.line)) evicted[flit.line] = 0;
      evicted[flit.line]++;
    end
    if (msg.kind == TlEvict && (get_dir(flit.line).cur != null || get_dir(flit.line).q.size() != 0))
      evicts_on_busy++;
    get_dir(flit.line).q.push_back(msg);
  endfunction

  function automatic void dut_response(gl_rsp_out_flit_t flit);
    int id = int'(flit.id);
    if (flit.op == RspCompAck) begin
      logic [LineW-1:0] line;
      gl_tb_dir entry;
      if (gl_ref_msg_close(MsgReadAck, id, 64'(cycle)) != 0) return;
      if (!dut_reads.exists(id) || dut_reads[id].size() == 0) begin
        tb_error($sformatf("home: CompAck for txn %0d with no read", id));
        return;
      end
      line = dut_reads[id].pop_front().line;
      if (dut_reads[id].size() == 0) dut_reads.delete(id);
      if (line == bad_grant_line) bad_grant_acked = cycle;
      entry = get_dir(line);
      if (entry.cur == null || entry.cur.req.agent != 0 || !entry.cur.waiting_ack)
        tb_error($sformatf("home: CompAck txn %0d line %h arrived before its grant", id, line));
      else finish(entry);
      return;
    end

    // snoop response
    last_snp_resp = cycle;
    if (dut_snoop.exists(id) && !dut_snoop[id].ghost)
      gl_ref_line_event(64'(dut_snoop[id].line), int'(EvSnoopDone), 64'(cycle));
    if (gl_ref_msg_close(MsgSnpResp, id, 64'(cycle)) != 0) return;
    if (!dut_snoop.exists(id) || dut_snoop[id].answered) begin
      tb_error($sformatf("home: SnpResp for snoop %0d that is not open", id));
      return;
    end
    begin
      gl_tb_snoop rec = dut_snoop[id];
      bit ok;
      bit dirty = rec.dir_state == MoesiM || rec.dir_state == MoesiO;
      case (rec.op)
        SnpShared:
        ok = (flit.state == MoesiO && flit.data && rec.dir_state != MoesiS) ||
             (flit.state == MoesiI && flit.data && rec.dir_state != MoesiS) ||
             ((flit.state == MoesiS || flit.state == MoesiI) && !flit.data && !dirty);
        SnpUnique: ok = flit.state == MoesiI && (flit.data ? rec.dir_state != MoesiS : !dirty);
        default: ok = flit.state == MoesiI && !flit.data;
      endcase
      if (!ok)
        tb_error($sformatf(
                 "home: SnpResp snoop %0d op %0d line %h held %s answered %s data %0d",
                 id,
                 int'(rec.op),
                 rec.line,
                 state_name(
                     rec.dir_state
                 ),
                 state_name(
                     flit.state
                 ),
                 flit.data
                 ));
      rec.answered = 1'b1;
      rec.answer_cycle = cycle;
      rec.answer = gl_moesi_e'(flit.state);
      rec.answer_data = flit.data;
      if (snoop_log_on) snoop_log.push_back(rec);
      // the snoop bound assumes a link that stays up
      if (!rec.crossed_drop && cycle - rec.sent > max_snoop_latency)
        max_snoop_latency = cycle - rec.sent;
      if (rec.ghost) begin
        if (flit.state != MoesiI || flit.data)
          tb_error($sformatf(
                   "home: snoop %0d to line %h, never granted, answered %s data %0d",
                   id,
                   rec.line,
                   state_name(
                       flit.state
                   ),
                   flit.data
                   ));
        dut_snoop.delete(id);
        return;
      end
      if (rec.op != SnpShared && rec.dir_state != MoesiI) snoop_leaves++;
      if (!flit.data && rec.beat_mask != '0)
        tb_error($sformatf("home: SnpData for snoop %0d, answered without the data flag", id));
      if (flit.data) begin
        rec.beats_owed = NumBeats - $countones(rec.beat_mask);
        // a beat may arrive in the response's own cycle, which is processed after it
        if (rec.beats_owed != 0)
          gl_ref_msg_open(MsgSnpData, id, rec.beats_owed, 1, 64'(cycle) - 64'd1);
        // the cache keeps the line as O, or as I when the data came from its victim
        if (rec.op == SnpShared && flit.state == MoesiO) set_dut_state(rec.line, MoesiO);
        else set_dut_state(rec.line, flit.state);
        if (rec.beats_owed == 0) snoop_data_done(id, rec);
      end else begin
        dut_snoop.delete(id);
        if (rec.dir_state != MoesiI && flit.state == MoesiI)
          void'(gl_ref_cache_clean(64'(rec.line), 64'(cycle)));
        snoop_done(rec.line, 0, flit.state, 1'b0, '0);
      end
    end
  endfunction

  function automatic void snoop_data_done(int id, gl_tb_snoop rec);
    gl_tb_dir entry = get_dir(rec.line);
    rec.data_cycle = cycle;
    dut_snoop.delete(id);
    // data leaving the cache must be the line's latest value
    void'(gl_ref_cache_data(64'(rec.line), rec.data, 64'(cycle)));
    snoop_data_seen[rec.line] = rec.data;
    dirty_snoops++;
    snoop_done(rec.line, 0, entry.state[0], 1'b1, rec.data);
  endfunction

  function automatic void dut_data(gl_dat_out_flit_t flit);
    int id = int'(flit.id);
    if (flit.op == DatSnpData) begin
      gl_tb_snoop rec;
      if (!dut_snoop.exists(id) || dut_snoop[id].beat_mask[flit.beat]) begin
        tb_error($sformatf("home: SnpData beat %0d for snoop %0d that owes none", flit.beat, id));
        return;
      end
      rec = dut_snoop[id];
      rec.beat_mask[flit.beat] = 1'b1;
      rec.data[flit.beat*BeatW+:BeatW] = flit.data;

      // SnpData may arrive before its SnpResp and waits for it
      if (!rec.answered) begin
        if (rec.beat_mask == '1) data_before_resp++;
        return;
      end
      if (gl_ref_msg_close(MsgSnpData, id, 64'(cycle)) != 0) return;
      rec.beats_owed--;
      if (rec.beats_owed == 0) snoop_data_done(id, rec);
      return;
    end

    // writeback data
    if (gl_ref_msg_close(MsgWbData, id, 64'(cycle)) != 0) return;
    if (!dut_wb.exists(id) || dut_wb[id].size() == 0) begin
      tb_error($sformatf("home: WbData for txn %0d without WbGo", id));
      return;
    end
    dut_wb_data[id][flit.beat*BeatW+:BeatW] = flit.data;
    dut_wb_beats[id]++;
    tb_note(2, $sformatf("home: WbData txn %0d beat %0d line %h", id, flit.beat, dut_wb[id][0]));
    if (dut_wb_beats[id] == NumBeats) begin
      logic [LineW-1:0] line = dut_wb[id][0];
      longint unsigned go_cycle = 0;
      longint unsigned go_mark = 0;
      gl_tb_dir entry = get_dir(line);
      // A WriteClean's way may be written again once WbGo has read it, so its data holds the
      // stores performed by the WbGo's arrival and maybe more.
      if (wbgo_cycle.exists(id) && wbgo_cycle[id].size() != 0) begin
        go_cycle = wbgo_cycle[id].pop_front();
        go_mark  = wbgo_mark[id].pop_front();
      end
      if (entry.cur != null && entry.cur.req.kind == TlWriteClean && go_cycle != 0)
        void'(gl_ref_cache_data_since(64'(line), dut_wb_data[id], 64'(cycle), go_mark, go_cycle));
      else void'(gl_ref_cache_data(64'(line), dut_wb_data[id], 64'(cycle)));
      wb_end_cycle[line] = cycle;
      wb_data_lines++;
      entry.mem = dut_wb_data[id];
      if (entry.cur != null && entry.cur.req.kind == TlWriteClean)
        set_dut_state(line, entry.state[0] == MoesiO ? MoesiS : MoesiE);
      else set_dut_state(line, MoesiI);
      finish(entry);
      void'(dut_wb[id].pop_front());
      dut_wb_beats[id] = 0;
      dut_wb_data.delete(id);
      if (dut_wb[id].size() == 0) begin
        dut_wb.delete(id);
        dut_wb_beats.delete(id);
      end
    end
  endfunction

  // DIRECTED REQUESTS
  // a peer that holds nothing of the line asks for it
  function automatic bit peer_request(tl_kind_e kind, logic [LineW-1:0] line);
    for (int p = 0; p < int'(num_peers); p++) begin
      gl_tb_peer peer = peers[p];
      if (peer.pending.exists(line) || peer.wb_open.exists(line)) continue;
      if (peer.get_state(line) != MoesiI && kind != TlUpgrade) continue;
      peer.pending[line] = 1'b1;
      peer.num_open++;
      peer.send(kind, line, 1'b0, '0);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A snoop of the cache for a transaction of no agent. The cache's copy leaves, its data goes
  // to memory, and peers keep what they hold.
  function automatic bit direct_snoop(logic [LineW-1:0] line, gl_snp_op_e op);
    gl_tb_dir entry = get_dir(line);
    gl_tb_txn t;
    if (entry.cur != null || entry.q.size() != 0 || link != LinkUp) return 1'b0;
    if (!holder(entry.state[0])) return 1'b1;
    t = new;
    t.req = new;
    t.req.kind = TlReadUnique;
    t.req.agent = MaxAgents;
    t.req.line = line;
    t.orphan = 1'b1;
    t.accept = cycle;
    t.snoops_open = 1;
    entry.cur = t;
    direct_snoops++;
    send_snoop(0, line, op);
    return 1'b1;
  endfunction

  // a snoop of the line is open at the cache or still owes its data
  function automatic bit data_owed(logic [LineW-1:0] line);
    foreach (dut_snoop[id])
    if (!dut_snoop[id].ghost && dut_snoop[id].line == line &&
        (!dut_snoop[id].answered || dut_snoop[id].beats_owed != 0))
      return 1'b1;
    return 1'b0;
  endfunction

  // the directory's state of the cache's copy
  function automatic gl_moesi_e dut_state(logic [LineW-1:0] line);
    gl_tb_dir entry = get_dir(line);
    return entry.state[0];
  endfunction

  function automatic int unsigned req_count(logic [LineW-1:0] line, gl_req_op_e op);
    if (!req_ops.exists(line)) return 0;
    return req_ops[line][op];
  endfunction

  // an Evict or WriteBack of the line from the cache that the home has not applied yet
  function automatic bit leave_queued(logic [LineW-1:0] line);
    foreach (req_rx[i])
    if (req_rx[i].line == line && req_rx[i].op inside {ReqEvict, ReqWriteBack}) return 1'b1;
    if (dir.exists(line))
      foreach (dir[line].q[i])
      if (dir[line].q[i].agent == 0 && dir[line].q[i].kind inside {TlEvict, TlWriteBack})
        return 1'b1;
    return 1'b0;
  endfunction

  // lines the directory lists for the cache, for the final sweep
  function automatic int unsigned lines_held();
    int unsigned count = 0;
    foreach (dir[line]) if (holder(dir[line].state[0])) count++;
    return count;
  endfunction

  function automatic void sweep_step();
    foreach (dir[line]) begin
      if (holder(dir[line].state[0])) void'(direct_snoop(line, SnpUnique));
    end
  endfunction

  // LINK TEARDOWN
  // Ends every open transaction of the cache, drops it as holder and clears its flits and
  // credits, in that order, before the acknowledge may fall.
  function automatic void teardown();
    teardowns++;
    foreach (dir[line]) begin
      gl_tb_dir entry = dir[line];
      gl_tb_msg kept[$];
      bit lost;
      foreach (entry.q[i]) if (entry.q[i].agent != 0) kept.push_back(entry.q[i]);
      entry.q = kept;
      lost = entry.state[0] == MoesiM || entry.state[0] == MoesiO;
      if (entry.cur != null) begin
        gl_tb_txn t = entry.cur;
        if (t.req.agent == 0) begin
          if (t.waiting_ack || t.waiting_wb) entry.cur = null;
          else t.orphan = 1'b1;
        end
      end
      if (entry.state[0] != MoesiI) set_dut_state(line, MoesiI);
      if (lost) lose_line(line);
    end

    // snoops still open at the cache answer I without data
    foreach (dut_snoop[id]) begin
      gl_tb_snoop rec = dut_snoop[id];
      gl_tb_dir   entry = get_dir(rec.line);
      // the cache may have taken the line and sent its notice before the reset
      if (!rec.answered && !rec.ghost && rec.op != SnpShared && rec.dir_state != MoesiI)
        snoop_leaves++;
      if (entry.cur != null && entry.cur.snoops_open > 0) begin
        entry.cur.snoops_open--;
        if (entry.cur.snoops_open == 0) grant(entry, entry.cur);
      end
    end
    dut_snoop.delete();
    dut_reads.delete();
    dut_wb.delete();
    dut_wb_beats.delete();
    dut_wb_data.delete();
    wbgo_cycle.delete();
    wbgo_mark.delete();
    req_rx.delete();
    req_rx_cycle.delete();
    snp_q.delete();
    rsp_q.delete();
    rsp_held.delete();
    comp_held.delete();
    wb_held.delete();
    dat_q.delete();
    dat_slot.delete();
    for (int i = 0; i < 3; i++) begin
      credit_due[i].delete();
      credits[i] = 0;
    end
    gl_ref_msg_drop_all();
    copies_granted.delete();
    copies_noticed.delete();
  endfunction

  // Credits of both directions are void once the acknowledge falls, and the home keeps every
  // other record of the cache.
  function automatic void home_drop();
    home_drops++;
    drop_link = 1'b0;
    if (req_rx.size() != 0 || rsp_held.size() != 0)
      tb_error("home: link dropped with flits of the cache unread");
    for (int i = 0; i < 3; i++) begin
      credit_due[i].delete();
      credits[i] = 0;
    end
    foreach (dut_snoop[id]) dut_snoop[id].crossed_drop = 1'b1;
  endfunction

  function automatic string busy_reason();
    string text = "";
    if (req_rx.size() != 0) text = {text, $sformatf(" %0d REQ flits unread;", req_rx.size())};
    if (snp_q.size() != 0 || rsp_q.size() != 0 || dat_q.size() != 0)
      text = {
        text,
        $sformatf(
            " flits waiting for credits (SNP %0d RSP %0d DAT %0d, credits %0d %0d %0d);",
            snp_q.size(),
            rsp_q.size(),
            dat_q.size(),
            credits[0],
            credits[1],
            credits[2]
        )
      };
    if (dut_snoop.size() != 0)
      text = {text, $sformatf(" last SnpResp at cycle %0d;", last_snp_resp)};
    foreach (dut_snoop[id]) begin
      text = {
        text,
        $sformatf(
            " snoop %0d line %h unanswered (beats owed %0d);",
            id,
            dut_snoop[id].line,
            dut_snoop[id].beats_owed
        )
      };
    end
    foreach (dut_reads[txn]) text = {text, $sformatf(" txn %0d read without CompAck;", txn)};
    foreach (dut_wb[txn]) text = {text, $sformatf(" victim txn %0d without WbData;", txn)};
    foreach (dir[line]) begin
      if (dir[line].cur != null)
        text = {
          text,
          $sformatf(
              " line %h busy with agent %0d kind %0d (snoops open %0d);",
              line,
              dir[line].cur.req.agent,
              int'(dir[line].cur.req.kind),
              dir[line].cur.snoops_open
          )
        };
    end
    for (int p = 0; p < MaxPeers; p++)
    if (!peers[p].idle()) begin
      text = {text, $sformatf(" peer %0d has %0d open:", p + 1, peers[p].num_open)};
      foreach (peers[p].pending[line]) text = {text, $sformatf(" %h", line)};
      foreach (peers[p].wb_open[line]) text = {text, $sformatf(" victim %h", line)};
      text = {text, ";"};
    end
    return text;
  endfunction

  function automatic string coverage_text();
    string text = "grants";
    for (int g = 1; g < 5; g++) begin
      if (g != int'(MoesiO))
        text = {text, $sformatf(" %s %0d", state_name(gl_moesi_e'(g)), grants_seen[g])};
    end
    text = {text, ", snoops by held state"};
    for (int op = 0; op < 3; op++) begin
      for (int h = 0; h < 5; h++) begin
        if (snoops_seen[op][h] != 0) begin
          string name = (op == 0) ? "SnpShared" : (op == 1) ? "SnpUnique" : "SnpInvalid";
          text = {
            text, $sformatf(" %s/%s %0d", name, state_name(gl_moesi_e'(h)), snoops_seen[op][h])
          };
        end
      end
    end
    return text;
  endfunction

  function automatic bit idle();
    if (req_rx.size() != 0 || snp_q.size() != 0 || rsp_q.size() != 0 || dat_q.size() != 0 ||
        comp_held.size() != 0 || wb_held.size() != 0 || rsp_held.size() != 0)
      return 1'b0;
    if (dut_snoop.size() != 0 || dut_reads.size() != 0 || dut_wb.size() != 0) return 1'b0;
    foreach (dir[line]) if (dir[line].cur != null || dir[line].q.size() != 0) return 1'b0;
    for (int p = 0; p < MaxPeers; p++) begin
      if (!peers[p].idle() || from_peer[p].q.size() != 0 || to_peer[p].q.size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // PER-CYCLE BEHAVIOR
  function automatic void return_credit(int link_index);
    longint unsigned due = cycle + 64'(credit_delay) + (rng.chance(
        bubble_pct
    ) ? 64'(rng.below(
        3
    )) : 0);
    if (credit_due[link_index].size() != 0 && due < credit_due[link_index][$])
      due = credit_due[link_index][$];
    credit_due[link_index].push_back(due);
  endfunction

  function automatic logic pop_credit(int link_index);
    if (credit_due[link_index].size() == 0 || credit_due[link_index][0] > cycle) return 1'b0;
    void'(credit_due[link_index].pop_front());
    return 1'b1;
  endfunction

  function automatic int unsigned reads_waiting();
    int unsigned count = 0;
    foreach (dut_reads[txn]) foreach (dut_reads[txn][i]) if (!dut_reads[txn][i].data_sent) count++;
    return count;
  endfunction

  // the earliest due beat, keeping each line's beats in order
  function automatic int dat_ready();
    int best = -1;
    foreach (dat_q[i]) begin
      if (dat_q[i].due <= cycle && (best < 0 || dat_q[i].due < dat_q[best].due)) best = i;
    end
    return best;
  endfunction

  // mark the oldest read of a txn whose grant has gone out
  function automatic void data_sent(int txn);
    if (!dut_reads.exists(txn)) return;
    foreach (dut_reads[txn][i]) begin
      if (!dut_reads[txn][i].data_sent) begin
        dut_reads[txn][i].data_sent = 1'b1;
        return;
      end
    end
  endfunction

  always @(posedge clk_i) step();

  task automatic step();
    // LINK HANDSHAKE
    case (link)
      LinkDown: begin
        if (link_req_i) begin
          link_timer++;
          if (link_timer >= ack_delay) begin
            link = LinkUp;
            ack_d <= 1'b1;
            link_timer   = 0;
            // the first credits may come in the acknowledge's own cycle
            credit_delay = rng.below(2);
            for (int i = 0; i < req_depth; i++) return_credit(0);
            for (int i = 0; i < sink_depth; i++) return_credit(1);
            for (int i = 0; i < sink_depth; i++) return_credit(2);
            credit_delay = 1;
            tb_note(1, "home: link up");
          end
        end else begin
          link_timer = 0;
        end
      end
      LinkUp: begin
        if (!link_req_i) begin
          tb_note(1, "home: link request dropped, tearing down");
          teardown();
          link = LinkTeardown;
          link_timer = 0;
        end else if (drop_link) begin
          tb_note(1, "home: acknowledge dropped with the link up");
          home_drop();
          link = LinkDropped;
          ack_d <= 1'b0;
        end
      end
      LinkDropped: begin
        if (!link_req_i) link = LinkDown;
      end
      default: begin
        if (link_req_i)
          tb_error("home: link request raised while the old acknowledge was still high");
        link_timer++;
        if (link_timer >= teardown_delay) begin
          link = LinkDown;
          ack_d <= 1'b0;
          link_timer = 0;
          tb_note(1, "home: acknowledge dropped");
        end
      end
    endcase

    // FLITS AND CREDITS FROM THE CACHE
    if (link != LinkUp) begin
      if (dut_rst_ni && (req_valid_i || rsp_out_valid_i || dat_out_valid_i ||
                         snp_credit_i || rsp_in_credit_i || dat_in_credit_i))
        tb_error("home: the cache sent a flit or credit while its link was not acknowledged");
    end else begin
      if (req_valid_i) begin
        req_rx.push_back(req_flit_i);
        req_rx_cycle.push_back(cycle);
        if (req_rx.size() > req_depth)
          tb_error($sformatf("home: REQ flit beyond the %0d credits given", req_depth));
      end
      while (!hold_rsp && rsp_held.size() != 0) begin
        dut_response(rsp_held.pop_front());
        return_credit(1);
      end
      if (rsp_out_valid_i) begin
        if (hold_rsp) begin
          rsp_held.push_back(rsp_out_flit_i);
        end else begin
          dut_response(rsp_out_flit_i);
          return_credit(1);
        end
      end
      if (dat_out_valid_i) begin
        dut_data(dat_out_flit_i);
        return_credit(2);
      end
      if (snp_credit_i) credits[0]++;
      if (rsp_in_credit_i) credits[1]++;
      if (dat_in_credit_i) credits[2]++;
      for (int i = 0; i < 3; i++)
      if (credits[i] > credit_limit[i])
        tb_error($sformatf(
                 "home: the cache returned more credits on link %0d than its %0d entries",
                 i,
                 credit_limit[i]
                 ));
    end

    // PEER MESSAGES AND REQUESTS
    for (int p = 0; p < int'(num_peers); p++) begin
      gl_tb_msg msg = from_peer[p].pop_due();
      while (msg != null) begin
        from_peer_msg(msg);
        msg = from_peer[p].pop_due();
      end
    end
    if (victim_snoop && req_rx.size() != 0 && req_rx[0].op == ReqWriteBack &&
        req_hold_until == 0) begin
      // keep the WriteBack unread while a peer's read of its line snoops the victim
      req_hold_until = cycle + 40;
      void'(peer_request(victim_snoop_shared ? TlReadShared : TlReadUnique, req_rx[0].line));
    end
    while (!hold_comp && comp_held.size() != 0) rsp_q.push_back(comp_held.pop_front());
    while (!hold_wb && wb_held.size() != 0) rsp_q.push_back(wb_held.pop_front());
    if (req_rx.size() != 0 && !hold_req && cycle >= req_hold_until && !rng.chance(bubble_pct)) begin
      if (req_rx[0].op == ReqWriteBack) req_hold_until = 0;
      dut_request(req_rx.pop_front(), req_rx_cycle.pop_front());
      return_credit(0);
    end

    // a ghost that would only queue behind others is skipped, so it never holds a snoop id idle
    if (ghost_period != 0 && link == LinkUp && cycle % ghost_period == 0 && snp_q.size() < 4)
      ghost_snoop();

    // START TRANSACTIONS ON IDLE LINES
    foreach (dir[line]) begin
      gl_tb_dir entry = dir[line];
      while (entry.cur == null && entry.q.size() != 0) start(entry, entry.q.pop_front());
    end

    // PEERS
    for (int p = 0; p < int'(num_peers); p++) begin
      gl_tb_msg msg = to_peer[p].pop_due();
      while (msg != null) begin
        peers[p].receive(msg);
        msg = to_peer[p].pop_due();
      end
      if (traffic_i) peers[p].step();
    end

    // OUTPUTS TO THE CACHE
    req_credit_d <= (link == LinkUp) && !starve && pop_credit(0);
    rsp_out_credit_d <= (link == LinkUp) && !hold_rsp_credit && pop_credit(1);
    dat_out_credit_d <= (link == LinkUp) && !starve && !hold_dat_out && pop_credit(2);
    snp_valid_d <= 1'b0;
    rsp_in_valid_d <= 1'b0;
    dat_in_valid_d <= 1'b0;
    if (link == LinkUp) begin
      if (snp_q.size() != 0 && credits[0] != 0 && !hold_snp && !rng.chance(bubble_pct)) begin
        gl_snp_flit_t flit = snp_q.pop_front();
        credits[0]--;
        snp_valid_d <= 1'b1;
        snp_flit_d  <= flit;
        gl_ref_msg_open(MsgSnpResp, int'(flit.snp_id), 1, 1, 64'(cycle + 1));
        if (dut_snoop.exists(int'(flit.snp_id))) begin
          dut_snoop[int'(flit.snp_id)].sent = cycle + 1;
          if (!dut_snoop[int'(flit.snp_id)].ghost)
            gl_ref_line_event(64'(flit.line), int'(EvSnoopIn), 64'(cycle + 1));
        end
      end else if (snp_q.size() == 0 && stray_snp.size() != 0 && credits[0] != 0) begin
        credits[0]--;
        snp_valid_d <= 1'b1;
        snp_flit_d  <= stray_snp.pop_front();
        strays_sent++;
        stray_arrival = cycle + 1;
      end
      if (rsp_q.size() == 0 && stray_rsp.size() != 0 && credits[1] != 0) begin
        credits[1]--;
        rsp_in_valid_d <= 1'b1;
        rsp_in_flit_d  <= stray_rsp.pop_front();
        strays_sent++;
        stray_arrival = cycle + 1;
      end else if (rsp_q.size() != 0 && credits[1] != 0 && !rng.chance(bubble_pct)) begin
        gl_rsp_in_flit_t flit = rsp_q.pop_front();
        credits[1]--;
        rsp_in_valid_d <= 1'b1;
        rsp_in_flit_d  <= flit;
        if (flit.op == RspComp) begin
          gl_ref_msg_arm(MsgReadAck, int'(flit.txn), 64'(cycle + 1));
          data_sent(int'(flit.txn));
        end
        if (flit.op == RspWbStale && wbstale_line.exists(int'(flit.txn)))
          wb_end_cycle[wbstale_line[int'(flit.txn)]] = cycle + 1;
        if (flit.op == RspWbGo) begin
          gl_ref_msg_open(MsgWbData, int'(flit.txn), NumBeats, 1, 64'(cycle + 1));
          wbgo_cycle[int'(flit.txn)].push_back(cycle + 1);
          wbgo_mark[int'(flit.txn)].push_back(gl_ref_performed_mark());
        end
      end
      if (dat_ready() >= 0 && credits[2] == 0) beats_without_credit++;
      if (dat_ready() >= 0 && credits[2] != 0 && !hold_dat && !rng.chance(bubble_pct)) begin
        gl_tb_beat beat = dat_q[dat_ready()];
        dat_q.delete(dat_ready());
        dat_slot.delete(beat.due);
        credits[2]--;
        dat_in_valid_d <= 1'b1;
        dat_in_flit_d  <= beat.flit;
        tb_note(2, $sformatf(
                "home: CompData txn %0d beat %0d grant %s error %0d",
                beat.flit.txn,
                beat.flit.beat,
                state_name(
                    beat.flit.grant
                ),
                beat.flit.error
                ));
        // an error fill counts from its first flagged beat, since no load can see it earlier
        if (beat.first_error) gl_ref_error_fill(64'(beat.line), 64'(cycle + 1));
        // every beat from the first flagged one on, so the model counts from the fill's last beat
        if (beat.error_seen) gl_ref_st_drop_line(64'(beat.line), 64'(cycle + 1));
        if (!beat.last && !beat.flit.error) begin
          if (!copies_granted.exists(beat.line)) copies_granted[beat.line] = 0;
          copies_granted[beat.line]++;
        end
        if (beat.last) begin
          if (!beat.flit.error) last_beat_cycle[beat.line].push_back(cycle + 1);
          gl_ref_msg_arm(MsgReadAck, int'(beat.flit.txn), 64'(cycle + 1));
          data_sent(int'(beat.flit.txn));
          dut_fills++;
          fill_latency_hist[(cycle+1-beat.accept>63)?63 : cycle+1-beat.accept]++;
          if (first_fill_cycle == 0) first_fill_cycle = cycle + 1;
          last_fill_cycle = cycle + 1;
        end
      end else if (dat_ready() < 0 && stray_dat.size() != 0 && credits[2] != 0) begin
        credits[2]--;
        dat_in_valid_d <= 1'b1;
        dat_in_flit_d  <= stray_dat.pop_front();
        strays_sent++;
        stray_arrival = cycle + 1;
      end
    end
  endtask

endmodule
