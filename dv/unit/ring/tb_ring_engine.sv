// Ring engine unit testbench: directed tests of one engine, then a ring of four
`timescale 1ns / 1ps

module tb_ring_engine;
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
  import tb_ring_pkg::*;

  // verilator lint_off BLKSEQ

  // The microsecond tick comes every 4 cycles instead of 64, so a 100 us interval is 400 cycles.
  // The test that runs for 16,384 rounds sets tick_cycles to 2.
  localparam int TickCycles = 4;

  // The engine may act up to Early cycles before the model and Late cycles after it. Its timers
  // may end a tick away from the model's (a timer of T us ends T - 1 to T us after its start),
  // its first round may come up to 2 us after the enable, and it may add a few pipeline cycles.
  localparam int Early = TickCycles + 4;
  localparam int Late = 2 * TickCycles + 8;
  localparam longint WatchdogCycles = 5_000_000;

  localparam mac_addr_t Manager = 48'h02_00_00_00_00_0A;
  localparam mac_addr_t Client = 48'h02_00_00_00_00_0B;
  localparam mac_addr_t Other = 48'h02_00_00_00_00_0C;
  localparam mac_addr_t Rival = 48'h02_00_00_00_00_0F;

  // SFD leaves the MAC this long after the generator takes a test frame
  localparam int TxLatency = 6;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int errors, checks;
  int unsigned seed;

  always #7.8125 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "tb_ring_engine: watchdog at cycle %0d", cycle);
  end

  // microsecond tick, shared with the ring
  logic tick = 1'b0;
  int   tick_phase = 0;
  int   tick_cycles = TickCycles;
  always @(negedge clk) begin
    tick = (tick_phase >= tick_cycles - 1);
    tick_phase = (tick_phase >= tick_cycles - 1) ? 0 : tick_phase + 1;
  end

  function automatic void fail(string text);
    errors++;
    $error("tb_ring_engine: cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) checks++;
    else fail(text);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Engine under test and its network
  // ---------------------------------------------------------------------------------------

  ring_cfg_t cfg;
  logic [1:0] link;
  logic [1:0] rx_busy;
  logic [1:0] frame_busy = '0;
  logic [1:0] link_before = '0;
  logic rx_valid;
  port_id_t rx_port;
  ring_fields_t rx;
  logic [31:0] rx_tstamp;
  int accept_delay;
  logic generator_free = 1'b1;
  logic take = 1'b0;
  logic tx_valid, tx_ready;
  ring_tx_req_t tx;
  port_state_e [1:0] state;
  logic flush;
  logic [1:0] window;
  logic [1:0] window_wait;
  ring_seq_t topo_out;
  logic [1:0] echo_out;
  logic [1:0] nbr_valid = '0;
  ring_seq_t [1:0] nbr_seq = '0;
  ring_status_t status;
  ring_events_t events;
  ring_irq_t irq;

  tb_ring_node #(
      .Name ("unit"),
      .Early(Early),
      .Late (Late)
  ) unit (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cycle_i       (cycle),
      .cfg_i         (cfg),
      .tick_us_i     (tick),
      .link_i        (link),
      .rx_busy_i     (rx_busy),
      .rx_valid_i    (rx_valid),
      .rx_port_i     (rx_port),
      .rx_i          (rx),
      .rx_tstamp_i   (rx_tstamp),
      .gen_free_i    (generator_free),
      .accept_delay_i(accept_delay),
      .take_i        (take),
      .tx_valid_o    (tx_valid),
      .tx_ready_o    (tx_ready),
      .tx_o          (tx),
      .state_o       (state),
      .flush_o       (flush),
      .window_open_o (window),
      .window_wait_o (window_wait),
      .topo_seq_o    (topo_out),
      .echo_o        (echo_out),
      .nbr_valid_i   (nbr_valid),
      .nbr_seq_i     (nbr_seq),
      .status_o      (status),
      .events_o      (events),
      .irq_o         (irq)
  );

  // Drop windows as the switch keeps them, held by frames that the generator took until they
  // have been sent. The testbench stands in for the generator and the ring-control queues.
  logic [1:0] notify_busy = '0;
  drop_window_t [1:0] drop_window;
  longint busy_until[2] = '{0, 0};
  int busy_lo, busy_hi;

  lrs_ring_window u_window (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (cfg.enable),
      .tick_us_i  (tick),
      .time_i     (cycle[31:0]),
      .margin_us_i(cfg.window_us),
      .open_i     (window),
      .busy_i     (notify_busy | window_wait),
      .window_o   (drop_window)
  );

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) notify_busy[p] = (cycle < busy_until[p]);
  end

  // Neighbours. Each ring port's neighbour takes the engine's sequence a while after the engine
  // does, as a switch that got the same change, and shows it in a continuity frame at once and
  // then about every 12 us. A test can stop a neighbour and show sequences itself.
  bit neighbour_follows[2] = '{1, 1};
  int neighbour_delay = 32;
  ring_seq_t neighbour_value[2];
  ring_seq_t taken_value[$];
  longint taken_at[$];
  longint next_show[2] = '{0, 0};
  bit show_now[2];
  ring_seq_t show_value[2];

  always @(posedge clk) begin
    if (taken_value.size() == 0 || taken_value[$] !== topo_out) begin
      taken_value.push_back(topo_out);
      taken_at.push_back(cycle + neighbour_delay);
    end
  end

  always @(negedge clk) begin
    nbr_valid = '0;
    for (int p = 0; p < 2; p++) begin
      if (show_now[p]) begin
        nbr_valid[p] = link[p];
        nbr_seq[p] = show_value[p];
        show_now[p] = 0;
        continue;
      end
      if (!neighbour_follows[p]) continue;
      while (taken_value.size() > 1 && taken_at[1] <= cycle) begin
        void'(taken_value.pop_front());
        void'(taken_at.pop_front());
        next_show[0] = cycle;
        next_show[1] = cycle;
      end
      if (cycle >= next_show[p]) begin
        nbr_valid[p] = link[p];
        nbr_seq[p] = taken_value[0];
        next_show[p] = cycle + 12 * tick_cycles - 1 + $urandom_range(2);
      end
    end
  end

  // one continuity frame from the neighbour of port p
  task automatic show(int p, ring_seq_t seq);
    at_negedge();
    show_now[p] = 1;
    show_value[p] = seq;
    wait_cycles(2);
  endtask

  // frames on their way to the engine
  typedef struct {
    longint       at;
    int           port;
    ring_fields_t fields;
    logic [31:0]  tstamp;
    bit           on_down;  // arrives on a Disabled port too, as on a silent one
  } arrival_t;

  arrival_t arrivals[$];
  arrival_t held_frames[$];

  // Test frames of direction d come back on the other port after rtt_lo to rtt_hi cycles unless
  // the direction drops or holds them. Own topology changes come back the same way.
  bit echo[2];
  int drop_next[2];
  bit hold[2];
  bit echo_topo;
  int rtt_lo, rtt_hi;

  // requests the generator took
  ring_tx_req_t sent[$];
  longint sent_at[$];
  ring_seq_t last_test;
  longint last_test_at;
  int notify_checked[ring_type_e];

  function automatic ring_fields_t fields_of(ring_tx_req_t r, mac_addr_t origin,
                                             logic [31:0] stamp);
    ring_fields_t f;
    f = '0;
    f.kind = r.kind;
    f.flags = r.flags;
    f.seq = r.seq;
    f.topo_seq = r.topo_seq;
    f.port = r.port;
    f.close_seq = r.close_seq;
    f.tstamp = (r.kind == RING_TEST) ? stamp : '0;
    f.origin = origin;
    return f;
  endfunction

  function automatic void add_arrival(arrival_t a);
    int i;
    i = 0;
    while (i < arrivals.size() && arrivals[i].at <= a.at) i++;
    arrivals.insert(i, a);
  endfunction

  always @(posedge clk) begin
    if (tx_valid && tx_ready) begin
      sent.push_back(tx);
      sent_at.push_back(cycle);

      // test frames and topology changes hold the drop window, reports never
      check(tx.notify == (tx.kind == RING_TEST || tx.kind == RING_TOPO), $sformatf(
            "%s taken with notify %0d", tx.kind.name(), tx.notify));
      if (!notify_checked.exists(tx.kind)) notify_checked[tx.kind] = 0;
      notify_checked[tx.kind]++;

      if (tx.notify) begin
        longint sent_by;
        sent_by = cycle + $urandom_range(busy_hi, busy_lo);
        for (int p = 0; p < 2; p++)
          if (tx.mask[p] && link[p] && sent_by > busy_until[p]) busy_until[p] = sent_by;
      end

      if (tx.kind == RING_TEST) begin
        last_test = tx.seq;
        last_test_at = cycle;
      end
      if (cfg.manager && (tx.kind == RING_TEST || (tx.kind == RING_TOPO && echo_topo))) begin
        for (int d = 0; d < 2; d++) begin
          arrival_t a;
          int rtt;
          if (!tx.mask[d] || !link[d] || !link[1-d] || !echo[d]) continue;
          if (tx.kind == RING_TEST && drop_next[d] > 0) begin
            drop_next[d]--;
            continue;
          end
          rtt = $urandom_range(rtt_hi, rtt_lo);
          a.port = 1 - d;
          a.fields = fields_of(tx, cfg.station, 32'(cycle + TxLatency));
          a.tstamp = 32'(cycle + TxLatency + rtt);
          a.at = cycle + TxLatency + rtt + 20;
          if (tx.kind == RING_TEST && hold[d]) held_frames.push_back(a);
          else add_arrival(a);
        end
      end
    end
  end

  always @(negedge clk) begin
    rx_valid = 1'b0;
    if (arrivals.size() > 0 && arrivals[0].at <= cycle) begin
      arrival_t a;
      a = arrivals.pop_front();
      rx_valid = 1'b1;
      rx_port = port_id_t'(a.port);
      rx = a.fields;
      rx_tstamp = a.tstamp;
      // a frame on a port that is down never arrives, unless the port is only silent
      if (!link[a.port] && !a.on_down) rx_valid = 1'b0;
    end
  end

  // A frame arrives on a port from its first word to the cycle before the engine gets it. The port
  // also counts as receiving in the cycle in which its link comes up, as the switch drives it.
  longint busy_from[2] = '{0, 0};
  longint busy_to[2] = '{-1, -1};

  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) frame_busy[p] = (cycle >= busy_from[p] && cycle <= busy_to[p]);
  end

  always @(posedge clk) link_before <= link;
  assign rx_busy = frame_busy | (link & ~link_before);

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_us(longint n);
    wait_cycles(n * tick_cycles);
  endtask

  // drive at the falling edge so the engine and the checker see a whole cycle
  task automatic at_negedge();
    @(negedge clk);
  endtask

  function automatic ring_cfg_t base_cfg(bit manager);
    ring_cfg_t c;
    c = '0;
    c.manager = manager;
    c.interval_us = 100;
    c.threshold = 3;
    c.repeats = 3;
    c.spacing_us = 150;
    c.window_us = 16;
    c.station = manager ? Manager : Client;
    return c;
  endfunction

  // Let everything owed arrive before a disable drops it.
  task automatic settle();
    wait_cycles(2 * (Early + Late) + 8);
  endtask

  // counter pulses since the last start
  int count_base[NumRingCnt];

  function automatic int counted(ring_cnt_e k);
    return unit.chk.count_of(k) - count_base[k];
  endfunction

  task automatic start(ring_cfg_t c);
    for (int k = 0; k < NumRingCnt; k++) count_base[k] = unit.chk.count_of(ring_cnt_e'(k));
    at_negedge();
    cfg = c;
    cfg.enable = 1'b0;
    at_negedge();
    cfg.enable = 1'b1;
  endtask

  task automatic stop();
    settle();
    at_negedge();
    cfg.enable = 1'b0;
    arrivals.delete();
    held_frames.delete();
    wait_cycles(Early + Late + 8);
  endtask

  task automatic set_link(int p, bit up);
    at_negedge();
    link[p] = up;
  endtask

  task automatic inject(int port, ring_type_e kind, logic [7:0] flags, ring_seq_t seq,
                        ring_seq_t topo, int port_byte, mac_addr_t origin, ring_seq_t close = '0);
    arrival_t a;
    a.at = cycle + 1;
    a.port = port;
    a.fields = '0;
    a.fields.kind = kind;
    a.fields.flags = flags;
    a.fields.seq = seq;
    a.fields.topo_seq = topo;
    a.fields.port = 8'(port_byte);
    a.fields.close_seq = close;
    a.fields.origin = origin;
    a.tstamp = 32'(cycle);
    add_arrival(a);
    wait_cycles(2);
  endtask

  // A ring-control frame that arrives on the port for `lead` cycles before the engine gets it,
  // delivered also when the port is Disabled.
  task automatic inject_arriving(int port, ring_type_e kind, logic [7:0] flags, ring_seq_t seq,
                                 ring_seq_t topo, mac_addr_t origin, int lead,
                                 ring_seq_t close = '0);
    arrival_t a;
    a.at = cycle + lead;
    a.port = port;
    a.fields = '0;
    a.fields.kind = kind;
    a.fields.flags = flags;
    a.fields.seq = seq;
    a.fields.topo_seq = topo;
    a.fields.close_seq = close;
    a.fields.origin = origin;
    a.tstamp = 32'(a.at);
    a.on_down = 1;
    busy_from[port] = cycle + 1;
    busy_to[port] = a.at - 1;
    add_arrival(a);
    wait_cycles(lead + 2);
  endtask

  // a data frame arriving on the port, which the engine does not get
  task automatic data_arriving(int port, int cycles);
    busy_from[port] = cycle + 1;
    busy_to[port] = cycle + cycles;
    wait_cycles(cycles + 2);
  endtask

  task automatic release_held();
    while (held_frames.size() > 0) begin
      arrival_t a;
      a = held_frames.pop_front();
      a.at = cycle + 1;
      a.tstamp = 32'(cycle);
      add_arrival(a);
    end
    wait_cycles(4);
  endtask

  task automatic release_one();
    arrival_t a;
    a = held_frames.pop_front();
    a.at = cycle + 1;
    a.tstamp = 32'(cycle);
    add_arrival(a);
    wait_cycles(4);
  endtask

  // the next urgent round within a few rounds
  task automatic wait_urgent(int rounds);
    ring_seq_t seq;
    for (int i = 0; i < rounds; i++) begin
      seq = last_test;
      wait_test(seq + 1);
      if (sent[$].urgent) break;
    end
    check(sent[$].kind == RING_TEST && sent[$].urgent, "no urgent round when one was due");
  endtask

  task automatic wait_test(ring_seq_t seq);
    longint limit;
    limit = cycle + 4 * 20_000 * TickCycles;
    while (!(tx_valid && tx_ready && tx.kind == RING_TEST && tx.seq == seq) && cycle < limit)
      @(posedge clk);
    check(cycle < limit, $sformatf("test frame %0d never sent", seq));
    @(posedge clk);
  endtask

  task automatic wait_state(ring_state_e s, longint limit_us, string what);
    longint limit;
    limit = cycle + limit_us * tick_cycles;
    while (status.state != s && cycle < limit) @(posedge clk);
    check(status.state == s, $sformatf(
          "%s: state %s, expected %s", what, status.state.name(), s.name()));
  endtask

  function automatic int sent_count(ring_type_e kind, longint since);
    int n;
    n = 0;
    foreach (sent[i]) if (sent[i].kind == kind && sent_at[i] >= since) n++;
    return n;
  endfunction

  function automatic void reset_network();
    echo = '{1, 1};
    drop_next = '{0, 0};
    hold = '{0, 0};
    echo_topo = 1;
    neighbour_follows = '{1, 1};
    neighbour_delay = 8 * tick_cycles;
    rtt_lo = 40;
    rtt_hi = 160;
    accept_delay = 3;
    busy_lo = 8;
    busy_hi = 120;
  endfunction

  function automatic port_state_e secondary_state();
    return state[cfg.swap?0 : 1];
  endfunction

  function automatic port_state_e primary_state();
    return state[cfg.swap?1 : 0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drop windows against the model
  // ---------------------------------------------------------------------------------------

  // The model's windows take the engine model's open requests, its decided changes that wait for
  // the generator and the busy input. The window seen at now - Early must match the model's
  // somewhere from now - Early - Late to now.
  localparam int WindowHistory = 256;

  lrs_ring_window_model windows;
  bit window_watch = 0;
  longint window_views;
  bit model_open[WindowHistory][2];
  longint model_start[WindowHistory][2];
  bit seen_open[WindowHistory][2];
  logic [31:0] seen_start[WindowHistory][2];
  int window_faults;

  task automatic watch_windows(bit on, int margin);
    at_negedge();
    if (on) begin
      windows = new(margin, tick_cycles, Early + Late);
      window_views = 0;
      window_faults = 0;
    end
    unit.chk.windows = on ? windows : null;
    window_watch = on;
  endtask

  function automatic void window_fault(string text);
    window_faults++;
    if (window_faults <= 5) fail(text);
    else errors++;
  endfunction

  always @(posedge clk) begin
    if (window_watch && rst_n) begin
      int slot;
      for (int p = 0; p < 2; p++) begin
        if (notify_busy[p] || unit.chk.model.change_waiting() || unit.chk.model.wait_on[p])
          windows.hold(p, cycle);
        if (unit.chk.model.wait_unsure[p] || unit.chk.model.order_unsure[p])
          windows.unsure(p, cycle);
      end
      if (tick) windows.tick(cycle);

      slot = int'(window_views % WindowHistory);
      for (int p = 0; p < 2; p++) begin
        model_open[slot][p] = windows.active[p];
        model_start[slot][p] = windows.start[p];
        seen_open[slot][p] = drop_window[p].valid && drop_window[p].active;
        seen_start[slot][p] = drop_window[p].start;
      end
      window_views++;

      if (window_views > Early + Late + 2) compare_windows();
    end
  end

  function automatic void compare_windows();
    longint at, when;
    int k;
    at = window_views - 1 - Early;
    k = int'(at % WindowHistory);
    when = cycle - Early;
    for (int p = 0; p < 2; p++) begin
      bit found;
      if (windows.is_unsure(p, when)) continue;
      found = 0;
      for (longint t = at - Late; t < window_views && !found; t++) begin
        int m;
        m = int'(t % WindowHistory);
        if (model_open[m][p] != seen_open[k][p]) continue;
        found = !model_open[m][p] || (longint'(seen_start[k][p]) >= model_start[m][p] - Early &&
                                      longint'(seen_start[k][p]) <= model_start[m][p] + Late);
      end
      if (found) begin
        checks++;
      end else begin
        string seen_text, model_text;
        seen_text = seen_open[k][p] ? $sformatf("open since %0d", seen_start[k][p]) : "closed";
        model_text = model_open[k][p] ? $sformatf("open since %0d", model_start[k][p]) :
            $sformatf("closed at %0d", windows.closed_at[p]);
        window_fault($sformatf("window %0d at cycle %0d: %s, model %s", p, when, seen_text,
                               model_text));
      end
    end
  endfunction

  `include "tb_ring_manager_tests.svh"
  `include "tb_ring_client_tests.svh"
  `include "tb_ring_rule_tests.svh"
  `include "tb_ring_limit_tests.svh"
  `include "tb_ring_window_tests.svh"
  `include "tb_ring_loss_tests.svh"
  `include "tb_ring_change_tests.svh"

  // ---------------------------------------------------------------------------------------
  // Ring of four
  // ---------------------------------------------------------------------------------------

  logic loop_start = 1'b0;
  logic loop_done;
  int loop_errors, loop_checks;

  // The ring's clock stops after the first reset until the ring starts, so that its checkers cost
  // nothing during the long tests. It runs through the reset because the simulator sees no reset
  // edge at time zero. Both changes are made at a falling edge.
  logic loop_clock_on = 1'b1;
  logic loop_clk;
  assign loop_clk = clk & loop_clock_on;

  tb_ring_loop #(
      .TickCycles(TickCycles),
      .Early     (Early),
      .Late      (Late)
  ) loop (
      .clk_i    (loop_clk),
      .rst_ni   (rst_n),
      .cycle_i  (cycle),
      .tick_us_i(tick),
      .start_i  (loop_start),
      .done_o   (loop_done),
      .errors_o (loop_errors),
      .checks_o (loop_checks)
  );

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------

  initial begin
    int total_errors, total_checks;
    string group;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ring_engine: seed %0d", seed);

    cfg = '0;
    link = 2'b11;
    rx_valid = 1'b0;
    rx_port = '0;
    rx = '0;
    rx_tstamp = '0;
    reset_network();
    wait_cycles(5);
    at_negedge();
    rst_n = 1'b1;
    wait_cycles(5);
    at_negedge();
    loop_clock_on = 1'b0;

    // +ring_group=NAME runs one group of tests, or the ring of four alone with NAME loop
    if (!$value$plusargs("ring_group=%s", group)) group = "all";
    if (group inside {"all", "manager"}) run_manager_tests();
    if (group inside {"all", "client"}) run_client_tests();
    if (group inside {"all", "rule"}) run_rule_tests();
    if (group inside {"all", "limit"}) run_limit_tests();
    if (group inside {"all", "window"}) run_window_tests();

    // Runs after the others, which draw the same stimulus for every seed as before it was added.
    if (group inside {"all", "limit"}) begin
      link_up_opening_release(1);
      link_up_opening_release(0);
    end
    if (group inside {"all", "loss"}) run_loss_tests();
    if (group inside {"all", "change"}) run_change_tests();

    if (group inside {"all", "loop"}) begin
      at_negedge();
      loop_clock_on = 1'b1;
      loop_start = 1'b1;
      wait (loop_done === 1'b1);
    end

    settle();
    unit.chk.drain(cycle);
    total_errors = errors + unit.chk.errors + loop_errors;
    total_checks = checks + unit.chk.checks + loop_checks;
    $display("tb_ring_engine: unit engine %0d checks, %0d errors, %0d requests taken",
             unit.chk.checks, unit.chk.errors, unit.chk.requests_accepted);
    $display("tb_ring_engine: directed %0d checks, %0d errors", checks, errors);
    $display("tb_ring_engine: ring %0d checks, %0d errors", loop_checks, loop_errors);
    if (total_errors != 0 || total_checks == 0)
      $fatal(
          1, "tb_ring_engine: FAILED with %0d errors after %0d checks", total_errors, total_checks
      );
    $display("tb_ring_engine: PASSED, %0d checks in %0d cycles", total_checks, cycle);
    $finish;
  end

endmodule
