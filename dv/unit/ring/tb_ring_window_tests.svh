// Directed tests of the drop windows while a manager's decided topology change waits

typedef enum int {
  CHANGE_BY_LINK,
  CHANGE_BY_LOCATE,
  CHANGE_TO_CLOSE
} change_cause_e;

function automatic string cause_text(change_cause_e cause);
  case (cause)
    CHANGE_BY_LINK: return "opening on a port down";
    CHANGE_BY_LOCATE: return "opening on the answer to a locate round";
    default: return "closing";
  endcase
endfunction

function automatic bit same_change(ring_tx_req_t a, ring_tx_req_t b);
  return a.kind == b.kind && a.flags == b.flags && a.seq == b.seq && a.topo_seq == b.topo_seq &&
      a.port == b.port && a.urgent == b.urgent && a.notify == b.notify;
endfunction

function automatic bit window_held(int p, logic [31:0] start_time);
  return drop_window[p].valid && drop_window[p].active && drop_window[p].start == start_time;
endfunction

// Opens the ring with a link-down report and lets the copies and windows of the opening pass.
// Rounds are lost meanwhile and afterwards, so no round closes the ring before the test wants it
// closed.
task automatic open_by_report();
  echo = '{0, 0};
  inject(0, RING_LINK_DOWN, 8'h00, status.test_seq, status.topo_seq, 1, Other);
  wait_state(RING_OPEN, 3, "report before the closing");
  wait_us(int'(cfg.repeats) * int'(cfg.spacing_us) + int'(cfg.window_us) + 60);
endtask

// Stalls the generator and brings the manager to a decision. Returns the change that the model
// decided, the cycle of the decision, and the port taken down for an opening on a port down.
task automatic decide(change_cause_e cause, output ring_tx_req_t change, output longint decided_at,
                      output int down);
  ring_state_e target;
  longint limit;
  down = -1;
  target = (cause == CHANGE_TO_CLOSE) ? RING_CLOSED : RING_OPEN;
  case (cause)
    CHANGE_BY_LINK: begin
      stall(1);
      down = $urandom_range(1);
      set_link(down, 0);
    end
    CHANGE_BY_LOCATE: begin
      echo = '{0, 0};
      wait_urgent(4);
      wait_us(20);
      stall(1);
      inject(0, RING_LINK_DOWN, 8'h00, sent[$].seq, sent[$].topo_seq, 1, Other);
    end
    default: begin
      echo = '{1, 1};
      wait_test(last_test + 1);
      stall(1);
    end
  endcase
  limit = cycle + 2 * int'(cfg.interval_us) * tick_cycles;
  while (unit.chk.model.status.state != target && cycle < limit) @(posedge clk);
  check(unit.chk.model.status.state == target, $sformatf(
        "%s: the model reached no decision", cause_text(cause)));
  change = unit.chk.model.topo_req;
  decided_at = unit.chk.model.topo_due;
endtask

// Both windows must be open from a few cycles after the decision to the end of the wait, with the
// start they took at the decision, and the change must be offered all the while.
task automatic hold_through(longint decided_at, longint last, ref logic [31:0] start_time[2],
                            input bit first, input ring_tx_req_t offered, input string what);
  longint bad_at, offered_bad_at;
  string bad_text;
  wait_cycles(decided_at + Late + 2 - cycle);
  at_negedge();
  if (first) begin
    for (int p = 0; p < 2; p++) begin
      start_time[p] = drop_window[p].start;
      check(drop_window[p].valid && drop_window[p].active &&
                longint'(drop_window[p].start) >= decided_at - Early &&
                longint'(drop_window[p].start) <= decided_at + Late, $sformatf(
            "%s: window %0d not opened at the decision in cycle %0d (valid %0d, open %0d, start %0d)",
            what,
            p,
            decided_at,
            drop_window[p].valid,
            drop_window[p].active,
            drop_window[p].start
            ));
    end
  end
  bad_at = -1;
  offered_bad_at = -1;
  while (cycle < last) begin
    for (int p = 0; p < 2; p++) begin
      if (!window_held(p, start_time[p]) && bad_at < 0) begin
        bad_at = cycle;
        bad_text = $sformatf(
            "window %0d valid %0d, open %0d, start %0d", p, drop_window[p].valid,
            drop_window[p].active, drop_window[p].start);
      end
    end
    if (!(tx_valid && same_change(tx, offered)) && offered_bad_at < 0) offered_bad_at = cycle;
    @(negedge clk);
  end
  check(bad_at < 0, $sformatf(
        "%s: window released %0d us into the wait (%s), expected open from %0d to the take",
        what,
        (bad_at - decided_at) / tick_cycles,
        bad_text,
        start_time[0]
        ));
  check(offered_bad_at < 0, $sformatf(
        "%s: the decided change %s was no longer offered %0d us into the wait",
        what,
        req_str(
            offered
        ),
        (offered_bad_at - decided_at) / tick_cycles
        ));
endtask

// Waits for the next topology change taken and checks the windows at its take.
task automatic next_change(longint limit, ref logic [31:0] start_time[2], output ring_tx_req_t taken,
                           output longint taken_at, input string what);
  while (!(tx_valid && tx_ready && tx.kind == RING_TOPO) && cycle < limit) @(posedge clk);
  taken = tx;
  taken_at = cycle;
  check(cycle < limit, {what, ": no topology change taken after the release"});
  for (int p = 0; p < 2; p++)
    check(window_held(p, start_time[p]), $sformatf(
          "%s: window %0d not held up to the take in cycle %0d", what, p, taken_at));
  @(posedge clk);
endtask

// After the last hold both windows close, and the model comparison places the close.
task automatic expect_closed(int within_us, string what);
  longint limit;
  limit = cycle + longint'(within_us) * tick_cycles;
  while ((drop_window[0].active || drop_window[1].active) && cycle < limit) @(posedge clk);
  check(!drop_window[0].active && !drop_window[1].active, $sformatf(
        "%s: windows still open %0d us after the change was taken", what, within_us));
endtask

function automatic ring_cfg_t window_cfg(int margin);
  ring_cfg_t c;
  c = base_cfg(1);
  c.swap = $urandom_range(1);
  c.repeats = 2;
  c.window_us = 16'(margin);
  return c;
endfunction

// One decided change held back by the generator for hold_us.
task automatic held_change_windows(change_cause_e cause, int hold_us, int margin);
  ring_tx_req_t change, taken;
  longint decided_at, taken_at;
  logic [31:0] start_time[2];
  int down;
  string what;
  what = $sformatf("%s, generator held %0d us, W = %0d us", cause_text(cause), hold_us, margin);
  $display("tb_ring_engine: windows while the %s waits, generator held %0d us, W = %0d us",
           cause_text(cause), hold_us, margin);
  reset_network();
  start(window_cfg(margin));
  wait_test(3);
  wait_us(20);
  if (cause == CHANGE_TO_CLOSE) open_by_report();
  watch_windows(1, margin);

  decide(cause, change, decided_at, down);
  hold_through(decided_at, decided_at + longint'(hold_us) * tick_cycles, start_time, 1, change,
               what);
  stall(0);

  next_change(cycle + 20 * tick_cycles, start_time, taken, taken_at, what);
  check(same_change(taken, change) && (taken.mask & link) == link, $sformatf(
        "%s: taken %s, decided %s", what, req_str(taken), req_str(change)));
  expect_closed(int'(cfg.spacing_us) + 2 * margin + 60, what);
  wait_us(20);

  check(window_faults == 0, $sformatf(
        "%s: %0d cycles of windows away from the model", what, window_faults));
  watch_windows(0, margin);
  echo = '{1, 1};
  link = 2'b11;
  stop();
endtask

// A closing change waits, and a port goes down during the wait, which decides an opening. The
// windows stay open from the first decision to the take of the opening. No copy of the closing
// change other than the one already offered may be taken.
task automatic replaced_change_windows(int first_us, int second_us, int margin);
  ring_tx_req_t closing, opening, taken;
  longint closing_at, opening_at, taken_at, limit;
  logic [31:0] start_time[2];
  int down, closing_copies, index;
  bit opening_seen, late_closing;
  string what;
  what = $sformatf("opening decided %0d us into the wait of a closing, generator held %0d us more, W = %0d us",
                   first_us, second_us, margin);
  $display("tb_ring_engine: windows with an %s", what);
  reset_network();
  start(window_cfg(margin));
  wait_test(3);
  wait_us(20);
  open_by_report();
  watch_windows(1, margin);

  decide(CHANGE_TO_CLOSE, closing, closing_at, down);
  hold_through(closing_at, closing_at + longint'(first_us) * tick_cycles, start_time, 1, closing,
               {what, ", closing"});

  down = $urandom_range(1);
  set_link(down, 0);
  wait_state(RING_OPEN, 3, {what, ", port down"});
  opening = unit.chk.model.topo_req;
  opening_at = unit.chk.model.topo_due;
  check(opening.flags == 8'h01 && opening.seq == closing.seq + 1, $sformatf(
        "%s: model decided %s after %s", what, req_str(opening), req_str(closing)));
  hold_through(opening_at, opening_at + longint'(second_us) * tick_cycles, start_time, 0, closing,
               {what, ", opening"});
  index = sent.size();
  stall(0);

  next_change(cycle + 20 * tick_cycles, start_time, taken, taken_at, what);
  if (same_change(taken, closing))
    next_change(cycle + 20 * tick_cycles, start_time, taken, taken_at, what);
  check(same_change(taken, opening) && (taken.mask & link) == link, $sformatf(
        "%s: taken %s, decided %s", what, req_str(taken), req_str(opening)));
  expect_closed(int'(cfg.spacing_us) + 2 * margin + 60, what);
  wait_us(20);

  closing_copies = 0;
  opening_seen = 0;
  late_closing = 0;
  for (int i = index; i < sent.size(); i++) begin
    if (sent[i].kind != RING_TOPO) continue;
    if (same_change(sent[i], closing)) begin
      closing_copies++;
      late_closing |= opening_seen;
    end
    if (same_change(sent[i], opening)) opening_seen = 1;
  end
  $display("tb_ring_engine: %0d copy of the closing change taken after the opening was decided",
           closing_copies);
  check(closing_copies <= 1 && !late_closing, $sformatf(
        "%s: %0d copies of the replaced closing change taken%s",
        what,
        closing_copies,
        late_closing ? ", one after the opening" : ""
        ));

  check(window_faults == 0, $sformatf(
        "%s: %0d cycles of windows away from the model", what, window_faults));
  watch_windows(0, margin);
  link = 2'b11;
  stop();
endtask

// The wait lengths come from the seed. A short wait ends inside W, a long one passes the spacing
// S = 150 us, so the repeat of the change falls due while its first copy still waits, and with
// it the interval P = 100 us.
task automatic run_window_tests();
  int margin;
  change_cause_e opening;
  margin  = $urandom_range(24, 8);
  opening = $urandom_range(1) ? CHANGE_BY_LOCATE : CHANGE_BY_LINK;
  held_change_windows(opening, $urandom_range(margin - 2, 1), margin);
  held_change_windows(opening, $urandom_range(240, 160), margin);
  held_change_windows(CHANGE_TO_CLOSE, $urandom_range(margin - 2, 1), margin);
  held_change_windows(CHANGE_TO_CLOSE, $urandom_range(240, 160), margin);
  replaced_change_windows($urandom_range(80, margin + 2), $urandom_range(120, 5), margin);
endtask
