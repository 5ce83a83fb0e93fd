// Ring manager at the ends of the threshold and interval ranges, included in tb_single

// Ports 0 and 1 lead to end stations, so no test frame ever comes back and every round loses
// both of its frames. The rounds, their urgency and the opening then follow from the rules for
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
// turns silent and the rounds alone decide the opening.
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

// The rounds on a port up to the opening, against the rules: a round after a loss is urgent when
// 140 us have passed since the last urgent start, a normal round lasts P and an urgent one
// max(P/2, 60) us, and the ring opens at the end of the first urgent round that brings the
// shared count to N. Returns the number of rounds before the opening.
function automatic int cover_check_rounds(int port, int interval_us, int threshold);
  real urgent_wait_us = (interval_us / 2 > 60) ? real'(interval_us / 2) : 60.0;
  realtime last_urgent = -1.0e18;
  realtime opening_at = -1.0;
  int misses = 0;
  int rounds = 0;
  int opened_by = -1;
  cover_ring_frame_t previous;

  foreach (cover_log[port].frames[i])
    if (cover_log[port].frames[i].kind == CoverChange) begin
      opening_at = cover_log[port].frames[i].at;
      if (cover_log[port].frames[i].flags != 8'h01 || cover_log[port].frames[i].seq != 1 ||
          cover_log[port].frames[i].topo != 1)
        tb_error($sformatf("port %0d: first topology change has flags 0x%02h and sequences %0d and %0d, expected an opening with 1 and 1",
                           port, cover_log[port].frames[i].flags, cover_log[port].frames[i].seq,
                           cover_log[port].frames[i].topo));
      break;
    end
  if (opening_at < 0.0) begin
    tb_error($sformatf("port %0d sent no topology change", port));
    return 0;
  end

  foreach (cover_log[port].frames[i]) begin
    cover_ring_frame_t frame = cover_log[port].frames[i];
    bit urgent;
    real gap_us;
    if (frame.kind != CoverTest || frame.at > opening_at) continue;
    urgent = (rounds > 0) && (frame.at - last_urgent >= CoverUrgentSpacingUs * 1000.0);
    rounds++;
    if (frame.seq != rounds)
      tb_error($sformatf("port %0d: round %0d carries sequence %0d", port, rounds, frame.seq));
    if (frame.flags != {4'b0000, 1'b1, 1'b0, urgent, 1'b0})
      tb_error($sformatf("port %0d: round %0d has flags 0x%02h, expected 0x%02h", port, frame.seq,
                         frame.flags, {4'b0000, 1'b1, 1'b0, urgent, 1'b0}));
    if (rounds > 1) begin
      real expected_us = previous.flags[1] ? ((urgent_wait_us > interval_us) ? urgent_wait_us
                                                                              : real'(interval_us))
                                           : real'(interval_us);
      gap_us = (frame.at - previous.at) / 1000.0;
      if (gap_us < expected_us - 1.5 - cover_late_us(port, previous.at) ||
          gap_us > expected_us + 1.5 + cover_late_us(port, frame.at))
        tb_error($sformatf("port %0d: round %0d started %0.2f us after round %0d, expected %0.0f us",
                           port, frame.seq, gap_us, previous.seq, expected_us));
    end
    if (opened_by >= 0)
      tb_error($sformatf("port %0d: round %0d started after round %0d should have opened the ring",
                         port, frame.seq, opened_by));
    if (urgent) last_urgent = frame.at;
    misses = (misses + 2 > 15) ? 15 : misses + 2;
    if (opened_by < 0 && misses >= threshold && urgent) begin
      real waited_us = (opening_at - frame.at) / 1000.0;
      opened_by = frame.seq;
      if (waited_us < urgent_wait_us - 1.5 - cover_late_us(port, frame.at) ||
          waited_us > urgent_wait_us + 5.0 + cover_late_us(port, opening_at))
        tb_error($sformatf("port %0d: opening change %0.2f us after urgent round %0d, expected %0.0f us",
                           port, waited_us, frame.seq, urgent_wait_us));
    end
    previous = frame;
  end
  if (opened_by < 0)
    tb_error($sformatf("port %0d: the ring opened after %0d rounds, before an urgent round brought the shared count to %0d",
                       port, rounds, threshold));
  return rounds;
endfunction

// N = 8 at P = 50 us. Round 2 is urgent, rounds 3 and 4 come too soon after it, and round 5 is
// urgent again and brings the shared count to 10, where N = 3 would have opened at round 2.
task automatic test_ring_threshold_eight();
  localparam int Interval = 50;
  localparam int Threshold = 8;
  logic [31:0] value;
  int rounds;

  start_test(64 * 2_000);
  cover_enable_manager(Interval, Threshold);
  cover_wait_frames(0, CoverChange, 1, 1_000.0, "opening changes");
  cover_wait_frames(1, CoverChange, 1, 10.0, "opening changes");
  #(2_000.0);

  for (int p = 0; p < 2; p++) begin
    rounds = cover_check_rounds(p, Interval, Threshold);
    $display("ring_threshold_eight: port %0d opened after %0d rounds", p, rounds);
  end
  env.read(RegRingStatus, value);
  if (value[1:0] != 2'd2) tb_error($sformatf("ring state %0d after the opening", value[1:0]));
  env.read(RegRingMiss, value);
  if (value[3:0] < Threshold)
    tb_error($sformatf("shared miss count %0d after the opening, expected %0d or more", value[3:0],
                       Threshold));
  env.read(RegIrqStatus, value);
  if (!value[IrqTestLoss] || !value[IrqRingState])
    tb_error($sformatf("interrupt causes 0x%02h after the opening", value[7:0]));
  cover_ring_cnt(RCNT_OPENED, 1, "after the opening");
  cover_ring_cnt(RCNT_ONE_WAY, 0, "after the opening");
  cover_ring_cnt(RCNT_TEST_RETURNED, 0, "after the opening");
  cover_end();
endtask

// P = 20,000 us. Round 2 starts P after round 1 and is urgent, so it ends P/2 later and opens
// the ring with a shared count of 4. The opening change goes out R times, S apart.
task automatic test_ring_interval_max();
  localparam int Interval = 20_000;
  int rounds;

  start_test(64 * 31_500);
  cover_enable_manager(Interval, 3);
  cover_wait_frames(0, CoverChange, 1, 31_000.0, "opening changes");
  cover_wait_frames(1, CoverChange, 1, 10.0, "opening changes");
  #((CoverRepeats * CoverSpacingUs + 10) * 1_000.0);

  for (int p = 0; p < 2; p++) begin
    cover_ring_frame_t copies[$];
    rounds = cover_check_rounds(p, Interval, 3);
    if (rounds != 2) tb_error($sformatf("port %0d: the ring opened after %0d rounds, expected 2", p, rounds));
    foreach (cover_log[p].frames[i])
      if (cover_log[p].frames[i].kind == CoverChange) copies.push_back(cover_log[p].frames[i]);
    if (copies.size() != CoverRepeats)
      tb_error($sformatf("port %0d sent the opening change %0d times, expected %0d", p,
                         copies.size(), CoverRepeats));
    for (int c = 1; c < copies.size(); c++) begin
      real gap_us = (copies[c].at - copies[c - 1].at) / 1000.0;
      if (copies[c].flags != copies[0].flags || copies[c].seq != copies[0].seq)
        tb_error($sformatf("port %0d: copy %0d of the opening change differs from the first", p, c));
      if (gap_us < CoverSpacingUs - 1.5 - cover_late_us(p, copies[c - 1].at) ||
          gap_us > CoverSpacingUs + 1.5 + cover_late_us(p, copies[c].at))
        tb_error($sformatf("port %0d: copy %0d of the opening change %0.2f us after the one before, expected %0d us",
                           p, c, gap_us, CoverSpacingUs));
    end
  end
  cover_ring_cnt(RCNT_TEST_SENT, 2, "after the opening");
  cover_ring_cnt(RCNT_TEST_LOST, 4, "after the opening");
  cover_ring_cnt(RCNT_OPENED, 1, "after the opening");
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
