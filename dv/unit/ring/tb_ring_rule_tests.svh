// Directed tests of returning manager ports, notify marks, report copies and the disable

// The engine's outputs are sampled at the falling edge, where they hold the value that the next
// rising edge registers. After a change driven at one falling edge, the next falling edge shows
// the engine's first cycle with it, and the one after that its next cycle.

function automatic int primary_port();
  return cfg.swap ? 1 : 0;
endfunction

function automatic int taken_since(longint since);
  int n;
  n = 0;
  foreach (sent_at[i]) if (sent_at[i] >= since) n++;
  return n;
endfunction

function automatic string ports_text();
  return
      $sformatf("port 0 %s, port 1 %s, returned %b", state[0].name(), state[1].name(), status.held);
endfunction

// ---------------------------------------------------------------------------------------
// Both manager ring ports returning
// ---------------------------------------------------------------------------------------

// Holds the expected port states and returned marks for a number of cycles, reporting the first
// cycle that differs. A Disabled port's state is set outside the engine and is not compared.
task automatic hold_ports(int cycles, port_state_e expected[2], logic [1:0] marks, string what);
  longint bad_at;
  string  bad_text;
  bad_at = -1;
  for (int i = 0; i < cycles; i++) begin
    bit same;
    same = (status.held == marks);
    for (int p = 0; p < 2; p++) if (link[p]) same &= (state[p] == expected[p]);
    if (!same && bad_at < 0) begin
      bad_at   = i;
      bad_text = ports_text();
    end
    @(negedge clk);
  end
  check(bad_at < 0, $sformatf(
        "%s: %0d cycles after the change %s, expected port 0 %s, port 1 %s, returned %b",
        what,
        bad_at + 1,
        bad_text,
        link[0] ? expected[0].name() : "Disabled",
        link[1] ? expected[1].name() : "Disabled",
        marks
        ));
endtask

// Links change 15 to 45 us into a round, because a round that the engine starts a tick away from
// the model's may see other ports up.
task automatic mid_round();
  ring_seq_t seq;
  seq = status.test_seq;
  while (status.test_seq == seq) @(posedge clk);
  wait_us(15);
endtask

// Order 0 brings both ports up in one cycle, 1 the primary 10 us before the secondary and 2 the
// secondary first. The ports end with the primary Forwarding and the secondary Blocking, marked
// only when the ring is open and no other manager is seen.
task automatic return_both(int order, ring_state_e failed_state, string where);
  int primary, secondary;
  bit secondary_marked;
  logic [1:0] marks;
  port_state_e expected[2];
  string what;
  primary = primary_port();
  secondary = 1 - primary;
  what = $sformatf("%s, %s", where,
                   order == 0 ? "same cycle" : order == 1 ? "primary first" : "secondary first");

  mid_round();
  at_negedge();
  link = 2'b00;
  wait_us(10);
  check(status.state == failed_state, $sformatf(
        "%s: state %s after both ports failed", what, status.state.name()));
  secondary_marked = (status.state == RING_OPEN && !status.other_manager);

  if (order == 1) begin
    at_negedge();
    link[primary] = 1'b1;
    @(negedge clk);
    expected[primary] = PORT_BLOCKING;
    marks = '0;
    marks[primary] = 1'b1;
    hold_ports(10 * TickCycles, expected, marks, {what, ", primary up and secondary Disabled"});
    link[secondary] = 1'b1;
  end else if (order == 2) begin
    at_negedge();
    link[secondary] = 1'b1;
    @(negedge clk);
    expected[secondary] = PORT_BLOCKING;
    marks = '0;
    marks[secondary] = secondary_marked;
    hold_ports(10 * TickCycles, expected, marks, {what, ", secondary up and primary Disabled"});
    link[primary] = 1'b1;
  end else begin
    at_negedge();
    link = 2'b11;
  end

  @(negedge clk);
  expected[primary] = PORT_FORWARDING;
  expected[secondary] = PORT_BLOCKING;
  marks = '0;
  marks[secondary] = secondary_marked;
  hold_ports(10 * TickCycles, expected, marks, {what, ", both up"});
endtask

task automatic rival_frame();
  inject(0, RING_TEST, 8'h00, 16'($urandom), 16'd5, 0, Rival);
  wait_us(2);
endtask

task automatic manager_both_return();
  ring_cfg_t c;
  $display("tb_ring_engine: both manager ports returning");

  // open ring
  reset_network();
  c = base_cfg(1);
  c.swap = $urandom_range(1);
  start(c);
  wait_test(3);
  wait_us(30);
  // rounds are lost, so no close clears the secondary's mark while it is checked
  echo = '{0, 0};
  for (int order = 0; order < 3; order++) begin
    return_both(order, RING_OPEN, "open ring");
    wait_us(40);
  end
  echo = '{1, 1};
  wait_state(RING_CLOSED, 400, "heal after the returns");
  stop();

  // closed ring with another manager seen, which keeps it from opening
  reset_network();
  c.swap = $urandom_range(1);
  start(c);
  wait_test(3);
  wait_us(30);
  for (int order = 0; order < 3; order++) begin
    rival_frame();
    return_both(order, RING_CLOSED, "closed ring, another manager");
    wait_us(40);
  end
  stop();

  // one-way loss with another manager seen
  reset_network();
  c.swap = $urandom_range(1);
  start(c);
  wait_test(2);
  wait_us(30);
  echo[1] = 0;
  for (int i = 0; i < 10 && status.state != RING_LOSS; i++) begin
    rival_frame();
    wait_us(98);
  end
  check(status.state == RING_LOSS, $sformatf("no one-way loss: state %s", status.state.name()));
  for (int order = 0; order < 3; order++) begin
    rival_frame();
    return_both(order, RING_LOSS, "one-way loss, another manager");
    check(status.state == RING_LOSS, $sformatf(
          "one-way loss left while another manager is seen: state %s", status.state.name()));
    wait_us(40);
  end
  echo[1] = 1;
  wait_us(450);
  wait_state(RING_CLOSED, 400, "heal after one-way loss");
  stop();

  // open ring with another manager seen, kept open by rounds that are lost
  reset_network();
  c.swap = $urandom_range(1);
  start(c);
  wait_test(3);
  wait_us(30);
  echo = '{0, 0};
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report before the other manager");
  for (int order = 0; order < 3; order++) begin
    rival_frame();
    return_both(order, RING_OPEN, "open ring, another manager");
    wait_us(40);
  end
  echo = '{1, 1};
  wait_us(400);
  wait_state(RING_CLOSED, 400, "heal after the other manager");
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Notify marks
// ---------------------------------------------------------------------------------------

// Every request taken is checked where it is captured. This test makes sure that each kind of
// frame is among them: test frames, topology changes marked open and closed, and both reports.
task automatic notify_marks();
  int earlier[ring_type_e];
  ring_type_e kinds[4] = '{RING_TEST, RING_TOPO, RING_LINK_DOWN, RING_LINK_UP};
  $display("tb_ring_engine: notify marks of made frames");
  foreach (kinds[k])
    earlier[kinds[k]] = notify_checked.exists(kinds[k]) ? notify_checked[kinds[k]] : 0;

  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(30);
  set_link(1, 0);
  wait_state(RING_OPEN, 3, "own port down");
  wait_us(30);
  set_link(1, 1);
  wait_state(RING_CLOSED, 400, "port back");
  wait_us(2 * 150 + 20);
  stop();

  reset_network();
  start(base_cfg(0));
  wait_us(10);
  set_link(0, 0);
  wait_us(20);
  set_link(0, 1);
  wait_us(20);
  stop();

  foreach (kinds[k]) begin
    int after;
    after = notify_checked.exists(kinds[k]) ? notify_checked[kinds[k]] : 0;
    check(after > earlier[kinds[k]], $sformatf("no %s frame taken", kinds[k].name()));
  end
endtask

// ---------------------------------------------------------------------------------------
// Report copies behind a stalled generator
// ---------------------------------------------------------------------------------------

function automatic ring_cfg_t copies_cfg(int repeats);
  ring_cfg_t c;
  c = base_cfg(0);
  c.repeats = 4'(repeats);
  c.spacing_us = 150;
  return c;
endfunction

task automatic stall(bit stalled);
  at_negedge();
  generator_free = !stalled;
endtask

// R = 8 link-down reports fall due at 0, 150, ..., 1050 us. Four wait behind the stall and the
// rest are dropped uncounted, or the copies due after the release are sent.
task automatic report_copies(int release_us, int expected);
  longint since;
  int counted_before;
  $display("tb_ring_engine: eight link-down reports, generator stalled for %0d us", release_us);
  reset_network();
  start(copies_cfg(8));
  wait_us(10);
  counted_before = counted(RCNT_DOWN_SENT);
  stall(1);
  since = cycle;
  set_link(0, 0);
  wait_us(release_us);
  stall(0);
  wait_us(40);
  check(frames_of(RING_LINK_DOWN, since, 0) == 4, $sformatf(
        "%0d link-down reports taken after the release, expected the 4 that waited",
        frames_of(
            RING_LINK_DOWN, since, 0
        )
        ));
  wait_us(1200 - release_us);
  check(frames_of(RING_LINK_DOWN, since, 0) == expected, $sformatf(
        "%0d link-down reports taken, expected %0d", frames_of(RING_LINK_DOWN, since, 0), expected
        ));
  check(counted(RCNT_DOWN_SENT) - counted_before == expected, $sformatf(
        "%0d link-down reports counted, expected %0d",
        counted(
            RCNT_DOWN_SENT
        ) - counted_before,
        expected
        ));
  set_link(0, 1);
  wait_us(20);
  stop();
endtask

// Two copies wait, then the port they go out on fails. The copy offered to the generator is still
// taken and counted, the one behind it is dropped, and so are the copies due with no port up.
task automatic report_copies_no_port();
  longint since;
  int counted_before;
  $display("tb_ring_engine: waiting link-down reports whose port fails");
  reset_network();
  start(copies_cfg(8));
  wait_us(10);
  counted_before = counted(RCNT_DOWN_SENT);
  stall(1);
  since = cycle;
  set_link(0, 0);
  wait_us(200);
  set_link(1, 0);
  wait_us(200);
  stall(0);
  wait_us(1000);
  check(frames_of(RING_LINK_DOWN, since, 0) == 1 && frames_of(RING_LINK_DOWN, since, 1) == 0,
        $sformatf(
        "%0d reports of port 0 and %0d of port 1 taken, expected 1 and 0",
        frames_of(
            RING_LINK_DOWN, since, 0
        ),
        frames_of(
            RING_LINK_DOWN, since, 1
        )
        ));
  check(counted(RCNT_DOWN_SENT) - counted_before == 1, $sformatf(
        "%0d link-down reports counted, expected 1", counted(RCNT_DOWN_SENT) - counted_before));
  link = 2'b11;
  wait_us(20);
  stop();
endtask

// A held port's repeat waits behind the stall, then the other port fails, which sends an equal
// link-up report and a link-down report. The two link-up reports are both sent and counted.
task automatic report_copies_link_up();
  longint since;
  int up_before, down_before, ups, downs;
  ring_tx_req_t up_copy;
  bit equal;
  $display("tb_ring_engine: link-up report repeated as the other port fails");
  reset_network();
  start(copies_cfg(1));
  wait_us(10);
  set_link(1, 0);
  wait_us(20);
  set_link(1, 1);
  wait_us(10);
  stall(1);
  up_before = counted(RCNT_UP_SENT);
  down_before = counted(RCNT_DOWN_SENT);
  since = cycle;
  wait_us(190);
  set_link(0, 0);
  wait_us(40);
  stall(0);
  wait_us(20);
  ups   = 0;
  downs = 0;
  equal = 1;
  foreach (sent[i]) begin
    if (sent_at[i] < since) continue;
    if (sent[i].kind == RING_LINK_DOWN && sent[i].port == 0) downs++;
    if (sent[i].kind == RING_LINK_UP && sent[i].port == 1) begin
      if (ups > 0) equal &= (sent[i] == up_copy);
      up_copy = sent[i];
      ups++;
    end
  end
  check(ups == 2 && downs == 1 && equal && taken_since(since) == 3, $sformatf(
        "%0d equal (%0d) link-up and %0d link-down reports taken, expected 2 and 1",
        ups,
        equal,
        downs
        ));
  check(counted(RCNT_UP_SENT) - up_before == 2 && counted(RCNT_DOWN_SENT) - down_before == 1,
        $sformatf(
        "%0d link-up and %0d link-down reports counted, expected 2 and 1",
        counted(
            RCNT_UP_SENT
        ) - up_before,
        counted(
            RCNT_DOWN_SENT
        ) - down_before
        ));
  set_link(0, 1);
  wait_us(20);
  stop();
endtask

// ---------------------------------------------------------------------------------------
// Disable while a request waits or a frame has just been taken
// ---------------------------------------------------------------------------------------

// A disabled engine shows the reset values from its first registered cycle after the disable.
task automatic hold_reset_status(int cycles, string what);
  longint bad_at;
  bad_at = -1;
  for (int i = 0; i < cycles; i++) begin
    bit same;
    same = status.state == RING_DISABLED && !status.other_manager && !status.one_way &&
        status.held == '0 && status.test_seq == '0 && status.topo_seq == '0 &&
        status.miss_shared == '0 && status.miss_dir == '0;
    for (int d = 0; d < 2; d++)
    same &= status.rtt_last[d] == '0 && status.rtt_min[d] == 32'hFFFF_FFFF &&
        status.rtt_max[d] == '0;
    if (!same && bad_at < 0) bad_at = i;
    @(negedge clk);
  end
  check(bad_at < 0, $sformatf(
        "%s: status not at its reset values %0d cycles after the engine saw the disable",
        what,
        bad_at + 1
        ));
endtask

// The generator is stalled with the frames waiting. With taken set, it takes the waiting request
// in the access phase of the disabling write, the cycle before the engine sees the enable clear.
// Otherwise it is ready in the cycle the engine stops. Either way, nothing is taken afterwards.
task automatic disable_with(bit taken, ring_cnt_e counter, string what);
  longint disabled_at, taken_at;
  int counted_before;
  counted_before = counted(counter);
  check(tx_valid, {what, ": no request waiting at the disable"});
  @(negedge clk);
  #1;
  if (taken) begin
    take = 1'b1;
    taken_at = cycle;
    @(negedge clk);
    #1;
    take = 1'b0;
  end
  disabled_at = cycle;
  cfg.enable = 1'b0;
  take = !taken;
  @(negedge clk);
  #1;
  take = 1'b0;
  generator_free = 1'b1;
  hold_reset_status(10 * TickCycles, what);
  wait_us(400);
  if (taken)
    check(sent_count(sent[$].kind, taken_at) == 1 && sent_at[$] == taken_at, $sformatf(
          "%s: the request taken before the disable is missing", what));
  check(taken_since(disabled_at) == 0, {what, ": a request was taken after the disable"});
  check(counted(counter) - counted_before == int'(taken), $sformatf(
        "%s: %0d counted after the disable, expected %0d",
        what,
        counted(
            counter
        ) - counted_before,
        int'(taken)
        ));
  arrivals.delete();
  held_frames.delete();
  link = 2'b11;
  wait_us(20);
endtask

task automatic disable_client(bit taken);
  string what;
  what = taken ? "client disabled after its report was taken" :
      "client disabled with reports waiting";
  $display("tb_ring_engine: %s", what);
  reset_network();
  start(copies_cfg(3));
  wait_us(10);
  stall(1);
  set_link(0, 0);
  wait_us(taken ? 20 : 200);
  disable_with(taken, RCNT_DOWN_SENT, what);
endtask

// The opening's topology change waits for the generator. The opening itself is counted, and the
// change only when the generator took it before the disable.
task automatic disable_manager(bit taken);
  int opened_before;
  string what;
  what = taken ? "manager disabled after its topology change was taken" :
      "manager disabled with its topology change waiting";
  $display("tb_ring_engine: %s", what);
  reset_network();
  start(base_cfg(1));
  wait_test(3);
  wait_us(20);
  opened_before = counted(RCNT_OPENED);
  stall(1);
  set_link(1, 0);
  wait_us(5);
  check(tx_valid && tx.kind == RING_TOPO, {what, ": the topology change is not waiting"});
  disable_with(taken, RCNT_TOPO_SENT, what);
  check(counted(RCNT_OPENED) - opened_before == 1, {what, ": the opening was not counted"});
endtask

task automatic run_rule_tests();
  manager_both_return();
  notify_marks();
  report_copies(1120, 4);
  report_copies(700, 7);
  report_copies_no_port();
  report_copies_link_up();
  disable_client(0);
  disable_client(1);
  disable_manager(0);
  disable_manager(1);
endtask
