// Counterexamples of the protocol model, replayed on the four-switch ring

// The model's ring M-C1-C2-C3 is S0-S3-S2-S1 here: S0's primary (port 0) faces S3 over cable 3
// and its secondary (port 1) faces S1 over cable 0.

localparam realtime ModelTaggedNs = 1522 * 80.0;  // SFD to last bit of a 1522-byte frame
localparam mac_t ModelGroup = 48'h01_00_5E_00_00_22;  // outside every CPU's multicast filter

// helpers

// SFD of a data frame on a ring port, or -1. The id is read after a VLAN tag too, which the
// port logs of the corner cases do not do.
function automatic realtime model_sfd(int sw, int port, longint uid, realtime since = 0.0);
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    int header;
    if (rec.sw != sw || rec.port != port || rec.sfd < since || rec.frame.size() < 24) continue;
    header = (get_be(rec.frame.data, 12, 2) == 64'(VlanEtype)) ? 18 : 14;
    if (get_be(rec.frame.data, header, 2) == 64'(PayloadMagic) &&
        longint'(get_be(rec.frame.data, header + 2, 4)) == uid)
      return rec.sfd;
  end
  return -1.0;
endfunction

// good copies of a data frame sent on a ring port since a time
function automatic int model_copies(int sw, int port, longint uid, realtime since = 0.0);
  int count = 0;
  foreach (case_log[sw][port].frames[i])
    if (case_log[sw][port].frames[i].uid == uid && case_log[sw][port].frames[i].good &&
        case_log[sw][port].frames[i].at >= since)
      count++;
  return count;
endfunction

// A frame cut short by the switch on a ring port between two times, other than a data frame
function automatic bit model_cut_seen(int sw, int port, realtime from, realtime to);
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (entry.aborted && entry.uid < 0 && entry.at >= from && entry.at <= to) return 1;
  end
  return 0;
endfunction

task automatic model_wait_held(int sw, int port, real timeout_us, string when, output realtime at);
  logic [31:0] status;
  realtime limit = $realtime + timeout_us * 1000.0;
  at = -1.0;
  do begin
    case_status(sw, status);
    if (status[RingStatusHeld+port]) begin
      at = $realtime;
      return;
    end
    wait_us(1.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d does not hold port %0d within %0.0f us %s", sw, port, timeout_us, when));
endtask

task automatic model_expect_released(int sw, real timeout_us, string when);
  logic [31:0] status;
  realtime limit = $realtime + timeout_us * 1000.0;
  do begin
    case_status(sw, status);
    if (status[RingStatusHeld+:RingStatusHeldW] == 0) return;
    wait_us(2.0);
  end while ($realtime < limit);
  tb_error($sformatf("S%0d still holds a ring port %s (RegRingStatus 0x%02h)", sw, when,
                     status[7:0]));
endtask

// The ring closed and intact: model ports, and a broadcast from every switch
task automatic model_end_probes(real quiet_us = 160.0);
  bit cut[NumSwitches];
  bit usable[NumSwitches];
  foreach (cut[k]) cut[k] = 0;
  case_all_usable(usable);
  usable[0] = 0;
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  case_probe_all(usable, "at the end", quiet_us);
endtask

// 1. Round k's test frames wait behind 1522-byte frames on S3's port 0 and S1's port 1, both
// towards S2, and are still being handed to the MAC when round k + 1's urgent frames reach
// those ports. The urgent frames must cut them, so S2 receives two cut frames, S3 and S1 count
// a discard each, round k + 1 returns in both directions and the ring stays closed. The data
// frames are timed from the latency measured with a first pair, and each attempt moves the
// instant until both cuts are seen. An idle ring port sends a continuity frame every 12 us, and a
// frame that finds one being sent waits for it, up to a 64-byte frame time. That moves the data
// frames' ends and round k + 1's urgent frames by up to about 7 us from attempt to attempt, so
// the instants cover 15 us.
task automatic test_ring_model_test_cut();
  localparam int Attempts = 10;
  realtime offsets[Attempts] = '{3_000.0, 9_000.0, 1_500.0, 6_000.0, 12_000.0, 4_500.0, -1_500.0,
                                 7_500.0, 10_500.0, 0.0};
  int sides[2][2] = '{'{3, 0}, '{1, 1}};  // switch and port of each late frame
  realtime latency[2];
  bit reached = 0;

  case_watch_start();

  // latency from injection at the station to the SFD on the ring port
  begin
    lrs_frame frames[2];
    realtime sent = $realtime;
    for (int x = 0; x < 2; x++) begin
      frames[x] = lrs_frame::build(station_mac(2, 2), station_mac(sides[x][0], 2), 1522, 0, 1);
      inject(sides[x][0], 2, frames[x]);
    end
    wait_us(300.0);
    for (int x = 0; x < 2; x++) begin
      latency[x] = model_sfd(sides[x][0], sides[x][1], frames[x].uid, sent) - sent;
      if (latency[x] < 0.0) begin
        tb_error($sformatf("S%0d sent no copy of the first 1522-byte frame on port %0d",
                           sides[x][0], sides[x][1]));
        return;
      end
      $display("ring_model_test_cut: S%0d.%0d latency %0.2f us", sides[x][0], sides[x][1],
               latency[x] / 1000.0);
    end
    wait_us(200.0);
  end

  for (int attempt = 0; attempt < Attempts && !reached; attempt++) begin
    case_sent last;
    lrs_frame frames[2];
    realtime urgent_at, data_end, start_at[2];
    int seq;
    int unsigned before_s2[2], after_s2[2], before_discard[2], after_discard[2];
    int unsigned returned_before, returned_after, lost_before, lost_after, late_before, late_after;
    int unsigned opened_before, opened_after;
    bit cut[2];
    case_sent urgent;

    // round k starts two rounds after the one just seen, round k + 1 three
    case_next_round(0, last);
    seq = last.seq + 2;
    urgent_at = last.at + 300_000.0;
    data_end = urgent_at + offsets[attempt];
    for (int x = 0; x < 2; x++) begin
      frames[x] = lrs_frame::build(station_mac(2, 2), station_mac(sides[x][0], 2), 1522, 0, 1);
      start_at[x] = data_end - ModelTaggedNs - latency[x];
    end
    if (start_at[0] < start_at[1]) begin
      case_wait_until(start_at[0]);
      inject(sides[0][0], 2, frames[0]);
      case_wait_until(start_at[1]);
      inject(sides[1][0], 2, frames[1]);
    end else begin
      case_wait_until(start_at[1]);
      inject(sides[1][0], 2, frames[1]);
      case_wait_until(start_at[0]);
      inject(sides[0][0], 2, frames[0]);
    end

    // counts between the return of round k - 1 and the start of round k
    case_wait_until(urgent_at - 120_000.0);
    for (int x = 0; x < 2; x++) begin
      int unsigned aborted, runts;
      case_mac_cnt(2, 1 - x, lrs_pkg::MAC_CNT_ABORTED, aborted);
      case_mac_cnt(2, 1 - x, lrs_pkg::MAC_CNT_RUNT, runts);
      before_s2[x] = aborted + runts;
      case_port_cnt(sides[x][0], sides[x][1], PortCntDiscard, before_discard[x]);
    end
    case_get_cnt(0, RCNT_TEST_RETURNED, returned_before);
    case_get_cnt(0, RCNT_TEST_LOST, lost_before);
    case_get_cnt(0, RCNT_TEST_LATE, late_before);
    case_get_cnt(0, RCNT_OPENED, opened_before);

    // round k + 1 is urgent and ends 60 us after it starts
    case_wait_until(urgent_at + 80_000.0);
    for (int x = 0; x < 2; x++) begin
      int unsigned aborted, runts;
      case_mac_cnt(2, 1 - x, lrs_pkg::MAC_CNT_ABORTED, aborted);
      case_mac_cnt(2, 1 - x, lrs_pkg::MAC_CNT_RUNT, runts);
      after_s2[x] = aborted + runts;
      case_port_cnt(sides[x][0], sides[x][1], PortCntDiscard, after_discard[x]);
      cut[x] = model_cut_seen(sides[x][0], sides[x][1], data_end - 2_000.0, urgent_at + 30_000.0);
    end
    case_get_cnt(0, RCNT_TEST_RETURNED, returned_after);
    case_get_cnt(0, RCNT_TEST_LOST, lost_after);
    case_get_cnt(0, RCNT_TEST_LATE, late_after);
    case_get_cnt(0, RCNT_OPENED, opened_after);
    $display("ring_model_test_cut: attempt %0d, data ends %0.2f us after round %0d starts, cut on S3.0 %0d and S1.1 %0d, discards %0d and %0d, S2 cut frames %0d and %0d",
             attempt, offsets[attempt] / 1000.0, seq + 1, cut[0], cut[1],
             after_discard[0] - before_discard[0], after_discard[1] - before_discard[1],
             after_s2[0] - before_s2[0], after_s2[1] - before_s2[1]);

    if (opened_after != opened_before)
      tb_error($sformatf("attempt %0d: S0 opened the intact ring", attempt));
    case_expect_state(0, CaseClosed, $sformatf("after attempt %0d", attempt));
    case_expect_ports(0, CaseForwarding, CaseBlocking, $sformatf("after attempt %0d", attempt));
    if (!cut[0] || !cut[1]) continue;
    reached = 1;

    // both late frames were being handed over when the urgent ones arrived
    urgent = case_test_frame(0, 0, seq + 1);
    if (urgent == null || !urgent.flags[FlagUrgent])
      tb_error($sformatf("round %0d after the late round %0d is not urgent", seq + 1, seq));
    for (int x = 0; x < 2; x++) begin
      int sw = sides[x][0];
      int port = sides[x][1];
      if (case_relayed(sw, port, CaseTest, switch_mac(0), seq) != 0)
        tb_error($sformatf("S%0d port %0d sent round %0d whole although round %0d cut it", sw,
                           port, seq, seq + 1));
      if (case_relayed(sw, port, CaseTest, switch_mac(0), seq + 1) != 1)
        tb_error($sformatf("S%0d port %0d relayed urgent round %0d %0d times", sw, port, seq + 1,
                           case_relayed(sw, port, CaseTest, switch_mac(0), seq + 1)));
      if (after_discard[x] - before_discard[x] != 1)
        tb_error($sformatf("S%0d port %0d counted %0d discards, expected the one cut test frame",
                           sw, port, after_discard[x] - before_discard[x]));
      if (after_s2[x] - before_s2[x] != 1)
        tb_error($sformatf("S2 port %0d counted %0d aborted or runt frames, expected the one cut test frame",
                           1 - x, after_s2[x] - before_s2[x]));
    end
    if (lost_after - lost_before != 2)
      tb_error($sformatf("S0 counted %0d lost test frames over rounds %0d and %0d, expected round %0d's two",
                         lost_after - lost_before, seq, seq + 1, seq));
    if (returned_after - returned_before != 2)
      tb_error($sformatf("S0 counted %0d returns over rounds %0d and %0d, expected round %0d's two",
                         returned_after - returned_before, seq, seq + 1, seq + 1));
    if (late_after != late_before)
      tb_error($sformatf("S0 counted %0d late test frames, but the late ones were cut",
                         late_after - late_before));
  end
  if (!reached)
    tb_error($sformatf("in %0d attempts no late test frame was cut on both S3.0 and S1.1", Attempts));
  case_data_quiet(1_000.0);
  case_cnt_is(0, RCNT_OPENED, 0, "at the end");
  model_end_probes();
endtask

// 2. A multicast from S0's station 2 waits on S1's port 0 towards S0's secondary behind a
// long broadcast when cable 3 is cut at S0's end only. The first opening change is spoiled
// on its way into S1, so S1 does not purge, and it sends the multicast towards S0 once more.
// S3's end of cable 3 falls silent about 30 us after the cut, and its link-down report purges S1
// about 15 us later, but S1 takes the opening's sequence only from the repeat or a test frame
// that carries it. The broadcast ends about 23 us after the cut and the multicast follows the
// test frame that waited behind it, after W alone would have closed the window. S0's window on
// port 1 waits until S1 shows the new sequence, so S0 drops the returned copy there. S0's CPU
// filters the group, so the multicast shows at S0's two stations only: once at station 3 and
// never at its source.
task automatic test_ring_model_lost_change();
  // long enough to hold the multicast, short enough to pass between two test frames
  localparam int BigLen = 1250;
  case_sent last;
  lrs_frame big, probe;
  realtime sent, latency, round_at, cut_at, purge_at, report_at, at;
  int copies, spoiled, topo_seq, at_source, at_neighbour;

  case_watch_start();

  // latency from injection at S1's station to the SFD on S1's port 0
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), BigLen);
  sent = $realtime;
  inject(1, 2, big);
  wait_us(300.0);
  latency = model_sfd(1, 0, big.uid, sent) - sent;
  if (latency < 0.0) begin
    tb_error("S1 sent no copy of the first long broadcast on port 0");
    return;
  end
  wait_us(150.0);

  // The broadcast is ready on S1's port 0 while the test frame of round r - 1 is being sent
  // there, about 70 us before round r, so it follows that frame at once and no continuity frame
  // can delay it. It ends about 34 us into round r. The multicast crosses cable 3 30 us before
  // the round starts, and the cut falls 10 us into round r, once its test frame has crossed
  // cable 3.
  case_next_round(0, last);
  round_at = last.at + 200_000.0;
  big = lrs_frame::build(BroadcastMac, station_mac(1, 2), BigLen);
  probe = lrs_frame::build(ModelGroup, station_mac(0, 2), 64);
  case_wait_until(round_at - 70_000.0 - latency);
  inject(1, 2, big);
  case_wait_until(round_at - 40_000.0);
  inject(0, 2, probe);
  case_wait_until(round_at + 10_000.0);
  if (model_sfd(1, 0, big.uid) < 0.0 && phy[1][0].tx_active !== 1'b1)
    tb_error("the long broadcast is not on S1's port 0 at the cut");
  sb.change_begin();
  case_spoil(1, 0, CaseChange, 1 << FlagOpen, 1 << FlagOpen, $realtime + 200_000.0, 1);
  cut_at = $realtime;
  case_cut(3, -1.0, 0.0);
  case_wait_state(0, CaseOpen, 50.0, "after cable 3 failed at S0's end", at);
  wait_us(300.0);

  // the first frame from S0's secondary that purges S1: the repeat, or a test frame carrying it
  spoiled = case_spoiled[1][0];
  if (spoiled != 1) tb_error($sformatf("%0d opening changes spoiled into S1, expected 1", spoiled));
  purge_at = -1.0;
  topo_seq = -1;
  foreach (case_log[0][1].frames[i]) begin
    case_sent entry = case_log[0][1].frames[i];
    if (!entry.ring || !entry.good || entry.at < cut_at) continue;
    if (entry.kind == CaseChange && topo_seq < 0) begin
      topo_seq = entry.seq;
      continue;
    end
    if (topo_seq >= 0 && ((entry.kind == CaseChange && entry.seq == topo_seq) ||
                          (entry.kind == CaseTest && entry.topo == topo_seq))) begin
      purge_at = rule_arrival(0, 1, entry.at) + 6_000.0;
      break;
    end
  end
  // S3's link-down report, relayed by S2, purges S1 too
  report_at = -1.0;
  foreach (case_log[2][0].frames[i]) begin
    case_sent entry = case_log[2][0].frames[i];
    if (entry.ring && entry.good && entry.kind == CaseDown && entry.origin == switch_mac(3) &&
        entry.at >= cut_at && report_at < 0.0)
      report_at = rule_arrival(2, 0, entry.at) + 6_000.0;
  end
  if (report_at < 0.0) tb_error("S2 relayed no link-down report of S3 towards S1 after the cut");
  else if (purge_at < 0.0 || report_at < purge_at) purge_at = report_at;
  if (purge_at < 0.0) tb_error("S0 sent nothing after its spoiled opening change that purges S1");

  // one copy leaves S1 again before the purge, none after
  copies = model_copies(1, 0, probe.uid, cut_at);
  at_source = station[0][0].count(probe.uid);
  at_neighbour = station[0][1].count(probe.uid);
  $display("ring_model_lost_change: multicast %0d sent again %0d times by S1, %0d copies at its source and %0d at S0's station 3, purge at %0.2f us",
           probe.uid, copies, at_source, at_neighbour, purge_at / 1000.0);
  if (copies != 1)
    tb_error($sformatf("S1 sent the queued multicast %0d times after the cut, expected the one queued copy",
                       copies));
  if (purge_at >= 0.0 && model_copies(1, 0, probe.uid, purge_at) != 0)
    tb_error("S1 sent the multicast after the frame that purged it");
  if (at_source != 0 || at_neighbour != 1)
    tb_error($sformatf("the multicast reached S0's stations %0d and %0d times, expected never at its source and once at station 3",
                       at_source, at_neighbour));
  begin
    int unsigned drops;
    case_get_cnt(0, RCNT_WINDOW_DROP, drops);
    if (copies == 1 && drops == 0)
      tb_error("S0 counts no window drop, though S1 sent the queued multicast into its secondary after the cut");
  end
  if (cpu[0].count(probe.uid) != 0) tb_error("S0's CPU received the filtered multicast");

  // repair
  restore_ring_cable(3);
  case_wait_state(0, CaseClosed, 800.0, "after the repair", at);
  model_expect_released(3, 400.0, "after the repair");
  case_settle(1_000.0, "after the repair");
  sb.change_end();
  if (station[0][0].count(probe.uid) != at_source || station[0][1].count(probe.uid) != at_neighbour)
    tb_error("the multicast reached S0's stations again after the purge");
  case_check_spoiled(1, 0, spoiled);
  model_end_probes();
endtask

// 3. Cable 3 flaps with S0 disabled after its opening, so S3 holds its port 1. A disabled S0
// sends nothing, so S3's port 1 and S1's port 0 fall silent 30 us later and S3's port stops
// being held. S0 is enabled again 600 us after the disable. Its first frames bring S3's port
// back held, and the flagged continuity frames that still reach S0 after the enable make its
// own ports silent, so it opens once. Its restart frames must not release S3's port: only the
// closing change that follows S3's link-up report does.
task automatic test_ring_model_restart_hold();
  realtime disabled_at, enabled_at, held_at, released_at, at;
  case_sent closing;
  int unsigned opened;
  int flagged_after;
  logic [31:0] status;

  case_watch_start();
  sb.change_begin();
  case_cut(3, 0.0, 0.0);
  case_wait_state(0, CaseOpen, 50.0, "after cable 3 failed", at);
  wait_us(20.0);
  env[0].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  wait_us(30.0);
  restore_ring_cable(3);
  model_wait_held(3, 1, 50.0, "after cable 3 came back", held_at);
  case_wait_until(disabled_at + 600_000.0);
  case_expect_ports(3, CaseForwarding, CaseDisabled, "before the enable");
  case_status(3, status);
  if (status[8] !== 1'b1 || status[RingStatusHeld+1] !== 1'b0)
    tb_error($sformatf("S3 RegRingStatus 0x%03h before the enable, expected port 1 silent and not held",
                       status[8:0]));
  case_get_cnt(0, RCNT_OPENED, opened);
  env[0].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;

  case_wait_port(3, 1, CaseForwarding, 800.0, "after the enable", released_at);
  closing = case_first(0, 0, CaseChange, 0, enabled_at, 1 << FlagOpen, 0);
  if (closing == null) begin
    tb_error("S0 sent no closing change after the enable");
  end else begin
    realtime arrival = rule_arrival(0, 0, closing.at);
    $display("ring_model_restart_hold: held at %0.2f us, enabled at %0.2f us, closing change %0d reaches S3 at %0.2f us, released at %0.2f us",
             held_at / 1000.0, enabled_at / 1000.0, closing.seq, arrival / 1000.0,
             released_at / 1000.0);
    if (released_at >= 0.0 && (released_at < arrival || released_at > arrival + 20_000.0))
      tb_error($sformatf("S3 released port 1 at %0.2f us, not when the closing change reached it at %0.2f us",
                         released_at / 1000.0, arrival / 1000.0));
  end
  if (case_seen(3, 1, CaseForwarding, held_at) >= 0.0 && closing != null &&
      case_seen(3, 1, CaseForwarding, held_at) < closing.at)
    tb_error("S3's held port forwarded before S0 sent its closing change");
  case_expect_state(0, CaseClosed, "after the release");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after the release");

  // A flagged continuity frame from S1 or S3 that ends after the enable makes an S0 port silent,
  // and a manager with a port Disabled at its start opens at once
  flagged_after = 0;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.continuity && rec.good && !rec.lost && rec.flags[0] &&
        ((rec.sw == 1 && rec.port == 0) || (rec.sw == 3 && rec.port == 1)) &&
        watch.arrival(rec, 1) > enabled_at)
      flagged_after++;
  end
  case_cnt_is(0, RCNT_OPENED, opened + (flagged_after != 0), "after the enable");
  $display("ring_model_restart_hold: %0d flagged continuity frames reached S0 after the enable",
           flagged_after);
  case_settle(1_000.0, "after the release");
  sb.change_end();
  model_end_probes();
endtask

// 4. S = 500 us. S0 is disabled and cable 2 flaps 5 us later, before S0's neighbours find it
// silent, so S2 and S3 hold their ports and repeat link-down reports that carry the sequences
// seen before the restart. A disabled S0 sends nothing, so S3's port 1 and S1's port 0 fall
// silent about 30 us after the disable, and S3 and S1 repeat reports of that failure as well.
// S0 is enabled again 400 us after the disable with a restart hold of 500 us. The continuity
// frames of the held manager bring both neighbours back held, and it starts with quiet ports
// just before the second copies of the cable 2 reports, which reach it before its first round
// has returned. The third copies follow the return, and the clients send them with the restart
// frame's sequences, the test sequence one less. Every report that S0 receives after its start
// is stale and the ring stays closed. The link-up reports then close it with a change that
// releases the held ports.
localparam int ModelHoldUs = 500;
localparam realtime ModelEnableNs = 400_000.0;  // from the disable
localparam int ModelSpacingUs = 500;

// The closing change repeats every 500 us, and each copy reopens the drop windows, so the end
// probes wait for a quiet time longer than that spacing. A probe sent between two copies can
// otherwise end at S0 inside the window of the last one and be dropped there.
localparam real ModelQuietUs = ModelSpacingUs + 160.0;

typedef struct {
  int    origin;
  int    failed;   // port in byte 20
  int    sent_on;  // origin's ring port that sends it
  int    last_sw;  // the switch whose port hands it to S0
  int    last_port;
  string name;
} model_report_t;

// Good link-down reports of one failure that sw sent on port since a time
function automatic void model_reports(int sw, int port, model_report_t report, realtime since,
                                      ref case_sent found[$]);
  found.delete();
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (case_match(entry, CaseDown, report.origin, since, 0, 0) && entry.good &&
        entry.data.size() > 20 && entry.data[20] == 8'(report.failed))
      found.push_back(entry);
  end
endfunction

// End of a frame at the far switch, when the receiving engine can act on it
function automatic realtime model_frame_end(int sw, int port, case_sent entry);
  return rule_arrival(sw, port, entry.at) + (entry.data.size() + 12) * 80.0;
endfunction

task automatic test_ring_model_restart_reports();
  model_report_t reports[4] = '{
    '{origin: 3, failed: 0, sent_on: 1, last_sw: 3, last_port: 1, name: "S3's report of cable 2"},
    '{origin: 2, failed: 1, sent_on: 0, last_sw: 1, last_port: 0, name: "S2's report of cable 2"},
    '{origin: 3, failed: 1, sent_on: 0, last_sw: 1, last_port: 0, name: "S3's report of its silent port 1"},
    '{origin: 1, failed: 0, sent_on: 1, last_sw: 3, last_port: 1, name: "S1's report of its silent port 0"}
  };
  realtime disabled_at, cut_at, enabled_at, started_at, back_at, at;
  case_sent restart_frame, first_round[2];
  int unsigned at_enable[NumRingCnt], in_hold[NumRingCnt];
  int unsigned received_after, stale_after, opened_after;
  int expected_reports, early_old;
  logic [31:0] status;

  enable_ring_engine(100, 3, 3, ModelSpacingUs, 16);
  wait_ring_state(0, CaseClosed, 20_000.0);
  case_wait_cnt(0, RCNT_TEST_RETURNED, 2, 200.0, "after the enable", at);
  case_watch_start();
  sb.change_begin();

  env[0].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  env[0].write(RegRingHold, ModelHoldUs);
  case_wait_until(disabled_at + 5_000.0);
  cut_at = $realtime;
  case_cut(2, 0.0, 0.0);
  wait_us(10.0);
  restore_ring_cable(2);

  // both clients report cable 2 while S0's neighbours still hear it
  wait_us(60.0);
  for (int r = 0; r < 2; r++) begin
    case_sent found[$];
    model_reports(reports[r].origin, reports[r].sent_on, reports[r], cut_at, found);
    if (found.size() == 0) begin
      tb_error($sformatf("%s was not sent after the cut", reports[r].name));
      return;
    end
  end

  // S0's neighbours are silent while it is disabled
  case_wait_until(disabled_at + ModelEnableNs - 5_000.0);
  case_status(3, status);
  if (status[StatusSilent+1] !== 1'b1)
    tb_error($sformatf("S3 RegRingStatus 0x%03h before the enable, expected port 1 silent",
                       status[8:0]));
  case_status(1, status);
  if (status[StatusSilent] !== 1'b1)
    tb_error($sformatf("S1 RegRingStatus 0x%03h before the enable, expected port 0 silent",
                       status[8:0]));

  case_wait_until(disabled_at + ModelEnableNs);
  case_counts(0, at_enable);
  env[0].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;

  // The held manager sends only continuity frames and counts nothing. Its frames bring both
  // neighbours back, held.
  case_wait_until(disabled_at + (ModelHoldUs - 3) * 1000.0);
  case_status(0, status);
  if (status[8:0] !== 9'h040)
    tb_error($sformatf("S0 RegRingStatus 0x%03h %0.0f us after the disable, expected the hold (0x040)",
                       status[8:0], ($realtime - disabled_at) / 1000.0));
  case_counts(0, in_hold);
  for (int k = 0; k < NumRingCnt; k++) begin
    ring_cnt_e counter = ring_cnt_e'(k);
    if (in_hold[k] != at_enable[k])
      tb_error($sformatf("S0 ring counter %s went from %0d to %0d during the hold",
                         counter.name(), at_enable[k], in_hold[k]));
  end
  for (int p = 0; p < 2; p++)
    if (case_first(0, p, CaseTest, -1, enabled_at) != null ||
        case_first(0, p, CaseChange, -1, enabled_at) != null)
      tb_error($sformatf("S0 sent a test frame or topology change on port %0d during the hold", p));
  case_status(3, status);
  if (status[StatusSilent+:2] !== 2'b00 || status[RingStatusHeld+:RingStatusHeldW] !== 2'b11)
    tb_error($sformatf("S3 RegRingStatus 0x%03h at the end of the hold, expected both ports held and none silent",
                       status[8:0]));
  case_status(1, status);
  if (status[StatusSilent+:2] !== 2'b00 || status[RingStatusHeld+:RingStatusHeldW] !== 2'b01)
    tb_error($sformatf("S1 RegRingStatus 0x%03h at the end of the hold, expected port 0 held and none silent",
                       status[8:0]));
  case_status(2, status);
  if (status[StatusSilent+:2] !== 2'b00 || status[RingStatusHeld+:RingStatusHeldW] !== 2'b10)
    tb_error($sformatf("S2 RegRingStatus 0x%03h at the end of the hold, expected port 1 held and none silent",
                       status[8:0]));

  // the start, between 499 and 500 us after the disable
  started_at = -1.0;
  while (started_at < 0.0 && $realtime < disabled_at + (ModelHoldUs + 5) * 1000.0) begin
    case_status(0, status);
    if (!status[6]) started_at = $realtime;
    else wait_us(0.2);
  end
  if (started_at < 0.0) begin
    tb_error("S0 was still held 505 us after the disable");
    return;
  end
  if (started_at < disabled_at + (ModelHoldUs - 1) * 1000.0 ||
      started_at > disabled_at + (ModelHoldUs + 1.5) * 1000.0)
    tb_error($sformatf("S0 started %0.2f us after the disable, expected a hold of %0d us",
                       (started_at - disabled_at) / 1000.0, ModelHoldUs));

  case_wait_until(disabled_at + 1_200_000.0);
  case_get_cnt(0, RCNT_DOWN_RECEIVED, received_after);
  case_get_cnt(0, RCNT_STALE_REPORT, stale_after);
  case_get_cnt(0, RCNT_OPENED, opened_after);

  // round 1 back both ways
  first_round[0] = case_first(1, 0, CaseTest, 0, started_at);
  first_round[1] = case_first(3, 1, CaseTest, 0, started_at);
  back_at = -1.0;
  if (first_round[0] == null || first_round[1] == null) begin
    tb_error("the first round after the start is missing at the pins");
  end else begin
    back_at = model_frame_end(1, 0, first_round[0]);
    if (model_frame_end(3, 1, first_round[1]) > back_at)
      back_at = model_frame_end(3, 1, first_round[1]);
  end

  // Until round 1 is back, a report counts only if its test sequence lies between the first
  // round since the start that carried the locate flag and the current round, so the case needs
  // no such round before then.
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (back_at >= 0.0 && entry.at < back_at &&
        case_match(entry, CaseTest, 0, started_at, 1 << FlagLocate, 1 << FlagLocate))
      tb_error($sformatf("round %0d carried the locate flag before round 1 was back, so the case was not reached",
                         entry.seq));
  end

  // Every report that reaches S0 after its start counts as received and as stale. One that was
  // written before the restart and arrives before round 1 is back is the case of the model.
  expected_reports = 0;
  early_old = 0;
  foreach (reports[r]) begin
    case_sent written[$], handed[$];
    int late = 0;
    model_reports(reports[r].origin, reports[r].sent_on, reports[r], cut_at, written);
    model_reports(reports[r].last_sw, reports[r].last_port, reports[r], cut_at, handed);
    foreach (handed[i]) begin
      realtime end_at = model_frame_end(reports[r].last_sw, reports[r].last_port, handed[i]);
      bit old = written.size() != 0 && handed[i].seq == written[0].seq &&
                handed[i].topo == written[0].topo;
      if (end_at > started_at - 2_000.0 && end_at < started_at + 2_000.0)
        tb_error($sformatf("%s ends at S0 at %0.2f us, too close to the start at %0.2f us to be judged",
                           reports[r].name, end_at / 1000.0, started_at / 1000.0));
      if (end_at < started_at) continue;
      expected_reports++;
      late++;
      $display("ring_model_restart_reports: %s with sequences %0d and %0d reaches S0 at %0.2f us%s",
               reports[r].name, handed[i].seq, handed[i].topo, end_at / 1000.0,
               old ? ", written before the restart" : "");
      if (old && back_at >= 0.0 && end_at < back_at) early_old++;
    end
    // the two cable 2 reports reach S0 with their second and third copies
    if (r < 2 && late != 2)
      tb_error($sformatf("%0d copies of %s reached S0 after its start, expected the second and third",
                         late, reports[r].name));
  end
  $display("ring_model_restart_reports: disabled at %0.2f us, cut at %0.2f us, enabled at %0.2f us, started at %0.2f us, round 1 back both ways at %0.2f us, %0d reports received and %0d stale since",
           disabled_at / 1000.0, cut_at / 1000.0, enabled_at / 1000.0, started_at / 1000.0,
           back_at / 1000.0, received_after - at_enable[RCNT_DOWN_RECEIVED],
           stale_after - at_enable[RCNT_STALE_REPORT]);
  if (received_after - at_enable[RCNT_DOWN_RECEIVED] != expected_reports)
    tb_error($sformatf("S0 received %0d link-down reports after the enable, %0d reached it after its start at the pins",
                       received_after - at_enable[RCNT_DOWN_RECEIVED], expected_reports));
  if (stale_after - at_enable[RCNT_STALE_REPORT] != received_after - at_enable[RCNT_DOWN_RECEIVED])
    tb_error($sformatf("S0 took %0d of %0d link-down reports after the enable as stale",
                       stale_after - at_enable[RCNT_STALE_REPORT],
                       received_after - at_enable[RCNT_DOWN_RECEIVED]));
  if (early_old == 0)
    tb_error("no report written before the restart reached S0 between its start and the return of round 1, so the case was not reached");
  if (opened_after != at_enable[RCNT_OPENED]) tb_error("S0 opened the ring after its restart");
  case_expect_state(0, CaseClosed, "after the third copies");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after the third copies");

  // third copies carry the last restart frame's sequences, the test sequence one less
  restart_frame = null;
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (entry.ring && entry.kind == CaseTest && entry.at >= started_at &&
        entry.at < disabled_at + 900_000.0 && entry.flags[FlagRestart])
      restart_frame = entry;
  end
  if (restart_frame == null) tb_error("S0 sent no test frame with the restart flag");
  foreach (reports[r]) begin
    case_sent third[$];
    model_reports(reports[r].origin, reports[r].sent_on, reports[r], disabled_at + 900_000.0, third);
    if (third.size() == 0) begin
      tb_error($sformatf("no third copy of %s", reports[r].name));
      continue;
    end
    if (restart_frame != null &&
        (third[0].seq != ((restart_frame.seq - 1) & 16'hFFFF) || third[0].topo != restart_frame.topo))
      tb_error($sformatf("the third copy of %s carries sequences %0d and %0d, expected %0d and %0d",
                         reports[r].name, third[0].seq, third[0].topo,
                         (restart_frame.seq - 1) & 16'hFFFF, restart_frame.topo));
  end

  model_expect_released(1, 600.0, "after the link-up reports");
  model_expect_released(2, 600.0, "after the link-up reports");
  model_expect_released(3, 600.0, "after the link-up reports");
  case_settle(3_000.0, "after the release", ModelQuietUs);
  case_cnt_is(0, RCNT_OPENED, at_enable[RCNT_OPENED], "at the end");
  sb.change_end();
  model_end_probes(ModelQuietUs);
endtask

// dispatch

function automatic bit model_case_test(string name);
  return name inside {"ring_model_test_cut", "ring_model_lost_change", "ring_model_restart_hold",
                      "ring_model_restart_reports"};
endfunction

task automatic run_model_case_test(string name);
  case_begin(name == "ring_model_test_cut" ? 6_400 : 3_600);
  learn_ring();
  if (name != "ring_model_restart_reports") case_enable(100);
  case (name)
    "ring_model_test_cut": test_ring_model_test_cut();
    "ring_model_lost_change": test_ring_model_lost_change();
    "ring_model_restart_hold": test_ring_model_restart_hold();
    "ring_model_restart_reports": test_ring_model_restart_reports();
    default: ;
  endcase
  case_watch_stop();
  end_test();
endtask
