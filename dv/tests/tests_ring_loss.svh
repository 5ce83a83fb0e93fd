// Test-frame loss that no port sees, and link-down reports of restarted clients, on tb_ring

typedef struct {
  int      round;      // offset from the first round of the case
  int      cable;
  int      direction;  // cable direction whose test frame starts the outage
  bit      both_ways;
  real     length_us;
} loss_outage_t;

typedef struct {
  int      cable;
  int      seq;
  realtime from;
  realtime to;
} loss_outage_log_t;

loss_outage_log_t loss_outages[$];

// outages

// The manager's test frame on the wire of cable k in one cable direction, read at the sending PHY
// while the frame still grows there. With seq at -1 any round started after since that matches
// the flags will do.
function automatic lrs_wire_record loss_test_on_wire(int k, int direction, int seq, int flags_mask,
                                                     int flags_value, realtime since);
  int sender = (direction == 0) ? k : (k + 1) % NumSwitches;
  int port = (direction == 0) ? 1 : 0;
  foreach (watch.inflight[sender][port][i]) begin
    lrs_wire_record rec = watch.inflight[sender][port][i];
    byte_q_t data = rec.frame.data;
    if (rec.sfd <= since || data.size() < OffsetTopoSeq) continue;
    if (get_mac(data, 0) != DefaultGroup || get_mac(data, 6) != switch_mac(RingManager)) continue;
    if (get_be(data, 12, 2) != 64'(DefaultEtype) || (data[OffsetType] & 8'h0F) != 8'(RING_TEST))
      continue;
    if ((int'(data[OffsetFlags]) & flags_mask) != flags_value) continue;
    if (seq >= 0 && int'(get_be(data, OffsetSeq, 2)) != seq) continue;
    return rec;
  end
  return null;
endfunction

// Breaks cable k in the frame's direction, or both ways, while the chosen test frame crosses it,
// for length_us, with both links up. The frame is caught past its sequence field, so the far
// switch receives a runt that does not count toward silence, and whatever starts on the broken
// direction during the outage is lost whole.
//
// A receiving port goes silent after 29 to 31 us without a word. A frame that the outage catches
// just after its SFD delivers no word, and the first frame after the outage can start up to one
// continuity interval late, so an outage of L us can leave a port without a word for about L + 20
// us both ways, and for about L + 14 us in the direction of the caught test frame. Callers keep L
// to 7 us both ways and 12 us one way, so that no end sees the outage.
task automatic loss_outage_on_test(int k, int direction, bit both_ways, int seq, int flags_mask,
                                   int flags_value, realtime since, real length_us,
                                   real timeout_us, output int caught);
  lrs_wire_record rec = null;
  realtime limit = $realtime + timeout_us * 1000.0;
  loss_outage_log_t entry;
  caught = -1;
  while (rec == null && $realtime < limit) begin
    #(200.0);
    rec = loss_test_on_wire(k, direction, seq, flags_mask, flags_value, since);
  end
  if (rec == null) begin
    tb_error($sformatf("no test frame of %s crossed cable %0d in direction %0d within %0.0f us, so its outage never came",
                       seq >= 0 ? $sformatf("round %0d", seq) : "the round looked for", k,
                       direction, timeout_us));
    return;
  end
  caught = int'(get_be(rec.frame.data, OffsetSeq, 2));
  entry.cable = k;
  entry.seq = caught;
  entry.from = $realtime;
  case_cut(k, -1.0, -1.0, both_ways ? 2 : direction);
  wait_us(length_us);
  restore_ring_cable(k);
  entry.to = $realtime;
  loss_outages.push_back(entry);
  $display("ring loss: cable %0d out %s from %0.3f to %0.3f us, test frame of round %0d (flags 0x%02h) caught %0.3f us after its SFD",
           k, both_ways ? "both ways" : $sformatf("in direction %0d", direction), entry.from / 1000.0,
           entry.to / 1000.0, caught, rec.frame.data[OffsetFlags], (entry.from - rec.sfd) / 1000.0);
endtask

// Start of the earliest outage logged
function automatic realtime loss_first_outage();
  realtime first = -1.0;
  foreach (loss_outages[i])
    if (first < 0.0 || loss_outages[i].from < first) first = loss_outages[i].from;
  return first;
endfunction

// Every ring port of every switch stayed out of Disabled since a time, so no end saw an outage.
// With reports set, no client sent a link-down report either, counted since the counters were
// cleared.
task automatic loss_expect_unseen(realtime since, string when, bit reports = 1);
  int unsigned sent;
  for (int s = 0; s < NumSwitches; s++) begin
    for (int p = 0; p < 2; p++) begin
      realtime at = case_seen(s, p, CaseDisabled, since);
      if (at >= 0.0)
        tb_error($sformatf("S%0d port %0d was Disabled at %0.3f us %s, although no outage reached 29 us",
                           s, p, at / 1000.0, when));
    end
    if (reports && s != RingManager) begin
      case_get_cnt(s, RCNT_DOWN_SENT, sent);
      if (sent != 0) tb_error($sformatf("S%0d sent %0d link-down reports %s", s, sent, when));
    end
  end
endtask

// Flags of the manager's test frames of one round, which must be alike on both ports
task automatic loss_expect_round(int seq, bit [7:0] flags, string what);
  for (int p = 0; p < 2; p++) begin
    case_sent frame = case_test_frame(RingManager, p, seq);
    if (frame == null) tb_error($sformatf("S0 sent no test frame of round %0d on port %0d (%s)", seq, p, what));
    else if (frame.flags[3:0] != flags[3:0])
      tb_error($sformatf("round %0d (%s) has flags 0x%02h on S0 port %0d, expected 0x%02h", seq, what,
                         frame.flags, p, flags));
  end
endtask

// Waits for the manager's test frame of a round on port 0 to end at its pins
task automatic loss_wait_round(int seq, real timeout_us, output case_sent frame);
  realtime limit = $realtime + timeout_us * 1000.0;
  frame = case_test_frame(RingManager, 0, seq);
  while (frame == null && $realtime < limit) begin
    wait_us(1.0);
    frame = case_test_frame(RingManager, 0, seq);
  end
  if (frame == null) tb_error($sformatf("S0 sent no test frame of round %0d within %0.0f us", seq, timeout_us));
endtask

// The manager never opened, never forwarded on its secondary and sent no topology change
task automatic loss_expect_no_opening(realtime since, string when);
  realtime at = case_seen(RingManager, 1, CaseForwarding, since);
  case_cnt_is(RingManager, RCNT_OPENED, 0, when);
  case_cnt_is(RingManager, RCNT_TOPO_SENT, 0, when);
  if (case_count(RingManager, 0, CaseChange, RingManager, since) +
      case_count(RingManager, 1, CaseChange, RingManager, since) != 0)
    tb_error($sformatf("S0 sent a topology change %s", when));
  if (at >= 0.0) tb_error($sformatf("S0's secondary was Forwarding at %0.3f us %s", at / 1000.0, when));
endtask

// broadcasts

// One 64-byte broadcast from every station, all at once
task automatic loss_broadcast_all(ref lrs_frame frames[$]);
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      lrs_frame frame = lrs_frame::build(BroadcastMac, station_mac(s, l + 2), 64);
      frames.push_back(frame);
      inject(s, l + 2, frame);
    end
endtask

// Each broadcast exactly once at every station but its source, and at every CPU
task automatic loss_expect_once(lrs_frame frames[$], string when);
  foreach (frames[i]) begin
    int from_sw = watch.home_of(frames[i].sa());
    for (int s = 0; s < NumSwitches; s++) begin
      for (int l = 0; l < 2; l++) begin
        int expected = (station_mac(s, l + 2) == frames[i].sa()) ? 0 : 1;
        int seen = station[s][l].count(frames[i].uid);
        if (seen != expected)
          tb_error($sformatf("broadcast %0d from S%0d %s: S%0d station %0d got it %0d times, expected %0d",
                             frames[i].uid, from_sw, when, s, l + 2, seen, expected));
      end
      if (cpu[s].count(frames[i].uid) != 1)
        tb_error($sformatf("broadcast %0d from S%0d %s: S%0d CPU got it %0d times, expected once",
                           frames[i].uid, from_sw, when, s, cpu[s].count(frames[i].uid)));
    end
  end
endtask

// the urgent round's bit errors

// Round k loses its frame from S0 port 1 to a bit error on cable 0. The urgent round k + 1 loses
// both frames to one bit error each on cable 1, which brings the shared count to 3. Every station
// sends a broadcast 90 and 102 us after the urgent round started, 30 and 42 us after the manager
// would have opened on the loss. The manager must enter the loss state with its secondary still
// Blocking, and round k + 2, back both ways, must close it again without a topology change.
task automatic test_ring_urgent_bit_errors();
  case_sent last, urgent, damaged[3];
  lrs_frame broadcasts[$];
  realtime started_at, urgent_at, closed_at;
  logic [31:0] miss;
  logic [7:0] causes;
  int k;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_irq_clear(RingManager);
  case_watch_start();
  started_at = $realtime;

  // one bit error into S1 port 0 on round k, one each way on cable 1 on round k + 1
  case_next_round(1, last);
  k = last.seq + 1;
  wait_us(1.0);
  case_spoil(1, 0, CaseTest, 8'h02, 8'h00, $realtime + 150_000.0, case_spoiled[1][0] + 1);
  case_spoil(2, 0, CaseTest, 8'h02, 8'h02, $realtime + 300_000.0, case_spoiled[2][0] + 1);
  case_spoil(1, 1, CaseTest, 8'h02, 8'h02, $realtime + 300_000.0, case_spoiled[1][1] + 1);

  // The round starts when RegRingSeq steps to k + 1. Its frames can leave up to a continuity
  // frame later, so their SFDs would place the start several microseconds late.
  urgent_at = -1.0;
  while (urgent_at < 0.0 && $realtime < started_at + 400_000.0) begin
    int test_seq, topo_seq;
    ring_seq(RingManager, test_seq, topo_seq);
    if (test_seq == k + 1) urgent_at = $realtime;
    else if (test_seq > k + 1) $fatal(1, "round %0d started unseen", k + 1);
    else wait_us(0.25);
  end
  if (urgent_at < 0.0) $fatal(1, "round %0d never started", k + 1);
  wait_us(15.0);
  urgent = case_test_frame(RingManager, 1, k + 1);
  if (urgent == null || !urgent.flags[1])
    tb_error($sformatf("round %0d after the damaged frame of round %0d is not urgent", k + 1, k));

  // loss state, not open
  case_wait_until(urgent_at + 70_000.0);
  damaged[0] = case_test_frame(RingManager, 1, k);
  damaged[1] = case_test_frame(1, 1, k + 1);
  damaged[2] = case_test_frame(2, 0, k + 1);
  foreach (damaged[i])
    if (damaged[i] == null) tb_error($sformatf("damaged test frame %0d was not sent", i));
  if (case_spoiled[1][0] != 1 || case_spoiled[2][0] != 1 || case_spoiled[1][1] != 1)
    tb_error($sformatf("bit errors into S1 port 0, S2 port 0 and S1 port 1: %0d, %0d and %0d, expected one each",
                       case_spoiled[1][0], case_spoiled[2][0], case_spoiled[1][1]));
  if (damaged[1] != null && damaged[2] != null) begin
    $display("ring_urgent_bit_errors: round %0d damaged at %0.3f us, urgent round %0d started at %0.3f us and was damaged %0.3f and %0.3f us later",
             k, damaged[0] == null ? -1.0 : damaged[0].at / 1000.0, k + 1, urgent_at / 1000.0,
             (damaged[1].at - urgent_at) / 1000.0, (damaged[2].at - urgent_at) / 1000.0);
    if (damaged[1].at - urgent_at > 30_000.0 || damaged[2].at - urgent_at > 30_000.0)
      tb_error("a bit error of the urgent round came later than 30 us after its start");
  end
  case_expect_status(RingManager, 8'h03, 8'h3F, "10 us after the urgent round ended");
  case_expect_ports(RingManager, CaseForwarding, CaseBlocking, "in the loss state");
  case_read(RingManager, RegRingMiss, miss);
  if (miss[11:0] != 12'h213)
    tb_error($sformatf("S0 miss counts 0x%03h after the urgent round, expected 0x213", miss[11:0]));
  case_cnt_is(RingManager, RCNT_LOSS, 1, "after the urgent round");
  case_cnt_is(RingManager, RCNT_TEST_LOST, 3, "after the urgent round");
  case_irq(RingManager, causes);
  if (!causes[IrqTestLoss]) tb_error("S0 did not raise the test-loss cause at the loss state");

  // broadcasts where the opening would have looped the ring
  case_wait_until(urgent_at + 90_000.0);
  loss_broadcast_all(broadcasts);
  case_wait_until(urgent_at + 95_000.0);
  case_expect_status(RingManager, 8'h03, 8'h3F, "35 us after the urgent round ended");
  case_wait_until(urgent_at + 102_000.0);
  loss_broadcast_all(broadcasts);

  // round k + 2 returns both ways and closes without a change
  case_wait_until(urgent_at + 170_000.0);
  case_expect_status(RingManager, 8'h01, 8'h3F, "after round k + 2");
  case_read(RingManager, RegRingMiss, miss);
  if (miss[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h after round k + 2", miss[11:0]));
  closed_at = $realtime;
  case_wait_until(urgent_at + 320_000.0);
  loss_expect_once(broadcasts, "during the loss state");
  loss_expect_round(k, 8'h00, "round k");
  loss_expect_round(k + 1, 8'h06, "urgent round k + 1");
  loss_expect_round(k + 2, 8'h05, "round k + 2 in the loss state");
  loss_expect_round(k + 3, 8'h00, "round k + 3 after the close");
  loss_expect_no_opening(started_at, "after the urgent round's bit errors");
  loss_expect_unseen(started_at, "after the urgent round's bit errors");
  case_cnt_is(RingManager, RCNT_LOSS, 1, "at the end");
  case_cnt_is(RingManager, RCNT_TEST_LOST, 3, "at the end");
  case_check_spoiled(1, 0, case_spoiled[1][0]);
  case_check_spoiled(1, 1, case_spoiled[1][1]);
  case_check_spoiled(2, 0, case_spoiled[2][0]);
  $display("ring_urgent_bit_errors: loss state from %0.3f us, closed by %0.3f us", (urgent_at + 60_000.0) / 1000.0,
           closed_at / 1000.0);
  rule_end_probes();
endtask

// short outages

// Ten rounds on the closed ring with light broadcast traffic. Rounds 0 and 1 lose both frames to
// four outages on the four cables, which puts the manager into the loss state, rounds 2 and 3
// each lose one frame in it, and round 4, back both ways, closes the ring. Rounds 5 to 8 then lose
// direction 1, and rounds 6 and 8 are urgent, which gives one-way loss, closed again by round 9.
// No outage is long enough for an end to see it, so no port may be Disabled, no client reports
// and the manager must never open. The outages run in two lanes, because rounds 0 and 1 each
// have two.
task automatic test_ring_short_outages();
  loss_outage_t lane_a[8] = '{
    '{round: 0, cable: 1, direction: 0, both_ways: 1, length_us: 6.0},
    '{round: 1, cable: 3, direction: 0, both_ways: 0, length_us: 12.0},
    '{round: 2, cable: 0, direction: 1, both_ways: 1, length_us: 4.0},
    '{round: 3, cable: 3, direction: 0, both_ways: 0, length_us: 9.0},
    '{round: 5, cable: 0, direction: 0, both_ways: 1, length_us: 5.0},
    '{round: 6, cable: 3, direction: 0, both_ways: 0, length_us: 11.0},
    '{round: 7, cable: 0, direction: 0, both_ways: 0, length_us: 8.0},
    '{round: 8, cable: 3, direction: 0, both_ways: 1, length_us: 7.0}
  };
  loss_outage_t lane_b[2] = '{
    '{round: 0, cable: 2, direction: 1, both_ways: 0, length_us: 10.0},
    '{round: 1, cable: 0, direction: 1, both_ways: 1, length_us: 6.0}
  };
  case_sent last, round_start;
  realtime started_at;
  int first;
  int unsigned lost;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  started_at = $realtime;
  sb.change_begin();
  case_traffic(1, 2, 40.0, $realtime + 1_300_000.0, 128);
  case_traffic(2, 3, 40.0, $realtime + 1_300_000.0, 128);
  case_traffic(3, 2, 40.0, $realtime + 1_300_000.0, 128);
  case_traffic(0, 3, 40.0, $realtime + 1_300_000.0, 128);
  case_next_round(1, last);
  first = last.seq + 1;
  loss_outages.delete();

  fork
    foreach (lane_a[i]) begin
      int caught;
      loss_outage_on_test(lane_a[i].cable, lane_a[i].direction, lane_a[i].both_ways,
                          first + lane_a[i].round, 0, 0, started_at, lane_a[i].length_us, 300.0,
                          caught);
    end
    foreach (lane_b[i]) begin
      int caught;
      loss_outage_on_test(lane_b[i].cable, lane_b[i].direction, lane_b[i].both_ways,
                          first + lane_b[i].round, 0, 0, started_at, lane_b[i].length_us, 300.0,
                          caught);
    end
    begin
      // the loss state after round 1, and one-way loss after round 8
      loss_wait_round(first + 1, 300.0, round_start);
      if (round_start != null) begin
        case_wait_until(round_start.at + 70_000.0);
        case_expect_status(RingManager, 8'h03, 8'h3F, "after round 1");
        case_expect_ports(RingManager, CaseForwarding, CaseBlocking, "after round 1");
      end
      loss_wait_round(first + 8, 1_000.0, round_start);
      if (round_start != null) begin
        case_wait_until(round_start.at + 70_000.0);
        case_expect_status(RingManager, 8'h0B, 8'h3F, "after round 8");
        case_expect_ports(RingManager, CaseForwarding, CaseBlocking, "after round 8");
      end
    end
  join
  if (loss_outages.size() != $size(lane_a) + $size(lane_b))
    tb_error($sformatf("%0d of %0d outages came", loss_outages.size(), $size(lane_a) + $size(lane_b)));

  // closed again after round 9
  loss_wait_round(first + 9, 200.0, round_start);
  if (round_start != null) case_wait_until(round_start.at + 70_000.0);
  case_expect_status(RingManager, 8'h01, 8'h3F, "after round 9");
  wait_us(400.0);
  sb.change_end();
  loss_expect_round(first, 8'h00, "round 0");
  loss_expect_round(first + 1, 8'h06, "urgent round 1");
  loss_expect_round(first + 2, 8'h05, "round 2 in the loss state");
  loss_expect_round(first + 3, 8'h07, "urgent round 3 in the loss state");
  loss_expect_round(first + 4, 8'h05, "round 4 in the loss state");
  loss_expect_round(first + 5, 8'h00, "round 5 on the closed ring");
  loss_expect_round(first + 6, 8'h06, "urgent round 6");
  loss_expect_round(first + 7, 8'h00, "round 7");
  loss_expect_round(first + 8, 8'h06, "urgent round 8");
  loss_expect_round(first + 9, 8'h05, "round 9 in one-way loss");
  loss_expect_round(first + 10, 8'h00, "round 10 on the closed ring");
  case_get_cnt(RingManager, RCNT_TEST_LOST, lost);
  if (lost != 10) tb_error($sformatf("S0 lost %0d test frames, the outages took 10", lost));
  case_cnt_is(RingManager, RCNT_LOSS, 2, "after the outages");
  loss_expect_no_opening(started_at, "after the outages");
  loss_expect_unseen(started_at, "after the outages");
  rule_end_probes();
endtask

// An open ring whose cable 1 comes back: the link-up round that its held ends ask for loses both
// frames to two outages, 10 us on cable 2 in the frame's direction and 6 us on cable 3 both ways.
// No port is Disabled then, so the manager must send no release and the held ends stay held until
// a round back both ways closes the ring.
task automatic test_ring_outage_link_up();
  realtime restored_at, since, at, closed_at;
  case_sent round, report, closing;
  int caught[2];
  logic [31:0] status;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  case_traffic(1, 2, 40.0, $realtime + 1_100_000.0, 128);
  case_traffic(3, 3, 40.0, $realtime + 1_100_000.0, 128);

  case_cut(1, 0.0, 0.0);
  case_wait_state(RingManager, CaseOpen, 300.0, "after cable 1 went down", at);
  wait_us(300.0);

  // Cable 1 comes back 45 us into a normal round, whose frames died at the cut by then. The next
  // round may then be urgent, so it is the round that the link-up reports ask for. A normal round
  // after the return would close the ring before any link-up round.
  do case_next_round(0, round); while (round.flags[1]);
  case_wait_until(round.at + 45_000.0);
  restored_at = $realtime;
  restore_ring_cable(1);

  // the first link-up report toward S0 asks for the round
  report = null;
  while (report == null && $realtime < restored_at + 100_000.0) begin
    wait_us(1.0);
    report = case_first(1, 0, CaseUp, 1, restored_at);
  end
  if (report == null) $fatal(1, "S1 sent no link-up report toward S0 after cable 1 came back");
  since = report.at + 7_000.0;
  loss_outages.delete();
  fork
    loss_outage_on_test(2, 0, 0, -1, 8'h02, 8'h02, since, 10.0, 400.0, caught[0]);
    loss_outage_on_test(3, 1, 1, -1, 8'h02, 8'h02, since, 6.0, 400.0, caught[1]);
  join
  if (caught[0] < 0 || caught[0] != caught[1]) begin
    tb_error($sformatf("the outages caught rounds %0d and %0d, not both frames of one round",
                       caught[0], caught[1]));
  end else begin
    case_sent lost = case_test_frame(RingManager, 0, caught[0]);
    loss_expect_round(caught[0], 8'h07, "link-up round");
    case_wait_until(lost.at + 70_000.0);
    case_expect_state(RingManager, CaseOpen, "after the link-up round was lost");
    case_status(1, status);
    if (!status[RingStatusHeld+1]) tb_error("S1 released port 1 after the lost link-up round");
    case_status(2, status);
    if (!status[RingStatusHeld]) tb_error("S2 released port 0 after the lost link-up round");
    case_expect_ports(1, CaseForwarding, CaseBlocking, "after the lost link-up round");
    case_expect_ports(2, CaseBlocking, CaseForwarding, "after the lost link-up round");
    loss_expect_unseen(loss_first_outage(), "after the outages of the link-up round", 0);
  end

  // a later round closes, and its change releases the ends
  case_wait_state(RingManager, CaseClosed, 400.0, "after the lost link-up round", closed_at);
  model_expect_released(1, 400.0, "after the ring closed");
  model_expect_released(2, 400.0, "after the ring closed");
  silent_wait_change(restored_at, 0, 50.0, "after cable 1 came back", closing);
  for (int p = 0; p < 2; p++)
    if (case_first(RingManager, p, CaseChange, RingManager, restored_at, 8'h04, 8'h04) != null)
      tb_error($sformatf("S0 sent a release on port %0d after cable 1 came back", p));
  foreach (case_changes[i])
    if (case_changes[i].at > restored_at && closing != null && case_changes[i].at < closing.at &&
        ((case_changes[i].sw == 1 && case_changes[i].ports[3:2] == 2'(CaseForwarding)) ||
         (case_changes[i].sw == 2 && case_changes[i].ports[1:0] == 2'(CaseForwarding))))
      tb_error($sformatf("S%0d forwarded on its end of cable 1 at %0.3f us, before S0 closed",
                         case_changes[i].sw, case_changes[i].at / 1000.0));
  wait_us(400.0);
  sb.change_end();
  case_cnt_is(RingManager, RCNT_OPENED, 1, "at the end");
  case_cnt_is(RingManager, RCNT_CLOSED, 1, "at the end");
  rule_end_probes();
endtask

// An RMII reset of S0's primary opens the ring, and the primary comes back Blocking and marked
// returned while S3's port stays up and never held. The urgent round of the return loses both
// frames to two outages, 11 us on cable 0 in the frame's direction and 5 us on cable 2 both ways.
// No port is Disabled, so the mark must stay until a round back both ways closes the ring, and
// until then S0 must never forward on both ring ports.
task automatic test_ring_outage_return();
  realtime reset_at, back_at, at, closed_at, traffic_end;
  int caught[2];
  logic [31:0] status;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  traffic_end = $realtime + 900_000.0;
  case_traffic(2, 2, 40.0, traffic_end, 128);
  case_traffic(3, 3, 40.0, traffic_end, 128);
  wait_us(40.0);

  reset_at = $realtime;
  watch.link_event(RingManager, 0);
  reset_rmii(RingManager, 0);
  watch.link_event(RingManager, 0);
  back_at = $realtime;
  foreach (CaseRxCounters[k])
    env[RingManager].skip_counter[lrs_model_pkg::mac_cnt_addr(0, CaseRxCounters[k])] = 1;
  case_wait_cnt(RingManager, RCNT_OPENED, 1, 10.0, "after the reset of S0 port 0", at);

  loss_outages.delete();
  fork
    loss_outage_on_test(0, 0, 0, -1, 8'h02, 8'h02, back_at, 11.0, 400.0, caught[0]);
    loss_outage_on_test(2, 1, 1, -1, 8'h02, 8'h02, back_at, 5.0, 400.0, caught[1]);
  join
  if (caught[0] < 0 || caught[0] != caught[1]) begin
    tb_error($sformatf("the outages caught rounds %0d and %0d, not both frames of one round",
                       caught[0], caught[1]));
  end else begin
    case_sent lost = case_test_frame(RingManager, 0, caught[0]);
    loss_expect_round(caught[0], 8'h07, "urgent round of the return");
    case_wait_until(lost.at + 70_000.0);
    case_expect_state(RingManager, CaseOpen, "after the urgent round was lost");
    case_status(RingManager, status);
    if (!status[RingStatusHeld])
      tb_error($sformatf("S0 cleared port 0's returned mark after the lost urgent round (RegRingStatus 0x%02h)",
                         status[7:0]));
    case_expect_ports(RingManager, CaseBlocking, CaseForwarding, "after the lost urgent round");
    case_expect_ports(3, CaseForwarding, CaseForwarding, "after the lost urgent round");
    loss_expect_unseen(loss_first_outage(), "after the outages of the urgent round", 0);
  end

  case_wait_state(RingManager, CaseClosed, 400.0, "after the lost urgent round", closed_at);
  wait_us(3.0);
  case_expect_ports(RingManager, CaseForwarding, CaseBlocking, "after the ring closed");
  foreach (case_changes[i])
    if (case_changes[i].sw == RingManager && case_changes[i].at > reset_at &&
        case_changes[i].ports == 4'b1010)
      tb_error($sformatf("both of S0's ring ports forwarded at %0.3f us", case_changes[i].at / 1000.0));
  if (case_seen(3, 1, CaseDisabled, reset_at) >= 0.0 || case_seen(3, 1, CaseBlocking, reset_at) >= 0.0)
    tb_error("S3 port 1 left Forwarding after the reset, so the case was not reached");
  wait_us(400.0);
  sb.change_end();
  case_cnt_is(RingManager, RCNT_OPENED, 1, "at the end");
  case_cnt_is(RingManager, RCNT_CLOSED, 1, "at the end");
  case_expect_status(RingManager, 8'h01, 8'h3F, "at the end");

  // The probes allow for the trip round an idle ring, so the broadcasts must stop and drain first.
  case_wait_until(traffic_end + 100_000.0);
  rule_end_probes();
endtask

// restarted clients

// P = 1,000 us and the ring closed since round 1. Sixty microseconds after a round has passed every
// switch, S2 and S3 are disabled and enabled again 5 us later, and then cable 2 goes down at both
// ends. Both ends report before their first test frame, with sequences unknown, and the opening
// must reach every switch within 200 us of the cut. The two seeds draw different delays.
task automatic test_ring_restarted_ends();
  realtime passed_at, enabled_at, cut_at, heal, at;
  realtime reached[NumSwitches];
  real delay_us;
  int unsigned stale, opened;
  case_sent report[2], next_round;
  bit usable[NumSwitches];
  bit cut[NumSwitches];
  logic [31:0] status;

  rule_enable(1000, 3, 3, 124, 16);
  case_watch_start();
  passed_at = $realtime;
  delay_us = 20.0 + $urandom_range(180);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);

  // clients restarted, then the cut
  case_wait_until(passed_at + 60_000.0);
  fork
    env[2].write(RegRingCtrl, 32'h0);
    env[3].write(RegRingCtrl, 32'h0);
  join
  case_wait_until(passed_at + 65_000.0);
  fork
    env[2].write(RegRingCtrl, 32'h1);
    env[3].write(RegRingCtrl, 32'h1);
  join
  enabled_at = $realtime;
  case_wait_until(enabled_at + delay_us * 1000.0);
  sb.change_begin();
  cut_at = $realtime;
  case_cut(2, 0.0, 0.0);
  $display("ring_restarted_ends: S2 and S3 enabled at %0.3f us, cable 2 down %0.0f us later",
           enabled_at / 1000.0, delay_us);

  // the opening change as it reaches each switch
  case_wait_state(RingManager, CaseOpen, 3_000.0, "after cable 2 went down", at);
  wait_us(30.0);
  foreach (reached[s]) reached[s] = -1.0;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    int far_sw, far_port, k, direction;
    if (rec.sfd <= cut_at || rec.kind != RING_TOPO || !rec.flags[FlagOpen] || !rec.good ||
        rec.origin != switch_mac(RingManager))
      continue;
    if (rec.sw == RingManager && (reached[RingManager] < 0.0 || rec.sfd < reached[RingManager]))
      reached[RingManager] = rec.sfd;
    watch.far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    if (rec.lost || rec.cut || far_sw == RingManager) continue;
    if (reached[far_sw] < 0.0 || watch.arrival(rec, 1) < reached[far_sw])
      reached[far_sw] = watch.arrival(rec, 1);
  end
  heal = 0.0;
  foreach (reached[s])
    if (reached[s] < 0.0) tb_error($sformatf("no opening change reached S%0d", s));
    else if (reached[s] - cut_at > heal) heal = reached[s] - cut_at;
  $display("ring_restarted_ends: opening reached S0 to S3 %0.1f, %0.1f, %0.1f and %0.1f us after the cut",
           (reached[0] - cut_at) / 1000.0, (reached[1] - cut_at) / 1000.0,
           (reached[2] - cut_at) / 1000.0, (reached[3] - cut_at) / 1000.0);
  $display("FIGURE ring_restarted_ends %0.1f us", heal / 1000.0);
  if (heal == 0.0 || heal > 200_000.0)
    tb_error($sformatf("the opening reached the last switch %0.1f us after the cut, limit 200 us",
                       heal / 1000.0));

  // reports of both ends, sent before any test frame reached them
  report[0] = case_first(2, 0, CaseDown, 2, cut_at);
  report[1] = case_first(3, 1, CaseDown, 3, cut_at);
  foreach (report[x])
    if (report[x] == null)
      tb_error($sformatf("S%0d sent no link-down report after the cut", x + 2));
    else if (!report[x].flags[FlagUnknown] || report[x].seq != 0 || report[x].topo != 0 ||
             report[x].data[20] != 8'(1 - x))
      tb_error($sformatf("S%0d's first report has flags 0x%02h, sequences %0d and %0d and port %0d, expected flag bit 3, 0, 0 and %0d",
                         x + 2, report[x].flags, report[x].seq, report[x].topo, report[x].data[20], 1 - x));
  next_round = case_first(RingManager, 0, CaseTest, RingManager, enabled_at);
  if (next_round != null && next_round.at < cut_at + 200_000.0)
    tb_error("a test round left S0 between the enable and the end of the measurement, so the case was not reached");
  case_get_cnt(RingManager, RCNT_STALE_REPORT, stale);
  case_get_cnt(RingManager, RCNT_OPENED, opened);
  if (stale != 0) tb_error($sformatf("S0 took %0d link-down reports as stale", stale));
  if (opened != 1) tb_error($sformatf("S0 opened %0d times after the cut, expected once", opened));
  case_status(2, status);
  if (status[RingStatusHeld+:RingStatusHeldW] != 0)
    tb_error($sformatf("S2 holds a ring port after the cut (RegRingStatus 0x%02h)", status[7:0]));

  // open ring, then repaired before round 2 if the probes allow
  wait_us(150.0);
  cut = '{0, 0, 1, 0};
  case_settle_model(0, cut);
  case_expect_model_ports("with cable 2 down");
  usable = '{1, 1, 0, 1};
  case_probe_all(usable, "with cable 2 down");
  restore_ring_cable(2);
  case_wait_state(RingManager, CaseClosed, 2_500.0, "after cable 2 came back", at);
  model_expect_released(2, 600.0, "after the ring closed");
  model_expect_released(3, 600.0, "after the ring closed");
  case_settle(1_000.0, "after the ring closed");
  sb.change_end();
  rule_end_probes();
endtask

// dispatch

function automatic bit loss_test(string name);
  return name inside {"ring_urgent_bit_errors", "ring_short_outages", "ring_outage_link_up",
                      "ring_outage_return", "ring_restarted_ends"};
endfunction

task automatic run_loss_test(string name);
  int budget_us;
  case (name)
    "ring_short_outages": budget_us = 3_500;
    "ring_restarted_ends": budget_us = 6_000;
    default: budget_us = 2_500;
  endcase
  case_begin(budget_us);
  learn_ring();
  if (name != "ring_restarted_ends") case_enable(100);
  case (name)
    "ring_urgent_bit_errors": test_ring_urgent_bit_errors();
    "ring_short_outages": test_ring_short_outages();
    "ring_outage_link_up": test_ring_outage_link_up();
    "ring_outage_return": test_ring_outage_return();
    "ring_restarted_ends": test_ring_restarted_ends();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
