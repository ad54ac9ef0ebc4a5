package gl_st_buf_tb_pkg;
  import gl_pkg::*;

  typedef logic [LineW-1:0] line_t;
  typedef logic [PaW-1:3] wpa_t;
  typedef logic [LineBits-1:0] line_data_t;

  typedef enum {
    SegReady,    // may ask the state pipe
    SegAsked,    // op sent, result due
    SegWaiting,  // target of an MSHR
    SegBackoff,  // StRetry seen
    SegGranted,
    SegLanded,
    SegDropped
  } seg_state_e;

  typedef enum {
    StPending,
    StLanded,
    StLost,
    StMisaligned
  } st_status_e;

  typedef enum {
    Absent,
    Maybe,
    Present
  } presence_e;

  typedef struct {
    longint           t;
    wpa_t             wpa;
    logic [7:0]       mask;
    logic [WordW-1:0] data;
    st_status_e       status;
  } store_rec_t;

  // One store buffer entry as the specification sees it: the stores that
  // merged into it, and where it stands in its drain.
  class st_seg;
    line_t                       line;
    int                          entry          = -1;
    int unsigned                 way;
    longint                      created;
    longint                      granted_at     = -1;
    longint                      landed_at      = -1;
    longint                      dropped_at     = -1;
    longint                      result_at      = -1;
    seg_state_e                  state          = SegReady;
    line_data_t                  data           = '0;
    logic        [LineBytes-1:0] mask           = '0;
    int unsigned                 reads          = 0;
    int unsigned                 store_ids [$];

    function bit open();
      return state inside {SegReady, SegAsked, SegWaiting, SegBackoff};
    endfunction

    function bit resolved();
      return state inside {SegLanded, SegDropped};
    endfunction

    function logic [SetW+WayW-1:0] row();
      return {line[SetW-1:0], WayW'(way)};
    endfunction
  endclass

  class gl_st_buf_model;
    int unsigned num_entries;
    int unsigned keep_cycles = 2;  // a landed entry still forwards this long
    string errors[$];

    store_rec_t stores[$];
    st_seg segs[$];  // live and recently resolved, in age order
    st_seg by_entry[int];  // unresolved entries whose id is known
    int unsigned pending = 0;  // stores neither performed nor dropped
    longint last_resolve = -100;
    longint last_progress = 0;
    int unsigned landed_segs = 0;
    int unsigned dropped_segs = 0;
    int unsigned merged_stores = 0;

    function new(int unsigned num_entries);
      this.num_entries = num_entries;
    endfunction

    function void error(longint n, string msg);
      errors.push_back($sformatf("cycle %0d: %s", n, msg));
    endfunction

    // LOOKUP
    function st_seg youngest(line_t line);
      for (int i = segs.size() - 1; i >= 0; i--) begin
        if (segs[i].line == line && segs[i].state != SegDropped) return segs[i];
      end
      return null;
    endfunction

    function st_seg oldest_unresolved(line_t line);
      foreach (segs[i]) if (segs[i].line == line && !segs[i].resolved()) return segs[i];
      return null;
    endfunction

    function st_seg granted_row(logic [SetW+WayW-1:0] row);
      foreach (segs[i]) begin
        if (segs[i].state == SegGranted && segs[i].row() == row) return segs[i];
      end
      return null;
    endfunction

    // entries that every correct buffer still holds at sample n
    function int unsigned occupied_low(longint n);
      int unsigned count = 0;
      foreach (segs[i]) begin
        if (segs[i].created > n - 1) continue;
        if (segs[i].landed_at >= 0 && segs[i].landed_at <= n - 1) continue;
        if (segs[i].dropped_at >= 0 && segs[i].dropped_at <= n - 1) continue;
        count++;
      end
      return count;
    endfunction

    // entries that a correct buffer may still hold at sample n
    function int unsigned occupied_high(longint n);
      int unsigned count = 0;
      foreach (segs[i]) begin
        if (segs[i].created > n - 1) continue;
        if (segs[i].landed_at >= 0 && segs[i].landed_at + keep_cycles + 1 < n) continue;
        if (segs[i].dropped_at >= 0 && segs[i].dropped_at + 2 < n) continue;
        count++;
      end
      return count;
    endfunction

    function int unsigned granted_count();
      int unsigned count = 0;
      foreach (segs[i]) if (segs[i].state == SegGranted) count++;
      return count;
    endfunction

    function presence_e presence(st_seg seg, longint n);
      if (seg.created > n - 1) return Absent;
      if (seg.landed_at >= 0) begin
        if (n <= seg.landed_at) return Present;
        if (n <= seg.landed_at + keep_cycles) return Present;
        return Absent;
      end
      if (seg.dropped_at >= 0) begin
        if (n <= seg.dropped_at) return Present;
        if (n == seg.dropped_at + 1) return Maybe;
        return Absent;
      end
      return Present;
    endfunction

    // CORE STORES
    // Returns 1 for a misaligned store, which the caller expects on err_misaligned.
    function bit store(longint n, gl_st_req_t req);
      store_rec_t  rec;
      st_seg       seg;
      line_t       line;
      int unsigned word;
      rec.t = n;
      rec.wpa = req.wpa;
      rec.mask = req.mask;
      rec.data = req.data;
      last_progress = n;
      if (!st_mask_aligned(req.mask)) begin
        rec.status = StMisaligned;
        stores.push_back(rec);
        last_resolve = n;
        return 1;
      end
      rec.status = StPending;
      stores.push_back(rec);
      pending++;

      line = req.wpa[PaW-1:OffW];
      word = req.wpa[OffW-1:3];
      seg  = youngest(line);
      if (seg == null || !seg.open()) begin
        if (occupied_low(n) >= num_entries) begin
          error(n, $sformatf("store to line %h accepted with no free entry", line));
        end
        seg = new();
        seg.line = line;
        seg.created = n;
        segs.push_back(seg);
      end else begin
        merged_stores++;
      end
      for (int b = 0; b < 8; b++) begin
        if (req.mask[b]) begin
          seg.data[(word*8+b)*8+:8] = req.data[b*8+:8];
          seg.mask[word*8+b] = 1'b1;
        end
      end
      seg.store_ids.push_back(stores.size() - 1);
      return 0;
    endfunction

    // STATE PIPE
    function void op(longint n, line_t line, int entry);
      st_seg seg = oldest_unresolved(line);
      if (entry >= int'(num_entries)) begin
        error(n, $sformatf("op for entry %0d of %0d", entry, num_entries));
        return;
      end
      if (seg == null) begin
        error(n, $sformatf("op for entry %0d, line %h, which holds no store", entry, line));
        return;
      end
      if (by_entry.exists(entry) && by_entry[entry] != seg) begin
        if (by_entry[entry].line != line) begin
          error(n, $sformatf(
                "op for entry %0d names line %h, the entry holds %h",
                entry,
                line,
                by_entry[entry].line
                ));
        end else begin
          error(
              n, $sformatf(
              "op for entry %0d of line %h while an older entry of the line is present", entry, line
              ));
        end
        return;
      end
      if (seg.entry >= 0 && seg.entry != entry) begin
        error(n, $sformatf(
              "op for entry %0d of line %h while older entry %0d of the line is present",
              entry,
              line,
              seg.entry
              ));
        return;
      end
      seg.entry = entry;
      by_entry[entry] = seg;
      case (seg.state)
        SegReady: ;
        SegBackoff: begin
          if (n <= seg.result_at + 1)
            error(n, $sformatf("entry %0d asks again right after StRetry", entry));
        end
        SegAsked: error(n, $sformatf("second op for entry %0d before its result", entry));
        SegWaiting: error(n, $sformatf("op for entry %0d before its MSHR wake", entry));
        default: error(n, $sformatf("op for entry %0d in state %s", entry, seg.state.name()));
      endcase
      seg.state = SegAsked;
    endfunction

    function void result(longint n, int entry, gl_st_res_kind_e kind, int unsigned way);
      st_seg seg;
      if (!by_entry.exists(entry)) begin
        error(n, $sformatf("testbench: result for unknown entry %0d", entry));
        return;
      end
      seg = by_entry[entry];
      seg.result_at = n;
      case (kind)
        StGrant: begin
          seg.state = SegGranted;
          seg.granted_at = n;
          seg.way = way;
        end
        StWait:  seg.state = SegWaiting;
        default: seg.state = SegBackoff;
      endcase
    endfunction

    // the install of the entry's miss grants it in place of the wake
    function void install_grant(longint n, int entry, int unsigned way);
      st_seg seg;
      if (!by_entry.exists(entry) || by_entry[entry].state != SegWaiting) begin
        error(n, $sformatf("install grant for entry %0d that does not wait", entry));
        return;
      end
      seg = by_entry[entry];
      seg.result_at = n;
      seg.state = SegGranted;
      seg.granted_at = n;
      seg.way = way;
    endfunction

    function int unsigned asked_count();
      int unsigned count = 0;
      foreach (segs[i]) if (segs[i].state == SegAsked) count++;
      return count;
    endfunction

    function int unsigned waiting_count();
      int unsigned count = 0;
      foreach (segs[i]) if (segs[i].state == SegWaiting) count++;
      return count;
    endfunction

    function void wake(longint n, int entry);
      if (!by_entry.exists(entry) || by_entry[entry].state != SegWaiting) begin
        error(n, $sformatf("testbench: wake for entry %0d that does not wait", entry));
        return;
      end
      by_entry[entry].state = SegReady;
    endfunction

    // returns the line whose stores are lost
    function line_t wake_err(longint n, int entry);
      st_seg seg;
      if (!by_entry.exists(entry) || by_entry[entry].state != SegWaiting) begin
        error(n, $sformatf("testbench: error wake for entry %0d that does not wait", entry));
        return '0;
      end
      seg = by_entry[entry];
      seg.state = SegDropped;
      seg.dropped_at = n;
      by_entry.delete(entry);
      foreach (seg.store_ids[i]) begin
        stores[seg.store_ids[i]].status = StLost;
        pending--;
      end
      last_resolve  = n;
      last_progress = n;
      dropped_segs++;
      return seg.line;
    endfunction

    // DATA ARRAY
    function void bank(longint n, bit write, logic [SetW+WayW-1:0] row, logic [NumBanks-1:0] sel,
                       logic [NumBanks-1:0][WordW-1:0] wdata, line_data_t current);
      st_seg seg = granted_row(row);
      logic [NumBanks-1:0] any_bytes;
      logic [NumBanks-1:0] partial;
      if (seg == null) begin
        error(n, $sformatf(
              "bank %s of row %h, which no granted entry owns", write ? "write" : "read", row));
        return;
      end
      for (int w = 0; w < NumBanks; w++) begin
        any_bytes[w] = |seg.mask[w*8+:8];
        partial[w]   = any_bytes[w] && !(&seg.mask[w*8+:8]);
      end
      if (!write) begin
        seg.reads++;
        if (partial == '0)
          error(n, $sformatf("entry %0d reads although every word is full", seg.entry));
        else if (sel != partial) begin
          error(n, $sformatf(
                "entry %0d reads banks %b, its partial words are %b", seg.entry, sel, partial));
        end
        if (seg.reads > 1)
          error(n, $sformatf("entry %0d reads its row %0d times", seg.entry, seg.reads));
        return;
      end

      if (sel != any_bytes) begin
        error(n, $sformatf(
              "entry %0d writes banks %b, its written words are %b", seg.entry, sel, any_bytes));
      end
      if (partial != '0 && seg.reads == 0)
        error(n, $sformatf("entry %0d writes before it reads", seg.entry));
      for (int w = 0; w < NumBanks; w++) begin
        logic [WordW-1:0] expect_word = current[w*WordW+:WordW];
        if (!sel[w]) continue;
        for (int b = 0; b < 8; b++) begin
          if (seg.mask[w*8+b]) expect_word[b*8+:8] = seg.data[(w*8+b)*8+:8];
        end
        if (wdata[w] != expect_word) begin
          error(n, $sformatf(
                "entry %0d line %h word %0d: wrote %h, expected %h",
                seg.entry,
                seg.line,
                w,
                wdata[w],
                expect_word
                ));
        end
      end
      seg.state = SegLanded;
      seg.landed_at = n;
      if (seg.entry >= 0) by_entry.delete(seg.entry);
      foreach (seg.store_ids[i]) begin
        stores[seg.store_ids[i]].status = StLanded;
        pending--;
      end
      last_resolve  = n;
      last_progress = n;
      landed_segs++;
    endfunction

    // FORWARDING
    function void forward(longint n, int pipe, wpa_t wpa, logic [7:0] mask, logic [WordW-1:0] data);
      line_t line = wpa[PaW-1:OffW];
      int unsigned word = wpa[OffW-1:3];
      for (int b = 0; b < 8; b++) begin
        bit may = 0;
        bit must = 0;
        bit match = 0;
        logic [7:0] value = data[b*8+:8];
        logic [7:0] first = 'x;
        for (int i = segs.size() - 1; i >= 0 && !must; i--) begin
          presence_e here;
          if (segs[i].line != line || !segs[i].mask[word*8+b]) continue;
          here = presence(segs[i], n);
          if (here == Absent) continue;
          if (!may) first = segs[i].data[(word*8+b)*8+:8];
          may = 1;
          if (segs[i].data[(word*8+b)*8+:8] == value) match = 1;
          if (here == Present) must = 1;
        end
        if (mask[b] && !may) begin
          error(n, $sformatf("pipe %0d word %h byte %0d forwarded, no entry holds it", pipe, wpa, b
                ));
        end else if (!mask[b] && must) begin
          error(n, $sformatf(
                "pipe %0d word %h byte %0d not forwarded, expected %h", pipe, wpa, b, first));
        end else if (mask[b] && !match) begin
          error(n, $sformatf(
                "pipe %0d word %h byte %0d forwarded %h, expected %h", pipe, wpa, b, value, first));
        end
      end
    endfunction

    // LOCKS
    function void locks(longint n, logic [NumStLocks-1:0] valid,
                        logic [NumStLocks-1:0][LineW-1:0] lines,
                        logic [NumStLocks-1:0][WayW-1:0] ways);
      foreach (segs[i]) begin
        bit shown = 0;
        if (segs[i].granted_at < 0 || segs[i].granted_at >= n || segs[i].state != SegGranted)
          continue;
        for (int s = 0; s < NumStLocks; s++) begin
          if (valid[s] && lines[s] == segs[i].line && ways[s] == WayW'(segs[i].way)) shown = 1;
        end
        if (!shown) begin
          error(n, $sformatf(
                "entry %0d line %h granted in cycle %0d has no lock",
                segs[i].entry,
                segs[i].line,
                segs[i].granted_at
                ));
        end
      end
      for (int s = 0; s < NumStLocks; s++) begin
        bit owned = 0;
        if (!valid[s]) continue;
        for (int other = s + 1; other < NumStLocks; other++) begin
          if (valid[other] && lines[other] == lines[s])
            error(n, $sformatf("line %h locked twice", lines[s]));
        end
        foreach (segs[i]) begin
          if (segs[i].line != lines[s] || WayW'(segs[i].way) != ways[s]) continue;
          if (segs[i].granted_at < 0 || segs[i].granted_at > n) continue;
          if (segs[i].state == SegGranted || (segs[i].state == SegLanded && segs[i].landed_at >= n - 1))
            owned = 1;
        end
        if (!owned)
          error(n, $sformatf(
                "lock slot %0d holds line %h way %0d with no granted write", s, lines[s], ways[s]));
      end
    endfunction

    // RESET
    function void reset(longint n);
      foreach (segs[i]) begin
        foreach (segs[i].store_ids[j]) begin
          if (stores[segs[i].store_ids[j]].status == StPending)
            stores[segs[i].store_ids[j]].status = StLost;
        end
      end
      segs.delete();
      by_entry.delete();
      pending = 0;
      last_resolve = -100;
      last_progress = n;
    endfunction

    // drop entries that no lookup, count or lock can see any more
    function void prune(longint n);
      st_seg kept[$];
      foreach (segs[i]) begin
        if ((segs[i].landed_at >= 0 && segs[i].landed_at + 8 < n)
            || (segs[i].dropped_at >= 0 && segs[i].dropped_at + 8 < n))
          continue;
        kept.push_back(segs[i]);
      end
      segs = kept;
    endfunction

    // the row a line ends with: its first contents and every performed store in order
    function line_data_t image(line_t line, line_data_t first);
      line_data_t value = first;
      foreach (stores[i]) begin
        if (stores[i].status != StLanded || stores[i].wpa[PaW-1:OffW] != line) continue;
        for (int b = 0; b < 8; b++) begin
          if (stores[i].mask[b]) value[(stores[i].wpa[OffW-1:3]*8+b)*8+:8] = stores[i].data[b*8+:8];
        end
      end
      return value;
    endfunction
  endclass

endpackage
