// Purges around closings and lost opening changes under full-size load, on tb_ring

localparam int PurgeBurst = 30;
// eight closings keep the run short, and +PURGE_CLOSINGS=64 repeats the count at which the case was first seen
localparam int PurgeClosings = 8;
// A frame handed to the MAC before a flush can still start this long after it, as in the ring
// checks
localparam realtime PurgeFlushMargin = 12_000.0;
localparam realtime PurgeChangeNs = 64 * 80.0;  // SFD to end of a ring-control frame
localparam realtime PurgeFlapNs = 5_000.0;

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

// Bursts of 30 frames, handed to the station's PHY within about 30 us, two in three unicast to a
// station of another switch and the rest broadcast. One frame in three has 1518 bytes and the
// others 64 to 1518. A new burst follows once the PHY has played the last one, so every station
// sends at line rate and the ring ports' queues stay full.
task automatic purge_bursts(int sw, int port);
  lrs_rmii_phy source = phy[sw][port];
  while (purge_traffic_on) begin
    if (source.pending.size() > 1) begin
      wait_us(10.0);
      continue;
    end
    for (int i = 0; i < PurgeBurst && purge_traffic_on; i++) begin
      mac_t da = BroadcastMac;
      if ($urandom_range(2) != 0)
        da = station_mac((sw + 1 + $urandom_range(NumSwitches - 2)) % NumSwitches,
                         2 + $urandom_range(1));
      inject(sw, port, lrs_frame::build(da, station_mac(sw, port),
                                        ($urandom_range(2) == 0) ? 1518 : $urandom_range(1518, 64)));
      wait_us(1.0);
    end
  end
endtask

// Broadcasts of 64 to 200 bytes from one station, about one every 12 us, so that frames from
// that station wait in every queue they pass through
task automatic purge_stream(int sw, int port);
  lrs_rmii_phy source = phy[sw][port];
  while (purge_traffic_on) begin
    if (source.pending.size() < 4)
      inject(sw, port, lrs_frame::build(BroadcastMac, station_mac(sw, port), $urandom_range(200, 64)));
    wait_us(8.0 + $urandom_range(8));
  end
endtask

// Port 2 of S0 and of S1 streams short broadcasts, every other station sends bursts
task automatic purge_traffic_start();
  purge_traffic_on = 1;
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      automatic int sw = s;
      automatic int port = l + 2;
      purge_sent_from[s][l] = station[s][l].sent.size();
      fork
        if (sw < 2 && port == 2) purge_stream(sw, port);
        else purge_bursts(sw, port);
      join_none
    end
endtask

// Stops the bursts and waits until every station has played what it was given and the ring has
// drained
task automatic purge_traffic_stop();
  realtime limit = $realtime + 5_000_000.0;
  bit busy = 1;
  purge_traffic_on = 0;
  wait_us(40.0);
  while (busy && $realtime < limit) begin
    busy = 0;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 2; p < 4; p++) busy |= phy[s][p].pending.size() > 0 || phy[s][p].playing;
    if (busy) wait_us(10.0);
  end
  if (busy) tb_error("the stations still had frames to play 5 ms after the bursts stopped");
  wait_ring_quiet();
endtask

// judging

// Frames that came back to the station that sent them, and frames a station or CPU received
// more than once, since the bursts started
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

// First frame on a port log that carries topology-change sequence seq: the change itself, from
// the manager, or a test frame with that sequence
function automatic case_sent purge_first_carrier(int sw, int port, int seq, realtime since);
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (!entry.ring || !entry.good || entry.at < since || entry.origin != switch_mac(RingManager))
      continue;
    if ((entry.kind == CaseChange && entry.seq == seq) || (entry.kind == CaseTest && entry.topo == seq))
      return entry;
  end
  return null;
endfunction

// Whether a data frame went toward S0's secondary, or left S0 through it, between two times
function automatic bit purge_crossed_secondary(longint uid, realtime from, realtime to);
  foreach (case_log[0][1].frames[i])
    if (case_log[0][1].frames[i].uid == uid && case_log[0][1].frames[i].good &&
        case_log[0][1].frames[i].at >= from && case_log[0][1].frames[i].at <= to)
      return 1;
  foreach (case_log[1][0].frames[i])
    if (case_log[1][0].frames[i].uid == uid && case_log[1][0].frames[i].good &&
        case_log[1][0].frames[i].at >= from && case_log[1][0].frames[i].at <= to)
      return 1;
  return 0;
endfunction

// Whether a data frame left S3 on port 1 after a time
function automatic bit purge_left_s3(longint uid, realtime since);
  foreach (case_log[3][1].frames[i])
    if (case_log[3][1].frames[i].uid == uid && case_log[3][1].frames[i].at >= since) return 1;
  return 0;
endfunction

// Whether every ring port sent a data frame of 1518 bytes between two times. The log
// is kept in order of frame ends, so it is read backwards from the newest frame.
function automatic bit purge_full_size_everywhere(realtime from, realtime to, output string idle);
  bit found[NumSwitches][2];
  for (int i = watch.records.size() - 1; i >= 0; i--) begin
    lrs_wire_record rec = watch.records[i];
    if (rec.stop < from) break;
    if (rec.port < 2 && !rec.ring && rec.frame.size() >= 1518 && rec.sfd >= from && rec.sfd <= to)
      found[rec.sw][rec.port] = 1;
  end
  idle = "";
  for (int s = 0; s < NumSwitches; s++)
    for (int p = 0; p < 2; p++)
      if (!found[s][p]) idle = {idle, $sformatf(" S%0d.%0d", s, p)};
  return idle == "";
endfunction

// One closing after the repair of cable 3. A frame at risk left S2 on port 1 ahead of the
// secondary's closing change and reached S3 after the change from S0's primary had released
// S3's port 1. It is a hazard when a copy of it had already crossed S0's secondary while the ring
// was open, because a copy that S3 passes on reaches S0's primary once more.
task automatic purge_judge_closing(int index, realtime repaired, realtime opened, output int hazards,
                                   output int passed, output bit full_size);
  case_sent primary, behind;
  realtime released, passes_s2, decided;
  int at_risk = 0;
  string idle;
  hazards = 0;
  passed = 0;

  primary = case_first(RingManager, 0, CaseChange, RingManager, repaired, 1 << FlagOpen, 0);
  if (primary == null) begin
    tb_error($sformatf("closing %0d: S0 sent no closing change on its primary after the repair", index));
    return;
  end
  decided = primary.at;
  released = purge_change_end(RingManager, 0, primary.at);
  behind = purge_first_carrier(2, 1, primary.seq, decided);
  if (behind == null) begin
    tb_error($sformatf("closing %0d: no frame carrying change %0d left S2 on port 1", index,
                       primary.seq));
    return;
  end
  passes_s2 = behind.at;
  // A full queue refuses a 1518-byte frame before a short one, so the long frames of the bursts
  // do not reach every ring port at every closing. The run counts the closings at which they did.
  full_size = purge_full_size_everywhere(decided - 300_000.0, decided + 150_000.0, idle);

  foreach (case_log[2][1].frames[i]) begin
    case_sent entry = case_log[2][1].frames[i];
    if (entry.ring || !entry.good || entry.uid < 0 || entry.at >= passes_s2) continue;
    if (rule_arrival(2, 1, entry.at) <= released) continue;
    at_risk++;
    if (!purge_crossed_secondary(entry.uid, opened, decided)) continue;
    hazards++;
    if (purge_left_s3(entry.uid, released)) passed++;
  end
  $display("ring_purge_closing: closing %0d, change %0d on S0's primary at %0.3f us, S3 released by %0.3f us, the change passed S2 on port 1 at %0.3f us, %0d frames at risk, %0d of them had crossed the secondary, %0d passed S3, no 1518-byte frame on:%s",
           index, primary.seq, decided / 1000.0, released / 1000.0, passes_s2 / 1000.0, at_risk,
           hazards, passed, full_size ? " none" : idle);
endtask

// Cable 3 fails with its links, so the manager opens at once, and is repaired 150 to 400 us
// later, so S3 holds its port 1 and S0's primary returns. The next round back both ways closes
// the ring. This repeats while every station sends bursts at line rate.
task automatic test_ring_purge_closing();
  realtime cut_at, opened_at, repaired_at, closed_at;
  int hazards, passed, total_hazards, total_passed, reached, full_closings;
  bit full_size;
  int own, repeated;
  int closings = PurgeClosings;
  bit cut[NumSwitches];
  bit usable[NumSwitches];

  void'($value$plusargs("PURGE_CLOSINGS=%d", closings));

  case_watch_start();
  sb.change_begin();
  purge_traffic_start();
  wait_us(400.0);
  total_hazards = 0;
  total_passed = 0;
  reached = 0;
  full_closings = 0;

  for (int c = 0; c < closings; c++) begin
    cut_at = $realtime;
    case_cut(3, 0.0, 0.0);
    case_wait_state(RingManager, CaseOpen, 50.0, $sformatf("after cut %0d of cable 3", c), opened_at);
    wait_us(150.0 + $urandom_range(250));
    repaired_at = $realtime;
    restore_ring_cable(3);
    case_wait_state(RingManager, CaseClosed, 1_000.0, $sformatf("after repair %0d of cable 3", c),
                    closed_at);
    // the repeats of the closing change, and the windows after the last one
    wait_us(300.0 + $urandom_range(100));
    purge_judge_closing(c, repaired_at, cut_at, hazards, passed, full_size);
    full_closings += full_size;
    total_hazards += hazards;
    total_passed += passed;
    if (hazards != 0) reached++;
    purge_count_returns(own, repeated);
    if (own != 0 || repeated != 0)
      $display("ring_purge_closing: after closing %0d, %0d frames back at their source and %0d received twice",
               c, own, repeated);
  end

  purge_traffic_stop();
  case_wait_state(RingManager, CaseClosed, 10.0, "after the bursts", closed_at);
  case_settle(1_000.0, "after the bursts");
  sb.change_end();
  purge_count_returns(own, repeated);
  $display("ring_purge_closing: %0d closings, %0d with a hazard frame, %0d hazard frames, %0d of them passed S3, %0d with a 1518-byte frame on every ring port, %0d frames back at their source, %0d received twice",
           closings, reached, total_hazards, total_passed, full_closings, own, repeated);
  purge_expect_no_returns("around the closings");
  if (reached == 0)
    tb_error($sformatf("in %0d closings no frame that had crossed S0's secondary left S2 ahead of the closing change and reached S3 after its release, so the case was not reached",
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
  lrs_wire_record spoiled;
  realtime failed_at, at, purged_at, spoiled_end;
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
  foreach (case_log[row.sw][row.port].frames[i]) begin
    case_sent entry = case_log[row.sw][row.port].frames[i];
    if (entry.ring || entry.uid < 0 || !entry.good) continue;
    if (entry.at > spoiled_end + PurgeFlushMargin && entry.at < purged_at) unpurged++;
  end
  $display("ring_purge_lost_opening: opening %0d, change %0d spoiled on %s at %0.3f us, next purge of S%0d at %0.3f us, %0d data frames sent back over the link in between%s",
           index, opening.seq, link, spoiled.sfd / 1000.0, row.sw, purged_at / 1000.0, unpurged,
           row.line_moves ? "" : " (the open ring keeps the closed ring's line)");
  purge_expect_no_returns($sformatf("after opening %0d", index));
endtask

// Six openings under line-rate bursts, each with the first copy of its change spoiled on another
// link and direction. The copies into the manager are not spoiled, because it made the change.
task automatic test_ring_purge_lost_opening();
  int unpurged, moved;
  bit cut[NumSwitches];
  bit usable[NumSwitches];

  case_watch_start();
  sb.change_begin();
  purge_traffic_start();
  wait_us(400.0);
  moved = 0;
  purge_fill_openings();
  for (int i = 0; i < $size(purge_openings); i++) begin
    purge_lost_opening(i, unpurged);
    if (purge_openings[i].line_moves) moved += unpurged;
  end
  purge_traffic_stop();
  case_settle(1_000.0, "after the bursts");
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
  $display("%s: %0d stale-port suspects not judged, because the bursts tail-drop flooded copies",
           name, watch.stale_suspects.size());
  watch.stale_suspects.delete();
  watch.stale_flush.delete();
  end_test();
endtask
