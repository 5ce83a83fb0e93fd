// Directed tests of a manager, included in tb_ring_engine

// Waits for the next test frame with the locate flag and answers it after `after_us` with a
// link-down report carrying its sequences, as the end of a cut does. Returns the round and the
// ring state just before the answer.
task automatic answer_locate(int rounds, int after_us, output ring_seq_t round,
                             output ring_state_e state_before);
  ring_seq_t seq;
  round = '0;
  for (int i = 0; i < rounds; i++) begin
    seq = last_test;
    wait_test(seq + 1'b1);
    if (sent[$].flags[FlagLocate]) break;
  end
  check(sent[$].kind == RING_TEST && sent[$].flags[FlagLocate], "no locate round when one was due");
  round = sent[$].seq;
  wait_us(after_us);
  state_before = status.state;
  inject(0, RING_LINK_DOWN, 8'h00, sent[$].seq, sent[$].topo_seq, 1, Other);
endtask

task automatic manager_rounds();
  longint first_at, previous_at;
  ring_seq_t seq;
  $display("tb_ring_engine: manager rounds and round trips");
  reset_network();
  start(base_cfg(1));

  // first round within 2 us of the enable
  first_at = cycle;
  wait_test(1);
  check(last_test_at - first_at <= 2 * TickCycles + accept_delay + 4, $sformatf(
        "first test frame %0d cycles after the enable", last_test_at - first_at));
  check(sent[$].flags[FlagRestart], "first test frame without the restart flag");
  previous_at = last_test_at;
  for (int k = 2; k <= 8; k++) begin
    wait_test(ring_seq_t'(k));
    check(
        last_test_at - previous_at >= 100 * TickCycles - TickCycles - accept_delay - 2 &&
          last_test_at - previous_at <= 100 * TickCycles + TickCycles + accept_delay + 2,
        $sformatf("round %0d started %0d cycles after the one before", k, last_test_at - previous_at
        ));
    previous_at = last_test_at;
  end
  check(!sent[$].flags[FlagRestart], "restart flag after rounds that returned");
  wait_us(60);
  check(status.state == RING_CLOSED, "ring not closed");
  check(primary_state() == PORT_FORWARDING && secondary_state() == PORT_BLOCKING,
        "closed ring: primary must forward and secondary block");
  for (int d = 0; d < 2; d++) begin
    check(
        status.rtt_min[d] <= status.rtt_last[d] && status.rtt_last[d] <= status.rtt_max[d] &&
          status.rtt_min[d] >= rtt_lo && status.rtt_max[d] <= rtt_hi,
        $sformatf(
        "round trips of direction %0d: last %0d min %0d max %0d",
        d,
        status.rtt_last[d],
        status.rtt_min[d],
        status.rtt_max[d]
        ));
  end
  check(status.miss_shared == 0, "miss count after returns");

  // one lost frame below the threshold, the next round is urgent and a return clears the counts
  $display("tb_ring_engine: manager single loss");
  drop_next[0] = 1;
  seq = last_test;
  wait_test(seq + 2);
  check(sent[$].flags[FlagUrgent] && sent[$].urgent, "round after a loss is not urgent");
  wait_us(2);
  check(status.miss_shared == 1 && status.miss_dir[0] == 1 && status.miss_dir[1] == 0, $sformatf(
        "miss counts %0d %0d %0d after one loss",
        status.miss_shared,
        status.miss_dir[0],
        status.miss_dir[1]
        ));
  wait_us(60);
  check(status.miss_shared == 0 && status.miss_dir[0] == 0, "return did not clear the counts");
  wait_test(seq + 3);
  check(!sent[$].flags[FlagUrgent], "round after a clean urgent round is urgent");
  check(status.state == RING_CLOSED, "a single loss changed the ring state");
  stop();
endtask

// A frame that comes back after its round ended is late. An urgent round ends after 60 us here.
task automatic manager_late();
  $display("tb_ring_engine: manager late frames");
  reset_network();
  start(base_cfg(1));
  wait_test(2);
  hold[0] = 1;
  wait_test(3);
  wait_us(50);
  wait_test(4);
  hold[0] = 0;
  check(sent[$].urgent, "round after a loss is not urgent");

  // round 3's frame arrives during round 4, round 4's after its end
  release_one();
  wait_us(70);
  release_held();
  wait_us(5);
  check(counted(RCNT_TEST_LATE) == 2, $sformatf(
        "late frames counted %0d, expected 2", counted(RCNT_TEST_LATE)));
  check(status.miss_shared == 1 && status.miss_dir[0] == 2 && status.miss_dir[1] == 0, $sformatf(
        "miss counts %0d %0d %0d after the late urgent round",
        status.miss_shared,
        status.miss_dir[0],
        status.miss_dir[1]
        ));
  wait_test(5);
  check(!sent[$].urgent, "urgent rounds closer than 140 us");
  wait_us(60);
  check(status.miss_shared == 0 && status.miss_dir[0] == 0, "counts not cleared");
  check(status.state == RING_CLOSED, "late frames changed the ring state");
  stop();
endtask

// A cut whose first reports are lost is found by the urgent round's locate flag, whose answer
// opens the ring.
task automatic manager_cut(bit swap);
  ring_cfg_t c;
  longint cut_at, open_at;
  ring_seq_t located;
  ring_state_e state_before;
  $display("tb_ring_engine: manager cut and heal%s", swap ? ", ports swapped" : "");
  reset_network();
  c = base_cfg(1);
  c.swap = swap;
  start(c);
  wait_test(3);
  wait_us(45);
  echo   = '{0, 0};
  cut_at = cycle;
  answer_locate(3, 20, located, state_before);
  check(sent[$].urgent && state_before == RING_CLOSED, $sformatf(
        "locate round %0d: urgent %0d, state %s before the answer", located, sent[$].urgent,
        state_before.name()));
  while (status.state != RING_OPEN && cycle < cut_at + 400 * TickCycles) @(posedge clk);
  open_at = cycle;
  check(status.state == RING_OPEN, "ring did not open after a cut");
  check(open_at - cut_at <= 320 * TickCycles, $sformatf(
        "ring opened %0d us after the cut, target 320", (open_at - cut_at) / TickCycles));
  $display("tb_ring_engine: opened %0d us after the cut", (open_at - cut_at) / TickCycles);
  wait_us(2);
  check(primary_state() == PORT_FORWARDING && secondary_state() == PORT_FORWARDING,
        "open ring: both ports must forward");
  wait_us(2 * 150 + 20);
  check(sent_count(RING_TOPO, open_at - Late) == 3, $sformatf(
        "%0d topology changes sent after the opening, expected 3",
        sent_count(
            RING_TOPO, open_at - Late
        )
        ));
  begin
    longint previous;
    previous = -1;
    foreach (sent[i]) begin
      if (sent[i].kind != RING_TOPO || sent_at[i] < open_at - Late) continue;
      if (previous >= 0)
        check(
            sent_at[i] - previous >= 149 * TickCycles - accept_delay - 2 &&
              sent_at[i] - previous <= 151 * TickCycles + accept_delay + 2,
            $sformatf("topology change repeated after %0d cycles", sent_at[i] - previous));
      previous = sent_at[i];
    end
  end

  // heal, the next round issued after the opening returns and closes
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal");
  wait_us(2);
  check(primary_state() == PORT_FORWARDING && secondary_state() == PORT_BLOCKING,
        "closed again: secondary must block");
  check(counted(RCNT_OPENED) == 1 && counted(RCNT_CLOSED) == 1, "open and close not counted");
  wait_us(2 * 150 + 20);
  stop();
endtask

// Loss leads to the loss state only at the end of an urgent round and never opens the ring, and
// urgent rounds keep 140 us apart
task automatic manager_urgent_only();
  ring_cfg_t c;
  ring_seq_t seq;
  int urgent_rounds[$];
  $display("tb_ring_engine: manager loss state only after an urgent loss, P = 50 us, N = 2");
  reset_network();
  rtt_lo = 30;
  rtt_hi = 70;
  c = base_cfg(1);
  c.interval_us = 50;
  c.threshold = 2;
  start(c);
  wait_test(3);
  wait_us(22);
  echo = '{0, 0};
  seq  = last_test;
  wait_test(seq + 2);
  // round seq + 1 lost both frames, shared count 2, but it was not urgent
  wait_us(2);
  check(status.miss_shared == 2 && status.state == RING_CLOSED, $sformatf(
        "after a normal round with two losses: shared %0d, state %s",
        status.miss_shared,
        status.state.name()
        ));
  check(sent[$].urgent, "round after the loss is not urgent");
  wait_state(RING_LOSS, 70, "urgent round lost");

  // with every round lost, urgent rounds come every third 50 us round, all with the locate flag
  for (int k = 0; k < 9; k++) begin
    seq = last_test;
    wait_test(seq + 1);
    if (sent[$].urgent) urgent_rounds.push_back(k);
    check(sent[$].flags[FlagLocate], $sformatf(
          "round %0d of the loss state without the locate flag", sent[$].seq));
    check(status.state == RING_LOSS && secondary_state() == PORT_BLOCKING, $sformatf(
          "loss alone: state %s, secondary %s", status.state.name(), secondary_state().name()));
  end
  check(
      urgent_rounds.size() == 3 && urgent_rounds[1] - urgent_rounds[0] == 3 &&
        urgent_rounds[2] - urgent_rounds[1] == 3,
      $sformatf(
      "%0d urgent rounds of 9 while every round is lost, expected one in three",
      urgent_rounds.size()
      ));
  echo = '{1, 1};
  wait_state(RING_CLOSED, 200, "heal");
  wait_us(400);
  stop();
endtask

// Loss in one direction, and its two exits
task automatic manager_one_way();
  $display("tb_ring_engine: manager one-way loss");
  reset_network();
  start(base_cfg(1));
  wait_test(2);
  wait_us(45);
  echo[1] = 0;
  wait_state(RING_LOSS, 800, "one-way loss");
  check(status.one_way, "one-way status bit");
  wait_us(2);
  check(secondary_state() == PORT_BLOCKING, "secondary must block during one-way loss");

  // exit by returns in both directions
  echo[1] = 1;
  wait_state(RING_CLOSED, 250, "one-way loss ended by returns");
  check(!status.one_way, "one-way bit still set");

  // again, then two link-down indications: a report, then an own port going down
  wait_us(45);
  echo[1] = 0;
  wait_state(RING_LOSS, 800, "second one-way loss");
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 0, Other);
  wait_us(20);
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 0, Other);
  wait_us(20);
  check(status.state == RING_LOSS, "two reports from one end opened the ring");
  set_link(1, 0);
  wait_state(RING_OPEN, 5, "second indication");
  wait_us(2);
  check(state[0] == PORT_FORWARDING, "primary after opening");

  // the returning port comes up Blocking and the ring closes once rounds come back both ways
  wait_us(100);
  set_link(1, 1);
  echo[1] = 1;
  wait_us(1);
  check(state[1] == PORT_BLOCKING, "returned port must come up Blocking");
  wait_state(RING_CLOSED, 400, "close after the return");
  stop();
endtask

// Link-down reports: fresh ones open, stale ones are counted and ignored
task automatic manager_reports();
  ring_seq_t close_seq;
  int stale;
  $display("tb_ring_engine: manager link-down reports");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(40);
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "fresh report");
  // the report opened the ring, the next round returns and closes it
  wait_state(RING_CLOSED, 250, "close after the report");
  close_seq = status.test_seq;
  wait_us(40);
  stale = counted(RCNT_STALE_REPORT);
  inject(0, RING_LINK_DOWN, 8'h00, close_seq - 1'b1, status.topo_seq, 0, Other);
  wait_us(10);
  check(status.state == RING_CLOSED, "stale report opened the ring");
  check(counted(RCNT_STALE_REPORT) == stale + 1, "stale report not counted");
  // a report of the closing round itself is not older than it
  inject(0, RING_LINK_DOWN, 8'h00, close_seq, status.topo_seq, 0, Other);
  wait_state(RING_OPEN, 3, "report as new as the closing round");

  // a round that returns both ways while port 0 is down does not close
  wait_us(100);
  hold[0] = 1;
  wait_test(last_test + 1'b1);
  hold[0] = 0;
  wait_us(45);
  set_link(0, 0);
  wait_us(2);
  release_held();
  wait_us(5);
  check(status.state == RING_OPEN, "closed while port 0 was down");
  wait_us(20);
  set_link(0, 1);
  wait_state(RING_CLOSED, 400, "close with both ports up");
  wait_us(400);
  stop();
endtask

// An own port going down opens. Closing needs a round issued after the opening, with both up.
task automatic manager_own_port();
  ring_seq_t seq;
  $display("tb_ring_engine: manager own port down and back");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  set_link(0, 0);
  wait_state(RING_OPEN, 3, "own port down");
  wait_us(250);
  check(status.state == RING_OPEN, "closed with a port down");

  // The port returns while the ring is still broken elsewhere. It stays Blocking through an urgent
  // round after the return that loses both frames with no port known to be Disabled, and is
  // freed by one whose locate flag brings a report.
  echo = '{0, 0};
  wait_us(30);
  set_link(0, 1);
  wait_us(2);
  check(state[0] == PORT_BLOCKING, "returned primary must come up Blocking");
  wait_urgent(3);
  check(sent[$].flags[FlagLocate], "urgent round after a return without the locate flag");
  wait_us(70);
  check(state[0] == PORT_BLOCKING && status.held[0], $sformatf(
        "returned port after a failed round with no indication: %s, mark %0d", state[0].name(),
        status.held[0]));
  wait_urgent(3);
  wait_us(20);
  inject(1, RING_LINK_DOWN, 8'h00, sent[$].seq, sent[$].topo_seq, 1, Other);
  wait_us(50);
  check(state[0] == PORT_FORWARDING && !status.held[0],
        "returned port still Blocking after a failed urgent round with a report");

  // a round issued before the opening cannot close the ring
  echo = '{1, 1};
  wait_state(RING_CLOSED, 250, "heal after the return");
  wait_us(20);
  hold = '{1, 1};
  seq  = last_test;
  wait_test(seq + 1);
  hold = '{0, 0};
  wait_us(20);
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report during a held round");
  release_held();
  wait_us(5);
  check(status.state == RING_OPEN, "a round from before the opening closed the ring");
  wait_state(RING_CLOSED, 250, "close by a later round");
  stop();
endtask

// Rounds that start with both ports down send nothing and lose nothing
task automatic manager_both_down();
  ring_seq_t seq;
  longint down_at;
  $display("tb_ring_engine: manager with both ports down");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(40);
  at_negedge();
  link = 2'b00;
  down_at = cycle;
  wait_state(RING_OPEN, 3, "both ports down");
  wait_us(350);
  check(sent_count(RING_TEST, down_at) == 0, $sformatf(
        "%0d test frames requested while both ports were down", sent_count(RING_TEST, down_at)));
  seq = status.test_seq;
  at_negedge();
  link = 2'b11;
  wait_us(20);
  foreach (sent[i]) begin
    if (sent_at[i] >= down_at && sent[i].kind == RING_TEST && !seq_newer(sent[i].seq, seq))
      fail($sformatf(
           "test frame of round %0d, which started with both ports down, sent at %0d",
           sent[i].seq,
           sent_at[i]
           ));
  end
  wait_state(RING_CLOSED, 400, "both ports back");
  wait_us(400);
  stop();
endtask

// A port that is down at the enable counts as failing, so the ring opens at once
task automatic manager_enable_port_down();
  $display("tb_ring_engine: manager enabled with a port down");
  reset_network();
  link = 2'b10;
  start(base_cfg(1));
  wait_state(RING_OPEN, 3, "enable with port 0 down");
  wait_us(200);
  set_link(0, 1);
  wait_state(RING_CLOSED, 400, "port 0 back");
  wait_us(400);
  stop();
endtask

// Link-up reports to a closed and to an open manager
task automatic manager_link_up();
  ring_seq_t seq, topo;
  longint since;
  $display("tb_ring_engine: manager link-up reports");
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  topo = status.topo_seq;
  inject(1, RING_LINK_UP, 8'h00, status.test_seq, topo, 1, Other);
  seq = last_test;
  wait_test(seq + 1);
  check(sent[$].urgent, "round after a link-up report is not urgent");
  wait_us(60);
  check(status.topo_seq == topo + 1'b1, "closed ring: returned round sends no new change");
  check(status.state == RING_CLOSED, "state after the link-up round");

  // open ring, the report's round fails both ways, its locate flag brings a report and the
  // release goes out
  wait_us(200);
  echo = '{0, 0};
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "cut");
  wait_us(500);
  since = cycle;
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 0, Other);
  wait_urgent(3);
  seq = last_test;
  check(sent[$].flags[FlagLocate], "link-up round without the locate flag");
  wait_us(25);
  inject(1, RING_LINK_DOWN, 8'h00, seq, status.topo_seq, 1, Other);
  wait_us(45);
  begin
    bit found;
    found = 0;
    foreach (sent[i]) begin
      if (sent_at[i] >= since && sent[i].kind == RING_TOPO && sent[i].flags == 8'h05 &&
          sent[i].topo_seq == seq)
        found = 1;
    end
    check(found, $sformatf("no release carrying failed round %0d", seq));
  end

  // and a report whose round returns both ways closes the ring
  wait_us(50);
  echo = '{1, 1};
  inject(0, RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq, 0, Other);
  wait_state(RING_CLOSED, 300, "link-up round returns");
  wait_us(400);
  stop();
endtask

// Another manager's test frames block the secondary and stop openings
task automatic manager_other();
  $display("tb_ring_engine: another manager");
  reset_network();
  start(base_cfg(1));
  wait_test(2);
  wait_us(30);
  inject(0, RING_TEST, 8'h00, 16'd77, 16'd5, 0, Rival);
  wait_us(3);
  check(status.other_manager, "other manager not seen");
  check(counted(RCNT_OTHER_MANAGER) == 1, "other manager frame not counted");
  echo = '{0, 0};
  for (int i = 0; i < 6; i++) begin
    wait_us(100);
    inject(1, RING_TEST, 8'h00, 16'(78 + i), 16'd5, 0, Rival);
  end
  check(status.state == RING_LOSS && status.other_manager, $sformatf(
        "loss while another manager is seen: state %s", status.state.name()));
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_us(5);
  check(status.state == RING_LOSS && secondary_state() == PORT_BLOCKING,
        "opened while another manager seen");
  // the report is kept, and the bit clearing N x P after the last frame opens the ring
  wait_us(3 * 100 + 10);
  check(!status.other_manager, "other manager bit did not clear");
  wait_state(RING_OPEN, 5, "report kept while another manager was seen");
  echo = '{1, 1};
  wait_state(RING_CLOSED, 300, "heal");
  stop();
endtask

// Another manager stops the opening, and only that, so loss in one direction still gives one-way
// loss
task automatic manager_other_one_way();
  $display("tb_ring_engine: one-way loss while another manager is seen");
  reset_network();
  start(base_cfg(1));
  wait_test(2);
  wait_us(30);
  echo[1] = 0;
  for (int i = 0; i < 8 && status.state != RING_LOSS; i++) begin
    inject(0, RING_TEST, 8'h00, 16'(200 + i), 16'd5, 0, Rival);
    wait_us(100);
  end
  check(status.other_manager, "other manager not seen");
  check(status.state == RING_LOSS, $sformatf(
        "one-way loss while another manager is seen: state %s", status.state.name()));
  echo[1] = 1;
  wait_us(450);
  wait_state(RING_CLOSED, 300, "heal");
  stop();
endtask

// Generator back-pressure, disable in the middle of repeats, and a core reset in traffic
task automatic manager_enable_reset();
  $display("tb_ring_engine: manager back-pressure, disable and reset");
  reset_network();
  accept_delay = 60;
  start(base_cfg(1));
  wait_test(2);
  wait_us(40);
  echo = '{0, 0};
  inject(1, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 20, "cut under back-pressure");
  wait_us(225);
  // disable between repeats: nothing more may be requested
  at_negedge();
  cfg.enable = 1'b0;
  wait_us(400);
  check(sent_count(RING_TOPO, cycle - 380 * TickCycles) == 0, "request after the disable");
  accept_delay = 3;
  echo = '{1, 1};
  at_negedge();
  cfg.enable = 1'b1;
  wait_test(1);
  wait_us(60);
  check(status.test_seq == 1 && status.state == RING_CLOSED, "enable did not start afresh");
  wait_test(3);
  wait_us(20);

  // core reset in traffic, with the enable cleared by the register file, and an enable in the
  // first cycle after it
  at_negedge();
  rst_n = 1'b0;
  cfg.enable = 1'b0;
  wait_cycles(3);
  check(!tx_valid && !flush && window == '0 && irq == '0 && events == '0,
        "outputs active in reset");
  at_negedge();
  rst_n = 1'b1;
  cfg.enable = 1'b1;
  wait_test(1);
  wait_test(3);
  stop();
endtask


// Random losses, late frames, reports, link changes and other managers, checked by the model.
// Every event falls 20 to 40 us or 70 to 90 us into a round, away from the round edges and the
// end of an urgent round at 60 us, where the engine and the model may differ by a tick.
task automatic manager_random(int rounds);
  ring_cfg_t c;
  $display("tb_ring_engine: manager random, %0d rounds", rounds);
  reset_network();
  rtt_hi = 140;
  c = base_cfg(1);
  c.threshold = 4'($urandom_range(2, 4));
  c.repeats = 4'($urandom_range(1, 4));
  c.spacing_us = 16'($urandom_range(124, 260));
  c.swap = $urandom_range(1);
  start(c);
  wait_test(1);
  for (int k = 0; k < rounds; k++) begin
    int choice;
    ring_seq_t seq;
    seq = status.test_seq;
    wait_us($urandom_range(1) ? $urandom_range(20, 40) : $urandom_range(70, 90));
    choice = $urandom_range(99);
    if (choice < 15) drop_next[$urandom_range(1)] = $urandom_range(1, 3);
    else if (choice < 22) echo = '{$urandom_range(1), $urandom_range(1)};
    else if (choice < 30) echo = '{1, 1};
    else if (choice < 36) hold[$urandom_range(1)] = 1;
    else if (choice < 42) begin
      hold = '{0, 0};
      if (held_frames.size() > 0) release_held();
    end else if (choice < 50)
      inject($urandom_range(1), RING_LINK_DOWN, 8'h00, status.test_seq - 16'($urandom_range(2)),
             status.topo_seq, $urandom_range(1), Other);
    else if (choice < 58)
      inject($urandom_range(1), RING_LINK_UP, 8'h00, status.test_seq, status.topo_seq,
             $urandom_range(1), Other);
    else if (choice < 66) set_link($urandom_range(1), 0);
    else if (choice < 80) begin
      set_link(0, 1);
      set_link(1, 1);
    end else if (choice < 83)
      inject($urandom_range(1), RING_TEST, 8'h00, 16'($urandom), 16'($urandom), 0, Rival);
    else if (choice < 86)
      inject($urandom_range(1), RING_TOPO, 8'h01, 16'($urandom), 16'($urandom), 0, Other);
    // next round, which sends nothing while both ports are down
    while (status.test_seq == seq) @(posedge clk);
    wait_us(1);
  end
  hold = '{0, 0};
  echo = '{1, 1};
  set_link(0, 1);
  set_link(1, 1);
  wait_state(RING_CLOSED, 1500, "random run healed");
  wait_us(1200);
  stop();
endtask

task automatic run_manager_tests();
  manager_rounds();
  manager_late();
  manager_cut(0);
  manager_cut(1);
  manager_urgent_only();
  manager_one_way();
  manager_reports();
  manager_own_port();
  manager_both_down();
  manager_enable_port_down();
  manager_link_up();
  manager_other();
  manager_other_one_way();
  manager_enable_reset();
  manager_random(60);
endtask
