// Purges around closings and lost opening changes under full-size load, on tb_ring

// closings of a default run, +PURGE_CLOSINGS sets another count
localparam int PurgeClosings = 4;
// A frame handed to the MAC before a flush can still start this long after it, as in the ring
// checks
localparam realtime PurgeFlushMargin = 12_000.0;
localparam realtime PurgeChangeNs = 64 * 80.0;  // SFD to end of a ring-control frame
localparam realtime PurgeFlapNs = 5_000.0;
localparam realtime PurgeFullSizeSpan = 300_000.0;

typedef struct {
  int fail_sw;     // its ring port fail_port loses its link for 5 us
  int fail_port;
  int sw;          // receiver of the spoiled copy
  int port;
  bit line_moves;  // the open ring's line differs from the closed ring's
} purge_opening_t;

bit purge_traffic_on;
int purge_sent_from[NumSwitches][2];

// traffic

// Frames back to back at line rate, two in three unicast and the rest broadcast. With full_size
// set, seven in eight have 1518 bytes and the others 64 to 1518, because tail drop refuses a long
// frame while a short one still fits, so long frames must dominate for every ring port to carry
// them. Otherwise they have 64 to 600 bytes, so that a port starts frames often. The PHY never
// holds more than three, so the stations stop soon after the traffic is turned off. The unicast
// frames of S0 and S1 go to the stations of S3, so that while the ring is open most frames that
// reach S2's port 1 have crossed S0's secondary.
task automatic purge_line_rate(int sw, int port, bit full_size);
  lrs_rmii_phy source = phy[sw][port];
  while (purge_traffic_on) begin
    mac_t da = BroadcastMac;
    int length = full_size ? 1518 : $urandom_range(600, 64);
    if (source.pending.size() > 2) begin
      wait_us(4.0);
      continue;
    end
    if ($urandom_range(2) != 0)
      da = (sw < 2) ? station_mac(3, 2 + $urandom_range(1)) :
          station_mac((sw + 1 + $urandom_range(NumSwitches - 2)) % NumSwitches, 2 + $urandom_range(1));
    if (full_size) length = ($urandom_range(7) != 0) ? 1518 : $urandom_range(1518, 64);
    inject(sw, port, lrs_frame::build(da, station_mac(sw, port), length));
  end
endtask

// Broadcasts of 64 to 200 bytes from one station, about one every 40 us. They carry PCP 2, which
// the reset PCP map puts in queue 1, so they leave every ring port ahead of the long frames and
// are often in flight at a closing. In the queue of the long frames tail drop would also prefer
// them to the long ones.
task automatic purge_stream(int sw, int port);
  lrs_rmii_phy source = phy[sw][port];
  while (purge_traffic_on) begin
    if (source.pending.size() < 2)
      inject(sw, port, lrs_frame::build(BroadcastMac, station_mac(sw, port), $urandom_range(200, 64),
                                        0, 1, 3'd2));
    wait_us(30.0 + $urandom_range(20));
  end
endtask

// Port 2 of S0 and of S1 streams short broadcasts, every other station sends at line rate
task automatic purge_traffic_start(bit full_size);
  purge_traffic_on = 1;
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      automatic int sw = s;
      automatic int port = l + 2;
      purge_sent_from[s][l] = station[s][l].sent.size();
      fork
        if (sw < 2 && port == 2) purge_stream(sw, port);
        else purge_line_rate(sw, port, full_size);
      join_none
    end
endtask

// Stops the traffic and waits until every station has played what it was given and the ring has
// drained
task automatic purge_traffic_stop();
  realtime limit = $realtime + 1_000_000.0;
  bit busy = 1;
  purge_traffic_on = 0;
  wait_us(40.0);
  while (busy && $realtime < limit) begin
    busy = 0;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 2; p < 4; p++) busy |= phy[s][p].pending.size() > 0 || phy[s][p].playing;
    if (busy) wait_us(10.0);
  end
  if (busy) tb_error("the stations still had frames to play 1 ms after the traffic stopped");
  wait_ring_quiet();
endtask

// judging

// Frames that came back to the station that sent them, and frames a station or CPU received
// more than once, since the traffic started
task automatic purge_count_returns(output int own, output int repeated);
  own = 0;
  repeated = 0;
  for (int s = 0; s < NumSwitches; s++) begin
    for (int l = 0; l < 2; l++) begin
      lrs_station target = station[s][l];
      for (int i = purge_sent_from[s][l]; i < target.sent.size(); i++)
        if (target.count(target.sent[i].uid) != 0) own++;
      foreach (target.seen[uid]) if (target.seen[uid] > 1) repeated++;
    end
    begin
      lrs_station target = cpu[s];
      foreach (target.seen[uid]) if (target.seen[uid] > 1) repeated++;
    end
  end
endtask

task automatic purge_expect_no_returns(string when);
  int own, repeated;
  purge_count_returns(own, repeated);
  if (own != 0)
    tb_error($sformatf("%0d frames came back to the station that sent them %s", own, when));
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++)
      for (int i = purge_sent_from[s][l]; i < station[s][l].sent.size(); i++)
        if (station[s][l].count(station[s][l].sent[i].uid) != 0)
          watch.trace(longint'(station[s][l].sent[i].uid));
  if (repeated != 0)
    tb_error($sformatf("%0d frames reached a station or CPU more than once %s", repeated, when));
endtask

// Arrival at the far switch of the end of a ring-control frame sent at sfd
function automatic realtime purge_change_end(int sw, int port, realtime sfd);
  return rule_arrival(sw, port, sfd) + PurgeChangeNs;
endfunction

// First frame that sw sent on port after since by which it shows topology-change sequence seq or
// a newer one to its neighbour: a continuity frame or topology change (bytes 16 and 17) or a test
// frame (bytes 18 and 19)
function automatic lrs_wire_record purge_first_show(int sw, int port, int seq, realtime since);
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    int shown;
    if (rec.sw != sw || rec.port != port || !rec.ring || !rec.good || rec.sfd < since) continue;
    if (rec.continuity || rec.kind == RING_TOPO) shown = rec.seq;
    else if (rec.kind == RING_TEST) shown = rec.topo_seq;
    else continue;
    if (shown == seq || watch.newer16(shown, seq)) return rec;
  end
  return null;
endfunction

// Whether a data frame went toward S0's secondary, or left S0 through it, between two times
function automatic bit purge_crossed_secondary(longint uid, realtime from, realtime to);
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.id == uid && rec.good && ((rec.sw == 0 && rec.port == 1) || (rec.sw == 1 && rec.port == 0)) &&
        rec.sfd >= from && rec.sfd <= to)
      return 1;
  end
  return 0;
endfunction

// Data frames with a test id that sw sent whole on a ring port between two times
function automatic void purge_data_sent(int sw, int port, realtime from, realtime to,
                                        ref lrs_wire_record found[$]);
  found.delete();
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.sw == sw && rec.port == port && !rec.ring && rec.good && rec.id >= 0 && rec.sfd > from &&
        rec.sfd < to)
      found.push_back(rec);
  end
endfunction

// Length of a data frame as the station built it, read from its payload header, so that a frame
// cut short by an urgent frame still counts. Zero for a frame without that header.
function automatic int purge_built_length(lrs_frame frame);
  byte_q_t data = frame.data;
  int offset;
  if (data.size() < 14) return 0;
  offset = (get_be(data, 12, 2) == 64'(VlanEtype)) ? 18 : 14;
  if (data.size() < offset + 8 || get_be(data, offset, 2) != 64'(PayloadMagic)) return 0;
  return int'(get_be(data, offset + 6, 2)) + offset + 4;
endfunction

// Good copies of a data frame that reached switch sw from its ring neighbours by a time
function automatic int purge_copies_into(int sw, longint uid, realtime by);
  int copies = 0;
  foreach (watch.records[i]) begin
    lrs_wire_record rec = watch.records[i];
    int far_sw, far_port, k, direction;
    if (rec.id != uid || rec.port >= 2 || !rec.good || rec.lost || rec.cut || rec.corrupted) continue;
    watch.far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    if (far_sw == sw && watch.arrival(rec, 1) <= by) copies++;
  end
  return copies;
endfunction

// First copy of a data frame that switch sw sent on any port after a time, or null
function automatic lrs_wire_record purge_sent_by(int sw, longint uid, realtime since);
  foreach (watch.records[i])
    if (watch.records[i].sw == sw && watch.records[i].id == uid && watch.records[i].sfd > since)
      return watch.records[i];
  return null;
endfunction

// A data frame that reached switch sw while its drop window waited for the neighbour to show a
// change must be dropped there. A frame that sw sends on later is judged only when no other copy
// had reached sw by then, so that a copy from the other side of the ring is not taken for it.
function automatic bit purge_passed(int sw, longint uid, realtime arrived, string what);
  lrs_wire_record out = purge_sent_by(sw, uid, arrived);
  if (out == null || purge_copies_into(sw, uid, out.sfd) != 1) return 0;
  tb_error($sformatf("%s, and S%0d sent it on in %s", what, sw, out.describe()));
  watch.trace(uid);
  return 1;
endfunction

// Whether every ring port started a data frame of 1518 bytes between two times, sent whole or cut
// by an urgent frame. The log is kept in order of frame ends, so it is read backwards from the
// newest frame.
function automatic bit purge_full_size_everywhere(realtime from, realtime to, output string idle);
  bit found[NumSwitches][2];
  for (int i = watch.records.size() - 1; i >= 0; i--) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.stop < from) break;
    if (rec.port < 2 && !rec.ring && rec.sfd >= from && rec.sfd <= to &&
        purge_built_length(rec.frame) >= 1518)
      found[rec.sw][rec.port] = 1;
  end
  idle = "";
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++)
      if (!found[s][p]) idle = {idle, $sformatf(" S%0d.%0d", s, p)};
  return idle == "";
endfunction

// One closing after the repair of cable 3. S3 takes the closing change from S0's primary first and
// waits on its port 0 until S2 shows the change. A frame at risk left S2 on port 1 before S2 showed
// it and reached S3 after S3 had taken it, so S3 must drop it. It is a hazard frame when a copy of
// it had crossed S0's secondary while the ring was open, because a copy that S3 passes on reaches
// S0's primary once more.
task automatic purge_judge_closing(int index, realtime opened, realtime repaired, output int at_risk,
                                   output int hazards, output int passed);
  case_sent primary;
  lrs_wire_record shown;
  lrs_wire_record sent[$];
  realtime taken, decided;
  string idle;
  at_risk = 0;
  hazards = 0;
  passed = 0;

  primary = case_first(RingManager, 0, CaseChange, RingManager, repaired, 1 << FlagOpen, 0);
  if (primary == null) begin
    tb_error($sformatf("closing %0d: S0 sent no closing change on its primary after the repair", index));
    return;
  end
  decided = primary.at;
  taken = purge_change_end(RingManager, 0, primary.at);
  shown = purge_first_show(2, 1, primary.seq, opened);
  if (shown == null) begin
    tb_error($sformatf("closing %0d: S2 never showed change %0d on port 1", index, primary.seq));
    return;
  end
  if (!purge_full_size_everywhere(decided - PurgeFullSizeSpan, decided + PurgeFullSizeSpan, idle))
    tb_error($sformatf("closing %0d: no 1518-byte frame started on%s within %0.0f us of the closing, so the case was not reached",
                       index, idle, PurgeFullSizeSpan / 1000.0));

  purge_data_sent(2, 1, opened, shown.sfd, sent);
  foreach (sent[i]) begin
    realtime arrived = rule_arrival(2, 1, sent[i].sfd);
    if (arrived <= taken) continue;
    at_risk++;
    if (purge_crossed_secondary(sent[i].id, opened, decided)) hazards++;
    passed += purge_passed(3, sent[i].id, arrived,
                           $sformatf("closing %0d: frame %0d left S2 on port 1 at %0.3f us, before S2 showed change %0d at %0.3f us, and reached S3 after S3 took that change at %0.3f us",
                                     index, sent[i].id, sent[i].sfd / 1000.0, primary.seq,
                                     shown.sfd / 1000.0, taken / 1000.0));
  end
  $display("ring_purge_closing: closing %0d, change %0d on S0's primary at %0.3f us, taken by S3 at %0.3f us, shown by S2 on port 1 at %0.3f us, %0d frames at risk, %0d of them had crossed the secondary, %0d passed S3",
           index, primary.seq, decided / 1000.0, taken / 1000.0, shown.sfd / 1000.0, at_risk,
           hazards, passed);
endtask

// Cable 3 fails with its links, so the manager opens at once, and is repaired 150 to 300 us
// later, so S3 holds its port 1 and S0's primary returns. The next round back both ways closes
// the ring. This repeats while every station sends at line rate.
task automatic test_ring_purge_closing();
  realtime cut_times[$], repair_times[$];
  realtime opened_at, closed_at;
  int at_risk, hazards, passed, total_risk, total_hazards, total_passed, reached;
  int own, repeated;
  int closings = PurgeClosings;
  bit cut[NumSwitches];
  bit usable[NumSwitches];

  void'($value$plusargs("PURGE_CLOSINGS=%d", closings));

  case_watch_start();
  sb.change_begin();
  purge_traffic_start(1);
  wait_us(300.0);
  total_risk = 0;
  total_hazards = 0;
  total_passed = 0;
  reached = 0;

  for (int c = 0; c < closings; c++) begin
    cut_times.push_back($realtime);
    case_cut(3, 0.0, 0.0);
    case_wait_state(RingManager, CaseOpen, 50.0, $sformatf("after cut %0d of cable 3", c), opened_at);
    wait_us(150.0 + $urandom_range(150));
    repair_times.push_back($realtime);
    restore_ring_cable(3);
    case_wait_state(RingManager, CaseClosed, 1_000.0, $sformatf("after repair %0d of cable 3", c),
                    closed_at);
    // the repeats of the closing change, and the windows after the last one
    wait_us(300.0 + $urandom_range(50));
  end

  purge_traffic_stop();
  case_wait_state(RingManager, CaseClosed, 10.0, "after the traffic", closed_at);
  case_settle(1_000.0, "after the traffic");
  sb.change_end();

  // Judged once the ring has drained, so that every frame around a closing has ended and every
  // copy that a switch sent on is in the log
  foreach (cut_times[c]) begin
    purge_judge_closing(c, cut_times[c], repair_times[c], at_risk, hazards, passed);
    total_risk += at_risk;
    total_hazards += hazards;
    total_passed += passed;
    if (hazards != 0) reached++;
  end
  purge_count_returns(own, repeated);
  $display("ring_purge_closing: %0d closings, %0d frames at risk, %0d closings with a hazard frame, %0d hazard frames, %0d frames passed S3, %0d frames back at their source, %0d received twice",
           closings, total_risk, reached, total_hazards, total_passed, own, repeated);
  purge_expect_no_returns("around the closings");
  if (reached == 0)
    tb_error($sformatf("in %0d closings no frame that had crossed S0's secondary left S2 before S2 showed the closing change and reached S3 after S3 took it, so the case was not reached",
                       closings));

  case_cnt_is(RingManager, RCNT_OPENED, closings, "after the closings");
  foreach (cut[k]) cut[k] = 0;
  case_settle_model(1, cut);
  case_expect_model_ports("after the closings");
  case_all_usable(usable);
  usable[0] = 0;
  case_probe_all(usable, "after the closings");
endtask

// lost opening changes

// Opening i drops the link of one ring port for 5 us, with the first copy of the opening change
// spoiled into the receiver named in its row. The cable keeps carrying frames, so the far end
// goes on hearing the port, and the receiver is purged only by a later copy, a test frame that
// carries the change, the closing or a port of its own that fails.
purge_opening_t purge_openings[6];

function automatic void purge_fill_openings();
  purge_openings = '{
    '{fail_sw: 0, fail_port: 0, sw: 1, port: 0, line_moves: 1},
    '{fail_sw: 0, fail_port: 0, sw: 2, port: 0, line_moves: 1},
    '{fail_sw: 0, fail_port: 0, sw: 3, port: 0, line_moves: 1},
    '{fail_sw: 1, fail_port: 1, sw: 3, port: 1, line_moves: 1},
    '{fail_sw: 1, fail_port: 1, sw: 2, port: 1, line_moves: 1},
    '{fail_sw: 0, fail_port: 1, sw: 1, port: 1, line_moves: 0}
  };
endfunction

task automatic purge_fail_port(int index);
  lrs_rmii_phy target = phy[purge_openings[index].fail_sw][purge_openings[index].fail_port];
  target.set_link(0);
  @(posedge target.vif.ref_clk);
  watch.link_event(purge_openings[index].fail_sw, purge_openings[index].fail_port);
  #(PurgeFlapNs);
  target.set_link(1);
  @(posedge target.vif.ref_clk);
  watch.link_event(purge_openings[index].fail_sw, purge_openings[index].fail_port);
endtask

// First frame after since that purges a switch: a topology change, a test frame carrying change
// seq or a link-down report of another switch arriving on either ring port, or one of its ring
// ports becoming Disabled
function automatic realtime purge_first_purge(int sw, int seq, realtime since);
  realtime first = -1.0;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    int far_sw, far_port, k, direction;
    realtime ends;
    if (rec.sfd < since || !rec.good || rec.lost || rec.cut || rec.corrupted || rec.inverted)
      continue;
    watch.far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    if (far_sw != sw) continue;
    if (!(rec.kind == RING_TOPO || (rec.kind == RING_TEST && rec.topo_seq == seq) ||
          (rec.kind == RING_LINK_DOWN && rec.origin != switch_mac(sw))))
      continue;
    ends = watch.arrival(rec, 1);
    if (first < 0.0 || ends < first) first = ends;
  end
  for (int p = 0; p < 2; p++) begin
    realtime at = case_seen(sw, p, CaseDisabled, since);
    if (at >= 0.0 && (first < 0.0 || at - 2_000.0 < first)) first = at - 2_000.0;
  end
  return first;
endfunction

task automatic purge_lost_opening(int index, output int unpurged);
  purge_opening_t row = purge_openings[index];
  int up_sw, up_port, k, direction;
  int spoiled_before = case_spoiled[row.sw][row.port];
  int unsigned fcs_before, fcs_after;
  case_sent round, first, opening;
  lrs_wire_record spoiled, shown;
  lrs_wire_record sent[$];
  realtime failed_at, at, purged_at, spoiled_end;
  int at_risk = 0;
  int passed = 0;
  string link;
  unpurged = 0;

  watch.far_end(row.sw, row.port, up_sw, up_port, k, direction);
  link = $sformatf("cable %0d direction %0d, S%0d port %0d into S%0d port %0d", k, 1 - direction,
                   up_sw, up_port, row.sw, row.port);
  case_mac_cnt(row.sw, row.port, lrs_pkg::MAC_CNT_FCS, fcs_before);

  // A round has just passed, so the next one, which carries the change, is about 100 us away
  case_next_round(0, round);
  wait_us(5.0);
  case_spoil(row.sw, row.port, CaseChange, 1 << FlagOpen, 1 << FlagOpen, $realtime + 400_000.0,
             spoiled_before + 1);
  failed_at = $realtime;
  purge_fail_port(index);
  case_wait_cnt(RingManager, RCNT_OPENED, index + 1, 100.0, $sformatf("after failure %0d", index), at);
  case_wait_state(RingManager, CaseClosed, 1_000.0, $sformatf("after opening %0d", index), at);
  wait_us(20.0);

  // the spoiled frame was the first copy of the opening change on this link
  opening = null;
  for (int p = 0; p < 2 && opening == null; p++)
    opening = case_first(RingManager, p, CaseChange, RingManager, failed_at, 1 << FlagOpen,
                         1 << FlagOpen);
  first = case_first(up_sw, up_port, CaseChange, RingManager, failed_at, 1 << FlagOpen, 1 << FlagOpen);
  spoiled = null;
  if (first != null)
    foreach (watch.ring_log[i])
      if (watch.ring_log[i].sw == up_sw && watch.ring_log[i].port == up_port &&
          watch.ring_log[i].sfd == first.at)
        spoiled = watch.ring_log[i];
  if (opening == null || first == null || spoiled == null) begin
    tb_error($sformatf("opening %0d: no opening change crossed %s, so the case was not reached", index,
                       link));
    return;
  end
  if (first.seq != opening.seq || !spoiled.corrupted ||
      case_spoiled[row.sw][row.port] != spoiled_before + 1)
    tb_error($sformatf("opening %0d: the first opening change on %s (change %0d at %0.3f us, manager's opening %0d) was %sspoiled, and %0d frames were, so the case was not reached",
                       index, link, first.seq, first.at / 1000.0, opening.seq,
                       spoiled.corrupted ? "" : "not ", case_spoiled[row.sw][row.port] - spoiled_before));
  case_mac_cnt(row.sw, row.port, lrs_pkg::MAC_CNT_FCS, fcs_after);
  if (fcs_after - fcs_before < 1)
    tb_error($sformatf("opening %0d: S%0d port %0d counted no FCS error for the spoiled change", index,
                       row.sw, row.port));

  model_expect_released(row.fail_sw, 400.0, $sformatf("after closing %0d", index));
  case_settle(1_000.0, $sformatf("after opening %0d", index));

  // Data frames that the receiver sent back over the link after the copy would have purged it.
  // The port logs take a frame at its end, so they are read once the ring has settled.
  spoiled_end = watch.arrival(spoiled, 1);
  purged_at = purge_first_purge(row.sw, opening.seq, spoiled.sfd);
  if (purged_at < 0.0) tb_error($sformatf("opening %0d: nothing purged S%0d after the spoiled change", index, row.sw));

  // Every data frame that the receiver sent back over the link before it showed the change there
  // reached the sender of the spoiled copy while that port's window waited, so it is dropped
  shown = purge_first_show(row.sw, row.port, opening.seq, spoiled.sfd);
  if (shown == null)
    tb_error($sformatf("opening %0d: S%0d never showed change %0d on port %0d", index, row.sw,
                       opening.seq, row.port));
  purge_data_sent(row.sw, row.port, spoiled.sfd, $realtime, sent);
  foreach (sent[i]) begin
    if (sent[i].sfd > spoiled_end + PurgeFlushMargin && sent[i].sfd < purged_at) unpurged++;
    if (shown == null || sent[i].sfd >= shown.sfd) continue;
    at_risk++;
    passed += purge_passed(up_sw, sent[i].id, rule_arrival(row.sw, row.port, sent[i].sfd),
                           $sformatf("opening %0d: frame %0d left S%0d on port %0d at %0.3f us, after the spoiled change and before S%0d showed it at %0.3f us",
                                     index, sent[i].id, row.sw, row.port, sent[i].sfd / 1000.0,
                                     row.sw, shown.sfd / 1000.0));
  end
  $display("ring_purge_lost_opening: opening %0d, change %0d spoiled on %s at %0.3f us, next purge of S%0d at %0.3f us, %0d data frames sent back over the link in between, %0d before S%0d showed the change at %0.3f us, %0d of them passed S%0d%s",
           index, opening.seq, link, spoiled.sfd / 1000.0, row.sw, purged_at / 1000.0, unpurged,
           at_risk, row.sw, shown == null ? -1.0 : shown.sfd / 1000.0, passed, up_sw,
           row.line_moves ? "" : " (the open ring keeps the closed ring's line)");
  purge_expect_no_returns($sformatf("after opening %0d", index));
endtask

// Six openings under line-rate traffic, each with the first copy of its change spoiled on another
// link and direction. The copies into the manager are not spoiled, because it made the change.
task automatic test_ring_purge_lost_opening();
  int unpurged, moved;
  bit cut[NumSwitches];
  bit usable[NumSwitches];

  case_watch_start();
  sb.change_begin();
  purge_traffic_start(0);
  wait_us(300.0);
  moved = 0;
  purge_fill_openings();
  for (int i = 0; i < $size(purge_openings); i++) begin
    purge_lost_opening(i, unpurged);
    if (purge_openings[i].line_moves) moved += unpurged;
  end
  purge_traffic_stop();
  case_settle(1_000.0, "after the traffic");
  sb.change_end();
  purge_expect_no_returns("after the openings");
  if (moved == 0)
    tb_error("no receiver of a spoiled change sent a data frame back over its link before it was purged, so the case was not reached");

  foreach (cut[k]) cut[k] = 0;
  case_settle_model(1, cut);
  case_expect_model_ports("after the openings");
  case_all_usable(usable);
  usable[0] = 0;
  case_probe_all(usable, "after the openings");
endtask

// dispatch

function automatic bit purge_test(string name);
  return name inside {"ring_purge_closing", "ring_purge_lost_opening"};
endfunction

task automatic run_purge_test(string name);
  case_begin(name == "ring_purge_closing" ? 70_000 : 15_000);
  learn_ring();
  case_enable(100, 3, 3, 124, 16);
  case (name)
    "ring_purge_closing": test_ring_purge_closing();
    "ring_purge_lost_opening": test_ring_purge_lost_opening();
    default: ;
  endcase
  case_watch_stop();

  // A full queue that tail-drops the other copies of a flooded unicast frame makes it look as if
  // it went to a stale port, which the stale-port check cannot tell apart, so its suspects are
  // left unjudged in these runs.
  $display("%s: %0d stale-port suspects not judged, because the full queues tail-drop flooded copies",
           name, watch.stale_suspects.size());
  watch.stale_suspects.delete();
  watch.stale_flush.delete();
  end_test();
endtask
