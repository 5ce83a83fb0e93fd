// Directed tests of the loss state, the locate flag and flagged link-down reports

int loss_irqs;
always @(posedge clk) if (irq.test_loss) loss_irqs++;

function automatic int changes_since(longint since, logic [7:0] flags);
  int n;
  n = 0;
  foreach (sent[i])
    if (sent_at[i] >= since && sent[i].kind == RING_TOPO && sent[i].flags == flags) n++;
  return n;
endfunction

function automatic int releases_of(longint since, ring_seq_t failed);
  int n;
  n = 0;
  foreach (sent[i])
    if (sent_at[i] >= since && sent[i].kind == RING_TOPO && sent[i].flags == 8'h05 &&
        sent[i].topo_seq == failed)
      n++;
  return n;
endfunction

// Every test frame sent since a cycle carries the locate flag.
function automatic bit all_located(longint since);
  foreach (sent[i])
    if (sent_at[i] >= since && sent[i].kind == RING_TEST && !sent[i].flags[FlagLocate]) return 0;
  return 1;
endfunction

// ---------------------------------------------------------------------------------------
// Loss state
// ---------------------------------------------------------------------------------------

// Loss in both directions waits with the secondary Blocking and every round located, until a
// round back both ways ends it with no change or one indication opens the ring. RegRingCnt 15
// counts each entry.
task automatic loss_both_ways();
  int entries, openings, irqs;
  ring_seq_t topo;
  longint since;
  $display("tb_ring_engine: loss in both directions");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(45);
  entries = counted(RCNT_LOSS);
  openings = counted(RCNT_OPENED);
  irqs = loss_irqs;

  echo = '{0, 0};
  wait_state(RING_LOSS, 400, "both directions lost");
  wait_us(2);
  check(!status.one_way && counted(RCNT_LOSS) == entries + 1 && loss_irqs > irqs, $sformatf(
        "loss state: one-way %0d, %0d entries counted, %0d test-loss causes", status.one_way,
        counted(RCNT_LOSS) - entries, loss_irqs - irqs));
  since = cycle;
  wait_us(300);
  check(status.state == RING_LOSS && secondary_state() == PORT_BLOCKING &&
          counted(RCNT_OPENED) == openings, $sformatf(
        "300 us into the loss state: state %s, secondary %s, %0d openings", status.state.name(),
        secondary_state().name(), counted(RCNT_OPENED) - openings));
  check(all_located(since), "test frame of the loss state without the locate flag");

  // a round back both ways ends it, and no topology change is sent
  topo = status.topo_seq;
  since = cycle;
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "return in the loss state");
  wait_us(20);
  check(status.topo_seq == topo && sent_count(RING_TOPO, since) == 0 &&
          counted(RCNT_OPENED) == openings && counted(RCNT_CLOSED) == 0, $sformatf(
        "end of the loss state: topology sequence %0d (was %0d), %0d changes sent",
        status.topo_seq, topo, sent_count(RING_TOPO, since)));
  wait_test(last_test + 1'b1);
  check(!sent[$].flags[FlagLocate], "normal round of a closed ring with the locate flag");

  // again, and one report opens it
  wait_us(45);
  echo = '{0, 0};
  wait_state(RING_LOSS, 400, "second loss in both directions");
  wait_us(2);
  check(counted(RCNT_LOSS) == entries + 2, "second entry not counted");
  wait_us(20);
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "one report in loss in both directions");
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// One-way loss opens on two ends. It turns into loss in both directions when both frames stop,
// with no new entry, and an end reported before that opens the ring then.
task automatic loss_one_way(bit reported);
  int entries;
  $display("tb_ring_engine: one-way loss turning into loss in both directions, %s",
           reported ? "one end reported before" : "no end reported");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(45);
  entries = counted(RCNT_LOSS);
  echo[1] = 0;
  wait_state(RING_LOSS, 800, "one-way loss");
  wait_us(2);
  check(status.one_way && counted(RCNT_LOSS) == entries + 1, $sformatf(
        "one-way loss: bit 3 %0d, %0d entries", status.one_way, counted(RCNT_LOSS) - entries));
  if (reported) begin
    inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 0, Other);
    wait_us(20);
    inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 0, Other);
    wait_us(5);
    check(status.state == RING_LOSS, "reports from one end opened one-way loss");
  end

  echo[0] = 0;
  if (reported) begin
    wait_state(RING_OPEN, 400, "both directions lost after one end reported");
  end else begin
    longint limit;
    limit = cycle + 400 * TickCycles;
    while (status.one_way && status.state == RING_LOSS && cycle < limit) @(posedge clk);
    wait_us(2);
    check(status.state == RING_LOSS && !status.one_way, $sformatf(
          "both directions lost: state %s, one-way %0d", status.state.name(), status.one_way));
    inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Rival);
    wait_state(RING_OPEN, 3, "one report after loss turned both ways");
  end
  check(counted(RCNT_LOSS) == entries + 1,
        "turning into loss in both directions counted as an entry");
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// In one-way loss the frames of a round are held. The one that returns on port 0 arrives, port 0
// goes down, and then the other arrives on port 1, so the round has come back both ways with a
// manager port down. The loss state must stay, with port 0 as one end, and a report from a second
// end opens the ring.
task automatic loss_return_port_down();
  ring_seq_t seq;
  arrival_t a;
  $display("tb_ring_engine: round back both ways in one-way loss with a manager port down");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(45);
  echo[1] = 0;
  wait_state(RING_LOSS, 800, "one-way loss");
  wait_us(2);
  check(status.one_way, "no one-way loss");

  echo[1] = 1;
  hold = '{1, 1};
  seq = last_test;
  wait_test(seq + 1'b1);
  hold = '{0, 0};
  wait_us(10);
  check(held_frames.size() == 2, $sformatf("%0d frames held, expected 2", held_frames.size()));
  if (held_frames.size() == 2) begin
    a = held_frames.pop_back();
    a.at = cycle + 1;
    a.tstamp = 32'(cycle);
    add_arrival(a);
    wait_us(2);
    set_link(0, 0);
    wait_us(2);
    release_held();
  end
  wait_us(60);
  check(status.state == RING_LOSS, $sformatf(
        "round back both ways with port 0 down: state %s, expected the loss state",
        status.state.name()));

  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 0, Other);
  wait_state(RING_OPEN, 3, "second end after port 0");
  set_link(0, 1);
  wait_state(RING_CLOSED, 400, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Locate flag
// ---------------------------------------------------------------------------------------

// A cut's first report is stale, so the ring stays closed. The urgent round carries the locate
// flag, and the report that answers it with the round's sequences opens the ring.
task automatic locate_finds_link();
  ring_seq_t close_seq, located;
  ring_state_e state_before;
  int stale;
  longint cut_at;
  $display("tb_ring_engine: stale report, then the locate round finds the link");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "first report");
  wait_state(RING_CLOSED, 250, "close");
  close_seq = status.test_seq;
  wait_us(2 * 150 + 20);
  wait_test(last_test + 1'b1);
  wait_us(45);

  echo = '{0, 0};
  cut_at = cycle;
  stale = counted(RCNT_STALE_REPORT);
  inject(0, RING_LINK_DOWN, 8'h00, close_seq - 1'b1, status.topo_seq, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale + 1,
        "stale report of the cut opened the ring or was not counted");
  wait_test(last_test + 1'b1);
  check(!sent[$].flags[FlagLocate], "normal round of a closed ring with the locate flag");
  answer_locate(2, 15, located, state_before);
  check(sent[$].urgent && state_before == RING_CLOSED, $sformatf(
        "locate round %0d: urgent %0d, state %s before the answer", located, sent[$].urgent,
        state_before.name()));
  wait_state(RING_OPEN, 3, "answer to the locate round");
  check((cycle - cut_at) / TickCycles <= 320, $sformatf("opened %0d us after the cut, target 320",
                                                         (cycle - cut_at) / TickCycles));
  check(counted(RCNT_STALE_REPORT) == stale + 1, "answer counted stale");
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// A client with port 1 Disabled answers a locate frame with R reports of port 1 carrying the
// frame's sequences, in place of the reports still repeating, and flushes nothing for them. The
// frame's topology-change sequence is older than the client's, so it acts as no change and the
// answers must carry it rather than the client's own. A locate frame on the Disabled port itself,
// one with both ports up, and a frame without the flag get no report.
task automatic client_locate();
  longint since, answered_at;
  int flushes, found, old_after;
  $display("tb_ring_engine: client answers to the locate flag");
  reset_network();
  start(copies_cfg(3));
  inject(0, RING_TEST, 8'h00, 16'd100, 16'd20, 0, Manager);
  wait_us(5);
  since = cycle;
  set_link(1, 0);
  wait_us(200);
  check(sent_with(RING_LINK_DOWN, since, 1, 16'd100, 16'd20, found) && found == 2, $sformatf(
        "%0d reports of the failure before the locate frame, expected 2 with 100 and 20", found));

  // a normal round without the flag asks for nothing
  inject(0, RING_TEST, 8'h00, 16'd101, 16'd20, 0, Manager);
  wait_us(20);
  check(frames_of(RING_LINK_DOWN, cycle - 20 * TickCycles, 1) == 0,
        "report sent on a test frame without the locate flag");

  flushes = flush_pulses;
  answered_at = cycle;
  inject(0, RING_TEST, 8'h06, 16'd102, 16'd19, 0, Manager);
  wait_us(2 * 150 + 20);
  check(sent_with(RING_LINK_DOWN, answered_at, 1, 16'd102, 16'd19, found) && found == 3, $sformatf(
        "%0d answers, expected 3 with sequences 102 and 19", found));
  foreach (sent[i]) begin
    if (sent_at[i] >= answered_at && sent[i].kind == RING_LINK_DOWN)
      check(sent[i].flags == 8'h00 && sent[i].urgent && sent[i].mask == 2'b01, $sformatf(
            "answer fields: %s", req_str(sent[i])));
  end
  check(flush_pulses == flushes, $sformatf("%0d flushes for the answers", flush_pulses - flushes));

  // a locate frame that arrives on the Disabled port itself
  since = cycle;
  inject_arriving(1, RING_TEST, 8'h06, 16'd103, 16'd19, Manager, 8);
  wait_us(200);
  check(frames_of(RING_LINK_DOWN, since, -1) == 0,
        "report sent for a locate frame on the Disabled port");

  // both ports up
  set_link(1, 1);
  wait_us(20);
  since = cycle;
  inject(0, RING_TEST, 8'h06, 16'd104, 16'd20, 0, Manager);
  wait_us(200);
  check(frames_of(RING_LINK_DOWN, since, -1) == 0, "report sent with both ports up");
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Release and returned marks need a ring port known to be Disabled
// ---------------------------------------------------------------------------------------

// An open manager's link-up round fails both ways. Without an indication, with a report older than
// the round, or with a flagged report, no release goes out. With its own port Disabled at the
// round's end, it does.
task automatic release_needs_indication();
  ring_seq_t topo, seq;
  longint since;
  $display("tb_ring_engine: release after a failed link-up round needs an indication");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(45);
  echo = '{0, 0};
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report");
  wait_us(3 * 150 + 20);

  topo = status.topo_seq;
  since = cycle;
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, topo, 0, Other);
  wait_urgent(3);
  seq = last_test;
  check(sent[$].flags[FlagLocate], "link-up round without the locate flag");
  wait_us(20);
  inject(1, RING_LINK_DOWN, 8'h00, seq - 1'b1, topo, 1, Other);
  wait_us(60);
  check(changes_since(since, 8'h05) == 0 && status.topo_seq == topo, $sformatf(
        "link-up round %0d failed with no indication: %0d releases, sequence %0d (was %0d)",
        seq, changes_since(since, 8'h05), status.topo_seq, topo));

  // a flagged report on the round's own sequence is no indication either
  since = cycle;
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, topo, 0, Other);
  wait_urgent(3);
  seq = last_test;
  wait_us(20);
  inject(1, RING_LINK_DOWN, 8'h08, seq, topo, 1, Rival);
  wait_us(60);
  check(changes_since(since, 8'h05) == 0 && status.topo_seq == topo, $sformatf(
        "link-up round %0d failed with a flagged report on it: %0d releases", seq,
        changes_since(since, 8'h05)));

  since = cycle;
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, topo, 0, Other);
  wait_urgent(3);
  seq = last_test;
  wait_us(20);
  set_link(1, 0);
  wait_us(50);
  check(releases_of(since, seq) >= 1 && status.topo_seq == topo + 1'b1, $sformatf(
        "link-up round %0d failed with port 1 Disabled: %0d releases, topology sequence %0d",
        seq, changes_since(since, 8'h05), status.topo_seq));
  wait_us(30);
  set_link(1, 1);
  echo = '{1, 1};
  wait_state(RING_CLOSED, 400, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Reports before a client's first test frame
// ---------------------------------------------------------------------------------------

// A closed manager takes a report with flag bit 3 as current whatever its sequences, while the
// same report without the flag is older than the last close and stale. Both ends of a link may
// send one.
task automatic flagged_report_manager();
  int stale;
  $display("tb_ring_engine: manager takes reports with flag bit 3 as current");
  reset_network();
  start(base_cfg(1));
  wait_test(4);
  wait_us(30);
  stale = counted(RCNT_STALE_REPORT);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd0, 16'd0, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale + 1,
        "report with sequence 0 and no flag was not stale");

  inject(0, RING_LINK_DOWN, 8'h08, 16'd0, 16'd0, 1, Other);
  wait_state(RING_OPEN, 3, "flagged report");
  check(counted(RCNT_STALE_REPORT) == stale + 1, "flagged report counted stale");
  wait_state(RING_CLOSED, 250, "close");
  wait_us(2 * 150 + 20);

  // both ends of one link restarted
  wait_test(last_test + 1'b1);
  wait_us(30);
  inject(1, RING_LINK_DOWN, 8'h08, 16'd0, 16'd0, 0, Rival);
  wait_state(RING_OPEN, 3, "flagged report of one end");
  inject(0, RING_LINK_DOWN, 8'h08, 16'd0, 16'd0, 1, Other);
  wait_us(5);
  check(counted(RCNT_STALE_REPORT) == stale + 1 && counted(RCNT_DOWN_RECEIVED) >= 4,
        "flagged reports of both ends");
  wait_state(RING_CLOSED, 250, "close");
  wait_us(2 * 150 + 20);
  stop();
endtask

// A client enabled on a running ring whose port fails before its first test frame sends its
// report with flag bit 3 and sequences 0. The copies after the first test frame carry that frame's
// sequences, the test sequence one less, without the flag.
task automatic flagged_report_client();
  longint since;
  int found;
  $display("tb_ring_engine: client report before its first test frame");
  reset_network();
  start(copies_cfg(3));
  wait_us(10);
  since = cycle;
  set_link(1, 0);
  wait_us(8);
  check(frames_of(RING_LINK_DOWN, since, 1) == 1 && sent[$].kind == RING_LINK_DOWN &&
          sent[$].flags == 8'h08 && sent[$].seq == 0 && sent[$].topo_seq == 0 &&
          sent[$].mask == 2'b01, $sformatf("first report: %s", req_str(sent[$])));
  wait_us(40);
  inject(0, RING_TEST, 8'h00, 16'd500, 16'd77, 0, Manager);
  wait_us(2 * 150);
  check(sent_with(RING_LINK_DOWN, since + 50 * TickCycles, 1, 16'd499, 16'd77, found) &&
          found == 2, $sformatf("%0d copies after the first test frame, expected 2 with 499 and 77",
                                found));
  foreach (sent[i])
    if (sent_at[i] > since + 50 * TickCycles && sent[i].kind == RING_LINK_DOWN)
      check(sent[i].flags == 8'h00, $sformatf("copy after the first test frame: %s",
                                              req_str(sent[i])));
  set_link(1, 1);
  wait_us(20);
  stop();
endtask

// The generator takes a flagged copy only while its port is Disabled and no frame arrives there.
// A copy due while a data frame arrives waits for its end. One due while the first test frame
// arrives goes out after it with that frame's sequences and no flag. One whose port comes up while
// it waits, or that falls due while the port is up, is dropped and not counted.
task automatic flagged_report_gate();
  longint since, busy_end;
  int counted_before;
  bit ok;
  $display("tb_ring_engine: generator gate of reports with flag bit 3");
  reset_network();
  start(copies_cfg(8));
  wait_us(10);
  since = cycle;
  set_link(0, 0);
  wait_us(5);
  check(frames_of(RING_LINK_DOWN, since, 0) == 1 && sent[$].flags == 8'h08,
        "first flagged copy not taken");

  // a data frame arrives across the second copy's due time
  wait_cycles(since + 140 * TickCycles - cycle);
  data_arriving(0, 30 * TickCycles);
  busy_end = cycle;
  wait_us(10);
  ok = frames_of(RING_LINK_DOWN, since, 0) == 2;
  foreach (sent[i])
    if (sent_at[i] > since + 10 * TickCycles && sent[i].kind == RING_LINK_DOWN)
      ok &= sent_at[i] >= busy_end - 2 && sent[i].flags == 8'h08 && sent[i].seq == 0;
  check(ok, "second copy taken while a frame arrived, or not taken after it");

  // the first test frame arrives across the third copy's due time
  wait_cycles(since + 290 * TickCycles - cycle);
  inject_arriving(0, RING_TEST, 8'h00, 16'd500, 16'd77, Manager, 30 * TickCycles);
  busy_end = cycle;
  wait_us(10);
  check(frames_of(RING_LINK_DOWN, since, 0) == 3 && sent[$].flags == 8'h00 &&
          sent[$].seq == 16'd499 && sent[$].topo_seq == 16'd77, $sformatf(
        "copy after the first test frame: %s", req_str(sent[$])));
  check(status.test_seq == 16'd500 && status.topo_seq == 16'd77,
        "test frame on the Disabled port not taken");
  set_link(0, 1);
  wait_us(20);
  stop();

  // the port comes up while a copy waits for the generator
  reset_network();
  start(copies_cfg(8));
  wait_us(10);
  counted_before = counted(RCNT_DOWN_SENT);
  since = cycle;
  set_link(0, 0);
  wait_us(5);
  wait_cycles(since + 140 * TickCycles - cycle);
  stall(1);
  wait_us(25);
  set_link(0, 1);
  wait_us(25);
  stall(0);
  wait_us(300);
  check(frames_of(RING_LINK_DOWN, since, 0) == 1 && counted(RCNT_DOWN_SENT) - counted_before == 1,
        $sformatf("%0d flagged copies taken, %0d counted after the port came up, expected 1, 1",
                  frames_of(RING_LINK_DOWN, since, 0), counted(RCNT_DOWN_SENT) - counted_before));
  stop();
endtask

// Before its first test frame a client does not know the sequences that a topology change would
// be compared with, so a change releases no held port and stops no link-down reports. After the
// first test frame, a newer change marked closed releases the port.
task automatic change_before_first_test();
  longint since;
  $display("tb_ring_engine: topology changes before a client's first test frame");
  reset_network();
  start(copies_cfg(3));
  wait_us(10);
  set_link(0, 0);
  wait_us(10);
  set_link(0, 1);
  wait_us(10);
  check(status.held == 2'b01, "returned port 0 is not held");
  since = cycle;
  set_link(1, 0);
  wait_us(10);
  inject(0, RING_TOPO, 8'h00, 16'd5, 16'd5, 0, Manager);
  inject(0, RING_TOPO, 8'h01, 16'd6, 16'd6, 0, Manager);
  wait_us(2 * 150 + 20);
  check(status.held == 2'b01 && state[0] == PORT_BLOCKING,
        "change before the first test frame released the held port");
  check(frames_of(RING_LINK_DOWN, since, 1) == 3, $sformatf(
        "%0d reports of port 1 after an open change before the first test frame, expected 3",
        frames_of(RING_LINK_DOWN, since, 1)));

  inject(0, RING_TEST, 8'h00, 16'd10, 16'd6, 0, Manager);
  inject(0, RING_TOPO, 8'h00, 16'd7, 16'd7, 0, Manager, 16'd10);
  wait_us(5);
  check(status.held == 2'b00 && state[0] == PORT_FORWARDING,
        "newer closed change after the first test frame did not release");
  set_link(1, 1);
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Manager restart
// ---------------------------------------------------------------------------------------

// Until a round returns both ways after the enable, a report counts only without flag bit 3 and
// with a test sequence from the first locate round to the current round.
task automatic restart_range();
  int stale;
  $display("tb_ring_engine: reports during the manager's restart");
  reset_network();
  echo = '{0, 0};
  start(base_cfg(1));
  wait_test(1);
  stale = counted(RCNT_STALE_REPORT);
  wait_us(20);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd1, 16'd0, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale + 1,
        "report before any locate round not stale");

  wait_test(2);
  check(sent[$].flags == 8'h0E, $sformatf("round 2 flags %02h, expected restart, locate and urgent",
                                          sent[$].flags));
  wait_us(10);
  inject(0, RING_LINK_DOWN, 8'h08, 16'd2, 16'd0, 1, Other);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd1, 16'd0, 1, Other);
  inject(0, RING_LINK_DOWN, 8'h00, 16'd3, 16'd0, 1, Other);
  wait_us(5);
  check(status.state == RING_CLOSED && counted(RCNT_STALE_REPORT) == stale + 4, $sformatf(
        "flagged report, reports on rounds 1 and 3 in round 2: state %s, %0d stale, expected 3",
        status.state.name(), counted(RCNT_STALE_REPORT) - stale - 1));
  inject(0, RING_LINK_DOWN, 8'h00, 16'd2, 16'd0, 1, Other);
  wait_state(RING_OPEN, 3, "report on the first locate round");
  check(counted(RCNT_STALE_REPORT) == stale + 4, "report on the first locate round counted stale");
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2 * 150 + 20);
  stop();
endtask

task automatic run_loss_tests();
  loss_both_ways();
  loss_one_way(0);
  loss_one_way(1);
  loss_return_port_down();
  locate_finds_link();
  client_locate();
  release_needs_indication();
  flagged_report_manager();
  flagged_report_client();
  flagged_report_gate();
  change_before_first_test();
  restart_range();
endtask
