// Ring manager at the ends of the threshold and interval ranges, included in tb_single

// Ports 0 and 1 lead to end stations, so no test frame ever comes back and every round loses
// both of its frames. The rounds, their urgency and the loss state then follow from the rules for
// test rounds alone.

localparam int CoverTest = 1;
localparam int CoverChange = 2;
localparam int CoverRepeats = 3;
localparam int CoverSpacingUs = 124;
localparam real CoverUrgentSpacingUs = 140.0;

typedef struct {
  realtime  at;
  int       kind;
  bit [7:0] flags;
  int       seq;
  int       topo;
} cover_ring_frame_t;

// Ring-control frames of this switch as the PHY of a ring port decoded them
class cover_ring_log extends lrs_frame_sink;
  cover_ring_frame_t frames[$];

  virtual function void put(lrs_frame frame);
    cover_ring_frame_t entry;
    if (!frame.fcs_ok() || frame.size() < 24) return;
    if (get_mac(frame.data, 0) != DefaultGroup || get_mac(frame.data, 6) != StationAddr) return;
    if (get_be(frame.data, 12, 2) != 64'(DefaultEtype)) return;
    entry.at = frame.sfd_time;
    entry.kind = frame.data[14] & 8'h0F;
    entry.flags = frame.data[15];
    entry.seq = int'(get_be(frame.data, 16, 2));
    entry.topo = int'(get_be(frame.data, 18, 2));
    frames.push_back(entry);
  endfunction

  function automatic int count(int kind);
    int found = 0;
    foreach (frames[i]) if (frames[i].kind == kind) found++;
    return found;
  endfunction
endclass

cover_ring_log cover_log[2];

// A frame that becomes ready while a continuity frame is handed to the MAC waits for it, so a
// frame whose SFD follows a continuity frame within one 64-byte frame time and its gap may have
// started up to that much late.
localparam real CoverContinuityWaitUs = 6.8;

function automatic real cover_late_us(int port, realtime at);
  foreach (cover_log[port].frames[i])
    if (cover_log[port].frames[i].kind == LinkCheckType && cover_log[port].frames[i].at < at &&
        at - cover_log[port].frames[i].at <= CoverContinuityWaitUs * 1_000.0)
      return CoverContinuityWaitUs;
  return 0.0;
endfunction

// The switch as ring manager with port 0 as its primary. A restart hold of 0 starts it at once
// after the writes. The testbench sends continuity frames into both ring ports, so that neither
// turns silent and the rounds alone decide the ring state.
task automatic cover_enable_manager(int interval_us, int threshold);
  logic [31:0] ctrl = model.ctrl;
  ctrl[CtrlRingManager] = 1'b1;
  link_feed = '{1, 1};
  fork
    link_feeder(0);
    link_feeder(1);
  join_none
  for (int p = 0; p < 2; p++) begin
    cover_log[p] = new();
    phy[p].sinks.push_back(cover_log[p]);
    sb.ring_ctrl_allowed[env.sink_name[p]] = 1;
  end
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  env.write(RegCtrl, ctrl);
  env.write(RegPortState, 32'h0000_02A6);
  env.write(RegRingInterval, interval_us);
  env.write(RegRingThreshold, threshold);
  env.write(RegRingRepeat, {16'(CoverSpacingUs), 16'(CoverRepeats)});
  env.write(RegRingWindow, 16);
  env.write(RegRingHold, 0);
  env.write(RegRingCtrl, 32'h1);
endtask

// The ring-control frames of this switch leave the MAC and port counters of ports 0 and 1 out
// of the model's comparison, and the engine is stopped before the end of the test.
task automatic cover_end();
  env.write(RegRingCtrl, 32'h0);
  link_feed = '{0, 0};
  for (int p = 0; p < 2; p++) begin
    for (int k = 0; k < lrs_pkg::NumMacCnt; k++)
      env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, k)] = 1;
    for (int k = 0; k < 3; k++) env.skip_counter[lrs_model_pkg::port_cnt_addr(p, 4 * k)] = 1;
  end
  end_test();
endtask

task automatic cover_ring_cnt(ring_cnt_e counter, int unsigned expected, string when);
  logic [31:0] value;
  env.read(RegRingCntBase + 12'(4 * int'(counter)), value);
  if (value != expected)
    tb_error($sformatf("ring counter %s is %0d %s, expected %0d", counter.name(), value, when,
                       expected));
endtask

task automatic cover_wait_frames(int port, int kind, int count, real timeout_us, string what);
  realtime limit = $realtime + timeout_us * 1000.0;
  while (cover_log[port].count(kind) < count && $realtime < limit) #(1_000.0);
  if (cover_log[port].count(kind) < count)
    tb_error($sformatf("port %0d sent %0d %s within %0.0f us, expected %0d", port,
                       cover_log[port].count(kind), what, timeout_us, count));
endtask

typedef struct {
  int      rounds;
  int      loss_round;
  realtime loss_round_at;
} cover_rounds_t;

// The rounds on a port before `till`, against the rules: a round after a loss is urgent when
// 140 us have passed since the last urgent start, a normal round lasts P and an urgent one
// max(P/2, 60) us, and the state becomes loss at the end of the first urgent round that brings
// the shared count to N. Every round carries the restart flag, because none returns. The locate
// flag goes with an urgent round while closed and with every round offered in the loss state,
// which flag bit 0 shows. Returns the rounds seen and the round whose end entered the loss state.
function automatic cover_rounds_t cover_check_rounds(int port, int interval_us, int threshold,
                                                     realtime till);
  real urgent_wait_us = (interval_us / 2 > 60) ? real'(interval_us / 2) : 60.0;
  realtime last_urgent = -1.0e18;
  int misses = 0;
  bit in_loss = 0;
  cover_rounds_t result = '{rounds: 0, loss_round: -1, loss_round_at: -1.0};
  cover_ring_frame_t previous;

  foreach (cover_log[port].frames[i]) begin
    cover_ring_frame_t frame = cover_log[port].frames[i];
    bit urgent;
    logic [7:0] expected;
    real gap_us;
    if (frame.kind != CoverTest || frame.at > till) continue;
    urgent = (result.rounds > 0) && (frame.at - last_urgent >= CoverUrgentSpacingUs * 1000.0);
    result.rounds++;
    if (frame.seq != result.rounds)
      tb_error($sformatf("port %0d: round %0d carries sequence %0d", port, result.rounds,
                         frame.seq));
    expected = '0;
    expected[FlagRestart] = 1'b1;
    expected[FlagLocate] = urgent || in_loss;
    expected[FlagUrgent] = urgent;
    expected[FlagOpen] = in_loss;
    if (frame.flags != expected)
      tb_error($sformatf("port %0d: round %0d has flags 0x%02h, expected 0x%02h", port, frame.seq,
                         frame.flags, expected));
    if (result.rounds > 1) begin
      real expected_us = previous.flags[FlagUrgent] ?
          ((urgent_wait_us > interval_us) ? urgent_wait_us : real'(interval_us)) :
          real'(interval_us);
      gap_us = (frame.at - previous.at) / 1000.0;
      if (gap_us < expected_us - 1.5 - cover_late_us(port, previous.at) ||
          gap_us > expected_us + 1.5 + cover_late_us(port, frame.at))
        tb_error($sformatf("port %0d: round %0d started %0.2f us after round %0d, expected %0.0f us",
                           port, frame.seq, gap_us, previous.seq, expected_us));
    end
    if (urgent) last_urgent = frame.at;
    misses = (misses + 2 > 15) ? 15 : misses + 2;
    if (!in_loss && misses >= threshold && urgent) begin
      in_loss = 1;
      result.loss_round = frame.seq;
      result.loss_round_at = frame.at;
    end
    previous = frame;
  end
  return result;
endfunction

// Polls the ring state every microsecond until it reads loss. Any state but closed on the way is
// an error, because test-frame loss alone never opens the ring.
task automatic cover_wait_loss(real limit_us, output realtime at);
  logic [31:0] value;
  realtime limit = $realtime + limit_us * 1000.0;
  at = -1.0;
  while ($realtime < limit) begin
    env.read(RegRingStatus, value);
    if (value[1:0] == RING_LOSS) begin
      at = $realtime;
      return;
    end
    if (value[1:0] != RING_CLOSED) begin
      tb_error($sformatf("ring state %0d while the rounds lose their frames, expected closed until the loss state",
                         value[1:0]));
      return;
    end
    #(1_000.0);
  end
  tb_error($sformatf("no loss state within %0.0f us", limit_us));
endtask

// The loss state is read within a poll period after the end of its round, whose SFD left the
// pins up to 2 us after the round started.
function automatic void cover_check_loss_time(int port, cover_rounds_t rounds, int interval_us,
                                              realtime seen_at);
  real urgent_wait_us = (interval_us / 2 > 60) ? real'(interval_us / 2) : 60.0;
  real waited_us = (seen_at - rounds.loss_round_at) / 1000.0;
  if (waited_us < urgent_wait_us - 3.0 - cover_late_us(port, rounds.loss_round_at) ||
      waited_us > urgent_wait_us + 3.0)
    tb_error($sformatf("port %0d: loss state read %0.2f us after the start of round %0d, expected %0.0f us",
                       port, waited_us, rounds.loss_round, urgent_wait_us));
endfunction

// Status, interrupt causes and counters of a manager in loss in both directions that has not
// opened
task automatic cover_check_loss(int threshold, string when);
  logic [31:0] value;
  env.read(RegRingStatus, value);
  if (value[8:0] != 9'(RING_LOSS))
    tb_error($sformatf("RegRingStatus 0x%03h %s, expected 0x003 (loss in both directions)",
                       value[8:0], when));
  env.read(RegRingMiss, value);
  if (value[3:0] < threshold)
    tb_error($sformatf("shared miss count %0d %s, expected %0d or more", value[3:0], when,
                       threshold));
  env.read(RegIrqStatus, value);
  if (!value[IrqTestLoss] || value[IrqRingState])
    tb_error($sformatf("interrupt causes 0x%02h %s, expected test loss without a state change",
                       value[7:0], when));
  env.read(RegPortStatus, value);
  if (value[3:0] != 4'b0110)
    tb_error($sformatf("ring ports in states %0d and %0d %s, expected Forwarding and Blocking",
                       value[1:0], value[3:2], when));
  cover_ring_cnt(RCNT_LOSS, 1, when);
  cover_ring_cnt(RCNT_OPENED, 0, when);
  cover_ring_cnt(RCNT_TOPO_SENT, 0, when);
  cover_ring_cnt(RCNT_TEST_RETURNED, 0, when);
  for (int p = 0; p < 2; p++)
    if (cover_log[p].count(CoverChange) != 0)
      tb_error($sformatf("port %0d sent a topology change %s", p, when));
endtask

// The first copy of the opening change on a port: flags, sequences, and its SFD within 10 us of
// the indication
// Every copy of a change flushes, and the flush sends a continuity frame with the new sequence on
// each ring port. It usually leaves ahead of the copy, but an urgent copy that is queued before
// the continuity frame is handed over goes first, and the continuity frame then follows it back
// to back. A continuity frame already being handed over, a test frame and the generator's
// latency may come in between.
function automatic void cover_check_echo(int port, cover_ring_frame_t change, string what);
  foreach (cover_log[port].frames[i])
    if (cover_log[port].frames[i].kind == LinkCheckType &&
        cover_log[port].frames[i].at > change.at - 20_000.0 &&
        cover_log[port].frames[i].at < change.at + 10_000.0 &&
        cover_log[port].frames[i].seq == change.seq)
      return;
  tb_error($sformatf("port %0d: no continuity frame with sequence %0d from 20 us before to 10 us after %s at %0.2f us",
                     port, change.seq, what, change.at / 1000.0));
endfunction

function automatic void cover_check_opening(int port, realtime indication_at, string what);
  foreach (cover_log[port].frames[i])
    if (cover_log[port].frames[i].kind == CoverChange) begin
      cover_ring_frame_t change = cover_log[port].frames[i];
      real after_us = (change.at - indication_at) / 1000.0;
      if (change.flags != 8'h01 || change.seq != 1 || change.topo != 1)
        tb_error($sformatf("port %0d: first topology change has flags 0x%02h and sequences %0d and %0d, expected an opening with 1 and 1",
                           port, change.flags, change.seq, change.topo));
      if (after_us < 0.0 || after_us > 10.0 + cover_late_us(port, change.at))
        tb_error($sformatf("port %0d: opening change %0.2f us after %s", port, after_us, what));
      cover_check_echo(port, change, "the opening change");
      return;
    end
  tb_error($sformatf("port %0d sent no opening change after %s", port, what));
endfunction

// N = 8 at P = 50 us. Round 2 is urgent, rounds 3 and 4 come too soon after it, and round 5 is
// urgent again and brings the shared count to 10, where N = 3 would have acted at round 2. The
// manager enters the loss state at the end of round 5 and stays there while the rounds go on.
// Then port 0's link goes down, and that indication opens the ring at once on port 1.
task automatic test_ring_threshold_eight();
  localparam int Interval = 50;
  localparam int Threshold = 8;
  logic [31:0] value;
  realtime loss_at, down_at;
  cover_rounds_t rounds[2];

  start_test(64 * 2_000);
  cover_enable_manager(Interval, Threshold);
  cover_wait_loss(1_000.0, loss_at);
  #(400_000.0);
  cover_check_loss(Threshold, "in the loss state");

  for (int p = 0; p < 2; p++) begin
    rounds[p] = cover_check_rounds(p, Interval, Threshold, $realtime);
    $display("ring_threshold_eight: port %0d entered the loss state at round %0d and sent %0d rounds in all",
             p, rounds[p].loss_round, rounds[p].rounds);
    if (rounds[p].loss_round != 5)
      tb_error($sformatf("port %0d: round %0d brought the loss state, expected round 5", p,
                         rounds[p].loss_round));
    else if (loss_at >= 0.0) cover_check_loss_time(p, rounds[p], Interval, loss_at);
    if (rounds[p].rounds < 10)
      tb_error($sformatf("port %0d: %0d rounds within 400 us of the loss state", p,
                         rounds[p].rounds));
  end

  // own port down
  model.link_up[0] = 0;
  phy[0].set_link(0);
  down_at = $realtime;
  cover_wait_frames(1, CoverChange, 1, 20.0, "opening changes");
  // a continuity frame behind the urgent change is logged when it ends
  #(20_000.0);
  cover_check_opening(1, down_at, "port 0 went down");
  env.read(RegRingStatus, value);
  if (value[8:0] != 9'(RING_OPEN))
    tb_error($sformatf("RegRingStatus 0x%03h after port 0 went down, expected 0x002", value[8:0]));
  env.read(RegPortStatus, value);
  if (value[3:2] != 2'd2)
    tb_error($sformatf("secondary port 1 in state %0d after the opening, expected Forwarding",
                       value[3:2]));
  env.read(RegIrqStatus, value);
  if (!value[IrqRingState])
    tb_error($sformatf("interrupt causes 0x%02h after the opening", value[7:0]));
  cover_ring_cnt(RCNT_OPENED, 1, "after the opening");
  cover_ring_cnt(RCNT_LOSS, 1, "after the opening");
  phy[0].set_link(1);
  model.link_up[0] = 1;
  cover_end();
endtask

// Link-down report from a client, into port 1
function automatic lrs_frame cover_report(logic [7:0] flags, logic [15:0] test_seq,
                                          logic [15:0] topo_seq);
  bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, 48'h02_00_00_00_52_01,
                                                 DefaultEtype, RING_LINK_DOWN, test_seq);
  data[OffsetFlags] = flags;
  data[OffsetTopoSeq] = topo_seq[15:8];
  data[OffsetTopoSeq+1] = topo_seq[7:0];
  data[OffsetPort] = 8'd1;
  lrs_model_pkg::add_fcs(data);
  return lrs_frame::from_bytes(data);
endfunction

// P = 20,000 us. Round 2 starts P after round 1 and is urgent, so it ends P/2 later in the loss
// state with a shared count of 4. No round has returned since the enable, so a link-down report
// counts only without flag bit 3 and with a test sequence from round 2, the first locate round,
// to round 2, the current one. The reports before the last one are stale, the last one opens,
// and the opening change goes out R times, S apart.
task automatic test_ring_interval_max();
  localparam int Interval = 20_000;
  localparam logic [7:0] ReportFlags[4] = '{8'h08, 8'h00, 8'h00, 8'h00};
  localparam logic [15:0] ReportSeqs[4] = '{16'd0, 16'd1, 16'd3, 16'd2};
  logic [31:0] value;
  realtime loss_at, report_end;
  cover_rounds_t rounds;

  start_test(64 * 31_500);
  cover_enable_manager(Interval, 3);
  #(29_900_000.0);
  env.read(RegRingStatus, value);
  if (value[1:0] != RING_CLOSED)
    tb_error($sformatf("ring state %0d 100 us before round 2 ends, expected closed", value[1:0]));
  cover_wait_loss(300.0, loss_at);
  cover_check_loss(3, "at the loss state");
  for (int p = 0; p < 2; p++) begin
    rounds = cover_check_rounds(p, Interval, 3, $realtime);
    if (rounds.rounds != 2 || rounds.loss_round != 2)
      tb_error($sformatf("port %0d: %0d rounds with the loss state at round %0d, expected 2 and 2",
                         p, rounds.rounds, rounds.loss_round));
    else if (loss_at >= 0.0) cover_check_loss_time(p, rounds, Interval, loss_at);
  end

  // stale reports, then one that counts
  foreach (ReportSeqs[i]) begin
    link_play(1, cover_report(ReportFlags[i], ReportSeqs[i], 16'd0));
    report_end = $realtime;
    #(3_000.0);
    cover_ring_cnt(RCNT_DOWN_RECEIVED, i + 1, $sformatf("after report %0d", i + 1));
    if (i < 3) begin
      cover_ring_cnt(RCNT_STALE_REPORT, i + 1, $sformatf("after report %0d", i + 1));
      cover_check_loss(3, $sformatf("after stale report %0d (flags 0x%02h, test sequence %0d)",
                                    i + 1, ReportFlags[i], ReportSeqs[i]));
    end
  end
  cover_ring_cnt(RCNT_STALE_REPORT, 3, "after the report of round 2");
  env.read(RegRingStatus, value);
  if (value[8:0] != 9'(RING_OPEN))
    tb_error($sformatf("RegRingStatus 0x%03h after the report of round 2, expected 0x002",
                       value[8:0]));
  #((CoverRepeats * CoverSpacingUs + 10) * 1_000.0);

  for (int p = 0; p < 2; p++) begin
    cover_ring_frame_t copies[$];
    cover_check_opening(p, report_end, "the report of round 2 ended");
    foreach (cover_log[p].frames[i])
      if (cover_log[p].frames[i].kind == CoverChange) copies.push_back(cover_log[p].frames[i]);
    if (copies.size() != CoverRepeats)
      tb_error($sformatf("port %0d sent the opening change %0d times, expected %0d", p,
                         copies.size(), CoverRepeats));
    for (int c = 1; c < copies.size(); c++) begin
      real gap_us = (copies[c].at - copies[c - 1].at) / 1000.0;
      if (copies[c].flags != copies[0].flags || copies[c].seq != copies[0].seq)
        tb_error($sformatf("port %0d: copy %0d of the opening change differs from the first", p, c));
      cover_check_echo(p, copies[c], $sformatf("copy %0d of the opening change", c));
      if (gap_us < CoverSpacingUs - 1.5 - cover_late_us(p, copies[c - 1].at) ||
          gap_us > CoverSpacingUs + 1.5 + cover_late_us(p, copies[c].at))
        tb_error($sformatf("port %0d: copy %0d of the opening change %0.2f us after the one before, expected %0d us",
                           p, c, gap_us, CoverSpacingUs));
    end
  end
  cover_ring_cnt(RCNT_TEST_SENT, 2, "after the opening");
  cover_ring_cnt(RCNT_TEST_LOST, 4, "after the opening");
  cover_ring_cnt(RCNT_OPENED, 1, "after the opening");
  cover_ring_cnt(RCNT_LOSS, 1, "after the opening");
  cover_ring_cnt(RCNT_TOPO_SENT, CoverRepeats, "after the opening");
  cover_end();
endtask

// dispatch

function automatic bit cover_test(string name);
  return name inside {"ring_threshold_eight", "ring_interval_max"};
endfunction

task automatic run_cover_test(string name);
  case (name)
    "ring_threshold_eight": test_ring_threshold_eight();
    "ring_interval_max": test_ring_interval_max();
    default: ;
  endcase
endtask
