// Directed tests of the closing round, the echo after a flush and the drop-window waits

// Holds a neighbour back, so that it shows only what the test sends, or lets it follow again.
task automatic hold_neighbour(int p, bit held);
  at_negedge();
  neighbour_follows[p] = !held;
endtask

// the closing rounds carried by the test frames of a range of rounds
function automatic bit rounds_carry(longint since, ring_seq_t first, ring_seq_t last,
                                    ring_seq_t close, output int found);
  bit ok = 1;
  found = 0;
  foreach (sent[i]) begin
    if (sent_at[i] < since || sent[i].kind != RING_TEST || seq_newer(first, sent[i].seq) ||
        seq_newer(sent[i].seq, last))
      continue;
    found++;
    ok &= sent[i].close_seq == close;
  end
  return ok;
endfunction

function automatic int topo_with(longint since, logic [7:0] flags, ring_seq_t close);
  int n;
  n = 0;
  foreach (sent[i])
    if (sent_at[i] >= since && sent[i].kind == RING_TOPO && sent[i].flags == flags &&
        sent[i].close_seq == close)
      n++;
  return n;
endfunction

// ---------------------------------------------------------------------------------------
// Closing round
// ---------------------------------------------------------------------------------------

// The closing round is 0 until round 1 returns both ways, which ends the restart. An opening
// carries it unchanged, the round that closes the ring again replaces it, and so does a link-up
// round that returns on a closed ring. The end of the loss state leaves it. An engine that does
// not write bytes 22 and 23 fails at the first round after the restart.
task automatic closing_round_frames();
  ring_seq_t close, first;
  longint since, started;
  int found;
  $display("tb_ring_engine: closing round in test frames and topology changes");
  reset_network();
  started = cycle;
  start(base_cfg(1));
  wait_test(4);
  check(rounds_carry(started, 16'd1, 16'd1, 16'd0, found) && found == 1, "round 1 does not carry 0");
  check(rounds_carry(started, 16'd2, 16'd4, 16'd1, found) && found == 3, $sformatf(
        "rounds 2 to 4 after the restart: %0d frames, expected 3 carrying closing round 1", found));

  // opening, then the closing round
  wait_us(40);
  since = cycle;
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report");
  first = last_test + 1'b1;
  wait_state(RING_CLOSED, 250, "close");
  close = last_test;
  check(topo_with(since, 8'h01, 16'd1) >= 1, "opening change does not carry closing round 1");
  wait_us(2 * 150 + 20);
  check(topo_with(since, 8'h00, close) == 3, $sformatf(
        "%0d closing changes carry the closing round %0d, expected 3", topo_with(since, 8'h00,
                                                                                 close), close));
  check(rounds_carry(started, first + 1'b1, last_test, close, found) && found >= 2, $sformatf(
        "rounds after the closing by round %0d do not carry it", close));

  // the loss state and its end leave it
  wait_us(45);
  echo = '{0, 0};
  wait_state(RING_LOSS, 400, "loss");
  first = last_test;
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "end of the loss state");
  wait_test(last_test + 2'd2);
  check(rounds_carry(started, first, last_test, close, found) && found >= 3, $sformatf(
        "rounds of the loss state and after its end do not carry closing round %0d", close));

  // a link-up round on a closed ring sets it
  wait_us(30);
  since = cycle;
  inject(1, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_urgent(3);
  close = last_test;
  wait_test(last_test + 1'b1);
  check(sent[$].close_seq == close, $sformatf(
        "round after the link-up round %0d carries closing round %0d", close, sent[$].close_seq));
  wait_us(2 * 150 + 20);
  check(topo_with(since, 8'h00, close) == 3, $sformatf(
        "%0d changes of the link-up round carry closing round %0d, expected 3",
        topo_with(since, 8'h00, close), close));
  stop();
endtask

// Port 1 returns with test sequence 40 noted. Changes marked closed free it only with a closing
// round newer than 40. The first one is newer than the noted topology-change sequence and would
// have freed it under the rule before, and so would the test frame after it.
task automatic closed_change_release();
  $display("tb_ring_engine: client releases by the closing round of a change marked closed");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd40, 16'd7, 0, Manager, 16'd38);
  wait_us(5);
  set_link(1, 1);
  wait_us(5);
  check(status.held == 2'b10, "returned port 1 is not held");

  inject(0, RING_TOPO, 8'h00, 16'd8, 16'd8, 0, Manager, 16'd40);
  inject(0, RING_TEST, 8'h00, 16'd41, 16'd8, 0, Manager, 16'd40);
  inject(0, RING_TOPO, 8'h00, 16'd9, 16'd9, 0, Manager, 16'd39);
  inject(0, RING_TOPO, 8'h05, 16'd10, 16'd40, 0, Manager, 16'd41);
  wait_us(5);
  check(status.held == 2'b10, $sformatf(
        "held %b after changes whose closing round is not newer than the note", status.held));

  inject(0, RING_TOPO, 8'h00, 16'd11, 16'd11, 0, Manager, 16'd41);
  wait_us(5);
  check(status.held == 2'b00 && state[1] == PORT_FORWARDING,
        "closed change with closing round 41 did not release the port noted at 40");
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// A held port that has seen 16,384 rounds is freed by any closing, even one whose closing round
// is its note.
task automatic closed_change_old_note();
  ring_seq_t seq, topo;
  $display("tb_ring_engine: closing of a port held for 16,384 rounds");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  seq  = 16'd500;
  topo = 16'd20;
  inject(0, RING_TEST, 8'h01, seq, topo, 0, Manager, 16'd499);
  wait_us(5);
  set_link(1, 1);
  wait_us(5);
  check(status.held == 2'b10, "returned port 1 is not held");
  send_rounds(16_383, seq, topo);
  inject(0, RING_TOPO, 8'h00, topo + 1'b1, topo + 1'b1, 0, Manager, 16'd500);
  topo += 1'b1;
  wait_us(2);
  check(status.held == 2'b10, "closing round equal to the note freed the port after 16,383 rounds");
  send_rounds(1, seq, topo);
  inject(0, RING_TOPO, 8'h00, topo + 1'b1, topo + 1'b1, 0, Manager, 16'd500);
  wait_us(2);
  check(status.held == 2'b00, "closing did not free the port after 16,384 rounds");
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// ---------------------------------------------------------------------------------------
// Echo after a flush
// ---------------------------------------------------------------------------------------

int echo_pulses[2];
always @(posedge clk) for (int p = 0; p < 2; p++) if (echo_out[p]) echo_pulses[p]++;

// Every flush asks for a continuity frame on each ring port that is up: a client's change, its
// own port failing (port 1 only), a report from another station, and a manager's opening and
// closing. The node checks each flush against its echoes. Here the counts are compared too.
task automatic echo_after_flush();
  int flushes, echoes[2];
  $display("tb_ring_engine: continuity frame asked for after every flush");
  reset_network();
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd10, 16'd3, 0, Manager, 16'd9);
  wait_us(5);
  flushes = flush_pulses;
  echoes = echo_pulses;
  inject(0, RING_TOPO, 8'h01, 16'd4, 16'd4, 0, Manager, 16'd9);
  wait_us(2);
  inject(1, RING_LINK_DOWN, 8'h00, 16'd10, 16'd4, 1, Other);
  wait_us(2);
  check(flush_pulses - flushes == 2 && echo_pulses[0] - echoes[0] == 2 &&
          echo_pulses[1] - echoes[1] == 2, $sformatf(
        "%0d flushes, %0d and %0d echoes, expected 2, 2 and 2", flush_pulses - flushes,
        echo_pulses[0] - echoes[0], echo_pulses[1] - echoes[1]));
  flushes = flush_pulses;
  echoes = echo_pulses;
  set_link(0, 0);
  wait_us(2);
  check(flush_pulses - flushes == 1 && echo_pulses[1] - echoes[1] == 1, $sformatf(
        "port 0 down: %0d flushes, %0d echoes on port 1, expected 1 and 1",
        flush_pulses - flushes, echo_pulses[1] - echoes[1]));
  set_link(0, 1);
  wait_us(20);
  stop();

  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  flushes = flush_pulses;
  echoes = echo_pulses;
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report");
  wait_us(2);
  check(flush_pulses - flushes == 1 && echo_pulses[0] - echoes[0] == 1 &&
          echo_pulses[1] - echoes[1] == 1, $sformatf(
        "manager opening: %0d flushes, %0d and %0d echoes, expected 1 each",
        flush_pulses - flushes, echo_pulses[0] - echoes[0], echo_pulses[1] - echoes[1]));
  wait_state(RING_CLOSED, 250, "close");
  wait_us(2 * 150 + 20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// A client's sequence moves only with a flush
// ---------------------------------------------------------------------------------------

// The first test frame after the enable and a restart frame flush and open the other port's
// window when they carry a topology-change sequence other than the client's, older or newer, and
// not when it is the same. A restart frame ends every wait, and the one it opens itself starts
// again. Before, neither frame flushed unless it acted as a newer change.
task automatic restart_moves_sequence();
  int flushes, windows;
  $display("tb_ring_engine: first and restart test frames that move a client's sequence");
  reset_network();
  start(base_cfg(0));
  wait_us(5);
  hold_neighbour(1, 1);
  flushes = flush_pulses;
  inject(0, RING_TEST, 8'h00, 16'd100, 16'd0, 0, Manager, 16'd99);
  wait_us(3);
  check(flush_pulses == flushes && window_wait == 2'b00,
        "first test frame with the client's own sequence 0 flushed or waits");

  // a test frame that acts as change 6, then a restart frame with an older sequence
  inject(0, RING_TEST, 8'h01, 16'd101, 16'd6, 0, Manager, 16'd99);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf("change 6 in a test frame: wait %b, expected 10",
                                        window_wait));
  show(1, 16'd6);
  wait_us(1);
  flushes = flush_pulses;
  windows = window_pulses;
  inject(0, RING_TEST, 8'h08, 16'd3, 16'd2, 0, Manager, 16'd0);
  wait_us(3);
  check(flush_pulses == flushes + 1 && window_pulses == windows + 1 && status.topo_seq == 16'd2,
        $sformatf("restart frame with older change 2: %0d flushes, %0d windows, sequence %0d",
                  flush_pulses - flushes, window_pulses - windows, status.topo_seq));

  // a wait, then a restart frame that ends it and moves nothing
  inject(0, RING_TOPO, 8'h01, 16'd9, 16'd9, 0, Manager, 16'd0);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf("change 9: wait %b, expected 10", window_wait));
  flushes = flush_pulses;
  inject(0, RING_TEST, 8'h09, 16'd4, 16'd9, 0, Manager, 16'd0);
  wait_us(3);
  check(window_wait == 2'b00 && flush_pulses == flushes, $sformatf(
        "restart frame with the client's own sequence: wait %b, %0d flushes", window_wait,
        flush_pulses - flushes));

  // a restart frame that moves the sequence waits for it
  inject(0, RING_TEST, 8'h09, 16'd5, 16'd12, 0, Manager, 16'd0);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf("restart frame with change 12: wait %b, expected 10",
                                        window_wait));
  show(1, 16'd12);
  wait_us(1);
  check(window_wait == 2'b00, "wait for 12 did not end when the neighbour showed it");
  hold_neighbour(1, 0);
  wait_us(20);
  stop();
endtask

// A restart frame releases no held port, even one marked closed that acts as a newer change and
// carries a closing round newer than the note. The next closed test frame does.
task automatic restart_releases_nothing();
  $display("tb_ring_engine: a restart frame releases no held port");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd50, 16'd3, 0, Manager, 16'd49);
  wait_us(5);
  set_link(1, 1);
  wait_us(5);
  check(status.held == 2'b10, "returned port 1 is not held");
  inject(0, RING_TEST, 8'h08, 16'd60, 16'd4, 0, Manager, 16'd60);
  wait_us(3);
  check(status.held == 2'b10 && status.topo_seq == 16'd4, $sformatf(
        "restart frame with change 4 and closing round 60: held %b, sequence %0d", status.held,
        status.topo_seq));
  inject(0, RING_TEST, 8'h00, 16'd61, 16'd4, 0, Manager, 16'd60);
  wait_us(3);
  check(status.held == 2'b00, "closed test frame with closing round 60, newer than the note 59, kept the port held");
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// ---------------------------------------------------------------------------------------
// Held port noted by a restart frame
// ---------------------------------------------------------------------------------------

// The model must hold the port with the note that the case is about, so that a wrong model
// cannot make these tests pass. The engine's held bit and port state must then equal the model's.
task automatic expect_note(int p, bit held, ring_seq_t note, string what);
  bit model_held;
  model_held = unit.chk.model.status.held[p];
  check(model_held == held && (!held || unit.chk.model.noted_test[p] == note), $sformatf(
        "%s: model holds port %0d %0d with note %0d, expected %0d and %0d", what, p, model_held,
        unit.chk.model.noted_test[p], held, note));
  check(status.held[p] == model_held && state[p] == unit.chk.model.port_state(p), $sformatf(
        "%s: port %0d held %0d and %s, model %0d and %s", what, p, status.held[p],
        state[p].name(), model_held, unit.chk.model.port_state(p).name()));
endtask

// the link-up reports of port p since a cycle, which must carry the note of the model
task automatic expect_link_up_note(int p, longint since, string what);
  int found;
  ring_seq_t note, topo;
  note = unit.chk.model.noted_test[p];
  topo = unit.chk.model.noted_topo[p];
  check(sent_with(RING_LINK_UP, since, p, note, topo, found) && found >= 1, $sformatf(
        "%s: %0d link-up reports of port %0d, expected at least one, all with %0d and %0d", what,
        found, p, note, topo));
endtask

// Round 1 of a restarted manager passes the client on port `side`. The other port then fails and
// comes back held with round 1 noted, and the other frame of round 1 arrives through it with the
// restart flag. The note stays 1, because that frame says nothing of the port's link after its
// return. The closing round 1 that ends the restart then frees nothing (a note of 0 would be freed
// by round 2's test frame), and neither do the frames of the link-up round 3. The closing change
// of round 3 frees it.
task automatic restart_same_round_note(int side);
  int other;
  longint since;
  other = 1 - side;
  $display("tb_ring_engine: restart frame of a round taken on port %0d, held port %0d", side,
           other);
  reset_network();
  start(base_cfg(0));

  // sequences from before the restart
  inject(side, RING_TEST, 8'h00, 16'd40, 16'd12, 0, Manager, 16'd38);
  wait_us(5);

  // restart round 1 on one side, then the other port fails and comes back
  inject(side, RING_TEST, 8'h08, 16'd1, 16'd0, 0, Manager, 16'd0);
  wait_us(5);
  check(status.test_seq == 16'd1 && status.topo_seq == 16'd0, $sformatf(
        "restart round 1: sequences %0d and %0d, expected 1 and 0", status.test_seq,
        status.topo_seq));
  set_link(other, 0);
  wait_us(10);
  set_link(other, 1);
  wait_us(10);
  expect_note(other, 1, 16'd1, "return after round 1");

  // the other frame of round 1 through the held port
  since = cycle;
  inject(other, RING_TEST, 8'h08, 16'd1, 16'd0, 0, Manager, 16'd0);
  wait_us(3);
  expect_note(other, 1, 16'd1, "other frame of restart round 1");
  wait_us(160);
  expect_link_up_note(other, since, "after the other frame of round 1");

  // round 2 carries closing round 1 from the end of the restart
  inject(side, RING_TEST, 8'h00, 16'd2, 16'd0, 0, Manager, 16'd1);
  wait_us(3);
  expect_note(other, 1, 16'd1, "round 2 with closing round 1");
  inject(other, RING_TEST, 8'h00, 16'd2, 16'd0, 0, Manager, 16'd1);
  wait_us(3);
  expect_note(other, 1, 16'd1, "round 2 through the held port");

  // the link-up round and its closing change
  wait_us(40);
  inject(side, RING_TEST, 8'h06, 16'd3, 16'd0, 0, Manager, 16'd1);
  inject(other, RING_TEST, 8'h06, 16'd3, 16'd0, 0, Manager, 16'd1);
  wait_us(3);
  expect_note(other, 1, 16'd1, "link-up round 3");
  inject(side, RING_TOPO, 8'h00, 16'd1, 16'd1, 0, Manager, 16'd3);
  wait_us(3);
  expect_note(other, 0, 16'd0, "closing change of round 3");
  check(state[other] == PORT_FORWARDING, $sformatf(
        "closing change with closing round 3 left port %0d %s", other, state[other].name()));
  wait_us(20);
  stop();
endtask

// The held port is noted with round 1 when the restart frame of round 2 arrives, the first frame
// of that round at the client. The note is one less than the frame's, as for any restart frame of
// a round not yet taken, so a closing round 1 frees nothing and a closing round 2 frees the port.
task automatic restart_newer_round_note(int side);
  int other;
  longint since;
  other = 1 - side;
  $display("tb_ring_engine: restart frame of a newer round through held port %0d", 1 - side);
  reset_network();
  start(base_cfg(0));
  inject(side, RING_TEST, 8'h00, 16'd40, 16'd12, 0, Manager, 16'd38);
  wait_us(5);
  inject(side, RING_TEST, 8'h08, 16'd1, 16'd0, 0, Manager, 16'd0);
  wait_us(5);
  set_link(other, 0);
  wait_us(10);
  set_link(other, 1);
  wait_us(10);
  expect_note(other, 1, 16'd1, "return after round 1");

  // urgent restart round 2 with the locate flag, through the held port only
  since = cycle;
  inject(other, RING_TEST, 8'h0E, 16'd2, 16'd0, 0, Manager, 16'd0);
  wait_us(3);
  check(status.test_seq == 16'd2, $sformatf("restart round 2: test sequence %0d", status.test_seq));
  expect_note(other, 1, 16'd1, "restart frame of round 2");
  wait_us(160);
  expect_link_up_note(other, since, "after the restart frame of round 2");

  // closing round 1 frees nothing, closing round 2 frees the port
  inject(side, RING_TEST, 8'h00, 16'd3, 16'd0, 0, Manager, 16'd1);
  wait_us(3);
  expect_note(other, 1, 16'd1, "round 3 with closing round 1");
  inject(side, RING_TEST, 8'h00, 16'd4, 16'd0, 0, Manager, 16'd2);
  wait_us(3);
  expect_note(other, 0, 16'd0, "round 4 with closing round 2");
  check(state[other] == PORT_FORWARDING, $sformatf(
        "test frame with closing round 2 left port %0d %s", other, state[other].name()));
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Neighbour-shown sequence
// ---------------------------------------------------------------------------------------

// Port 1 of a client waits for a change received on port 0. Reports received on port 1 and an
// older continuity frame do not end the wait. A test frame (bytes 18 and 19), a topology change
// (bytes 16 and 17) and a continuity frame do. A value newer than the client's own ends no wait,
// every showing frame replaces the value, older or not, and after an enable nothing is known.
task automatic neighbour_shown();
  $display("tb_ring_engine: sequences shown by the neighbour");
  reset_network();
  start(base_cfg(0));
  hold_neighbour(1, 1);
  inject(0, RING_TEST, 8'h00, 16'd50, 16'd3, 0, Manager, 16'd49);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf(
        "first test frame with change 3, nothing shown yet: wait %b, expected 10", window_wait));
  show(1, 16'd2);
  inject(1, RING_LINK_DOWN, 8'h00, 16'd50, 16'd3, 0, Other);
  inject(1, RING_LINK_UP, 8'h00, 16'd50, 16'd3, 0, Other);
  wait_us(2);
  check(window_wait == 2'b10, $sformatf(
        "wait for 3 after continuity 2 and reports carrying 3: wait %b, expected 10",
        window_wait));
  inject(1, RING_TEST, 8'h00, 16'd51, 16'd3, 0, Manager, 16'd49);
  wait_us(2);
  check(window_wait == 2'b00, "test frame carrying 3 on port 1 did not end the wait");

  inject(0, RING_TOPO, 8'h01, 16'd4, 16'd4, 0, Manager, 16'd49);
  wait_us(2);
  check(window_wait == 2'b10, $sformatf("change 4: wait %b, expected 10", window_wait));
  inject(1, RING_TOPO, 8'h01, 16'd4, 16'd4, 0, Manager, 16'd49);
  wait_us(2);
  check(window_wait == 2'b00, "change 4 received on port 1 did not end the wait");

  inject(0, RING_TOPO, 8'h00, 16'd5, 16'd5, 0, Manager, 16'd51);
  wait_us(2);
  check(window_wait == 2'b10, $sformatf("change 5: wait %b, expected 10", window_wait));
  show(1, 16'd20);
  wait_us(1);
  check(window_wait == 2'b10, "continuity frame showing 20, newer than the client's 5, ended the wait");
  show(1, 16'd5);
  wait_us(1);
  check(window_wait == 2'b00, "continuity frame showing 5 did not end the wait for 5");

  // 20 ends no wait for 9, nor does 7. After 20 and then 7, an older change 6 needs no wait.
  show(1, 16'd20);
  inject(0, RING_TOPO, 8'h01, 16'd9, 16'd9, 0, Manager, 16'd51);
  wait_us(2);
  check(window_wait == 2'b10, $sformatf("change 9 with 20 shown: wait %b, expected 10",
                                        window_wait));
  show(1, 16'd7);
  wait_us(1);
  check(window_wait == 2'b10, "continuity frame showing 7 ended the wait for 9");
  inject(0, RING_TOPO, 8'h01, 16'd6, 16'd6, 0, Manager, 16'd51);
  wait_us(2);
  check(window_wait == 2'b10, $sformatf("older change 6: wait %b, expected 10", window_wait));
  show(1, 16'd9);
  wait_us(1);
  check(window_wait == 2'b00, "continuity frame showing 9 did not end the wait");
  show(1, 16'd20);
  show(1, 16'd7);
  inject(0, RING_TOPO, 8'h01, 16'd6, 16'd6, 0, Manager, 16'd51);
  wait_us(2);
  check(window_wait == 2'b00, "older change 6 after 20 and then 7 were shown waits, as if 20 were kept");

  // after a disable and an enable nothing is known, so an older change waits too
  at_negedge();
  cfg.enable = 1'b0;
  wait_us(5);
  at_negedge();
  cfg.enable = 1'b1;
  inject(0, RING_TEST, 8'h00, 16'd60, 16'd1, 0, Manager, 16'd59);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf(
        "change 1 after the enable, 20 shown before it: wait %b, expected 10", window_wait));
  show(1, 16'd1);
  wait_us(1);
  check(window_wait == 2'b00, "continuity frame showing 1 did not end the wait");
  hold_neighbour(1, 0);
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Window waits
// ---------------------------------------------------------------------------------------

// W = 16 us. A manager's opening makes both ports wait for its change. Port 0's neighbour takes
// it after 8 us, port 1's is held back, so window 1 stays open until the neighbour shows the
// change and closes W after that. Before, it closed W after the change had been sent.
task automatic manager_window_wait();
  ring_seq_t k;
  longint shown_at, closed_at;
  $display("tb_ring_engine: manager's windows wait for the neighbours");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  hold_neighbour(1, 1);
  echo = '{0, 0};
  watch_windows(1, 16);
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report");
  k = status.topo_seq;
  wait_us(3);
  check(window_wait == 2'b11, $sformatf("opening %0d: wait %b, expected 11", k, window_wait));
  wait_us(20);
  check(window_wait == 2'b10, $sformatf(
        "opening %0d, 23 us later: wait %b, expected port 1 only", k, window_wait));
  wait_us(60);
  check(drop_window[1].active && window_wait[1], "window 1 closed while its port waits");
  show(1, k - 1'b1);
  wait_us(2);
  check(window_wait[1], "wait ended by an older sequence");
  shown_at = cycle;
  show(1, k);
  while (drop_window[1].active && cycle < shown_at + 40 * TickCycles) @(posedge clk);
  closed_at = cycle;
  check(!window_wait[1] && !drop_window[1].active && closed_at - shown_at >= 15 * TickCycles,
        $sformatf("window 1 closed %0d cycles after the neighbour showed %0d, expected W = 16 us",
                  closed_at - shown_at, k));
  check(window_faults == 0, $sformatf("%0d cycles of windows away from the model", window_faults));
  watch_windows(0, 16);
  hold_neighbour(1, 0);
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "close");
  wait_us(2 * 150 + 20);
  stop();
endtask

// A client's wait ends when its port becomes Disabled, and when the engine is disabled.
task automatic client_wait_ends();
  $display("tb_ring_engine: a client's wait ends on a port down and on a disable");
  reset_network();
  start(base_cfg(0));
  hold_neighbour(1, 1);
  inject(0, RING_TEST, 8'h00, 16'd20, 16'd2, 0, Manager, 16'd19);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf("first test frame: wait %b, expected 10", window_wait));
  set_link(1, 0);
  wait_us(1);
  check(window_wait == 2'b00, "wait of port 1 did not end when it went down");
  set_link(1, 1);
  wait_us(3);
  check(window_wait == 2'b00, "port 1 waits again after its return");
  inject(0, RING_TOPO, 8'h01, 16'd3, 16'd3, 0, Manager, 16'd19);
  wait_us(3);
  check(window_wait == 2'b10, $sformatf("change 3: wait %b, expected 10", window_wait));
  at_negedge();
  cfg.enable = 1'b0;
  wait_us(1);
  check(window_wait == 2'b00, "wait did not end with the disable");
  hold_neighbour(1, 0);
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Ports that start to forward after a return
// ---------------------------------------------------------------------------------------

// A released client port opens its window and waits for the client's sequence. Before, it
// forwarded with no window at all.
task automatic release_waits();
  $display("tb_ring_engine: a released client port waits for the neighbour");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd70, 16'd12, 0, Manager, 16'd69);
  wait_us(5);
  hold_neighbour(1, 1);
  set_link(1, 1);
  wait_us(5);
  check(status.held == 2'b10 && window_wait == 2'b00, $sformatf(
        "returned port 1: held %b, wait %b", status.held, window_wait));
  inject(0, RING_TEST, 8'h00, 16'd71, 16'd12, 0, Manager, 16'd71);
  wait_us(3);
  check(status.held == 2'b00 && window_wait == 2'b10 && drop_window[1].active, $sformatf(
        "released port 1: held %b, wait %b, window %0d", status.held, window_wait,
        drop_window[1].active));
  show(1, 16'd12);
  wait_us(1);
  check(window_wait == 2'b00, "wait of the released port did not end when 12 was shown");
  hold_neighbour(1, 0);
  wait_us(20);
  stop();
  link = 2'b11;
endtask

// A manager's returned primary whose mark clears when the secondary comes up opens its window
// and waits for the manager's sequence. So must a primary that comes up while the secondary
// already blocks, whose mark clears at once.
task automatic return_waits(bit secondary_first);
  int primary, secondary;
  $display("tb_ring_engine: a manager's returned primary waits for the neighbour, %s",
           secondary_first ? "secondary up first" : "primary up first");
  reset_network();
  start(base_cfg(1));
  primary = 0;
  secondary = 1;
  wait_test(3);
  wait_us(30);
  echo = '{0, 0};
  at_negedge();
  link = 2'b00;
  wait_state(RING_OPEN, 3, "both ports down");
  wait_us(20);
  hold_neighbour(primary, 1);
  if (secondary_first) begin
    set_link(secondary, 1);
    wait_us(10);
    set_link(primary, 1);
  end else begin
    set_link(primary, 1);
    wait_us(10);
    check(state[primary] == PORT_BLOCKING && window_wait == 2'b00, $sformatf(
          "returned primary with the secondary down: %s, wait %b", state[primary].name(),
          window_wait));
    set_link(secondary, 1);
  end
  wait_us(3);
  check(state[primary] == PORT_FORWARDING && window_wait[primary] && drop_window[primary].active,
        $sformatf("primary forwarding after its return: %s, wait %b, window %0d",
                  state[primary].name(), window_wait, drop_window[primary].active));
  show(primary, status.topo_seq);
  wait_us(1);
  check(!window_wait[primary], "wait of the primary did not end when the sequence was shown");
  hold_neighbour(primary, 0);
  echo = '{1, 1};
  wait_state(RING_CLOSED, 400, "close");
  wait_us(2 * 150 + 20);
  stop();
endtask

// A secondary that comes back while another manager is seen on an open ring has its mark cleared
// at once, because the other manager blocks it. It starts to forward only when the other
// manager's bit clears, and then it opens its window and waits.
task automatic return_waits_other();
  longint limit;
  $display("tb_ring_engine: a manager's returned secondary waits when it first forwards");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  echo = '{0, 0};
  set_link(1, 0);
  wait_state(RING_OPEN, 3, "secondary down");
  wait_us(20);
  rival_frame();
  hold_neighbour(1, 1);
  set_link(1, 1);
  wait_us(3);
  check(status.other_manager && state[1] == PORT_BLOCKING && window_wait == 2'b00, $sformatf(
        "secondary back while another manager is seen: other %0d, %s, wait %b",
        status.other_manager, state[1].name(), window_wait));
  limit = cycle + 400 * TickCycles;
  while (status.other_manager && cycle < limit) @(posedge clk);
  wait_us(3);
  check(!status.other_manager && state[1] == PORT_FORWARDING && window_wait[1] &&
          drop_window[1].active, $sformatf(
        "secondary forwarding after the other manager: other %0d, %s, wait %b, window %0d",
        status.other_manager, state[1].name(), window_wait, drop_window[1].active));
  show(1, status.topo_seq);
  wait_us(1);
  check(!window_wait[1], "wait of the secondary did not end when the sequence was shown");
  hold_neighbour(1, 0);
  echo = '{1, 1};
  wait_state(RING_CLOSED, 400, "close");
  wait_us(2 * 150 + 20);
  stop();
endtask

task automatic run_change_tests();
  closing_round_frames();
  closed_change_release();
  closed_change_old_note();
  echo_after_flush();
  restart_moves_sequence();
  restart_releases_nothing();
  neighbour_shown();
  manager_window_wait();
  client_wait_ends();
  release_waits();
  return_waits(0);
  return_waits(1);
  return_waits_other();
  restart_same_round_note(0);
  restart_same_round_note(1);
  restart_newer_round_note(0);
  restart_newer_round_note(1);
endtask
