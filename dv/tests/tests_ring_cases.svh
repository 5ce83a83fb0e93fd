// Ring corner cases and review cases, included in tests_ring.svh

localparam int CaseClosed = 1;
localparam int CaseOpen = 2;
localparam int CaseLoss = 3;
localparam int CaseDisabled = 0;
localparam int CaseBlocking = 1;
localparam int CaseForwarding = 2;
localparam int CaseTest = 1;
localparam int CaseChange = 2;
localparam int CaseDown = 3;
localparam int CaseUp = 4;
localparam int CaseContinuity = 5;

// One frame that a switch sent on a ring port, as its PHY decoded it
class case_sent;
  realtime  at;
  bit       good;
  bit       aborted;
  bit       ring;
  int       kind;
  bit [7:0] flags;
  int       seq;
  int       topo;
  mac_t     origin;
  longint   uid;
  byte_q_t  data;  // ring-control frames only
endclass

// Continuity frames are counted apart, so the frames list holds what the protocol sent. The ring
// checks judge their layout and spacing.
class case_port_log extends lrs_frame_sink;
  int       sw;
  int       port;
  case_sent frames[$];
  int       continuity;

  function new(int sw, int port);
    this.sw = sw;
    this.port = port;
  endfunction

  virtual function void put(lrs_frame frame);
    case_sent entry = new();
    entry.at = frame.sfd_time;
    entry.good = frame.fcs_ok();
    entry.aborted = frame.aborted();
    entry.uid = -1;
    if (frame.size() >= 24 && get_mac(frame.data, 0) == DefaultGroup &&
        get_be(frame.data, 12, 2) == 64'(DefaultEtype)) begin
      entry.ring = 1;
      entry.kind = frame.data[14] & 8'h0F;
      if (entry.kind == CaseContinuity) begin
        continuity++;
        return;
      end
      entry.flags = frame.data[15];
      entry.seq = int'(get_be(frame.data, 16, 2));
      entry.topo = int'(get_be(frame.data, 18, 2));
      entry.origin = get_mac(frame.data, 6);
      entry.data = frame.data;
    end else if (frame.size() >= 24 && get_be(frame.data, 14, 2) == 64'(PayloadMagic)) begin
      // Read the id from the header, so that a frame cut short is still known. The last four
      // bytes of a cut frame are its complemented FCS, so one cut before byte 20 has no id.
      entry.uid = longint'(get_be(frame.data, 16, 4));
    end
    frames.push_back(entry);
  endfunction
endclass

case_port_log case_log[NumSwitches][2];
int          case_spoiled[NumSwitches][2];
int          case_spoiled_kind[5];
bit          case_watching;
bit          case_loop_strict;
bit          case_looping;
int          case_loops;
realtime     case_loop_starts[$];
logic [31:0] case_port_status[NumSwitches];

typedef struct {
  realtime    at;
  int         sw;
  logic [3:0] ports;
} case_change_t;

case_change_t case_changes[$];

// setup

task automatic case_begin(int budget_us);
  start_test(longint'(budget_us) * 64);
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) begin
      case_log[s][p] = new(s, p);
      phy[s][p].sinks.push_back(case_log[s][p]);
    end
  configure_ring();
endtask

// Engines on, and the first rounds back
task automatic case_enable(int interval_us = 100, int threshold = 3, int repeats = 3,
                           int spacing_us = 124, int window_us = 16);
  enable_ring_engine(interval_us, threshold, repeats, spacing_us, window_us);
  wait_ring_state(0, CaseClosed, 20_000.0);
  wait_us(2.5 * interval_us);
  case_expect_state(0, CaseClosed, "after enable");
  case_cnt_range(0, RCNT_TEST_RETURNED, 2, 1000, "after enable");
endtask

// registers

function automatic logic [11:0] case_cnt_addr(ring_cnt_e counter);
  return RegRingCntBase + 12'(4 * int'(counter));
endfunction

task automatic case_read(int sw, logic [11:0] addr, output logic [31:0] value);
  env[sw].read(addr, value);
endtask

task automatic case_get_cnt(int sw, ring_cnt_e counter, output int unsigned value);
  logic [31:0] data;
  env[sw].read(case_cnt_addr(counter), data);
  value = data;
endtask

task automatic case_clear_cnt(int sw);
  for (int k = 0; k < NumRingCnt; k++) env[sw].write(case_cnt_addr(ring_cnt_e'(k)), 0);
endtask

task automatic case_cnt_range(int sw, ring_cnt_e counter, int unsigned low, int unsigned high,
                              string when);
  int unsigned value;
  case_get_cnt(sw, counter, value);
  if (value < low || value > high)
    tb_error($sformatf("S%0d ring counter %s is %0d %s, expected %0d to %0d", sw, counter.name(),
                       value, when, low, high));
endtask

task automatic case_cnt_is(int sw, ring_cnt_e counter, int unsigned expected, string when);
  case_cnt_range(sw, counter, expected, expected, when);
endtask

task automatic case_status(int sw, output logic [31:0] status);
  env[sw].read(RegRingStatus, status);
endtask

task automatic case_expect_state(int sw, int state, string when);
  logic [31:0] status;
  case_status(sw, status);
  if (status[1:0] != 2'(state))
    tb_error($sformatf("S%0d ring state %0d %s, expected %0d (RegRingStatus 0x%02h)", sw,
                       status[1:0], when, state, status[7:0]));
endtask

task automatic case_expect_status(int sw, logic [7:0] expected, logic [7:0] mask, string when);
  logic [31:0] status;
  case_status(sw, status);
  if ((status[7:0] & mask) !== (expected & mask))
    tb_error($sformatf("S%0d RegRingStatus 0x%02h %s, expected 0x%02h under mask 0x%02h", sw,
                       status[7:0], when, expected, mask));
endtask

function automatic string case_state_name(int state);
  case (state)
    CaseDisabled: return "Disabled";
    CaseBlocking: return "Blocking";
    CaseForwarding: return "Forwarding";
    default: return "3";
  endcase
endfunction

task automatic case_expect_ports(int sw, int port0, int port1, string when);
  logic [31:0] value;
  env[sw].read(RegPortStatus, value);
  if (value[1:0] != 2'(port0) || value[3:2] != 2'(port1))
    tb_error($sformatf("S%0d ring ports %s and %s %s, expected %s and %s", sw,
                       case_state_name(value[1:0]), case_state_name(value[3:2]), when,
                       case_state_name(port0), case_state_name(port1)));
endtask

// Polls until the port reaches the state, and returns when it did (negative on time-out)
task automatic case_wait_port(int sw, int port, int state, real timeout_us, string when,
                              output realtime at);
  logic [31:0] value;
  realtime limit = $realtime + timeout_us * 1000.0;
  at = -1.0;
  do begin
    env[sw].read(RegPortStatus, value);
    if (value[2*port+:2] == 2'(state)) begin
      at = $realtime;
      return;
    end
    wait_us(1.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d port %0d not %s within %0.0f us %s (it is %s)", sw, port,
                     case_state_name(state), timeout_us, when, case_state_name(value[2*port+:2])));
endtask

task automatic case_wait_state(int sw, int state, real timeout_us, string when,
                               output realtime at);
  logic [31:0] status;
  realtime limit = $realtime + timeout_us * 1000.0;
  at = -1.0;
  do begin
    case_status(sw, status);
    if (status[1:0] == 2'(state)) begin
      at = $realtime;
      return;
    end
    wait_us(1.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d ring state not %0d within %0.0f us %s (RegRingStatus 0x%02h)", sw,
                     state, timeout_us, when, status[7:0]));
endtask

task automatic case_irq(int sw, output logic [7:0] causes);
  logic [31:0] value;
  env[sw].read(RegIrqStatus, value);
  causes = value[7:0];
endtask

task automatic case_irq_clear(int sw);
  env[sw].write(RegIrqStatus, 32'h70);
endtask

task automatic case_mac_cnt(int sw, int port, int counter, output int unsigned value);
  logic [31:0] data;
  env[sw].read(lrs_model_pkg::mac_cnt_addr(port, counter), data);
  value = data;
endtask

task automatic case_port_cnt(int sw, int port, int offset, output int unsigned value);
  logic [31:0] data;
  env[sw].read(lrs_model_pkg::port_cnt_addr(port, offset), data);
  value = data;
endtask

// A MAC counter that this test accounts for: the end-of-test comparison with the model skips it
function automatic void case_own_counter(int sw, logic [11:0] addr);
  env[sw].skip_counter[addr] = 1;
endfunction

// frame logs

function automatic bit case_match(case_sent entry, int kind, int origin, realtime since,
                                  int flags_mask, int flags_value);
  if (!entry.ring || entry.kind != kind || entry.at < since) return 0;
  if (origin >= 0 && entry.origin != switch_mac(origin)) return 0;
  return (entry.flags & flags_mask) == flags_value;
endfunction

// Ring-control frames of one kind sent by sw on port, from origin (any if negative)
function automatic int case_count(int sw, int port, int kind, int origin = -1,
                                  realtime since = 0.0, int flags_mask = 0, int flags_value = 0);
  int count = 0;
  foreach (case_log[sw][port].frames[i])
    if (case_match(case_log[sw][port].frames[i], kind, origin, since, flags_mask, flags_value))
      count++;
  return count;
endfunction

function automatic case_sent case_first(int sw, int port, int kind, int origin = -1,
                                        realtime since = 0.0, int flags_mask = 0,
                                        int flags_value = 0);
  foreach (case_log[sw][port].frames[i])
    if (case_match(case_log[sw][port].frames[i], kind, origin, since, flags_mask, flags_value))
      return case_log[sw][port].frames[i];
  return null;
endfunction

function automatic case_sent case_last(int sw, int port, int kind, int origin = -1,
                                       realtime since = 0.0);
  for (int i = case_log[sw][port].frames.size() - 1; i >= 0; i--)
    if (case_match(case_log[sw][port].frames[i], kind, origin, since, 0, 0))
      return case_log[sw][port].frames[i];
  return null;
endfunction

// A test frame of the given sequence sent by sw on port
function automatic case_sent case_test_frame(int sw, int port, int seq);
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (entry.ring && entry.kind == CaseTest && entry.origin == switch_mac(0) && entry.seq == seq)
      return entry;
  end
  return null;
endfunction

// Waits until the manager has sent a new test frame on port, and returns it. The longest
// interval is 20 ms, so a wait past 25 ms ends the run, because every caller times its case
// from that frame.
task automatic case_next_round(int port, output case_sent frame);
  int seen = case_count(0, port, CaseTest, 0);
  realtime limit = $realtime + 25_000_000.0;
  while (case_count(0, port, CaseTest, 0) == seen && $realtime < limit) wait_us(0.5);
  if (case_count(0, port, CaseTest, 0) == seen) begin
    tb_error($sformatf("S0 sent no test frame on port %0d within 25 ms", port));
    $fatal(1, "the case is timed from the next round and cannot go on without it");
  end
  frame = case_last(0, port, CaseTest, 0);
endtask

// First link change of a ring port at or after a time, or -1
function automatic realtime case_link_change(int sw, int port, realtime since);
  realtime first = -1.0;
  foreach (watch.link_events[sw][port][i])
    if (watch.link_events[sw][port][i] >= since &&
        (first < 0.0 || watch.link_events[sw][port][i] < first))
      first = watch.link_events[sw][port][i];
  return first;
endfunction

// Data frames cut short by an urgent frame. An abort by a link-down report or an opening
// topology change follows a flush, so a frame that started before it must never be sent again on
// that port. An abort by an urgent test frame is sent again at most once, and exactly once when
// the caller knows that no flush came in between. A frame cut by a test frame with no data frame
// logged behind it is not judged, because its copy may still be on the wire.
// A client flushes when a ring port fails, by link or by silence, and repeats its link-down
// reports R times every S us after that. The last failure of the other ring port before the cut
// is the later of its last link change and the last time the watcher saw it become Disabled,
// taken WatchLag earlier because the watcher reads every switch about once a microsecond.
function automatic bit case_started_after_flush(int sw, int port, realtime start, realtime cut);
  localparam realtime WatchLag = 2_000.0;
  realtime failed_at = -1.0;
  logic [1:0] previous = 2'(CaseForwarding);
  foreach (watch.link_events[sw][1-port][i])
    if (watch.link_events[sw][1-port][i] <= cut && watch.link_events[sw][1-port][i] > failed_at)
      failed_at = watch.link_events[sw][1-port][i];
  foreach (case_changes[i]) begin
    logic [1:0] now;
    if (case_changes[i].sw != sw) continue;
    now = case_changes[i].ports[2*(1-port)+:2];
    if (now == 2'(CaseDisabled) && previous != 2'(CaseDisabled) && case_changes[i].at <= cut &&
        case_changes[i].at - WatchLag > failed_at)
      failed_at = case_changes[i].at - WatchLag;
    previous = now;
  end
  return failed_at >= 0.0 && failed_at < start;
endfunction

// Whether a data frame was logged on the port after a time, behind frame i
function automatic bit case_data_after(case_sent frames[$], int i, realtime at);
  for (int j = i + 1; j < frames.size(); j++)
    if (!frames[j].ring && frames[j].at > at) return 1'b1;
  return 1'b0;
endfunction

task automatic case_check_aborts(output int aborts, output int by_test, output int by_flush,
                                 input bit no_flush = 0, input realtime judged_before = 1.0e18);
  int unjudged = 0;
  int no_id = 0;
  aborts = 0;
  by_test = 0;
  by_flush = 0;
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) begin
      case_sent frames[$] = case_log[s][p].frames;
      foreach (frames[i]) begin
        // Initialized here, because a Verilator build keeps a loop-local handle from one pass to
        // the next otherwise
        case_sent next = null;
        int copies = 0;
        realtime link_at;
        if (!frames[i].aborted || frames[i].at > judged_before) continue;
        if (frames[i].uid < 0) begin
          if (!frames[i].ring) no_id++;
          continue;
        end
        aborts++;
        for (int j = i + 1; j < frames.size(); j++) begin
          if (next == null && frames[j].ring) next = frames[j];
          if (frames[j].uid == frames[i].uid && frames[j].good) copies++;
        end
        // A link that drops cuts no frame, but the urgent frame that cut this one is discarded
        // unsent when the port goes down behind it. A frame cut before its port went down, and
        // not sent again before that, is never sent.
        link_at = case_link_change(s, p, frames[i].at);
        // A port that goes silent is Disabled as well, and discards the urgent frame in the same way
        begin
          realtime disabled_at = case_seen(s, p, CaseDisabled, frames[i].at);
          if (disabled_at >= 0.0 && (link_at < 0.0 || disabled_at < link_at)) link_at = disabled_at;
        end
        if (link_at >= 0.0 && (next == null || next.at > link_at)) begin
          if (copies != 0)
            tb_error($sformatf("S%0d port %0d: frame %0d started at %0.2f us and was cut, its link went down at %0.2f us, and it was sent again",
                               s, p, frames[i].uid, frames[i].at / 1000.0, link_at / 1000.0));
          continue;
        end
        if (next == null) begin
          tb_error($sformatf("S%0d port %0d: frame %0d aborted with no ring-control frame after it",
                             s, p, frames[i].uid));
          continue;
        end
        // A link-down report of this switch follows the flush at its other ring port's failure.
        // A frame that started after that flush was looked up after it, so it may be sent again.
        if (next.kind == CaseDown && next.origin == switch_mac(s) &&
            case_started_after_flush(s, p, frames[i].at, next.at)) begin
          by_test++;
          if (copies > 1)
            tb_error($sformatf("S%0d port %0d: frame %0d started after the flush, was cut by a link-down report, then sent %0d times",
                               s, p, frames[i].uid, copies));
          continue;
        end
        // The copy of a frame cut near the end of the log may still be on the wire.
        if (copies == 0 && next.kind == CaseTest && !case_data_after(frames, i, next.at)) begin
          unjudged++;
          continue;
        end
        if (next.kind == CaseDown || (next.kind == CaseChange && next.flags[0])) begin
          by_flush++;
          if (copies != 0)
            tb_error($sformatf("S%0d port %0d: frame %0d aborted by a %s after a flush, then sent again",
                               s, p, frames[i].uid,
                               next.kind == CaseDown ? "link-down report" : "topology change"));
        end else if (next.kind == CaseTest && next.flags[1]) begin
          by_test++;
          if (copies > 1 || (no_flush && copies != 1)) begin
            string later = "";
            for (int j = i + 1; j < frames.size() && j < i + 8; j++)
              later = {later, $sformatf(" %0d%s%s@%0.2f", frames[j].uid, frames[j].ring ? "r" : "",
                                        frames[j].good ? "" : "!", frames[j].at / 1000.0)};
            tb_error($sformatf("S%0d port %0d: frame %0d aborted at %0.2f us by an urgent test frame, then sent %0d times (next:%s)",
                               s, p, frames[i].uid, frames[i].at / 1000.0, copies, later));
          end
        end else begin
          tb_error($sformatf("S%0d port %0d: frame %0d aborted, but the next ring-control frame (type %0d, flags 0x%02h) is not urgent",
                             s, p, frames[i].uid, next.kind, next.flags));
        end
      end
    end
  if (unjudged != 0)
    $display("aborts: %0d cut frames not judged, no data frame was logged behind their urgent frame", unjudged);
  if (no_id != 0)
    $display("aborts: %0d frames cut before their id not judged", no_id);
endtask

// stimulus

// Spoils ring-control frames of one kind on their way into port of switch sw, until the time
// given. The flip lands in the zero bytes after the fields, which have not been played yet when
// the type byte has arrived, so the switch drops the frame for its FCS.
// With invert set the cable complements the FCS instead of flipping a bit, so the receiver takes
// the frame as a sender's abort, which counts neither as good nor as an error toward silence.
task automatic case_spoil(int sw, int port, int kind, int flags_mask, int flags_value,
                          realtime stop_at, int limit = 1000, bit invert = 0);
  // The PHY is taken outside the fork, because Verilator shares a join_none block's local that
  // an event control reads between the calls made from one call site.
  lrs_rmii_phy target = phy[sw][port];
  fork
    begin
      while ($realtime < stop_at && case_spoiled[sw][port] < limit) begin
        lrs_frame current;
        @(posedge target.vif.ref_clk);
        current = target.current;
        if (current == null || current.feed == null || current.flips.exists(40) ||
            current.abort_on_cable)
          continue;
        if (current.feed.data.size() < 24) continue;
        if (get_mac(current.feed.data, 0) != DefaultGroup) continue;
        if ((current.feed.data[14] & 8'h0F) != kind) continue;
        if ((current.feed.data[15] & flags_mask) != flags_value) continue;
        if (invert) begin
          for (int i = 60; i < 64; i++) current.flips[i] = 8'hFF;
          current.abort_on_cable = 1;
        end else begin
          current.flips[40] = 8'h08;
          current.corrupted = 1;
        end
        case_spoiled[sw][port]++;
        case_spoiled_kind[kind]++;
      end
    end
  join_none
endtask

// A port whose received frames were spoiled on the cable counts each of them as an FCS error.
// The counters from the pins see the frames as sent, so this port's receive counters are left
// out of the end-of-test comparison.
task automatic case_check_spoiled(int sw, int port, int spoiled, bit inverted = 0);
  int unsigned counted;
  int counter = inverted ? lrs_pkg::MAC_CNT_ABORTED : lrs_pkg::MAC_CNT_FCS;
  case_mac_cnt(sw, port, counter, counted);
  case_own_counter(sw, lrs_model_pkg::mac_cnt_addr(port, counter));
  case_own_counter(sw, lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_RX_FRAMES));
  case_own_counter(sw, lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_RX_BYTES));
  if (counted != spoiled)
    tb_error($sformatf("S%0d port %0d counts %0d %s, %0d frames were spoiled on its cable", sw,
                       port, counted, inverted ? "aborted frames" : "FCS errors", spoiled));
endtask

// Cuts cable k with a link delay per side, where a negative delay leaves that side up, and tells
// the ring checks
task automatic case_cut(int k, realtime delay0, realtime delay1, int direction = 2);
  watch.cable_cut(k, direction);
  cable[k].cut(delay0, delay1, direction);
  fork
    if (delay0 >= 0.0) begin
      #(delay0);
      watch.link_event(k, 1);
    end
    if (delay1 >= 0.0) begin
      #(delay1);
      watch.link_event((k + 1) % NumSwitches, 0);
    end
  join_none
endtask

// Cable k down for down_ns with both links following after link_delay, then back
task automatic case_flap(int k, realtime down_ns, realtime link_delay);
  case_cut(k, link_delay, link_delay);
  #(down_ns);
  restore_ring_cable(k);
endtask

// Reads the ring ports of every switch once a microsecond, logs each change and flags a data
// loop: every ring port Forwarding while no cable is broken. With case_loop_strict set a broken
// cable excuses nothing, because a cable broken one way still carries frames round the other
// way, and the ring must be closed or open at a Disabled or held port whatever the outages.
task automatic case_watch_start();
  case_watching = 1;
  for (int s = 0; s < NumSwitches; s++) case_port_status[s] = 'x;
  fork
    while (case_watching) begin
      bit all_forwarding = 1;
      bit intact = 1;
      for (int s = 0; s < NumSwitches; s++) begin
        logic [31:0] value;
        env[s].read(RegPortStatus, value);
        if (value[3:0] !== case_port_status[s][3:0])
          case_changes.push_back('{at: $realtime, sw: s, ports: value[3:0]});
        case_port_status[s] = value;
        all_forwarding &= value[1:0] == 2'(CaseForwarding) && value[3:2] == 2'(CaseForwarding);
      end
      for (int k = 0; k < NumSwitches; k++) intact &= !cable[k].broken[0] && !cable[k].broken[1];
      if (all_forwarding && (intact || case_loop_strict)) begin
        case_loops++;
        if (!case_looping) case_loop_starts.push_back($realtime);
        if (case_loops == 1)
          tb_error($sformatf("every ring port is Forwarding on %s ring at %0t",
                             intact ? "an unbroken" : "a", $realtime));
      end
      case_looping = all_forwarding && (intact || case_loop_strict);
      wait_us(1.0);
    end
  join_none
endtask

task automatic case_watch_stop();
  case_watching = 0;
  wait_us(1.0);
endtask

// First time at or after since at which the watcher saw port of sw in state, or -1
function automatic realtime case_seen(int sw, int port, int state, realtime since = 0.0);
  foreach (case_changes[i])
    if (case_changes[i].sw == sw && case_changes[i].at >= since &&
        case_changes[i].ports[2*port+:2] == 2'(state))
      return case_changes[i].at;
  return -1.0;
endfunction

// data

// A broadcast from a station reaches every switch joined to its own by cables that carry data,
// exactly once at each station and CPU, and nothing else
task automatic case_probe(int sw, int port, bit usable[NumSwitches], string when, int len = 128);
  lrs_frame frame = lrs_frame::build(BroadcastMac, station_mac(sw, port), len);
  bit reach[NumSwitches];
  reach[sw] = 1;
  repeat (NumSwitches)
    for (int k = 0; k < NumSwitches; k++)
      if (usable[k] && (reach[k] || reach[(k+1)%NumSwitches])) begin
        reach[k] = 1;
        reach[(k+1)%NumSwitches] = 1;
      end
  inject(sw, port, frame);
  wait_us(30.0 + 0.08 * 5 * len);
  for (int s = 0; s < NumSwitches; s++) begin
    int expected = reach[s];
    int seen;
    for (int l = 0; l < 2; l++) begin
      bit source = s == sw && l + 2 == port;
      seen = station[s][l].count(frame.uid);
      if (seen != (source ? 0 : expected))
        tb_error($sformatf("broadcast %0d from S%0d.%0d %s: S%0d station %0d got it %0d times, expected %0d",
                           frame.uid, sw, port, when, s, l + 2, seen, source ? 0 : expected));
    end
    seen = cpu[s].count(frame.uid);
    if (seen != expected)
      tb_error($sformatf("broadcast %0d from S%0d.%0d %s: S%0d CPU got it %0d times, expected %0d",
                         frame.uid, sw, port, when, s, seen, expected));
  end
endtask

// Probes from one station of every switch
task automatic case_probe_all(bit usable[NumSwitches], string when, real quiet_us = 160.0);
  case_settle(1_000.0, when, quiet_us);
  for (int s = 0; s < NumSwitches; s++) case_probe(s, 2 + s % 2, usable, when);
endtask

function automatic void case_all_usable(output bit usable[NumSwitches]);
  foreach (usable[k]) usable[k] = 1;
endfunction

// Model ports for a ring that has settled: cut cables carry nothing and their ends are down,
// S0 blocks its secondary while closed, and every switch has flushed its ring ports
function automatic void case_settle_model(bit closed, bit cut[NumSwitches], bit flushed = 1);
  for (int k = 0; k < NumSwitches; k++) ring.set_cable(k, !cut[k], !cut[k]);
  ring.engine_ports(closed);
  if (flushed) ring.flush_ring_ports();
endfunction

// Ring ports of every switch as the model has them
task automatic case_expect_model_ports(string when);
  for (int s = 0; s < NumSwitches; s++)
    case_expect_ports(s, int'(ring.sw[s].state(0)), int'(ring.sw[s].state(1)), when);
endtask

// Broadcasts of random size from a station every gap_us on average, until the time given.
// Frames may be lost or flooded widely inside a topology change, never duplicated.
task automatic case_traffic(int sw, int port, real gap_us, realtime stop_at, int max_len = 1518,
                            int min_len = 64);
  fork
    while ($realtime < stop_at) begin
      inject(sw, port, lrs_frame::build(BroadcastMac, station_mac(sw, port),
                                        $urandom_range(max_len, min_len)));
      wait_us(gap_us * (0.5 + $urandom_range(100) / 100.0));
    end
  join_none
endtask

// Full-size unicast on every hop in both directions: station 2 of each switch sends to station
// 2 of the next one and station 3 to station 3 of the one before. With S0's secondary blocking
// every cable direction carries two flows, each one frame per period_us.
task automatic case_full_size_flows(real period_us, realtime stop_at, int len = 1518);
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      automatic int sw = s;
      automatic int port = l + 2;
      automatic int target = (l == 0) ? (s + 1) % NumSwitches : (s + NumSwitches - 1) % NumSwitches;
      fork
        begin
          wait_us($urandom_range(int'(period_us)));
          while ($realtime < stop_at) begin
            inject(sw, port, lrs_frame::build(station_mac(target, port), station_mac(sw, port), len));
            wait_us(period_us * (0.9 + $urandom_range(20) / 100.0));
          end
        end
      join_none
    end
endtask

// Test frames that the manager sent and got back or lost, from the counters read before and
// after: every frame is either back, lost or still on the ring. The rounds counted must be the
// rounds seen at the pins since the first read, give or take one at either read.
task automatic case_check_round_balance(int unsigned earlier[NumRingCnt], realtime since,
                                        string when);
  int unsigned now[NumRingCnt];
  int sent, settled, at_pins;
  for (int k = 0; k < NumRingCnt; k++) case_get_cnt(0, ring_cnt_e'(k), now[k]);
  sent = now[RCNT_TEST_SENT] - earlier[RCNT_TEST_SENT];
  at_pins = case_count(0, 0, CaseTest, 0, since);
  if (sent < at_pins - 1 || sent > at_pins + 1)
    tb_error($sformatf("S0 counted %0d rounds %s, and %0d test frames left its primary", sent,
                       when, at_pins));
  settled = (now[RCNT_TEST_RETURNED] - earlier[RCNT_TEST_RETURNED]) +
            (now[RCNT_TEST_LOST] - earlier[RCNT_TEST_LOST]);
  if (settled < 2 * sent - 4 || settled > 2 * sent + 4)
    tb_error($sformatf("S0 sent %0d rounds %s but %0d frames came back or were lost", sent, when,
                       settled));
endtask

// Test frames that S0 sent on its primary in the loss state, between two times: at least
// min_rounds, each marked not closed and carrying the locate flag. No client has a Disabled ring
// port then, so none sends a link-down report.
task automatic case_check_loss_rounds(realtime from, realtime to, int min_rounds, string when);
  int rounds = 0;
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (!case_match(entry, CaseTest, 0, from, 0, 0) || entry.at > to) continue;
    rounds++;
    if (!entry.flags[FlagOpen] || !entry.flags[FlagLocate])
      tb_error($sformatf("round %0d %s has flags 0x%02h, expected bit 0 and the locate flag",
                         entry.seq, when, entry.flags));
  end
  if (rounds < min_rounds)
    tb_error($sformatf("S0 sent %0d rounds %s, from %0.2f to %0.2f us, expected at least %0d",
                       rounds, when, from / 1000.0, to / 1000.0, min_rounds));
  for (int s = 1; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++)
      if (case_count(s, p, CaseDown, s, from) != 0)
        tb_error($sformatf("S%0d sent a link-down report on port %0d %s with both ring ports up", s,
                           p, when));
endtask

// Waits until no topology change or link report has left a ring port for quiet_us, so that every
// drop window has closed. The quiet time must be longer than the repeat spacing, or the wait can
// end between two copies of a change. The default suits the usual spacing of 124 us.
task automatic case_settle(real timeout_us, string when, real quiet_us = 160.0);
  realtime limit = $realtime + timeout_us * 1000.0;
  forever begin
    realtime last = -1.0e9;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 2; p++)
        foreach (case_log[s][p].frames[i])
          if (case_log[s][p].frames[i].ring && case_log[s][p].frames[i].kind != CaseTest &&
              case_log[s][p].frames[i].at > last)
            last = case_log[s][p].frames[i].at;
    if ($realtime - last > quiet_us * 1000.0) return;
    if ($realtime > limit) begin
      tb_error($sformatf("ring-control frames other than test frames still sent %0.0f us %s",
                         timeout_us, when));
      return;
    end
    wait_us(10.0);
  end
endtask

// Waits until no data frame has left a ring port for 300 us, so that aborted frames are resent.
// The abort checks that follow judge resends, so a ring that is still busy at the limit fails.
task automatic case_data_quiet(real timeout_us);
  realtime limit = $realtime + timeout_us * 1000.0;
  forever begin
    realtime last = -1.0e9;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 2; p++)
        foreach (case_log[s][p].frames[i])
          if (!case_log[s][p].frames[i].ring && case_log[s][p].frames[i].at > last)
            last = case_log[s][p].frames[i].at;
    if ($realtime - last > 300_000.0) return;
    if ($realtime > limit) begin
      tb_error($sformatf("data frames still left the ring ports %0.0f us on, the last at %0.2f us, so resends cannot be judged",
                         timeout_us, last / 1000.0));
      return;
    end
    wait_us(10.0);
  end
endtask

task automatic case_wait_until(realtime at);
  if (at > $realtime) #(at - $realtime);
endtask

task automatic case_counts(int sw, output int unsigned counts[NumRingCnt]);
  for (int k = 0; k < NumRingCnt; k++) case_get_cnt(sw, ring_cnt_e'(k), counts[k]);
endtask


task automatic case_wait_cnt(int sw, ring_cnt_e counter, int unsigned value, real timeout_us,
                             string when, output realtime at);
  int unsigned now;
  realtime limit = $realtime + timeout_us * 1000.0;
  at = -1.0;
  do begin
    case_get_cnt(sw, counter, now);
    if (now >= value) begin
      at = $realtime;
      return;
    end
    wait_us(1.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d ring counter %s still %0d after %0.0f us %s, expected %0d", sw,
                     counter.name(), now, timeout_us, when, value));
endtask

task automatic case_wait_free_cells(int sw, int low, int high, real timeout_us, string when);
  logic [31:0] free;
  realtime limit = $realtime + timeout_us * 1000.0;
  do begin
    env[sw].read(RegFreeCells, free);
    if (free >= low && free <= high) return;
    wait_us(2.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d has %0d free cells %s, expected %0d to %0d within %0.0f us", sw, free,
                     when, low, high, timeout_us));
endtask

// block 1: corner cases of the requirements

// One test frame lost below the threshold. The next round is urgent and carries the locate flag,
// which no client answers because none has a Disabled ring port. Its return clears the counts,
// and nothing opens.
task automatic test_ring_single_loss();
  int unsigned earlier[NumRingCnt];
  bit usable[NumSwitches];
  case_sent last, lost, urgent, after;
  logic [31:0] miss;
  logic [7:0] causes;
  realtime counted_at;

  case_all_usable(usable);
  case_watch_start();
  case_irq_clear(0);
  case_counts(0, earlier);
  counted_at = $realtime;

  // Continuity frames go between the rounds, so the next round's direction 1 is picked out by
  // its type. The frame of this round has ended at the pins once it is logged, so it is left alone.
  case_next_round(1, last);
  wait_us(1.0);
  case_spoil(1, 0, CaseTest, 0, 0, $realtime + 200_000.0, case_spoiled[1][0] + 1);
  wait_us(370.0);

  lost = case_test_frame(0, 1, last.seq + 1);
  urgent = case_test_frame(0, 0, last.seq + 2);
  after = case_test_frame(0, 0, last.seq + 3);
  if (lost == null || urgent == null || after == null) begin
    tb_error($sformatf("S0 did not send rounds %0d to %0d", last.seq + 1, last.seq + 3));
  end else begin
    if (lost.flags[1]) tb_error("the round that lost a frame was already urgent");
    if (!urgent.flags[1]) tb_error($sformatf("round %0d after the loss is not urgent", urgent.seq));
    if (after.flags[1]) tb_error($sformatf("round %0d after a full return is still urgent", after.seq));
    if (lost.flags[0] || urgent.flags[0] || after.flags[0])
      tb_error("a test frame says the ring is not closed");
    if (lost.flags[FlagLocate] || !urgent.flags[FlagLocate] || after.flags[FlagLocate])
      tb_error($sformatf("rounds %0d to %0d have flags 0x%02h, 0x%02h and 0x%02h, expected the locate flag on the urgent round only",
                         lost.seq, after.seq, lost.flags, urgent.flags, after.flags));
  end
  for (int s = 1; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++)
      if (case_count(s, p, CaseDown, s, counted_at) != 0)
        tb_error($sformatf("S%0d sent a link-down report on port %0d with both ring ports up", s, p));

  case_check_spoiled(1, 0, 1);
  case_cnt_is(0, RCNT_TEST_LOST, earlier[RCNT_TEST_LOST] + 1, "after one spoiled frame");
  case_cnt_is(0, RCNT_TEST_LATE, earlier[RCNT_TEST_LATE], "after one spoiled frame");
  case_cnt_is(0, RCNT_OPENED, 0, "after one spoiled frame");
  case_cnt_is(0, RCNT_TOPO_SENT, earlier[RCNT_TOPO_SENT], "after one spoiled frame");
  case_cnt_is(0, RCNT_LOSS, 0, "after one spoiled frame");
  case_check_round_balance(earlier, counted_at, "around one spoiled frame");
  case_read(0, RegRingMiss, miss);
  if (miss[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h after the urgent round returned", miss[11:0]));
  case_expect_status(0, 8'h01, 8'h3F, "after one spoiled frame");
  case_irq(0, causes);
  if (causes[IrqRingState] || causes[IrqTestLoss])
    tb_error($sformatf("S0 interrupt causes 0x%02h after one loss below the threshold", causes));
  for (int s = 0; s < NumSwitches; s++)
    case_expect_ports(s, CaseForwarding, s == 0 ? CaseBlocking : CaseForwarding,
                      "after one spoiled frame");
  if (case_count(0, 0, CaseChange) + case_count(0, 1, CaseChange) != 0)
    tb_error("S0 sent a topology change for a loss below the threshold");

  usable[0] = 0;
  case_probe_all(usable, "after one spoiled frame");
endtask

// Cables 1 and 2 fail together, which cuts S2 off. When cable 1 is repaired, the manager's
// release round cannot return. It carries the locate flag, and S2 and S3, the ends of cable 2,
// answer it with link-down reports that carry its sequences. That shows the manager a Disabled
// port, so its release frees the held ports and S2 is reached again. The second repair closes
// the ring.
task automatic test_ring_two_cuts();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime at, repaired;
  case_sent release_frame, failed;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();

  sb.change_begin();
  cut_ring_cable(1, 1000.0);
  cut_ring_cable(2, 1000.0);
  case_wait_state(0, CaseOpen, 300.0, "after cables 1 and 2 failed", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 1, 1, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with cables 1 and 2 cut");
  case_cnt_is(0, RCNT_OPENED, 1, "after the double cut");
  case_cnt_range(0, RCNT_DOWN_RECEIVED, 1, 6, "after the double cut");
  case_cnt_range(1, RCNT_DOWN_SENT, 1, 3, "after the double cut");
  case_cnt_range(3, RCNT_DOWN_SENT, 1, 3, "after the double cut");
  usable = '{1, 0, 0, 1};
  case_probe(1, 2, usable, "with S2 cut off");
  case_probe(3, 3, usable, "with S2 cut off");
  case_probe(2, 2, usable, "from the cut-off S2");

  sb.change_begin();
  repaired = $realtime;
  restore_ring_cable(1);
  case_wait_port(2, 0, CaseForwarding, 900.0, "after cable 1 was repaired", at);
  case_wait_port(1, 1, CaseForwarding, 200.0, "after cable 1 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  release_frame = case_first(0, 1, CaseChange, 0, repaired, 8'h05, 8'h05);
  if (release_frame == null) begin
    tb_error("S0 sent no release after the link-up reports of cable 1");
  end else begin
    failed = case_test_frame(0, 1, release_frame.topo);
    if (failed == null || !failed.flags[1] || failed.at < repaired)
      tb_error($sformatf("the release names round %0d, which is not an urgent round sent after the repair",
                         release_frame.topo));
    else if (release_frame.at < failed.at + 45_000.0)
      tb_error($sformatf("the release left %0.1f us after its round started, before the round ended",
                         (release_frame.at - failed.at) / 1000.0));
    if (failed != null && !failed.flags[FlagLocate])
      tb_error($sformatf("round %0d, asked for by a link-up report, has flags 0x%02h without the locate flag",
                         failed.seq, failed.flags));
    if (failed != null) case_check_answers(failed, release_frame.at);
  end
  case_cnt_range(0, RCNT_UP_RECEIVED, 1, 20, "after cable 1 was repaired");
  case_cnt_range(1, RCNT_UP_SENT, 1, 20, "after cable 1 was repaired");
  case_cnt_range(2, RCNT_UP_SENT, 1, 20, "after cable 1 was repaired");
  case_expect_state(0, CaseOpen, "with cable 2 still cut");
  case_expect_status(1, 8'h00, 8'h30, "after the release");
  case_expect_status(2, 8'h00, 8'h30, "after the release");
  cut = '{0, 0, 1, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with only cable 2 cut");
  usable = '{1, 1, 0, 1};
  case_probe_all(usable, "with only cable 2 cut");

  sb.change_begin();
  restore_ring_cable(2);
  case_wait_state(0, CaseClosed, 700.0, "after both repairs", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after both repairs");
  case_cnt_is(0, RCNT_OPENED, 1, "after both repairs");
  case_cnt_is(0, RCNT_CLOSED, 1, "after both repairs");
  case_expect_status(0, 8'h01, 8'h3F, "after both repairs");
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h00, 8'h30, "after both repairs");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after both repairs");
endtask

// Link-down reports with which S2 and S3, the ends of cable 2, answer a round's locate flag:
// S2 reports its port 1 on port 0, through S1 to S0's secondary, and S3 its port 0 on port 1,
// straight to S0's primary. At least one must have reached S0 by the time given, and each
// carries the round's test and topology-change sequences.
task automatic case_check_answers(case_sent round, realtime by);
  int ends[2][2] = '{'{2, 1}, '{3, 0}};  // origin and failed port
  int answers = 0;
  foreach (ends[e]) begin
    int last_sw = (ends[e][0] == 2) ? 1 : 3;
    int last_port = (ends[e][0] == 2) ? 0 : 1;
    foreach (case_log[last_sw][last_port].frames[i]) begin
      case_sent entry = case_log[last_sw][last_port].frames[i];
      realtime ends_at = entry.at + (entry.data.size() + 8) * 80.0;
      if (!case_match(entry, CaseDown, ends[e][0], round.at, 0, 0) || !entry.good ||
          entry.seq != round.seq)
        continue;
      $display("case: S%0d answered round %0d, its report ends at S0 by %0.2f us", ends[e][0],
               round.seq, ends_at / 1000.0);
      if (entry.topo != round.topo || entry.data[20] != 8'(ends[e][1]) || entry.flags != 0)
        tb_error($sformatf("S%0d answered round %0d with topology-change sequence %0d, port %0d and flags 0x%02h, expected %0d, %0d and 0",
                           ends[e][0], round.seq, entry.topo, entry.data[20], entry.flags,
                           round.topo, ends[e][1]));
      if (ends_at < by) answers++;
    end
  end
  if (answers == 0)
    tb_error($sformatf("no end of cable 2 answered the locate flag of round %0d by %0.2f us",
                       round.seq, by / 1000.0));
endtask

// Cable 1 drops for 6 us and is back before the opening topology change reaches S2. The held
// ports must wait for the change that closes the ring, not take the opening change as a release.
task automatic test_ring_flap_flush();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime down_at, up_at, open_at, closed_at, at;
  realtime released[2];
  case_sent opening, reached_s2, closing;

  case_clear_cnt(0);
  case_watch_start();
  sb.change_begin();
  case_traffic(3, 2, 40.0, $realtime + 400_000.0, 300);
  case_traffic(0, 3, 40.0, $realtime + 400_000.0, 300);
  wait_us(30.0);

  down_at = $realtime;
  case_flap(1, 6_000.0, 500.0);
  up_at = $realtime;
  case_wait_cnt(0, RCNT_OPENED, 1, 100.0, "after the flap of cable 1", open_at);
  case_wait_state(0, CaseClosed, 800.0, "after the flap of cable 1", at);
  wait_us(500.0);
  sb.change_end();

  // the flap must have landed inside the opening
  opening = case_first(0, 1, CaseChange, 0, down_at, 8'h01, 8'h01);
  reached_s2 = case_first(3, 0, CaseChange, 0, down_at, 8'h01, 8'h01);
  if (opening == null || reached_s2 == null)
    tb_error("no opening topology change went towards S1 and S2");
  else if (reached_s2.at < up_at)
    tb_error($sformatf("the opening change left S3 towards S2 at %0t, before cable 1 was back at %0t, so the case was not reached",
                       reached_s2.at, up_at));
  closing = case_first(0, 1, CaseChange, 0, up_at, 8'h01, 8'h00);
  if (closing == null) tb_error("S0 sent no closing topology change");
  else if (opening != null && !seq_newer(16'(closing.seq), 16'(opening.seq)))
    tb_error($sformatf("closing change %0d is not newer than opening change %0d", closing.seq,
                       opening.seq));

  // each held port forwards only after S0 blocked its secondary again
  closed_at = case_seen(0, 1, CaseBlocking, open_at);
  released[0] = case_seen(1, 1, CaseForwarding, up_at);
  released[1] = case_seen(2, 0, CaseForwarding, up_at);
  if (closed_at < 0.0) tb_error("the watcher never saw S0's secondary block again");
  if (case_seen(1, 1, CaseBlocking, up_at) < 0.0 || case_seen(2, 0, CaseBlocking, up_at) < 0.0)
    tb_error("the watcher never saw the returning ports of cable 1 held Blocking");
  foreach (released[i])
    if (released[i] < 0.0) tb_error($sformatf("returning port %0d of cable 1 never forwarded", i));
    else if (closed_at >= 0.0 && released[i] < closed_at)
      tb_error($sformatf("returning port %0d of cable 1 forwarded at %0t, before S0 closed at %0t",
                         i, released[i], closed_at));

  case_cnt_is(0, RCNT_OPENED, 1, "after the flap");
  case_cnt_is(0, RCNT_CLOSED, 1, "after the flap");
  case_expect_status(0, 8'h01, 8'h3F, "after the flap");
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h00, 8'h30, "after the flap");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the flap");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the flap");
endtask

// P = 50 us. S1's CPU fills the shared buffer with directed full-size frames, first for all four
// MAC ports, so the ring links out of S1 are busy with 1514-byte frames, then for its local ports
// only, which keeps the buffer full for milliseconds. The busy links may cost test frames and put
// the manager into the loss state, but no port is Disabled, so the ring must not open. We wait
// for it to be closed, and then S0's primary cable is cut. Every topology change that S0 sends
// towards S1 while the buffer is full must still be relayed by S1.
task automatic test_ring_reserve();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  static bit filling;  // read by a join_none process
  bit [4:0] fill_mask;
  realtime full_at, cut_at, drained_at, at;
  int unsigned opened_before_cut, no_cell_before, no_cell_after, blocked;
  logic [31:0] status;
  int changes, relayed, data_out;
  logic [31:0] value;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  for (int p = 0; p < 4; p++)
    for (int q = 0; q < 4; q++) env[1].write(lrs_model_pkg::thresh_addr(p, q), 1023);

  // The frames are addressed to S1's own station on port 2, which S2 has learned on its port 0,
  // so S2 filters them and S0 drops them at its blocking secondary.
  sb.change_begin();
  filling = 1;
  fill_mask = 5'b01111;
  fork
    for (int i = 0; filling; i++)
      inject(1, 4, lrs_frame::build(station_mac(1, 2), switch_mac(1) + 48'h10, 1518),
             {2'(i % 4), fill_mask, 1'b1});
  join_none
  case_wait_free_cells(1, 0, 8, 900.0, "while S1's CPU fills the buffer");
  full_at = $realtime;

  // Frames already on their way in from the CPU keep the old mask, so the cut waits for them.
  fill_mask = 5'b01100;
  wait_us(30.0);
  case_status(0, status);
  if (status[1:0] != 2'(CaseClosed)) case_wait_state(0, CaseClosed, 1_500.0, "with S1's buffer full", at);
  env[1].read(RegCntNoCell, value);
  no_cell_before = value;
  case_get_cnt(0, RCNT_OPENED, opened_before_cut);
  if (opened_before_cut != 0)
    tb_error($sformatf("the ring opened %0d times before the cut, with every cable intact and P = 50 us",
                       opened_before_cut));
  cut_at = $realtime;
  cut_ring_cable(3, 1000.0);
  case_wait_cnt(0, RCNT_OPENED, opened_before_cut + 1, 300.0, "after cable 3 was cut", at);
  wait_us(420.0);
  env[1].read(RegCntNoCell, value);
  no_cell_after = value;
  if (no_cell_after == no_cell_before)
    tb_error("S1 refused no frame for lack of cells while the changes passed, so the buffer was not full");

  // drain: S1's CPU stops and its local ports discard what they hold
  filling = 0;
  drained_at = $realtime;
  env[1].write(RegPortState, 32'h0000_025A);
  case_wait_free_cells(1, 500, 512, 400.0, "after S1's local ports were blocked");

  // every change S0 sent towards S1 while the buffer was full left S1 towards S2
  foreach (case_log[0][1].frames[i]) begin
    case_sent sent = case_log[0][1].frames[i];
    bit found = 0;
    if (!sent.ring || sent.kind != CaseChange || sent.at < full_at || sent.at > drained_at)
      continue;
    changes++;
    foreach (case_log[1][1].frames[j]) begin
      case_sent out = case_log[1][1].frames[j];
      if (out.ring && out.kind == CaseChange && out.origin == switch_mac(0) &&
          out.seq == sent.seq && out.flags == sent.flags && out.at > sent.at && out.good)
        found = 1;
    end
    if (found) relayed++;
    else tb_error($sformatf("S1 did not relay topology change %0d (flags 0x%02h) sent at %0t with its buffer full",
                            sent.seq, sent.flags, sent.at));
  end
  if (changes < 3)
    tb_error($sformatf("S0 sent %0d topology changes towards S1 while its buffer was full, expected at least the 3 repeats of the opening",
                       changes));
  case_cnt_range(2, RCNT_TOPO_RECEIVED, relayed, relayed + 10, "after the changes passed S1");

  // S0's secondary dropped every data frame S1 sent on its port 0 while the ring was closed
  foreach (case_log[1][0].frames[i])
    if (!case_log[1][0].frames[i].ring && case_log[1][0].frames[i].good &&
        case_log[1][0].frames[i].at < cut_at) data_out++;
  case_port_cnt(0, 1, PortCntBlocked, blocked);
  if (opened_before_cut == 0 && (blocked + 2 < data_out || blocked > data_out))
    tb_error($sformatf("S0 port 1 counted %0d blocked frames, S1 sent it %0d data frames before the cut",
                       blocked, data_out));
  $display("ring_reserve: %0d topology changes relayed by S1 with a full buffer, %0d frames refused for cells",
           relayed, no_cell_after);

  // the model does not follow a full buffer
  case_own_counter(1, RegCntNoCell);

  env[1].write(RegPortState, 32'h0000_02AA);
  case_wait_free_cells(1, 512, 512, 400.0, "after the drain");
  restore_ring_cable(3);
  case_wait_state(0, CaseClosed, 800.0, "after cable 3 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

// S2's station X streams small frames to S0's station D through S3, whose port 1 towards S0 is
// held up by four full-size frames, so about 70 of X's frames queue behind them, more than the
// repeats of the opening change last. Once the last full-size frame has left, cable 2 fails
// with only S2's link going down. S3's end hears nothing and falls silent about 30 us later,
// but the opening change reaches it first, so S3 goes on sending X's old frames to S0's primary
// until then. X stops at the cut. S0 must end with no entry for X, because every frame of X
// that reached it after its flush was old, and X is then learned on port 1.
task automatic test_ring_relearn();
  mac_t x = station_mac(2, 2);
  mac_t d = station_mac(0, 2);
  // static: a join_none process may take its own copy of an automatic it only reads
  static bit streaming;
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime at;
  int unsigned window_drops, discards;
  logic [31:0] result, entry;
  lrs_frame frame;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();

  for (int i = 0; i < 2; i++) begin
    inject(3, 2, lrs_frame::build(station_mac(0, 3), station_mac(3, 2), 1518));
    inject(3, 3, lrs_frame::build(station_mac(0, 3), station_mac(3, 3), 1518));
  end
  streaming = 1;
  fork
    while (streaming) begin
      inject(2, 2, lrs_frame::build(d, x, 64));
      wait_us(6.8);
    end
  join_none
  // The urgent rounds that the load brings cut the full-size frames and delay them, so the cut
  // waits for the fourth one to leave whole.
  begin
    realtime limit = $realtime + 1_200_000.0;
    int whole;
    do begin
      wait_us(1.0);
      whole = 0;
      foreach (watch.records[i]) begin
        lrs_wire_record rec = watch.records[i];
        if (rec.sw == 3 && rec.port == 1 && rec.good && rec.frame.size() == 1518 &&
            (rec.sa == station_mac(3, 2) || rec.sa == station_mac(3, 3)))
          whole++;
      end
    end while (whole < 4 && $realtime < limit);
    if (whole < 4) tb_error($sformatf("S3 sent %0d of the four full-size frames whole on port 1", whole));
  end
  wait_us(10.0);

  case_cut(2, 1000.0, -1.0);
  streaming = 0;
  case_wait_cnt(0, RCNT_OPENED, 1, 100.0, "after cable 2 failed at S2's end", at);
  wait_us(600.0);
  sb.change_end();

  env[0].fdb_command(lrs_pkg::FDB_CMD_READ, x, 0, 0, result, entry);
  if (result[1:0] != 2'(lrs_pkg::FDB_RES_NOT_FOUND))
    tb_error($sformatf("S0 holds X on port %0d after the opening (result %0d), learned from a frame that left S3 before its purge",
                       entry[2:0], result[1:0]));
  case_get_cnt(0, RCNT_WINDOW_DROP, window_drops);
  if (window_drops == 0)
    tb_error("S0 dropped no data frame in the drop window of its primary, though S3 sent X's old frames into it");
  case_port_cnt(3, 1, PortCntDiscard, discards);
  if (discards == 0) tb_error("S3 discarded none of X's frames queued on its port 1 at the flush");
  $display("ring_relearn: S0 dropped %0d frames in its drop windows, S3 discarded %0d queued frames",
           window_drops, discards);

  // X is learned on the other ring port, and D reaches it
  cut = '{0, 0, 1, 0};
  case_settle_model(0, cut);
  ring.sw[3].link_up[0] = 1;
  ring.set_silent(2, 0, 1);
  case_expect_model_ports("with cable 2 cut");
  case_status(3, result);
  if (result[7] !== 1'b1)
    tb_error($sformatf("S3 RegRingStatus 0x%03h with cable 2 cut, expected port 0 silent", result[8:0]));
  usable = '{1, 1, 0, 1};
  case_settle(1_000.0, "with cable 2 cut");
  case_probe(2, 2, usable, "from X after the opening");
  env[0].fdb_command(lrs_pkg::FDB_CMD_READ, x, 0, 0, result, entry);
  if (result[1:0] != 2'(lrs_pkg::FDB_RES_OK) || entry[2:0] != 3'd1)
    tb_error($sformatf("S0 holds X with result %0d on port %0d, expected port 1", result[1:0],
                       entry[2:0]));
  // Three hops, on each of which the frame can wait for a continuity frame and be cut by an
  // urgent test frame of the open ring and sent again
  frame = lrs_frame::build(x, d, 200);
  inject(0, 2, frame);
  wait_us(150.0);
  if (station[2][0].count(frame.uid) != 1)
    tb_error($sformatf("X received D's frame %0d times", station[2][0].count(frame.uid)));

  sb.change_begin();
  restore_ring_cable(2);
  case_wait_state(0, CaseClosed, 800.0, "after cable 2 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  ring.set_silent(2, 0, 0);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

// block 2: review cases

// A second switch set up as manager. Both see the other's test frames, raise the interrupt,
// keep their secondaries blocking and never open. Each consumes the other's test frames, so
// neither gets its own back and each enters the loss state once. Protocol registers refuse
// writes while the engine runs.
task automatic test_ring_two_managers();
  bit usable[NumSwitches];
  bit slverr;
  logic [31:0] status;
  logic [7:0] causes;
  logic [11:0] locked[4] = '{RegRingInterval, RegRingThreshold, RegRingRepeat, RegRingWindow};
  logic [31:0] kept[4] = '{32'd100, 32'd3, 32'h007C_0003, 32'd16};

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();

  foreach (locked[i]) begin
    env[2].bus_get();
    env[2].apb.write(locked[i], 32'h0000_0005, slverr);
    env[2].bus_put();
    if (!slverr) tb_error($sformatf("S2 took a write of 0x%03h while its engine runs", locked[i]));
    env[2].read_expect(locked[i], kept[i], "protocol register after a refused write");
  end
  env[2].bus_get();
  env[2].apb.write(RegRingStatus, 32'h0000_0002, slverr);
  env[2].bus_put();
  if (!slverr) tb_error("S2 took a write of RegRingStatus");
  env[2].write(RegRingCtrl, 32'h3);
  env[2].read_expect(RegRingCtrl, 32'h1, "RegRingCtrl after a write of 3 while enabled");

  for (int s = 0; s < NumSwitches; s++) case_irq_clear(s);
  env[2].write(RegRingCtrl, 32'h0);
  env[2].write(RegCtrl, 32'h5);
  env[2].write(RegRingCtrl, 32'h1);
  wait_us(250.0);
  for (int i = 0; i < 20; i++) begin
    for (int s = 0; s < NumSwitches; s += 2) begin
      case_status(s, status);
      if (status[1:0] == 2'(CaseOpen) || !status[2])
        tb_error($sformatf("S%0d RegRingStatus 0x%02h with another manager on the ring", s, status[7:0]));
      case_expect_ports(s, CaseForwarding, CaseBlocking, "with two managers");
    end
    wait_us(20.0);
  end
  for (int s = 0; s < NumSwitches; s += 2) begin
    case_irq(s, causes);
    if (!causes[IrqOtherManager]) tb_error($sformatf("S%0d did not raise the other-manager cause", s));
    case_cnt_range(s, RCNT_OTHER_MANAGER, 2, 1000, "with two managers");
    case_cnt_is(s, RCNT_OPENED, 0, "with two managers");
    case_cnt_is(s, RCNT_LOSS, 1, "with two managers");
    case_expect_status(s, 8'h07, 8'h0F, "with two managers");
  end
  case_expect_ports(1, CaseForwarding, CaseForwarding, "with two managers");
  case_expect_ports(3, CaseForwarding, CaseForwarding, "with two managers");
  usable = '{0, 1, 0, 1};
  case_probe(0, 2, usable, "with two managers");
  case_probe(1, 3, usable, "with two managers");

  // back to one manager: the bit clears N x P after the last foreign test frame
  env[2].write(RegRingCtrl, 32'h0);
  env[2].write(RegCtrl, 32'h1);
  env[2].write(RegRingCtrl, 32'h1);
  wait_us(550.0);
  case_expect_status(0, 8'h01, 8'h3F, "after S2 went back to client");
  case_expect_status(2, 8'h00, 8'h3C, "after S2 went back to client");
  case_cnt_is(0, RCNT_OPENED, 0, "after S2 went back to client");
  for (int s = 0; s < NumSwitches; s++)
    case_expect_ports(s, CaseForwarding, s == 0 ? CaseBlocking : CaseForwarding,
                      "after S2 went back to client");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after S2 went back to client");
endtask

// Every test frame from S1 to S2 is spoiled while both links stay up. Direction 1 alone reaches
// the threshold, so S0 goes to one-way loss and keeps its secondary blocking. Its test frames
// carry the locate flag, which no client answers while every ring port is up. Cable 1 is then
// taken down at S1's end, which is one indication, and at S2's end, the second, which opens.
task automatic test_ring_one_way();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  case_sent round;
  realtime found_at, at;
  logic [31:0] miss, status;
  logic [7:0] causes;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_irq_clear(0);
  case_watch_start();

  case_spoil(2, 0, CaseTest, 0, 0, $realtime + 1_200_000.0);
  case_wait_state(0, CaseLoss, 700.0, "with direction 1 spoiled", found_at);
  case_expect_status(0, 8'h0B, 8'h3F, "at one-way loss");
  case_read(0, RegRingMiss, miss);
  if (miss[11:8] < 3 || miss[3:0] >= 3)
    tb_error($sformatf("S0 miss counts 0x%03h at one-way loss, expected direction 1 at 3 or more and shared below 3",
                       miss[11:0]));
  case_irq(0, causes);
  if (!causes[IrqTestLoss]) tb_error("S0 did not raise the test-loss cause at one-way loss");
  case_cnt_is(0, RCNT_LOSS, 1, "at one-way loss");

  // it stays there, blocking, for as long as the fault lasts
  for (int i = 0; i < 15; i++) begin
    case_status(0, status);
    if (status[1:0] != 2'(CaseLoss) || !status[3])
      tb_error($sformatf("S0 left one-way loss (RegRingStatus 0x%02h) while the fault lasts", status[7:0]));
    case_expect_ports(0, CaseForwarding, CaseBlocking, "during one-way loss");
    wait_us(20.0);
  end
  case_cnt_is(0, RCNT_OPENED, 0, "during one-way loss");
  case_cnt_is(0, RCNT_CLOSED, 0, "during one-way loss");
  case_cnt_is(0, RCNT_LOSS, 1, "during one-way loss");
  case_check_loss_rounds(found_at, $realtime, 2, "during one-way loss");

  // The cut falls 20 us into a normal round, so no round ends before S1's report is judged.
  // S2's end hears nothing from the cut on, and its report can reach S0 from 31 us after it.
  case_next_round(0, round);
  if (round.flags[FlagUrgent]) case_next_round(0, round);
  case_wait_until(round.at + 20_000.0);
  sb.change_begin();
  case_cut(1, 1000.0, -1.0);
  case_wait_cnt(0, RCNT_DOWN_RECEIVED, 1, 25.0, "after S1's end of cable 1 went down", at);
  case_expect_status(0, 8'h0B, 8'h0F, "with one end of cable 1 down");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "with one end of cable 1 down");
  phy[2][0].set_link(0);
  watch.link_event(2, 0);
  case_wait_state(0, CaseOpen, 30.0, "once both ends of cable 1 are down", at);
  case_cnt_is(0, RCNT_OPENED, 1, "once both ends of cable 1 are down");
  case_cnt_range(0, RCNT_DOWN_RECEIVED, 2, 6, "once both ends of cable 1 are down");
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 1, 0, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with cable 1 down");
  usable = '{1, 0, 1, 1};
  case_probe_all(usable, "with cable 1 down");

  sb.change_begin();
  restore_ring_cable(1);
  case_wait_state(0, CaseClosed, 800.0, "after cable 1 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  case_check_spoiled(2, 0, case_spoiled[2][0]);
  if (case_spoiled[2][0] < 4) tb_error($sformatf("only %0d test frames were spoiled", case_spoiled[2][0]));
  case_expect_status(0, 8'h01, 8'h3F, "after the repair");
  case_read(0, RegRingMiss, miss);
  if (miss[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h after the repair", miss[11:0]));
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

// Full-size unicast on every hop in both directions of an intact ring must neither open it nor
// put the manager into the loss state
task automatic case_false_open(int interval_us, int run_us);
  int unsigned lost, late;
  int aborts, by_test, by_flush, urgent;
  realtime started;

  for (int s = 0; s < NumSwitches; s++) begin
    case_clear_cnt(s);
    for (int p = 0; p < 2; p++) env[s].write(lrs_model_pkg::port_cnt_addr(p, PortCntTailDrop), 0);
  end
  case_watch_start();
  started = $realtime;
  case_full_size_flows(280.0, $realtime + run_us * 1000.0);
  wait_us(run_us);
  // Resent frames and urgent rounds add to a load near line rate, so the ring ports take up to
  // about 700 us to drain once the flows stop.
  case_data_quiet(2_500.0);
  case_check_place_refusals(started);

  case_cnt_is(0, RCNT_OPENED, 0, $sformatf("under full-size traffic at P = %0d us", interval_us));
  case_cnt_is(0, RCNT_LOSS, 0, $sformatf("under full-size traffic at P = %0d us", interval_us));
  case_expect_status(0, 8'h01, 8'h3F, "after full-size traffic");
  for (int s = 0; s < NumSwitches; s++)
    case_expect_ports(s, CaseForwarding, s == 0 ? CaseBlocking : CaseForwarding,
                      "after full-size traffic");
  case_get_cnt(0, RCNT_TEST_LOST, lost);
  case_get_cnt(0, RCNT_TEST_LATE, late);
  urgent = case_count(0, 0, CaseTest, 0, 0.0, 8'h02, 8'h02);
  case_check_aborts(aborts, by_test, by_flush, 1);
  $display("false open at P = %0d us: %0d test frames lost, %0d late, %0d urgent rounds, %0d data frames aborted",
           interval_us, lost, late, urgent, aborts);
  for (int d = 0; d < 2; d++) begin
    logic [31:0] last, min, max;
    ring_rtt(0, d, last, min, max);
    $display("false open at P = %0d us: round trip of direction %0d from %0.1f to %0.1f us",
             interval_us, d, min / 64.0, max / 64.0);
  end

  // Urgent test frames that a client did not pass on, each with the test frame that the client
  // sent on that port around its arrival, where a late frame of the round before shows up
  for (int d = 0; d < 2; d++)
    foreach (case_log[0][d].frames[i]) begin
      case_sent from = case_log[0][d].frames[i];
      if (!case_match(from, CaseTest, 0, 0.0, 8'h02, 8'h02)) continue;
      for (int hop = 1; hop < NumSwitches; hop++) begin
        int sw = (d == 0) ? NumSwitches - hop : hop;
        case_sent next = case_test_frame(sw, d, from.seq);
        case_sent earlier = null;
        if (next != null) begin
          from = next;
          continue;
        end
        foreach (case_log[sw][d].frames[j])
          if (case_match(case_log[sw][d].frames[j], CaseTest, 0, 0.0, 0, 0)
              && case_log[sw][d].frames[j].at < from.at + 12_000.0)
            earlier = case_log[sw][d].frames[j];
        $display("false open at P = %0d us: urgent test %0d of direction %0d sent to S%0d at %0.3f us was not passed on by its port %0d%s",
                 interval_us, from.seq, d, sw, from.at / 1000.0, d,
                 earlier == null ? "" : $sformatf(", which sent test %0d at %0.3f us", earlier.seq,
                                                  earlier.at / 1000.0));
        break;
      end
    end
endtask

// An intact ring under this load sends no ring-control frame but test frames, and the scoreboard
// fails any lost data frame, so a tail drop on a ring port can only be a ring-control frame that
// its place refused. A test frame that a client received and did not pass on was replaced in its
// place (or cut while being sent), which shows how often the replacement was asked for.
task automatic case_check_place_refusals(realtime since);
  int unsigned drops[NumSwitches][2];
  int refused = 0;
  int replaced = 0;
  int cut = 0;

  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) begin
      case_port_cnt(s, p, PortCntTailDrop, drops[s][p]);
      refused += drops[s][p];
      if (drops[s][p] != 0)
        tb_error($sformatf("S%0d port %0d counted %0d tail drops on an intact ring, each a refused ring-control frame",
                           s, p, drops[s][p]));
    end

  // the neighbour that feeds client s on its port 1 - p, for frames that s relays on port p
  for (int s = 1; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) begin
      case_port_log upstream = (p == 1) ? case_log[s - 1][1] : case_log[(s + 1) % NumSwitches][0];
      foreach (upstream.frames[i]) begin
        case_sent entry = upstream.frames[i];
        case_sent relayed;
        if (!entry.ring || !entry.good || entry.kind != CaseTest || entry.origin != switch_mac(0) ||
            entry.at < since || entry.at > $realtime - 200_000.0)
          continue;
        relayed = case_test_frame(s, p, entry.seq);
        if (relayed == null) replaced++;
        else if (relayed.aborted) cut++;
      end
    end
  $display("ring-control places: %0d test frames replaced at a client, %0d cut while sent, %0d refused",
           replaced, cut, refused);
endtask

task automatic test_ring_false_open();
  case_false_open(100, 2_500);
endtask

task automatic test_ring_false_open_fast();
  case_false_open(50, 1_500);
endtask

// P = 1 ms, and cables 0 and 3 next to the manager delay frames by 60 us. While both frames of
// the first round are on their last cable, S0's primary is reset for 20 reference clocks, so
// the ring opens. Both frames then return during the same round, which started before the
// opening, and must not close the ring. The next round, urgent after the return, closes it.
task automatic test_ring_late_test();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  case_sent first;
  realtime at;
  logic [31:0] status, last, min, max;
  int unsigned returned;

  cable[0].delay = 60_000.0;
  cable[3].delay = 60_000.0;
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  enable_ring_engine(1000);
  case_next_round(0, first);
  if (first == null || first.seq != 1) begin
    tb_error("S0 sent no first round");
    return;
  end

  sb.change_begin();
  case_wait_until(first.at + 100_000.0);
  watch.link_event(0, 0);
  reset_rmii(0, 0);
  watch.link_event(0, 0);
  case_wait_cnt(0, RCNT_OPENED, 1, 10.0, "after the reset of S0's primary", at);
  wait_us(80.0);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned);
  if (returned != 2)
    tb_error($sformatf("S0 counted %0d returns of its first round, whose frames came back after the opening",
                       returned));
  case_cnt_is(0, RCNT_TEST_LATE, 0, "after the first round came back");
  for (int d = 0; d < 2; d++) begin
    ring_rtt(0, d, last, min, max);
    if (last < 120 * 64 || last > 160 * 64)
      tb_error($sformatf("S0 round trip of direction %0d is %0d cycles, expected about 140 us", d, last));
  end
  while ($realtime < first.at + 990_000.0) begin
    case_status(0, status);
    if (status[1:0] != 2'(CaseOpen))
      tb_error($sformatf("S0 RegRingStatus 0x%02h at %0t: a round started before the opening closed the ring",
                         status[7:0], $realtime));
    if (status[1:0] != 2'(CaseOpen)) break;
    wait_us(20.0);
  end
  case_cnt_is(0, RCNT_CLOSED, 0, "before the second round");

  case_wait_state(0, CaseClosed, 300.0, "after the second round", at);
  wait_us(450.0);
  sb.change_end();
  case_cnt_is(0, RCNT_OPENED, 1, "at the end");
  case_cnt_is(0, RCNT_CLOSED, 1, "at the end");
  cable[0].delay = 50.0;
  cable[3].delay = 50.0;
  // Frames sent since the change queue at the far PHY behind those still on the 60 us cable, and
  // the continuity frames keep that backlog long, so the probes wait until it has been played.
  wait_us(70.0);
  foreach (cable[k])
    if (k == 0 || k == 3)
      for (int d = 0; d < 2; d++) cable[k].side[d].wait_idle();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "at the end");
endtask

// RMII reset of one of S0's ring ports on a closed ring, under traffic. S0 opens. The port comes
// back Blocking and must not forward while the secondary does, which would close a loop through
// an unbroken ring, until the ring has closed again.
localparam lrs_pkg::mac_cnt_e CaseRxCounters[4] = '{lrs_pkg::MAC_CNT_RX_FRAMES, lrs_pkg::MAC_CNT_RX_BYTES,
                                                     lrs_pkg::MAC_CNT_ABORTED, lrs_pkg::MAC_CNT_RUNT};

task automatic case_manager_port_reset(int port);
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime reset_at, at;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  case_traffic(2, 2, 50.0, $realtime + 600_000.0, 400);
  case_traffic(3, 3, 50.0, $realtime + 600_000.0, 400);
  wait_us(40.0);

  reset_at = $realtime;
  watch.link_event(0, port);
  reset_rmii(0, port);
  watch.link_event(0, port);
  // A frame cut by the reset is counted as aborted only if a word of it reached the core, which
  // the pins do not show, so the port's receive counters are not compared.
  foreach (CaseRxCounters[k])
    env[0].skip_counter[lrs_model_pkg::mac_cnt_addr(port, CaseRxCounters[k])] = 1;
  case_wait_cnt(0, RCNT_OPENED, 1, 10.0, $sformatf("after the reset of S0 port %0d", port), at);
  wait_us(3.0);
  case_expect_ports(0, port == 0 ? CaseBlocking : CaseForwarding,
                    port == 1 ? CaseBlocking : CaseForwarding,
                    $sformatf("just after the reset of S0 port %0d", port));
  case_wait_state(0, CaseClosed, 400.0, $sformatf("after the reset of S0 port %0d", port), at);
  wait_us(650.0);
  sb.change_end();

  foreach (case_changes[i])
    if (case_changes[i].sw == 0 && case_changes[i].at > reset_at &&
        case_changes[i].ports == 4'b1010)
      tb_error($sformatf("both of S0's ring ports forwarded at %0t after the reset of port %0d",
                         case_changes[i].at, port));
  case_cnt_is(0, RCNT_OPENED, 1, "after the reset");
  case_cnt_is(0, RCNT_CLOSED, 1, "after the reset");
  case_expect_status(0, 8'h01, 8'h3F, "after the reset");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the reset");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the reset");
endtask

task automatic test_ring_manager_port_reset();
  case_manager_port_reset(0);
endtask

task automatic test_ring_secondary_reset();
  case_manager_port_reset(1);
endtask

// Waits until a switch is sending a full-size data frame on a ring port and has sent between 200
// and 300 bytes of it, and returns the frame's id and SFD time, or an id of -1 after the timeout
task automatic case_wait_long_frame(int sw, int port, real timeout_us, output longint uid,
                                    output realtime sfd);
  lrs_rmii_phy target = phy[sw][port];
  realtime limit = $realtime + timeout_us * 1000.0;
  uid = -1;
  sfd = -1.0;
  while ($realtime < limit) begin
    lrs_frame current;
    @(posedge target.vif.ref_clk);
    current = target.tx_frame;
    if (!target.tx_active || !target.sfd_seen || current == null) continue;
    if (current.data.size() < 200 || current.data.size() > 300) continue;
    if (get_be(current.data, 14, 2) != 64'(PayloadMagic) || get_be(current.data, 20, 2) < 1000)
      continue;
    uid = longint'(get_be(current.data, 16, 4));
    sfd = current.sfd_time;
    return;
  end
endtask

// Full-size unicast on every hop. One spoiled test frame makes the next round urgent, and its
// frames cut data frames, which are sent again once and arrive intact. Then cable 1 fails while
// S2 is sending a full-size frame toward S3, so S2's link-down report is queued behind its flush
// and cuts that frame. It and the other data frames cut by link-down reports and the opening
// change follow a flush, so they are never sent again.
task automatic test_ring_abort_resend();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  case_sent last;
  realtime at;
  int aborts, by_test, by_flush;
  longint target_uid;
  realtime target_sfd;
  case_sent target;
  case_sent after;
  int resent;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  case_full_size_flows(280.0, $realtime + 1_300_000.0);
  wait_us(300.0);

  case_next_round(1, last);
  cable[0].flip_bit(0, 0, 8 * 40 + 3);
  wait_us(450.0);
  case_check_aborts(aborts, by_test, by_flush, 1, $realtime - 300_000.0);
  if (by_test == 0) tb_error("the urgent round cut no data frame, so no resend was checked");
  case_cnt_is(0, RCNT_OPENED, 0, "after the urgent round");
  $display("ring_abort_resend: %0d data frames cut by urgent test frames and sent again", by_test);

  sb.change_begin();
  case_wait_long_frame(2, 1, 400.0, target_uid, target_sfd);
  if (target_uid < 0) tb_error("S2 sent no full-size data frame on port 1 within 400 us");
  cut_ring_cable(1, 1000.0);
  case_wait_state(0, CaseOpen, 300.0, "after cable 1 failed", at);
  wait_us(600.0);
  case_data_quiet(1_000.0);
  sb.change_end();
  case_check_aborts(aborts, by_test, by_flush, 0);
  if (by_flush == 0) tb_error("no data frame was cut by a link-down report or an opening change");

  // the frame that S2 was sending when the cable failed
  resent = 0;
  foreach (case_log[2][1].frames[i]) begin
    case_sent entry = case_log[2][1].frames[i];
    if (entry.uid != target_uid) continue;
    if (target == null && entry.at == target_sfd) target = entry;
    else if (target != null && entry.good) resent++;
  end
  if (target != null)
    foreach (case_log[2][1].frames[i])
      if (after == null && case_log[2][1].frames[i].ring && case_log[2][1].frames[i].at > target.at)
        after = case_log[2][1].frames[i];
  if (target_uid >= 0 &&
      (target == null || !target.aborted || after == null || after.kind != CaseDown || resent != 0))
    tb_error($sformatf("S2 port 1: frame %0d in transmission at the cable failure was %s, the next ring-control frame was type %0d, and it was sent again %0d times",
                       target_uid, target == null ? "not logged" : target.aborted ? "cut" : "not cut",
                       after == null ? -1 : after.kind, resent));
  else
    $display("ring_abort_resend: frame %0d, sent by S2 on port 1 when cable 1 failed, was cut by the link-down report and not sent again",
             target_uid);
  $display("ring_abort_resend: %0d data frames cut after a flush and discarded", by_flush);
  case_check_spoiled(1, 0, 1);

  restore_ring_cable(1);
  sb.change_begin();
  case_wait_state(0, CaseClosed, 800.0, "after cable 1 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

// Cable 1 fails and is repaired, and every copy of the topology change that closes the ring is
// spoiled before it reaches S1 or S2. The next test frame carries the new change sequence and
// must act as the change: release the held ports, and with check_flush, flush S1's ring ports.
task automatic case_lost_changes(bit check_flush);
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime cut_at, repaired, closed_at, at;
  realtime released[2];
  logic [31:0] result, entry;
  int test_seq, topo[3];
  int closing;
  case_sent opening, first_closing;

  case_watch_start();
  sb.change_begin();
  cut_at = $realtime;
  cut_ring_cable(1, 1000.0);
  case_wait_state(0, CaseOpen, 300.0, "after cable 1 failed", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 1, 0, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with cable 1 cut");
  if (check_flush) begin
    usable = '{1, 0, 1, 1};
    case_probe(0, 2, usable, "with cable 1 cut");
    env[1].fdb_command(lrs_pkg::FDB_CMD_READ, station_mac(0, 2), 0, 0, result, entry);
    if (result[1:0] != 2'(lrs_pkg::FDB_RES_OK) || entry[2:0] != 3'd0)
      tb_error($sformatf("S1 did not learn S0's station on port 0 (result %0d, port %0d)",
                         result[1:0], entry[2:0]));
  end
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);

  sb.change_begin();
  case_spoil(1, 0, CaseChange, 8'h01, 8'h00, $realtime + 900_000.0);
  case_spoil(2, 1, CaseChange, 8'h01, 8'h00, $realtime + 900_000.0);
  repaired = $realtime;
  restore_ring_cable(1);
  case_wait_state(0, CaseClosed, 500.0, "after cable 1 was repaired", at);
  case_wait_port(1, 1, CaseForwarding, 300.0, "after the ring closed", at);
  case_wait_port(2, 0, CaseForwarding, 300.0, "after the ring closed", at);
  wait_us(500.0);
  sb.change_end();

  // The closed manager answers a link-up report and its repeats once, so the close is one
  // change sent R times, whatever repeats of the reports arrive while the ports are still held.
  closing = case_count(0, 1, CaseChange, 0, repaired, 8'h01, 8'h00);
  if (closing != int'(env[0].model.ring_repeats))
    tb_error($sformatf("S0 sent %0d closing changes on its secondary after the repair, expected one change sent R = %0d times",
                       closing, env[0].model.ring_repeats));
  first_closing = case_first(0, 1, CaseChange, 0, repaired, 8'h01, 8'h00);
  foreach (case_log[0][1].frames[i]) begin
    case_sent entry = case_log[0][1].frames[i];
    if (case_match(entry, CaseChange, 0, repaired, 8'h01, 8'h00) && entry.seq != first_closing.seq)
      tb_error($sformatf("S0 sent closing change %0d at %0.2f us after closing change %0d",
                         entry.seq, entry.at / 1000.0, first_closing.seq));
  end
  if (case_spoiled[1][0] != closing ||
      case_spoiled[2][1] != case_count(3, 0, CaseChange, 0, repaired, 8'h01, 8'h00))
    tb_error($sformatf("S0 sent %0d closing changes on its secondary and S3 relayed %0d, but %0d and %0d were spoiled on the way to S1 and S2",
                       closing, case_count(3, 0, CaseChange, 0, repaired, 8'h01, 8'h00),
                       case_spoiled[1][0], case_spoiled[2][1]));
  // the opening and the closing each step the change sequence once
  opening = case_first(0, 1, CaseChange, 0, cut_at, 8'h01, 8'h01);
  if (opening == null || first_closing == null) begin
    tb_error("S0 sent no opening or no closing change on its secondary");
  end else begin
    int expected = (opening.seq + 1) & 16'hFFFF;
    if (first_closing.seq != expected)
      tb_error($sformatf("S0's closing change has sequence %0d after opening change %0d, expected %0d",
                         first_closing.seq, opening.seq, expected));
    for (int s = 0; s < 3; s++) ring_seq(s, test_seq, topo[s]);
    if (topo[0] != expected || topo[1] != expected || topo[2] != expected)
      tb_error($sformatf("change sequences S0 %0d, S1 %0d, S2 %0d, expected %0d: the test frames did not carry the change",
                         topo[0], topo[1], topo[2], expected));
  end
  closed_at = case_seen(0, 1, CaseBlocking, repaired);
  released[0] = case_seen(1, 1, CaseForwarding, repaired);
  released[1] = case_seen(2, 0, CaseForwarding, repaired);
  foreach (released[i])
    if (closed_at < 0.0 || released[i] < closed_at)
      tb_error($sformatf("held port %0d of cable 1 forwarded at %0t, S0 closed at %0t", i,
                         released[i], closed_at));
  if (check_flush) begin
    env[1].fdb_command(lrs_pkg::FDB_CMD_READ, station_mac(0, 2), 0, 0, result, entry);
    if (result[1:0] != 2'(lrs_pkg::FDB_RES_NOT_FOUND))
      tb_error($sformatf("S1 still holds S0's station on port %0d: the test frame that released its port did not flush",
                         entry[2:0]));
  end
  case_check_spoiled(1, 0, case_spoiled[1][0]);
  case_check_spoiled(2, 1, case_spoiled[2][1]);
  case_expect_status(0, 8'h01, 8'h3F, "after the repair");
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h00, 8'h30, "after the repair");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

task automatic test_ring_lost_changes();
  case_lost_changes(0);
endtask

task automatic test_ring_test_carries_change();
  case_lost_changes(1);
endtask

// Broadcasts from every station while cables fail, flap and are repaired. No station or CPU
// may get a frame twice.
task automatic test_ring_duplicates();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime stop_at, at;
  int aborts, by_test, by_flush;

  case_watch_start();
  sb.change_begin();
  stop_at = $realtime + 2_800_000.0;
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) case_traffic(s, l + 2, 100.0, stop_at, 300);
  wait_us(100.0);
  cut_ring_cable(1, 1000.0);
  wait_us(500.0);
  restore_ring_cable(1);
  wait_us(500.0);
  case_flap(3, 30_000.0, 1000.0);
  wait_us(500.0);
  case_cut(2, -1.0, 1000.0);
  wait_us(500.0);
  restore_ring_cable(2);
  case_wait_until(stop_at);
  case_wait_state(0, CaseClosed, 800.0, "after the last repair", at);
  wait_us(450.0);
  sb.change_end();

  case_data_quiet(1_000.0);
  case_check_aborts(aborts, by_test, by_flush, 0);
  case_expect_status(0, 8'h01, 8'h3F, "after the last repair");
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h00, 8'h30, "after the last repair");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the last repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the last repair");
  $display("ring_duplicates: %0d data frames cut by urgent frames", aborts);
endtask

// block 3: counterexamples of the protocol model

// A ring-control frame as another station would send it, played into port of switch sw
function automatic lrs_frame case_spoof(int sw, int port, int kind, bit [7:0] flags, int seq,
                                        int topo, mac_t origin);
  lrs_model_pkg::bytes_t data;
  lrs_frame frame = new();
  data = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype, ring_type_e'(kind),
                                         16'(seq));
  data[OffsetFlags] = flags;
  data[OffsetTopoSeq] = 8'(topo >> 8);
  data[OffsetTopoSeq+1] = 8'(topo);
  frame.data = lrs_model_pkg::wire_image(data);
  phy[sw][port].put(frame);
  case_own_counter(sw, lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_RX_FRAMES));
  case_own_counter(sw, lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_RX_BYTES));
  return frame;
endfunction

function automatic int case_relayed(int sw, int port, int kind, mac_t origin, int seq);
  int count = 0;
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (entry.ring && entry.good && entry.kind == kind && entry.origin == origin && entry.seq == seq)
      count++;
  end
  return count;
endfunction

// Starts a full-size broadcast from S1's station 2 so that S1's port 1 begins sending it about
// lead_us before the manager's next-but-one test frame of direction 1 reaches S1's relay queue.
// Returns the sequence of that round and the broadcast.
task automatic case_block_s1(real lead_us, output int seq, output lrs_frame big);
  case_sent last;
  case_next_round(1, last);
  seq = last.seq + 2;
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1518);
  // the broadcast reaches S1 in full 123 us after it starts, and the test frame 6.5 us after S0
  // sends it
  case_wait_until(last.at + 200_000.0 + 6_500.0 - (lead_us + 123_000.0));
  inject(1, 2, big);
endtask

// A test frame waits behind a full-size frame at S1 for longer than the interval. The next,
// urgent, round's frame must replace it and cut the data frame.
task automatic test_ring_urgent_replace();
  mac_t manager = switch_mac(0);
  lrs_frame big;
  int seq;
  int unsigned discards;
  case_sent urgent;
  int aborts, by_test, by_flush;
  bit cut_first;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  env[1].write(lrs_model_pkg::port_cnt_addr(1, PortCntDiscard), 0);
  case_watch_start();
  case_block_s1(12.0, seq, big);
  wait_us(450.0);
  case_data_quiet(1_000.0);

  urgent = case_test_frame(0, 1, seq + 1);
  if (case_test_frame(0, 1, seq) == null || urgent == null)
    tb_error($sformatf("S0 did not send rounds %0d and %0d", seq, seq + 1));
  else if (!urgent.flags[1])
    tb_error($sformatf("round %0d after the held-up round %0d is not urgent", seq + 1, seq));
  if (case_relayed(1, 1, CaseTest, manager, seq) != 0)
    tb_error($sformatf("S1 sent round %0d's frame although round %0d's replaced it", seq, seq + 1));
  if (case_relayed(1, 1, CaseTest, manager, seq + 1) != 1)
    tb_error($sformatf("S1 relayed round %0d's urgent frame %0d times", seq + 1,
                       case_relayed(1, 1, CaseTest, manager, seq + 1)));
  foreach (case_log[1][1].frames[i])
    if (case_log[1][1].frames[i].uid == big.uid) begin
      cut_first = case_log[1][1].frames[i].aborted;
      break;
    end
  if (!cut_first) tb_error("the urgent test frame did not cut the full-size frame on S1's port 1");
  case_port_cnt(1, 1, PortCntDiscard, discards);
  if (discards != 1)
    tb_error($sformatf("S1 port 1 counted %0d discards, expected the one replaced test frame", discards));
  case_check_aborts(aborts, by_test, by_flush, 1);
  case_cnt_is(0, RCNT_OPENED, 0, "after the replacement");
endtask

// S1's port 1 is busy with a full-size frame while a test frame and a link-up report of another
// station wait in its ring-control queue. A second report is dropped as a tail drop, and the
// next round's urgent test frame still takes the test frame's place.
task automatic test_ring_test_slot();
  mac_t manager = switch_mac(0);
  mac_t stranger = 48'h02_00_00_00_01_09;
  lrs_frame big;
  int seq;
  int unsigned discards, tail_drops;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  env[1].write(lrs_model_pkg::port_cnt_addr(1, PortCntDiscard), 0);
  env[1].write(lrs_model_pkg::port_cnt_addr(1, PortCntTailDrop), 0);
  case_watch_start();
  sb.change_begin();
  case_block_s1(12.0, seq, big);
  wait_us(123.0 + 12.0 + 20.0);
  void'(case_spoof(1, 0, CaseUp, 8'h00, 101, 0, stranger));
  wait_us(10.0);
  void'(case_spoof(1, 0, CaseUp, 8'h00, 102, 0, stranger));
  wait_us(450.0);
  sb.change_end();

  if (case_relayed(1, 1, CaseUp, stranger, 101) != 1)
    tb_error("S1 did not relay the first link-up report, which found the other place free");
  if (case_relayed(1, 1, CaseUp, stranger, 102) != 0)
    tb_error("S1 relayed the second link-up report, which found both places taken");
  if (case_relayed(1, 1, CaseTest, manager, seq) != 0 ||
      case_relayed(1, 1, CaseTest, manager, seq + 1) != 1)
    tb_error($sformatf("S1 relayed round %0d %0d times and round %0d %0d times, expected 0 and 1",
                       seq, case_relayed(1, 1, CaseTest, manager, seq), seq + 1,
                       case_relayed(1, 1, CaseTest, manager, seq + 1)));
  case_port_cnt(1, 1, PortCntTailDrop, tail_drops);
  case_port_cnt(1, 1, PortCntDiscard, discards);
  if (tail_drops != 1 || discards != 1)
    tb_error($sformatf("S1 port 1 counted %0d tail drops and %0d discards, expected 1 and 1",
                       tail_drops, discards));
endtask

// S1 receives a topology change of another station while its port 1 is busy and a report already
// waits there, so the relay is dropped. S1 must still open the drop window of port 1, and drop
// S2's frames that start in it.
task automatic test_ring_window_without_relay();
  mac_t stranger = 48'h02_00_00_00_01_09;
  lrs_frame big;
  static bit streaming;  // read by a join_none process
  int unsigned drops, tail_drops;
  realtime start;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  env[1].write(lrs_model_pkg::port_cnt_addr(1, PortCntTailDrop), 0);
  case_watch_start();
  sb.change_begin();
  start = $realtime;
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1518);
  inject(1, 2, big);
  streaming = 1;
  fork
    begin
      wait_us(100.0);
      while (streaming) begin
        inject(2, 3, lrs_frame::build(BroadcastMac, station_mac(2, 3), 64));
        wait_us(6.8);
      end
    end
  join_none
  case_wait_until(start + 135_000.0);
  void'(case_spoof(1, 0, CaseUp, 8'h00, 201, 0, stranger));
  wait_us(10.0);
  case_cnt_is(1, RCNT_WINDOW_DROP, 0, "before the change of another station");
  void'(case_spoof(1, 0, CaseChange, 8'h00, 0, 0, stranger));
  wait_us(40.0);

  // The report reaches S0 later and makes it close the ring again with its own change, so the
  // counters are read before that.
  case_port_cnt(1, 1, PortCntTailDrop, tail_drops);
  if (tail_drops != 1) tb_error($sformatf("S1 port 1 counted %0d tail drops, expected 1", tail_drops));
  case_cnt_is(1, RCNT_TOPO_RECEIVED, 1, "after the change of another station");
  case_get_cnt(1, RCNT_WINDOW_DROP, drops);
  if (drops == 0)
    tb_error("S1 dropped none of S2's frames after a change whose relay was dropped: no drop window opened");
  wait_us(20.0);
  streaming = 0;
  wait_us(400.0);
  sb.change_end();
  if (case_relayed(1, 1, CaseUp, stranger, 201) != 1)
    tb_error("S1 did not relay the link-up report that took the other place");
  if (case_relayed(1, 1, CaseChange, stranger, 0) != 0)
    tb_error("S1 relayed the topology change, so the case of a dropped relay was not reached");
endtask

// Data frames that S1 started towards S0's blocking secondary before it purged must not reach
// S0's stations once S0 has opened. Both of S1's stations send small broadcasts at line rate, so
// S1's port 0 queue fills to its threshold. Their copies reach S0 the long way first, and the
// copies queued on port 0 are hundreds of microseconds old when cable 2 fails.
task automatic test_ring_open_window();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  static bit running;  // read by a join_none process
  realtime at;
  int unsigned drops, discards;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  running = 1;
  fork
    while (running) begin
      inject(1, 2, lrs_frame::build(BroadcastMac, station_mac(1, 2), 64));
      wait_us(6.8);
    end
    while (running) begin
      inject(1, 3, lrs_frame::build(BroadcastMac, station_mac(1, 3), 64));
      wait_us(6.8);
    end
  join_none
  wait_us(700.0);
  cut_ring_cable(2, 1000.0);
  case_wait_state(0, CaseOpen, 300.0, "after cable 2 failed", at);
  wait_us(100.0);
  running = 0;
  wait_us(500.0);
  sb.change_end();

  case_get_cnt(0, RCNT_WINDOW_DROP, drops);
  case_port_cnt(1, 0, PortCntDiscard, discards);
  if (drops == 0) tb_error("S0 dropped nothing in the drop window of its secondary");
  if (discards == 0) tb_error("S1 purged nothing from its port 0 queue, so no old copy was waiting");
  $display("ring_open_window: S0 dropped %0d frames in its windows, S1 purged %0d", drops, discards);

  restore_ring_cable(2);
  sb.change_begin();
  case_wait_state(0, CaseClosed, 800.0, "after cable 2 was repaired", at);
  wait_us(450.0);
  sb.change_end();
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("after the repair");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "after the repair");
endtask

// Cable 1 flaps and the ring opens and closes again. Then the first link-down report that S1
// sent is played again into S0's secondary, as if it had been held up on the way. It is older
// than the round that closed the ring, so S0 counts it as stale and stays closed.
task automatic test_ring_stale_report();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime down_at, at;
  case_sent report;
  lrs_frame copy;
  int unsigned stale;

  case_watch_start();
  sb.change_begin();
  down_at = $realtime;
  case_flap(1, 6_000.0, 500.0);
  case_wait_cnt(0, RCNT_OPENED, 1, 100.0, "after the flap", at);
  case_wait_state(0, CaseClosed, 800.0, "after the flap", at);
  wait_us(450.0);
  sb.change_end();
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);

  report = case_first(1, 0, CaseDown, 1, down_at);
  if (report == null) begin
    tb_error("S1 sent no link-down report for the flap");
  end else begin
    copy = lrs_frame::from_bytes(report.data);
    phy[0][1].put(copy);
    case_own_counter(0, lrs_model_pkg::mac_cnt_addr(1, lrs_pkg::MAC_CNT_RX_FRAMES));
    case_own_counter(0, lrs_model_pkg::mac_cnt_addr(1, lrs_pkg::MAC_CNT_RX_BYTES));
    wait_us(100.0);
    case_get_cnt(0, RCNT_STALE_REPORT, stale);
    if (stale != 1) tb_error($sformatf("S0 counted %0d stale reports for the old report", stale));
    case_cnt_is(0, RCNT_OPENED, 0, "after the old report");
    case_expect_status(0, 8'h01, 8'h3F, "after the old report");
    case_expect_ports(0, CaseForwarding, CaseBlocking, "after the old report");
  end
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "at the end");
endtask

// Cable 1 fails and is repaired. When the first round after the repair comes back on S0's
// primary, the link of that port drops while the frame is still arriving. S0 must not close
// with a ring port down. Once the link is back the ring closes.
task automatic test_ring_close_port_down();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  static realtime dropped_at;  // written by a forked process
  realtime at;
  logic [31:0] status;
  static bit dropped;  // written by a forked process

  case_watch_start();
  sb.change_begin();
  cut_ring_cable(1, 1000.0);
  case_wait_state(0, CaseOpen, 300.0, "after cable 1 failed", at);
  wait_us(450.0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);

  restore_ring_cable(1);
  fork
    begin
      lrs_rmii_phy target = phy[0][0];
      realtime limit = $realtime + 400_000.0;
      while (!dropped && $realtime < limit) begin
        lrs_frame current;
        @(posedge target.vif.ref_clk);
        current = target.current;
        if (current == null || current.feed == null || current.feed.data.size() < 24) continue;
        if (get_mac(current.feed.data, 0) != DefaultGroup || current.feed.data[14] != 8'(CaseTest) ||
            get_mac(current.feed.data, 6) != switch_mac(0)) continue;
        target.set_link(0);
        watch.link_event(0, 0);
        dropped = 1;
        dropped_at = $realtime;
      end
    end
  join
  if (!dropped) tb_error("no test frame came back on S0's primary after the repair");
  wait_us(200.0);
  case_cnt_is(0, RCNT_CLOSED, 0, "with S0's primary down");
  case_status(0, status);
  if (status[1:0] != 2'(CaseOpen))
    tb_error($sformatf("S0 RegRingStatus 0x%02h with its primary down", status[7:0]));
  phy[0][0].set_link(1);
  watch.link_event(0, 0);
  case_wait_state(0, CaseClosed, 600.0, "after S0's primary came back", at);
  wait_us(450.0);
  sb.change_end();
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "at the end");
endtask

// Cable 1 flaps for 6 us on a closed ring. Every link-down report and the first link-up reports
// are spoiled before S0, so S0 never opens and only the repeated link-up reports tell it. Their
// urgent round closes the ring with a new change, which releases the held ports. The reports of
// S1 and S2 reach S0 back to back, and two frames in a row with an FCS error would make an S0
// port silent and open the ring, so the spoil complements the FCS and S0 drops each report as a
// sender's abort.
task automatic test_ring_lost_link_up();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime up_at, at;
  int test_seq, topo[3];
  int unsigned received;
  case_sent last_round, closing;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  last_round = case_last(0, 0, CaseTest, 0);

  // one call per spoiler
  case_spoil(0, 0, CaseDown, 0, 0, $realtime + 500_000.0, 1000, 1);
  case_spoil(0, 1, CaseDown, 0, 0, $realtime + 500_000.0, 1000, 1);
  case_flap(1, 6_000.0, 500.0);
  up_at = $realtime;
  case_spoil(0, 0, CaseUp, 0, 0, $realtime + 60_000.0, 1000, 1);
  case_spoil(0, 1, CaseUp, 0, 0, $realtime + 60_000.0, 1000, 1);
  case_wait_port(1, 1, CaseForwarding, 700.0, "after the flap", at);
  case_wait_port(2, 0, CaseForwarding, 200.0, "after the flap", at);
  wait_us(450.0);
  sb.change_end();

  if (case_spoiled_kind[CaseUp] < 2)
    tb_error($sformatf("only %0d link-up reports were spoiled", case_spoiled_kind[CaseUp]));
  case_cnt_is(0, RCNT_OPENED, 0, "with every link-down report spoiled");
  case_get_cnt(0, RCNT_UP_RECEIVED, received);
  if (received == 0) tb_error("S0 received no repeated link-up report");
  case_cnt_range(1, RCNT_UP_SENT, 2, 20, "after the flap");
  closing = case_first(0, 1, CaseChange, 0, up_at, 8'h01, 8'h00);
  if (closing == null || last_round == null) begin
    tb_error("S0 sent no test frame before the flap or no closing change after the link-up reports");
  end else begin
    int expected = (last_round.topo + 1) & 16'hFFFF;
    if (closing.seq != expected)
      tb_error($sformatf("S0's closing change has sequence %0d, its test frames carried %0d before the flap, expected %0d",
                         closing.seq, last_round.topo, expected));
    for (int s = 0; s < 3; s++) ring_seq(s, test_seq, topo[s]);
    if (topo[0] != expected || topo[1] != expected || topo[2] != expected)
      tb_error($sformatf("change sequences S0 %0d, S1 %0d, S2 %0d after the release, expected %0d",
                         topo[0], topo[1], topo[2], expected));
  end
  for (int p = 0; p < 2; p++) case_check_spoiled(0, p, case_spoiled[0][p], 1);
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h00, 8'h30, "at the end");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "at the end");
endtask

// One-way loss on direction 1, then cable 3 breaks with both links staying up, so direction 0
// stops too. Both ends of cable 3 hear nothing and are silent within 31 us: S0's primary is one
// end, and S3's link-down report is the second, which opens the ring whether or not an urgent
// round has turned one-way loss into loss in both directions by then. No locate frame reaches
// S3, because direction 1 is spoiled before S2 and direction 0 is not sent on a silent primary,
// so S3 sends its R reports and no more.
task automatic test_ring_one_way_second_break();
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  realtime stop_at, at;
  logic [31:0] status;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  stop_at = $realtime + 1_000_000.0;
  case_spoil(2, 0, CaseTest, 0, 0, stop_at);
  case_wait_state(0, CaseLoss, 700.0, "with direction 1 spoiled", at);
  case_expect_status(0, 8'h0B, 8'h3F, "with direction 1 spoiled");

  sb.change_begin();
  case_cut(3, -1.0, -1.0);
  case_wait_state(0, CaseOpen, 500.0, "after cable 3 broke during one-way loss", at);
  case_cnt_is(0, RCNT_OPENED, 1, "after the second break");
  case_expect_ports(0, CaseDisabled, CaseForwarding, "after the second break");
  for (int s = 0; s < NumSwitches; s += 3) begin
    int port = (s == 0) ? 0 : 1;
    case_status(s, status);
    if (status[7+port] !== 1'b1)
      tb_error($sformatf("S%0d RegRingStatus 0x%03h after the second break, expected port %0d silent",
                         s, status[8:0], port));
  end
  // S3's reports reach S0 over S2 and S1 whether or not they came before the opening
  wait_us(60.0);
  case_cnt_range(0, RCNT_DOWN_RECEIVED, 1, 3, "after the second break");
  case_cnt_range(3, RCNT_DOWN_SENT, 1, 3, "after its port 1 fell silent");
  case_wait_until(stop_at);

  // Both ends of cable 3 were silent, so the repair brings S3's port back held and S0's
  // primary back marked returned, and the ring is no loop meanwhile.
  restore_ring_cable(3);
  case_wait_state(0, CaseClosed, 800.0, "after the faults ended", at);
  wait_us(450.0);
  sb.change_end();
  case_check_spoiled(2, 0, case_spoiled[2][0]);
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  cut = '{0, 0, 0, 0};
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  usable = '{0, 1, 1, 1};
  case_probe_all(usable, "at the end");
endtask

// Set-up and end of test are shared, so that each is built once. A zero interval means that
// the test enables the engines itself.
task automatic run_case_test(string name);
  int budget_us;
  int interval_us;
  case (name)
    "ring_single_loss": begin
      budget_us = 2_000;
      interval_us = 100;
    end
    "ring_two_cuts": begin
      budget_us = 4_200;
      interval_us = 100;
    end
    "ring_flap_flush": begin
      budget_us = 2_200;
      interval_us = 100;
    end
    "ring_reserve": begin
      budget_us = 3_500;
      interval_us = 50;
    end
    "ring_relearn": begin
      budget_us = 4_000;
      interval_us = 100;
    end
    "ring_two_managers": begin
      budget_us = 3_200;
      interval_us = 100;
    end
    "ring_one_way": begin
      budget_us = 4_200;
      interval_us = 100;
    end
    "ring_false_open": begin
      budget_us = 6_500;
      interval_us = 100;
    end
    "ring_false_open_fast": begin
      budget_us = 5_500;
      interval_us = 50;
    end
    "ring_late_test": begin
      budget_us = 4_000;
      interval_us = 0;
    end
    "ring_manager_port_reset": begin
      budget_us = 2_400;
      interval_us = 100;
    end
    "ring_secondary_reset": begin
      budget_us = 2_400;
      interval_us = 100;
    end
    "ring_abort_resend": begin
      budget_us = 4_800;
      interval_us = 100;
    end
    "ring_lost_changes": begin
      budget_us = 3_000;
      interval_us = 100;
    end
    "ring_duplicates": begin
      budget_us = 5_500;
      interval_us = 100;
    end
    "ring_open_window": begin
      budget_us = 3_800;
      interval_us = 100;
    end
    "ring_urgent_replace": begin
      budget_us = 2_300;
      interval_us = 100;
    end
    "ring_stale_report": begin
      budget_us = 2_200;
      interval_us = 100;
    end
    "ring_close_port_down": begin
      budget_us = 3_000;
      interval_us = 100;
    end
    "ring_test_slot": begin
      budget_us = 2_000;
      interval_us = 100;
    end
    "ring_test_carries_change": begin
      budget_us = 3_000;
      interval_us = 100;
    end
    "ring_window_without_relay": begin
      budget_us = 1_800;
      interval_us = 100;
    end
    "ring_lost_link_up": begin
      budget_us = 2_400;
      interval_us = 100;
    end
    "ring_one_way_second_break": begin
      budget_us = 3_300;
      interval_us = 100;
    end
    default: $fatal(1, "unknown test %s", name);
  endcase

  case_begin(budget_us);
  learn_ring();
  if (interval_us > 0) case_enable(interval_us);
  case (name)
    "ring_single_loss": test_ring_single_loss();
    "ring_two_cuts": test_ring_two_cuts();
    "ring_flap_flush": test_ring_flap_flush();
    "ring_reserve": test_ring_reserve();
    "ring_relearn": test_ring_relearn();
    "ring_two_managers": test_ring_two_managers();
    "ring_one_way": test_ring_one_way();
    "ring_false_open": test_ring_false_open();
    "ring_false_open_fast": test_ring_false_open_fast();
    "ring_late_test": test_ring_late_test();
    "ring_manager_port_reset": test_ring_manager_port_reset();
    "ring_secondary_reset": test_ring_secondary_reset();
    "ring_abort_resend": test_ring_abort_resend();
    "ring_lost_changes": test_ring_lost_changes();
    "ring_duplicates": test_ring_duplicates();
    "ring_open_window": test_ring_open_window();
    "ring_urgent_replace": test_ring_urgent_replace();
    "ring_stale_report": test_ring_stale_report();
    "ring_close_port_down": test_ring_close_port_down();
    "ring_test_slot": test_ring_test_slot();
    "ring_test_carries_change": test_ring_test_carries_change();
    "ring_window_without_relay": test_ring_window_without_relay();
    "ring_lost_link_up": test_ring_lost_link_up();
    "ring_one_way_second_break": test_ring_one_way_second_break();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
