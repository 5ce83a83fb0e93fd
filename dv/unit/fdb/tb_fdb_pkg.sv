// Reference model of the forwarding database for the unit testbench
package tb_fdb_pkg;

  // Set and port numbers travel as int and are narrowed where the model builds addresses.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int WayCount = 4;
  localparam int PortCount = 5;
  localparam int EpochValues = 16;
  localparam int GroupBit = 40;

  // A lookup compared this many cycles after a flush must see it. We allow one more cycle for
  // the response register.
  localparam longint FlushBound = 16;

  // A port flushed 16 times within one scrub pass length must be in the all-dead state, and it
  // stays there for at least one full pass after its last flush.
  localparam int BurstFlushes = 16;
  localparam longint MinPassCycles = 512;

  // Outside a burst the stimulus keeps every port at or under QuietFlushes flushes in any
  // window this long, which two scrub passes fit into even with the walker starved, so the
  // all-dead state cannot be entered.
  localparam longint QuietWindow = 20000;
  localparam int QuietFlushes = 14;

  typedef logic [47:0] mac_t;
  typedef logic [PortCount-1:0][31:0] counts_t;

  typedef enum int {
    ALIVE,
    DEAD,
    UNKNOWN
  } port_status_e;

  typedef struct {
    int     port;
    bit     is_static;
    longint count;      // flush count of its port when written, never wrapped
  } entry_t;

  // set of an address: XOR of its 9-bit slices from bit 0 up, the top slice three bits wide
  function automatic int set_of(mac_t mac);
    logic [8:0] folded;
    folded = '0;
    for (int i = 0; i < 48; i += 9) begin
      folded ^= 9'(mac >> i);
    end
    return int'(folded);
  endfunction

  function automatic mac_t mac_in_set(int set, logic [47:0] seed, bit group);
    mac_t mac;
    mac = seed;
    mac[GroupBit] = group;
    mac[8:0] = '0;
    mac[8:0] = 9'(set) ^ 9'(set_of(mac));
    return mac;
  endfunction

  typedef struct {
    bit hit;
    int port;
    bit full;
  } req_result_t;

  typedef struct {
    int     res;        // 0 OK, 1 NOT_FOUND, 2 FULL
    bit     valid;
    bit     is_static;
    int     port;
    longint count;
    mac_t   mac;
  } cpu_result_t;

  /* verilator lint_off DECLFILENAME */
  class fdb_model;
    entry_t  entries      [    mac_t];

    // flush history
    longint  change_cycle [        $];
    counts_t change_counts[        $];
    counts_t counts;
    longint  flush_at     [PortCount] [$];
    bit      burst_seen   [PortCount];
    longint  burst_start  [PortCount];
    longint  burst_last   [PortCount];

    int      errors;

    function new();
      clear();
    endfunction

    function void clear();
      entries.delete();
      change_cycle.delete();
      change_counts.delete();
      counts = '0;
      change_cycle.push_back(-1000000);
      change_counts.push_back(counts);
      for (int p = 0; p < PortCount; p++) begin
        flush_at[p].delete();
        burst_seen[p]  = 0;
        burst_start[p] = 0;
        burst_last[p]  = 0;
      end
    endfunction

    function void error(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    // ------------------------------------------------------------------------------------
    // flushes and port state
    // ------------------------------------------------------------------------------------

    function void flush(longint cycle, logic [PortCount-1:0] mask);
      for (int p = 0; p < PortCount; p++) begin
        if (mask[p]) begin
          int recent;
          counts[p] = counts[p] + 1;
          flush_at[p].push_back(cycle);
          while (flush_at[p][0] < cycle - 2 * QuietWindow) void'(flush_at[p].pop_front());
          recent = 0;
          for (int i = 0; i < flush_at[p].size(); i++) begin
            if (flush_at[p][i] > cycle - MinPassCycles) recent++;
          end
          if (burst_seen[p] && cycle <= burst_last[p] + MinPassCycles) begin
            burst_last[p] = cycle;
          end else if (recent >= BurstFlushes) begin
            burst_seen[p]  = 1;
            burst_start[p] = cycle;
            burst_last[p]  = cycle;
          end
        end
      end
      change_cycle.push_back(cycle);
      change_counts.push_back(counts);
    endfunction

    function int flushes_since(int port, longint cycle);
      int n;
      n = 0;
      for (int i = 0; i < flush_at[port].size(); i++) begin
        if (flush_at[port][i] >= cycle) n++;
      end
      return n;
    endfunction

    // Would one more flush of this port now keep it clear of the all-dead state?
    function bit flush_is_quiet(int port, longint cycle);
      return flushes_since(port, cycle - QuietWindow) < QuietFlushes &&
          (!burst_seen[port] || cycle > burst_last[port] + QuietWindow);
    endfunction

    function port_status_e status(int port, longint cycle);
      if (burst_seen[port] && cycle >= burst_start[port] + FlushBound + 1 &&
          cycle <= burst_last[port] + MinPassCycles) begin
        return DEAD;
      end
      if (flushes_since(
              port, cycle - QuietWindow
          ) <= QuietFlushes && (!burst_seen[port] || cycle > burst_last[port] + QuietWindow)) begin
        return ALIVE;
      end
      return UNKNOWN;
    endfunction

    function counts_t counts_at(longint cycle);
      for (int i = change_cycle.size() - 1; i > 0; i--) begin
        if (change_cycle[i] <= cycle) return change_counts[i];
      end
      return change_counts[0];
    endfunction

    // Find the flush state a response's epochs stand for. It must be one the table had
    // between the request and the response, and no older than the flush bound allows.
    function bit match_epochs(longint first, longint last, logic [PortCount-1:0][3:0] epochs,
                              output counts_t found);
      bit ok;
      ok = 0;
      found = '0;
      for (longint k = last; k >= first; k--) begin
        counts_t candidate;
        bit same;
        candidate = counts_at(k);
        same = 1;
        for (int p = 0; p < PortCount; p++) begin
          if (candidate[p] % EpochValues != 32'(epochs[p])) same = 0;
        end
        if (same) begin
          found = candidate;
          ok = 1;
          break;
        end
      end
      return ok;
    endfunction

    // Entries dead for every compare from now on leave the model.
    function void purge(longint cycle);
      counts_t oldest;
      mac_t dead_macs[$];
      oldest = counts_at(cycle - FlushBound - 1);
      foreach (entries[mac]) begin
        if (!entries[mac].is_static) begin
          int p;
          p = entries[mac].port;
          if (entries[mac].count < longint'(oldest[p]) || status(p, cycle) == DEAD) begin
            dead_macs.push_back(mac);
          end
        end
      end
      foreach (dead_macs[i]) entries.delete(dead_macs[i]);
    endfunction

    // ------------------------------------------------------------------------------------
    // entries access
    // ------------------------------------------------------------------------------------

    function bit live(mac_t mac, counts_t at, longint cycle);
      entry_t entry;
      port_status_e state;
      if (!entries.exists(mac)) return 0;
      entry = entries[mac];
      if (entry.is_static) return 1;
      if (entry.count != longint'(at[entry.port])) return 0;
      state = status(entry.port, cycle);
      if (state == UNKNOWN)
        error($sformatf("entry %h on port %0d of unknown state", mac, entry.port));
      return state == ALIVE;
    endfunction

    function int live_in_set(int set, mac_t except, counts_t at, longint cycle);
      int n;
      n = 0;
      foreach (entries[mac]) begin
        if (mac != except && set_of(mac) == set && live(mac, at, cycle)) n++;
      end
      return n;
    endfunction

    function req_result_t request(mac_t da, mac_t sa, int src, bit lookup, bit learn, counts_t at,
                                  longint cycle);
      req_result_t result;
      result.hit  = 0;
      result.port = 0;
      result.full = 0;

      if (lookup && live(da, at, cycle)) begin
        result.hit  = 1;
        result.port = entries[da].port;
      end

      if (learn && !sa[GroupBit]) begin
        port_status_e state;
        state = status(src, cycle);
        if (state == UNKNOWN) begin
          error($sformatf(
                "learn from port %0d of unknown state, %0d flushes in the window",
                src,
                flushes_since(
                    src, cycle - QuietWindow
                )
                ));
        end
        if (state == ALIVE) begin
          if (live(sa, at, cycle) && entries[sa].is_static) begin
            // static entries never learn
          end else if (live(
                  sa, at, cycle
              ) || live_in_set(
                  set_of(sa), sa, at, cycle
              ) < WayCount) begin
            entries[sa] = '{port: src, is_static: 0, count: longint'(at[src])};
          end else begin
            result.full = 1;
          end
        end
      end
      return result;
    endfunction

    function cpu_result_t command(int cmd, mac_t mac, int port, bit is_static, counts_t at,
                                  longint cycle, bit apply);
      cpu_result_t result;
      result = '{res: 1, valid: 0, is_static: 0, port: 0, count: 0, mac: '0};
      case (cmd)
        0: begin
          if (live(mac, at, cycle)) begin
            result = '{0, 1, entries[mac].is_static, entries[mac].port, entries[mac].count, mac};
          end
        end
        1: begin
          port_status_e state;
          state = status(port, cycle);
          if (!is_static && state == UNKNOWN)
            error($sformatf("add on port %0d of unknown state", port));
          result.res = 2;
          if ((is_static || state == ALIVE) && live_in_set(
                  set_of(mac), mac, at, cycle
              ) < WayCount) begin
            result = '{0, 1, is_static, port, longint'(at[port]), mac};
            if (apply)
              entries[mac] = '{port: port, is_static: is_static, count: longint'(at[port])};
          end
        end
        default: begin
          if (live(mac, at, cycle)) begin
            result = '{0, 1, entries[mac].is_static, entries[mac].port, entries[mac].count, mac};
          end
          if (apply) entries.delete(mac);
        end
      endcase
      return result;
    endfunction

  endclass

endpackage
