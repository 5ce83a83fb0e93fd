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

  // A learn's write lands at most this many cycles after its response, which is when the
  // model hears of it.
  localparam longint RefreshSlack = 8;

  // aging state of a dynamic entry
  typedef enum int {
    AGE_SET,
    AGE_CLEAR,
    AGE_EITHER,
    AGE_MAYBE_GONE,
    AGE_GONE
  } age_state_e;

  // One stretch of constant aging period. The periods begin at phase, phase + step, and so on,
  // where phase is only known to lie between first_lo and first_hi. Starts up to stop are
  // possible, and those up to sure_until certainly start an aging pass.
  typedef struct {
    longint first_lo;
    longint first_hi;
    longint step;
    longint stop;
    longint sure_until;
  } age_regime_t;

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
    longint refreshed;  // cycle the age bit was last set
    bit     doubtful;   // may have been refused by a full set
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
    bit hit_maybe;
    int port;
    bit full;
    bit full_maybe;
  } req_result_t;

  typedef struct {
    int     res;        // 0 OK, 1 NOT_FOUND, 2 FULL
    bit     valid;
    bit     is_static;
    int     port;
    longint count;
    mac_t   mac;
    int     age;        // 0, 1, or 2 for either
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

    // aging
    age_regime_t regimes[$];
    int          period_ms;
    longint      visit_span;  // latest visit of a set after its period began

    int      errors;

    function new();
      clear();
    endfunction

    function void clear();
      entries.delete();
      regimes.delete();
      period_ms = 0;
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
          if (entries[mac].count < longint'(oldest[p]) || status(p, cycle) == DEAD ||
              age_state(entries[mac], cycle) == AGE_GONE) begin
            dead_macs.push_back(mac);
          end
        end
      end
      foreach (dead_macs[i]) entries.delete(dead_macs[i]);
    endfunction

    // ------------------------------------------------------------------------------------
    // aging
    // ------------------------------------------------------------------------------------

    // A new period takes effect somewhere between now and one full new period from now, and
    // a start that falls at the change may or may not run. Turning aging off may also drop a
    // pass that has not begun.
    function void set_period(longint cycle, int ms, longint cycles_per_ms, longint jitter);
      if (regimes.size() > 0 && regimes[$].stop > cycle) begin
        regimes[$].stop = cycle + jitter;
        regimes[$].sure_until = (ms == 0) ? cycle - visit_span : cycle - jitter;
      end
      if (ms != 0) begin
        regimes.push_back('{
            first_lo: cycle - jitter,
            first_hi: cycle + longint'(ms) * cycles_per_ms + jitter,
            step: longint'(ms) * cycles_per_ms,
            stop: 64'h7FFF_FFFF_FFFF_FFFF,
            sure_until: 64'h7FFF_FFFF_FFFF_FFFF
        });
      end
      period_ms = ms;
    endfunction

    // starts k >= 0 of one phase in (low, high]
    function automatic longint starts_in(longint phase, longint step, longint low, longint high);
      longint first, last;
      if (high <= low || high < phase) return 0;
      first = (low < phase) ? 0 : (low - phase) / step + 1;
      last  = (high - phase) / step;
      return (last >= first) ? last - first + 1 : 0;
    endfunction

    // Fewest and most period starts of one regime in (low, high], over every phase it allows.
    // The count only changes where a start crosses an edge, so those phases are enough.
    function automatic void regime_starts(age_regime_t r, longint low, longint high, bit sure,
                                          output longint fewest, output longint most);
      longint limit, candidates[$];
      limit = sure ? r.sure_until : r.stop;
      if (limit < high) high = limit;
      fewest = 64'h7FFF_FFFF_FFFF_FFFF;
      most = 0;
      if (high <= low || high < r.first_lo) begin
        fewest = 0;
        return;
      end
      candidates.push_back(r.first_lo);
      candidates.push_back(r.first_hi);
      for (longint m = 0; r.first_lo + m * r.step <= high + r.step; m++) begin
        longint edges[4];
        edges = '{low - m * r.step, low + 1 - m * r.step, high - m * r.step,
                  high + 1 - m * r.step};
        foreach (edges[i]) begin
          if (edges[i] >= r.first_lo && edges[i] <= r.first_hi) candidates.push_back(edges[i]);
        end
      end
      foreach (candidates[i]) begin
        longint n;
        n = starts_in(candidates[i], r.step, low, high);
        if (n < fewest) fewest = n;
        if (n > most) most = n;
      end
    endfunction

    // An entry whose age bit was set at cycle t goes at the second aging visit after t. A
    // visit comes between the start of its period and visit_span cycles later.
    function age_state_e age_state(entry_t entry, longint cycle);
      longint possible, certain;
      if (entry.is_static) return AGE_SET;
      possible = 0;
      certain  = 0;
      foreach (regimes[i]) begin
        longint fewest, most;
        regime_starts(regimes[i], entry.refreshed - RefreshSlack - visit_span, cycle, 0, fewest,
                      most);
        possible += most;
        regime_starts(regimes[i], entry.refreshed + RefreshSlack, cycle - visit_span, 1, fewest,
                      most);
        certain += fewest;
      end
      if (certain >= 2) return AGE_GONE;
      if (possible == 0) return AGE_SET;
      if (possible == 1 && certain == 1) return AGE_CLEAR;
      if (possible == 1) return AGE_EITHER;
      return AGE_MAYBE_GONE;
    endfunction

    // An observation settles an entry that the model was unsure of.
    function void settle(mac_t mac, bit present);
      if (!entries.exists(mac)) return;
      if (present) entries[mac].doubtful = 0;
      else entries.delete(mac);
    endfunction

    // ------------------------------------------------------------------------------------
    // entries access
    // ------------------------------------------------------------------------------------

    // 0 not live, 1 live, 2 live or already aged out
    function int presence(mac_t mac, counts_t at, longint cycle);
      entry_t entry;
      port_status_e state;
      age_state_e age;
      if (!entries.exists(mac)) return 0;
      entry = entries[mac];
      if (entry.is_static) return 1;
      if (entry.count != longint'(at[entry.port])) return 0;
      state = status(entry.port, cycle);
      if (state == UNKNOWN)
        error($sformatf("entry %h on port %0d of unknown state", mac, entry.port));
      if (state != ALIVE) return 0;
      age = age_state(entry, cycle);
      if (age == AGE_GONE) return 0;
      if (age == AGE_MAYBE_GONE || entry.doubtful) return 2;
      return 1;
    endfunction

    function bit live(mac_t mac, counts_t at, longint cycle);
      return presence(mac, at, cycle) == 1;
    endfunction

    // live entries of a set besides one address, fewest and most
    function void live_in_set(int set, mac_t except, counts_t at, longint cycle,
                              output int fewest, output int most);
      fewest = 0;
      most   = 0;
      foreach (entries[mac]) begin
        if (mac != except && set_of(mac) == set) begin
          int state;
          state = presence(mac, at, cycle);
          if (state == 1) fewest++;
          if (state != 0) most++;
        end
      end
    endfunction

    function int age_bit(mac_t mac, longint cycle);
      case (age_state(entries[mac], cycle))
        AGE_SET: return 1;
        AGE_CLEAR: return 0;
        default: return 2;
      endcase
    endfunction

    function void write_entry(mac_t mac, int port, bit is_static, longint count, longint cycle,
                              bit doubtful);
      entries[mac] = '{
          port: port,
          is_static: is_static,
          count: count,
          refreshed: cycle,
          doubtful: doubtful
      };
    endfunction

    // The lookup reads before the learn writes, so a hit the model was unsure of is settled
    // by the one seen before the learn is applied.
    function req_result_t request(mac_t da, mac_t sa, int src, bit lookup, bit learn, counts_t at,
                                  longint cycle, bit seen_hit);
      req_result_t result;
      int da_state;
      result.hit = 0;
      result.hit_maybe = 0;
      result.port = 0;
      result.full = 0;
      result.full_maybe = 0;

      da_state = lookup ? presence(da, at, cycle) : 0;
      if (da_state != 0) begin
        result.hit = (da_state == 1);
        result.hit_maybe = (da_state == 2);
        result.port = entries[da].port;
        if (result.hit_maybe) settle(da, seen_hit);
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
          int sa_state, fewest, most;
          sa_state = presence(sa, at, cycle);
          live_in_set(set_of(sa), sa, at, cycle, fewest, most);
          if (sa_state == 1 && entries[sa].is_static) begin
            // static entries never learn
          end else if (sa_state == 1 || most < WayCount) begin
            write_entry(sa, src, 0, longint'(at[src]), cycle, 0);
          end else if (sa_state == 0 && fewest >= WayCount) begin
            result.full = 1;
          end else begin
            result.full_maybe = 1;
            write_entry(sa, src, 0, longint'(at[src]), cycle, 1);
          end
        end
      end
      return result;
    endfunction

    // Where the model is unsure, view 0 takes the uncertain entries as present and view 1
    // as gone. Applying a view settles the entries to match it.
    function cpu_result_t command(int cmd, mac_t mac, int port, bit is_static, counts_t at,
                                  longint cycle, bit apply, int view = 0);
      cpu_result_t result;
      int mac_state;
      bit unsure;
      result = '{res: 1, valid: 0, is_static: 0, port: 0, count: 0, mac: '0, age: 0};
      mac_state = presence(mac, at, cycle);
      unsure = (mac_state == 2);
      if (unsure) mac_state = (view == 0) ? 1 : 0;
      case (cmd)
        0: begin
          if (mac_state == 1) begin
            result = '{0, 1, entries[mac].is_static, entries[mac].port, entries[mac].count, mac,
                       age_bit(mac, cycle)};
          end
          if (apply && unsure) settle(mac, mac_state == 1);
        end
        1: begin
          port_status_e state;
          int fewest, most;
          state = status(port, cycle);
          if (!is_static && state == UNKNOWN)
            error($sformatf("add on port %0d of unknown state", port));
          live_in_set(set_of(mac), mac, at, cycle, fewest, most);
          result.res = 2;
          if ((is_static || state == ALIVE) && ((view == 0) ? most : fewest) < WayCount) begin
            result = '{0, 1, is_static, port, longint'(at[port]), mac, 1};
            if (apply) write_entry(mac, port, is_static, longint'(at[port]), cycle, 0);
          end
        end
        default: begin
          if (mac_state == 1) begin
            result = '{0, 1, entries[mac].is_static, entries[mac].port, entries[mac].count, mac,
                       age_bit(mac, cycle)};
          end
          if (apply) entries.delete(mac);
        end
      endcase
      return result;
    endfunction

    // Whether any entry the command depends on is uncertain
    function bit command_unsure(mac_t mac, counts_t at, longint cycle);
      int fewest, most;
      live_in_set(set_of(mac), mac, at, cycle, fewest, most);
      return presence(mac, at, cycle) == 2 || fewest != most;
    endfunction

  endclass

endpackage
