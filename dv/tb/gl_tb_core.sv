// Core model: load queue with re-issue and kills, TLB beats and the load response sinks.
module gl_tb_core
  import gl_pkg::*;
  import gl_tb_pkg::*;
#(
  parameter gl_cfg_t     Cfg      = GlCfgLarge,
  parameter int unsigned NumPipes = Cfg.NumLdPipes
) (
  input logic clk_i,
  input logic dut_rst_ni,

  output logic        [NumPipes-1:0] ld_req_valid_o,
  output gl_ld_req_t  [NumPipes-1:0] ld_req_o,
  input  logic        [NumPipes-1:0] ld_req_stop_i,
  output logic        [NumPipes-1:0] ld_pa_valid_o,
  output gl_ld_pa_t   [NumPipes-1:0] ld_pa_o,
  input  logic        [NumPipes-1:0] ld_pa_stop_i,
  input  logic        [NumPipes-1:0] ld_rsp_valid_i,
  input  gl_ld_rsp_t  [NumPipes-1:0] ld_rsp_i,
  output logic        [NumPipes-1:0] ld_rsp_stop_o,
  output logic                       ld_kill_valid_o,
  output gl_ld_kill_t                ld_kill_o
);

  // LOAD QUEUE ENTRY
  typedef enum int {
    LdFree,
    LdWait,     // allocated, waiting to be (re)issued
    LdOffered,
    LdFlight
  } ld_state_e;

  class gl_tb_load;
    ld_state_e                   state;
    int                          id;
    longint unsigned             seq;
    int                          port;
    logic            [LineW-1:0] line;
    logic            [      2:0] offset;
    logic            [      2:0] word;
    gl_size_e                    size;
    bit                          sign;
    bit                          cancel;  // this attempt's PA beat is a cancel
    int unsigned                 pa_delay;  // extra cycles before the PA beat
    int                          kill_after;  // kill this many cycles after transfer, -1 never
    int unsigned                 rsp_hold;  // cycles the core stops responses after transfer
    bit                          kill_younger;
    longint unsigned             ready;
    longint unsigned             transfer;
    int unsigned                 attempts;
    bit                          probe;  // a load to the episode's shared line
    int unsigned                 horizon;  // program stores that come before this load
    int                          after_store;  // store whose transfer it waits for, -1 none
  endclass

  class gl_tb_pa;
    gl_tb_load                  load;
    bit                         cancel;
    logic            [PpnW-1:0] ppn;
    longint unsigned            ready;
  endclass

  // SETTINGS
  longint unsigned seed;
  int unsigned num_loads;
  int unsigned kill_pct;
  int unsigned cancel_pct;
  int unsigned late_pct;
  int unsigned misalign_pct;
  int unsigned bubble_pct;
  int unsigned rsp_stop_pct;
  int unsigned retry_delay;
  int unsigned stall_pct;  // chance per cycle of a long response stall
  string trace_file;
  bit ordered_stores;  // loads and committed stores follow one program order
  int unsigned near_pct;  // chance that a load reads a word one of the last stores wrote
  int unsigned min_bubbles;
  int unsigned min_responses;
  bit smooth;  // the run must have no bubbles at all

  // STATE
  gl_tb_rng plan_rng;  // load program, independent of timing
  gl_tb_rng time_rng;  // bubbles, stops and kills
  gl_tb_load lq[1 << LdIdW];
  gl_tb_load offer[NumPipes];
  bit pa_offered[NumPipes];
  gl_tb_pa pa_q[NumPipes][$];
  int unsigned tail;  // next id, with wrap bit
  longint unsigned next_seq;
  int unsigned in_queue;
  bit was_reset;
  bit kill_drove;
  gl_ld_kill_t kill_sent;
  int unsigned stall_left;
  string results[longint unsigned];

  // STATISTICS
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned retries;
  longint unsigned errors_seen;
  longint unsigned kills;
  longint unsigned killed_loads;
  longint unsigned cancels;
  longint unsigned last_progress;
  longint unsigned first_rsp_cycle;
  longint unsigned last_rsp_cycle;
  longint unsigned latency_hist[16];
  int last_latency;  // of the last OK answer on its first attempt, -1 otherwise

  // CONTROLS FROM THE TOP
  bit traffic;
  bit reset_load_ready;  // a load waits to go in the first cycle after reset
  logic [LineW-1:0] pool[$];  // lines the random program draws from
  logic [LineW-1:0] stream_base;
  int unsigned stream_lines;  // distinct lines of the streaming program, 0 for none
  bit squash;  // pairs of loads to one new line, the first one killed
  bit warm_pool;  // the first loads touch every pool line once, in order
  bit sweep;  // kill sweep episodes, one at a time
  bit sweep_cancel;  // sweep targets take a cancel as their PA beat
  longint unsigned hold_until;
  int unsigned queue_burst;  // loads to one line after every MSHR has a line, 0 for none
  int unsigned follow;  // loads to one line behind a miss to it, 0 for none
  bit same_set;  // the stream steps by one set, so every line falls in one set
  bit paused;  // no new loads are drawn
  bit mshrs_full;  // set by the top while the home holds a read for every MSHR
  logic [LineW-1:0] probe_base;
  logic [LineW-1:0] script_lines[$];  // lines of directed loads, taken ahead of the program
  int script_ports[$];
  int script_offsets[$];  // byte in the line of a directed load, with its size below
  gl_size_e script_sizes[$];
  longint unsigned script_cycles[$];  // no earlier cycle offers a directed request, 0 for none
  int script_ids[$];  // id of a directed load, -1 for the next one in order
  int unsigned script_pa_delays[$];  // extra cycles before a directed load's PA beat
  bit va_remap;  // the TLB maps each page to a virtual page with other bits
  logic [VpnW-1:0] va_pages[logic [PpnW-1:0]];  // virtual page of a physical page, when set

  // DIRECTED KILLS
  typedef struct {
    longint unsigned at;       // cycle the kill is on the port
    int              id;
    bit              younger;
  } planned_kill_t;
  planned_kill_t kill_plan[$];  // in cycle order

  function automatic void plan_kill(longint unsigned at, int id, bit younger);
    planned_kill_t planned;
    if (kill_plan.size() != 0 && kill_plan[$].at >= at)
      tb_error("core: kills planned out of order");
    planned.at = at;
    planned.id = id;
    planned.younger = younger;
    kill_plan.push_back(planned);
  endfunction

  // ORDERED STORES
  int unsigned horizon;  // program stores ahead of the last planned load
  int unsigned stores_scanned;
  int last_store_of[logic [LineW+2:0]];  // youngest store to each word within the horizon
  int unsigned released;  // program stores the store model may offer

  // BUBBLE COUNTS
  typedef enum int {
    ChanRequest,
    ChanPa,
    ChanResponse,
    ChanStore,
    ChanNotice,
    ChanHomeReq,
    ChanHomeSnp,
    ChanHomeRsp,
    ChanHomeDat,
    NumChans
  } chan_e;
  longint unsigned chan_transfers[NumChans];
  longint unsigned chan_bubbles[NumChans];
  longint unsigned dependent_loads;  // answered OK after a store to their word
  longint unsigned covered_loads;  // of those, every byte in stores not yet seen leaving the cache
  bit home_req_waiting;
  bit home_req_arriving;  // a REQ flit reaches an empty receive queue at the next edge
  longint unsigned home_req_head;  // arrival cycle of the oldest unread REQ flit
  bit home_snp_waiting;
  bit home_rsp_waiting;
  bit home_dat_waiting;

  // PROBE RECORD
  bit planned_lines[logic [LineW-1:0]];
  longint unsigned probe_transfers[logic [LineW-1:0]][$];
  longint unsigned probe_hits[logic [LineW-1:0]][$];  // transfers of probes answered OK
  bit probe_offers[logic [LineW-1:0]][longint unsigned];  // cycles a probe waited at a port
  longint unsigned probes_while_full;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("loads=%d", num_loads)) num_loads = 2000;
    if (!$value$plusargs("kill_pct=%d", kill_pct)) kill_pct = 0;
    if (!$value$plusargs("cancel_pct=%d", cancel_pct)) cancel_pct = 0;
    if (!$value$plusargs("late_pct=%d", late_pct)) late_pct = 0;
    if (!$value$plusargs("misalign_pct=%d", misalign_pct)) misalign_pct = 0;
    if (!$value$plusargs("core_bubble_pct=%d", bubble_pct)) bubble_pct = 0;
    if (!$value$plusargs("rsp_stop_pct=%d", rsp_stop_pct)) rsp_stop_pct = 0;
    if (!$value$plusargs("stall_pct=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("trace=%s", trace_file)) trace_file = "";
    va_remap = $test$plusargs("va_remap");
    ordered_stores = $test$plusargs("ordered_stores");
    if (!$value$plusargs("near_pct=%d", near_pct)) near_pct = 0;
    if (!$value$plusargs("min_bubbles=%d", min_bubbles)) min_bubbles = 0;
    if (!$value$plusargs("min_responses=%d", min_responses)) min_responses = 0;
    smooth = $test$plusargs("smooth");
    retry_delay = 4;
    plan_rng = new(seed, 2);
    time_rng = new(seed, 3);
    for (int i = 0; i < (1 << LdIdW); i++) begin
      lq[i] = new;
      lq[i].state = LdFree;
      lq[i].id = i;
    end
    for (int p = 0; p < NumPipes; p++) begin
      offer[p] = null;
      pa_offered[p] = 1'b0;
    end
    tail = 0;
    next_seq = 0;
    traffic = 1'b0;
    stream_lines = 0;
    squash = 1'b0;
    warm_pool = 1'b0;
    sweep = 1'b0;
    if (!$value$plusargs("queue_burst=%d", queue_burst)) queue_burst = 0;
    if (!$value$plusargs("follow=%d", follow)) follow = 0;
    same_set = $test$plusargs("same_set");
    sweep_cancel = $test$plusargs("sweep_cancel");
    paused = 1'b0;
    mshrs_full = 1'b0;
    probe_base = {(LineW - SetW)'(64'h6_0000), SetW'(0)};
    ld_req_valid_o = '0;
    ld_req_o = '0;
    ld_pa_valid_o = '0;
    ld_pa_o = '0;
    ld_rsp_stop_o = '0;
    ld_kill_valid_o = 1'b0;
    ld_kill_o = '0;
  end

  // LOAD PROGRAM
  function automatic int unsigned in_flight();
    int unsigned count = 0;
    for (int i = 0; i < (1 << LdIdW); i++) if (lq[i].state != LdFree) count++;
    return count;
  endfunction

  // oldest live id, to keep the window within half the id space
  function automatic bit window_open();
    int unsigned oldest_distance = 0;
    for (int i = 0; i < (1 << LdIdW); i++) begin
      if (lq[i].state != LdFree) begin
        int unsigned distance = (tail - i) % (1 << LdIdW);
        if (distance > oldest_distance) oldest_distance = distance;
      end
    end
    return oldest_distance < LqSize - 1;
  endfunction

  // every live id and the candidate lie within 64 consecutive positions ending at the tail
  function automatic bit window_holds(int unsigned candidate);
    int unsigned reach = (tail - candidate) % (1 << LdIdW);
    for (int i = 0; i < (1 << LdIdW); i++) begin
      if (lq[i].state != LdFree && (tail - i) % (1 << LdIdW) > reach)
        reach = (tail - i) % (1 << LdIdW);
    end
    return reach <= LqSize;
  endfunction

  function automatic void plan(gl_tb_load load);
    int unsigned roll;
    load.seq = next_seq;
    next_seq++;
    load.probe = 1'b0;
    if (squash) load.line = stream_base + LineW'((load.seq / 2) % stream_lines);
    else if (same_set && stream_lines != 0)
      load.line = stream_base + LineW'(load.seq % stream_lines * NumSets);
    else if (stream_lines != 0) load.line = stream_base + LineW'(load.seq % stream_lines);
    else if (warm_pool && load.seq < pool.size()) load.line = pool[load.seq];
    else load.line = pool[plan_rng.below(pool.size())];
    if (script_lines.size() != 0) load.line = script_lines.pop_front();
    load.size   = gl_size_e'(plan_rng.below(4));
    load.sign   = plan_rng.chance(50);
    load.word   = 3'(plan_rng.below(8));
    load.offset = 3'(plan_rng.below(8));
    if (script_offsets.size() != 0) {load.word, load.offset} = 6'(script_offsets.pop_front());
    if (script_sizes.size() != 0) load.size = script_sizes.pop_front();
    if (!plan_rng.chance(misalign_pct)) begin
      case (load.size)
        SizeH:   load.offset[0] = 1'b0;
        SizeW:   load.offset[1:0] = 2'b00;
        SizeD:   load.offset = 3'b000;
        default: ;
      endcase
    end
    load.port = (NumPipes == 1) ? 0 : int'(plan_rng.below(NumPipes));
    if (script_ports.size() != 0) load.port = script_ports.pop_front() % NumPipes;
    load.cancel = plan_rng.chance(cancel_pct);
    roll = plan_rng.below(100);
    load.pa_delay = (roll < late_pct) ? 1 + plan_rng.below(5) : 0;
    if (script_pa_delays.size() != 0) load.pa_delay = script_pa_delays.pop_front();
    load.kill_after = -1;
    load.kill_younger = 1'b0;
    load.rsp_hold = 0;
    if (plan_rng.chance(kill_pct)) begin
      // mostly the first few cycles, where the pipe stages are, then the miss window
      load.kill_after   = plan_rng.chance(60) ? int'(plan_rng.below(8)) : int'(plan_rng.below(80));
      load.kill_younger = plan_rng.chance(40);
    end
    // Kill sweep, after the pool is warm. Each episode is a leader that hits and may hold
    // its response, so the pipe backs up, and a target right behind it on the same port. The
    // target hits or misses, takes its PA beat on time or late and is killed 0 to 15 cycles
    // after its transfer, which places the kill in every stage, the response buffer and the
    // MSHR.
    if (sweep && load.seq >= pool.size()) begin
      longint unsigned step = load.seq - pool.size();
      longint unsigned episode = step / 2;
      load.port = int'(episode % NumPipes);
      load.cancel = 1'b0;
      load.kill_after = -1;
      load.pa_delay = 0;
      load.rsp_hold = 0;
      if (step % 2 == 0) begin
        load.line = pool[episode%pool.size()];
        load.rsp_hold = (episode / NumPipes % 2 == 1) ? 8 : 0;
      end else begin
        if (episode / NumPipes / 2 % 2 == 1) load.line = stream_base + LineW'(episode);
        else load.line = pool[(episode+1)%pool.size()];
        load.pa_delay = int'(episode / NumPipes / 4 % 4);
        load.kill_after = int'(episode / NumPipes / 16 % 16);
        load.kill_younger = (episode / NumPipes / 256 % 2 == 1);
      end
    end

    if (sweep && sweep_cancel && load.seq >= pool.size() && (load.seq - pool.size()) % 2 == 1)
      load.cancel = 1'b1;

    // Queued misses: one line per MSHR, then a burst of loads to one more line, which finds
    // every MSHR busy.
    if (queue_burst != 0) begin
      longint unsigned length = Cfg.NumMshr + queue_burst;
      longint unsigned episode = load.seq / length;
      longint unsigned position = load.seq % length;
      load.kill_after = -1;
      load.cancel = 1'b0;
      load.pa_delay = 0;
      if (position < Cfg.NumMshr) begin
        load.line = stream_base + LineW'(episode * Cfg.NumMshr + position);
      end else begin
        load.line  = probe_base + LineW'(episode);
        load.probe = 1'b1;
      end
    end

    // Fill followers: a miss to a new line, then loads to it on every cycle until it is done.
    if (follow != 0) begin
      load.kill_after = -1;
      load.cancel = 1'b0;
      load.pa_delay = 0;
      load.line = probe_base + LineW'(load.seq / (follow + 1));
      load.probe = 1'b1;
    end

    // squash: the first load of each pair misses and is killed while its read is out
    if (squash && load.seq % 2 == 0) begin
      load.kill_after = 4 + int'(plan_rng.below(30));
      load.kill_younger = 1'b0;
      load.cancel = 1'b0;
    end
    load.horizon = 0;
    load.after_store = -1;
    if (ordered_stores) place_in_program(load);
    ensure_line(load.line);
    planned_lines[load.line] = 1'b1;
    load.attempts = 0;
  endfunction

  // A load after a store to its word in the program is sent only once that store has transferred,
  // so it must return the store's bytes. A store after a load to its word is offered only once the
  // load is answered, so the load cannot see it. Every load value is then fixed by the program.
  function automatic void place_in_program(gl_tb_load load);
    int unsigned total;
    int unsigned spread;
    gl_tb_top.u_store.plan_program();
    total  = gl_tb_top.u_store.program_size();
    spread = 4 * total / (num_loads == 0 ? 1 : num_loads);
    if (plan_rng.chance(50)) horizon += plan_rng.below(spread + 1);
    if (horizon > total) horizon = total;
    while (stores_scanned < horizon) begin
      if (gl_tb_top.u_store.program_effective(stores_scanned))
        last_store_of[gl_tb_top.u_store.program_word(stores_scanned)] = int'(stores_scanned);
      stores_scanned++;
    end
    if (horizon != 0 && plan_rng.chance(near_pct)) begin
      int unsigned back = plan_rng.below(horizon < 4 ? horizon : 4);
      logic [LineW+2:0] word = gl_tb_top.u_store.program_word(horizon - 1 - back);
      load.line = word[LineW+2:3];
      load.word = word[2:0];
    end
    load.horizon = horizon;
    if (last_store_of.exists({load.line, load.word}))
      load.after_store = last_store_of[{load.line, load.word}];
  endfunction

  function automatic bit store_seen(gl_tb_load load);
    return load.after_store < 0 || gl_tb_top.u_store.program_sent(load.after_store);
  endfunction

  // Loads not yet planned come after the horizon, so a store inside it waits only for the
  // planned loads to its word that come before it.
  function automatic bit store_free(int unsigned index);
    logic [LineW+2:0] word = gl_tb_top.u_store.program_word(index);
    if (in_queue < num_loads && horizon <= index) return 1'b0;
    for (int i = 0; i < (1 << LdIdW); i++) begin
      if (lq[i].state != LdFree && lq[i].horizon <= index && {lq[i].line, lq[i].word} == word)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned stores_released();
    int unsigned total = gl_tb_top.u_store.program_size();
    while (released < total && store_free(released)) released++;
    return released;
  endfunction

  // a sweep episode starts only when the previous one has left the cache
  function automatic bit episode_open();
    if (paused) return 1'b0;
    if (follow != 0) return next_seq % (follow + 1) != 0 || in_flight() == 0;
    if (!sweep || next_seq < pool.size()) return 1'b1;
    if ((next_seq - pool.size()) % 2 == 1) return 1'b1;
    return in_flight() == 0;
  endfunction

  // A directed load may take the id of a load that was killed. The tail then stays.
  function automatic int unsigned next_slot();
    if (script_ids.size() != 0 && script_ids[0] >= 0) return script_ids[0];
    return tail;
  endfunction

  function automatic gl_tb_load allocate();
    int unsigned slot = next_slot();
    gl_tb_load   load = lq[slot];
    if (load.state != LdFree) return null;
    if (script_ids.size() != 0) void'(script_ids.pop_front());
    plan(load);
    load.state = LdWait;
    load.ready = cycle;
    if (script_cycles.size() != 0) void'(script_cycles.pop_front());
    if (slot == tail) tail = (tail + 1) % (1 << LdIdW);
    return load;
  endfunction

  // VA[27:12] of a line, from the TLB
  function automatic logic [VpnW-1:0] vpn_of(logic [LineW-1:0] line);
    logic [PpnW-1:0] page = line[LineW-1:SetW];
    if (va_pages.exists(page)) return va_pages[page];
    if (va_remap) return line[SetW+:VpnW] ^ 16'h5a3c ^ VpnW'(page >> VpnW);
    return line[SetW+:VpnW];
  endfunction

  function automatic gl_ld_req_t request_of(gl_tb_load load);
    gl_ld_req_t req;
    req.id   = LdIdW'(load.id);
    req.va   = {load.line[SetW-1:0], load.word, load.offset};
    req.vpn  = vpn_of(load.line);
    req.size = load.size;
    req.sign = load.sign;
    return req;
  endfunction

  // RESPONSES
  longint unsigned last_pipe_transfer[NumPipes];

  function automatic bit misaligned(gl_tb_load load);
    return !size_aligned(load.offset, load.size);
  endfunction

  function automatic void on_response(int port, gl_ld_rsp_t rsp);
    gl_tb_load load = lq[rsp.id];
    int bad;
    bit from_stores;
    from_stores = gl_ref_st_covers(int'(rsp.id), 64'(cycle)) != 0;
    bad = gl_ref_ld_rsp(port, int'(rsp.id), int'(rsp.status), 64'(rsp.data), 64'(cycle));
    if (bad == 0) last_progress = cycle;
    tb_note(2, $sformatf(
            "core: port %0d load id %0d line %h status %0d data %h",
            port,
            rsp.id,
            load.line,
            int'(rsp.status),
            rsp.data
            ));
    if (load.state != LdFlight) return;
    if (rsp.status == LdRetry || (rsp.status == LdError && misaligned(load))) begin
      if (load.transfer < last_pipe_transfer[port])
        tb_error($sformatf(
                 "port %0d: RETRY or misaligned ERROR for load id %0d overtook a later request's",
                 port,
                 load.id
                 ));
      last_pipe_transfer[port] = load.transfer;
    end
    if (rsp.status == LdRetry) begin
      retries++;
      load.state = LdWait;
      load.ready = cycle + 1 + time_rng.below(retry_delay);
      if (load.attempts > 5000)
        tb_error($sformatf("load id %0d retried %0d times", load.id, load.attempts));
      return;
    end
    if (rsp.status == LdError) errors_seen++;
    if (rsp.status == LdOk && !from_stores) check_copy_live(load.line, load.id);
    if (rsp.status == LdOk && load.probe) probe_hits[load.line].push_back(load.transfer);
    if (rsp.status == LdOk && load.after_store >= 0) dependent_loads++;
    if (rsp.status == LdOk && load.after_store >= 0 && from_stores) covered_loads++;
    answered++;
    last_latency = -1;
    if (load.attempts == 1 && rsp.status == LdOk) begin
      longint unsigned latency = cycle - load.transfer;
      latency_hist[latency>15?15 : latency]++;
      last_latency = int'(latency);
    end
    if (first_rsp_cycle == 0) first_rsp_cycle = cycle;
    last_rsp_cycle = cycle;
    results[load.seq] = $sformatf(
        "%0d %0d %0d %016h",
        load.seq,
        load.port,
        int'(rsp.status),
        (rsp.status == LdOk) ? rsp.data : 64'h0
    );
    load.state = LdFree;
  endfunction

  // KILLS
  function automatic void kill_now(gl_tb_load target);
    kill_drove = 1'b1;
    kill_sent.id = LdIdW'(target.id);
    kill_sent.younger = target.kill_younger;
    kills++;
  endfunction

  function automatic void apply_kill(gl_ld_kill_t kill);
    gl_ref_ld_kill(int'(kill.id), int'(kill.younger), 64'(cycle));
    for (int i = 0; i < (1 << LdIdW); i++) begin
      gl_tb_load load = lq[i];
      if (load.state != LdFlight && load.state != LdWait) continue;
      if (i == int'(kill.id) || (kill.younger && ld_younger(LdIdW'(i), kill.id))) begin
        load.state = LdFree;
        killed_loads++;
        tb_note(2, $sformatf("core: load id %0d killed", i));
      end
    end
  endfunction

  function automatic void drop_all();
    gl_ref_ld_reset(64'(cycle));
    for (int i = 0; i < (1 << LdIdW); i++) lq[i].state = LdFree;
    for (int p = 0; p < NumPipes; p++) begin
      offer[p] = null;
      pa_offered[p] = 1'b0;
      pa_q[p].delete();
      last_pipe_transfer[p] = 0;
    end
  endfunction

  function automatic bit done();
    return in_flight() == 0;
  endfunction

  function automatic bit load_ready(gl_tb_load load, int p);
    return load.state == LdWait && load.port == p && load.ready <= cycle + 1 && store_seen(load);
  endfunction

  function automatic bit new_load_allowed();
    return traffic && in_queue < num_loads && window_open() && lq[next_slot()].state == LdFree &&
        episode_open() && (script_cycles.size() == 0 || script_cycles[0] <= cycle + 1);
  endfunction

  // a request bubble counts only where the port had a load to send
  function automatic bit could_offer(int p);
    for (int i = 0; i < (1 << LdIdW); i++) if (load_ready(lq[i], p)) return 1'b1;
    return new_load_allowed();
  endfunction

  always @(posedge clk_i) step();

  task automatic step();
    gl_tb_load target;

    // CACHE IN RESET
    if (!dut_rst_ni) begin
      if (!was_reset) drop_all();
      was_reset = 1'b1;
      ld_pa_valid_o   <= '0;
      ld_kill_valid_o <= 1'b0;
      kill_drove = 1'b0;
      // a request waits at every port for the first cycle after reset
      for (int p = 0; p < NumPipes; p++) begin
        if (offer[p] == null && reset_load_ready && traffic) begin
          gl_tb_load load = allocate();
          if (load != null) begin
            in_queue++;
            load.port = p;
            load.kill_after = -1;
            load.cancel = 1'b0;
            // a load behind a store it must see stays in the queue
            if (store_seen(load)) begin
              load.state = LdOffered;
              load.attempts++;
              offer[p] = load;
            end
          end
        end
        ld_req_valid_o[p] <= offer[p] != null;
        if (offer[p] != null) ld_req_o[p] <= request_of(offer[p]);
      end
      return;
    end
    was_reset = 1'b0;

    for (int p = 0; p < NumPipes; p++)
      if (ld_req_valid_o[p] && offer[p] != null && offer[p].probe)
        probe_offers[offer[p].line][cycle] = 1'b1;

    // TRANSFERS OF THIS CYCLE
    // A request that transfers in the kill's cycle is covered by it, and a covered response
    // must not transfer in that cycle, so requests go first, then the kill, then responses.
    for (int p = 0; p < NumPipes; p++) begin
      if (ld_req_valid_o[p] && !ld_req_stop_i[p]) begin
        gl_tb_load load = offer[p];
        gl_tb_pa   pa = new;
        load.state = LdFlight;
        load.transfer = cycle;
        issued++;
        chan_transfers[ChanRequest]++;
        if (load.probe) begin
          probe_transfers[load.line].push_back(cycle);
          if (mshrs_full) probes_while_full++;
        end
        gl_ref_ld_issue(p, load.id, 64'(load.line), int'({load.word, load.offset}), int'(load.size),
                        int'(load.sign), int'(load.cancel), 64'(cycle));
        pa.load = load;
        pa.cancel = load.cancel;
        pa.ppn = load.line[LineW-1:SetW];
        pa.ready = cycle + 1 + 64'(load.pa_delay);
        if (load.rsp_hold != 0) hold_until = cycle + 64'(load.rsp_hold);
        pa_q[p].push_back(pa);
        offer[p] = null;
      end
      if (ld_pa_valid_o[p] && !ld_pa_stop_i[p]) begin
        gl_tb_pa pa = pa_q[p].pop_front();
        pa_offered[p] = 1'b0;
        chan_transfers[ChanPa]++;
        if (pa.cancel) begin
          cancels++;
          // the TLB refills and the load goes again with a good PA
          if (pa.load.state == LdFlight) begin
            pa.load.state  = LdWait;
            pa.load.cancel = 1'b0;
            pa.load.ready  = cycle + 2;
          end
        end
      end
    end

    if (kill_drove) apply_kill(kill_sent);
    kill_drove = 1'b0;
    for (int p = 0; p < NumPipes; p++) begin
      if (ld_rsp_valid_i[p] && ld_rsp_stop_o[p]) chan_bubbles[ChanResponse]++;
      if (ld_rsp_valid_i[p] && !ld_rsp_stop_o[p]) chan_transfers[ChanResponse]++;
      if (ld_rsp_valid_i[p] && !ld_rsp_stop_o[p]) on_response(p, ld_rsp_i[p]);
    end

    // KILLS: one a cycle
    ld_kill_valid_o <= 1'b0;
    target = null;
    while (kill_plan.size() != 0 && kill_plan[0].at < cycle + 1) begin
      tb_error($sformatf(
               "core: kill of id %0d planned for cycle %0d was not sent",
               kill_plan[0].id,
               kill_plan[0].at
               ));
      void'(kill_plan.pop_front());
    end
    for (int i = 0; i < (1 << LdIdW); i++) begin
      gl_tb_load load = lq[i];
      if (load.state == LdFlight && load.kill_after >= 0 &&
          cycle + 1 >= load.transfer + 64'(load.kill_after)) begin
        target = load;
        break;
      end
    end
    if (kill_plan.size() != 0 && kill_plan[0].at == cycle + 1) begin
      planned_kill_t planned = kill_plan.pop_front();
      kill_drove = 1'b1;
      kill_sent.id = LdIdW'(planned.id);
      kill_sent.younger = planned.younger;
      kills++;
      ld_kill_valid_o <= 1'b1;
      ld_kill_o <= kill_sent;
    end else if (target != null) begin
      kill_now(target);
      target.kill_after = -1;
      ld_kill_valid_o <= 1'b1;
      ld_kill_o <= kill_sent;
    end else if (kill_pct != 0 && time_rng.chance(2)) begin
      // a request still at the door is covered only if it transfers in the kill's cycle
      int unsigned p = time_rng.below(NumPipes);
      if (offer[p] != null) begin
        kill_drove = 1'b1;
        kill_sent.id = LdIdW'(offer[p].id);
        kill_sent.younger = time_rng.chance(50);
        kills++;
        ld_kill_valid_o <= 1'b1;
        ld_kill_o <= kill_sent;
      end
    end else if (kill_pct != 0 && time_rng.chance(1)) begin
      // an id behind the tail that is not in flight: ignored, or with younger set it still
      // removes every younger load in flight, and it stays within the window of live ids
      int unsigned stray = (tail + (1 << LdIdW) - 1 - time_rng.below(LqSize / 2)) % (1 << LdIdW);
      bit at_door = 1'b0;
      for (int p = 0; p < NumPipes; p++)
      if (offer[p] != null && offer[p].id == int'(stray)) at_door = 1'b1;
      if (lq[stray].state == LdFree && !at_door && window_holds(stray)) begin
        kill_drove = 1'b1;
        kill_sent.id = LdIdW'(stray);
        kill_sent.younger = time_rng.chance(30);
        kills++;
        ld_kill_valid_o <= 1'b1;
        ld_kill_o <= kill_sent;
      end
    end

    // NEW REQUESTS
    for (int p = 0; p < NumPipes; p++) begin
      if (offer[p] != null) continue;
      ld_req_valid_o[p] <= 1'b0;
      if (time_rng.chance(bubble_pct)) begin
        if (could_offer(p)) chan_bubbles[ChanRequest]++;
        continue;
      end
      begin
        gl_tb_load pick = null;
        for (int i = 0; i < (1 << LdIdW); i++) begin
          if (load_ready(lq[i], p)) begin
            if (pick == null || lq[i].seq < pick.seq) pick = lq[i];
          end
        end
        // Loads drawn for another port wait there, so every port can start one a cycle.
        for (int draw = 0; draw < 4 && pick == null; draw++) begin
          gl_tb_load fresh;
          if (!new_load_allowed()) break;
          in_queue++;
          fresh = allocate();
          if (fresh.port == p && store_seen(fresh)) pick = fresh;
        end
        if (pick != null) begin
          pick.state = LdOffered;
          pick.attempts++;
          offer[p] = pick;
          ld_req_valid_o[p] <= 1'b1;
          ld_req_o[p] <= request_of(pick);
        end
      end
    end

    // PA BEATS, in request order per port
    for (int p = 0; p < NumPipes; p++) begin
      if (pa_offered[p]) continue;
      ld_pa_valid_o[p] <= 1'b0;
      if (pa_q[p].size() == 0 || pa_q[p][0].ready > cycle + 1) continue;
      if (time_rng.chance(bubble_pct)) begin
        chan_bubbles[ChanPa]++;
        continue;
      end
      pa_offered[p] = 1'b1;
      ld_pa_valid_o[p] <= 1'b1;
      ld_pa_o[p].cancel <= pa_q[p][0].cancel;
      ld_pa_o[p].ppn <= pa_q[p][0].ppn;
    end

    // RESPONSE BACKPRESSURE
    if (stall_left != 0) stall_left--;
    else if (time_rng.chance(stall_pct)) stall_left = 5 + time_rng.below(20);
    for (int p = 0; p < NumPipes; p++)
      ld_rsp_stop_o[p] <= (stall_left != 0) || (cycle + 1 <= hold_until) || time_rng.chance(
          rsp_stop_pct
      );
  endtask

  // LINK SAMPLES
  // Notices are sampled like the top's notice sink. The home's links have no stop, so a bubble
  // there is a flit that could leave at a rising edge, with a credit held or arriving then, and
  // did not. Whatever the cache sends is stable from the falling edge before.
  always @(negedge clk_i) if (dut_rst_ni) sample_links();

  function automatic void sample_links();
    bit link_up = gl_tb_top.link_req && gl_tb_top.link_ack;
    if (gl_tb_top.evn_valid && gl_tb_top.evn_stop) chan_bubbles[ChanNotice]++;
    if (gl_tb_top.evn_valid && !gl_tb_top.evn_stop) chan_transfers[ChanNotice]++;

    // outcome of the rising edge just passed
    if (home_req_waiting && gl_tb_top.u_home.req_rx_cycle.size() != 0 &&
        gl_tb_top.u_home.req_rx_cycle[0] == home_req_head)
      chan_bubbles[ChanHomeReq]++;
    if (home_req_arriving && gl_tb_top.u_home.req_rx_cycle.size() != 0) chan_bubbles[ChanHomeReq]++;
    if (home_snp_waiting && !gl_tb_top.u_home.snp_valid_d) chan_bubbles[ChanHomeSnp]++;
    if (home_rsp_waiting && !gl_tb_top.u_home.rsp_in_valid_d) chan_bubbles[ChanHomeRsp]++;
    if (home_dat_waiting && !gl_tb_top.u_home.dat_in_valid_d) chan_bubbles[ChanHomeDat]++;
    if (gl_tb_top.u_home.snp_valid_d) chan_transfers[ChanHomeSnp]++;
    if (gl_tb_top.u_home.rsp_in_valid_d) chan_transfers[ChanHomeRsp]++;
    if (gl_tb_top.u_home.dat_in_valid_d) chan_transfers[ChanHomeDat]++;
    if (link_up && gl_tb_top.req_valid) chan_transfers[ChanHomeReq]++;

    // what may leave at the next rising edge
    begin
      bit req_open = link_up && !gl_tb_top.u_home.hold_req && gl_tb_top.u_home.req_hold_until == 0;
      home_req_waiting = req_open && gl_tb_top.u_home.req_rx_cycle.size() != 0;
      home_req_arriving = req_open && gl_tb_top.u_home.req_rx_cycle.size() == 0 &&
          gl_tb_top.req_valid;
      if (home_req_waiting) home_req_head = gl_tb_top.u_home.req_rx_cycle[0];
    end
    home_snp_waiting = link_up && gl_tb_top.u_home.snp_q.size() != 0 &&
        (gl_tb_top.u_home.credits[0] != 0 || gl_tb_top.snp_credit);
    home_rsp_waiting = link_up && gl_tb_top.u_home.rsp_q.size() != 0 &&
        (gl_tb_top.u_home.credits[1] != 0 || gl_tb_top.rsp_in_credit);
    home_dat_waiting = link_up && gl_tb_top.u_home.dat_ready() >= 0 &&
        (gl_tb_top.u_home.credits[2] != 0 || gl_tb_top.dat_in_credit) &&
        !gl_tb_top.u_home.hold_dat;
  endfunction

  function automatic string chan_name(chan_e chan);
    case (chan)
      ChanRequest:  return "request";
      ChanPa:       return "PA";
      ChanResponse: return "response";
      ChanStore:    return "store";
      ChanNotice:   return "notice";
      ChanHomeReq:  return "REQ";
      ChanHomeSnp:  return "SNP";
      ChanHomeRsp:  return "RSP in";
      default:      return "DAT in";
    endcase
  endfunction

  // A load-only program leaves the store channel, SNP and RSP in idle, so only the others must
  // carry enough traffic to show bubbles.
  function automatic bit chan_required(chan_e chan);
    if (ordered_stores) return 1'b1;
    return !(chan inside {ChanStore, ChanHomeSnp, ChanHomeRsp});
  endfunction

  function automatic void check_run();
    string text = "";
    chan_transfers[ChanStore] = gl_tb_top.u_store.transferred;
    chan_bubbles[ChanStore]   = gl_tb_top.u_store.bubbles;
    for (int c = 0; c < NumChans; c++) begin
      string name = chan_name(chan_e'(c));
      longint unsigned count = chan_bubbles[c];
      text = {text, $sformatf(", %s %0d/%0d", name, count, chan_transfers[c])};
      if (smooth && count != 0)
        tb_error($sformatf("%0d bubbles on %s, expected none", count, name));
      if (min_bubbles == 0 || !chan_required(chan_e'(c))) continue;
      if (chan_transfers[c] < 4 * min_bubbles)
        tb_error($sformatf("only %0d transfers on %s to show bubbles", chan_transfers[c], name));
      else if (count < min_bubbles)
        tb_error($sformatf("only %0d bubbles on %s, expected %0d", count, name, min_bubbles));
    end
    $display(
        "[tb] equivalence: %0d final responses, %0d after a store to their word, %0d with every byte in stores not yet written back",
        results.size(), dependent_loads, covered_loads);
    $display("[tb] bubbles/transfers%s", text);
    if (results.size() < min_responses)
      tb_error($sformatf("%0d final responses, expected %0d", results.size(), min_responses));
    if (kill_pct == 0 && results.size() != in_queue)
      tb_error($sformatf("%0d loads drawn but %0d final responses", in_queue, results.size()));
  endfunction

  // line as the home holds it at the end, after the final sweep took every line back
  function automatic line_data_t home_line(logic [LineW-1:0] line);
    if (gl_tb_top.u_home.dir.exists(line)) return gl_tb_top.u_home.dir[line].mem;
    return initial_line(line);
  endfunction

  // response stream per port in program order, for transfer equivalence
  function automatic void write_trace();
    int fd;
    if (trace_file == "") return;
    fd = $fopen(trace_file, "w");
    foreach (results[seq]) $fdisplay(fd, "%s", results[seq]);
    if (ordered_stores)
      foreach (known_lines[line]) $fdisplay(fd, "memory %h %h", line, home_line(line));
    $fclose(fd);
    check_run();
  endfunction

endmodule
