// Manager restarts whose first closing round passed a client before its port failed

localparam int RestartSwitch = 3;  // one hop from S0's primary, three from its secondary
localparam int RestartPort = 0;    // faces S2 over cable 2
localparam int RestartCable = 2;
localparam int RestartTries = 3;
localparam real RestartFrameTime = 64 * 80.0;

// How long before the enable the full-size frame starts on S1's port 1, in each try
localparam real RestartLeads[RestartTries] = '{5.0, 25.0, -4.0};

// One try, as seen at the pins and in the port polls
class restart_try;
  int       number;
  realtime  enabled_at = -1.0;
  realtime  load_at = -1.0;       // the full-size frame started on S1's port 1
  int       round = -1;           // first round after the enable
  realtime  round_at = -1.0;      // its frame of direction 0 left S0
  realtime  passed_at = -1.0;     // S3 relayed that frame on port 0
  realtime  silent_at = -1.0;     // first poll with S3's port 0 Disabled
  realtime  back_at = -1.0;       // first poll with it up again
  realtime  up_report_at = -1.0;  // S3's first link-up report for port 0
  realtime  later_at = -1.0;      // the round's frame of direction 1 reached S3's port 0
  bit [7:0] later_flags;
  realtime  returned_at = -1.0;   // the later of the round's two returns at S0
  int       next_round = -1;
  bit [7:0] next_flags;
  int       next_close = -1;      // bytes 22 and 23 of the next round
  realtime  next_at = -1.0;       // its frame of direction 0 reached S3
  realtime  next_back = -1.0;     // the later of its two returns at S0
  realtime  closing_at = -1.0;    // S0's first change marked closed since the enable
  int       report_seq = -1;
  int       report_topo = -1;
  realtime  report_at = -1.0;     // S3 sent the report that is held back
  realtime  played_end = -1.0;    // the held-back copy ended at S0
  string    missing = "";
endclass

// frame logs

function automatic case_sent restart_test_frame(int sw, int port, int seq, realtime since);
  foreach (case_log[sw][port].frames[i]) begin
    case_sent entry = case_log[sw][port].frames[i];
    if (entry.ring && entry.good && entry.kind == CaseTest && entry.origin == switch_mac(0) &&
        entry.seq == seq && entry.at >= since)
      return entry;
  end
  return null;
endfunction

// End of a frame at the far switch
function automatic realtime restart_arrival_end(int sw, int port, realtime sfd);
  return rule_arrival(sw, port, sfd) + RestartFrameTime;
endfunction

// The later of a round's two returns at S0, or -1 while one is missing
function automatic realtime restart_returned(int seq, realtime since);
  case_sent back[2];
  back[0] = restart_test_frame(1, 0, seq, since);
  back[1] = restart_test_frame(3, 1, seq, since);
  if (back[0] == null || back[1] == null) return -1.0;
  return (back[0].at > back[1].at) ? restart_arrival_end(1, 0, back[0].at) :
                                     restart_arrival_end(3, 1, back[1].at);
endfunction

// S3's reports for its port 0 since a time, in order
function automatic void restart_reports(int kind, realtime since, ref case_sent found[$]);
  found.delete();
  for (int p = 0; p < 2; p++)
    foreach (case_log[RestartSwitch][p].frames[i]) begin
      case_sent entry = case_log[RestartSwitch][p].frames[i];
      if (entry.ring && entry.good && entry.kind == kind && entry.at >= since &&
          entry.origin == switch_mac(RestartSwitch) && entry.data[20] == 8'(RestartPort))
        found.push_back(entry);
    end
  found.sort() with (item.at);
endfunction

// a try

// S0 is disabled and enabled again while a full-size frame from S1's station 2 to S2's holds
// S1's port 1, so that the first round's frame of direction 1 waits there. Its frame of direction
// 0 passes S3 at once. Cable 2 then stops carrying frames towards S3, whose port 0 falls silent
// and sends flagged continuity frames. They reach S2 with their FCS complemented, which S2 takes
// as aborted frames, so S2's port 1 keeps hearing S3 and only S3 reports. The cable carries again
// as soon as S3's port 0 is silent, and S2's next frame brings it back held, ahead of the round's
// other frame.
//
// A report is never stale at the manager unless it is older than the closing round, and S3's
// first report carries the round itself. The cables of the testbench never delay a frame, so its
// first copy is held back: it reaches S0 with its FCS complemented, and the same bytes are played
// into S0's port 0 once the next round's frame has passed S3.
task automatic restart_attempt(restart_try attempt, real lead_us);
  case_sent previous, first, next, later, up_reports[$], down_reports[$];
  lrs_frame load, copy;
  realtime injected_at, limit;
  int spoiled_reports = case_spoiled[RingManager][0];

  // a round has just returned, so no frame of S0 is left on the ring when it stops
  case_next_round(0, previous);
  case_wait_until(previous.at + 10_000.0);
  injected_at = $realtime;
  load = lrs_frame::build(station_mac(2, 2), station_mac(1, 2), 1518);
  inject(1, 2, load);

  // the frame leaves S1's port 1 about 124 us after it is injected
  case_wait_until(injected_at + (124.0 + lead_us - 5.0) * 1000.0);
  env[RingManager].write(RegRingCtrl, 32'h0);
  wait_us(5.0);
  env[RingManager].write(RegRingCtrl, 32'h1);
  attempt.enabled_at = $realtime;
  case_spoil(2, 1, CaseContinuity, 8'h01, 8'h01, $realtime + 200_000.0, case_spoiled[2][1] + 40, 1);
  case_spoil(RingManager, 0, CaseDown, 8'h00, 8'h00, $realtime + 200_000.0, spoiled_reports + 1, 1);

  // the round's frame has reached S3, so the cable breaks behind it
  case_next_round(0, first);
  attempt.round = first.seq;
  attempt.round_at = first.at;
  case_cut(RestartCable, -1.0, -1.0, 0);

  limit = $realtime + 80_000.0;
  while ($realtime < limit &&
         case_port_status[RestartSwitch][2*RestartPort+:2] != 2'(CaseDisabled))
    wait_us(0.25);
  if (case_port_status[RestartSwitch][2*RestartPort+:2] == 2'(CaseDisabled))
    attempt.silent_at = $realtime;
  restore_ring_cable(RestartCable);
  limit = $realtime + 60_000.0;
  while ($realtime < limit && attempt.silent_at >= 0.0 &&
         case_port_status[RestartSwitch][2*RestartPort+:2] == 2'(CaseDisabled))
    wait_us(0.25);
  if (attempt.silent_at >= 0.0 &&
      case_port_status[RestartSwitch][2*RestartPort+:2] != 2'(CaseDisabled))
    attempt.back_at = $realtime;

  // the next round's frame of direction 0 has reached S3, and the held-back copy follows it
  case_next_round(0, next);
  attempt.next_round = next.seq;
  attempt.next_flags = next.flags;
  attempt.next_close = int'(get_be(next.data, 22, 2));
  attempt.next_at = restart_arrival_end(RingManager, 0, next.at);
  restart_reports(CaseDown, attempt.enabled_at, down_reports);
  if (down_reports.size() > 0 && case_spoiled[RingManager][0] == spoiled_reports + 1) begin
    copy = new();
    copy.data = down_reports[0].data;
    phy[RingManager][0].put(copy);
    case_own_counter(RingManager, lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_RX_FRAMES));
    case_own_counter(RingManager, lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_RX_BYTES));
  end
  wait_us(300.0);

  // what happened
  later = restart_test_frame(2, 1, attempt.round, attempt.enabled_at);
  if (later != null) begin
    attempt.later_at = rule_arrival(2, 1, later.at);
    attempt.later_flags = later.flags;
  end
  previous = restart_test_frame(RestartSwitch, RestartPort, attempt.round, attempt.enabled_at);
  if (previous != null) attempt.passed_at = previous.at;
  attempt.returned_at = restart_returned(attempt.round, attempt.enabled_at);
  attempt.next_back = restart_returned(attempt.next_round, attempt.enabled_at);
  previous = case_first(RingManager, 0, CaseChange, RingManager, attempt.enabled_at, 8'h01, 8'h00);
  if (previous != null) attempt.closing_at = previous.at;
  restart_reports(CaseUp, attempt.enabled_at, up_reports);
  if (up_reports.size() > 0) attempt.up_report_at = up_reports[0].at;
  if (down_reports.size() > 0) begin
    attempt.report_seq = down_reports[0].seq;
    attempt.report_topo = down_reports[0].topo;
    attempt.report_at = down_reports[0].at;
  end
  if (copy != null && copy.sfd_time > 0.0) attempt.played_end = copy.sfd_time + RestartFrameTime;
  foreach (case_log[1][1].frames[i])
    if (case_log[1][1].frames[i].uid == longint'(load.uid) && case_log[1][1].frames[i].at > injected_at)
      attempt.load_at = case_log[1][1].frames[i].at;

  // When the port failed before the restart frame passed S3, the copies that follow that frame
  // carry the round before it.
  restart_reports(CaseDown, attempt.enabled_at, down_reports);
  foreach (down_reports[i])
    if (attempt.later_at >= 0.0 && attempt.report_at >= 0.0 && attempt.report_at < attempt.later_at &&
        down_reports[i].at > attempt.later_at + RestartFrameTime + 2_000.0 &&
        down_reports[i].seq != ((attempt.round - 1) & 16'hFFFF))
      tb_error($sformatf("S3 repeated its report for port 0 at %0.3f us with test sequence %0d, after the restart frame of round %0d had passed",
                         down_reports[i].at / 1000.0, down_reports[i].seq, attempt.round));

  // did the case happen
  if (!first.flags[FlagRestart]) attempt.missing = "the first round after the enable carries no restart flag";
  else if (attempt.passed_at < 0.0) attempt.missing = "S3 did not relay the round's frame of direction 0";
  else if (attempt.silent_at < 0.0) attempt.missing = "S3's port 0 did not fall silent";
  else if (attempt.back_at < 0.0) attempt.missing = "S3's port 0 did not come back";
  else if (attempt.report_at < 0.0) attempt.missing = "S3 sent no link-down report for port 0";
  else if (attempt.report_seq != attempt.round)
    attempt.missing = $sformatf("S3 reported test sequence %0d, not round %0d", attempt.report_seq,
                                attempt.round);
  else if (attempt.later_at < 0.0) attempt.missing = "S2 did not relay the round's frame of direction 1";
  else if (attempt.up_report_at < 0.0 || attempt.up_report_at > attempt.later_at)
    attempt.missing = "S3's port 0 came back after the round's frame of direction 1 arrived";
  else if (!attempt.later_flags[FlagRestart])
    attempt.missing = "the round's frame of direction 1 carries no restart flag";
  else if (attempt.returned_at < 0.0 || attempt.returned_at > next.at)
    attempt.missing = "the round did not return in both directions before the next round";
  else if (attempt.next_round != attempt.round + 1 || attempt.next_flags[FlagRestart] ||
           attempt.next_flags[FlagOpen] || attempt.next_close != attempt.round)
    attempt.missing = $sformatf("the next round %0d has flags 0x%02h and closing round %0d",
                                attempt.next_round, attempt.next_flags, attempt.next_close);
  else if (attempt.played_end < 0.0) attempt.missing = "S3's first report was not held back";
  else if (attempt.played_end < attempt.next_at)
    attempt.missing = "the held-back report reached S0 before the next round's frame reached S3";
  else if ((attempt.next_back >= 0.0 && attempt.next_back < attempt.played_end) ||
           (attempt.closing_at >= 0.0 && attempt.closing_at < attempt.played_end))
    attempt.missing = "S0 had closed on a newer round before the held-back report arrived";
endtask

function automatic void restart_show(restart_try attempt);
  $display("ring_restart_note: try %0d%s: full-size frame on S1 port 1 %0.3f, enabled %0.3f, round %0d left S0 %0.3f and passed S3 %0.3f, S3 port 0 silent %0.3f and back %0.3f (link-up report %0.3f), report %0d/%0d %0.3f, direction 1 at S3 %0.3f (flags 0x%02h), round back %0.3f, round %0d (flags 0x%02h, closing round %0d) at S3 %0.3f and back %0.3f, held-back report at S0 %0.3f, first closing change %0.3f us",
           attempt.number, attempt.missing == "" ? ", case reached" : $sformatf(", no case (%s)", attempt.missing),
           attempt.load_at / 1000.0, attempt.enabled_at / 1000.0, attempt.round, attempt.round_at / 1000.0, attempt.passed_at / 1000.0,
           attempt.silent_at / 1000.0, attempt.back_at / 1000.0, attempt.up_report_at / 1000.0,
           attempt.report_seq, attempt.report_topo, attempt.report_at / 1000.0, attempt.later_at / 1000.0,
           attempt.later_flags, attempt.returned_at / 1000.0, attempt.next_round, attempt.next_flags,
           attempt.next_close, attempt.next_at / 1000.0, attempt.next_back / 1000.0,
           attempt.played_end / 1000.0, attempt.closing_at / 1000.0);
endfunction

// S3's port 0 came back holding the round whose other frame had passed before the failure, and
// the restart frame that then crossed the port must leave that note as it is. The port may
// forward only once a frame marked closed with a newer closing round, or a release with a newer
// failed round, has reached S3.
function automatic void restart_expect_held(restart_try attempt);
  realtime allowed = -1.0;
  realtime forwarded = case_seen(RestartSwitch, RestartPort, CaseForwarding, attempt.silent_at);
  int sources[2][2] = '{'{RingManager, 0}, '{2, 1}};
  foreach (sources[n]) begin
    case_port_log log = case_log[sources[n][0]][sources[n][1]];
    foreach (log.frames[i]) begin
      case_sent entry = log.frames[i];
      bit frees = 0;
      realtime reached;
      if (!entry.ring || !entry.good || entry.at < attempt.back_at || entry.origin != switch_mac(0) ||
          !(entry.kind inside {CaseTest, CaseChange}))
        continue;
      if (!entry.flags[FlagOpen]) frees = seq_newer(16'(get_be(entry.data, 22, 2)), 16'(attempt.round));
      if (entry.kind == CaseChange && entry.flags[2]) frees |= seq_newer(16'(entry.topo), 16'(attempt.round));
      reached = restart_arrival_end(sources[n][0], sources[n][1], entry.at);
      if (frees && (allowed < 0.0 || reached < allowed)) allowed = reached;
    end
  end
  if (forwarded >= 0.0 && (allowed < 0.0 || forwarded < allowed))
    tb_error($sformatf("S3 port 0 forwarded at %0.3f us, but no closing round newer than its noted round %0d had reached S3 by then (first at %0.3f us)",
                       forwarded / 1000.0, attempt.round, allowed / 1000.0));
  else
    $display("ring_restart_note: S3 port 0 held until %0.3f us, and a closing round newer than %0d reached it at %0.3f us",
             forwarded / 1000.0, attempt.round, allowed / 1000.0);
endfunction

// Tries until the case is reached, with the ring left to close and release between tries
task automatic test_ring_restart_note();
  restart_try attempt;
  bit reached = 0;
  int tries = 0;

  case_loop_strict = 1;
  case_watch_start();
  rule_enable(200, 3, 3, 124, 16);
  sb.change_begin();
  rule_streaming = 1;
  rule_stream(0, 3, 17.0);
  rule_stream(2, 3, 19.0);

  while (!reached && tries < RestartTries) begin
    attempt = new();
    attempt.number = tries + 1;
    restart_attempt(attempt, RestartLeads[tries]);
    tries++;
    restart_show(attempt);
    reached = attempt.missing == "";
    if (!reached) rule_manager_back(1_000.0, "after a try");
  end
  if (!reached)
    tb_error($sformatf("ring_restart_note: the case was not reached in %0d tries (%s)", tries,
                       attempt.missing));
  else restart_expect_held(attempt);

  rule_streaming = 0;
  rule_manager_back(1_500.0, "at the end");
  sb.change_end();
  case_check_spoiled(2, 1, case_spoiled[2][1], 1);
  case_check_spoiled(RingManager, 0, case_spoiled[RingManager][0], 1);
  $display("ring_restart_note: %0d tries, %0d polls found every ring port forwarding", tries,
           case_loops);
  rule_end_probes();
endtask

// dispatch

function automatic bit restart_test(string name);
  return name inside {"ring_restart_note"};
endfunction

task automatic run_restart_test(string name);
  case_begin(RestartTries * 1_800 + 3_000);
  learn_ring();
  test_ring_restart_note();
  case_watch_stop();
  end_test();
endtask
