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

// Latest SFD of round 1 on a manager port after a start: 3 us, or just after a continuity frame
// that the port began by then, because a frame ready during its hand-over waits for it
function automatic realtime reach_first_limit(int port, realtime started);
  realtime limit = started + 3_000.0;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.continuity && rec.sw == 0 && rec.port == port && rec.sfd <= started + 3_000.0 &&
        rec.stop + 2_000.0 > limit)
      limit = rec.stop + 2_000.0;
  end
  return limit;
endfunction

// Flagged continuity frames from S0's neighbours that ended at S0 after a start. The neighbours
// fall silent while S0 sends nothing for 30 us, and a flagged frame that ends after the start
// (not during a hold, which ignores it) makes an S0 port silent, so S0 opens at once.
function automatic int reach_flagged_after(realtime started);
  int count = 0;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.continuity && rec.good && !rec.lost && rec.flags[0] &&
        ((rec.sw == 1 && rec.port == 0) || (rec.sw == 3 && rec.port == 1)) &&
        watch.arrival(rec, 1) > started)
      count++;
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
    // The engine may start between the two reads, so the ports are judged only when the hold
    // is still on after them. The second read would space the last polls too far apart to bound
    // the start, so the ports are read only in the coarse polls.
    if (checks % 4 == 0 && $realtime < early - 6_000.0) begin
      env[0].read(RegPortStatus, ports);
      env[0].read(RegRingStatus, value);
      if (value[RingStatusHold] &&
          (ports[1:0] != 2'(CaseBlocking) || ports[3:2] != 2'(CaseBlocking)))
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
  wait_us(20.0);
  if (reach_manager_frames(enabled_at, last_set) != 0)
    tb_error($sformatf("%s: the manager sent %0d ring-control frames while its enable waited", what,
                       reach_manager_frames(enabled_at, last_set)));
  if (reach_manager_data(enabled_at + 2_000.0, last_set) != 0)
    tb_error($sformatf("%s: %0d data frames left the manager's ring ports while they blocked", what,
                       reach_manager_data(enabled_at + 2_000.0, last_set)));
  for (int p = 0; p < 2; p++) begin
    first[p] = case_first(0, p, CaseTest, 0, enabled_at);
    if (first[p] == null) begin
      tb_error($sformatf("%s: no test frame on the manager's port %0d within 20 us of the start", what, p));
      continue;
    end
    if (first[p].at < last_set || first[p].at > reach_first_limit(p, first_clear))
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

// Starts that an enable must make at once: status closed at the next read and round 1 within 3 us,
// or just after a continuity frame. A flagged continuity frame that ends at S0's port 0 just after
// the start makes the port silent, and the opening that follows flushes, so the continuity frame
// of the flush and the opening change go out first and round 1 may find the port Disabled. Its
// frame is then late or discarded there, and the opening is judged instead by the count of
// openings.
task automatic reach_prompt_start(realtime enabled_at, string what);
  logic [31:0] status;
  case_sent first;
  bit silenced = 0;
  case_read(0, RegRingStatus, status);
  if (status[6:0] != 7'(CaseClosed))
    tb_error($sformatf("%s: RegRingStatus 0x%02h at the first read, expected closed", what,
                       status[7:0]));
  ring.sw[0].ring_engine_start();
  wait_us(20.0);
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.continuity && rec.good && !rec.lost && rec.flags[0] && rec.sw == 3 && rec.port == 1 &&
        watch.arrival(rec, 1) > enabled_at && watch.arrival(rec, 1) < enabled_at + 12_000.0)
      silenced = 1;
  end
  first = case_first(0, 0, CaseTest, 0, enabled_at);
  if (silenced)
    $display("%s: a flagged continuity frame silenced S0's port 0 at the start, round 1 %s", what,
             (first != null && first.seq == 1) ? $sformatf("left it at %0.2f us", first.at / 1000.0) :
             "did not leave it");
  else if (first == null || first.at > reach_first_limit(0, enabled_at) || first.seq != 1)
    tb_error($sformatf("%s: no round 1 within 3 us or just after a continuity frame", what));
endtask

// Restart hold of 150 us on every switch from the start, P = 50 us. The manager is enabled a few
// microseconds after the core reset and is held until the hold has passed since the end of the
// reset. It is then disabled on the closed ring and enabled again 20 us later, and held until
// 150 us after the disable. An enable that is cleared during its hold restarts the count, so a
// third enable is held until 150 us after that clear. A 0 written to RegRingHold during a hold
// starts the manager at once, and so does an enable made once the hold has passed. A disabled
// manager sends no continuity frames, so its neighbours' ports fall silent, report and come back
// held. S0 opens once at a prompt start that a flagged continuity frame reaches after the start,
// and the ring must close again and release the held ports.
task automatic test_ring_restart_hold();
  realtime enabled_at, disabled_at, at;
  logic [31:0] status, value;
  int unsigned opened;
  int expected_openings = 0;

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

  // From the first disable on, the manager's neighbours may fall silent, flush and report, so
  // frames may be lost, and whether S2's probes reach S0's blocked ports depends on it, which the
  // model does not follow.
  sb.change_begin();
  for (int p = 0; p < 2; p++)
    case_own_counter(0, lrs_model_pkg::port_cnt_addr(p, PortCntBlocked));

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
  if (reach_flagged_after(enabled_at) != 0) begin
    expected_openings++;
    case_wait_state(0, CaseClosed, 400.0, "after the fourth start", at);
  end

  // an enable after the hold has passed starts at once
  reach_disable(disabled_at);
  case_wait_until(disabled_at + (HoldUs + 20) * 1000.0);
  reach_enable(enabled_at);
  reach_prompt_start(enabled_at, "enable after the hold had passed");
  reach_wait_returns(2, "after the fifth start");
  if (reach_flagged_after(enabled_at) != 0) begin
    expected_openings++;
    case_wait_state(0, CaseClosed, 400.0, "after the fifth start", at);
  end
  case_settle(1_000.0, "after the fifth start");
  sb.change_end();

  case_expect_state(0, CaseClosed, "at the end");
  case_get_cnt(0, RCNT_OPENED, opened);
  $display("ring_restart_hold: %0d of the two prompt starts met a flagged continuity frame", expected_openings);
  if (opened != expected_openings)
    tb_error($sformatf("S0 opened %0d times over five starts on a closed ring, expected %0d", opened,
                       expected_openings));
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
// manager ring ports go down at S0's end of their cables, so the ring opens and the clients'
// ends of those cables fall silent. The secondary comes back, and the first round after it is urgent. The primary comes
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

  // S3's port 1 heard nothing from the primary and stays silent until the primary's first
  // continuity frame has reached it, up to 19 us after the primary's link returns, and a frame
  // that it relays meanwhile is discarded. Cable 1 holds the urgent frame back past that.
  // S1's port 0 is silent too, and its flagged continuity frames make the secondary silent again
  // for a few microseconds once its link is back, until S1 has heard it. A round that starts then
  // finds no port up and uses up the urgent round, so the secondary comes back just after a round
  // has started, which the manager's test sequence shows.
  cable[1].delay = 15_000.0;
  begin
    int seq_before, seq_now, topo;
    realtime limit = $realtime + 200_000.0;
    ring_seq(0, seq_before, topo);
    do ring_seq(0, seq_now, topo); while (seq_now == seq_before && $realtime < limit);
    if (seq_now == seq_before) tb_error("S0 started no round in 200 us with both ring ports down");
  end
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
  cable[1].delay = 50.0;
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

// Take time of the link-up copy that falls due near due_at, from polls of S1's count, which
// steps when the generator takes a copy. A read samples in its setup phase, so the time is that
// of the first poll that saw the step. Returns -1 when no copy was taken.
task automatic reach_take_time(realtime due_at, output realtime taken_at);
  int unsigned first_count, count;
  realtime polled_at;
  case_wait_until(due_at - 3_000.0);
  case_get_cnt(1, RCNT_UP_SENT, first_count);
  taken_at = -1.0;
  while ($realtime < due_at + 3_000.0) begin
    polled_at = $realtime;
    case_get_cnt(1, RCNT_UP_SENT, count);
    if (count != first_count) begin
      taken_at = polled_at;
      return;
    end
  end
endtask

// Time from the end of the last frame that S1's port 0 sent before an SFD to that SFD, or -1
// when the port sent nothing before it
function automatic realtime reach_port0_gap(realtime sfd);
  realtime last_end = -1.0;
  foreach (watch.records[i])
    if (watch.records[i].sw == 1 && watch.records[i].port == 0 && watch.records[i].stop < sfd &&
        watch.records[i].stop > last_end)
      last_end = watch.records[i].stop;
  return (last_end < 0.0) ? -1.0 : sfd - last_end;
endfunction

// Identical link-up copies queued behind each other. The manager is disabled, so S1 holds its
// port 1 after a flap and repeats its link-up report every S = 124 us. Shortly before a copy is
// taken, S1's port 0 starts a tagged 1522-byte frame, and a relayed report of another station is
// queued behind it, so the copy cannot be taken before that report has been handed over, about
// 127 us later. The next copy then falls due while the first still waits for the generator, and
// must be queued behind it: both leave one after the other on both ring ports, each is counted,
// and neither is dropped.
//
// S2's continuity frames share the line into S1's port 1, so a spoofed report can start late,
// and S1's own continuity frames can hold a frame back on port 0. The latencies are therefore
// taken from the report's SFD at port 1, and a measure whose frame followed the one before it on
// port 0 by less than 2 us is taken again, because that frame may have waited.
//
// The repeat timer may end up to 1 us early, so the take times are found by polling the count
// at two idle copies, and the attempts are placed from them and from the latencies measured
// first. An attempt counts only if the report was queued before the take and was still being
// handed over when the next copy fell due. A report that reaches the queue after the take meets
// the place held for the copy and is refused as a tail drop, which the attempt checks and then
// leaves uncounted. Two attempts must count.
//
// A disabled manager sends no continuity frames, and a ring port that hears nothing for 30 us is
// silent and Disabled. While the manager is off, its port 1 therefore forwards and its port 0
// blocks, and a station behind it sends a broadcast every 10 us, which keeps S1's port 0 up.
task automatic test_ring_queued_copies();
  localparam int Spacing = 124;
  localparam int Attempts = 6;
  localparam int Needed = 2;
  realtime offsets[Attempts] = '{2_000.0, 2_400.0, 1_700.0, 2_200.0, 1_900.0, 2_500.0};
  case_sent found[$];
  lrs_frame big, stranger;
  realtime restored_at, schedule_at, copy_latency, big_latency, relay_latency, sent;
  realtime spoof_lead = 640.0;
  realtime tick = 64 * CorePeriod / (1.0 + CorePpm[1] * 1.0e-6);
  realtime probe_due, taken[2], period;
  int ticks;
  int reached = 0;

  rule_enable(100, 3, 3, Spacing, 16);
  wait_us(100.0);
  env[0].write(RegPortState, 32'h0000_02A9);
  sb.change_begin();
  rule_feeding = 1;
  rule_feed(0, 2, 10.0);
  env[0].write(RegRingCtrl, 32'h0);
  watch.engine_stopped($realtime, 0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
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
  relay_latency = -1.0;
  for (int try_index = 0; try_index < 6 && relay_latency < 0.0; try_index++) begin
    realtime gap;
    sent = $realtime;
    stranger = case_spoof(1, 1, CaseUp, 8'h00, 480 + try_index, 0, RuleStranger);
    wait_us(40.0);
    rule_frames(1, 0, CaseUp, RuleStranger, sent, $realtime, found);
    if (found.size() != 1) begin
      tb_error($sformatf("S1 sent %0d relays of the measuring report on port 0, expected 1",
                         found.size()));
      return;
    end
    gap = reach_port0_gap(found[0].at);
    $display("ring_queued_copies: measuring report started %0.2f us after it was offered, relayed %0.2f us after its SFD and %0.2f us after the frame before it on port 0",
             (stranger.sfd_time - sent) / 1000.0, (found[0].at - stranger.sfd_time) / 1000.0,
             gap / 1000.0);
    if (gap >= 0.0 && gap < 2_000.0) continue;
    relay_latency = found[0].at - stranger.sfd_time;
    if (stranger.sfd_time - sent < 1_500.0) spoof_lead = stranger.sfd_time - sent;
  end
  big_latency = -1.0;
  for (int try_index = 0; try_index < 4 && big_latency < 0.0; try_index++) begin
    realtime big_sfd, gap;
    big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1522, 0, 1);
    sent = $realtime;
    inject(1, 2, big);
    wait_us(260.0);
    big_sfd = model_sfd(1, 0, big.uid, sent);
    if (big_sfd < 0.0) begin
      tb_error("S1 did not send the measuring frame on port 0");
      return;
    end
    gap = reach_port0_gap(big_sfd);
    $display("ring_queued_copies: measuring frame sent %0.2f us after it was offered and %0.2f us after the frame before it on port 0",
             (big_sfd - sent) / 1000.0, gap / 1000.0);
    if (gap >= 0.0 && gap < 2_000.0) continue;
    big_latency = big_sfd - sent;
  end
  if (big_latency < 0.0 || relay_latency < 0.0) begin
    tb_error("S1's port 0 was never free for the measuring frame or report");
    return;
  end
  $display("ring_queued_copies: latencies %0.2f us to the first link-up copy, %0.2f us for a 1522-byte frame, %0.2f us for a relayed report from its SFD, %0.2f us from offer to SFD",
           copy_latency / 1000.0, big_latency / 1000.0, relay_latency / 1000.0,
           spoof_lead / 1000.0);
  case_expect_status(1, 8'h21, 8'h33, "holding port 1 with no manager running");

  // take times of two idle copies
  probe_due = schedule_at;
  while (probe_due < $realtime + 5_000.0) probe_due += Spacing * 1000.0;
  for (int i = 0; i < 2; i++) begin
    reach_take_time(probe_due + i * Spacing * 1000.0, taken[i]);
    if (taken[i] < 0.0) begin
      tb_error($sformatf("S1 took no link-up copy within 3 us of %0.2f us",
                         (probe_due + i * Spacing * 1000.0) / 1000.0));
      return;
    end
  end
  // Whole ticks between the takes, so that the poll steps do not add up over the attempts
  ticks = int'((taken[1] - taken[0]) / tick);
  period = ticks * tick;
  $display("ring_queued_copies: idle copies taken %0.2f and %0.2f us after their nominal due times, %0d ticks apart",
           (taken[0] - probe_due) / 1000.0, (taken[1] - probe_due - Spacing * 1000.0) / 1000.0,
           ticks);
  if (ticks != Spacing && ticks != Spacing - 1)
    tb_error($sformatf("S1 took two link-up copies %0d ticks apart, expected S - 1 to S", ticks));

  for (int attempt = 0; attempt < Attempts && reached < Needed; attempt++) begin
    case_sent stranger_sent, copies[$], later[$], relays[$];
    realtime take_at, big_at, stranger_end, window_end, counts_at, spoof_at;
    int unsigned sent_before, sent_after, drops_before, drops_after;
    int neighbour_drops, between;
    string times = "";

    // Copies fall due every period from the port's return, whenever they leave, so the take
    // times are counted on from the idle copies and not from copies that may have waited.
    take_at = taken[1];
    while (take_at - offsets[attempt] - big_latency < $realtime + 2_000.0) take_at += period;
    big_at = take_at - offsets[attempt];
    big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1522, 0, 1);
    case_wait_until(big_at - big_latency);
    inject(1, 2, big);
    // the report is queued about 1 us after the frame's SFD
    case_wait_until(big_at + 1_000.0 - relay_latency - spoof_lead + 800.0);
    spoof_at = $realtime;
    stranger = case_spoof(1, 1, CaseUp, 8'h00, 501 + attempt, 0, RuleStranger);
    case_wait_until(take_at - 2_000.0);
    case_get_cnt(1, RCNT_UP_SENT, sent_before);
    counts_at = $realtime;
    case_port_cnt(1, 0, PortCntTailDrop, drops_before);
    window_end = take_at + period + 20_000.0;
    case_wait_until(window_end);
    case_get_cnt(1, RCNT_UP_SENT, sent_after);
    case_port_cnt(1, 0, PortCntTailDrop, drops_after);

    stranger_sent = null;
    foreach (case_log[1][0].frames[i])
      if (case_log[1][0].frames[i].ring && case_log[1][0].frames[i].origin == RuleStranger &&
          case_log[1][0].frames[i].at > big_at - 20_000.0)
        stranger_sent = case_log[1][0].frames[i];

    // S2 repeats its own link-up report, which S1 relays into the same place, so the tail drops
    // expected on port 0 are S2's copies that did not get through, plus the report if refused.
    // A copy counts when S1 decided on it between the two counter reads. S2's copies can wait
    // behind its continuity frames, so each is placed by its own arrival at S1 and not by its
    // due time, and it got through when S1 relayed a copy of S2 after it and before the next.
    case_wait_until(take_at + 2.0 * period + 20_000.0);
    // Frames are logged at their end, so the copies are read only now. A copy taken before
    // window_end can still start after it, behind a relayed report.
    rule_frames(1, 0, CaseUp, switch_mac(1), take_at - 2_000.0, window_end + 20_000.0, copies);
    if (copies.size() == 0) begin
      tb_error($sformatf("attempt %0d: S1 sent no copy of its own on port 0", attempt));
      continue;
    end
    rule_frames(1, 0, CaseUp, switch_mac(1), take_at - 2_000.0, $realtime, later);
    foreach (later[i]) times = {times, $sformatf(" %0.2f", (later[i].at - take_at) / 1000.0)};
    rule_frames(2, 0, CaseUp, switch_mac(2), take_at - 200_000.0, $realtime, found);
    rule_frames(1, 0, CaseUp, switch_mac(2), take_at - 200_000.0, $realtime, relays);
    neighbour_drops = 0;
    foreach (found[i]) begin
      realtime decided = rule_arrival(2, 0, found[i].at) + ReachFrameNs;
      realtime next = (i + 1 < found.size()) ? rule_arrival(2, 0, found[i+1].at) + ReachFrameNs :
                                               $realtime;
      bit relayed = 0;
      if (decided < counts_at || decided > window_end) continue;
      foreach (relays[j]) if (relays[j].at > decided && relays[j].at < next) relayed = 1;
      if (!relayed) neighbour_drops++;
    end
    if (drops_after - drops_before != neighbour_drops + (stranger_sent == null))
      tb_error($sformatf("attempt %0d: %0d tail drops on port 0, expected %0d for S2's copies and %0d for the relayed report",
                         attempt, drops_after - drops_before, neighbour_drops,
                         stranger_sent == null));

    // A report that reaches the queue after the take finds the place held or taken for the copy.
    if (stranger_sent == null) begin
      $display("ring_queued_copies: attempt %0d not reached, frame %0.2f us before the take, the relayed report started %0.2f us late, met the place held for the copy and was dropped, copies on port 0 at%s us after the take",
               attempt, (take_at - model_sfd(1, 0, big.uid, big_at - 20_000.0)) / 1000.0,
               (stranger.sfd_time - spoof_at - spoof_lead) / 1000.0, times);
      continue;
    end

    // The copy waited past the next due time only if the report ahead of it was still being
    // handed over then. The margin covers the MAC's transmit FIFO, and the next copy is due
    // at most a few cycles before its take.
    stranger_end = stranger_sent.at + ReachFrameNs;
    if (stranger_end - 1_500.0 < take_at + period + 200.0 || copies[0].at < stranger_end) begin
      $display("ring_queued_copies: attempt %0d not reached, frame %0.2f us before the take, relayed report started %0.2f us late and ends %0.2f us after it, copies on port 0 at%s us after it",
               attempt, (take_at - model_sfd(1, 0, big.uid, big_at - 20_000.0)) / 1000.0,
               (stranger.sfd_time - spoof_at - spoof_lead) / 1000.0,
               (stranger_end - take_at) / 1000.0, times);
      continue;
    end
    reached++;
    $display("ring_queued_copies: attempt %0d reached, frame %0.2f us before the take, relayed report ends %0.2f us after it, copies on port 0 at%s us after it, %0d counted, %0d tail drops on port 0",
             attempt, (take_at - model_sfd(1, 0, big.uid, big_at - 20_000.0)) / 1000.0,
             (stranger_end - take_at) / 1000.0, times, sent_after - sent_before,
             drops_after - drops_before);

    // A relayed report that reaches the free place before the generator takes the next copy
    // goes between the two, which the place rules allow, so each such report adds a frame time.
    between = 0;
    if (copies.size() >= 2)
      foreach (case_log[1][0].frames[i])
        if (case_log[1][0].frames[i].ring && case_log[1][0].frames[i].origin != switch_mac(1) &&
            case_log[1][0].frames[i].at > copies[0].at && case_log[1][0].frames[i].at < copies[1].at)
          between++;
    if (copies.size() < 2 ||
        copies[1].at > copies[0].at + (2 + between) * ReachFrameNs + 2_000.0 + between * 1_600.0)
      tb_error($sformatf("attempt %0d: the copy due while an identical one waited did not follow it at once (%0d relayed frames between them)",
                         attempt, between));
    if (sent_after - sent_before != 2)
      tb_error($sformatf("attempt %0d: S1 counted %0d link-up reports over two due times, expected 2",
                         attempt, sent_after - sent_before));
    if (copies.size() >= 2 && !rule_same_bytes(copies[0], copies[1], 64))
      tb_error($sformatf("attempt %0d: the queued copies differ", attempt));
    rule_frames(1, 1, CaseUp, switch_mac(1), take_at - 2_000.0, window_end + 20_000.0, found);
    if (found.size() != copies.size())
      tb_error($sformatf("attempt %0d: S1 sent %0d copies on port 1 and %0d on port 0", attempt,
                         found.size(), copies.size()));
  end
  if (reached < Needed)
    tb_error($sformatf("%0d of %0d attempts had a link-up copy wait past the next one's due time, expected %0d",
                       reached, Attempts, Needed));

  // S3's port 1, which faced the blocked port, is silent, so the manager may find its primary
  // silent at the enable and open until S3 hears it.
  rule_feeding = 0;
  env[0].write(RegPortState, 32'h0000_02A6);
  env[0].write(RegRingCtrl, 32'h1);
  watch.engine_started($realtime, env[0].model.primary_port());
  rule_manager_back(600.0, "after the manager came back");
  sb.change_end();
  rule_end_probes();
endtask

// Plays a report of another station into S1's port 1 at a time, with S2's broadcasts held back
// from 20 us before it, so that the port's line is free then. A spoof that still finds the line
// busy would start late, which fails the test.
task automatic reach_quiet_spoof(realtime at, int seq);
  case_wait_until(at - 20_000.0);
  rule_feed_paused = 1;
  case_wait_until(at);
  if (phy[1][1].playing || phy[1][1].pending.size() > 0)
    tb_error($sformatf("S1's port 1 was still receiving at %0.2f us, when a report was due",
                       at / 1000.0));
  void'(case_spoof(1, 1, CaseUp, 8'h00, seq, 0, RuleStranger));
  wait_us(1.0);
  rule_feed_paused = 0;
endtask

// A client disabled while its generator holds a place for a link-up copy. S0 and S2 are disabled,
// so S1 holds its port 1 after a flap and is the only switch that repeats a report. The take
// times come from polls of the count, and a relayed report of another station, played at
// several offsets around a take with the engine enabled, finds where the report meets the take:
// earlier it is sent ahead of the copy, later it meets the held place and is dropped. The disable
// is then written to end a few cycles after a take, with the report due about 20 cycles after
// the take, before the copy can reach the queues 30 to 45 cycles after it. The disable drops the
// hold, so the report takes the free place on port 0, and the copy, counted as sent, is refused
// there as a relayed frame would be and leaves on port 1 only. No copy follows.
//
// Disabled switches send no continuity frames, and a ring port that hears nothing for 30 us is
// silent and Disabled. While the manager is off, its port 1 therefore forwards and its port 0
// blocks, and a station behind it and one behind S2 each send a broadcast every 10 us, which
// keeps both of S1's ring ports and S3's port 0 up.
task automatic test_ring_disable_hold();
  localparam int Spacing = 124;
  localparam int Steps = 6;
  localparam int ReportLead = 20;
  localparam int DisableLead = 2;
  realtime tick = 64 * CorePeriod / (1.0 + CorePpm[1] * 1.0e-6);
  realtime cycle = CorePeriod / (1.0 + CorePpm[1] * 1.0e-6);
  case_sent found[$];
  realtime restored_at, schedule_at, relay_latency, sent, probe_due, taken[2], period;
  realtime write_time, read_time, take_at, early, late, offset, at;
  int ticks;
  int seq = 600;
  int unsigned sent_before, sent_after, drops_before, drops_after;
  logic [31:0] value;

  rule_enable(100, 3, 3, Spacing, 16);
  wait_us(100.0);
  env[0].write(RegPortState, 32'h0000_02A9);
  sb.change_begin();
  rule_feeding = 1;
  rule_feed(0, 2, 10.0);
  rule_feed(2, 2, 10.0);
  env[0].write(RegRingCtrl, 32'h0);
  watch.engine_stopped($realtime, 0);
  env[2].write(RegRingCtrl, 32'h0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  cut_ring_cable(1, 0.0);
  wait_us(20.0);
  restore_ring_cable(1);
  restored_at = $realtime;
  // the link was raised 100 ns before restore_ring_cable returned
  schedule_at = restored_at - 100.0;

  // relay latency on an idle port 0, just after a copy has left
  case_wait_until(restored_at + 300_000.0);
  case_expect_status(1, 8'h21, 8'h33, "holding port 1 with no manager running");
  rule_frames(1, 0, CaseUp, switch_mac(1), 0.0, $realtime, found);
  if (found.size() == 0) begin
    tb_error("S1 sent no link-up report after its port 1 came back");
    return;
  end
  sent = found[found.size() - 1].at + 15_000.0;
  while (sent < $realtime + 25_000.0) sent += Spacing * 1000.0;
  reach_quiet_spoof(sent, seq);
  wait_us(20.0);
  rule_frames(1, 0, CaseUp, RuleStranger, sent, $realtime, found);
  if (found.size() != 1) begin
    tb_error("S1 did not relay the measuring report on port 0");
    return;
  end
  relay_latency = found[0].at - sent;

  // APB access times
  case_read(1, RegRingHold, value);
  at = $realtime;
  case_read(1, RegRingHold, value);
  read_time = $realtime - at;
  at = $realtime;
  env[1].write(RegRingHold, value);
  write_time = $realtime - at;

  // take times of two idle copies
  probe_due = schedule_at;
  while (probe_due < $realtime + 5_000.0) probe_due += Spacing * 1000.0;
  for (int i = 0; i < 2; i++) begin
    reach_take_time(probe_due + i * Spacing * 1000.0, taken[i]);
    if (taken[i] < 0.0) begin
      tb_error($sformatf("S1 took no link-up copy within 3 us of %0.2f us",
                         (probe_due + i * Spacing * 1000.0) / 1000.0));
      return;
    end
  end
  ticks = int'((taken[1] - taken[0]) / tick);
  period = ticks * tick;
  take_at = taken[1];
  $display("ring_disable_hold: relay latency %0.2f us, reads %0.1f and writes %0.1f cycles, copies %0d ticks apart",
           relay_latency / 1000.0, read_time / cycle, write_time / cycle, ticks);
  if (ticks != Spacing && ticks != Spacing - 1)
    tb_error($sformatf("S1 took two link-up copies %0d ticks apart, expected S - 1 to S", ticks));

  // Where the report meets the take. The offset is the report's time in the queue from the
  // take, as far as the idle relay latency tells, less about 0.8 us from the queue to the SFD.
  early = -1_500.0;
  late = 1_500.0;
  for (int step = 0; step < Steps; step++) begin
    bit ahead;
    string outcome;
    case_sent copies[$];
    offset = (early + late) / 2.0;
    seq++;
    while (take_at + offset - relay_latency + 800.0 < $realtime + 25_000.0) take_at += period;
    reach_quiet_spoof(take_at + offset - relay_latency + 800.0, seq);
    case_wait_until(take_at + 20_000.0);
    ahead = case_relayed(1, 0, CaseUp, RuleStranger, seq) == 1;
    rule_frames(1, 0, CaseUp, switch_mac(1), take_at - 2_000.0, $realtime, copies);
    outcome = "dropped";
    if (ahead) outcome = "sent ahead of the copy";
    $display("ring_disable_hold: report %0.3f us from the take was %s, copy %0.2f us after the take",
             offset / 1000.0, outcome, copies.size() ? (copies[0].at - take_at) / 1000.0 : -1.0);
    if (copies.size() != 1)
      tb_error($sformatf("S1 sent %0d link-up copies on port 0 near one take, expected 1",
                         copies.size()));
    if (ahead) early = offset;
    else late = offset;
  end
  if (early == -1_500.0 || late == 1_500.0)
    tb_error($sformatf("the report met the take at no offset from %0.3f to %0.3f us",
                       early / 1000.0, late / 1000.0));
  offset = (early + late) / 2.0 + ReportLead * cycle;

  // the disable
  while (take_at + offset - relay_latency + 800.0 < $realtime + 25_000.0) take_at += period;
  seq++;
  case_get_cnt(1, RCNT_UP_SENT, sent_before);
  case_port_cnt(1, 0, PortCntTailDrop, drops_before);
  reach_quiet_spoof(take_at + offset - relay_latency + 800.0, seq);
  case_wait_until(take_at + DisableLead * cycle - write_time);
  env[1].write(RegRingCtrl, 32'h0);
  at = $realtime;
  case_wait_until(take_at + 2.0 * period);
  case_get_cnt(1, RCNT_UP_SENT, sent_after);
  case_port_cnt(1, 0, PortCntTailDrop, drops_after);
  $display("ring_disable_hold: disable ended %0.1f cycles after the polled take, report due %0d cycles after the take, %0d counted, %0d tail drops on port 0",
           (at - take_at) / cycle, ReportLead, sent_after - sent_before, drops_after - drops_before);

  if (sent_after - sent_before != 1) begin
    tb_error($sformatf("S1 counted %0d link-up copies around the disable, expected the one taken before it",
                       sent_after - sent_before));
  end else begin
    if (case_relayed(1, 0, CaseUp, RuleStranger, seq) != 1)
      tb_error("S1 dropped the relayed report that reached port 0 after the disable, so the place stayed held for the copy");
    rule_frames(1, 0, CaseUp, switch_mac(1), take_at - 2_000.0, $realtime, found);
    if (found.size() != 0)
      tb_error($sformatf("S1 sent %0d link-up copies on port 0 after the disable, expected the copy refused behind the report",
                         found.size()));
    if (drops_after - drops_before != 1)
      tb_error($sformatf("S1 counted %0d tail drops on port 0 around the disable, expected 1 for the copy",
                         drops_after - drops_before));
    rule_frames(1, 1, CaseUp, switch_mac(1), take_at - 2_000.0, $realtime, found);
    if (found.size() != 1)
      tb_error($sformatf("S1 sent %0d link-up copies on port 1 after the disable, expected the one taken",
                         found.size()));
  end

  // Back to a running ring. S3's port 1, which faced the blocked port, is silent, so the
  // manager may find its primary silent at the enable and open until S3 hears it.
  rule_feeding = 0;
  env[0].write(RegPortState, 32'h0000_02A6);
  env[2].write(RegRingCtrl, 32'h1);
  env[1].write(RegRingCtrl, 32'h1);
  env[0].write(RegRingCtrl, 32'h1);
  watch.engine_started($realtime, env[0].model.primary_port());
  rule_manager_back(600.0, "after the manager came back");
  sb.change_end();
  rule_end_probes();
endtask

// dispatch

function automatic bit reach_test(string name);
  return name inside {"ring_restart_hold", "ring_cpu_window", "ring_second_return",
                      "ring_queued_copies", "ring_disable_hold"};
endfunction

task automatic run_reach_test(string name);
  case (name)
    "ring_queued_copies": case_begin(6_000);
    "ring_disable_hold": case_begin(4_600);
    "ring_cpu_window": case_begin(2_300);
    "ring_restart_hold": case_begin(2_600);
    default: case_begin(2_000);
  endcase
  if (name != "ring_restart_hold") learn_ring();
  case (name)
    "ring_restart_hold": test_ring_restart_hold();
    "ring_cpu_window": test_ring_cpu_window();
    "ring_second_return": test_ring_second_return();
    "ring_queued_copies": test_ring_queued_copies();
    "ring_disable_hold": test_ring_disable_hold();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
