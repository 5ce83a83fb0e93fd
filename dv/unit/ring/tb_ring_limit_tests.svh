// Directed tests of sequence limits, restarts and frames that meet in adjacent cycles

// Waits until the engine has started round seq and then us microseconds more.
task automatic wait_round(ring_seq_t seq, int us);
  longint limit;
  limit = cycle + WatchdogCycles;
  while (status.test_seq != seq && cycle < limit) @(posedge clk);
  check(status.test_seq == seq, $sformatf("round %0d never started", seq));
  wait_us(us);
endtask

// The tick every second cycle, with round trips short enough for 50 us rounds. The engine's own
// assertions need a cycle without a tick between two ticks.
task automatic fast_time();
  tick_cycles = 2;
  rtt_lo = 4;
  rtt_hi = 12;
endtask

task automatic normal_time();
  tick_cycles = TickCycles;
endtask

// Disables the engine just after the returns of a round, so that no frame is in flight.
task automatic stop_after_round();
  wait_test(last_test + 1'b1);
  wait_cycles(TxLatency + rtt_hi + 30);
  at_negedge();
  cfg.enable = 1'b0;
  arrivals.delete();
  held_frames.delete();
  wait_cycles(Early + Late + 8);
endtask

function automatic arrival_t report_arrival(int port, ring_seq_t seq, ring_seq_t topo,
                                            int port_byte, longint at);
  arrival_t a;
  a.at = at;
  a.port = port;
  a.fields = '0;
  a.fields.kind = RING_LINK_DOWN;
  a.fields.seq = seq;
  a.fields.topo_seq = topo;
  a.fields.port = 8'(port_byte);
  a.fields.origin = Other;
  a.tstamp = 32'(at);
  return a;
endfunction

// ---------------------------------------------------------------------------------------
// Stale reports and the age of the last close
// ---------------------------------------------------------------------------------------

// A link-up report noted at round 0 asks for no urgent round.
task automatic link_up_ignored(string what);
  inject(1, RING_LINK_UP, 8'h00, 16'd0, status.topo_seq, 1, Other);
  wait_test(last_test + 1'b1);
  check(!sent[$].urgent, {what, ": the next round is urgent"});
  wait_us(20);
endtask

// Round 1 closes the ring at the enable. A report naming round 0 is stale until 16,384 rounds
// have started since then, which is during round 16,385. A link-up report noted at round 0
// follows the same count: ignored after 16,383 rounds, and after 16,384 it asks for an urgent
// round. There it arrives just before the link-down report that opens the ring, and an open
// manager makes no round urgent unless asked, so the urgent round shows that it was answered.
task automatic stale_age();
  ring_cfg_t c;
  int stale_before;
  $display("tb_ring_engine: link-down report older than the close after 16,384 rounds");
  reset_network();
  fast_time();
  c = base_cfg(1);
  c.interval_us = 50;
  start(c);
  wait_round(16'd2, 20);

  stale_before = counted(RCNT_STALE_REPORT);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, status.topo_seq, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale_before + 1,
        "report older than the close was not stale after one round");
  link_up_ignored("link-up report older than the closing round, one round after it");

  // 16,383 rounds since the close
  wait_round(16'd16384, 20);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, status.topo_seq, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale_before + 2, $sformatf(
        "after 16,383 rounds: state %s, %0d stale reports, expected closed and %0d",
        status.state.name(),
        counted(
            RCNT_STALE_REPORT
        ),
        stale_before + 2
        ));

  link_up_ignored("link-up report older than the closing round, 16,383 rounds after it");

  // 16,384 rounds, so the same report opens
  wait_round(16'd16385, 20);
  inject(1, RING_LINK_UP, 8'h00, 16'd0, status.topo_seq, 1, Other);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report after 16,384 rounds");
  check(counted(RCNT_STALE_REPORT) == stale_before + 2, "report after 16,384 rounds counted stale");
  wait_test(last_test + 1'b1);
  check(sent[$].urgent, "link-up report noted at round 0 after 16,384 rounds was not answered");

  wait_state(RING_CLOSED, 200, "close after the opening");
  wait_us(2 * 150 + 20);
  stop_after_round();
  normal_time();
endtask

// ---------------------------------------------------------------------------------------
// A closing return and a fresh report in adjacent cycles
// ---------------------------------------------------------------------------------------

// The ring is open and the round that would close it is held. Its two frames are released, the
// second one in cycle t, and a link-down report arrives in cycle t + offset, naming the held round
// or the round before it. The engine takes one frame per cycle, so the two meet in its close step
// (cycle t + 1) rather than at its input. Before the return the report finds the ring open and is
// ignored. In the close step a report that is not stale by the previous close wins, and the ring
// stays open. After it the report is judged against the new close, so the one naming the round
// before is stale and the other opens the ring again.
task automatic return_report_meeting();
  int offsets[8] = '{-2, -1, 1, 1, 2, 2, 3, 5};
  int older[8] = '{0, 0, 0, 1, 0, 1, 0, 0};
  $display("tb_ring_engine: closing return and fresh report in adjacent cycles");
  reset_network();
  rtt_hi = 100;
  start(base_cfg(1));
  wait_test(3);
  foreach (offsets[i]) begin
    ring_seq_t seq;
    longint at;
    arrival_t first, second;
    int opened, closed, stale;
    int closes_expected, openings_expected, stale_expected;
    wait_us(30);
    if (status.state != RING_OPEN) begin
      inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
      wait_state(RING_OPEN, 3, "fresh report");
    end
    wait_us(2);
    opened = counted(RCNT_OPENED);
    closed = counted(RCNT_CLOSED);
    stale  = counted(RCNT_STALE_REPORT);

    // hold both frames of the next round
    hold = '{1, 1};
    seq  = last_test;
    wait_test(seq + 1'b1);
    hold = '{0, 0};
    wait_us(45);
    check(held_frames.size() == 2 && status.state == RING_OPEN, $sformatf(
          "offset %0d: %0d frames held, state %s", offsets[i], held_frames.size(),
          status.state.name()));
    if (held_frames.size() != 2) break;

    at = cycle + 20;
    first = held_frames.pop_front();
    second = held_frames.pop_front();
    first.at = at - 8;
    first.tstamp = 32'(first.at);
    second.at = at;
    second.tstamp = 32'(at);
    add_arrival(first);
    add_arrival(second);
    add_arrival(report_arrival(0, seq + 1'b1 - ring_seq_t'(older[i]), status.topo_seq, 1,
                               at + offsets[i]));
    wait_us(20);

    closes_expected = int'(offsets[i] != 1);
    openings_expected = int'(offsets[i] > 1 && older[i] == 0);
    stale_expected = int'(offsets[i] > 1 && older[i] != 0);
    check(counted(RCNT_CLOSED) - closed == closes_expected &&
            counted(RCNT_OPENED) - opened == openings_expected &&
            counted(RCNT_STALE_REPORT) - stale == stale_expected, $sformatf(
          "report on round %0d %0d cycles from the return: %0d closes, %0d openings, %0d stale, expected %0d, %0d, %0d",
          seq + 1'b1 - ring_seq_t'(older[i]),
          offsets[i],
          counted(
              RCNT_CLOSED
          ) - closed,
          counted(
              RCNT_OPENED
          ) - opened,
          counted(
              RCNT_STALE_REPORT
          ) - stale,
          closes_expected,
          openings_expected,
          stale_expected
          ));
    wait_us(2 * 150 + 20);
  end
  stop();
endtask

// ---------------------------------------------------------------------------------------
// A second return asks for another urgent round
// ---------------------------------------------------------------------------------------

// Port p flaps twice. The first return makes round k urgent. The second comes while round k is
// still under way, after both its frames are back, so it asks for another urgent round, which the
// 140 us spacing puts at k + 2 (P = 100 us). Each flap opens the ring and the next round closes it.
task automatic second_return(int p);
  ring_seq_t seq;
  bit urgent[4];
  $display("tb_ring_engine: second return of port %0d during the urgent round of the first", p);
  reset_network();
  rtt_hi = 100;
  start(base_cfg(1));
  wait_test(3);
  wait_us(55);
  set_link(p, 0);
  wait_us(10);
  set_link(p, 1);

  // round k
  seq = last_test;
  wait_test(seq + 1'b1);
  urgent[0] = sent[$].urgent;
  wait_us(44);
  check(status.state == RING_CLOSED, $sformatf(
        "urgent round after the first return did not close the ring: state %s",
        status.state.name()));
  set_link(p, 0);
  wait_us(6);
  set_link(p, 1);
  for (int k = 1; k < 4; k++) begin
    wait_test(seq + 1'b1 + ring_seq_t'(k));
    urgent[k] = sent[$].urgent;
  end
  check(urgent[0] && !urgent[1] && urgent[2] && !urgent[3], $sformatf(
        "urgent flags of rounds k to k + 3: %0d %0d %0d %0d, expected 1 0 1 0",
        urgent[0],
        urgent[1],
        urgent[2],
        urgent[3]
        ));
  wait_us(60);
  check(status.state == RING_CLOSED && status.held == 2'b00, $sformatf(
        "after the second return: state %s, returned %b", status.state.name(), status.held));
  wait_us(2 * 150 + 20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// A restart with reports in flight
// ---------------------------------------------------------------------------------------

// Reports written before a restart arrive after it, one with a test sequence newer than the
// restarted ones and one older. Both are stale until round 1 has returned both ways, and after it
// a report older than round 1 is still stale while one naming round 1 opens.
task automatic restart_reports_manager();
  ring_seq_t old_test, old_topo;
  int stale_before;
  $display("tb_ring_engine: manager restart with link-down reports in flight");
  reset_network();
  start(base_cfg(1));
  wait_test(6);
  wait_us(30);
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report before the restart");
  wait_state(RING_CLOSED, 250, "close before the restart");
  old_test = status.test_seq;
  old_topo = status.topo_seq;
  wait_us(2 * 150 + 20);
  settle();

  at_negedge();
  cfg.enable = 1'b0;
  wait_us(600);
  arrivals.delete();
  hold = '{1, 1};
  at_negedge();
  cfg.enable = 1'b1;
  wait_test(1);
  check(sent[$].flags[FlagRestart], "round 1 after the restart without the restart flag");
  hold = '{0, 0};
  stale_before = counted(RCNT_STALE_REPORT);
  wait_us(10);
  inject(1, RING_LINK_DOWN, 8'h00, old_test, old_topo, 1, Other);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, 16'd0, 0, Other);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd1, 16'd0, 0, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale_before + 3, $sformatf(
        "reports before round 1 returned: state %s, %0d stale, expected closed and 3",
        status.state.name(),
        counted(
            RCNT_STALE_REPORT
        ) - stale_before
        ));

  // round 1 returns both ways and is kept as the round that closed the ring
  release_held();
  wait_us(10);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, 16'd0, 0, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale_before + 4,
        "report older than round 1 after its return was not stale");
  inject(0, RING_LINK_DOWN, 8'h00, 16'd1, 16'd0, 0, Other);
  wait_state(RING_OPEN, 3, "report naming round 1 after its return");
  check(counted(RCNT_STALE_REPORT) == stale_before + 4, "report naming round 1 counted stale");
  wait_state(RING_CLOSED, 250, "close after the restart");
  wait_us(2 * 150 + 20);
  stop();
endtask

// A client repeats link-down reports of port 0 behind a stalled generator when a restarted
// manager's test frame arrives. The copy offered keeps the sequences seen at the failure, and the
// copies behind it and every later one carry the restart frame's, with the test sequence one less.
task automatic restart_reports_client();
  longint since;
  ring_seq_t seqs[$], topos[$];
  bit ok;
  $display("tb_ring_engine: client repeating link-down reports when a manager restarts");
  reset_network();
  start(copies_cfg(8));
  inject(1, RING_TEST, 8'h00, 16'd40, 16'd9, 0, Manager);
  wait_us(10);
  stall(1);
  since = cycle;
  set_link(0, 0);
  wait_us(320);
  inject(1, RING_TEST, 8'h08, 16'd1, 16'd0, 0, Manager);
  wait_us(2);
  check(status.test_seq == 16'd1 && status.topo_seq == 16'd0, "restart frame's sequences not taken");
  wait_us(18);
  stall(0);
  wait_us(1200);
  foreach (sent[i]) begin
    if (sent_at[i] >= since && sent[i].kind == RING_LINK_DOWN) begin
      seqs.push_back(sent[i].seq);
      topos.push_back(sent[i].topo_seq);
    end
  end
  ok = seqs.size() == 8 && seqs[0] == 16'd40 && topos[0] == 16'd9;
  for (int i = 1; i < seqs.size(); i++) ok &= seqs[i] == 16'd0 && topos[i] == 16'd0;
  check(ok, $sformatf(
        "%0d link-down reports, first with sequences %0d and %0d, expected 8, the first with 40 and 9 and the rest with 0 and 0",
        seqs.size(),
        seqs.size() > 0 ? seqs[0] : 0,
        topos.size() > 0 ? topos[0] : 0
        ));
  set_link(0, 1);
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Held client ports and the round count
// ---------------------------------------------------------------------------------------

// Test rounds from the manager, marked open, each newer than the last. The client counts them for
// its held ports, so they can come as fast as the engine takes frames.
task automatic send_rounds(int rounds, ref ring_seq_t seq, input ring_seq_t topo);
  for (int i = 0; i < rounds; i++) begin
    seq += 1'b1;
    inject(0, RING_TEST, 8'h01, seq, topo, 0, Manager);
  end
endtask

// A release after a failed round whose sequence compares older than the held port's note. It frees
// the port only once the port has seen 16,384 rounds.
task automatic send_release(ring_seq_t failed, ref ring_seq_t topo);
  topo += 1'b1;
  inject(0, RING_TOPO, 8'h05, topo, failed, 0, Manager);
  wait_us(2);
endtask

// Port 1 is held with test sequence 100 noted. After 16,383 rounds a release naming round 99
// leaves it held, and after 16,384 the same release frees it. Held again, the port sees 32,770
// rounds, so the failed round of the next release is more than half the sequence space past the
// note and compares as older, and the release still frees it.
task automatic held_wrap();
  ring_seq_t seq, topo, noted;
  $display("tb_ring_engine: client port held for 16,384 and for 32,770 rounds");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  seq  = 16'd100;
  topo = 16'd8;
  inject(0, RING_TEST, 8'h01, seq, topo, 0, Manager);
  wait_us(5);
  set_link(1, 1);
  wait_us(5);
  noted = seq;
  check(status.held == 2'b10, "returned port 1 is not held");

  send_rounds(16_383, seq, topo);
  send_release(noted - 1'b1, topo);
  check(status.held == 2'b10, "release naming an older round freed the port after 16,383 rounds");
  wait_us(20);
  send_rounds(1, seq, topo);
  send_release(noted - 1'b1, topo);
  check(status.held == 2'b00, "release did not free the port after 16,384 rounds");

  // held again, across the wrap
  set_link(1, 0);
  wait_us(20);
  set_link(1, 1);
  wait_us(5);
  noted = seq;
  check(status.held == 2'b10, "port 1 is not held after its second return");
  send_rounds(32_770, seq, topo);
  check(!seq_newer(seq, noted), "the last round does not compare as older than the note");
  send_release(seq, topo);
  check(status.held == 2'b00, "release after 32,770 rounds did not free the port");
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// A test frame marked closed releases a held port only when its closing round is newer than the
// port's noted test sequence, whether or not it acts as a change. The rule before compared the
// frame's topology-change sequence with the noted one, which would have released the port here
// on the frame of round 32, whose change 9 is newer than the noted 8 but whose closing round is
// the noted 30.
task automatic closed_test_release();
  $display("tb_ring_engine: held port released by a test frame marked closed");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd30, 16'd8, 0, Manager, 16'd29);
  wait_us(5);
  set_link(1, 1);
  wait_us(5);
  check(status.held == 2'b10, "returned port 1 is not held");

  // the noted round and an older one close nothing, nor does a newer one in an open frame
  inject(0, RING_TEST, 8'h00, 16'd31, 16'd8, 0, Manager, 16'd29);
  inject(0, RING_TEST, 8'h00, 16'd32, 16'd9, 0, Manager, 16'd30);
  inject(0, RING_TEST, 8'h01, 16'd33, 16'd10, 0, Manager, 16'd33);
  wait_us(2);
  check(status.held == 2'b10 && status.topo_seq == 16'd10, $sformatf(
        "held %b, topology sequence %0d: released by a closing round not newer than the note, or by an open frame",
        status.held, status.topo_seq));

  // closing round 31 in a frame marked closed that acts as no change
  inject(0, RING_TEST, 8'h00, 16'd34, 16'd10, 0, Manager, 16'd31);
  wait_us(2);
  check(status.held == 2'b00, "test frame marked closed with a closing round newer than the note kept the port held");
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// ---------------------------------------------------------------------------------------
// Link-up reports to a closed manager
// ---------------------------------------------------------------------------------------

function automatic int topo_closed_since(longint since);
  int n;
  n = 0;
  foreach (sent[i]) if (sent_at[i] >= since && sent[i].kind == RING_TOPO && sent[i].flags == 8'h00) n++;
  return n;
endfunction

// The closing changes sent since a cycle, all of which must carry the closing round given.
function automatic bit closings_carry(longint since, ring_seq_t close, output int found);
  bit ok = 1;
  found = 0;
  foreach (sent[i]) begin
    if (sent_at[i] < since || sent[i].kind != RING_TOPO || sent[i].flags != 8'h00) continue;
    found++;
    ok &= sent[i].close_seq == close;
  end
  return ok;
endfunction

// A report noted at round t asks for an urgent round, whose return sends a closing change and
// becomes the closing round. Its repeats still carry t, which is now older than the closing
// round, so they are ignored even when bytes 18 and 19 carry the manager's new topology-change
// sequence (the rule before answered those). A second report that arrives during the urgent round
// asks for another one, which the closing change withdraws. A report noted at the closing round
// itself asks again, even with an old topology-change sequence (which the rule before ignored).
task automatic link_up_answers();
  ring_seq_t topo, seq, noted, close;
  longint since;
  int received, found;
  bit urgent[3];
  $display("tb_ring_engine: link-up reports and their repeats to a closed manager");
  reset_network();
  rtt_hi = 100;
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  topo = status.topo_seq;
  noted = status.test_seq;
  received = counted(RCNT_UP_RECEIVED);
  since = cycle;
  inject(1, RING_LINK_UP, 8'h00, noted, topo, 1, Other);

  // the urgent round, a second copy during it, and the two rounds after it
  seq = last_test;
  wait_test(seq + 1'b1);
  close = seq + 1'b1;
  urgent[0] = sent[$].urgent;
  wait_us(5);
  inject(0, RING_LINK_UP, 8'h00, noted, topo, 1, Other);
  for (int k = 1; k < 3; k++) begin
    wait_test(seq + 1'b1 + ring_seq_t'(k));
    urgent[k] = sent[$].urgent;
  end
  check(urgent[0] && !urgent[1] && !urgent[2], $sformatf(
        "urgent flags of the report's round and the two after it: %0d %0d %0d, expected 1 0 0",
        urgent[0],
        urgent[1],
        urgent[2]
        ));
  check(status.topo_seq == topo + 1'b1, "no closing change after the report's round");
  check(sent[$].close_seq == close, $sformatf(
        "test frame after the link-up round carries closing round %0d, expected %0d",
        sent[$].close_seq, close));

  // repeats noted before the closing round
  for (int k = 0; k < 3; k++) begin
    wait_us(40);
    inject(k % 2, RING_LINK_UP, 8'h00, noted, status.topo_seq, 1, Other);
    seq = last_test;
    wait_test(seq + 1'b1);
    check(!sent[$].urgent, "a repeat of an answered report asked for an urgent round");
  end
  wait_us(2 * 150 + 20);
  check(topo_closed_since(since) == 3 && status.topo_seq == topo + 1'b1, $sformatf(
        "%0d closing changes sent, topology sequence %0d, expected 3 and %0d",
        topo_closed_since(
            since
        ),
        status.topo_seq,
        topo + 1'b1
        ));
  check(closings_carry(since, close, found), $sformatf(
        "closing changes of the link-up round do not carry closing round %0d", close));

  // a report noted at the closing round, from another station and port
  since = cycle;
  inject(0, RING_LINK_UP, 8'h00, close, topo, 0, Rival);
  seq = last_test;
  wait_urgent(3);
  close = sent[$].seq;
  wait_us(60);
  check(status.topo_seq == topo + 2'd2, "a report noted at the closing round was not answered");
  wait_us(2 * 150 + 20);
  check(closings_carry(since, close, found) && found == 3, $sformatf(
        "%0d closing changes after the second link-up round, expected 3 with closing round %0d",
        found, close));
  check(counted(RCNT_UP_RECEIVED) - received == 6, $sformatf(
        "%0d link-up reports counted, expected 6", counted(RCNT_UP_RECEIVED) - received));
  wait_us(2 * 150 + 20);

  // On an open ring the first round after the opening is the report's urgent round. Its return
  // closes the ring, and the close withdraws the round that a second report asked for during it.
  wait_test(last_test + 1'b1);
  wait_us(30);
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "fresh report");
  since = cycle;
  inject(1, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  seq = last_test;
  wait_test(seq + 1'b1);
  urgent[0] = sent[$].urgent;
  wait_us(5);
  check(status.state == RING_OPEN, "open ring closed before the report's round returned");
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  for (int k = 1; k < 3; k++) begin
    wait_test(seq + 1'b1 + ring_seq_t'(k));
    urgent[k] = sent[$].urgent;
  end
  check(urgent[0] && !urgent[1] && !urgent[2] && status.state == RING_CLOSED, $sformatf(
        "open ring: urgent flags %0d %0d %0d, state %s, expected 1 0 0 and closed",
        urgent[0],
        urgent[1],
        urgent[2],
        status.state.name()
        ));
  wait_us(2 * 150 + 20);
  check(topo_closed_since(since) == 3, $sformatf(
        "open ring: %0d closing changes sent, expected 3", topo_closed_since(since)));
  stop();
endtask

// A normal round and then the urgent round of a link-up report lose both frames on a closed ring
// (N = 3). The link-up round carries the locate flag, and a report answering it opens the ring
// during the round. At its end the round has failed while a port is known to be Disabled, so the
// release goes out after the opening change: the topology-change sequence steps once for each,
// and the release replaces the opening's remaining copies. With `answered` clear no report comes,
// the round ends in the loss state, and nothing is sent.
task automatic link_up_opening_release(bit answered);
  ring_seq_t topo, seq, failed;
  longint since;
  int releases, openings, others;
  $display("tb_ring_engine: link-up round on a closed ring that loses both frames, %s",
           answered ? "answered by a report" : "with no report");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(45);
  topo = status.topo_seq;
  echo = '{0, 0};
  seq  = last_test;
  wait_test(seq + 1'b1);
  wait_us(30);
  since = cycle;
  inject(1, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  failed = seq + 2'd2;
  wait_test(failed);
  check(sent[$].urgent && sent[$].flags[FlagLocate], $sformatf(
        "the report's round: urgent %0d, locate %0d", sent[$].urgent, sent[$].flags[FlagLocate]));
  if (answered) begin
    wait_us(20);
    inject(0, RING_LINK_DOWN, 8'h00, failed, topo, 1, Other);
    wait_state(RING_OPEN, 3, "opening by the answer");
  end
  // the round ends 60 us after its start, and the release's last copy 2 S after that
  wait_us(40 + 2 * 150 + 20);

  releases = 0;
  openings = 0;
  others = 0;
  foreach (sent[i]) begin
    if (sent_at[i] < since || sent[i].kind != RING_TOPO) continue;
    if (sent[i].flags == 8'h05 && sent[i].seq == topo + 2'd2 && sent[i].topo_seq == failed)
      releases++;
    else if (sent[i].flags == 8'h01 && sent[i].seq == topo + 1'b1) openings++;
    else others++;
  end
  if (answered) begin
    check(counted(RCNT_OPENED) == 1, "opening not counted once");
    check(releases == 3 && openings >= 1 && others == 0 && status.topo_seq == topo + 2'd2,
          $sformatf(
          "%0d releases, %0d opening changes, %0d others, topology sequence %0d, expected 3, 1 or more, 0 and %0d",
          releases, openings, others, status.topo_seq, topo + 2'd2));
  end else begin
    check(counted(RCNT_OPENED) == 0 && releases + openings + others == 0 &&
            status.state == RING_LOSS && status.topo_seq == topo, $sformatf(
          "no report: %0d openings, %0d changes sent, state %s, topology sequence %0d",
          counted(RCNT_OPENED), releases + openings + others, status.state.name(),
          status.topo_seq));
  end

  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Restart hold
// ---------------------------------------------------------------------------------------

function automatic ring_cfg_t hold_cfg(int hold_us);
  ring_cfg_t c;
  c = base_cfg(1);
  c.hold_us = 16'(hold_us);
  return c;
endfunction

// A held manager shows only the hold bit, blocks both ports and sends nothing.
task automatic expect_held(int us, string what);
  longint since, limit, bad_at;
  string bad_text;
  since = cycle;
  limit = cycle + longint'(us) * TickCycles;
  bad_at = -1;
  while (cycle < limit) begin
    @(negedge clk);
    if (!(status.hold && status.state == RING_DISABLED && status.test_seq == '0 &&
          status.topo_seq == '0 && status.held == '0 && state[0] == PORT_BLOCKING &&
          state[1] == PORT_BLOCKING && !tx_valid) && bad_at < 0) begin
      bad_at = cycle;
      bad_text = $sformatf(
          "hold %0d, state %s, ports %s %s, request %0d",
          status.hold,
          status.state.name(),
          state[0].name(),
          state[1].name(),
          tx_valid
      );
    end
  end
  check(bad_at < 0 && taken_since(since) == 0, $sformatf(
        "%s: not held at cycle %0d (%s), %0d requests taken", what, bad_at, bad_text,
        taken_since(since)));
endtask

// Waits for the first test frame and checks that it came within a window of the expected start.
task automatic expect_start(longint start_at, string what);
  longint limit;
  limit = cycle + 4000 * TickCycles;
  while (!(tx_valid && tx.kind == RING_TEST) && cycle < limit) @(posedge clk);
  check(tx_valid && cycle >= start_at - TickCycles - 2 && cycle <= start_at + 3 * TickCycles + 4,
        $sformatf(
        "%s: first test frame requested at cycle %0d, start expected at %0d",
        what,
        cycle,
        start_at
        ));
  check(!status.hold, {what, ": hold bit still set after the start"});
endtask

task automatic disable_at_negedge();
  at_negedge();
  cfg.enable = 1'b0;
endtask

task automatic enable_at_negedge();
  at_negedge();
  cfg.enable = 1'b1;
endtask

// H = 300 us. An enable 100 us after the disable is held until the count reaches H, one 400 us
// after it starts at once, a disable during the wait restarts the count, and so does one that
// lasts a single cycle. Raising H extends the wait, lowering it below the count starts at once and
// writing 0 starts a held manager. A client is never held, and a core reset restarts the count.
// Each disable comes 55 us into a round, after its returns.
task automatic restart_hold();
  longint disabled_at;
  ring_cfg_t c;
  $display("tb_ring_engine: restart hold of a manager");
  reset_network();
  start(hold_cfg(0));
  wait_test(3);
  wait_us(55);

  // enable early
  disabled_at = cycle + 1;
  disable_at_negedge();
  cfg.hold_us = 16'd300;
  wait_us(100);
  enable_at_negedge();
  expect_held(195, "enabled 100 us after the disable");
  expect_start(disabled_at + 300 * TickCycles, "enabled 100 us after the disable");
  wait_test(2);
  wait_us(55);

  // enable after the hold
  disable_at_negedge();
  wait_us(400);
  enable_at_negedge();
  expect_start(cycle, "enabled 400 us after the disable");
  wait_test(2);
  wait_us(55);

  // disabled for one cycle with H = 0, which holds for the cycle of the first compare
  cfg.hold_us = 16'd0;
  disable_at_negedge();
  enable_at_negedge();
  begin
    int held_cycles;
    held_cycles = 0;
    repeat (4) begin
      @(posedge clk);
      held_cycles += int'(status.hold);
    end
    check(held_cycles == 1, $sformatf(
          "enabled one cycle after the disable with no hold: held %0d cycles, expected 1",
          held_cycles));
  end
  wait_test(2);
  wait_us(55);

  // disabled for one cycle
  disabled_at = cycle + 1;
  disable_at_negedge();
  cfg.hold_us = 16'd300;
  enable_at_negedge();
  expect_held(295, "enabled one cycle after the disable");
  expect_start(disabled_at + 300 * TickCycles, "enabled one cycle after the disable");
  wait_test(2);
  wait_us(55);

  // disable during the wait
  disable_at_negedge();
  wait_us(100);
  enable_at_negedge();
  expect_held(50, "enabled again 100 us after the disable");
  disabled_at = cycle + 1;
  disable_at_negedge();
  wait_us(100);
  enable_at_negedge();
  expect_held(195, "enabled 100 us after a disable during the wait");
  expect_start(disabled_at + 300 * TickCycles, "enabled 100 us after a disable during the wait");
  wait_test(2);
  wait_us(55);

  // hold raised during the wait and lowered again, still above the count
  disabled_at = cycle + 1;
  disable_at_negedge();
  wait_us(50);
  enable_at_negedge();
  wait_us(50);
  at_negedge();
  cfg.hold_us = 16'd500;
  expect_held(250, "hold raised to 500 us during the wait");
  at_negedge();
  cfg.hold_us = 16'd420;
  expect_held(65, "hold lowered to 420 us at 350 us");
  expect_start(disabled_at + 420 * TickCycles, "hold lowered to 420 us at 350 us");
  wait_test(2);
  wait_us(55);

  // hold lowered below the count, and written 0
  disable_at_negedge();
  cfg.hold_us = 16'd1000;
  wait_us(60);
  enable_at_negedge();
  expect_held(40, "hold of 1,000 us");
  at_negedge();
  cfg.hold_us = 16'd80;
  expect_start(cycle, "hold lowered to 80 us at 100 us");
  wait_test(2);
  wait_us(55);
  disable_at_negedge();
  cfg.hold_us = 16'd1000;
  wait_us(60);
  enable_at_negedge();
  expect_held(100, "hold of 1,000 us");
  at_negedge();
  cfg.hold_us = 16'd0;
  expect_start(cycle, "hold written 0");
  wait_test(2);
  wait_us(55);

  // raising the hold while the engine runs stops nothing
  at_negedge();
  cfg.hold_us = 16'd2000;
  wait_test(last_test + 2'd2);
  check(status.state == RING_CLOSED && !status.hold, "raising the hold stopped a running manager");
  wait_us(55);
  disable_at_negedge();
  wait_us(20);

  // a client starts at once
  c = base_cfg(0);
  c.hold_us = 16'd300;
  at_negedge();
  cfg = c;
  cfg.enable = 1'b0;
  enable_at_negedge();
  wait_us(2);
  check(!status.hold && status.state == RING_CLOSED, $sformatf(
        "client enabled within the hold: hold %0d, state %s", status.hold, status.state.name()));
  wait_us(20);
  disable_at_negedge();
  wait_us(20);

  // a manager enabled right after a core reset
  c = hold_cfg(200);
  at_negedge();
  cfg = c;
  cfg.enable = 1'b0;
  rst_n = 1'b0;
  wait_cycles(3);
  at_negedge();
  disabled_at = cycle + 1;
  rst_n = 1'b1;
  cfg.enable = 1'b1;
  expect_held(190, "enabled right after a core reset");
  expect_start(disabled_at + 200 * TickCycles, "enabled right after a core reset");
  wait_test(3);
  stop();
endtask

task automatic run_limit_tests();
  second_return(0);
  second_return(1);
  return_report_meeting();
  restart_reports_manager();
  restart_reports_client();
  held_wrap();
  closed_test_release();
  link_up_answers();
  restart_hold();
  stale_age();
endtask
