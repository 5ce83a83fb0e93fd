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
task automatic model_end_probes();
  bit cut[NumSwitches];
  bit usable[NumSwitches];
  foreach (cut[k]) cut[k] = 0;
  case_all_usable(usable);
  usable[0] = 0;
  case_settle_model(1, cut);
  case_expect_model_ports("at the end");
  case_probe_all(usable, "at the end");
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
// on its way into S1, so S1 does not purge, and the multicast reaches S0 again after the window
// has closed. S3's end of cable 3 falls silent about 30 us after the cut, and its link-down
// report purges S1 about 15 us later. The window closes about 27 us after the cut, so the
// broadcast ends about 23 us after the cut and the multicast follows the test frame that waited
// behind it. The specification accepts this one returned copy, so the scoreboard takes one second
// copy at each of S0's own sinks between the cut and the first frame that purges S1, and every
// other second copy, at S0 after that or at any other switch, fails the duplicate checks of the
// stations. S0's CPU filters the group, so the copy shows at its two stations only.
task automatic test_ring_model_lost_change();
  localparam realtime ReturnMargin = 20_000.0;
  // long enough to hold the multicast, short enough to pass between two test frames
  localparam int BigLen = 1250;
  case_sent last;
  lrs_frame big, probe;
  realtime sent, latency, round_at, cut_at, purge_at, report_at, at;
  int copies, spoiled, topo_seq, at_source, at_neighbour;
  string own_sinks[$];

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
  for (int p = 2; p < 5; p++) own_sinks.push_back(env[0].sink_name[p]);
  sb.return_begin(own_sinks, cut_at);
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
  if (purge_at < 0.0) begin
    tb_error("S0 sent nothing after its spoiled opening change that purges S1");
    sb.return_end(cut_at);
  end else begin
    // A copy that S1 had handed to its MAC before the purge still reaches S0's stations after
    // the store and forward of one 64-byte frame at each end.
    sb.return_end(purge_at + ReturnMargin);
  end

  // one copy leaves S1 again before the purge, none after
  copies = model_copies(1, 0, probe.uid, cut_at);
  at_source = station[0][0].count(probe.uid);
  at_neighbour = station[0][1].count(probe.uid);
  $display("ring_model_lost_change: multicast %0d sent again %0d times by S1, %0d copies at its source and %0d at S0's station 3, %0d returned copies taken, purge at %0.2f us",
           probe.uid, copies, at_source, at_neighbour, sb.returns_taken, purge_at / 1000.0);
  if (copies != 1)
    tb_error($sformatf("S1 sent the queued multicast %0d times after the cut, expected the one queued copy",
                       copies));
  if (purge_at >= 0.0 && model_copies(1, 0, probe.uid, purge_at) != 0)
    tb_error("S1 sent the multicast after the frame that purged it");
  if (at_source != 1 || at_neighbour != 2)
    tb_error($sformatf("the returned multicast reached S0's stations %0d and %0d times, expected once at its source and twice at station 3, so the case was not reached",
                       at_source, at_neighbour));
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

// 4. S = 500 us. S0 is disabled and cable 2 flaps, so S2 and S3 hold their ports and repeat
// link-down reports that carry the sequences seen before the restart. S0 is enabled again
// 600 us after the disable, just before the second copies, which arrive before any round has
// returned. The third copies follow the return, and the clients send them with the restart
// frame's sequences, the test sequence one less. All four copies are stale and the ring stays
// closed. The link-up reports then close it with a change that releases the held ports.
task automatic test_ring_model_restart_reports();
  realtime disabled_at, cut_at, enabled_at, first_report, at;
  case_sent report, restart_frame;
  int unsigned received_before, stale_before, opened_before;
  int unsigned received_after, stale_after, opened_after;

  enable_ring_engine(100, 3, 3, 500, 16);
  wait_ring_state(0, CaseClosed, 20_000.0);
  case_wait_cnt(0, RCNT_TEST_RETURNED, 2, 200.0, "after the enable", at);
  case_watch_start();
  sb.change_begin();

  env[0].write(RegRingCtrl, 32'h0);
  disabled_at = $realtime;
  wait_us(110.0);
  cut_at = $realtime;
  case_cut(2, 0.0, 0.0);
  wait_us(10.0);
  restore_ring_cable(2);
  report = null;
  while (report == null && $realtime < cut_at + 50_000.0) begin
    wait_us(1.0);
    report = case_first(3, 1, CaseDown, 3, cut_at);
  end
  if (report == null) begin
    tb_error("S3 sent no link-down report for cable 2");
    return;
  end
  first_report = report.at;

  case_wait_until(first_report + 494_000.0);
  if ($realtime - disabled_at < 600_000.0) case_wait_until(disabled_at + 600_000.0);
  case_get_cnt(0, RCNT_DOWN_RECEIVED, received_before);
  case_get_cnt(0, RCNT_STALE_REPORT, stale_before);
  case_get_cnt(0, RCNT_OPENED, opened_before);
  env[0].write(RegRingCtrl, 32'h1);
  enabled_at = $realtime;

  case_wait_until(first_report + 1_060_000.0);
  case_get_cnt(0, RCNT_DOWN_RECEIVED, received_after);
  case_get_cnt(0, RCNT_STALE_REPORT, stale_after);
  case_get_cnt(0, RCNT_OPENED, opened_after);
  $display("ring_model_restart_reports: first report at %0.2f us, enabled at %0.2f us, %0d reports received and %0d stale since",
           first_report / 1000.0, enabled_at / 1000.0, received_after - received_before,
           stale_after - stale_before);
  if (received_after - received_before != 4)
    tb_error($sformatf("S0 received %0d link-down reports after the enable, expected the second and third copies of S2 and S3",
                       received_after - received_before));
  if (stale_after - stale_before != received_after - received_before)
    tb_error($sformatf("S0 took %0d of %0d link-down reports after the enable as stale",
                       stale_after - stale_before, received_after - received_before));
  if (opened_after != opened_before) tb_error("S0 opened on a report written before its restart");
  case_expect_state(0, CaseClosed, "after the third copies");
  case_expect_ports(0, CaseForwarding, CaseBlocking, "after the third copies");

  // The second copies must reach S0 before round 1 is back both ways, or the restart rule is
  // not what made them stale.
  begin
    case_sent round_back[2], second[2];
    realtime back_at, report_at;
    round_back[0] = case_first(1, 0, CaseTest, 0, enabled_at);
    round_back[1] = case_first(3, 1, CaseTest, 0, enabled_at);
    second[0] = case_first(1, 0, CaseDown, 2, enabled_at);
    second[1] = case_first(3, 1, CaseDown, 3, enabled_at);
    if (round_back[0] == null || round_back[1] == null || second[0] == null || second[1] == null) begin
      tb_error("the first round or the second reports after the enable are missing at the pins");
    end else begin
      back_at = rule_arrival(1, 0, round_back[0].at);
      if (rule_arrival(3, 1, round_back[1].at) > back_at) back_at = rule_arrival(3, 1, round_back[1].at);
      report_at = rule_arrival(1, 0, second[0].at);
      if (rule_arrival(3, 1, second[1].at) < report_at) report_at = rule_arrival(3, 1, second[1].at);
      $display("ring_model_restart_reports: first second copy reaches S0 at %0.2f us, round %0d back both ways at %0.2f us",
               report_at / 1000.0, round_back[0].seq, back_at / 1000.0);
      if (report_at >= back_at)
        tb_error("no second report reached S0 before its first round was back, so the case was not reached");
    end
  end

  // third copies carry the last restart frame's sequences, the test sequence one less
  restart_frame = null;
  foreach (case_log[0][0].frames[i]) begin
    case_sent entry = case_log[0][0].frames[i];
    if (entry.ring && entry.kind == CaseTest && entry.at >= enabled_at &&
        entry.at < first_report + 900_000.0 && entry.flags[FlagRestart])
      restart_frame = entry;
  end
  if (restart_frame == null) tb_error("S0 sent no test frame with the restart flag");
  for (int x = 0; x < 2; x++) begin
    int sw = 2 + x;
    int port = x;  // the port away from cable 2
    case_sent copy = null;
    foreach (case_log[sw][port].frames[i]) begin
      case_sent entry = case_log[sw][port].frames[i];
      if (case_match(entry, CaseDown, sw, first_report + 900_000.0, 0, 0) && copy == null)
        copy = entry;
    end
    if (copy == null) begin
      tb_error($sformatf("S%0d sent no third link-down report", sw));
      continue;
    end
    if (restart_frame != null &&
        (copy.seq != ((restart_frame.seq - 1) & 16'hFFFF) || copy.topo != restart_frame.topo))
      tb_error($sformatf("S%0d's third report carries sequences %0d and %0d, expected %0d and %0d",
                         sw, copy.seq, copy.topo, (restart_frame.seq - 1) & 16'hFFFF,
                         restart_frame.topo));
  end

  model_expect_released(2, 600.0, "after the link-up reports");
  model_expect_released(3, 600.0, "after the link-up reports");
  case_settle(1_500.0, "after the release");
  case_cnt_is(0, RCNT_OPENED, opened_before, "at the end");
  sb.change_end();
  model_end_probes();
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
