// Restart hold and ring engine rules that need a timed set-up, on the four-switch ring

localparam int HoldUs = 150;
localparam int HoldSlackCycles = 8;
localparam realtime ReachFrameNs = 64 * 80.0;

// ids of the CPU frames that a forked sender makes, kept static for Verilator's forks
longint reach_cpu_ids[$];
realtime reach_cpu_until;

// manager's ring-control frames at its own ports between two times
function automatic int reach_manager_frames(realtime from, realtime to);
  int count = 0;
  for (int p = 0; p < 2; p++)
    foreach (case_log[0][p].frames[i]) begin
      case_sent entry = case_log[0][p].frames[i];
      if (entry.ring && entry.origin == switch_mac(0) && entry.at >= from && entry.at <= to)
        count++;
    end
  return count;
endfunction

// data frames that left the manager's ring ports between two times
function automatic int reach_manager_data(realtime from, realtime to);
  int count = 0;
  for (int p = 0; p < 2; p++)
    foreach (case_log[0][p].frames[i]) begin
      case_sent entry = case_log[0][p].frames[i];
      if (!entry.ring && entry.at >= from && entry.at <= to) count++;
    end
  return count;
endfunction

// Waits until the manager has counted count more returns
task automatic reach_wait_returns(int unsigned count, string when);
  int unsigned now;
  realtime at;
  case_get_cnt(0, RCNT_TEST_RETURNED, now);
  case_wait_cnt(0, RCNT_TEST_RETURNED, now + count, 250.0, when, at);
endtask

// One enable of the manager that has to wait for the hold. While it waits, RegRingStatus reads
// 0x40, RegRingSeq and RegRingMiss read 0, both ring ports block and the manager sends and counts
// nothing. Broadcasts from S0 and from S2 must not cross S0's ring ports. The polls get closer
// near the end of the hold, so the start is bounded to a few core cycles by the last poll that
// still saw bit 6 and the first that saw it clear. The engine must start between H - 1 and H us
// after the anchor (the disable, or the end of the core reset), within HoldSlackCycles for the
// reset synchronizer and the polls, and send round 1 with the restart flag.
task automatic reach_hold_wait(realtime anchor, realtime enabled_at, string what);
  realtime core_period = CorePeriod / (1.0 + CorePpm[0] * 1.0e-6);
  realtime slack = HoldSlackCycles * core_period;
  realtime early = anchor + (HoldUs - 1) * 1000.0 - slack;
  realtime late = anchor + HoldUs * 1000.0 + slack;
  realtime last_set = enabled_at;
  realtime first_clear = -1.0;
  realtime polled_at;
  logic [31:0] status, ports, value;
  int unsigned counts_before[NumRingCnt], counts_after[NumRingCnt];
  lrs_frame probes[2];
  case_sent first[2];
  int checks = 0;

  probes[0] = lrs_frame::build(BroadcastMac, station_mac(0, 2), 128);
  probes[1] = lrs_frame::build(BroadcastMac, station_mac(2, 3), 128);
  case_counts(0, counts_before);

  while ($realtime < late + 5_000.0) begin
    polled_at = $realtime;
    env[0].read(RegRingStatus, status);
    if (!status[RingStatusHold]) begin
      first_clear = $realtime;
      break;
    end
    last_set = polled_at;
    if (status != 32'h40)
      tb_error($sformatf("%s: RegRingStatus 0x%08h while the enable waits, expected 0x40", what,
                         status));
    if (checks % 4 == 0) begin
      env[0].read(RegPortStatus, ports);
      if (ports[1:0] != 2'(CaseBlocking) || ports[3:2] != 2'(CaseBlocking))
        tb_error($sformatf("%s: ring ports %s and %s while the enable waits, expected both Blocking",
                           what, case_state_name(ports[1:0]), case_state_name(ports[3:2])));
    end
    if (checks == 1) begin
      case_read(0, RegRingSeq, value);
      if (value != 0) tb_error($sformatf("%s: RegRingSeq 0x%08h while the enable waits", what, value));
      case_read(0, RegRingMiss, value);
      if (value != 0) tb_error($sformatf("%s: RegRingMiss 0x%08h while the enable waits", what, value));
      inject(0, 2, probes[0]);
      inject(2, 3, probes[1]);
    end
    if (checks == 3 && $realtime < early - 20_000.0) begin
      case_counts(0, counts_after);
      foreach (counts_after[k])
        if (counts_after[k] != counts_before[k])
          tb_error($sformatf("%s: S0 counted %s from %0d to %0d while the enable waited", what,
                             ring_cnt_e'(k), counts_before[k], counts_after[k]));
    end
    checks++;
    if ($realtime < early - 6_000.0) wait_us(5.0);
  end

  if (first_clear < 0.0) begin
    tb_error($sformatf("%s: RegRingStatus bit 6 still set %0.2f us after the anchor, hold %0d us",
                       what, ($realtime - anchor) / 1000.0, HoldUs));
    return;
  end
  if (status[6:0] != 7'(CaseClosed))
    tb_error($sformatf("%s: RegRingStatus 0x%02h at the start, expected closed", what, status[7:0]));
  $display("%s: enabled %0.2f us after the anchor, started between %0.3f and %0.3f us after it (hold %0d us, %0d polls)",
           what, (enabled_at - anchor) / 1000.0, (last_set - anchor) / 1000.0,
           (first_clear - anchor) / 1000.0, HoldUs, checks);
  if (checks < 4)
    tb_error($sformatf("%s: the enable waited for %0d polls only", what, checks));
  if (first_clear < early || last_set > late)
    tb_error($sformatf("%s: the engine started between %0.3f and %0.3f us after the anchor, expected %0d to %0d us within %0d core cycles",
                       what, (last_set - anchor) / 1000.0, (first_clear - anchor) / 1000.0,
                       HoldUs - 1, HoldUs, HoldSlackCycles));
  if (first_clear - last_set > 10 * core_period)
    tb_error($sformatf("%s: the polls around the start were %0.1f ns apart, too far to bound it",
                       what, first_clear - last_set));

  // nothing from the manager while it waited, then round 1 with the restart flag
  ring.sw[0].ring_engine_start();
  wait_us(10.0);
  if (reach_manager_frames(enabled_at, last_set) != 0)
    tb_error($sformatf("%s: the manager sent %0d ring-control frames while its enable waited", what,
                       reach_manager_frames(enabled_at, last_set)));
  if (reach_manager_data(enabled_at + 2_000.0, last_set) != 0)
    tb_error($sformatf("%s: %0d data frames left the manager's ring ports while they blocked", what,
                       reach_manager_data(enabled_at + 2_000.0, last_set)));
  for (int p = 0; p < 2; p++) begin
    first[p] = case_first(0, p, CaseTest, 0, enabled_at);
    if (first[p] == null) begin
      tb_error($sformatf("%s: no test frame on the manager's port %0d within 10 us of the start", what, p));
      continue;
    end
    if (first[p].at < last_set || first[p].at > first_clear + 3_000.0)
      tb_error($sformatf("%s: first test frame on port %0d at %0.3f us after the anchor, the engine started between %0.3f and %0.3f us",
                         what, p, (first[p].at - anchor) / 1000.0, (last_set - anchor) / 1000.0,
                         (first_clear - anchor) / 1000.0));
    if (first[p].seq != 1 || !first[p].flags[FlagRestart])
      tb_error($sformatf("%s: first test frame on port %0d has sequence %0d and flags 0x%02h, expected round 1 with the restart flag",
                         what, p, first[p].seq, first[p].flags));
  end
endtask

// Disables the manager 20 us after one of its rounds has left
task automatic reach_disable(output realtime disabled_at);
  case_sent round;
  case_next_round(0, round);
  case_wait_until(round.at + 20_000.0);
  env[0].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
endtask

task automatic reach_enable(output realtime enabled_at);
  env[0].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;
  ring.sw[0].ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_BLOCKING);
endtask

// Starts that an enable must make at once: status closed at the next read and round 1 within 3 us
task automatic reach_prompt_start(realtime enabled_at, string what);
  logic [31:0] status;
  case_sent first;
  case_read(0, RegRingStatus, status);
  if (status[6:0] != 7'(CaseClosed))
    tb_error($sformatf("%s: RegRingStatus 0x%02h at the first read, expected closed", what,
                       status[7:0]));
  ring.sw[0].ring_engine_start();
  wait_us(10.0);
  first = case_first(0, 0, CaseTest, 0, enabled_at);
  if (first == null || first.at > enabled_at + 3_000.0 || first.seq != 1)
    tb_error($sformatf("%s: no round 1 within 3 us", what));
endtask

// Restart hold of 150 us on every switch from the start, P = 50 us. The manager is enabled a few
// microseconds after the core reset and is held until the hold has passed since the end of the
// reset. It is then disabled on the closed ring and enabled again 20 us later, and held until
// 150 us after the disable. An enable that is cleared during its hold restarts the count, so a
// third enable is held until 150 us after that clear. A 0 written to RegRingHold during a hold
// starts the manager at once, and so does an enable made once the hold has passed.
task automatic test_ring_restart_hold();
  realtime enabled_at, disabled_at, at;
  logic [31:0] status, value;
  int unsigned opened;

  case_watch_start();
  enable_ring_engine(50, 3, 3, 124, 16, HoldUs);
  enabled_at = $realtime;
  ring.sw[0].ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_BLOCKING);
  case_read(0, RegRingHold, value);
  if (value != HoldUs) tb_error($sformatf("S0 RegRingHold reads %0d, written %0d", value, HoldUs));
  if (enabled_at - core_reset_end[0] > 50_000.0)
    tb_error("the first enable came too late after the reset to be held");
  reach_hold_wait(core_reset_end[0], enabled_at, "enable after the core reset");
  case_wait_state(0, CaseClosed, 20.0, "after the first start", at);
  reach_wait_returns(2, "after the first start");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after the first start");

  // disabled on the closed ring, enabled again before the hold has passed
  reach_disable(disabled_at);
  wait_us(20.0);
  case_expect_ports(0, CaseForwarding, CaseBlocking, "while disabled");
  case_read(0, RegRingStatus, status);
  if (status != 0) tb_error($sformatf("S0 RegRingStatus 0x%08h while disabled", status));
  reach_enable(enabled_at);
  reach_hold_wait(disabled_at, enabled_at, "enable 20 us after a disable");
  reach_wait_returns(2, "after the second start");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after the second start");

  // an enable cleared during its hold restarts the count
  reach_disable(disabled_at);
  wait_us(20.0);
  reach_enable(enabled_at);
  wait_us(60.0);
  case_expect_status(0, 8'h40, 8'hFF, "during a hold that is about to be cleared");
  env[0].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  wait_us(20.0);
  reach_enable(enabled_at);
  reach_hold_wait(disabled_at, enabled_at, "enable after an enable cleared during its hold");
  reach_wait_returns(2, "after the third start");

  // RegRingHold written 0 during a hold
  reach_disable(disabled_at);
  wait_us(20.0);
  reach_enable(enabled_at);
  wait_us(30.0);
  case_expect_status(0, 8'h40, 8'hFF, "during a hold that RegRingHold 0 ends");
  env[0].write(RegRingHold, 0);
  enabled_at = $realtime;
  reach_prompt_start(enabled_at, "hold ended by RegRingHold 0");
  if (reach_manager_frames(enabled_at - 30_000.0, enabled_at) != 0)
    tb_error("the manager sent ring-control frames during the hold that RegRingHold 0 ended");
  env[0].write(RegRingHold, HoldUs);
  reach_wait_returns(2, "after the fourth start");

  // an enable after the hold has passed starts at once
  reach_disable(disabled_at);
  case_wait_until(disabled_at + (HoldUs + 20) * 1000.0);
  reach_enable(enabled_at);
  reach_prompt_start(enabled_at, "enable after the hold had passed");
  reach_wait_returns(2, "after the fifth start");

  case_expect_state(0, CaseClosed, "at the end");
  case_get_cnt(0, RCNT_OPENED, opened);
  if (opened != 0) tb_error($sformatf("S0 opened %0d times over five starts on a closed ring", opened));
  for (int s = 1; s < NumSwitches; s++) case_expect_status(s, 8'h01, 8'h33, "at the end");
  rule_end_probes();
endtask

// Frames from the CPU never hold a drop window. P = 1 ms and W = 100 us. S2's CPU sends a
// directed full-size frame for its port 1 every 100 us, and a change of another station played
// into S2's port 0 opens the window of port 1 while they are sent. The flush of the change purges
// the CPU frames queued before it, and those sent later keep the port busy. The relay of the
// change waits behind the CPU frame on the wire and holds the window until it leaves, and the
// window must then close W us later although CPU frames keep leaving the port. S3 sends 64-byte
// broadcasts into that port every 8 us throughout.
task automatic test_ring_cpu_window();
  localparam int Window = 100;
  localparam realtime Margin = 8_000.0;
  case_sent relays[$];
  realtime started, close, last_cpu, arrived;
  int unsigned drops;
  int missing, cpu_after;
  lrs_frame spoof;

  // the case runs between round 1, which has just returned, and round 2
  rule_enable(1000, 3, 3, 124, Window);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  started = $realtime;
  rule_streaming = 1;
  rule_stream(3, 2, 8.0);
  // one CPU frame every 100 us keeps the port busy, also after the flush that the change makes
  reach_cpu_until = started + 500_000.0;
  fork
    while ($realtime < reach_cpu_until) begin
      lrs_frame frame = lrs_frame::build(station_mac(3, 3), switch_mac(2) + 48'h10, 1518);
      reach_cpu_ids.push_back(longint'(frame.uid));
      inject(2, 4, frame, 8'b0000_0101);
      wait_us(100.0);
    end
  join_none
  case_wait_until(started + 150_000.0);
  spoof = case_spoof(2, 0, CaseChange, 8'h00, 0, 0, RuleStranger);
  arrived = $realtime + ReachFrameNs;
  case_wait_until(started + 800_000.0);
  rule_streaming = 0;
  wait_ring_quiet(20_000.0);
  sb.change_end();

  rule_frames(2, 1, CaseChange, RuleStranger, started, $realtime, relays);
  if (relays.size() != 1) begin
    tb_error($sformatf("S2 relayed %0d changes of another station, expected 1", relays.size()));
    return;
  end

  // CPU frames on the wire of port 1 before and after the window's end
  close = relays[0].at + ReachFrameNs + Window * 1000.0;
  last_cpu = -1.0;
  cpu_after = 0;
  foreach (case_log[2][1].frames[i]) begin
    case_sent entry = case_log[2][1].frames[i];
    if (entry.ring || entry.uid < 0 || !(entry.uid inside {reach_cpu_ids})) continue;
    if (entry.at > last_cpu) last_cpu = entry.at;
    if (entry.at > close - 1518 * 80.0 && entry.at < close + Margin) cpu_after++;
  end
  if (relays[0].at < arrived + 20_000.0)
    tb_error($sformatf("the relay left S2 %0.2f us after the change arrived, so it did not wait behind a CPU frame",
                       (relays[0].at - arrived) / 1000.0));
  if (cpu_after == 0 || last_cpu < close + Margin)
    tb_error("no CPU frame was on S2's port 1 when its window had to close");
  foreach (case_log[2][1].frames[i])
    if (case_match(case_log[2][1].frames[i], CaseTest, 0, started, 0, 0) &&
        case_log[2][1].frames[i].at < last_cpu + Margin)
      tb_error("a test frame passed S2's port 1 during the spans judged");
  void'(rule_judge_window(arrived + 2 * ReachFrameNs, close - Margin, 1,
                          "window of a change relayed among CPU frames"));
  void'(rule_judge_window(close + Margin, last_cpu, 0,
                          "after the window, with CPU frames still leaving the port"));

  foreach (case_log[3][0].frames[i]) begin
    case_sent entry = case_log[3][0].frames[i];
    if (!entry.ring && entry.good && entry.uid >= 0 && entry.at >= started &&
        station[2][0].count(32'(entry.uid)) == 0)
      missing++;
  end
  case_get_cnt(2, RCNT_WINDOW_DROP, drops);
  if (drops != missing)
    tb_error($sformatf("S2 counts %0d window drops, and %0d of S3's broadcasts did not reach it",
                       drops, missing));
  $display("ring_cpu_window: relay %0.2f us after the change, window closed at %0.2f us, last CPU frame at %0.2f us, %0d drops",
           (relays[0].at - arrived) / 1000.0, close / 1000.0, last_cpu / 1000.0, drops);
  case_settle(1_000.0, "after the window");
  rule_end_probes();
endtask

// A return during the urgent round of an earlier return asks for another urgent round. Both
// manager ring ports go down at S0's end of their cables, so the ring opens and the clients see
// nothing. The secondary comes back, and the first round after it is urgent. The primary comes
// back just after that round has left, before its one frame (direction 1) is back, so the round
// loses nothing. With P = 50 us the rounds then start 60, 110 and 160 us after it, and the first
// one that the 140 us spacing allows must be urgent again, for the primary's return.
task automatic test_ring_second_return();
  case_sent rounds[$], first_urgent;
  realtime back_at, second_at, at;
  int unsigned lost_before, lost_after, returned_before, returned_after;
  bit found;

  rule_enable(50, 3, 3, 124, 16);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  case_cut(0, 0.0, -1.0);
  case_cut(3, -1.0, 0.0);
  case_wait_state(0, CaseOpen, 50.0, "with both of its ring ports down", at);
  wait_us(200.0);
  case_get_cnt(0, RCNT_TEST_LOST, lost_before);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned_before);

  restore_ring_cable(0);
  back_at = $realtime;
  first_urgent = null;
  while (first_urgent == null && $realtime < back_at + 100_000.0) begin
    wait_us(0.5);
    first_urgent = case_first(0, 1, CaseTest, 0, back_at);
  end
  if (first_urgent == null) begin
    tb_error("S0 sent no round on its secondary after it came back");
    return;
  end
  restore_ring_cable(3);
  second_at = $realtime;
  if (!first_urgent.flags[FlagUrgent])
    tb_error($sformatf("round %0d, the first after the secondary came back, is not urgent",
                       first_urgent.seq));
  if (case_first(0, 0, CaseTest, 0, back_at) != null)
    tb_error("the first round after the secondary came back also left on the primary, which was down");

  case_wait_until(first_urgent.at + 70_000.0);
  case_get_cnt(0, RCNT_TEST_LOST, lost_after);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned_after);
  if (lost_after != lost_before || returned_after != returned_before + 1)
    tb_error($sformatf("the urgent round lost %0d and returned %0d frames, expected its one frame back, so the case was not reached",
                       lost_after - lost_before, returned_after - returned_before));
  $display("ring_second_return: secondary back at %0.2f us, urgent round %0d at %0.2f us, primary back %0.2f us after it",
           back_at / 1000.0, first_urgent.seq, first_urgent.at / 1000.0,
           (second_at - first_urgent.at) / 1000.0);

  // rounds after the urgent one, on the primary
  case_wait_until(first_urgent.at + 260_000.0);
  found = 0;
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (!case_match(entry, CaseTest, 0, first_urgent.at + 1_000.0, 0, 0) || found) continue;
    if (entry.at < first_urgent.at + 139_000.0) begin
      if (entry.flags[FlagUrgent])
        tb_error($sformatf("round %0d, %0.2f us after the urgent round, is urgent before the spacing allows it",
                           entry.seq, (entry.at - first_urgent.at) / 1000.0));
      continue;
    end
    found = 1;
    $display("ring_second_return: round %0d, %0.2f us after round %0d, flags 0x%02h", entry.seq,
             (entry.at - first_urgent.at) / 1000.0, first_urgent.seq, entry.flags);
    if (!entry.flags[FlagUrgent])
      tb_error($sformatf("round %0d, the first that the spacing allows after the primary came back, is not urgent",
                         entry.seq));
  end
  if (!found) tb_error("S0 sent no round 140 us or more after the urgent round");

  case_wait_state(0, CaseClosed, 400.0, "after both ring ports came back", at);
  case_settle(1_000.0, "after both ring ports came back");
  sb.change_end();
  case_cnt_is(0, RCNT_OPENED, 1, "at the end");
  rule_end_probes();
endtask

// Identical link-up copies queued behind each other. The manager is disabled, so S1 holds its
// port 1 after a flap and repeats its link-up report every S = 124 us. A copy falls due while
// S1's port 0 sends a tagged 1522-byte frame with a relayed report of another station waiting
// behind it, so the copy cannot go out before that report has been handed over, which can be up
// to about 129 us later. The next copy then falls due while the first still waits, and must be
// queued behind it: both leave one after the other on both ring ports, and each is counted. The
// due times are counted in steps of S from the port's return, and the frame and report are placed
// from their own latencies measured first. Each attempt moves them a little, until one attempt
// shows the first copy waiting past the next one's due time.
task automatic test_ring_queued_copies();
  localparam int Spacing = 124;
  localparam int Attempts = 5;
  localparam realtime BigNs = 1522 * 80.0;
  realtime offsets[Attempts] = '{1_200.0, 1_800.0, 0.7e3, 2_300.0, 1_500.0};
  case_sent found[$];
  lrs_frame big, stranger;
  realtime restored_at, schedule_at, copy_latency, big_latency, relay_latency, sent, at;
  bit reached = 0;

  rule_enable(100, 3, 3, Spacing, 16);
  wait_us(100.0);
  env[0].write(RegRingCtrl, 32'h0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  sb.change_begin();
  cut_ring_cable(1, 0.0);
  wait_us(20.0);
  restore_ring_cable(1);
  restored_at = $realtime;
  wait_us(30.0);
  rule_frames(1, 0, CaseUp, switch_mac(1), restored_at - 1_000.0, $realtime, found);
  if (found.size() == 0) begin
    tb_error("S1 sent no link-up report after its port 1 came back");
    return;
  end
  // the link was raised 100 ns before restore_ring_cable returned
  schedule_at = restored_at - 100.0;
  copy_latency = found[0].at - schedule_at;

  // Latencies of a relayed report and of a full-size frame on an idle port 0, measured once the
  // link-down reports of the flap are over, just after a copy has left, so that neither meets
  // a copy of S1's own.
  case_wait_until(restored_at + 300_000.0);
  rule_frames(1, 0, CaseUp, switch_mac(1), 0.0, $realtime, found);
  if (found.size() == 0) begin
    tb_error("S1 sent no link-up report on port 0 in 300 us while holding its port 1");
    return;
  end
  sent = found[found.size() - 1].at + 15_000.0;
  if (sent < $realtime) sent += Spacing * 1000.0;
  case_wait_until(sent);
  stranger = case_spoof(1, 1, CaseUp, 8'h00, 500, 0, RuleStranger);
  wait_us(20.0);
  rule_frames(1, 0, CaseUp, RuleStranger, sent, $realtime, found);
  relay_latency = (found.size() == 1) ? found[0].at - sent : -1.0;
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1522, 0, 1);
  sent = $realtime;
  inject(1, 2, big);
  wait_us(260.0);
  big_latency = model_sfd(1, 0, big.uid, sent) - sent;
  if (big_latency < 0.0 || relay_latency < 0.0) begin
    tb_error("S1 did not send the measuring frame and report on port 0");
    return;
  end
  $display("ring_queued_copies: latencies %0.2f us to the first link-up copy, %0.2f us for a 1522-byte frame, %0.2f us for a relayed report",
           copy_latency / 1000.0, big_latency / 1000.0, relay_latency / 1000.0);
  case_expect_status(1, 8'h21, 8'h33, "holding port 1 with no manager running");

  for (int attempt = 0; attempt < Attempts && !reached; attempt++) begin
    case_sent stranger_sent, copies[$];
    realtime due_at, big_at, stranger_end;
    int unsigned sent_before, sent_after, drops_before, drops_after;

    // Copies fall due every S from the port's return, whenever they leave, so the due times
    // come from the return and not from copies that may have waited.
    due_at = schedule_at;
    while (due_at - offsets[attempt] - big_latency < $realtime + 2_000.0)
      due_at += Spacing * 1000.0;
    big_at = due_at - offsets[attempt];
    big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1522, 0, 1);
    case_wait_until(big_at - big_latency);
    inject(1, 2, big);
    // the report is queued about 1 us after the frame's SFD
    case_wait_until(big_at + 1_000.0 - relay_latency + 800.0);
    stranger = case_spoof(1, 1, CaseUp, 8'h00, 501 + attempt, 0, RuleStranger);
    case_wait_until(due_at - 2_000.0);
    case_get_cnt(1, RCNT_UP_SENT, sent_before);
    case_port_cnt(1, 0, PortCntTailDrop, drops_before);
    case_wait_until(due_at + Spacing * 1000.0 + 20_000.0);
    case_get_cnt(1, RCNT_UP_SENT, sent_after);
    case_port_cnt(1, 0, PortCntTailDrop, drops_after);

    stranger_sent = null;
    foreach (case_log[1][0].frames[i])
      if (case_log[1][0].frames[i].ring && case_log[1][0].frames[i].origin == RuleStranger &&
          case_log[1][0].frames[i].at > big_at - 20_000.0)
        stranger_sent = case_log[1][0].frames[i];
    rule_frames(1, 0, CaseUp, switch_mac(1), due_at - 2_000.0, due_at + Spacing * 1000.0 + 20_000.0,
                copies);
    if (stranger_sent == null || copies.size() == 0) begin
      tb_error($sformatf("attempt %0d: S1 sent no relayed report or no copy of its own on port 0",
                         attempt));
      continue;
    end
    stranger_end = stranger_sent.at + ReachFrameNs;
    $display("ring_queued_copies: attempt %0d, frame %0.2f us before the due time, relayed report ends %0.2f us after it, %0d copies, the first %0.2f us after it, %0d counted, %0d tail drops on port 0",
             attempt, (due_at - model_sfd(1, 0, big.uid, big_at - 20_000.0)) / 1000.0,
             (stranger_end - due_at) / 1000.0, copies.size(), (copies[0].at - due_at) / 1000.0,
             sent_after - sent_before, drops_after - drops_before);
    begin
      case_sent later[$];
      string times = "";
      case_wait_until(due_at + 2.0 * Spacing * 1000.0 + 20_000.0);
      rule_frames(1, 0, CaseUp, switch_mac(1), due_at - 2_000.0, $realtime, later);
      foreach (later[i]) times = {times, $sformatf(" %0.2f", (later[i].at - due_at) / 1000.0)};
      $display("ring_queued_copies: attempt %0d, copies on port 0 at%s us after the due time", attempt,
               times);
      if (later.size() != 3)
        foreach (case_log[1][0].frames[i]) begin
          case_sent entry = case_log[1][0].frames[i];
          if (entry.at > due_at - 130_000.0 && entry.at < $realtime)
            $display("  S1 port 0 at %0.2f us: %s type %0d uid %0d origin %012h%s", (entry.at - due_at) / 1000.0,
                     entry.ring ? "ring" : "data", entry.kind, entry.uid, entry.origin,
                     entry.aborted ? " aborted" : "");
        end
    end

    // The copy waited past the next due time only if the report ahead of it was still being
    // handed over then. The margin covers the MAC's transmit FIFO and the microsecond timer.
    if (stranger_end - 1_500.0 < due_at + Spacing * 1000.0 || copies[0].at < stranger_end) continue;
    reached = 1;
    if (copies.size() < 2 || copies[1].at > copies[0].at + 2 * ReachFrameNs + 2_000.0)
      tb_error($sformatf("attempt %0d: the copy due while an identical one waited did not follow it at once",
                         attempt));
    if (sent_after - sent_before != 2)
      tb_error($sformatf("attempt %0d: S1 counted %0d link-up reports over two due times, expected 2",
                         attempt, sent_after - sent_before));
    if (copies.size() >= 2 && !rule_same_bytes(copies[0], copies[1], 64))
      tb_error($sformatf("attempt %0d: the queued copies differ", attempt));
    rule_frames(1, 1, CaseUp, switch_mac(1), due_at - 2_000.0, due_at + Spacing * 1000.0 + 20_000.0,
                found);
    if (found.size() != copies.size())
      tb_error($sformatf("attempt %0d: S1 sent %0d copies on port 1 and %0d on port 0", attempt,
                         found.size(), copies.size()));
  end
  if (!reached)
    tb_error($sformatf("in %0d attempts no link-up copy waited past the next one's due time",
                       Attempts));

  env[0].write(RegRingCtrl, 32'h1);
  model_expect_released(1, 600.0, "after the manager came back");
  case_settle(1_000.0, "after the manager came back");
  sb.change_end();
  rule_end_probes();
endtask

// dispatch

function automatic bit reach_test(string name);
  return name inside {"ring_restart_hold", "ring_cpu_window", "ring_second_return",
                      "ring_queued_copies"};
endfunction

task automatic run_reach_test(string name);
  case (name)
    "ring_queued_copies": case_begin(2_800);
    "ring_cpu_window": case_begin(2_300);
    default: case_begin(2_000);
  endcase
  if (name != "ring_restart_hold") learn_ring();
  case (name)
    "ring_restart_hold": test_ring_restart_hold();
    "ring_cpu_window": test_ring_cpu_window();
    "ring_second_return": test_ring_second_return();
    "ring_queued_copies": test_ring_queued_copies();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
