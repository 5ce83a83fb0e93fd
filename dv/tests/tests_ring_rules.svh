// Ring engine rules checked at the pins and registers of the four-switch ring

localparam mac_t RuleStranger = 48'h02_00_00_00_01_09;

bit rule_streaming;
bit rule_feeding;
bit rule_feed_paused;

// set-up

// Engines on, and the first round back in both directions
task automatic rule_enable(int interval_us, int threshold, int repeats, int spacing_us,
                           int window_us);
  realtime at;
  enable_ring_engine(interval_us, threshold, repeats, spacing_us, window_us);
  wait_ring_state(0, CaseClosed, 20_000.0);
  case_wait_cnt(0, RCNT_TEST_RETURNED, 2, 200.0, "after the enable", at);
endtask

// 64-byte broadcasts from one station every gap_us while rule_streaming is set
task automatic rule_stream(int sw, int port, real gap_us);
  fork
    while (rule_streaming) begin
      inject(sw, port, lrs_frame::build(BroadcastMac, station_mac(sw, port), 64));
      wait_us(gap_us);
    end
  join_none
endtask

// The same broadcasts while rule_feeding is set, for a second stream beside rule_stream, and
// none while rule_feed_paused is set
task automatic rule_feed(int sw, int port, real gap_us);
  fork
    while (rule_feeding) begin
      if (!rule_feed_paused) inject(sw, port, lrs_frame::build(BroadcastMac, station_mac(sw, port), 64));
      wait_us(gap_us);
    end
  join_none
endtask

// After a disabled manager is enabled again: every client port that faced it silent or was held
// comes back and is released, the ring closes and the changes are over
task automatic rule_manager_back(real timeout_us, string when);
  logic [31:0] value;
  realtime at;
  for (int c = 1; c < NumSwitches; c++) begin
    realtime limit = $realtime + timeout_us * 1000.0;
    do begin
      case_read(c, RegRingStatus, value);
      if (value[8:4] == 0) break;
      wait_us(5.0);
    end while ($realtime < limit);
    if (value[8:4] != 0)
      tb_error($sformatf("S%0d still holds a port or finds one silent %s (RegRingStatus 0x%03h)",
                         c, when, value[8:0]));
  end
  case_wait_state(0, CaseClosed, timeout_us, when, at);
  case_settle(1_000.0, when);
  for (int s = 0; s < NumSwitches; s++) case_expect_status(s, 8'h01, 8'h3F, when);
endtask

// FDB entry of an address: the port it is on, or -1 when it is not found
task automatic rule_fdb_port(int sw, mac_t mac, output int port);
  logic [31:0] result, entry;
  env[sw].fdb_command(lrs_pkg::FDB_CMD_READ, mac, 0, 0, result, entry);
  port = (result[1:0] == 2'(lrs_pkg::FDB_RES_OK)) ? int'(entry[2:0]) : -1;
endtask

task automatic rule_expect_fdb(int sw, mac_t mac, int expected, string when);
  int port;
  rule_fdb_port(sw, mac, port);
  if (port != expected)
    tb_error($sformatf("S%0d holds %012h on port %0d %s, expected %0d (-1 is not found)", sw, mac,
                       port, when, expected));
endtask

task automatic rule_expect_irq(int sw, int cause, bit expected, string when);
  logic [7:0] causes;
  case_irq(sw, causes);
  if (causes[cause] !== expected)
    tb_error($sformatf("S%0d interrupt cause %0d is %0b %s, expected %0b (RegIrqStatus 0x%02h)",
                       sw, cause, causes[cause], when, expected, causes));
endtask

// frame logs

// SFD of a frame at the far switch, as the ring checks take it
function automatic realtime rule_arrival(int sw, int port, realtime sfd);
  int k = (port == 1) ? sw : (sw + NumSwitches - 1) % NumSwitches;
  return sfd + cable[k].delay + 33.0 * 20.0;
endfunction

function automatic bit rule_known_origin(mac_t origin);
  for (int s = 0; s < NumSwitches; s++) if (origin == switch_mac(s)) return 1;
  return 0;
endfunction

// Ring-control frames of one kind from an origin sent on a port since a time, in order
function automatic void rule_frames(int sw, int port, int kind, mac_t origin, realtime since,
                                    realtime ended_by, ref case_sent found[$]);
  found.delete();
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (entry.ring && entry.good && entry.kind == kind && entry.origin == origin &&
        entry.at >= since && entry.at < ended_by)
      found.push_back(entry);
  end
endfunction

function automatic bit rule_same_bytes(case_sent first, case_sent second, int count);
  if (first.data.size() < count || second.data.size() < count) return 0;
  for (int b = 0; b < count; b++) if (first.data[b] != second.data[b]) return 0;
  return 1;
endfunction

// Every ring-control frame of the switches follows the layout: 60 bytes, zero outside the fields,
// a timestamp in test frames only, the change sequence again in bytes 18 and 19 of a topology
// change that is not a release, no port byte but in reports, and only the flags of its type. The
// closing round in bytes 22 and 23 of test frames and changes is judged by the ring checks.
function automatic int rule_check_layout(realtime since);
  int checked = 0;
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++)
      foreach (case_log[s][p].frames[i]) begin
        case_sent entry = case_log[s][p].frames[i];
        string where;
        if (!entry.ring || !entry.good || entry.at < since || !rule_known_origin(entry.origin))
          continue;
        checked++;
        where = $sformatf("S%0d port %0d type %0d seq %0d at %0.2f us", s, p, entry.kind,
                          entry.seq, entry.at / 1000.0);
        if (entry.data.size() != 64) begin
          tb_error($sformatf("%s: %0d bytes with the FCS, expected 64", where, entry.data.size()));
          continue;
        end
        for (int b = 21; b < 60; b++) begin
          if (b >= 24 && b < 28 && entry.kind == CaseTest) continue;
          if (b >= 22 && b < 24 && entry.kind inside {CaseTest, CaseChange}) continue;
          if (entry.data[b] != 8'h00) begin
            tb_error($sformatf("%s: byte %0d is 0x%02h, expected zero", where, b, entry.data[b]));
            break;
          end
        end
        case (entry.kind)
          CaseTest: begin
            if ((entry.flags & 8'hF0) != 0 || entry.data[20] != 0)
              tb_error($sformatf("%s: flags 0x%02h, port byte %0d", where, entry.flags,
                                 entry.data[20]));
          end
          CaseChange: begin
            if ((entry.flags & 8'hFA) != 0 || entry.data[20] != 0)
              tb_error($sformatf("%s: flags 0x%02h, port byte %0d", where, entry.flags,
                                 entry.data[20]));
            if (!entry.flags[2] && entry.topo != entry.seq)
              tb_error($sformatf("%s: bytes 18 and 19 hold %0d, expected the change's own sequence",
                                 where, entry.topo));
          end
          CaseDown, CaseUp: begin
            if ((entry.flags & (entry.kind == CaseDown ? 8'hF7 : 8'hFF)) != 0 || entry.data[20] > 1)
              tb_error($sformatf("%s: flags 0x%02h, port byte %0d", where, entry.flags,
                                 entry.data[20]));
          end
          default: tb_error($sformatf("%s: unknown type", where));
        endcase
      end
  if (checked == 0) tb_error("no ring-control frame of the switches was logged to lay out");
  return checked;
endfunction

// A client relays each ring-control frame byte for byte, timestamp included, and the manager
// relays none. The source of a relayed frame is the last frame with the same first 24 bytes that
// the neighbour sent towards the relaying switch before it.
function automatic int rule_check_relays(realtime since);
  int checked = 0;
  for (int p = 0; p < 2; p++)
    foreach (case_log[0][p].frames[i])
      if (case_log[0][p].frames[i].ring && case_log[0][p].frames[i].at >= since &&
          case_log[0][p].frames[i].origin != switch_mac(0))
        tb_error($sformatf("the manager sent a frame of origin %012h on port %0d at %0.2f us",
                           case_log[0][p].frames[i].origin, p, case_log[0][p].frames[i].at / 1000.0));
  for (int s = 1; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) begin
      case_port_log upstream = (p == 1) ? case_log[(s + NumSwitches - 1) % NumSwitches][1] :
                                          case_log[(s + 1) % NumSwitches][0];
      foreach (case_log[s][p].frames[i]) begin
        case_sent entry = case_log[s][p].frames[i];
        case_sent source = null;
        if (!entry.ring || !entry.good || entry.at < since || entry.origin == switch_mac(s) ||
            !rule_known_origin(entry.origin))
          continue;
        foreach (upstream.frames[j]) begin
          if (upstream.frames[j].at >= entry.at) break;
          if (upstream.frames[j].ring && rule_same_bytes(upstream.frames[j], entry, 24))
            source = upstream.frames[j];
        end
        checked++;
        if (source == null)
          tb_error($sformatf("S%0d port %0d relayed type %0d seq %0d at %0.2f us, which its neighbour never sent",
                             s, p, entry.kind, entry.seq, entry.at / 1000.0));
        else if (!rule_same_bytes(source, entry, 64))
          tb_error($sformatf("S%0d port %0d relayed type %0d seq %0d at %0.2f us with bytes that differ from the frame it received",
                             s, p, entry.kind, entry.seq, entry.at / 1000.0));
      end
    end
  if (checked == 0) tb_error("no relayed ring-control frame was logged to compare");
  return checked;
endfunction

// Copies of one repeated frame: count and spacing at the pins
// A copy can wait for a continuity frame being sent, at most one 64-byte frame time with its
// gap (6.72 us), so the copy before it may leave that much late.
task automatic rule_check_repeats(case_sent copies[$], int count, int spacing_us, string what);
  if (count >= 0 && copies.size() != count)
    tb_error($sformatf("%s: %0d copies, expected %0d", what, copies.size(), count));
  for (int i = 1; i < copies.size(); i++) begin
    real gap = (copies[i].at - copies[i-1].at) / 1000.0;
    if (gap < spacing_us - 2.0 - 6.72 || gap > spacing_us + 8.0)
      tb_error($sformatf("%s: copy %0d left %0.2f us after the one before, expected %0d us", what,
                         i, gap, spacing_us));
  end
endtask

// A received topology change flushes the ring ports of the switch. A client opens the drop window
// of the other ring port, keeps it open while its relay of the change waits behind a full-size
// frame, and closes it W us after the relay, and a manager opens none. The change of another
// station is played into S2's port 0 with P = 1 ms, so no test frame passes S2's port 1 while the
// window closes. S1 and S3 send 64-byte broadcasts, and each one that S3 sends to S2 is judged by
// its SFD and end at S2 against the window, with a margin at both edges for the microsecond timer
// and the MAC's transmit FIFO.
task automatic test_ring_change_window();
  localparam int Window = 200;
  localparam realtime Margin = 8_000.0;
  localparam realtime FrameTime = 64 * 80.0;
  lrs_frame spoof;
  case_sent relays[$], returned[$];
  realtime started, spoof_end, relay_end, at;
  int unsigned drops, counts[NumSwitches][NumRingCnt];
  int dropped, kept, unsure, judged;

  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  rule_enable(1000, 3, 3, 124, Window);
  case_watch_start();
  rule_expect_fdb(0, station_mac(2, 3), 0, "before the change");
  rule_expect_fdb(1, station_mac(3, 3), 1, "before the change");
  rule_expect_fdb(2, station_mac(0, 2), 1, "before the change");
  rule_expect_fdb(3, station_mac(1, 3), 0, "before the change");

  sb.change_begin();
  started = $realtime;
  rule_streaming = 1;
  rule_stream(3, 2, 20.0);
  rule_stream(1, 2, 20.0);
  wait_us(20.0);

  // S2's port 1 starts this frame about 125 us later, and the change arrives while it is sent
  inject(2, 3, lrs_frame::build(BroadcastMac, station_mac(2, 3), 1518));
  wait_us(160.0);
  spoof = case_spoof(2, 0, CaseChange, 8'h00, 0, 0, RuleStranger);
  while (spoof.sfd_time == 0.0 && $realtime < started + 200_000.0) wait_us(1.0);
  spoof_end = spoof.sfd_time + FrameTime;
  wait_us(Window + 350.0);
  rule_streaming = 0;
  wait_ring_quiet(20_000.0);
  sb.change_end();
  if (spoof.sfd_time == 0.0) begin
    tb_error("the change of another station was never played into S2");
    return;
  end

  rule_frames(2, 1, CaseChange, RuleStranger, started, $realtime, relays);
  if (relays.size() != 1) begin
    tb_error($sformatf("S2 relayed the change %0d times on port 1, expected once", relays.size()));
    return;
  end
  relay_end = relays[0].at + FrameTime;
  if (relays[0].at < spoof_end + 30_000.0)
    tb_error($sformatf("S2 relayed the change %0.2f us after it arrived, so it did not wait behind the full-size frame",
                       (relays[0].at - spoof_end) / 1000.0));
  rule_frames(2, 0, CaseChange, RuleStranger, started, $realtime, returned);
  if (returned.size() != 0) tb_error("S2 sent the change back on the port it came from");

  // S3's frames into S2's port 1 against the window
  foreach (case_log[3][0].frames[i]) begin
    case_sent entry = case_log[3][0].frames[i];
    realtime sfd = rule_arrival(3, 0, entry.at);
    int seen;
    if (entry.ring || !entry.good || entry.uid < 0 || entry.at < started) continue;
    seen = station[2][0].count(32'(entry.uid));
    if (sfd + FrameTime < spoof_end || sfd > relay_end + Window * 1000.0 + Margin) begin
      kept++;
      if (seen != 1)
        tb_error($sformatf("S2 delivered broadcast %0d %0d times, whose SFD at S2 was %0.2f us after the relay of the change (window %0d us)",
                           entry.uid, seen, (sfd - relays[0].at) / 1000.0, Window));
    end else if (sfd + FrameTime > spoof_end + 3_000.0 && sfd < relay_end + Window * 1000.0 - Margin) begin
      dropped++;
      if (seen != 0)
        tb_error($sformatf("S2 delivered broadcast %0d, whose SFD at S2 was %0.2f us after the relay of the change, inside the window of %0d us",
                           entry.uid, (sfd - relays[0].at) / 1000.0, Window));
    end else unsure++;
    judged += seen == 0;
  end
  case_get_cnt(2, RCNT_WINDOW_DROP, drops);
  if (drops != judged)
    tb_error($sformatf("S2 counts %0d window drops, and %0d of S3's broadcasts did not reach it",
                       drops, judged));
  if (dropped < 5 || kept < 5)
    tb_error($sformatf("only %0d of S3's broadcasts fell inside the window and %0d outside", dropped,
                       kept));
  $display("ring_change_window: the relay waited %0.2f us, S2 dropped %0d of S3's broadcasts, %0d inside the window, %0d outside, %0d at its edges",
           (relays[0].at - spoof_end) / 1000.0, drops, dropped, kept, unsure);

  // S1's frames into S2's port 0, and S3's frames into S0's port 0, pass
  foreach (case_log[1][1].frames[i]) begin
    case_sent entry = case_log[1][1].frames[i];
    if (entry.ring || !entry.good || entry.uid < 0 || entry.at < started) continue;
    if (station[2][0].count(32'(entry.uid)) != 1)
      tb_error($sformatf("S2 delivered broadcast %0d from its port 0 %0d times", entry.uid,
                         station[2][0].count(32'(entry.uid))));
  end
  foreach (case_log[3][1].frames[i]) begin
    case_sent entry = case_log[3][1].frames[i];
    if (entry.ring || !entry.good || entry.uid < 0 || entry.at < started) continue;
    if (station[0][0].count(32'(entry.uid)) != 1)
      tb_error($sformatf("S0 delivered broadcast %0d, sent by S3 %0.2f us after the change reached S3, %0d times",
                         entry.uid, (entry.at - relay_end) / 1000.0,
                         station[0][0].count(32'(entry.uid))));
  end

  for (int s = 0; s < NumSwitches; s++) case_counts(s, counts[s]);
  for (int s = 0; s < NumSwitches; s++) begin
    if (counts[s][RCNT_TOPO_RECEIVED] != (s == 1 ? 0 : 1))
      tb_error($sformatf("S%0d counts %0d topology changes received, expected %0d", s,
                         counts[s][RCNT_TOPO_RECEIVED], s == 1 ? 0 : 1));
    if (counts[s][RCNT_TOPO_SENT] != 0 || counts[s][RCNT_OPENED] != 0)
      tb_error($sformatf("S%0d counts %0d changes sent and %0d openings after the change of another station",
                         s, counts[s][RCNT_TOPO_SENT], counts[s][RCNT_OPENED]));
    if (s != 2 && counts[s][RCNT_WINDOW_DROP] != 0)
      tb_error($sformatf("S%0d counts %0d window drops, expected none", s,
                         counts[s][RCNT_WINDOW_DROP]));
  end

  // the flush: S1 never got the change
  rule_expect_fdb(0, station_mac(2, 3), -1, "after the change");
  rule_expect_fdb(1, station_mac(3, 3), 1, "with no change received");
  rule_expect_fdb(2, station_mac(0, 2), -1, "after the change");
  rule_expect_fdb(3, station_mac(1, 3), -1, "after the change");
  case_expect_status(0, 8'h01, 8'h3F, "after the change of another station");
  for (int s = 1; s < NumSwitches; s++)
    case_expect_status(s, 8'h01, 8'h3F, "after the change of another station");
  $display("ring_change_window: %0d ring-control frames laid out, %0d relays compared",
           rule_check_layout(0.0), rule_check_relays(0.0));

  rule_end_probes();
endtask

// Cable 1 fails with R = 4 and S = 131 us. Every opening change and test frame is spoiled on its
// way into S1, so S1's link-down reports go out R times every S, while S2's stop after the first,
// because the opening change reaches it. The spoil complements the FCS, so S1 drops each frame as
// a sender's abort. Two frames in a row with an FCS error would make S1's port 0 silent whenever
// a test frame and a change left S0 back to back. The opening and the closing change go out on both
// manager ports, and the link-up reports of the returning ports on both ring ports of their
// switch. The reports carry the sequences seen at the failure or noted at the return.
task automatic test_ring_report_repeats();
  localparam int Repeats = 4;
  localparam int Spacing = 131;
  case_sent round;
  case_sent found[$], other[$];
  realtime cut_at, open_at, repair_at, closed_at, at;
  int test_seq[NumSwitches], topo_seq[NumSwitches];
  int unsigned counts[NumRingCnt];
  logic [31:0] status;
  int seen_test, seen_topo;

  rule_enable(100, 3, Repeats, Spacing, 16);
  wait_us(200.0);
  for (int s = 0; s < NumSwitches; s++) begin
    case_clear_cnt(s);
    case_irq_clear(s);
  end
  case_watch_start();

  // mid-round, when both test frames have passed every client
  // The round's frames have passed every client, so each has seen the sequences it carries.
  case_next_round(1, round);
  case_wait_until(round.at + 40_000.0);
  seen_test = round.seq;
  seen_topo = round.topo;
  for (int s = 0; s < 3; s++) begin
    ring_seq(s, test_seq[s], topo_seq[s]);
    if (test_seq[s] != seen_test || topo_seq[s] != seen_topo)
      tb_error($sformatf("S%0d RegRingSeq holds %0d and %0d while round %0d with change %0d is under way",
                         s, test_seq[s], topo_seq[s], seen_test, seen_topo));
  end
  sb.change_begin();
  cut_at = $realtime;
  repair_at = cut_at + 1000.0 * (Repeats * Spacing + 80);
  case_spoil(1, 0, CaseTest, 0, 0, repair_at + 2_000.0, 1000, 1);
  case_spoil(1, 0, CaseChange, 8'h01, 8'h01, repair_at + 2_000.0, 1000, 1);
  cut_ring_cable(1, 0.0);
  case_wait_state(0, CaseOpen, 100.0, "after cable 1 failed", open_at);
  rule_expect_irq(0, IrqRingState, 1, "after the opening");
  case_irq_clear(0);
  case_wait_until(repair_at);
  rule_expect_irq(1, IrqRingState, 0, "with nothing held or released");
  rule_expect_irq(2, IrqRingState, 0, "after the opening change, with nothing held or released");

  // link-down reports
  rule_frames(1, 0, CaseDown, switch_mac(1), cut_at, repair_at, found);
  rule_check_repeats(found, Repeats, Spacing, "S1's link-down reports");
  foreach (found[i])
    if (found[i].seq != seen_test || found[i].topo != seen_topo || found[i].data[20] != 1)
      tb_error($sformatf("S1's link-down report %0d: sequences %0d and %0d, port %0d, expected %0d, %0d and port 1",
                         i, found[i].seq, found[i].topo, found[i].data[20], seen_test, seen_topo));
  case_cnt_is(1, RCNT_DOWN_SENT, Repeats, "after its reports");
  rule_frames(2, 1, CaseDown, switch_mac(2), cut_at, repair_at, found);
  rule_check_repeats(found, 1, Spacing, "S2's link-down reports, stopped by the opening change");
  foreach (found[i])
    if (found[i].seq != seen_test || found[i].topo != seen_topo || found[i].data[20] != 0)
      tb_error($sformatf("S2's link-down report: sequences %0d and %0d, port %0d, expected %0d, %0d and port 0",
                         found[i].seq, found[i].topo, found[i].data[20], seen_test, seen_topo));
  case_cnt_is(2, RCNT_DOWN_SENT, 1, "after the opening change reached it");
  case_cnt_is(0, RCNT_DOWN_RECEIVED, Repeats + 1, "after the reports");
  case_cnt_is(0, RCNT_STALE_REPORT, 0, "after the reports");
  case_cnt_is(0, RCNT_OPENED, 1, "after the reports");

  // the opening change, once per copy in the counter, on both manager ports
  for (int p = 0; p < 2; p++) begin
    rule_frames(0, p, CaseChange, switch_mac(0), cut_at, repair_at, found);
    rule_check_repeats(found, Repeats, Spacing, $sformatf("S0's opening change on port %0d", p));
    foreach (found[i])
      if (found[i].flags != 8'h01 || found[i].seq != ((seen_topo + 1) & 16'hFFFF))
        tb_error($sformatf("S0's opening change %0d on port %0d: flags 0x%02h sequence %0d, expected 0x01 and %0d",
                           i, p, found[i].flags, found[i].seq, seen_topo + 1));
  end
  case_cnt_is(0, RCNT_TOPO_SENT, Repeats, "after the opening");
  rule_frames(0, 0, CaseTest, switch_mac(0), open_at + 2_000.0, repair_at, found);
  if (found.size() < 3) tb_error($sformatf("S0 sent %0d rounds while open", found.size()));
  foreach (found[i])
    if (!found[i].flags[0] || found[i].topo != ((seen_topo + 1) & 16'hFFFF))
      tb_error($sformatf("test frame %0d of the open ring: flags 0x%02h, change sequence %0d, expected bit 0 and %0d",
                         found[i].seq, found[i].flags, found[i].topo, seen_topo + 1));

  // the repair: both returning ports are held and report on both ring ports
  restore_ring_cable(1);
  wait_us(20.0);
  case_expect_status(1, 8'h20, 8'h30, "just after the repair");
  case_expect_status(2, 8'h10, 8'h30, "just after the repair");
  rule_expect_irq(1, IrqRingState, 1, "after holding its port");
  case_wait_state(0, CaseClosed, 600.0, "after the repair", closed_at);
  rule_expect_irq(0, IrqRingState, 1, "after the closing");
  for (int c = 1; c < 3; c++) begin
    realtime limit = $realtime + 200_000.0;
    do begin
      case_status(c, status);
      if (status[5:4] == 0) break;
      wait_us(2.0);
    end while ($realtime < limit);
    if (status[5:4] != 0) tb_error($sformatf("S%0d still holds a port after the closing", c));
  end
  case_settle(1_500.0, "after the closing");
  sb.change_end();

  for (int c = 1; c < 3; c++) begin
    int unsigned sent;
    rule_frames(c, 0, CaseUp, switch_mac(c), repair_at, $realtime, found);
    rule_frames(c, 1, CaseUp, switch_mac(c), repair_at, $realtime, other);
    case_get_cnt(c, RCNT_UP_SENT, sent);
    if (found.size() == 0 || found.size() != other.size() || sent != found.size())
      tb_error($sformatf("S%0d sent %0d link-up reports on port 0 and %0d on port 1, and counts %0d",
                         c, found.size(), other.size(), sent));
    rule_check_repeats(found, -1, Spacing, $sformatf("S%0d's link-up reports", c));
    foreach (found[i])
      if (found[i].data[20] != (c == 1 ? 1 : 0) ||
          (c == 1 && (found[i].seq != seen_test || found[i].topo != seen_topo)) ||
          (c == 2 && found[i].topo != ((seen_topo + 1) & 16'hFFFF)))
        tb_error($sformatf("S%0d's link-up report %0d: sequences %0d and %0d, port %0d", c, i,
                           found[i].seq, found[i].topo, found[i].data[20]));
  end

  // the closing change, marked closed with the next sequence, once per copy in the counter
  rule_frames(0, 0, CaseChange, switch_mac(0), repair_at, $realtime, found);
  rule_frames(0, 1, CaseChange, switch_mac(0), repair_at, $realtime, other);
  if (found.size() == 0 || found.size() != other.size()) begin
    tb_error($sformatf("S0 sent %0d changes on port 0 and %0d on port 1 after the repair",
                       found.size(), other.size()));
  end else begin
    case_sent copies[$];
    if (found[0].flags != 8'h00 || found[0].seq != ((seen_topo + 2) & 16'hFFFF))
      tb_error($sformatf("S0's closing change: flags 0x%02h sequence %0d, expected 0x00 and %0d",
                         found[0].flags, found[0].seq, seen_topo + 2));
    foreach (found[i]) if (found[i].seq == found[0].seq) copies.push_back(found[i]);
    rule_check_repeats(copies, -1, Spacing, "S0's closing change");
    if (copies.size() != Repeats && copies.size() == found.size())
      tb_error($sformatf("S0 sent its closing change %0d times, expected %0d", copies.size(),
                         Repeats));
  end
  case_counts(0, counts);
  if (counts[RCNT_TOPO_SENT] != Repeats + found.size() || counts[RCNT_CLOSED] != 1)
    tb_error($sformatf("S0 counts %0d changes sent and %0d closings, %0d copies left each port",
                       counts[RCNT_TOPO_SENT], counts[RCNT_CLOSED], Repeats + found.size()));
  rule_frames(0, 0, CaseTest, switch_mac(0), closed_at + 5_000.0, $realtime, found);
  foreach (found[i])
    if (found[i].flags[0])
      tb_error($sformatf("test frame %0d of the closed ring has flags 0x%02h", found[i].seq,
                         found[i].flags));

  $display("ring_report_repeats: %0d ring-control frames laid out, %0d relays compared",
           rule_check_layout(0.0), rule_check_relays(0.0));
  case_check_spoiled(1, 0, case_spoiled[1][0], 1);
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  rule_end_probes();
endtask

// Rounds start while cable 2 carries nothing and its links stay up, with P = 50 us and N = 2.
// Both ends of the cable find their ports silent within 30 us and report them, so the ring opens
// on the reports, usually before any count has reached N, and every later round is lost. The
// miss counts stop at 15. The test-loss cause is set once when a count reaches N, not again
// while the counts stay at N or more, and again after a return has cleared them.
task automatic rule_wait_miss(int sw, int threshold, realtime timeout_ns, string when);
  logic [31:0] miss;
  realtime limit = $realtime + timeout_ns;
  do begin
    case_read(sw, RegRingMiss, miss);
    if (miss[3:0] >= threshold || miss[7:4] >= threshold || miss[11:8] >= threshold) return;
    wait_us(1.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d miss counts 0x%03h %0.0f us %s, none at %0d", sw, miss[11:0],
                     timeout_ns / 1000.0, when, threshold));
endtask

task automatic rule_expect_silent_cable(int k, string when);
  logic [31:0] status;
  case_status(k, status);
  if (!status[8])
    tb_error($sformatf("S%0d port 1 is not silent %s (RegRingStatus 0x%03h)", k, when, status[8:0]));
  case_status((k + 1) % NumSwitches, status);
  if (!status[7])
    tb_error($sformatf("S%0d port 0 is not silent %s (RegRingStatus 0x%03h)", (k + 1) % NumSwitches,
                       when, status[8:0]));
endtask

task automatic test_ring_miss_saturate();
  case_sent round;
  realtime cut_at, full_at, at;
  logic [31:0] miss, previous;
  int unsigned returned_before, returned;

  rule_enable(50, 2, 1, 124, 16);
  wait_us(150.0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_irq_clear(0);

  sb.change_begin();
  case_next_round(0, round);
  case_wait_until(round.at + 20_000.0);
  cut_at = $realtime;
  case_cut(2, -1.0, -1.0);
  case_wait_state(0, CaseOpen, 400.0, "with cable 2 carrying nothing", at);
  rule_expect_irq(0, IrqRingState, 1, "at the opening");
  case_cnt_range(0, RCNT_DOWN_RECEIVED, 1, 1000, "at the opening");
  rule_wait_miss(0, 2, 200_000.0, "after the opening");
  rule_expect_silent_cable(2, "once a count reached N");
  rule_expect_irq(0, IrqTestLoss, 1, "once a count reached N");
  case_irq_clear(0);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned_before);

  // every count climbs to 15 and stays there
  previous = 0;
  full_at = -1.0;
  while ($realtime < cut_at + 1_500_000.0) begin
    case_read(0, RegRingMiss, miss);
    for (int f = 0; f < 3; f++)
      if (miss[4*f+:4] < previous[4*f+:4])
        tb_error($sformatf("S0 miss count %0d fell from %0d to %0d with every frame lost", f,
                           previous[4*f+:4], miss[4*f+:4]));
    previous = miss;
    if (miss[11:0] == 12'hFFF) begin
      full_at = $realtime;
      break;
    end
    wait_us(10.0);
  end
  if (full_at < 0.0) tb_error($sformatf("S0 miss counts 0x%03h after 1.5 ms of lost rounds", miss[11:0]));
  wait_us(150.0);
  case_read(0, RegRingMiss, miss);
  if (miss[11:0] != 12'hFFF)
    tb_error($sformatf("S0 miss counts 0x%03h three rounds after they reached 15", miss[11:0]));
  case_get_cnt(0, RCNT_TEST_RETURNED, returned);
  if (returned != returned_before) tb_error("a test frame returned over the broken cable");
  rule_expect_irq(0, IrqTestLoss, 0, "while the counts stay at N or more");
  rule_expect_irq(0, IrqRingState, 0, "while the ring stays open");
  case_cnt_is(0, RCNT_OPENED, 1, "with the counts at 15");

  // a return clears the counts and re-arms the cause
  restore_ring_cable(2);
  case_wait_state(0, CaseClosed, 300.0, "after cable 2 carried frames again", at);
  case_read(0, RegRingMiss, miss);
  if (miss[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h after the ring closed", miss[11:0]));
  rule_expect_irq(0, IrqTestLoss, 0, "after the closing");
  rule_expect_irq(0, IrqRingState, 1, "after the closing");
  case_irq_clear(0);
  wait_us(150.0);

  case_next_round(0, round);
  case_wait_until(round.at + 20_000.0);
  case_cut(2, -1.0, -1.0);
  case_wait_state(0, CaseOpen, 400.0, "after cable 2 failed again", at);
  rule_expect_irq(0, IrqRingState, 1, "at the second opening");
  rule_wait_miss(0, 2, 200_000.0, "after the second opening");
  rule_expect_silent_cable(2, "once a count reached N again");
  rule_expect_irq(0, IrqTestLoss, 1, "once a count reached N again");
  restore_ring_cable(2);
  case_wait_state(0, CaseClosed, 300.0, "after the second repair", at);
  wait_us(100.0);
  sb.change_end();
  case_cnt_is(0, RCNT_OPENED, 2, "at the end");
  case_cnt_is(0, RCNT_CLOSED, 2, "at the end");
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  rule_end_probes();
endtask

// The manager is disabled and enabled again while the clients hold a newer change sequence,
// taken from an opening change of another station. Its first test frames carry the restart flag,
// the clients take its sequences without changing their open state, and a later cut and repair
// releases the held ports with the restarted sequences. The manager stays off for 5 us, once its
// last round has returned, because its neighbours would find their ports silent after 30 us
// without a frame. No frame of the manager is then left on the ring, and neither neighbour
// notices the restart.
task automatic test_ring_restart();
  case_sent previous, first, second;
  realtime enabled_at, at;
  int test_seq, topo_seq;
  int unsigned reports;
  logic [31:0] last, min, max, status;

  rule_enable(100, 3, 3, 124, 16);
  case_watch_start();

  sb.change_begin();
  void'(case_spoof(1, 0, CaseChange, 8'h01, 16'h0100, 16'h0100, RuleStranger));
  wait_us(150.0);
  for (int s = 1; s < NumSwitches; s++) begin
    ring_seq(s, test_seq, topo_seq);
    if (topo_seq != 16'h0100)
      tb_error($sformatf("S%0d change sequence %0d after a change of 256", s, topo_seq));
    case_expect_state(s, CaseOpen, "after an opening change of another station");
  end

  // restart
  for (int s = 1; s < NumSwitches; s++) case_clear_cnt(s);
  case_next_round(0, previous);
  case_wait_until(previous.at + 50_000.0);
  env[0].write(RegRingCtrl, 32'h0);
  wait_us(5.0);
  env[0].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;
  for (int d = 0; d < 2; d++) begin
    ring_rtt(0, d, last, min, max);
    if (last != 0 || min != 32'hFFFF_FFFF || max != 0)
      tb_error($sformatf("S0 round trip of direction %0d reads %0d, %0d and %0d at the enable",
                         d, last, min, max));
  end
  case_read(0, RegRingMiss, status);
  if (status[11:0] != 0) tb_error($sformatf("S0 miss counts 0x%03h at the enable", status[11:0]));
  case_next_round(0, first);
  if (first == null || first.at < enabled_at || first.seq != 1 || first.flags != 8'h08 ||
      first.topo != 0)
    tb_error("the first test frame after the enable is not round 1 with the restart flag and change 0");
  wait_us(40.0);
  for (int s = 1; s < NumSwitches; s++) begin
    ring_seq(s, test_seq, topo_seq);
    if (test_seq != 1 || topo_seq != 0)
      tb_error($sformatf("S%0d sequences %0d and %0d after the restarted round 1, expected 1 and 0",
                         s, test_seq, topo_seq));
    case_expect_state(s, CaseOpen, "after taking the restarted sequences");
  end
  case_next_round(0, second);
  if (second == null || second.seq != 2 || second.flags != 8'h00)
    tb_error("round 2, after round 1 returned in both directions, still carries the restart flag");
  wait_us(50.0);
  sb.change_end();

  // an outage shorter than the silence count is not seen at its ends
  for (int s = 1; s < NumSwitches; s++) begin
    case_expect_status(s, 8'h00, 8'h30, "after the restart");
    case_status(s, status);
    if (status[8:7] != 0)
      tb_error($sformatf("S%0d shows ring ports silent (0x%0h) after the restart", s, status[8:7]));
    case_get_cnt(s, RCNT_DOWN_SENT, reports);
    if (reports != 0) tb_error($sformatf("S%0d sent %0d link-down reports over the restart", s, reports));
    case_get_cnt(s, RCNT_UP_SENT, reports);
    if (reports != 0) tb_error($sformatf("S%0d sent %0d link-up reports over the restart", s, reports));
  end

  // a cut and a repair with the restarted sequences
  sb.change_begin();
  cut_ring_cable(1, 0.0);
  case_wait_state(0, CaseOpen, 100.0, "after cable 1 failed", at);
  wait_us(300.0);
  for (int s = 1; s < NumSwitches; s++) case_expect_state(s, CaseOpen, "after the opening");
  restore_ring_cable(1);
  case_wait_state(0, CaseClosed, 600.0, "after the repair", at);
  for (int c = 1; c < 3; c++) begin
    realtime limit = $realtime + 200_000.0;
    do begin
      case_status(c, status);
      if (status[5:4] == 0) break;
      wait_us(2.0);
    end while ($realtime < limit);
    if (status[5:4] != 0)
      tb_error($sformatf("S%0d still holds a port after the restarted manager closed the ring", c));
  end
  wait_us(400.0);
  sb.change_end();
  // The restart begins at change 0, and the opening and the closing step it once each.
  for (int s = 0; s < NumSwitches; s++) begin
    ring_seq(s, test_seq, topo_seq);
    if (topo_seq != 2)
      tb_error($sformatf("S%0d change sequence %0d after an opening and a closing from the restart, expected 2",
                         s, topo_seq));
    if (s > 0) case_expect_status(s, 8'h01, 8'h3F, "at the end");
  end
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  $display("ring_restart: %0d ring-control frames laid out, %0d relays compared",
           rule_check_layout(enabled_at), rule_check_relays(enabled_at));
  rule_end_probes();
endtask

// S1's engine is disabled while the others run: it relays the rounds, sends nothing of its own
// and reads 0. Its engine is then enabled while a full-size broadcast from S2 is arriving on its
// port 1. The enable blocks ports 0 and 1 for one cycle, so S1 drops the broadcast as blocked.
// A disabled engine sends no continuity frames, and a ring port that hears nothing for 30 us is
// silent, so while S1 is off a station behind it sends a broadcast every 10 us. That keeps S0's
// port 1 and S2's port 0 heard, and no ring port may be Disabled at any time. The broadcasts stop
// at the enable, from when S1's own continuity frames keep its neighbours hearing it.
task automatic test_ring_enable_block();
  lrs_frame big;
  lrs_rmii_phy target = phy[1][1];
  realtime limit, enabled_at, arriving_at, watched_at;
  int unsigned returned_before, returned, lost, blocked, reports;
  int continuity_before[2];
  logic [31:0] status;

  rule_enable(100, 3, 3, 124, 16);
  rule_feeding = 1;
  rule_feed(1, 2, 10.0);
  env[1].write(RegRingCtrl, 32'h0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  env[1].write(lrs_model_pkg::port_cnt_addr(1, PortCntBlocked), 0);
  case_watch_start();
  watched_at = $realtime;
  case_get_cnt(0, RCNT_TEST_RETURNED, returned_before);

  // a continuity frame may still leave for a hand-over that began before the disable
  wait_us(2.0);
  for (int p = 0; p < 2; p++) continuity_before[p] = case_log[1][p].continuity;
  wait_us(298.0);

  // disabled: relays, sends nothing, reads 0
  case_get_cnt(0, RCNT_TEST_RETURNED, returned);
  case_get_cnt(0, RCNT_TEST_LOST, lost);
  if (returned < returned_before + 4 || lost != 0)
    tb_error($sformatf("S0 counted %0d returns and %0d losses in 300 us with S1's engine disabled",
                       returned - returned_before, lost));
  case_status(1, status);
  if (status != 0) tb_error($sformatf("S1 RegRingStatus 0x%08h with its engine disabled", status));
  for (int p = 0; p < 2; p++) begin
    if (case_count(1, p, CaseTest, 1) + case_count(1, p, CaseChange, 1) +
        case_count(1, p, CaseDown, 1) + case_count(1, p, CaseUp, 1) != 0)
      tb_error($sformatf("S1 sent a ring-control frame of its own on port %0d with its engine disabled", p));
    if (case_log[1][p].continuity != continuity_before[p])
      tb_error($sformatf("S1 sent %0d continuity frames on port %0d with its engine disabled",
                         case_log[1][p].continuity - continuity_before[p], p));
  end
  case_expect_ports(1, CaseForwarding, CaseForwarding, "with its engine disabled");
  case_status(0, status);
  if (status[8] != 0) tb_error("S0 finds its port 1 silent while S1's station feeds it");
  case_status(2, status);
  if (status[7] != 0 || status[4] != 0)
    tb_error($sformatf("S2 finds its port 0 silent or holds it while S1's station feeds it (RegRingStatus 0x%03h)",
                       status[8:0]));

  // the enable in the middle of a frame
  sb.change_begin();
  big = lrs_frame::build(BroadcastMac, station_mac(2, 2), 1518);
  inject(2, 2, big);
  limit = $realtime + 400_000.0;
  while (!(target.playing && target.current != null && target.current.feed != null &&
           target.current.feed.data.size() > 200) && $realtime < limit)
    wait_us(1.0);
  if ($realtime >= limit) begin
    rule_feeding = 0;
    tb_error("the full-size broadcast never reached S1's port 1");
    return;
  end
  arriving_at = target.current.sfd_time;
  wait_us(30.0);
  env[1].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;
  rule_feeding = 0;
  for (int p = 0; p < 2; p++) continuity_before[p] = case_log[1][p].continuity;

  // the far copies cross three more hops and may be cut by an urgent test frame on the way
  wait_us(550.0);
  sb.change_end();
  if (station[1][0].count(big.uid) + station[1][1].count(big.uid) + cpu[1].count(big.uid) != 0)
    tb_error($sformatf("S1 delivered the broadcast that was arriving when its engine was enabled (%0d, %0d, %0d)",
                       station[1][0].count(big.uid), station[1][1].count(big.uid),
                       cpu[1].count(big.uid)));
  case_port_cnt(1, 1, PortCntBlocked, blocked);
  if (blocked != 1)
    tb_error($sformatf("S1 port 1 counted %0d blocked frames, expected the one arriving at the enable",
                       blocked));
  if (station[0][0].count(big.uid) != 1 || station[3][1].count(big.uid) != 1)
    tb_error("the broadcast did not reach S3 and S0 the other way");
  case_expect_status(1, 8'h01, 8'h3F, "after the enable");
  case_status(1, status);
  if (status[8:7] != 0) tb_error($sformatf("S1 finds ring ports silent (0x%0h) after the enable", status[8:7]));
  case_expect_ports(1, CaseForwarding, CaseForwarding, "after the enable");
  for (int p = 0; p < 2; p++)
    if (case_log[1][p].continuity == continuity_before[p])
      tb_error($sformatf("S1 sent no continuity frame on port %0d in 550 us after the enable", p));

  // no ring port fell silent, so nothing was reported and the ring never opened
  for (int s = 0; s < NumSwitches; s++) begin
    for (int p = 0; p < 2; p++)
      if (case_seen(s, p, CaseDisabled, watched_at) >= 0.0)
        tb_error($sformatf("S%0d port %0d was Disabled at %0.2f us", s, p,
                           case_seen(s, p, CaseDisabled, watched_at) / 1000.0));
    case_get_cnt(s, RCNT_DOWN_SENT, reports);
    if (reports != 0) tb_error($sformatf("S%0d sent %0d link-down reports", s, reports));
  end
  case_cnt_is(0, RCNT_OPENED, 0, "at the end");
  $display("ring_enable_block: S1 enabled %0.2f us into the broadcast's arrival",
           (enabled_at - arriving_at) / 1000.0);
  rule_end_probes();
endtask

// One-way loss on direction 1, then the manager's secondary link goes down while S1's end of
// cable 0 stays up. That is one end only, so the manager neither opens nor flushes. S1's end
// hears nothing from then on and is silent within 31 us. Its link-down report is the second
// end, which opens and flushes. The secondary then returns on the open ring and stays Blocking,
// marked returned, until the ring closes.
task automatic test_ring_one_way_own_port();
  // The last good frame from S0 ends at most one continuity spacing and a frame time before
  // the cut, so S1 is silent 16 to 31 us after it. Its report crosses three hops to S0.
  localparam real OneEndUs = 15.0;
  localparam real SecondEndUs = 80.0;
  case_sent round;
  case_sent found[$];
  realtime stop_at, down_at, at;
  logic [31:0] status;

  rule_enable(100, 3, 3, 124, 16);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  stop_at = $realtime + 1_100_000.0;
  case_spoil(2, 0, CaseTest, 0, 0, stop_at);
  case_wait_state(0, CaseLoss, 700.0, "with direction 1 spoiled", at);
  case_expect_status(0, 8'h0B, 8'h3F, "with direction 1 spoiled");
  rule_expect_fdb(0, station_mac(2, 3), 0, "in one-way loss");

  // The manager's own port is one end. The register poller takes a Disabled secondary in
  // one-way loss for a fault, so it pauses until the ring has opened.
  // The cut falls 20 us into a normal round. An urgent round would end 40 us after the cut with
  // both frames lost, which turns one-way loss into loss in both directions, and the secondary,
  // already Disabled, would open the ring then, ahead of S1's report.
  sb.change_begin();
  case_next_round(0, round);
  if (round.flags[FlagUrgent]) case_next_round(0, round);
  if (round.flags[FlagUrgent])
    tb_error($sformatf("rounds %0d and %0d of one-way loss are both urgent at P = 100 us",
                       round.seq - 1, round.seq));
  watch.polling = 0;
  case_wait_until(round.at + 20_000.0);
  down_at = $realtime;
  case_cut(0, 0.0, -1.0);
  wait_us(OneEndUs);
  case_expect_status(0, 8'h0B, 8'h0F, "with its secondary down");
  rule_expect_fdb(0, station_mac(2, 3), 0, "after its secondary went down in one-way loss");
  rule_frames(0, 0, CaseChange, switch_mac(0), down_at, $realtime, found);
  if (found.size() != 0) tb_error("S0 sent a topology change when one end went down in one-way loss");
  case_cnt_is(0, RCNT_OPENED, 0, "with one end down");
  case_cnt_is(0, RCNT_DOWN_RECEIVED, 0, "with one end down");

  // S1's silent end is the second
  case_wait_state(0, CaseOpen, SecondEndUs - OneEndUs, "once S1's end of cable 0 fell silent", at);
  wait_us(5.0);
  rule_expect_fdb(0, station_mac(2, 3), -1, "after the opening");
  case_cnt_is(0, RCNT_OPENED, 1, "after the second end");
  case_cnt_range(0, RCNT_DOWN_RECEIVED, 1, 3, "after the second end");
  case_cnt_range(1, RCNT_DOWN_SENT, 1, 3, "after its port 0 fell silent");
  case_status(1, status);
  if (status[7] !== 1'b1)
    tb_error($sformatf("S1 RegRingStatus 0x%03h with its end of cable 0 hearing nothing, expected port 0 silent",
                       status[8:0]));
  case_expect_ports(1, CaseDisabled, CaseForwarding, "with its port 0 silent");
  wait_us(30.0);
  fork watch.run_poller(); join_none
  case_wait_until(stop_at);
  wait_us(200.0);

  // the returning secondary
  restore_ring_cable(0);
  wait_us(5.0);
  case_status(0, status);
  if (status[1:0] == 2'(CaseOpen)) begin
    case_expect_status(0, 8'h22, 8'h3F, "with its secondary back on the open ring");
    case_expect_ports(0, CaseForwarding, CaseBlocking, "with its secondary back on the open ring");
  end else begin
    tb_error($sformatf("S0 RegRingStatus 0x%02h 5 us after its secondary came back", status[7:0]));
  end
  case_wait_state(0, CaseClosed, 600.0, "after the repair", at);
  wait_us(400.0);
  sb.change_end();
  case_check_spoiled(2, 0, case_spoiled[2][0]);
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  case_cnt_is(0, RCNT_CLOSED, 1, "at the end");
  $display("ring_one_way_own_port: %0d ring-control frames laid out, %0d relays compared",
           rule_check_layout(0.0), rule_check_relays(0.0));
  rule_end_probes();
endtask

// Raises the links of cables together, then carries frames a little later, as
// restore_ring_cable does for one cable
task automatic rule_restore_cables(int first, int second);
  int cables[2] = '{first, second};
  foreach (cables[i]) begin
    cable[cables[i]].side[0].set_link(1);
    cable[cables[i]].side[1].set_link(1);
  end
  #(100.0);
  foreach (cables[i]) begin
    cable[cables[i]].broken[0] = 0;
    cable[cables[i]].broken[1] = 0;
    watch.link_event(cables[i], 1);
    watch.link_event((cables[i] + 1) % NumSwitches, 0);
  end
endtask

// Both of the manager's ring ports go down and come back, first in one cycle, then the primary
// 10 us ahead of the secondary. Either way the secondary comes up Blocking and the primary
// forwards as soon as the secondary is up, and only the secondary shows as returned.
task automatic test_ring_both_return();
  realtime at;

  rule_enable(100, 3, 3, 124, 16);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();

  // together
  sb.change_begin();
  cut_ring_cable(0, 0.0);
  cut_ring_cable(3, 0.0);
  case_wait_state(0, CaseOpen, 50.0, "with both of its cables down", at);
  wait_us(150.0);
  rule_restore_cables(0, 3);
  wait_us(3.0);
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after both ring ports came back in one cycle");
  case_expect_status(0, 8'h02, 8'h13, "after both ring ports came back in one cycle");
  case_wait_state(0, CaseClosed, 600.0, "after both cables were repaired", at);
  wait_us(250.0);
  sb.change_end();
  case_expect_status(0, 8'h01, 8'h3F, "after the first repair");

  // the primary first
  sb.change_begin();
  cut_ring_cable(0, 0.0);
  cut_ring_cable(3, 0.0);
  case_wait_state(0, CaseOpen, 50.0, "with both of its cables down again", at);
  wait_us(150.0);
  restore_ring_cable(3);
  wait_us(5.0);
  case_expect_ports(0, CaseBlocking, CaseDisabled, "with only the primary back");
  case_expect_status(0, 8'h12, 8'h33, "with only the primary back");
  wait_us(5.0);
  restore_ring_cable(0);
  wait_us(3.0);
  case_expect_ports(0, CaseForwarding, CaseBlocking, "once the secondary came back too");
  case_expect_status(0, 8'h02, 8'h13, "once the secondary came back too");
  case_wait_state(0, CaseClosed, 600.0, "after the second repair", at);
  wait_us(250.0);
  sb.change_end();
  case_expect_status(0, 8'h01, 8'h3F, "at the end");
  case_cnt_is(0, RCNT_OPENED, 2, "at the end");
  case_cnt_is(0, RCNT_CLOSED, 2, "at the end");
  rule_end_probes();
endtask

// S3's frames into S2's port 1 with SFD at S2 between two times: each one delivered, or none
function automatic int rule_judge_window(realtime from, realtime to, bit dropped, string what);
  int judged = 0;
  foreach (case_log[3][0].frames[i]) begin
    case_sent entry = case_log[3][0].frames[i];
    realtime sfd = rule_arrival(3, 0, entry.at);
    int seen;
    if (entry.ring || !entry.good || entry.uid < 0 || sfd < from || sfd > to) continue;
    seen = station[2][0].count(32'(entry.uid));
    judged++;
    if (seen != (dropped ? 0 : 1))
      tb_error($sformatf("%s: S2 delivered S3's broadcast %0d with SFD at %0.2f us %0d times, expected %0d",
                         what, entry.uid, sfd / 1000.0, seen, dropped ? 0 : 1));
  end
  if (judged == 0) tb_error($sformatf("%s: no broadcast of S3 fell in the span judged", what));
  return judged;
endfunction

// Waits for the next test frame that S2 relays on port 1 and returns its SFD
task automatic rule_next_relay(output realtime at);
  int seen = case_count(2, 1, CaseTest, 0);
  realtime limit = $realtime + 1_000_000.0;
  while (case_count(2, 1, CaseTest, 0) == seen && $realtime < limit) wait_us(0.5);
  if (case_count(2, 1, CaseTest, 0) == seen) begin
    tb_error("S2 relayed no test frame on port 1 within 1 ms");
    $fatal(1, "the case is timed from the next relay and cannot go on without it");
  end
  at = case_last(2, 1, CaseTest, 0).at;
endtask

// Test frames and topology changes that a port sends hold its drop window open, and reports do
// not. P = 200 us and W = 100 us. A change of another station played into S2 opens the window
// of S2's port 1 about 50 us before a test frame passes there, which holds it open 50 us longer.
// The next test frame passes with the window closed and opens nothing. A second change is
// followed by a link-up report of another station relayed on the same port 30 us later, which
// does not hold it. S3 sends 64-byte broadcasts into that port every 8 us throughout.
task automatic test_ring_window_hold();
  localparam int Window = 200 / 2;
  localparam realtime Margin = 8_000.0;
  localparam realtime FrameTime = 64 * 80.0;
  realtime passed, started, close, held_close;
  case_sent relays[$], reports[$], tests[$];
  int unsigned drops;
  int missing;
  lrs_frame spoof;

  rule_enable(200, 3, 3, 124, Window);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  sb.change_begin();
  started = $realtime;
  rule_streaming = 1;
  rule_stream(3, 2, 8.0);

  // a test frame inside the window
  rule_next_relay(passed);
  case_wait_until(passed + 200_000.0 - 57_000.0);
  spoof = case_spoof(2, 0, CaseChange, 8'h00, 0, 0, RuleStranger);
  case_wait_until(passed + 600_000.0 - 20_000.0);

  // a report inside the window
  rule_next_relay(passed);
  case_wait_until(passed + 10_000.0);
  void'(case_spoof(2, 0, CaseChange, 8'h00, 0, 0, RuleStranger));
  wait_us(36.0);
  void'(case_spoof(2, 0, CaseUp, 8'h00, 301, 0, RuleStranger));
  wait_us(180.0);
  rule_streaming = 0;
  wait_ring_quiet(20_000.0);
  sb.change_end();

  rule_frames(2, 1, CaseChange, RuleStranger, started, $realtime, relays);
  rule_frames(2, 1, CaseTest, switch_mac(0), started, $realtime, tests);
  rule_frames(2, 1, CaseUp, RuleStranger, started, $realtime, reports);
  if (relays.size() != 2 || reports.size() != 1) begin
    tb_error($sformatf("S2 relayed %0d changes and %0d reports of another station, expected 2 and 1",
                       relays.size(), reports.size()));
    return;
  end

  // first window: the relay, then a test frame 50 us later
  close = relays[0].at + FrameTime + Window * 1000.0;
  held_close = -1.0;
  foreach (tests[i])
    if (tests[i].at > relays[0].at && tests[i].at < close - Margin)
      held_close = tests[i].at + FrameTime + Window * 1000.0;
  if (held_close < 0.0) begin
    tb_error("no test frame passed S2's port 1 while its first window was open");
  end else begin
    void'(rule_judge_window(relays[0].at + 2 * FrameTime, held_close - Margin, 1,
                            "window held by a test frame"));
    void'(rule_judge_window(held_close + Margin, relays[1].at - 2 * Margin, 0,
                            "after the held window, with a test frame passing"));
  end

  // second window: the relay, then a report
  close = relays[1].at + FrameTime + Window * 1000.0;
  if (reports[0].at < relays[1].at + 20_000.0 || reports[0].at > close - 40_000.0)
    tb_error($sformatf("the report left S2 %0.2f us after the change, not well inside its window",
                       (reports[0].at - relays[1].at) / 1000.0));
  foreach (tests[i])
    if (tests[i].at > relays[1].at - Margin && tests[i].at < close + Margin)
      tb_error("a test frame passed S2's port 1 in its second window, so the report was not judged alone");
  void'(rule_judge_window(relays[1].at + 2 * FrameTime, close - Margin, 1, "window after a change"));
  void'(rule_judge_window(close + Margin, reports[0].at + FrameTime + Window * 1000.0 - Margin, 0,
                          "after the window, which a report must not hold"));

  // S2 counts every broadcast of S3 that it did not deliver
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
  $display("ring_window_hold: S2 dropped %0d broadcasts in two windows", drops);
  case_settle(1_000.0, "after the second window");
  // The closing change that the link-up report brings opens windows that a test frame can hold
  // for W more, so the probes wait until those have closed.
  wait_us(2.0 * Window);
  rule_end_probes();
endtask

// Cable 1 fails and every opening change is spoiled on its way into S1, but test frames are not.
// The first test frame after the opening carries the new change sequence and acts at S1 as the
// opening change: it flushes, shows the ring open and stops S1's link-down reports after the
// first copy, and it is not counted as a received topology change.
task automatic test_ring_test_stops_reports();
  case_sent round;
  case_sent found[$];
  realtime cut_at, at;
  logic [31:0] status;

  rule_enable(100, 3, 3, 131, 16);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  case_watch_start();
  rule_expect_fdb(1, station_mac(0, 2), 1, "before the cut");

  case_next_round(1, round);
  case_wait_until(round.at + 40_000.0);
  sb.change_begin();
  cut_at = $realtime;
  case_spoil(1, 0, CaseChange, 8'h01, 8'h01, cut_at + 600_000.0);
  cut_ring_cable(1, 0.0);
  case_wait_state(0, CaseOpen, 100.0, "after cable 1 failed", at);
  case_wait_until(cut_at + 500_000.0);

  rule_frames(1, 0, CaseDown, switch_mac(1), cut_at, $realtime, found);
  if (found.size() != 1)
    tb_error($sformatf("S1 sent %0d link-down reports, expected 1 before the first test frame of the open ring",
                       found.size()));
  case_cnt_is(1, RCNT_DOWN_SENT, 1, "with the opening changes spoiled");
  case_cnt_is(1, RCNT_TOPO_RECEIVED, 0, "with the opening changes spoiled");
  if (case_spoiled[1][0] != 3)
    tb_error($sformatf("%0d opening changes were spoiled on the way into S1, expected 3",
                       case_spoiled[1][0]));
  case_status(1, status);
  if (status[1:0] != 2'(CaseOpen))
    tb_error($sformatf("S1 RegRingStatus 0x%02h after a test frame carried the opening", status[7:0]));
  rule_expect_fdb(1, station_mac(0, 2), -1, "after a test frame carried the opening");

  restore_ring_cable(1);
  case_wait_state(0, CaseClosed, 600.0, "after the repair", at);
  case_settle(1_000.0, "after the repair");
  sb.change_end();
  case_check_spoiled(1, 0, case_spoiled[1][0]);
  case_expect_status(1, 8'h01, 8'h3F, "at the end");
  rule_end_probes();
endtask

// Disabling a client. The manager is disabled first, so S1 holds its port 1 after a flap and
// sends link-up reports every S for good. One copy falls due while port 0 sends a full-size
// frame and a relayed report waits there, so the copy cannot go into that queue, and S1 is
// disabled then. A copy that the generator has taken is counted and still leaves on both ports,
// and one that has not is neither sent nor counted, so the copies at the pins must equal the
// count read just before the disable, and no later copy may follow. After the disable the ports
// follow RegPortState, the status registers read 0 and RegRingCnt keeps its counts. S1 is then
// enabled again with W = 300 us, a change opens the window of its port 1, and a disable 40 us
// later closes it at once. A disabled manager sends no continuity frames, and a ring port that
// hears nothing for 30 us is silent and Disabled, so while the manager is off its port 1 forwards
// and a station behind it sends a broadcast every 10 us. That keeps S1's port 0 up for the copies,
// and S2's port 0 held while S1 is disabled. S3's port 1, which faces the blocked port 0, goes
// silent, so the manager may find its primary silent when it is enabled again and open until S3
// hears it.
task automatic test_ring_disable_pending();
  localparam int Spacing = 124;
  localparam int Window = 300;
  lrs_frame big;
  case_sent found[$], big_sent, stranger_sent;
  realtime copy_at, due_at, disabled_at, opened_at, at;
  int unsigned sent_before, sent_after, drops;
  logic [31:0] value, last, min, max;

  rule_enable(100, 3, 3, Spacing, 16);
  wait_us(100.0);
  for (int s = 0; s < NumSwitches; s++) case_clear_cnt(s);
  env[0].write(RegPortState, 32'h0000_02A9);
  sb.change_begin();
  rule_feeding = 1;
  rule_feed(0, 2, 10.0);
  env[0].write(RegRingCtrl, 32'h0);
  watch.engine_stopped($realtime, 0);
  cut_ring_cable(1, 0.0);
  wait_us(20.0);
  restore_ring_cable(1);
  wait_us(450.0);
  case_expect_status(1, 8'h21, 8'h33, "holding port 1 with no manager running");

  // the copy that waits
  rule_frames(1, 0, CaseUp, switch_mac(1), 0.0, $realtime, found);
  if (found.size() < 3) begin
    tb_error($sformatf("S1 sent %0d link-up reports in 450 us while holding its port", found.size()));
    return;
  end
  copy_at = found[found.size() - 1].at;
  due_at = copy_at + 2.0 * Spacing * 1000.0;
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), 1518);
  case_wait_until(copy_at + 65_000.0);
  inject(1, 2, big);
  case_wait_until(due_at - 48_000.0);
  void'(case_spoof(1, 1, CaseUp, 8'h00, 401, 0, RuleStranger));
  case_wait_until(due_at + 20_000.0);
  case_get_cnt(1, RCNT_UP_SENT, sent_before);
  env[1].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  case_read(1, RegRingStatus, value);
  if (value != 0) tb_error($sformatf("S1 RegRingStatus 0x%08h after the disable", value));
  case_read(1, RegRingSeq, value);
  if (value != 0) tb_error($sformatf("S1 RegRingSeq 0x%08h after the disable", value));
  case_read(1, RegRingMiss, value);
  if (value != 0) tb_error($sformatf("S1 RegRingMiss 0x%08h after the disable", value));
  ring_rtt(1, 0, last, min, max);
  if (last != 0 || min != 32'hFFFF_FFFF || max != 0)
    tb_error($sformatf("S1 round trip of direction 0 reads %0d, %0d and %0d after the disable", last,
                       min, max));
  wait_us(3.0);
  case_expect_ports(1, CaseForwarding, CaseForwarding, "after the disable");
  wait_us(400.0);

  foreach (case_log[1][0].frames[i]) begin
    if (case_log[1][0].frames[i].uid == big.uid) big_sent = case_log[1][0].frames[i];
    if (case_log[1][0].frames[i].ring && case_log[1][0].frames[i].origin == RuleStranger)
      stranger_sent = case_log[1][0].frames[i];
  end
  if (big_sent == null || stranger_sent == null) begin
    tb_error("S1 did not send the full-size broadcast and the relayed report on port 0");
  end else if (big_sent.at > due_at - 5_000.0 || big_sent.at + 121_000.0 < disabled_at ||
               stranger_sent.at < big_sent.at) begin
    tb_error($sformatf("the full-size frame left S1's port 0 %0.2f us before the copy fell due and the relayed report %0.2f us after it, so the copy did not wait",
                       (due_at - big_sent.at) / 1000.0, (stranger_sent.at - big_sent.at) / 1000.0));
  end
  for (int p = 0; p < 2; p++) begin
    rule_frames(1, p, CaseUp, switch_mac(1), 0.0, $realtime, found);
    if (found.size() != sent_before)
      tb_error($sformatf("S1 sent %0d link-up reports on port %0d and counted %0d just before its disable",
                         found.size(), p, sent_before));
  end
  rule_frames(1, 0, CaseUp, switch_mac(1), due_at - 3_000.0, $realtime, found);
  $display("ring_disable_pending: the copy due at the stall was %s", found.size() == 0 ?
           "neither counted nor sent" : "counted before the disable and sent after it");
  case_get_cnt(1, RCNT_UP_SENT, sent_after);
  if (sent_after != sent_before || sent_after == 0)
    tb_error($sformatf("S1 counted %0d link-up reports before the disable and %0d after it",
                       sent_before, sent_after));

  // A window closed by the disable. S2 still holds its port 0 with no manager running, and an
  // enable starts it with nothing held, so that its frames reach S1's port 1.
  env[2].write(RegRingCtrl, 32'h0);
  env[2].write(RegRingCtrl, 32'h1);
  env[1].write(RegRingWindow, Window);
  env[1].write(RegRingCtrl, 32'h1);
  wait_us(50.0);
  rule_streaming = 1;
  rule_stream(2, 2, 10.0);
  wait_us(30.0);
  void'(case_spoof(1, 0, CaseChange, 8'h00, 0, 0, RuleStranger));
  wait_us(40.0);
  env[1].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  wait_us(100.0);
  rule_streaming = 0;
  rule_feeding = 0;
  wait_ring_quiet(20_000.0);
  case_get_cnt(1, RCNT_WINDOW_DROP, drops);
  if (drops == 0) tb_error("S1 dropped nothing in the window opened before the disable");
  foreach (case_log[2][0].frames[i]) begin
    case_sent entry = case_log[2][0].frames[i];
    realtime sfd = rule_arrival(2, 0, entry.at);
    if (entry.ring || !entry.good || entry.uid < 0 || sfd + 64 * 80.0 < disabled_at + 1_000.0)
      continue;
    if (station[1][0].count(32'(entry.uid)) != 1)
      tb_error($sformatf("S1 delivered S2's broadcast %0d %0d times, whose SFD was %0.2f us after the disable that closed its window",
                         entry.uid, station[1][0].count(32'(entry.uid)), (sfd - disabled_at) / 1000.0));
  end
  $display("ring_disable_pending: S1 dropped %0d broadcasts before the disable closed its window",
           drops);

  // back to a running ring
  env[1].write(RegRingWindow, 16);
  env[0].write(RegPortState, 32'h0000_02A6);
  env[1].write(RegRingCtrl, 32'h1);
  env[0].write(RegRingCtrl, 32'h1);
  watch.engine_started($realtime, env[0].model.primary_port());
  rule_manager_back(600.0, "after the manager came back");
  sb.change_end();
  rule_end_probes();
endtask

// After the manager is enabled again, every link-down report is stale until a round has returned
// in both directions, whatever its sequence, and that round is then the one that last closed the
// ring. Reports of another station are played into S0's primary at once after the start and
// again after round 1 has returned, with a sequence older than round 1. A disabled manager sends
// no continuity frames, so its neighbours' ports fall silent and flag theirs, and one that
// reached a running S0 would open the ring. The enable is therefore held for 40 us, in which
// those ports hear S0 again and the flagged frames that reach it are ignored, and a 0 written to
// RegRingHold starts it.
task automatic test_ring_restart_stale();
  realtime enabled_at;
  int unsigned stale, received, opened, returned, returned_before;

  rule_enable(100, 3, 3, 124, 16);
  case_watch_start();
  env[0].write(RegRingCtrl, 32'h0);
  wait_us(600.0);
  case_get_cnt(0, RCNT_STALE_REPORT, stale);
  case_get_cnt(0, RCNT_DOWN_RECEIVED, received);
  case_get_cnt(0, RCNT_OPENED, opened);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned_before);
  sb.change_begin();
  env[0].write(RegRingHold, 2_400);
  env[0].write(RegRingCtrl, 32'h1);
  wait_us(40.0);
  case_expect_status(0, 8'h40, 8'hFF, "during the hold");
  env[0].write(RegRingHold, 0);
  enabled_at = $realtime;
  void'(case_spoof(0, 0, CaseDown, 8'h00, 16'h7000, 0, RuleStranger));
  wait_us(15.0);
  case_get_cnt(0, RCNT_TEST_RETURNED, returned);
  case_cnt_is(0, RCNT_DOWN_RECEIVED, received + 1, "after a report ahead of round 1's return");
  if (returned != returned_before)
    tb_error($sformatf("S0 counted %0d returns before the first report was judged, so the case was not reached",
                       returned - returned_before));
  case_cnt_is(0, RCNT_STALE_REPORT, stale + 1, "after a report ahead of round 1's return");
  case_cnt_is(0, RCNT_OPENED, opened, "after a report ahead of round 1's return");
  case_wait_until(enabled_at + 60_000.0);
  case_cnt_is(0, RCNT_TEST_RETURNED, returned_before + 2, "after round 1");
  void'(case_spoof(0, 0, CaseDown, 8'h00, 0, 0, RuleStranger));
  wait_us(15.0);
  case_cnt_is(0, RCNT_STALE_REPORT, stale + 2, "after a report older than round 1");
  case_cnt_is(0, RCNT_OPENED, opened, "after the reports");
  case_expect_state(0, CaseClosed, "after the reports");
  case_wait_state(0, CaseClosed, 600.0, "at the end", enabled_at);
  case_settle(1_000.0, "at the end");
  sb.change_end();
  rule_end_probes();
endtask

// The ring closed and intact again: model ports, and a broadcast from every switch
task automatic rule_end_probes();
  bit cut[NumSwitches];
  bit usable[NumSwitches];
  foreach (cut[k]) cut[k] = 0;
  case_all_usable(usable);
  usable[0] = 0;
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  case_probe_all(usable, "at the end");
endtask

// link continuity

localparam int SilentNoFrames = 0;
localparam int SilentBitErrors = 1;
localparam int SilentOneWay = 2;
localparam int StatusSilent = 7;  // RegRingStatus bits 8:7, ring ports 0 and 1

// End of the last frame that reached the far end of a ring port before a cut, as the ring checks
// take it. A frame that the cut caught after its SFD reached the far switch ends at the cut, and
// one caught earlier never arrives.
function automatic realtime silent_last_arrival(int sw, int port, realtime cut_at);
  realtime last = -1.0e9;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    realtime ends;
    if (rec.sw != sw || rec.port != port || rec.lost || rec.sfd >= cut_at) continue;
    ends = watch.arrival(rec, 1);
    if (rec.cut && ends > cut_at) begin
      if (watch.arrival(rec, 0) >= cut_at) continue;
      ends = cut_at;
    end
    if (ends > last) last = ends;
  end
  return last;
endfunction

// End at the far switch of the n-th damaged frame that a ring port sent after a time
function automatic realtime silent_damaged_arrival(int sw, int port, realtime since, int n);
  int seen = 0;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.sw != sw || rec.port != port || rec.sfd < since || !rec.corrupted || rec.lost)
      continue;
    seen++;
    if (seen == n) return watch.arrival(rec, 1);
  end
  return -1.0;
endfunction

// Copies of one topology change of the manager on a port, by its sequence
function automatic int silent_copies(int port, int seq, realtime since);
  int count = 0;
  foreach (case_log[0][port].frames[i])
    if (case_match(case_log[0][port].frames[i], CaseChange, 0, since, 0, 0) &&
        case_log[0][port].frames[i].good && case_log[0][port].frames[i].seq == seq)
      count++;
  return count;
endfunction

// The manager's first topology change since a time on either port, marked open or closed
function automatic case_sent silent_first_change(realtime since, bit open);
  case_sent first = null;
  for (int p = 0; p < 2; p++) begin
    case_sent entry = case_first(0, p, CaseChange, 0, since, 8'h01, 8'(open));
    if (entry != null && (first == null || entry.at < first.at)) first = entry;
  end
  return first;
endfunction

// Waits for that change at the pins. An urgent change may wait for a continuity frame being handed
// over, so it can end more than one frame time after the state changed.
task automatic silent_wait_change(realtime since, bit open, real timeout_us, string when,
                                  output case_sent first);
  realtime limit = $realtime + timeout_us * 1000.0;
  first = silent_first_change(since, open);
  while (first == null && $realtime < limit) begin
    wait_us(1.0);
    first = silent_first_change(since, open);
  end
  if (first == null)
    tb_error($sformatf("S0 sent no topology change marked %s within %0.0f us %s",
                       open ? "open" : "closed", timeout_us, when));
endtask

// A topology change sent R times at the spacing S, unless a newer change replaced the copies
// not yet offered: a copy due after the newer change's decision may then be missing
task automatic silent_check_copies(case_sent first, realtime newer_at, string what);
  localparam int Repeats = 3;
  localparam realtime Spacing = 124_000.0;
  for (int p = 0; p < 2; p++) begin
    int count = silent_copies(p, first.seq, first.at - 20_000.0);
    int low = Repeats;
    for (int c = 1; c < Repeats; c++)
      if (newer_at >= 0.0 && newer_at < first.at + c * Spacing + 20_000.0) begin
        low = c;
        break;
      end
    if (count < low || count > Repeats)
      tb_error($sformatf("S0 port %0d sent %0d copies of the %s %0d, expected %0d to %0d", p,
                         count, what, first.seq, low, Repeats));
    else
      $display("ring_silent: %s %0d sent %0d times on S0 port %0d", what, first.seq, count, p);
  end
endtask

// End at the far switch of the first continuity frame flagged as hearing nothing that a ring port
// sent after a time
function automatic realtime silent_flag_arrival(int sw, int port, realtime since);
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.sw == sw && rec.port == port && rec.sfd >= since && rec.continuity && rec.good &&
        rec.flags[0] && !rec.lost && !rec.corrupted)
      return watch.arrival(rec, 1);
  end
  return -1.0;
endfunction

// Cable 2 (S2.port1 to S3.port0) stops carrying frames while its links stay up: no frames in
// either direction, every frame damaged in both, or no frames from S2 to S3 only. Both ends must
// go silent, the one-way end that still hears frames through its neighbour's flagged continuity
// frames, and the ring opens on the ends' reports. The cable carries frames
// again 150 us after the opening, and at that moment every station sends a 64-byte broadcast,
// which must reach every other station once. The silent ends come back held until the manager
// has closed the ring again.
task automatic test_ring_silent(int mode);
  localparam int Cable = 2;
  localparam realtime OpenToRepair = 150_000.0;
  int ends_sw[2] = '{Cable, (Cable + 1) % NumSwitches};
  int ends_port[2] = '{1, 0};
  bit expect_silent[2];
  realtime silent_at[2];
  realtime cut_at, repaired_at, at, limit;
  int unsigned opened_before, closed_before;
  logic [31:0] status;
  case_sent opening, closing;
  lrs_wire_record report;

  expect_silent[0] = 1;
  expect_silent[1] = 1;
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++) case_own_counter(s, lrs_model_pkg::port_cnt_addr(p, 0));

  case_watch_start();
  rule_enable(100, 3, 3, 124, 16);
  wait_us(250.0);
  case_expect_state(0, CaseClosed, "before the outage");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "before the outage");
  for (int s = 0; s < NumSwitches; s++) begin
    case_status(s, status);
    if (status[StatusSilent+:2] != 0)
      tb_error($sformatf("S%0d shows ring ports silent on an intact ring (RegRingStatus 0x%03h)", s,
                         status[8:0]));
  end
  case_get_cnt(0, RCNT_OPENED, opened_before);
  case_get_cnt(0, RCNT_CLOSED, closed_before);

  // outage
  cut_at = $realtime;
  case (mode)
    SilentBitErrors: cable[Cable].corrupt_next(2, 1000, 1);
    SilentOneWay: case_cut(Cable, -1.0, -1.0, 0);
    default: case_cut(Cable, -1.0, -1.0);
  endcase
  $display("ring_silent: outage of cable %0d (mode %0d) at %.3f us", Cable, mode, cut_at / 1000.0);

  // each end that hears nothing goes silent
  foreach (silent_at[x]) silent_at[x] = -1.0;
  limit = cut_at + 90_000.0;
  while ($realtime < limit &&
         ((expect_silent[0] && silent_at[0] < 0.0) || (expect_silent[1] && silent_at[1] < 0.0))) begin
    for (int x = 0; x < 2; x++) begin
      case_status(ends_sw[x], status);
      if (status[StatusSilent + ends_port[x]] && silent_at[x] < 0.0) silent_at[x] = $realtime;
    end
    wait_us(1.0);
  end
  for (int x = 0; x < 2; x++) begin
    int from_sw = ends_sw[1-x];
    int from_port = ends_port[1-x];
    realtime low, high;
    string name = $sformatf("S%0d port %0d", ends_sw[x], ends_port[x]);
    if (!expect_silent[x]) begin
      if (silent_at[x] >= 0.0)
        tb_error($sformatf("%s went silent at %.3f us, but frames still reached it", name,
                           silent_at[x] / 1000.0));
      continue;
    end
    if (silent_at[x] < 0.0) begin
      tb_error($sformatf("%s not silent within %.0f us of the outage", name,
                         (limit - cut_at) / 1000.0));
      continue;
    end
    // the status is read about 1 us apart, and a read takes a few cycles
    if (mode == SilentOneWay && x == 0) begin
      low = silent_flag_arrival(from_sw, from_port, cut_at);
      high = low + 2_000.0;
    end else if (mode == SilentBitErrors) begin
      low = silent_damaged_arrival(from_sw, from_port, cut_at, 2);
      high = low + 2_000.0;
    end else begin
      low = silent_last_arrival(from_sw, from_port, cut_at) + 29_000.0;
      high = low + 2_000.0;
    end
    $display("ring_silent: %s silent at %.3f us, %.3f us after the outage, expected between %.3f and %.3f us",
             name, silent_at[x] / 1000.0, (silent_at[x] - cut_at) / 1000.0, low / 1000.0,
             (high + 2_000.0) / 1000.0);
    if (low < 0.0) tb_error($sformatf("%s: no frame that makes it silent was sent to it", name));
    else if (silent_at[x] < low - 100.0 || silent_at[x] > high + 2_000.0)
      tb_error($sformatf("%s silent at %.3f us, outside %.3f to %.3f us", name,
                         silent_at[x] / 1000.0, low / 1000.0, (high + 2_000.0) / 1000.0));
  end

  // the ring opens on the reports of the silent ends
  case_wait_state(0, CaseOpen, 400.0, "after the outage", at);
  case_expect_ports(0, CaseForwarding, CaseForwarding, "after the opening");
  silent_wait_change(cut_at, 1, 50.0, "after the opening", opening);
  if (opening == null) return;
  report = report_at_manager(Cable, cut_at, opening.at);
  if (report == null)
    tb_error("no link-down report of an end of the cable reached S0 before it opened");
  else
    $display("ring_silent: S%0d reported at %.3f us, S0 opened with change %0d at %.3f us, %.3f us after the outage",
             watch.home_of(report.origin), report.sfd / 1000.0, opening.seq, opening.at / 1000.0,
             (opening.at - cut_at) / 1000.0);

  // still silent, and the ring still open, when the cable comes back
  case_wait_until(opening.at + OpenToRepair - 5_000.0);
  case_expect_state(0, CaseOpen, "before the repair");
  for (int x = 0; x < 2; x++) begin
    string expected = "silent";
    if (!expect_silent[x]) expected = "not silent";
    case_status(ends_sw[x], status);
    if (status[StatusSilent + ends_port[x]] != expect_silent[x] ||
        status[RingStatusHeld + ends_port[x]] != 1'b0)
      tb_error($sformatf("S%0d RegRingStatus 0x%03h before the repair, port %0d expected %s and not held",
                         ends_sw[x], status[8:0], ends_port[x], expected));
  end
  ring.engine_ports(0);
  ring.set_cable(Cable, 1, 1);
  ring.set_silent(Cable, expect_silent[0], expect_silent[1]);
  case_expect_model_ports("before the repair");

  // repair, and a broadcast from every station at once
  case_wait_until(opening.at + OpenToRepair);
  repaired_at = $realtime;
  if (mode == SilentBitErrors) cable[Cable].flip_requests.delete();
  else restore_ring_cable(Cable);
  if (!phy[Cable][1].link || !phy[ends_sw[1]][0].link)
    tb_error("a link of the cable dropped during the outage");
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++)
      inject(s, l + 2, lrs_frame::build(BroadcastMac, station_mac(s, l + 2), 64));
  $display("ring_silent: cable repaired and 8 broadcasts sent at %.3f us", repaired_at / 1000.0);

  // a silent end comes back held
  for (int x = 0; x < 2; x++) silent_at[x] = expect_silent[x] ? -1.0 : 0.0;
  limit = repaired_at + 60_000.0;
  while ($realtime < limit && (silent_at[0] < 0.0 || silent_at[1] < 0.0)) begin
    for (int x = 0; x < 2; x++) begin
      if (silent_at[x] >= 0.0) continue;
      case_status(ends_sw[x], status);
      if (status[StatusSilent + ends_port[x]]) continue;
      silent_at[x] = $realtime;
      if (status[RingStatusHeld + ends_port[x]] != 1'b1)
        tb_error($sformatf("S%0d port %0d left silence without being held (RegRingStatus 0x%03h)",
                           ends_sw[x], ends_port[x], status[8:0]));
      else
        $display("ring_silent: S%0d port %0d held at %.3f us, %.3f us after the repair",
                 ends_sw[x], ends_port[x], $realtime / 1000.0, ($realtime - repaired_at) / 1000.0);
    end
    wait_us(1.0);
  end
  for (int x = 0; x < 2; x++)
    if (silent_at[x] < 0.0)
      tb_error($sformatf("S%0d port %0d still silent %.0f us after the repair", ends_sw[x],
                         ends_port[x], (limit - repaired_at) / 1000.0));

  // the manager closes and the held ends are released
  case_wait_state(0, CaseClosed, 1_000.0, "after the repair", at);
  silent_wait_change(repaired_at, 0, 50.0, "after the ring closed", closing);
  limit = $realtime + 500_000.0;
  do begin
    bit held = 0;
    for (int x = 0; x < 2; x++) begin
      case_status(ends_sw[x], status);
      held |= status[RingStatusHeld + ends_port[x]];
    end
    if (!held) break;
    wait_us(2.0);
  end while ($realtime < limit);
  for (int x = 0; x < 2; x++) begin
    case_status(ends_sw[x], status);
    if (status[RingStatusHeld + ends_port[x]] || status[StatusSilent + ends_port[x]])
      tb_error($sformatf("S%0d port %0d still held or silent after the ring closed (RegRingStatus 0x%03h)",
                         ends_sw[x], ends_port[x], status[8:0]));
  end
  ring.set_silent(Cable, 0, 0);
  ring.engine_ports(1);
  ring.flush_ring_ports();
  case_expect_model_ports("after the ring closed");
  if (closing != null)
    $display("ring_silent: S0 closed with change %0d at %.3f us, %.3f us after the repair",
             closing.seq, closing.at / 1000.0, (closing.at - repaired_at) / 1000.0);
  wait_delivered(500_000.0);

  // one opening and one closing, each sent R times
  wait_us(270.0);
  case_cnt_is(0, RCNT_OPENED, opened_before + 1, "after the outage and the repair");
  case_cnt_is(0, RCNT_CLOSED, closed_before + 1, "after the outage and the repair");
  silent_check_copies(opening, closing == null ? -1.0 : closing.at, "opening change");
  if (closing != null) silent_check_copies(closing, -1.0, "closing change");

  // the silent ends were Disabled at the register view of the port watcher
  for (int x = 0; x < 2; x++)
    if (case_seen(ends_sw[x], ends_port[x], CaseDisabled, cut_at) < 0.0)
      tb_error($sformatf("S%0d port %0d was never seen Disabled after the outage", ends_sw[x],
                         ends_port[x]));

  rule_end_probes();
endtask

// dispatch

function automatic bit rule_test(string name);
  return name inside {"ring_change_window", "ring_report_repeats", "ring_miss_saturate",
                      "ring_restart", "ring_enable_block", "ring_one_way_own_port",
                      "ring_both_return", "ring_window_hold", "ring_test_stops_reports",
                      "ring_disable_pending", "ring_restart_stale", "ring_silent_repair",
                      "ring_silent_errors", "ring_silent_one_way"};
endfunction

task automatic run_rule_test(string name);
  int budget_us;
  case (name)
    "ring_change_window": budget_us = 2_500;
    "ring_report_repeats": budget_us = 3_200;
    "ring_miss_saturate": budget_us = 3_000;
    "ring_disable_pending": budget_us = 4_000;
    default: budget_us = 3_000;
  endcase
  case_begin(budget_us);
  learn_ring();
  case (name)
    "ring_change_window": test_ring_change_window();
    "ring_report_repeats": test_ring_report_repeats();
    "ring_miss_saturate": test_ring_miss_saturate();
    "ring_restart": test_ring_restart();
    "ring_enable_block": test_ring_enable_block();
    "ring_one_way_own_port": test_ring_one_way_own_port();
    "ring_both_return": test_ring_both_return();
    "ring_window_hold": test_ring_window_hold();
    "ring_test_stops_reports": test_ring_test_stops_reports();
    "ring_disable_pending": test_ring_disable_pending();
    "ring_restart_stale": test_ring_restart_stale();
    "ring_silent_repair": test_ring_silent(SilentNoFrames);
    "ring_silent_errors": test_ring_silent(SilentBitErrors);
    "ring_silent_one_way": test_ring_silent(SilentOneWay);
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
