// Late link-down reports of a port that came back, and random short outages, on tb_ring

localparam int ReleaseOpenCable = 1;  // S1 port 1 to S2 port 0
localparam int ReleaseCable = 3;      // S3 port 1 to S0 port 0
localparam int ReleaseSwitch = 3;
localparam int ReleasePort = 1;
localparam int ReleaseTries = 16;
localparam real ReleaseHoldUs = 45.0;
localparam mac_t ReleaseHoldMac = 48'h02_00_00_00_02_01;

localparam int ReleaseNone = 0;
localparam int ReleaseLate = 1;
localparam int ReleaseRepeat = 2;
localparam int ReleaseEarly = 3;

bit release_traffic_on;

// One try at a case, as seen at the pins
class release_try;
  int      number;
  int      round = -1;        // first round started after the opening
  bit [7:0] round_flags;
  int      change = -1;       // sequence of the closing change
  realtime opened_at = -1.0;  // opening change at S0's pins
  realtime cut_round_at = -1.0;  // start of the round in which cable 1 went down
  realtime round_at = -1.0;   // its frame's SFD on S0 port 0, or its start
  realtime broken_at = -1.0;  // cable 3 stopped carrying frames to S3
  realtime back_at = -1.0;    // end of the round's later return at S0
  realtime closed_at = -1.0;  // closing change at S0's pins
  realtime up_seen = -1.0;    // last poll with S3 port 1 up
  realtime silent_low = -1.0; // S3 port 1 failed after this
  realtime report_at = -1.0;  // S3's first link-down report for port 1, at its pins
  int      report_seq = -1;
  int      report_topo = -1;
  realtime returned_at = -1.0;  // S3's first link-up report for port 1, at its pins
  realtime taken_at = -1.0;     // first frame with the closing sequence or a newer one ends at S3
  realtime first_arrival = -1.0;  // the first report copy ends at S0
  realtime repeat_arrival = -1.0; // the first later copy that ends at S0 after the closing
  int      hold_length = 0;       // CPU frame that holds round k on S0's port 1
  realtime blocked_at = -1.0;     // first poll that saw S0's secondary blocking after round k came back
  int      outcome = ReleaseNone;
  string   missing = "";

  function string name();
    case (outcome)
      ReleaseLate: return "late first report";
      ReleaseRepeat: return "report repeat";
      ReleaseEarly: return "change decided before the failure";
      default: return "no case";
    endcase
  endfunction
endclass

// traffic

// Unicast to every station and broadcast, 64 to 604 bytes on the wire, from both stations of
// every switch, each about every gap_us
task automatic release_traffic(real gap_us);
  release_traffic_on = 1;
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      automatic int sw = s;
      automatic int port = l + 2;
      fork
        begin
          wait_us($urandom_range(int'(gap_us)));
          while (release_traffic_on) begin
            int target = $urandom_range(2 * NumSwitches - 1);
            mac_t da = station_mac(target / 2, 2 + target % 2);
            if ($urandom_range(3) == 0 || da == station_mac(sw, port)) da = BroadcastMac;
            inject(sw, port, lrs_frame::build(da, station_mac(sw, port), $urandom_range(604, 64)));
            wait_us(gap_us * (0.5 + $urandom_range(100) / 100.0));
          end
        end
      join_none
    end
endtask

// Stops the traffic and waits until the ring is closed again with no port held or silent
task automatic release_settle(real timeout_us, string when);
  realtime limit = $realtime + timeout_us * 1000.0;
  forever begin
    logic [31:0] status;
    bit settled;
    case_status(RingManager, status);
    settled = status[1:0] == 2'(CaseClosed) && status[RingStatusHeld+:RingStatusHeldW] == 0;
    for (int s = 1; s < NumSwitches; s++) begin
      case_status(s, status);
      settled &= status[8:4] == 0;
    end
    if (settled) return;
    if ($realtime > limit) begin
      tb_error($sformatf("the ring is not closed with every port released %0.0f us %s", timeout_us,
                         when));
      return;
    end
    wait_us(5.0);
  end
endtask

// The station ports run at about four fifths of their rate under this traffic, so their queues can
// still hold frames for a few hundred microseconds once it stops. The end probes wait for them.
task automatic release_drain();
  logic [31:0] free[NumSwitches];
  wait_ring_quiet(20_000.0);
  for (int s = 0; s < NumSwitches; s++) env[s].read(RegFreeCells, free[s]);
  $display("ring_release: free cells before the end probes: %0d, %0d, %0d and %0d", free[0],
           free[1], free[2], free[3]);
endtask

// frame logs

function automatic bit release_seq_newer(int a, int b);
  return seq_newer(16'(a), 16'(b));
endfunction

// A ring-control frame that reached the far switch whole and undamaged
function automatic bit release_delivered(lrs_wire_record rec);
  return rec.ring && rec.good && !rec.lost && !rec.cut && !rec.corrupted && !rec.inverted;
endfunction

// End at S0 of the test frame of a round coming back on one of its ports
function automatic realtime release_return(int seq, int port);
  int sender = (port == 0) ? 3 : 1;
  int sender_port = 1 - port;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.sw == sender && rec.port == sender_port && rec.kind == RING_TEST && rec.seq == seq &&
        rec.origin == switch_mac(RingManager) && release_delivered(rec))
      return watch.arrival(rec, 1);
  end
  return -1.0;
endfunction

// S2 has sent the test frame of a round on toward S3's port 0
function automatic bit release_relayed(int seq);
  for (int i = watch.ring_log.size() - 1; i >= 0 && i >= watch.ring_log.size() - 200; i--) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.sw == 2 && rec.port == 1 && rec.kind == RING_TEST && rec.seq == seq &&
        rec.origin == switch_mac(RingManager))
      return 1;
  end
  return 0;
endfunction

// First topology change of S0 at its pins since a time, marked open or closed
function automatic lrs_wire_record release_change(realtime since, bit open);
  lrs_wire_record first = null;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.sw != RingManager || rec.kind != RING_TOPO || !rec.good || rec.sfd <= since ||
        rec.origin != switch_mac(RingManager) || rec.flags[FlagOpen] != open)
      continue;
    if (first == null || rec.sfd < first.sfd) first = rec;
  end
  return first;
endfunction

// First end at S3 of a frame of the manager that carries a topology-change sequence equal to or
// newer than seq (a topology change, or a test frame in bytes 18 and 19)
function automatic realtime release_taken(int seq, realtime since);
  realtime first = -1.0;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    int carried;
    if (!((rec.sw == RingManager && rec.port == 0) || (rec.sw == 2 && rec.port == 1))) continue;
    if (rec.sfd <= since || !release_delivered(rec) || rec.origin != switch_mac(RingManager))
      continue;
    if (rec.kind == RING_TOPO) carried = rec.seq;
    else if (rec.kind == RING_TEST) carried = rec.topo_seq;
    else continue;
    if (carried != seq && !release_seq_newer(carried, seq)) continue;
    if (first < 0.0 || watch.arrival(rec, 1) < first) first = watch.arrival(rec, 1);
  end
  return first;
endfunction

// S3's reports for its port 1 at its pins since a time, of one kind, on either ring port
function automatic void release_reports(int kind, realtime since, ref lrs_wire_record found[$]);
  found.delete();
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.sw != ReleaseSwitch || rec.kind != kind || !rec.good || rec.sfd <= since ||
        rec.origin != switch_mac(ReleaseSwitch) || rec.frame.data[20] != 8'(ReleasePort))
      continue;
    found.push_back(rec);
  end
  found.sort() with (item.sfd);
endfunction

// End at S0 of the copy of one of S3's link-down reports that S1 relays, the first that S1 sent
// between two times
function automatic realtime release_report_arrival(realtime from, realtime to);
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.sw == 1 && rec.port == 0 && rec.kind == RING_LINK_DOWN &&
        rec.origin == switch_mac(ReleaseSwitch) && rec.frame.data[20] == 8'(ReleasePort) &&
        rec.sfd > from && rec.sfd < to && release_delivered(rec))
      return watch.arrival(rec, 1);
  end
  return -1.0;
endfunction

// a try

// Waits for the manager's next round to start, as RegRingSeq steps, and returns the time. Rounds
// start P apart whether they are urgent or not, and a frame may leave well after its round's start.
task automatic release_round_start(output realtime at);
  int first, seq, topo;
  realtime limit = $realtime + 150_000.0;
  ring_seq(RingManager, first, topo);
  seq = first;
  while (seq == first && $realtime < limit) begin
    wait_us(0.5);
    ring_seq(RingManager, seq, topo);
  end
  at = $realtime;
  if (seq == first) $fatal(1, "S0 started no round within 150 us");
endtask

// Opens the ring at cable 1, whose links drop cut_us after a round started, so that round has
// crossed it, and brings the cable back as soon as S0 is open. Its ends return held, and the
// next round closes the ring.
task automatic release_open(release_try attempt, real cut_us = 60.0);
  lrs_wire_record opening = null;
  realtime cut_at, at;
  release_round_start(attempt.cut_round_at);
  case_wait_until(attempt.cut_round_at + cut_us * 1000.0);
  cut_at = $realtime;
  case_cut(ReleaseOpenCable, 0.0, 0.0);
  case_wait_state(RingManager, CaseOpen, 200.0, "after cable 1 went down", at);
  restore_ring_cable(ReleaseOpenCable);
  while (opening == null && $realtime < cut_at + 250_000.0) begin
    wait_us(1.0);
    opening = release_change(cut_at, 1);
  end
  if (opening != null) attempt.opened_at = opening.sfd;
endtask

// For the report repeat, round k must be a normal round, so that its frame can wait behind a data
// frame, and the round before it must then be urgent, because the 140 us between urgent rounds
// keeps the round after an urgent one normal. The test frame of a normal round is spoiled on its way
// into S1, which makes the next round urgent. An urgent round is left alone and the next one taken.
task automatic release_slow_round();
  for (int i = 0; i < 3; i++) begin
    realtime at;
    int seq, topo;
    bit spoiled;
    release_round_start(at);
    ring_seq(RingManager, seq, topo);
    release_spoil_round(seq, spoiled);
    if (spoiled) return;
  end
  tb_error("no test frame of a normal round from S0 into S1 could be spoiled in three rounds");
endtask

// Spoils the test frame of round seq as S1's port 0 receives it, unless the round is urgent, and
// returns once that frame has started or 90 us have passed, which is before the next round starts
task automatic release_spoil_round(int seq, output bit spoiled);
  lrs_rmii_phy target = phy[1][0];
  realtime limit = $realtime + 90_000.0;
  bit seen = 0;
  spoiled = 0;
  while (!seen && $realtime < limit) begin
    lrs_frame current;
    @(posedge target.vif.ref_clk);
    current = target.current;
    if (current == null || current.feed == null || current.feed.data.size() < 24) continue;
    if (get_mac(current.feed.data, 0) != DefaultGroup ||
        (current.feed.data[OffsetType] & 8'h0F) != 8'(CaseTest) ||
        get_be(current.feed.data, OffsetSeq, 2) != 64'(seq))
      continue;
    seen = 1;
    if (current.feed.data[OffsetFlags][FlagUrgent]) continue;
    current.flips[40] = 8'h08;
    current.corrupted = 1;
    case_spoiled[1][0]++;
    case_spoiled_kind[CaseTest]++;
    spoiled = 1;
  end
endtask

// Holds round k on S0's port 1 behind a directed frame from S0's CPU (queue 3, ahead of the
// stations' frames), sized to end at the pins ReleaseHoldUs after round k starts. It is sent once
// S0 has taken back both copies of its opening change, or 10 us before round k, because each copy
// that comes back flushes S0's ring ports and would purge it from the queue. Its destination is
// owned by no switch, so S1 floods it to its stations. With the address of a switch the ring
// checks would take it for a frame sent to a stale port, because it is never looked up.
task automatic release_hold_round(release_try attempt);
  realtime round_at = attempt.cut_round_at + 100_000.0;
  realtime ends = round_at + ReleaseHoldUs * 1000.0;
  lrs_frame frame;
  int length;
  while ($realtime < round_at - 10_000.0 && release_own_changes(attempt.opened_at) < 2) wait_us(0.5);
  // about 2.5 us to the pins and 4 ns a byte through s_axis, then 80 ns a byte on the wire
  length = int'((ends - $realtime - 2_500.0) / 84.0) - 8;
  if (length < 64) length = 64;
  if (length > 1518) length = 1518;
  frame = lrs_frame::build(ReleaseHoldMac, switch_mac(RingManager) + 48'h10, length);
  attempt.hold_length = length;
  inject(RingManager, 4, frame, {2'd3, 5'b00010, 1'b1});
endtask

// S0's own topology changes that came back to it since a time
function automatic int release_own_changes(realtime since);
  int count = 0;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    if (rec.kind == RING_TOPO && rec.origin == switch_mac(RingManager) && rec.sfd > since &&
        release_delivered(rec) &&
        ((rec.sw == 1 && rec.port == 0) || (rec.sw == NumSwitches - 1 && rec.port == 1)))
      count++;
  end
  return count;
endfunction

// Round k, the first after the opening, leaves S0. Cable 3 then stops carrying frames to S3, and
// S3's port 1 falls silent 29 to 31 us after the last frame reached it. For the early change the
// cable breaks once S2 has sent round k's other frame on to S3, which relays it to S0 well within
// those 29 us, so S0 closes the ring first and S3's port fails shortly after. Otherwise the cable
// breaks as soon as round k's frame has reached S3. S3's flagged continuity frames
// reach S0 with their FCS complemented, which S0 takes as aborted frames, so S0's port 0 keeps
// hearing S3 and stays up. Cable 3 carries again once the port is silent.
task automatic release_fail(release_try attempt, bit after_return);
  case_sent round;
  realtime limit;
  release_next_frame(round);
  if (round == null) return;
  attempt.round = round.seq;
  attempt.round_flags = round.flags;
  attempt.round_at = round.at;
  limit = $realtime + 100_000.0;
  if (after_return) while ($realtime < limit && !release_relayed(round.seq)) wait_us(0.5);
  else wait_us(1.0);
  attempt.broken_at = $realtime;
  case_cut(ReleaseCable, -1.0, -1.0, 1);
  case_spoil(RingManager, 0, CaseContinuity, 8'h01, 8'h01, $realtime + 300_000.0,
             case_spoiled[RingManager][0] + 40, 1);

  // silent
  limit = $realtime + 60_000.0;
  while ($realtime < limit && case_port_status[ReleaseSwitch][2*ReleasePort+:2] != 2'(CaseDisabled)) begin
    attempt.up_seen = $realtime;
    wait_us(0.25);
  end
  restore_ring_cable(ReleaseCable);

  // Until the port hears again, the cable still loses every frame of S0 marked closed, the
  // closing change and the test frames that carry its sequence, so the port comes back on a
  // frame that does not carry it.
  limit = $realtime + 80_000.0;
  while ($realtime < limit && case_port_status[ReleaseSwitch][2*ReleasePort+:2] == 2'(CaseDisabled)) begin
    if (release_closed_on_wire(attempt.opened_at)) begin
      case_cut(ReleaseCable, -1.0, -1.0, 1);
      restore_ring_cable(ReleaseCable);
    end
    wait_us(0.25);
  end
endtask

// The next test frame that S0 sends on port 0, or null if none leaves within 150 us
task automatic release_next_frame(output case_sent frame);
  int seen = case_count(RingManager, 0, CaseTest, 0);
  realtime limit = $realtime + 150_000.0;
  while (case_count(RingManager, 0, CaseTest, 0) == seen && $realtime < limit) wait_us(0.5);
  frame = (case_count(RingManager, 0, CaseTest, 0) == seen) ? null :
      case_last(RingManager, 0, CaseTest, 0);
endtask

// S0 port 0 is sending a test frame or topology change marked closed toward S3, which the cable
// has not cut yet
function automatic bit release_closed_on_wire(realtime since);
  foreach (watch.inflight[RingManager][0][i]) begin
    lrs_wire_record rec = watch.inflight[RingManager][0][i];
    byte_q_t data = rec.frame.data;
    if (rec.cut || rec.lost || rec.sfd <= since || data.size() < 16 ||
        get_mac(data, 0) != DefaultGroup)
      continue;
    if (!((data[OffsetType] & 8'h0F) inside {8'(RING_TEST), 8'(RING_TOPO)})) continue;
    if (!data[OffsetFlags][FlagOpen]) return 1;
  end
  return 0;
endfunction

// Two ends that fall silent in turn. Round k starts P after the round in which cable 1 went down.
// Cable 3 stops carrying frames towards S0 lead_us before that, so S0's port 0 falls silent just
// after round k's frame has left it. Its flagged continuity
// frame then makes S3's port 1 silent, after round k has passed S3. The cable carries again as
// soon as that frame has started, so S0's port 0 hears S3 again and its unflagged continuity
// frame brings S3's port 1 back held, ahead of round k's other frame if the round is slow enough.
task automatic release_fail_in_turn(release_try attempt, real lead_us);
  realtime limit;
  int topo;
  case_wait_until(attempt.cut_round_at + 100_000.0 - lead_us * 1000.0);
  attempt.broken_at = $realtime;
  case_cut(ReleaseCable, -1.0, -1.0, 0);

  // Round k is taken from RegRingSeq, because a data frame on S0's port 0 can hold its frame
  // there until the port has fallen silent, and then it never leaves that port.
  release_round_start(attempt.round_at);
  ring_seq(RingManager, attempt.round, topo);
  limit = attempt.broken_at + 70_000.0;
  while ($realtime < limit && !release_flagged_left(attempt.broken_at)) wait_us(0.25);
  restore_ring_cable(ReleaseCable);
endtask

// S0 port 0 has started a continuity frame flagged as hearing nothing
function automatic bit release_flagged_left(realtime since);
  foreach (watch.inflight[RingManager][0][i]) begin
    lrs_wire_record rec = watch.inflight[RingManager][0][i];
    byte_q_t data = rec.frame.data;
    if (rec.sfd > since && data.size() >= 16 && get_mac(data, 0) == DefaultGroup &&
        (data[OffsetType] & 8'h0F) == 8'(CaseContinuity) && data[OffsetFlags][0])
      return 1;
  end
  return 0;
endfunction

// First poll since a time that saw S0's secondary go from Forwarding to Blocking, or -1
function automatic realtime release_blocked_at(realtime since);
  logic [1:0] state = 'x;
  foreach (case_changes[i]) begin
    logic [1:0] next;
    if (case_changes[i].sw != RingManager) continue;
    next = case_changes[i].ports[3:2];
    if (case_changes[i].at >= since && state == 2'(CaseForwarding) && next == 2'(CaseBlocking))
      return case_changes[i].at;
    state = next;
  end
  return -1.0;
endfunction

// Reads the try from the pins
function automatic void release_judge(release_try attempt);
  lrs_wire_record closing, reports[$], ups[$];
  realtime returns[2];
  attempt.outcome = ReleaseNone;
  for (int p = 1; p >= 0; p--) begin
    case_sent frame = case_test_frame(RingManager, p, attempt.round);
    if (frame != null) attempt.round_flags = frame.flags;
  end
  closing = (attempt.opened_at < 0.0) ? null : release_change(attempt.opened_at, 0);
  if (closing != null) begin
    attempt.closed_at = closing.sfd;
    attempt.change = closing.seq;
  end
  for (int p = 0; p < 2; p++) returns[p] = release_return(attempt.round, p);
  if (returns[0] >= 0.0 && returns[1] >= 0.0)
    attempt.back_at = (returns[0] > returns[1]) ? returns[0] : returns[1];

  // S0 closes on round k when it blocks its secondary in the cycle of round k's later return. The
  // port polls see that within a few microseconds, and back_at may lie up to 1 us after the return.
  if (attempt.back_at >= 0.0)
    attempt.blocked_at = release_blocked_at(attempt.back_at - 2_000.0);

  // failure, report and return of S3's port 1
  attempt.silent_low = silent_last_arrival(RingManager, 0, attempt.broken_at) + 29_000.0;
  if (attempt.up_seen - 2_000.0 > attempt.silent_low) attempt.silent_low = attempt.up_seen - 2_000.0;
  release_reports(RING_LINK_DOWN, attempt.broken_at, reports);
  if (reports.size() > 0) begin
    attempt.report_at = reports[0].sfd;
    attempt.report_seq = reports[0].seq;
    attempt.report_topo = reports[0].topo_seq;
    release_reports(RING_LINK_UP, attempt.report_at, ups);
    if (ups.size() > 0) attempt.returned_at = ups[0].sfd;
    attempt.first_arrival = release_report_arrival(reports[0].sfd,
                                                   reports.size() > 1 ? reports[1].sfd : reports[0].sfd + 100_000.0);
  end
  if (closing != null) begin
    attempt.taken_at = release_taken(attempt.change, attempt.broken_at);
    for (int i = 1; i < reports.size() && attempt.repeat_arrival < 0.0; i++) begin
      realtime arrival = release_report_arrival(reports[i].sfd,
                                                i + 1 < reports.size() ? reports[i+1].sfd : reports[i].sfd + 100_000.0);
      if (reports[i].seq == attempt.round && arrival > attempt.closed_at && arrival > attempt.taken_at)
        attempt.repeat_arrival = arrival;
    end
  end

  if (attempt.opened_at < 0.0) attempt.missing = "S0 sent no opening change";
  else if (closing == null) attempt.missing = "S0 did not close the ring";
  else if (attempt.back_at < 0.0 || attempt.back_at > closing.sfd)
    attempt.missing = $sformatf("round %0d did not return in both directions before the closing", attempt.round);
  else if (attempt.blocked_at < 0.0 || attempt.blocked_at > attempt.back_at + 5_000.0)
    attempt.missing = $sformatf("S0 did not block its secondary at round %0d's return", attempt.round);
  else if (reports.size() == 0) attempt.missing = "S3 sent no link-down report for port 1";
  else if (attempt.report_seq != attempt.round)
    attempt.missing = $sformatf("S3 reported test sequence %0d, not the closing round %0d", attempt.report_seq,
                                attempt.round);
  else if (attempt.returned_at < 0.0) attempt.missing = "S3 port 1 did not come back";
  else if (attempt.taken_at < 0.0 || attempt.taken_at < attempt.returned_at)
    attempt.missing = "S3 took the closing sequence before its port 1 came back";

  // The ring closes on round k in the cycle of its later return, which reaches S0's core within
  // about 1 us of back_at, and the failure falls between silent_low and S3's first report.
  else if (attempt.report_at < attempt.back_at && attempt.first_arrival > attempt.closed_at &&
           attempt.first_arrival > attempt.returned_at)
    attempt.outcome = ReleaseLate;
  else if (attempt.first_arrival > 0.0 && attempt.first_arrival < attempt.back_at &&
           attempt.repeat_arrival > 0.0)
    attempt.outcome = ReleaseRepeat;
  else if (attempt.back_at + 2_000.0 < attempt.silent_low && attempt.first_arrival > attempt.taken_at)
    attempt.outcome = ReleaseEarly;
  else
    attempt.missing = "the report and the closing came in another order";
endfunction

function automatic void release_show(release_try attempt);
  if (attempt.hold_length > 0) begin
    case_sent other = case_test_frame(RingManager, 1, attempt.round);
    $display("ring_release: try %0d, round %0d held on S0 port 1 behind a CPU frame of %0d bytes, left %0.3f us",
             attempt.number, attempt.round, attempt.hold_length, other == null ? -0.001 : other.at / 1000.0);
  end
  $display("ring_release: try %0d, %s%s: opened %0.3f, round %0d (flags 0x%02h) at %0.3f, cable 3 broken %0.3f, round back %0.3f, closing change %0d %0.3f, S3 port 1 failed after %0.3f, report %0d/%0d %0.3f, back %0.3f, closing sequence at S3 %0.3f, report at S0 %0.3f, repeat at S0 %0.3f us",
           attempt.number, attempt.name(), attempt.missing == "" ? "" : $sformatf(" (%s)", attempt.missing),
           attempt.opened_at / 1000.0, attempt.round, attempt.round_flags, attempt.round_at / 1000.0, attempt.broken_at / 1000.0,
           attempt.back_at / 1000.0, attempt.change, attempt.closed_at / 1000.0, attempt.silent_low / 1000.0,
           attempt.report_seq, attempt.report_topo, attempt.report_at / 1000.0, attempt.returned_at / 1000.0,
           attempt.taken_at / 1000.0, attempt.first_arrival / 1000.0, attempt.repeat_arrival / 1000.0);
endfunction

// S3's port 1 came back with the closing round as its noted test sequence, so the closing does
// not release it. It may forward only once a closing change or a test frame marked closed with a
// newer closing round (bytes 22 and 23), or a release with a newer failed round, has reached S3.
function automatic void release_expect_held(release_try attempt);
  realtime allowed = -1.0;
  realtime forwarded = case_seen(ReleaseSwitch, ReleasePort, CaseForwarding, attempt.returned_at);
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    bit frees;
    if (!((rec.sw == RingManager && rec.port == 0) || (rec.sw == 2 && rec.port == 1))) continue;
    if (rec.sfd <= attempt.returned_at || !release_delivered(rec) ||
        rec.origin != switch_mac(RingManager) || rec.frame.data.size() < 24)
      continue;
    frees = 0;
    if ((rec.kind == RING_TOPO || rec.kind == RING_TEST) && !rec.flags[FlagOpen])
      frees = release_seq_newer(int'(get_be(rec.frame.data, 22, 2)), attempt.round);
    if (rec.kind == RING_TOPO && rec.flags[2])
      frees |= release_seq_newer(rec.topo_seq, attempt.round);
    if (frees && (allowed < 0.0 || watch.arrival(rec, 1) < allowed)) allowed = watch.arrival(rec, 1);
  end
  if (forwarded >= 0.0 && (allowed < 0.0 || forwarded < allowed))
    tb_error($sformatf("S3 port 1 forwarded at %0.3f us, but no closing with a round newer than its noted round %0d had reached S3 by then",
                       forwarded / 1000.0, attempt.round));
endfunction

// Tries until the case wanted is reached. The ring is left to settle between tries.
task automatic release_case(int wanted, string name);
  release_try attempt;
  int tries = 0;
  bit reached = 0;

  case_loop_strict = 1;
  case_watch_start();
  rule_enable(100, 3, 3, 124, 16);
  sb.change_begin();
  release_traffic(100.0);
  wait_us(300.0);

  while (!reached && tries < ReleaseTries) begin
    attempt = new();
    attempt.number = ++tries;
    // Both ways of failing reach the late report now and then, so the tries take them in turn.
    // The report repeat opens the ring earlier, so that the frame that holds round k can be
    // queued after S0's flushes of the opening.
    case (wanted)
      ReleaseLate: begin
        release_open(attempt);
        if (tries % 2) release_fail_in_turn(attempt, 24.0);
        else release_fail(attempt, 0);
      end
      ReleaseRepeat: begin
        release_slow_round();
        release_open(attempt, 40.0);
        fork
          release_hold_round(attempt);
          release_fail(attempt, 0);
        join
      end
      default: begin
        release_open(attempt);
        release_fail(attempt, 1);
      end
    endcase
    wait_us(300.0);
    release_judge(attempt);
    release_show(attempt);
    reached = attempt.outcome == wanted;
    if (!reached) release_settle(2_000.0, "after a try");
  end
  if (!reached) begin
    tb_error($sformatf("%s: the case (%s) was not reached in %0d tries", name,
                       attempt.name(), ReleaseTries));
  end else begin
    // The report opens the ring at S3's held port. Its link-up reports bring a round that
    // closes the ring again with a newer closing round.
    wait_us(400.0);
    release_expect_held(attempt);
  end

  release_traffic_on = 0;
  release_settle(2_000.0, "at the end");
  case_settle(1_000.0, "at the end");
  sb.change_end();
  $display("ring_release: %0d tries, %0d polls found every ring port forwarding", tries, case_loops);
  release_drain();
  rule_end_probes();
endtask

// random outages

// Outages of 2 to 45 us on one cable at a time, one way or both, with both links up, and bit
// errors on single test frames between them. Only outages of 29 us or more can make an end
// silent, so half of them are drawn from 29 to 45 us and the others from 2 to 45 us. Three in four
// start up to 20 us after a test frame crossed their cable, the others at any moment. The traffic
// runs throughout.
task automatic test_ring_release_random(real run_us);
  realtime stop_at;
  int outages, long_outages, spoils;
  int unsigned opened, closed;

  case_loop_strict = 1;
  case_watch_start();
  rule_enable(100, 3, 3, 124, 16);
  sb.change_begin();
  release_traffic(100.0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  stop_at = $realtime + run_us * 1000.0;

  while ($realtime < stop_at) begin
    int k = $urandom_range(NumSwitches - 1);
    int direction = $urandom_range(2);
    real length_us = $urandom_range(1) ? 2.0 + $urandom_range(4300) / 100.0 : 29.0 + $urandom_range(1600) / 100.0;

    // a bit error on the next test frame into one ring port
    wait_us(10.0 + $urandom_range(50));
    if ($urandom_range(1)) begin
      int sw = $urandom_range(NumSwitches - 1);
      int port = $urandom_range(1);
      int earlier = case_spoiled[sw][port];
      realtime limit = $realtime + 150_000.0;
      case_spoil(sw, port, CaseTest, 8'h00, 8'h00, limit, earlier + 1);
      while (case_spoiled[sw][port] == earlier && $realtime < limit) wait_us(1.0);
      spoils += case_spoiled[sw][port] - earlier;
      wait_us(10.0 + $urandom_range(40));
    end

    // the outage, from a test frame crossing the cable or from now
    if ($urandom_range(3) != 0) begin
      lrs_wire_record crossing = null;
      realtime since = $realtime;
      realtime limit = since + 150_000.0;
      int sender = (direction == 1) ? (k + 1) % NumSwitches : k;
      int port = (direction == 1) ? 0 : 1;
      while (crossing == null && $realtime < limit) begin
        wait_us(0.5);
        crossing = watch.find_ring(sender, RING_TEST, 0, 0, since, port);
      end
      wait_us($urandom_range(20));
    end
    begin
      realtime cut_at = $realtime;
      case_cut(k, -1.0, -1.0, direction);
      wait_us(length_us);
      restore_ring_cable(k);
      $display("ring_release_random: cable %0d %s from %0.3f to %0.3f us", k,
               direction == 2 ? "both ways" : $sformatf("from S%0d", direction == 0 ? k : (k + 1) % NumSwitches),
               cut_at / 1000.0, $realtime / 1000.0);
    end
    outages++;
    if (length_us >= 29.0) long_outages++;
  end

  release_traffic_on = 0;
  release_settle(3_000.0, "after the last outage");
  case_get_cnt(RingManager, RCNT_OPENED, opened);
  case_get_cnt(RingManager, RCNT_CLOSED, closed);
  case_settle(1_000.0, "at the end");
  sb.change_end();
  $display("ring_release_random: %0d outages, %0d of 29 us or more, %0d test frames damaged, %0d openings and %0d closings, %0d polls found every ring port forwarding",
           outages, long_outages, spoils, opened, closed, case_loops);
  if (outages == 0) tb_error("no outage was made");
  release_drain();
  rule_end_probes();
endtask

// dispatch

function automatic bit release_test(string name);
  return name inside {"ring_release_late_report", "ring_release_report_repeat",
                      "ring_release_early_change", "ring_release_random"};
endfunction

task automatic run_release_test(string name);
  int budget_us;
  case (name)
    "ring_release_random": budget_us = 12_000;
    default: budget_us = ReleaseTries * 1_500 + 3_000;
  endcase
  case_begin(budget_us);
  learn_ring();
  case (name)
    "ring_release_late_report": release_case(ReleaseLate, name);
    "ring_release_report_repeat": release_case(ReleaseRepeat, name);
    "ring_release_early_change": release_case(ReleaseEarly, name);
    "ring_release_random": test_ring_release_random(8_000.0);
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
