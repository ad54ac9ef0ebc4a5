// Shared testbench types, random streams, error counting and the reference model's DPI calls.
package gl_tb_pkg;
  import gl_pkg::*;

  // AGENTS
  localparam int unsigned MaxPeers = 3;
  localparam int unsigned MaxAgents = MaxPeers + 1;  // agent 0 is the cache under test
  localparam int unsigned LqSize = 64;
  localparam int unsigned LrHoldMax = 12;  // CONTROL.LR_HOLD limit and reset value
  // A store that transfers FillErrorBound cycles or more after the last beat of an error fill of
  // its line is performed, and a load whose request transfers that late gets no ERROR from the
  // fill. An atomic whose request transfers FillErrorAtomicLead cycles before that beat, or later,
  // gets no ERROR from it.
  localparam int unsigned FillErrorBound = 3;
  localparam int unsigned FillErrorAtomicLead = 2;

  typedef logic [LineBits-1:0] line_data_t;

  // REFERENCE MODEL
  import "DPI-C" function void gl_ref_init(
    input int agents,
    input int verbosity
  );
  import "DPI-C" function void gl_ref_version(
    input longint                line,
    input bit     [LineBits-1:0] data,
    input longint                cycle
  );
  import "DPI-C" function int gl_ref_check_copy(
    input int                    agent,
    input longint                line,
    input bit     [LineBits-1:0] data,
    input longint                cycle
  );
  import "DPI-C" function void gl_ref_state(
    input int     agent,
    input longint line,
    input int     state,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_error_fill(
    input longint line,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_ld_issue(
    input int     port,
    input int     id,
    input longint line,
    input int     offset,
    input int     size,
    input int     sign,
    input int     cancel,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_ld_kill(
    input int     id,
    input int     every_younger,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_ld_forget(input int id);
  import "DPI-C" function void gl_ref_ld_reset(input longint cycle);
  import "DPI-C" function int gl_ref_ld_rsp(
    input int     port,
    input int     id,
    input int     status,
    input longint value,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_msg_open(
    input int     kind,
    input int     key,
    input int     count,
    input int     armed,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_msg_arm(
    input int     kind,
    input int     key,
    input longint cycle
  );
  import "DPI-C" function int gl_ref_msg_close(
    input int     kind,
    input int     key,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_msg_drop_all();
  import "DPI-C" function int gl_ref_final(
    input longint cycle,
    input int     complete
  );
  import "DPI-C" function int gl_ref_errors();
  import "DPI-C" function int gl_ref_st_offer(
    input longint line,
    input int     word,
    input int     mask,
    input longint data
  );
  import "DPI-C" function void gl_ref_st_transfer(
    input longint line,
    input int     index,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_st_empty(input longint cycle);
  import "DPI-C" function longint gl_ref_fresh(
    input longint line,
    input int     word,
    input longint value
  );
  import "DPI-C" function int gl_ref_cache_data(
    input longint                line,
    input bit     [LineBits-1:0] data,
    input longint                cycle
  );
  import "DPI-C" function int gl_ref_cache_clean(
    input longint line,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_fill_error_bound(
    input int cycles,
    input int atomic_lead
  );
  import "DPI-C" function void gl_ref_st_drop_line(
    input longint line,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_st_reset(input longint cycle);
  import "DPI-C" function int gl_ref_st_covers(
    input int     id,
    input longint cycle
  );

  import "DPI-C" function int gl_ref_cache_data_since(
    input longint                line,
    input bit     [LineBits-1:0] data,
    input longint                cycle,
    input longint                sb_mark,
    input longint                since
  );
  import "DPI-C" function longint gl_ref_performed_mark();
  import "DPI-C" function void gl_ref_amo_request(
    input int     id,
    input int     op,
    input int     dword,
    input longint pa,
    input longint operand,
    input int     hold,
    input longint cycle
  );
  import "DPI-C" function int gl_ref_amo_response(
    input int     id,
    input int     status,
    input longint data,
    input longint cycle
  );
  import "DPI-C" function void gl_ref_amo_reset(input longint cycle);
  import "DPI-C" function void gl_ref_amo_owed(input int owed);
  import "DPI-C" function void gl_ref_line_event(
    input longint line,
    input int     kind,
    input longint cycle
  );
  import "DPI-C" function int gl_ref_flush_done(
    input longint start,
    input longint cycle
  );

  // events on a line that can clear the reservation
  typedef enum int {
    EvSnoopIn   = 0,
    EvSnoopDone = 1,
    EvLeave     = 2,
    EvFetch     = 3,
    EvFlush     = 4,
    EvReset     = 5
  } ref_event_e;

  typedef enum int {
    MsgReadData = 0,
    MsgReadAck  = 1,
    MsgSnpResp  = 2,
    MsgSnpData  = 3,
    MsgWbData   = 4
  } ref_msg_e;

  // CLOCK AND ERRORS
  longint unsigned cycle;
  int unsigned tb_errors;
  int unsigned verbosity;

  function automatic void tb_error(string text);
    tb_errors++;
    if (tb_errors <= 50) $display("[tb] ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void tb_note(int unsigned level, string text);
    if (verbosity >= level) $display("[tb] cycle %0d: %s", cycle, text);
  endfunction

  // RANDOM STREAMS
  // Each stream is its own xorshift, so the load program does not depend on how many numbers
  // the bubble stream drew, which keeps transfer equivalence runs comparable.
  class gl_tb_rng;
    longint unsigned s;

    function new(longint unsigned seed, int unsigned stream);
      s = seed * 64'h9E37_79B9_7F4A_7C15 + 64'(stream) * 64'hBF58_476D_1CE4_E5B9 + 1;
      repeat (8) void'(next());
    endfunction

    function longint unsigned next();
      s ^= s << 13;
      s ^= s >> 7;
      s ^= s << 17;
      return s;
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return int'(next() % 64'(bound));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function line_data_t line_bits();
      line_data_t value;
      for (int i = 0; i < LineBits / 64; i++) value[i*64+:64] = next();
      return value;
    endfunction
  endclass

  // initial memory contents, a pure function of the line address
  function automatic line_data_t initial_line(logic [LineW-1:0] line);
    line_data_t value;
    longint unsigned h;
    h = 64'(line) * 64'hD6E8_FEB8_6659_FD93 + 64'h1234_5678;
    for (int i = 0; i < LineBits / 64; i++) begin
      h ^= h >> 29;
      h *= 64'hBF58_476D_1CE4_E5B9;
      h ^= h >> 32;
      value[i*64+:64] = h;
    end
    return value;
  endfunction

  // every line a test touches enters the reference model with its initial value
  bit known_lines[logic [LineW-1:0]];

  function automatic void ensure_line(logic [LineW-1:0] line);
    if (known_lines.exists(line)) return;
    known_lines[line] = 1'b1;
    gl_ref_version(64'(line), initial_line(line), 64'(0));
  endfunction

  // copies of a line granted to the cache and notices of copies that left, since the last reset
  int unsigned copies_granted[logic [LineW-1:0]];
  int unsigned copies_noticed[logic [LineW-1:0]];

  // A response carrying data of a line must transfer before the notice of the copy it read, so
  // once every granted copy has been noticed no OK response for the line may follow.
  function automatic void check_copy_live(logic [LineW-1:0] line, int id);
    int unsigned granted = copies_granted.exists(line) ? copies_granted[line] : 0;
    int unsigned noticed = copies_noticed.exists(line) ? copies_noticed[line] : 0;
    if (granted <= noticed)
      tb_error($sformatf(
               "load id %0d answered OK for line %h after the notice of its last copy (%0d granted, %0d noticed)",
               id,
               line,
               granted,
               noticed
               ));
  endfunction

  // TRANSACTION-LEVEL MESSAGES BETWEEN HOME AND PEERS
  typedef enum int {
    TlReadShared,
    TlReadUnique,
    TlUpgrade,
    TlWriteBack,
    TlWriteClean,
    TlEvict,
    TlSnpResp,
    TlCompAck,
    TlWbData,
    TlSnoop,
    TlCompData,
    TlComp,
    TlWbGo,
    TlWbStale
  } tl_kind_e;

  class gl_tb_msg;
    tl_kind_e                    kind;
    int                          agent;
    logic            [LineW-1:0] line;
    int                          id;  // cache txn, snoop id
    gl_snp_op_e                  snp_op;
    gl_moesi_e                   state;  // grant, or final state of a SnpResp
    bit                          has_data;
    line_data_t                  data;
    bit                          error;
    bit                          crit_beat;
    longint unsigned             due;
  endclass

  // in-order delay line
  class gl_tb_pipe;
    gl_tb_msg        q        [$];
    longint unsigned last_due;

    function void push(gl_tb_msg msg, int unsigned delay);
      msg.due = cycle + 64'(delay);
      if (msg.due < last_due) msg.due = last_due;
      last_due = msg.due;
      q.push_back(msg);
    endfunction

    function gl_tb_msg pop_due();
      gl_tb_msg msg;
      if (q.size() == 0 || q[0].due > cycle) return null;
      msg = q.pop_front();
      return msg;
    endfunction
  endclass

  function automatic string state_name(gl_moesi_e state);
    case (state)
      MoesiI:  return "I";
      MoesiS:  return "S";
      MoesiE:  return "E";
      MoesiO:  return "O";
      MoesiM:  return "M";
      default: return "?";
    endcase
  endfunction

  // one atomic of the core, from its offer to its response
  class gl_tb_amo_item;
    gl_amo_req_t     req;
    longint unsigned offered;
    longint unsigned sent;  // request transfer, 0 before it
    longint unsigned answered;
    gl_amo_rsp_t     rsp;
    bit              done;
    bit              lost;  // a reset took it with no response
    int              bad;  // reference model errors found at its response
  endclass

  // PEER CACHE
  // A transaction-level cache that loads, stores and evicts few lines, answers snoops by the
  // protocol's rules and checks every copy it holds against the reference model.
  class gl_tb_peer;
    int agent;
    gl_tb_rng rng;
    gl_tb_pipe to_home;
    gl_moesi_e state[logic [LineW-1:0]];
    line_data_t data[logic [LineW-1:0]];
    bit pending[logic [LineW-1:0]];  // read or upgrade open
    bit wb_open[logic [LineW-1:0]];  // victim waiting for WbGo or WbStale
    bit wb_stale[logic [LineW-1:0]];
    line_data_t wb_data[logic [LineW-1:0]];
    logic [LineW-1:0] pool[$];
    int unsigned active_pct;
    int unsigned load_pct;
    int unsigned store_pct;  // the rest of the choices evict
    int unsigned max_open;
    int unsigned num_open;
    int unsigned max_delay;
    longint unsigned stores;
    longint unsigned loads;

    // LR/SC lock loop on one word: taken while bit 0 is set
    bit lock_mode;
    logic [LineW-1:0] lock_line;
    logic [2:0] lock_word;
    int unsigned lock_wait;  // cycles between the peer's LR and its SC
    int unsigned lock_keep;  // cycles the lock is held
    bit lock_held;
    bit lock_reserved;
    bit lock_stop;  // let the lock go and take it no more
    longint unsigned lock_due;
    longint unsigned lock_acquired;
    longint unsigned lock_sc_failed;

    function new(int agent_index, longint unsigned seed, gl_tb_pipe pipe);
      agent = agent_index;
      rng = new(seed, 100 + agent_index);
      to_home = pipe;
      active_pct = 20;
      load_pct = 40;
      store_pct = 35;
      max_open = 3;
      max_delay = 4;
    endfunction

    function gl_moesi_e get_state(logic [LineW-1:0] line);
      if (!state.exists(line)) return MoesiI;
      return state[line];
    endfunction

    function void set_state(logic [LineW-1:0] line, gl_moesi_e value);
      state[line] = value;
      gl_ref_state(agent, 64'(line), int'(value), 64'(cycle));
    endfunction

    function void send(tl_kind_e kind, logic [LineW-1:0] line, bit has_data, line_data_t value);
      gl_tb_msg msg = new;
      msg.kind = kind;
      msg.agent = agent;
      msg.line = line;
      msg.has_data = has_data;
      msg.data = value;
      tb_note(3, $sformatf("peer %0d sends %0d for line %h", agent, int'(kind), line));
      to_home.push(msg, 1 + rng.below(max_delay));
    endfunction

    // a store to a line held in E or M
    function bit write(logic [LineW-1:0] line);
      gl_moesi_e   now = get_state(line);
      int unsigned word = rng.below(8);
      if (now != MoesiM && now != MoesiE) return 1'b0;
      void'(gl_ref_check_copy(agent, 64'(line), data[line], 64'(cycle)));
      data[line][word*64+:64] = gl_ref_fresh(64'(line), int'(word), rng.next());
      if (now == MoesiE) set_state(line, MoesiM);
      gl_ref_version(64'(line), data[line], 64'(cycle));
      stores++;
      return 1'b1;
    endfunction

    // a fresh word for the lock with bit 0 as given
    function logic [63:0] lock_value(bit taken);
      logic [63:0] value;
      do
      value = gl_ref_fresh(64'(lock_line), int'(lock_word), rng.next());
      while (value[0] != taken);
      return value;
    endfunction

    function void write_word(logic [LineW-1:0] line, logic [2:0] word, logic [63:0] value);
      void'(gl_ref_check_copy(agent, 64'(line), data[line], 64'(cycle)));
      data[line][word*64+:64] = value;
      if (get_state(line) == MoesiE) set_state(line, MoesiM);
      gl_ref_version(64'(line), data[line], 64'(cycle));
      stores++;
    endfunction

    // One step of the lock loop. The LR is the moment the peer holds the line unique and sees the
    // lock free, and the SC succeeds only if the line stayed unique for the whole wait.
    function void lock_step();
      gl_moesi_e now = get_state(lock_line);
      bit unique_held = now == MoesiE || now == MoesiM;
      if (pending.exists(lock_line) || wb_open.exists(lock_line) || cycle < lock_due) return;
      if (!unique_held) begin
        if (lock_stop && !lock_held) return;
        if (lock_reserved) lock_sc_failed++;
        lock_reserved = 1'b0;
        if (num_open < max_open) begin
          pending[lock_line] = 1'b1;
          num_open++;
          send(now == MoesiI ? TlReadUnique : TlUpgrade, lock_line, 1'b0, '0);
        end
        return;
      end
      if (lock_held) begin
        write_word(lock_line, lock_word, lock_value(1'b0));
        lock_held = 1'b0;
        lock_due  = cycle + 1 + rng.below(4 * lock_keep + 1);
      end else if (lock_stop) begin
        lock_reserved = 1'b0;
      end else if (!lock_reserved) begin
        if (data[lock_line][lock_word*64] == 1'b0) begin
          lock_reserved = 1'b1;
          lock_due = cycle + lock_wait;
        end else begin
          lock_due = cycle + 1 + rng.below(lock_keep + 1);
        end
      end else begin
        lock_reserved = 1'b0;
        write_word(lock_line, lock_word, lock_value(1'b1));
        lock_held = 1'b1;
        lock_acquired++;
        lock_due = cycle + 1 + rng.below(lock_keep + 1);
      end
    endfunction

    // one cycle of traffic
    function void step();
      logic [LineW-1:0] line;
      gl_moesi_e now;
      int unsigned choice;
      if (lock_mode) begin
        lock_step();
        return;
      end
      if (pool.size() == 0 || !rng.chance(active_pct)) return;
      line = pool[rng.below(pool.size())];
      if (pending.exists(line) || wb_open.exists(line)) return;
      now = get_state(line);
      choice = rng.below(100);

      // load: a held copy must be the latest value
      if (choice < load_pct) begin
        if (now != MoesiI) begin
          void'(gl_ref_check_copy(agent, 64'(line), data[line], 64'(cycle)));
          loads++;
        end else if (num_open < max_open) begin
          pending[line] = 1'b1;
          num_open++;
          send(TlReadShared, line, 1'b0, '0);
        end

        // store
      end else if (choice < load_pct + store_pct) begin
        if (now == MoesiM || now == MoesiE) begin
          void'(write(line));
        end else if (num_open < max_open) begin
          pending[line] = 1'b1;
          num_open++;
          send((now == MoesiI) ? TlReadUnique : TlUpgrade, line, 1'b0, '0);
        end

        // eviction
      end else if (now == MoesiS || now == MoesiE) begin
        set_state(line, MoesiI);
        send(TlEvict, line, 1'b0, '0);
      end else if (now == MoesiM || now == MoesiO) begin
        wb_open[line]  = 1'b1;
        wb_stale[line] = 1'b0;
        wb_data[line]  = data[line];
        set_state(line, MoesiI);
        send(TlWriteBack, line, 1'b0, '0);
      end
    endfunction

    // messages from the home
    function void receive(gl_tb_msg msg);
      gl_moesi_e now = get_state(msg.line);
      tb_note(
          3, $sformatf(
          "peer %0d gets %0d for line %h in %s", agent, int'(msg.kind), msg.line, state_name(now)));
      case (msg.kind)
        TlSnoop: begin
          gl_tb_msg rsp = new;
          rsp.kind = TlSnpResp;
          rsp.agent = agent;
          rsp.line = msg.line;
          rsp.id = msg.id;
          rsp.state = MoesiI;
          rsp.has_data = 1'b0;
          if (wb_open.exists(msg.line) && !wb_stale[msg.line]) begin
            rsp.has_data = 1'b1;
            rsp.data = wb_data[msg.line];
            wb_stale[msg.line] = 1'b1;
          end else if (now != MoesiI) begin
            case (msg.snp_op)
              SnpShared: begin
                if (now == MoesiM || now == MoesiO) begin
                  rsp.state = MoesiO;
                  rsp.has_data = 1'b1;
                  rsp.data = data[msg.line];
                end else begin
                  rsp.state = MoesiS;
                end
              end
              SnpUnique: begin
                if (now == MoesiM || now == MoesiO) begin
                  rsp.has_data = 1'b1;
                  rsp.data = data[msg.line];
                end
              end
              default: ;
            endcase
            if (rsp.state != now) set_state(msg.line, rsp.state);
          end
          to_home.push(rsp, 1 + rng.below(max_delay));
        end
        TlCompData: begin
          pending.delete(msg.line);
          num_open--;
          if (!msg.error) begin
            data[msg.line] = msg.data;
            set_state(msg.line, msg.state);
            void'(gl_ref_check_copy(agent, 64'(msg.line), data[msg.line], 64'(cycle)));
          end
          send(TlCompAck, msg.line, 1'b0, '0);
        end
        TlComp: begin
          pending.delete(msg.line);
          num_open--;
          if (now != MoesiS && now != MoesiO)
            tb_error($sformatf(
                     "peer %0d got Comp for line %h in state %s", agent, msg.line, state_name(now)
                     ));
          set_state(msg.line, MoesiM);
          send(TlCompAck, msg.line, 1'b0, '0);
        end
        TlWbGo: begin
          if (!wb_open.exists(msg.line))
            tb_error($sformatf("peer %0d got WbGo for line %h with no writeback", agent, msg.line));
          else send(TlWbData, msg.line, 1'b1, wb_data[msg.line]);
          wb_open.delete(msg.line);
        end
        TlWbStale: begin
          if (!wb_open.exists(msg.line))
            tb_error($sformatf("peer %0d got WbStale for line %h with no writeback", agent, msg.line
                     ));
          wb_open.delete(msg.line);
        end
        default: tb_error($sformatf("peer %0d got message %0d", agent, int'(msg.kind)));
      endcase
    endfunction

    function bit idle();
      return num_open == 0 && wb_open.size() == 0;
    endfunction
  endclass

endpackage
