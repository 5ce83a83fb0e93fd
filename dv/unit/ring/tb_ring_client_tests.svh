// Directed tests of a client, included in tb_ring_engine

function automatic int frames_of(ring_type_e kind, longint since, int port_byte);
  int n;
  n = 0;
  foreach (sent[i]) begin
    if (sent[i].kind == kind && sent_at[i] >= since && (port_byte < 0 || sent[i].port == port_byte))
      n++;
  end
  return n;
endfunction

// Sequences from test frames, and a test frame that carries a newer change
task automatic client_sequences();
  $display("tb_ring_engine: client sequences and changes");
  reset_network();
  start(base_cfg(0));
  wait_us(5);
  check(state[0] == PORT_FORWARDING && state[1] == PORT_FORWARDING, "client ports after enable");
  for (int k = 1; k <= 3; k++) begin
    inject(0, RING_TEST, 8'h00, ring_seq_t'(k), 16'd0, 0, Manager);
    wait_us(20);
  end
  check(status.test_seq == 3 && status.topo_seq == 0, "client sequences from test frames");
  // an older test frame does not move the sequence back
  inject(1, RING_TEST, 8'h00, 16'd2, 16'd0, 0, Manager);
  wait_us(5);
  check(status.test_seq == 3, "older test frame moved the sequence");

  // test frame with a newer change acts as that change
  inject(0, RING_TEST, 8'h01, 16'd4, 16'd1, 0, Manager);
  wait_us(5);
  check(status.topo_seq == 1, "test frame with a newer change");

  // topology changes: flush and the other port's window, counted
  inject(1, RING_TOPO, 8'h00, 16'd2, 16'd2, 0, Manager);
  wait_us(5);
  check(status.topo_seq == 2, "topology change sequence");
  check(counted(RCNT_TOPO_RECEIVED) == 1, "topology change not counted");
  // an older change is counted and flushes, and leaves the sequence
  inject(0, RING_TOPO, 8'h01, 16'd1, 16'd1, 0, Manager);
  wait_us(5);
  check(status.topo_seq == 2, "older change moved the sequence");

  // reports from other stations, and own frames that are ignored
  inject(0, RING_LINK_DOWN, 8'h00, 16'd4, 16'd2, 1, Other);
  inject(1, RING_LINK_UP, 8'h00, 16'd4, 16'd2, 0, Other);
  inject(0, RING_TOPO, 8'h00, 16'd9, 16'd9, 0, Client);
  inject(1, RING_TEST, 8'h00, 16'd9, 16'd9, 0, Client);
  wait_us(5);
  check(status.topo_seq == 2 && status.test_seq == 4, "own frames changed the sequences");
  check(counted(RCNT_DOWN_RECEIVED) == 1 && counted(RCNT_UP_RECEIVED) == 1,
        "reports from other stations not counted");

  // a restarted manager's older sequences are taken
  inject(1, RING_TEST, 8'h08, 16'd1, 16'd0, 0, Manager);
  wait_us(5);
  check(status.test_seq == 1 && status.topo_seq == 0, $sformatf(
        "restart flag: sequences %0d %0d, expected 1 0", status.test_seq, status.topo_seq));

  // sequences compare serially across the wrap
  inject(0, RING_TEST, 8'h08, 16'hFFFE, 16'hFFFE, 0, Manager);
  inject(0, RING_TEST, 8'h00, 16'hFFFF, 16'hFFFE, 0, Manager);
  inject(0, RING_TEST, 8'h00, 16'h0001, 16'hFFFE, 0, Manager);
  inject(0, RING_TEST, 8'h00, 16'hFFFF, 16'hFFFE, 0, Manager);
  wait_us(5);
  check(status.test_seq == 16'h0001, $sformatf("test sequence %0d across the wrap", status.test_seq
        ));
  inject(1, RING_TOPO, 8'h01, 16'h0002, 16'h0002, 0, Manager);
  wait_us(5);
  check(status.topo_seq == 16'h0002 && status.state == RING_OPEN, $sformatf(
        "change across the wrap: sequence %0d, state %s", status.topo_seq, status.state.name()));

  // a restarted manager's test frame with a newer change acts as that change, state included
  inject(0, RING_TEST, 8'h08, 16'h0003, 16'h0003, 0, Manager);
  wait_us(5);
  check(status.topo_seq == 16'h0003 && status.state == RING_CLOSED, $sformatf(
        "restart frame with a newer change: sequence %0d, state %s",
        status.topo_seq,
        status.state.name()
        ));
  stop();
endtask

// Link-down reports: sent on the other port, R times every S, stopped by a newer open change
task automatic client_link_down();
  longint since;
  $display("tb_ring_engine: client link-down reports");
  reset_network();
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd10, 16'd4, 0, Manager);
  wait_us(10);
  since = cycle;
  set_link(0, 0);
  wait_us(8);
  begin
    bit ok;
    ok = frames_of(RING_LINK_DOWN, since, 0) == 1;
    foreach (sent[i]) begin
      if (sent_at[i] >= since && sent[i].kind == RING_LINK_DOWN)
        ok &= sent[i].seq == 10 && sent[i].topo_seq == 4 && sent[i].mask[1] && !sent[i].mask[0]
            && sent[i].urgent;
    end
    check(ok, "first link-down report");
  end
  wait_us(2 * 150 + 20);
  check(frames_of(RING_LINK_DOWN, since, 0) == 3, $sformatf(
        "%0d link-down reports, expected 3", frames_of(RING_LINK_DOWN, since, 0)));
  set_link(0, 1);
  wait_us(20);
  check(status.held[0] && state[0] == PORT_BLOCKING, "returned port not held");

  // a closed change does not stop reports, nor an open one that is not newer than the noted one
  inject(1, RING_TOPO, 8'h00, 16'd5, 16'd5, 0, Manager, 16'd11);
  wait_us(10);
  check(!status.held[0] && state[0] == PORT_FORWARDING, "closed newer change did not release");
  since = cycle;
  set_link(1, 0);
  wait_us(20);
  inject(0, RING_TOPO, 8'h00, 16'd6, 16'd6, 0, Manager);
  inject(0, RING_TOPO, 8'h01, 16'd5, 16'd5, 0, Manager);
  wait_us(2 * 150 + 20);
  check(frames_of(RING_LINK_DOWN, since, 1) == 3, $sformatf(
        "%0d link-down reports after changes that must not stop them, expected 3",
        frames_of(
            RING_LINK_DOWN, since, 1
        )
        ));

  // a newer open change stops them
  set_link(1, 1);
  wait_us(20);
  since = cycle;
  set_link(1, 0);
  wait_us(20);
  inject(0, RING_TOPO, 8'h01, 16'd7, 16'd7, 0, Manager);
  wait_us(2 * 150 + 20);
  check(frames_of(RING_LINK_DOWN, since, 1) == 1, $sformatf(
        "%0d link-down reports after a newer open change, expected 1",
        frames_of(
            RING_LINK_DOWN, since, 1
        )
        ));
  set_link(1, 1);
  wait_us(20);
  stop();
endtask

// Link-up: held Blocking, reports while held, and the release rules
task automatic client_link_up();
  longint since;
  $display("tb_ring_engine: client link-up and release");
  reset_network();
  link = 2'b01;
  start(base_cfg(0));
  inject(0, RING_TEST, 8'h00, 16'd20, 16'd8, 0, Manager);
  wait_us(10);
  since = cycle;
  set_link(1, 1);
  wait_us(5);
  check(status.held[1] && state[1] == PORT_BLOCKING, "returned port must be held Blocking");
  wait_us(3 * 150 + 20);
  check(frames_of(RING_LINK_UP, since, 1) == 4, $sformatf(
        "%0d link-up reports while held, expected 4", frames_of(RING_LINK_UP, since, 1)));
  foreach (sent[i]) begin
    if (sent_at[i] >= since && sent[i].kind == RING_LINK_UP)
      check(sent[i].seq == 20 && sent[i].topo_seq == 8 && sent[i].mask == 2'b11 && !sent[i].urgent,
            "link-up report fields");
  end

  // None of these release: an open change, a release not newer, a closed change whose closing
  // round is the noted test sequence, and an open test frame with a newer closing round.
  inject(0, RING_TOPO, 8'h01, 16'd9, 16'd9, 0, Manager, 16'd21);
  inject(0, RING_TOPO, 8'h05, 16'd10, 16'd20, 0, Manager);
  inject(0, RING_TOPO, 8'h00, 16'd11, 16'd11, 0, Manager, 16'd20);
  inject(0, RING_TEST, 8'h01, 16'd21, 16'd11, 0, Manager, 16'd21);
  wait_us(10);
  check(status.held[1], "port released by a change that must not release it");

  // the other port failing sends one more report at once
  since = cycle;
  set_link(0, 0);
  wait_us(8);
  check(frames_of(RING_LINK_UP, since, 1) == 1, "no link-up report when the other port failed");
  set_link(0, 1);
  wait_us(5);
  check(status.held == 2'b11, "both ports held");

  // release with bytes 18 and 19 newer than the noted test sequence frees port 1 only
  inject(1, RING_TOPO, 8'h05, 16'd12, 16'd21, 0, Manager);
  wait_us(5);
  check(status.held == 2'b01 && state[1] == PORT_FORWARDING, "release flag did not free port 1");
  // a closed test frame whose closing round is newer than port 0's note frees it
  inject(1, RING_TEST, 8'h00, 16'd22, 16'd13, 0, Manager, 16'd22);
  wait_us(5);
  check(status.held == 2'b00 && state[0] == PORT_FORWARDING, "closed change in a test frame");
  since = cycle;
  wait_us(400);
  check(frames_of(RING_LINK_UP, since, -1) == 0, "link-up reports after the release");
  stop();
endtask

// Frames that pile up behind a busy generator go out link-down reports first. The client has its
// sequences, so its reports do not wait for their port to stay Disabled.
task automatic client_order();
  longint since;
  ring_cfg_t c;
  $display("tb_ring_engine: client frame order behind a busy generator");
  reset_network();
  c = base_cfg(0);
  c.repeats = 1;
  start(c);
  inject(1, RING_TEST, 8'h00, 16'd12, 16'd3, 0, Manager);
  wait_us(10);

  // port 0 fails and its report waits at the generator, then port 0 returns (a link-up report
  // is due) and port 1 fails (a link-down report is due)
  at_negedge();
  generator_free = 1'b0;
  since = cycle;
  set_link(0, 0);
  while (!tx_valid) @(posedge clk);
  wait_us(10);
  set_link(0, 1);
  wait_us(10);
  set_link(1, 0);
  wait_us(10);
  at_negedge();
  generator_free = 1'b1;
  wait_us(30);
  foreach (sent[i]) begin
    if (sent_at[i] > since) begin
      check(sent[i].kind == RING_LINK_DOWN && sent[i].port == 0, "first frame after the stall");
      check(i + 1 < sent.size() && sent[i+1].kind == RING_LINK_DOWN && sent[i+1].port == 1,
            "the link-down report of port 1 was not sent before the link-up report of port 0");
      break;
    end
  end
  set_link(1, 1);
  wait_us(20);
  stop();
endtask

task automatic client_enable();
  $display("tb_ring_engine: client enable with a port down, disable while held");
  reset_network();
  link = 2'b10;
  start(base_cfg(0));
  wait_us(20);
  set_link(0, 1);
  wait_us(200);
  check(status.held == 2'b01, "port that came up after the enable is not held");
  at_negedge();
  cfg.enable = 1'b0;
  wait_us(200);
  at_negedge();
  cfg.enable = 1'b1;
  wait_us(5);
  check(status.held == 2'b00 && state[0] == PORT_FORWARDING, "enable did not start afresh");
  stop();
endtask


// Random frames from the ring and link changes, checked by the model
task automatic client_random(int steps);
  ring_cfg_t c;
  ring_seq_t test_seq, topo_seq, topo_ref, close_seq;
  logic [7:0] topo_flags;
  $display("tb_ring_engine: client random, %0d steps", steps);
  reset_network();
  c = base_cfg(0);
  c.repeats = 4'($urandom_range(1, 4));
  c.spacing_us = 16'($urandom_range(124, 260));
  start(c);
  test_seq   = 16'd100;
  topo_seq   = 16'd40;
  topo_ref   = 16'd100;
  close_seq  = 16'd99;
  topo_flags = 8'h00;
  for (int k = 0; k < steps; k++) begin
    int choice, port;
    wait_us($urandom_range(5, 60));
    choice = $urandom_range(99);
    port   = $urandom_range(1);
    if (choice < 30) begin
      // a test frame's open flag is the manager's state, that of the latest change
      test_seq += 1'b1;
      if ($urandom_range(3) == 0) begin
        topo_seq += 1'b1;
        topo_flags = {7'd0, $urandom_range(1) == 1};
        if (!topo_flags[FlagOpen]) close_seq = test_seq - 16'($urandom_range(2));
      end
      inject(port, RING_TEST, {6'd0, $urandom_range(1) == 1, topo_flags[FlagOpen]}, test_seq,
             topo_seq, 0, Manager, close_seq);
    end else if (choice < 45) begin
      // a repeat of the last change, or a new one
      if ($urandom_range(2) != 0) begin
        topo_seq += 1'b1;
        topo_flags = {5'd0, $urandom_range(1) == 1, 1'b0, $urandom_range(1) == 1};
        topo_ref   = test_seq - 16'($urandom_range(3));
        if (!topo_flags[FlagOpen]) close_seq = test_seq - 16'($urandom_range(2));
      end
      inject(port, RING_TOPO, topo_flags, topo_seq, topo_ref, 0, Manager, close_seq);
    end else if (choice < 52) begin
      inject(port, RING_LINK_DOWN, 8'h00, test_seq, topo_seq, $urandom_range(1), Other);
    end else if (choice < 56) begin
      inject(port, RING_LINK_UP, 8'h00, test_seq, topo_seq, $urandom_range(1), Other);
    end else if (choice < 60) begin
      inject(port, ring_type_e'($urandom_range(1, 4)), 8'h01, test_seq + 1'b1, topo_seq + 1'b1, 0,
             Client);
    end else if (choice < 75) begin
      set_link(port, 0);
    end else begin
      set_link(port, 1);
    end
  end
  set_link(0, 1);
  set_link(1, 1);
  inject(0, RING_TOPO, 8'h00, topo_seq + 1'b1, topo_seq + 1'b1, 0, Manager, test_seq + 1'b1);
  wait_us(20);
  check(status.held == 2'b00, "held ports not released by a newer closed change");
  wait_us(1200);
  stop();
endtask

// Flush and window pulses of the engine, for the first test frame after an enable
int flush_pulses, window_pulses;
always @(posedge clk) begin
  if (flush) flush_pulses++;
  if (|window) window_pulses++;
end

// Request fields of every frame of a kind sent since a cycle, against the expected sequences
function automatic bit sent_with(ring_type_e kind, longint since, int port_byte, ring_seq_t seq,
                                 ring_seq_t topo, output int found);
  bit ok = 1;
  found = 0;
  foreach (sent[i]) begin
    if (sent[i].kind != kind || sent_at[i] < since || sent[i].port != port_byte) continue;
    found++;
    ok &= sent[i].seq == seq && sent[i].topo_seq == topo;
  end
  return ok;
endfunction

// A client enabled on a running ring whose test frames carry sequences that compare older than 0
// takes them from its first test frame, and its report carries them. The frame moves the
// client's topology-change sequence, so it flushes once and opens the window of the other port,
// and it leaves the ring state closed, although it is marked open.
task automatic client_first_test();
  longint since;
  int flushes, windows, found;
  $display("tb_ring_engine: client takes the sequences of its first test frame");
  reset_network();
  start(base_cfg(0));
  wait_us(5);
  flushes = flush_pulses;
  windows = window_pulses;
  inject(0, RING_TEST, 8'h01, 16'd65_517, 16'd65_500, 0, Manager);
  wait_us(5);
  check(status.test_seq == 16'd65_517 && status.topo_seq == 16'd65_500, $sformatf(
        "first test frame: sequences %0d and %0d, expected 65517 and 65500", status.test_seq,
        status.topo_seq));
  check(status.state == RING_CLOSED, $sformatf("first test frame marked open: state %s",
                                               status.state.name()));
  check(flush_pulses == flushes + 1 && window_pulses == windows + 1 && !drop_window[0].active &&
          drop_window[1].active, $sformatf(
        "first test frame gave %0d flushes and %0d window openings (windows %0d %0d), expected 1 on port 1",
        flush_pulses - flushes, window_pulses - windows, drop_window[0].active,
        drop_window[1].active));
  check(state == {PORT_FORWARDING, PORT_FORWARDING}, "ports after the first test frame");

  // later frames compare serially from there
  inject(1, RING_TEST, 8'h01, 16'd65_518, 16'd65_500, 0, Manager);
  inject(1, RING_TEST, 8'h01, 16'd65_516, 16'd65_500, 0, Manager);
  wait_us(5);
  check(status.test_seq == 16'd65_518, $sformatf("test sequence %0d after two more frames",
                                                 status.test_seq));
  since = cycle;
  set_link(1, 0);
  wait_us(8);
  check(sent_with(RING_LINK_DOWN, since, 1, 16'd65_518, 16'd65_500, found) && found == 1,
        $sformatf("%0d link-down reports after the first test frame, expected one with 65518 and 65500",
                  found));
  set_link(1, 1);
  wait_us(20);
  stop();
endtask

// A held port noted at the enable is noted again by the first test frame and not released by it,
// although the frame is marked closed with a newer closing round. The note and the reports still
// repeating take the frame's sequences with the test sequence one less, restart flag or not. The
// frame moves the client's topology-change sequence, so it flushes once.
task automatic client_first_test_held(bit restart);
  longint since;
  int flushes, windows, found;
  $display("tb_ring_engine: first test frame at a client with a held port%s",
           restart ? ", restart flag" : "");
  reset_network();
  start(base_cfg(0));
  wait_us(5);
  set_link(1, 0);
  wait_us(10);
  set_link(1, 1);
  wait_us(10);
  check(status.held == 2'b10 && state[1] == PORT_BLOCKING, "returned port 1 not held");

  flushes = flush_pulses;
  windows = window_pulses;
  since = cycle;
  inject(0, RING_TEST, restart ? 8'h08 : 8'h00, 16'd7, 16'd5, 0, Manager, 16'd7);
  wait_us(5);
  check(status.held == 2'b10 && state[1] == PORT_BLOCKING, "first test frame released the held port");
  check(status.test_seq == 16'd7 && status.topo_seq == 16'd5 && status.state == RING_CLOSED,
        $sformatf("first test frame: sequences %0d and %0d, state %s", status.test_seq,
                  status.topo_seq, status.state.name()));
  check(flush_pulses == flushes + 1 && window_pulses == windows + 1, $sformatf(
        "first test frame gave %0d flushes and %0d window openings, expected 1 and 1",
        flush_pulses - flushes, window_pulses - windows));

  // noted again with test sequence 6, so a later frame closed by round 6 releases nothing
  inject(0, RING_TEST, 8'h00, 16'd8, 16'd5, 0, Manager, 16'd6);
  wait_us(160);
  check(status.held == 2'b10, "held port released by a change it was noted with");
  check(sent_with(RING_LINK_DOWN, since, 1, 16'd6, 16'd5, found) && found >= 1, $sformatf(
        "%0d link-down repeats after the first test frame, expected sequences 6 and 5", found));
  check(sent_with(RING_LINK_UP, since, 1, 16'd6, 16'd5, found) && found >= 1, $sformatf(
        "%0d link-up repeats after the first test frame, expected sequences 6 and 5", found));

  // a closed change with a newer closing round releases it
  inject(1, RING_TOPO, 8'h00, 16'd6, 16'd6, 0, Manager, 16'd7);
  wait_us(5);
  check(status.held == 2'b00 && state[1] == PORT_FORWARDING, "newer closed change did not release");
  stop();
endtask

task automatic run_client_tests();
  client_sequences();
  client_link_down();
  client_link_up();
  client_order();
  client_enable();
  client_first_test();
  client_first_test_held(0);
  client_first_test_held(1);
  client_random(80);
  link = 2'b11;
endtask
