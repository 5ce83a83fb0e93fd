// Unit testbench of the forwarding database against its reference model
`timescale 1ns / 1ps

module tb_fdb;
  import lrs_pkg::*;
  import tb_fdb_pkg::*;

  localparam realtime Period = 15.625ns;
  localparam longint WatchdogCycles = 1_000_000;
  localparam longint ResponseLimit = 200;
  localparam longint ClearLimit = 520;
  localparam int RandomRequests = 4000;

  // The microsecond tick comes every 4 cycles instead of 64, so an aging period of a few
  // milliseconds passes in some ten thousand cycles.
  localparam int TickCycles = 4;
  localparam longint CyclesPerMs = 1000 * TickCycles;
  localparam longint TickJitter = 2 * TickCycles + 8;

  // Latest visit of a set after its aging period began, in cycles. With only directed traffic
  // and no flush in the last pass, a pass takes at most 4 cycles a set (read, write back and
  // a same-set wait), and it may have to wait for one pass in progress. Under random traffic
  // the walker may lose 15 slots in a row before it takes one, plus a write back and a
  // same-set wait, so we allow 20 cycles a set.
  localparam longint QuietVisitSpan = 2 * 512 * 4;
  localparam longint LoadedVisitSpan = 2 * 512 * 20;

  // Drivers and the monitor update testbench state with blocking assignments on purpose, so
  // each sees the other's changes in order within a time step.
  /* verilator lint_off BLKSEQ */

  // Port numbers travel as int and are narrowed at the DUT's fields.
  /* verilator lint_off UNUSEDSIGNAL */

  logic clk;
  logic rst_n;

  // Reset falls just after time zero, so that every simulator sees an edge on it.
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1ns rst_n = 1'b0;
  end

  // DUT ports
  logic req_valid, req_ready, rsp_valid;
  fdb_req_t req;
  fdb_rsp_t rsp;
  logic cpu_valid, cpu_ready, cpu_done;
  fdb_cpu_req_t cpu_req;
  fdb_cpu_rsp_t cpu_rsp;
  logic flush_valid;
  port_mask_t flush_mask;
  logic tick_us;
  logic [19:0] age_period;
  port_epochs_t epochs;
  logic learn_full;

  lrs_fdb dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .cpu_valid_i  (cpu_valid),
      .cpu_ready_o  (cpu_ready),
      .cpu_req_i    (cpu_req),
      .cpu_done_o   (cpu_done),
      .cpu_rsp_o    (cpu_rsp),
      .flush_valid_i(flush_valid),
      .flush_mask_i (flush_mask),
      .tick_us_i    (tick_us),
      .age_period_i (age_period),
      .epochs_o     (epochs),
      .learn_full_o (learn_full)
  );

  always #(Period / 2) clk = ~clk;

  fdb_model model;
  longint cycle;
  int errors;

  // stimulus
  typedef struct {
    fdb_req_t req;
    int       id;
  } req_item_t;

  typedef struct {
    fdb_cpu_req_t req;
    int           id;
  } cpu_item_t;

  req_item_t req_pending[$];
  cpu_item_t cpu_pending[$];
  port_mask_t flush_pending[$];
  longint flush_pushed[NumPorts][$];
  int req_id, cpu_id, current_req_id, current_cpu_id;
  int valid_percent;
  bit req_taken, cpu_taken;

  // outstanding and results
  typedef struct {
    fdb_req_t req;
    int       id;
    longint   accepted;
  } open_req_t;

  typedef struct {
    fdb_cpu_req_t req;
    int           id;
    longint       accepted;
  } open_cpu_t;

  open_req_t open_reqs[$];
  open_cpu_t open_cpus[$];
  fdb_rsp_t rsp_log[int];
  fdb_cpu_rsp_t cpu_log[int];
  longint purge_at[$];
  counts_t last_counts;

  // counts
  int full_expected, full_possible, full_seen;
  int aged_out, age_bits_clear;
  int race_order[2];
  longint pass_begin, pass_min = 1_000_000, pass_max = 0;
  int responses, hits, cpu_done_count, flush_count, stale_learns, stall_cycles, resets;
  int cpu_results[3];
  longint reset_release, clear_cycles;
  longint latency_min = 1000, latency_max = 0;
  bit clear_measured;
  bit generating;

  // address pool
  // Directed steps own a few sets. The random pool keeps out of them, so a directed step
  // always starts from a set that only it has used.
  int hot_sets[4];
  mac_t pool[$];
  int directed_sets[$] = '{
      1,
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      10,
      11,
      12,
      77,
      100,
      101,
      102,
      200,
      201,
      202,
      203,
      204,
      205,
      300,
      400,
      401,
      402,
      403,
      404,
      405,
      440,
      445,
      451,
      20,
      21,
      22,
      23,
      24,
      25,
      26,
      27
  };

  function automatic bit directed_set(int set);
    foreach (directed_sets[i]) if (directed_sets[i] == set) return 1;
    return 0;
  endfunction

  function automatic mac_t random_mac(bit group);
    mac_t mac;
    mac = 48'({$urandom, $urandom});
    mac[GroupBit] = group;
    return mac;
  endfunction

  function automatic mac_t pool_mac();
    mac_t mac;
    do mac = random_mac(0); while (directed_set(set_of(mac)));
    return mac;
  endfunction

  function void fail(string text);
    errors++;
    $error("tb_fdb: %s", text);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------------------

  initial begin
    req_valid = 1'b0;
    req = '0;
    cpu_valid = 1'b0;
    cpu_req = '0;
    flush_valid = 1'b0;
    flush_mask = '0;
    tick_us = 1'b0;
    age_period = '0;
  end

  // microsecond tick
  int tick_count = 0;
  always @(negedge clk) begin
    tick_us = (tick_count == TickCycles - 1);
    tick_count = (tick_count == TickCycles - 1) ? 0 : tick_count + 1;
  end

  always @(negedge clk) begin
    if (req_valid && req_taken) req_valid = 1'b0;
    req_taken = 1'b0;
    if (!req_valid && req_pending.size() > 0 && $urandom_range(99) < valid_percent) begin
      req_item_t item;
      item = req_pending.pop_front();
      req = item.req;
      current_req_id = item.id;
      req_valid = 1'b1;
    end

    if (cpu_valid && cpu_taken) cpu_valid = 1'b0;
    cpu_taken = 1'b0;
    if (!cpu_valid && cpu_pending.size() > 0 && $urandom_range(99) < valid_percent) begin
      cpu_item_t item;
      item = cpu_pending.pop_front();
      cpu_req = item.req;
      current_cpu_id = item.id;
      cpu_valid = 1'b1;
    end

    flush_valid = 1'b0;
    flush_mask  = '0;
    if (flush_pending.size() > 0) begin
      flush_mask  = flush_pending.pop_front();
      flush_valid = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Monitor and checks
  // ---------------------------------------------------------------------------------------

  task automatic check_response();
    open_req_t open;
    counts_t at;
    req_result_t expected;
    int full_before;
    longint first;

    if (open_reqs.size() == 0) begin
      fail("response without a request");
      return;
    end
    open = open_reqs.pop_front();
    responses++;
    if (cycle - open.accepted < latency_min) latency_min = cycle - open.accepted;
    if (cycle - open.accepted > latency_max) latency_max = cycle - open.accepted;
    rsp_log[open.id] = rsp;

    first = open.accepted - 1;
    if (first < cycle - FlushBound - 1) first = cycle - FlushBound - 1;
    if (!model.match_epochs(first, cycle, rsp.epochs, at)) begin
      fail($sformatf(
           "response %0d epochs %h match no flush state from cycle %0d to %0d",
           open.id,
           rsp.epochs,
           first,
           cycle
           ));
      return;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (at[p] < last_counts[p]) fail($sformatf("response %0d epochs go backwards", open.id));
    end
    last_counts = at;

    if (open.req.learn && at[open.req.src] != model.counts[open.req.src]) stale_learns++;

    expected = model.request(open.req.da, open.req.sa, int'(open.req.src), open.req.lookup,
                             open.req.learn, at, cycle, rsp.hit);
    if (expected.hit_maybe && !rsp.hit) aged_out++;
    if ((!expected.hit_maybe && rsp.hit !== expected.hit) || $isunknown(rsp.hit) ||
        (rsp.hit && int'(rsp.port) != expected.port)) begin
      fail($sformatf(
           "response %0d for %h: hit %0b port %0d, expected hit %0b port %0d",
           open.id,
           open.req.da,
           rsp.hit,
           rsp.port,
           expected.hit,
           expected.port
           ));
    end
    if (rsp.hit) hits++;

    full_before = full_expected;
    if (expected.full) full_expected++;
    if (expected.full || expected.full_maybe) full_possible++;
    if (full_seen < full_before || full_seen > full_possible) begin
      fail($sformatf(
           "learn_full pulses %0d, expected %0d to %0d at response %0d",
           full_seen,
           full_before,
           full_possible,
           open.id
           ));
    end
  endtask

  function automatic bit cpu_matches(cpu_result_t expected, fdb_cpu_rsp_t seen);
    if (int'(seen.res) != expected.res) return 0;
    if (expected.res != 0) return seen.entry == '0;
    if (expected.age != 2 && 32'(seen.entry.age) != expected.age) return 0;
    return seen.entry.valid && seen.entry.is_static == expected.is_static &&
        int'(seen.entry.port) == expected.port &&
        32'(seen.entry.epoch) == 32'(expected.count % EpochValues) && seen.entry.mac == expected.mac;
  endfunction

  task automatic check_cpu();
    open_cpu_t open;
    bit matched;
    counts_t tried[$];

    if (open_cpus.size() == 0) begin
      fail("command completion without a command");
      return;
    end
    open = open_cpus.pop_front();
    cpu_done_count++;
    cpu_log[open.id] = cpu_rsp;
    if (int'(cpu_rsp.res) < 3) cpu_results[int'(cpu_rsp.res)]++;

    if (cpu_rsp.res == FDB_RES_OK && !cpu_rsp.entry.age) age_bits_clear++;

    // A command that met a flush in flight may have seen either side of it, and one that
    // met an aging visit either side of that.
    matched = 0;
    for (longint k = open.accepted - 1; k <= cycle && !matched; k++) begin
      counts_t at;
      bit seen_before;
      at = model.counts_at(k);
      seen_before = 0;
      foreach (tried[i]) if (tried[i] == at) seen_before = 1;
      if (!seen_before) begin
        int views;
        tried.push_back(at);
        views = model.command_unsure(open.req.mac, at, cycle) ? 2 : 1;
        for (int view = 0; view < views && !matched; view++) begin
          cpu_result_t expected;
          expected = model.command(int'(open.req.cmd), open.req.mac, int'(open.req.port),
                                   open.req.is_static, at, cycle, 0, view);
          if (cpu_matches(expected, cpu_rsp)) begin
            matched = 1;
            expected = model.command(int'(open.req.cmd), open.req.mac, int'(open.req.port),
                                     open.req.is_static, at, cycle, 1, view);
          end
        end
      end
    end
    if (!matched) begin
      cpu_result_t expected;
      expected = model.command(
          int'(open.req.cmd),
          open.req.mac,
          int'(open.req.port),
          open.req.is_static,
          model.counts_at(
              cycle
          ),
          cycle,
          0
      );
      fail($sformatf(
           "command %0d (%s %h port %0d static %0b): res %0d entry %h, expected res %0d",
           open.id,
           open.req.cmd.name(),
           open.req.mac,
           open.req.port,
           open.req.is_static,
           cpu_rsp.res,
           cpu_rsp.entry,
           expected.res
           ));
      void'(model.command(
          int'(open.req.cmd),
          open.req.mac,
          int'(open.req.port),
          open.req.is_static,
          model.counts_at(
              cycle
          ),
          cycle,
          1
      ));
    end
  endtask

  task automatic check_epochs_output();
    counts_t window[$];
    window.push_back(model.counts_at(cycle - FlushBound - 1));
    for (int i = model.change_cycle.size() - 1; i > 0; i--) begin
      if (model.change_cycle[i] <= cycle - FlushBound - 1) break;
      window.push_back(model.change_counts[i]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      bit ok;
      ok = 0;
      foreach (window[i]) begin
        if (32'(epochs[p]) == window[i][p] % EpochValues) ok = 1;
      end
      if (!ok)
        fail($sformatf("epochs_o port %0d is %0d, model count %0d", p, epochs[p], model.counts[p]));
    end
  endtask

  // Aging pass lengths, for the log only
  always @(posedge clk) begin
    if (rst_n && dut.u_walker.pass_start_o && dut.u_walker.aging_o) pass_begin = cycle;
    if (rst_n && dut.pass_end && dut.u_walker.aging_q && pass_begin != 0) begin
      if (cycle - pass_begin < pass_min) pass_min = cycle - pass_begin;
      if (cycle - pass_begin > pass_max) pass_max = cycle - pass_begin;
      pass_begin = 0;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_fdb: watchdog at cycle %0d", cycle);
    end

    if (rst_n) begin
      if (!clear_measured && req_ready) begin
        clear_cycles   = cycle - reset_release;
        clear_measured = 1;
      end

      if (learn_full) full_seen++;
      if (rsp_valid) check_response();
      if (cpu_done) check_cpu();

      if (req_valid && req_ready) begin
        open_reqs.push_back('{req: req, id: current_req_id, accepted: cycle});
        req_taken = 1'b1;
      end
      if (req_valid && !req_ready && clear_measured) stall_cycles++;
      if (cpu_valid && cpu_ready) begin
        open_cpus.push_back('{req: cpu_req, id: current_cpu_id, accepted: cycle});
        cpu_taken = 1'b1;
      end

      if (flush_valid) begin
        model.flush(cycle, flush_mask);
        flush_count++;
        purge_at.push_back(cycle + FlushBound + 2);
      end
      if (purge_at.size() > 0 && purge_at[0] <= cycle) begin
        void'(purge_at.pop_front());
        model.purge(cycle);
      end

      check_epochs_output();

      if (open_reqs.size() > 0 && cycle - open_reqs[0].accepted > ResponseLimit) begin
        fail($sformatf(
             "request %0d has no response after %0d cycles", open_reqs[0].id, ResponseLimit));
        void'(open_reqs.pop_front());
      end
      if (open_cpus.size() > 0 && cycle - open_cpus[0].accepted > ResponseLimit) begin
        fail($sformatf(
             "command %0d has no completion after %0d cycles", open_cpus[0].id, ResponseLimit));
        void'(open_cpus.pop_front());
      end
    end else begin
      if (req_ready || cpu_ready) fail("ready asserted in reset");
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------------------

  function automatic int send(mac_t da, mac_t sa, int src, bit lookup, bit learn);
    req_item_t item;
    item.req.da = da;
    item.req.sa = sa;
    item.req.src = port_id_t'(src);
    item.req.lookup = lookup;
    item.req.learn = learn;
    item.id = req_id++;
    req_pending.push_back(item);
    return item.id;
  endfunction

  function automatic int command(fdb_cmd_e cmd, mac_t mac, int port, bit is_static);
    cpu_item_t item;
    item.req.cmd = cmd;
    item.req.mac = mac;
    item.req.port = port_id_t'(port);
    item.req.is_static = is_static;
    item.id = cpu_id++;
    cpu_pending.push_back(item);
    return item.id;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    while (req_pending.size() > 0 || cpu_pending.size() > 0 || flush_pending.size() > 0 ||
           req_valid || cpu_valid || open_reqs.size() > 0 || open_cpus.size() > 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic wait_response(int id);
    while (!rsp_log.exists(id)) @(posedge clk);
  endtask

  task automatic wait_command(int id);
    while (!cpu_log.exists(id)) @(posedge clk);
  endtask

  task automatic learn(mac_t mac, int port);
    void'(send(random_mac(1), mac, port, 0, 1));
  endtask

  // Independent of the model, the directed steps state what the specification promises.
  task automatic expect_lookup(mac_t mac, bit hit, int port, string step);
    int id;
    id = send(mac, random_mac(1), 0, 1, 0);
    wait_response(id);
    if (rsp_log[id].hit !== hit || (hit && int'(rsp_log[id].port) != port)) begin
      fail($sformatf(
           "%s: lookup %h hit %0b port %0d, expected hit %0b port %0d",
           step,
           mac,
           rsp_log[id].hit,
           rsp_log[id].port,
           hit,
           port
           ));
    end
  endtask

  task automatic expect_command(fdb_cmd_e cmd, mac_t mac, int port, bit is_static, fdb_res_e res,
                                string step);
    int id;
    id = command(cmd, mac, port, is_static);
    wait_command(id);
    if (cpu_log[id].res != res) begin
      fail($sformatf(
           "%s: %s %h gave %s, expected %s",
           step,
           cmd.name(),
           mac,
           cpu_log[id].res.name(),
           res.name()
           ));
    end
  endtask

  task automatic flush_now(port_mask_t mask);
    push_flush(mask);
    while (flush_pending.size() > 0) @(posedge clk);
  endtask

  // While learn_half is 0 or 1, sources come from that half of the pool only, so the other
  // half can age out under traffic.
  int learn_half = -1;

  function automatic mac_t pick_source();
    int half;
    if (learn_half < 0 || $urandom_range(19) == 0) return pick(1);
    half = pool.size() / 2;
    return pool[learn_half*half+$urandom_range(half-1)];
  endfunction

  function automatic mac_t pick(bit allow_group);
    if (allow_group && $urandom_range(19) == 0) return random_mac(1);
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // The limit counts flushes from the moment they are queued, over a slightly longer window,
  // because the model only hears of a flush once the DUT has sampled it.
  function automatic bit flush_allowed(int port);
    int recent;
    recent = 0;
    foreach (flush_pushed[port][i]) begin
      if (flush_pushed[port][i] >= cycle - QuietWindow - 64) recent++;
    end
    return recent < QuietFlushes && model.flush_is_quiet(port, cycle);
  endfunction

  function automatic void push_flush(port_mask_t mask);
    for (int p = 0; p < NumPorts; p++) begin
      if (mask[p]) flush_pushed[p].push_back(cycle);
    end
    flush_pending.push_back(mask);
  endfunction

  function automatic port_mask_t quiet_mask(port_mask_t mask);
    for (int p = 0; p < NumPorts; p++) begin
      if (mask[p] && !flush_allowed(p)) mask[p] = 1'b0;
    end
    return mask;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------------------

  task automatic random_requests(int count);
    for (int i = 0; i < count; i++) begin
      while (req_pending.size() >= 4) @(posedge clk);
      void'(send(
          pick(
              1
          ),
          pick_source(),
          $urandom_range(
              NumPorts - 1
          ),
          $urandom_range(
              9
          ) != 0,
          $urandom_range(
              9) != 0
      ));
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(1, 6));
    end
  endtask

  task automatic random_commands();
    while (generating) begin
      fdb_cmd_e cmd;
      wait_cycles($urandom_range(10, 60));
      case ($urandom_range(
          2
      ))
        0: cmd = FDB_CMD_READ;
        1: cmd = FDB_CMD_ADD;
        default: cmd = FDB_CMD_DELETE;
      endcase
      if (cpu_pending.size() < 2) begin
        void'(command(cmd, pick(0), $urandom_range(NumPorts - 1), $urandom_range(4) == 0));
      end
    end
  endtask

  task automatic random_flushes(int per_thousand);
    while (generating) begin
      @(posedge clk);
      if ($urandom_range(999) < per_thousand) begin
        port_mask_t mask;
        mask = quiet_mask(port_mask_t'($urandom_range(1, (1 << NumPorts) - 1)));
        if (mask != '0) push_flush(mask);
      end
    end
  endtask

  task automatic random_phase(int count, int flushes_per_thousand);
    generating = 1;
    fork
      random_commands();
      random_flushes(flushes_per_thousand);
    join_none
    random_requests(count);
    generating = 0;
    wait_idle();
    wait_cycles(80);
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------------------

  // The table is cleared and the model forgets everything. A lookup and a command are
  // already waiting when reset ends, so the first cycle after it is tried.
  task automatic apply_reset(string why);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    req_pending.delete();
    cpu_pending.delete();
    flush_pending.delete();
    foreach (flush_pushed[p]) flush_pushed[p].delete();
    open_reqs.delete();
    open_cpus.delete();
    purge_at.delete();
    full_expected = 0;
    full_possible = 0;
    full_seen = 0;
    last_counts = '0;
    model.clear();
    wait_cycles($urandom_range(2, 6));
    void'(send(pool[0], random_mac(1), 1, 1, 0));
    void'(command(FDB_CMD_READ, pool[1], 0, 0));
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle;
    model.set_period(cycle, int'(age_period), CyclesPerMs, TickJitter);
    clear_measured = 0;
    while (!clear_measured) @(posedge clk);
    if (clear_cycles > ClearLimit) begin
      fail($sformatf("%s: ready came %0d cycles after reset", why, clear_cycles));
    end
    $display("tb_fdb: %s: ready %0d cycles after reset", why, clear_cycles);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed steps
  // ---------------------------------------------------------------------------------------

  task automatic step_basic();
    mac_t a, g;
    a = mac_in_set(77, random_mac(0), 0);
    g = random_mac(1);
    learn(a, 2);
    expect_lookup(a, 1, 2, "learn");
    learn(a, 3);
    expect_lookup(a, 1, 3, "move");
    learn(g, 1);
    expect_lookup(g, 0, 0, "group source");
    wait_idle();
  endtask

  task automatic step_full_set();
    mac_t macs[5];
    int earlier;
    for (int i = 0; i < 5; i++) macs[i] = mac_in_set(100, random_mac(0), 0);
    earlier = full_seen;
    for (int i = 0; i < 5; i++) learn(macs[i], 2);
    for (int i = 0; i < 4; i++) expect_lookup(macs[i], 1, 2, "full set");
    expect_lookup(macs[4], 0, 0, "full set, fifth");
    wait_idle();
    if (full_seen != earlier + 1) fail($sformatf("full set: %0d refusals", full_seen - earlier));
    flush_now(5'b00100);
    wait_cycles(20);
    learn(macs[4], 2);
    expect_lookup(macs[4], 1, 2, "full set after flush");
    expect_lookup(macs[0], 0, 0, "full set after flush");
    wait_idle();
  endtask

  task automatic step_static();
    mac_t m;
    m = mac_in_set(101, random_mac(0), 0);
    expect_command(FDB_CMD_ADD, m, 3, 1, FDB_RES_OK, "static add");
    learn(m, 1);
    expect_lookup(m, 1, 3, "static after learn");
    flush_now(5'b01000);
    wait_cycles(20);
    expect_lookup(m, 1, 3, "static after flush");
    expect_command(FDB_CMD_READ, m, 0, 0, FDB_RES_OK, "static read");
    expect_command(FDB_CMD_DELETE, m, 0, 0, FDB_RES_OK, "static delete");
    expect_lookup(m, 0, 0, "static deleted");
    expect_command(FDB_CMD_READ, m, 0, 0, FDB_RES_NOT_FOUND, "read deleted");
    expect_command(FDB_CMD_DELETE, m, 0, 0, FDB_RES_NOT_FOUND, "delete absent");
    wait_idle();
  endtask

  task automatic step_commands();
    mac_t m, s[4];
    int set;
    set = 102;
    m   = mac_in_set(set, random_mac(0), 0);
    expect_command(FDB_CMD_ADD, m, 1, 0, FDB_RES_OK, "dynamic add");
    expect_lookup(m, 1, 1, "dynamic add");
    flush_now(5'b00010);
    wait_cycles(20);
    expect_command(FDB_CMD_READ, m, 0, 0, FDB_RES_NOT_FOUND, "read flushed");
    for (int i = 0; i < 4; i++) begin
      s[i] = mac_in_set(set, random_mac(0), 0);
      expect_command(FDB_CMD_ADD, s[i], 4, i == 0, FDB_RES_OK, "fill");
    end
    expect_command(FDB_CMD_ADD, m, 4, 0, FDB_RES_FULL, "add to full set");
    expect_command(FDB_CMD_ADD, s[2], 0, 1, FDB_RES_OK, "add over existing");
    expect_lookup(s[2], 1, 0, "add over existing");
    for (int i = 0; i < 4; i++) expect_command(FDB_CMD_DELETE, s[i], 0, 0, FDB_RES_OK, "empty");

    // read and delete by address, any port field
    expect_command(FDB_CMD_ADD, m, 2, 1, FDB_RES_OK, "add for reads");
    for (int port = NumPorts; port < (1 << PortIdW); port++) begin
      expect_command(FDB_CMD_READ, m, port, 0, FDB_RES_OK, "read, port field outside the switch");
      expect_command(FDB_CMD_DELETE, s[0], port, 0, FDB_RES_NOT_FOUND,
                     "delete of an absent address, port field outside the switch");
    end
    expect_command(FDB_CMD_DELETE, m, 7, 0, FDB_RES_OK, "delete, port field 7");
    expect_command(FDB_CMD_READ, m, 6, 0, FDB_RES_NOT_FOUND, "read after delete, port field 6");
    wait_idle();
  endtask

  task automatic step_flush_bound();
    mac_t b;
    b = mac_in_set(300, random_mac(0), 0);
    learn(b, 4);
    expect_lookup(b, 1, 4, "before flush");
    wait_idle();
    fork
      flush_now(5'b10000);
      begin
        wait_cycles(int'(FlushBound));
        void'(send(b, random_mac(1), 0, 1, 0));
      end
    join
    wait_idle();
    expect_lookup(b, 0, 0, "after flush");
  endtask

  // Learns still in the pipeline when a flush comes must leave entries that are dead.
  task automatic step_learn_across_flush();
    int earlier;
    earlier = stale_learns;
    valid_percent = 100;
    for (int offset = 0; offset < 8; offset++) begin
      mac_t macs[6];
      while (!flush_allowed(0)) wait_cycles(100);
      for (int i = 0; i < 6; i++) begin
        macs[i] = mac_in_set(400 + i, random_mac(0), 0);
        void'(send(mac_in_set(200 + i, random_mac(0), 0), macs[i], 0, 1, 1));
      end
      fork
        begin
          wait_cycles(offset);
          push_flush(5'b00001);
        end
      join_none
      wait_idle();
      wait_cycles(20);
      for (int i = 0; i < 6; i++) void'(send(macs[i], random_mac(1), 1, 1, 0));
      wait_idle();
    end
    if (stale_learns == earlier) fail("no learn crossed a flush");
  endtask

  task automatic step_same_set();
    int earlier;
    earlier = stall_cycles;
    valid_percent = 100;
    for (int i = 0; i < 40; i++) begin
      mac_t da, sa;
      da = mac_in_set(hot_sets[3], random_mac(0), 0);
      sa = pool[18+(i%6)];
      void'(send(($urandom_range(1) != 0) ? sa : da, sa, i % NumPorts, 1, 1));
      if (i % 5 == 0) void'(command(FDB_CMD_READ, sa, 0, 0));
      if (i % 7 == 0) void'(command(FDB_CMD_ADD, pool[18+((i+1)%6)], 2, 0));
    end
    wait_idle();
    if (stall_cycles == earlier) fail("same set: no request was held back");
  endtask

  // Four dead entries in one set must all be gone by the time the epoch comes round again.
  task automatic step_scrub_spaced();
    mac_t macs[4];
    int   set;
    set = 451;
    for (int i = 0; i < 4; i++) begin
      macs[i] = mac_in_set(set, random_mac(0), 0);
      learn(macs[i], 1);
    end
    for (int i = 0; i < 4; i++) expect_lookup(macs[i], 1, 1, "scrub fill");
    for (int n = 0; n < EpochValues; n++) begin
      while (!flush_allowed(1)) wait_cycles(100);
      flush_now(5'b00010);
      wait_cycles(1500);
      for (int i = 0; i < 4; i++) expect_lookup(macs[i], 0, 0, $sformatf("scrub, flush %0d", n));
    end
    wait_idle();
  endtask

  // One pass must clear all four dead ways of a set. Right after that pass, fifteen more
  // flushes bring the epoch round again without the all-dead state, so any way left behind
  // would come back.
  task automatic step_scrub_one_pass();
    mac_t macs[4];
    for (int i = 0; i < 4; i++) begin
      macs[i] = mac_in_set(440, random_mac(0), 0);
      learn(macs[i], 2);
    end
    for (int i = 0; i < 4; i++) expect_lookup(macs[i], 1, 2, "one pass, fill");
    while (!flush_allowed(2)) wait_cycles(100);
    flush_now(5'b00100);
    wait_cycles(4);
    while (dut.u_walker.active_q) @(posedge clk);
    for (int i = 0; i < EpochValues - 1; i++) push_flush(5'b00100);
    wait_idle();
    wait_cycles(int'(FlushBound) + 2);
    for (int n = 0; n < 4; n++) begin
      for (int i = 0; i < 4; i++) expect_lookup(macs[i], 0, 0, "one pass, epoch round");
      wait_cycles(20);
    end
    wait_idle();
  endtask

  // A flush that lands after the pass in progress has gone by an entry is carried to the
  // next pass. Fifteen flushes early in that pass must then put the port in the all-dead
  // state, because the entry is still there.
  task automatic step_wrap_carry();
    mac_t entry;
    entry = mac_in_set(445, random_mac(0), 0);
    learn(entry, 1);
    expect_lookup(entry, 1, 1, "carry, fill");
    while (!flush_allowed(1) || !flush_allowed(4)) wait_cycles(100);
    while (dut.u_walker.active_q) @(posedge clk);
    flush_now(5'b10000);
    while (!(dut.u_walker.active_q && dut.u_walker.set_q > 460)) @(posedge clk);
    flush_now(5'b00010);
    while (dut.u_walker.active_q) @(posedge clk);
    while (!dut.u_walker.active_q) @(posedge clk);
    for (int i = 0; i < EpochValues - 1; i++) push_flush(5'b00010);
    wait_idle();
    wait_cycles(int'(FlushBound) + 2);
    if (dut.u_walker.set_q > 400) fail("carry: the next pass reached the entry too soon");
    for (int n = 0; n < 4; n++) begin
      expect_lookup(entry, 0, 0, "carry, epoch round");
      wait_cycles(20);
    end
    wait_idle();
  endtask

  task automatic wait_ports_alive();
    for (int p = 0; p < NumPorts; p++) begin
      while (model.status(p, cycle) != ALIVE) wait_cycles(100);
    end
  endtask

  // A port is flushed past its epoch range while the scrub pass in progress has already
  // gone by the set of an entry. The entry's epoch comes round again, and only a pass that
  // starts after the last flush may end the all-dead state.
  task automatic step_wrap();
    mac_t x, z, w;
    mac_t refused  [$];
    int   seen_set;
    x = mac_in_set(10, random_mac(0), 0);
    z = mac_in_set(11, random_mac(0), 0);
    w = mac_in_set(12, random_mac(0), 0);

    while (!flush_allowed(0)) wait_cycles(100);
    flush_now(5'b00001);
    while (!(dut.u_walker.active_q && dut.u_walker.set_q > 20)) @(posedge clk);
    learn(x, 0);
    expect_lookup(x, 1, 0, "wrap, earlier");
    while (dut.u_walker.active_q && dut.u_walker.set_q < 300) @(posedge clk);
    seen_set = int'(dut.u_walker.set_q);
    if (!dut.u_walker.active_q || seen_set < 11) fail("wrap: pass no longer past the entry");
    for (int i = 0; i < BurstFlushes; i++) push_flush(5'b00001);
    wait_idle();
    wait_cycles(int'(FlushBound) + 2);
    $display("tb_fdb: wrap burst with the scrub pass at set %0d, epoch %0d", seen_set, epochs[0]);

    // Learns all through the window where the state must hold, into sets the last pass
    // may already have passed, must leave nothing behind.
    learn(z, 0);
    void'(command(FDB_CMD_ADD, w, 0, 0));
    for (int i = 0; i < 100; i++) begin
      expect_lookup(x, 0, 0, "wrap, stale entry");
      if (model.status(0, cycle + 20) == DEAD) begin
        refused.push_back(mac_in_set(1 + (i % 8), random_mac(0), 0));
        learn(refused[$], 0);
      end
      wait_cycles(40);
    end
    expect_lookup(z, 0, 0, "wrap, learn refused");
    expect_lookup(w, 0, 0, "wrap, add refused");

    while (model.status(0, cycle) != ALIVE) wait_cycles(100);
    learn(w, 0);
    expect_lookup(w, 1, 0, "wrap, after");
    expect_lookup(x, 0, 0, "wrap, after");
    expect_lookup(z, 0, 0, "wrap, after");
    foreach (refused[i]) expect_lookup(refused[i], 0, 0, "wrap, refused learn");
    if (refused.size() < 8)
      fail($sformatf("wrap: only %0d learns in the all-dead window", refused.size()));
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------------------
  // Aging
  // ---------------------------------------------------------------------------------------

  task automatic set_age_period(int ms);
    @(negedge clk);
    age_period = 20'(ms);
    model.set_period(cycle, ms, CyclesPerMs, TickJitter);
  endtask

  task automatic wait_until(longint at);
    while (cycle < at) @(posedge clk);
  endtask

  // Response cycle of a learn, when its age bit is set
  task automatic learn_now(mac_t mac, int port, output longint at);
    int id;
    id = send(random_mac(1), mac, port, 0, 1);
    wait_response(id);
    at = cycle;
  endtask

  // Wait until an aging pass is about to read a set.
  task automatic wait_walker_at(int set, int ahead);
    int target;
    target = set - ahead;
    while (!(dut.u_walker.active_q && dut.u_walker.aging_q && int'(dut.u_walker.set_q) == target))
      @(posedge clk);
  endtask

  // An idle entry stays for at least one period less the pass time and is gone within two
  // periods and the pass time. A refreshed, a static and an added entry are checked beside it.
  task automatic step_age_idle();
    mac_t idle, busy, fixed, added;
    longint learned, refreshed, keep_until, gone_after;
    longint period;
    period = 3 * CyclesPerMs;
    model.visit_span = QuietVisitSpan;
    idle  = mac_in_set(20, random_mac(0), 0);
    busy  = mac_in_set(20, random_mac(0), 0);
    fixed = mac_in_set(21, random_mac(0), 0);
    added = mac_in_set(21, random_mac(0), 0);
    set_age_period(3);
    expect_command(FDB_CMD_ADD, fixed, 2, 1, FDB_RES_OK, "age, static add");
    expect_command(FDB_CMD_ADD, added, 2, 0, FDB_RES_OK, "age, dynamic add");
    learn_now(busy, 3, refreshed);
    learn_now(idle, 3, learned);
    keep_until = learned + period - QuietVisitSpan - RefreshSlack - 16;
    gone_after = learned + 2 * period + QuietVisitSpan + RefreshSlack + 16;
    while (cycle < gone_after) begin
      if (cycle - refreshed > period / 2) learn_now(busy, 3, refreshed);
      expect_lookup(busy, 1, 3, "age, refreshed entry");
      expect_lookup(fixed, 1, 2, "age, static entry");
      if (cycle < keep_until) expect_lookup(idle, 1, 3, "age, idle entry too early");
      else void'(send(idle, random_mac(1), 0, 1, 0));
      wait_cycles(500);
    end
    expect_lookup(idle, 0, 0, "age, idle entry after two periods");
    expect_lookup(added, 0, 0, "age, added entry after two periods");
    expect_lookup(fixed, 1, 2, "age, static entry after two periods");
    expect_command(FDB_CMD_READ, fixed, 0, 0, FDB_RES_OK, "age, static read");
    if (!cpu_log[cpu_id-1].entry.age) fail("age, static entry lost its age bit");
    expect_command(FDB_CMD_READ, busy, 0, 0, FDB_RES_OK, "age, refreshed read");
    wait_idle();
  endtask

  // Period 0 stops aging. Turning it on again, and changing it, take effect within one
  // new period.
  task automatic step_age_off_and_change();
    mac_t kept, later, quick;
    longint start, learned;
    model.visit_span = QuietVisitSpan;
    kept  = mac_in_set(22, random_mac(0), 0);
    later = mac_in_set(23, random_mac(0), 0);
    quick = mac_in_set(23, random_mac(0), 0);

    set_age_period(2);
    learn_now(kept, 1, learned);
    set_age_period(0);
    wait_cycles(int'(QuietVisitSpan));
    start = cycle;
    while (cycle < start + 5 * 2 * CyclesPerMs) begin
      expect_lookup(kept, 1, 1, "age off");
      wait_cycles(2000);
    end

    // on again
    set_age_period(2);
    start = cycle;
    wait_until(start + 2 * 2 * CyclesPerMs + QuietVisitSpan + 2 * TickJitter + 32);
    expect_lookup(kept, 0, 0, "age on again");

    // from a long period to a short one
    set_age_period(40);
    learn_now(later, 1, learned);
    wait_cycles(2 * CyclesPerMs);
    expect_lookup(later, 1, 1, "age, long period");
    set_age_period(1);
    start = cycle;
    wait_until(start + 2 * CyclesPerMs + QuietVisitSpan + 2 * TickJitter + 32);
    expect_lookup(later, 0, 0, "age, shortened period");

    // and back to a long one
    learn_now(quick, 1, learned);
    set_age_period(40);
    start = cycle;
    wait_cycles(6 * CyclesPerMs);
    expect_lookup(quick, 1, 1, "age, lengthened period");
    wait_idle();
  endtask

  // A learn, an add, a delete and a read of one set arrive as an aging pass reaches it, at
  // offsets on either side of the walker's read. Each entry has already had its age bit
  // cleared, so the visit removes whatever the requests have not refreshed first.
  task automatic step_age_race();
    model.visit_span = QuietVisitSpan;
    set_age_period(2);
    for (int offset = -2; offset <= 3; offset++) begin
      mac_t learned, added, deleted, read;
      int set;
      longint at;
      set = 24 + (offset + 2) % 4;
      learned = mac_in_set(set, random_mac(0), 0);
      added   = mac_in_set(set, random_mac(0), 0);
      deleted = mac_in_set(set, random_mac(0), 0);
      read    = mac_in_set(set, random_mac(0), 0);
      learn_now(learned, 2, at);
      learn_now(added, 2, at);
      learn_now(deleted, 2, at);
      learn_now(read, 2, at);
      wait_idle();

      // one visit clears the age bits
      wait_walker_at(set, 0);
      while (dut.u_walker.active_q) @(posedge clk);
      expect_command(FDB_CMD_READ, read, 0, 0, FDB_RES_OK, "race, age bit cleared");
      if (cpu_log[cpu_id-1].entry.age) fail("race: age bit still set after a visit");

      // the next visit meets the requests
      wait_walker_at(set, offset);
      @(negedge clk);
      void'(send(random_mac(1), learned, 4, 0, 1));
      void'(command(FDB_CMD_ADD, added, 4, 0));
      void'(command(FDB_CMD_DELETE, deleted, 0, 0));
      void'(command(FDB_CMD_READ, read, 0, 0));
      wait_idle();
      expect_lookup(learned, 1, 4, $sformatf("race, learn at offset %0d", offset));
      expect_lookup(added, 1, 4, $sformatf("race, add at offset %0d", offset));
      expect_lookup(deleted, 0, 0, $sformatf("race, delete at offset %0d", offset));
      void'(send(read, random_mac(1), 0, 1, 0));

      // A learn that went first had its age bit cleared by the visit, and one that went
      // after it wrote a new entry with the bit set.
      expect_command(FDB_CMD_READ, learned, 0, 0, FDB_RES_OK, "race, learned entry");
      race_order[cpu_log[cpu_id-1].entry.age]++;
      wait_idle();
    end
    $display("tb_fdb: race, %0d learns before the visit and %0d after", race_order[0],
             race_order[1]);
    if (race_order[0] == 0 || race_order[1] == 0) fail("race: the learn never fell on both sides");
    set_age_period(0);
    wait_cycles(int'(QuietVisitSpan));
  endtask

  // Random traffic with a short period. Sources come from one half of the pool, then the
  // other, so the first half ages out while lookups still ask for it.
  task automatic step_age_random();
    int earlier;
    earlier = aged_out;
    model.visit_span = LoadedVisitSpan;
    set_age_period(6);
    valid_percent = 80;
    learn_half = 0;
    random_phase(RandomRequests, 4);
    learn_half = 1;
    random_phase(RandomRequests * 2, 4);
    learn_half = -1;
    valid_percent = 100;
    set_age_period(0);
    wait_cycles(int'(LoadedVisitSpan));
    model.visit_span = QuietVisitSpan;
    $display("tb_fdb: random aging with %0d lookups that saw an entry aged out", aged_out - earlier);
  endtask

  // ---------------------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------------------

  initial begin
    model = new();
    valid_percent = 100;

    for (int h = 0; h < 4; h++) begin
      bit again;
      do begin
        hot_sets[h] = $urandom_range(460, FdbSets - 1);
        again = 0;
        for (int j = 0; j < h; j++) if (hot_sets[j] == hot_sets[h]) again = 1;
      end while (again);
      for (int i = 0; i < 6; i++) pool.push_back(mac_in_set(hot_sets[h], random_mac(0), 0));
    end
    for (int i = 0; i < 24; i++) pool.push_back(pool_mac());

    apply_reset("power-up");
    step_basic();
    step_full_set();
    step_static();
    step_commands();
    step_flush_bound();
    step_learn_across_flush();
    step_same_set();

    valid_percent = 70;
    random_phase(RandomRequests, 4);

    valid_percent = 100;
    fork
      random_phase(RandomRequests / 2, 4);
      begin
        wait_cycles($urandom_range(300, 900));
        apply_reset("reset in traffic");
      end
    join
    valid_percent = 80;
    random_phase(RandomRequests / 2, 4);

    valid_percent = 100;
    step_scrub_spaced();
    step_scrub_one_pass();
    step_wrap_carry();
    step_wrap();
    wait_ports_alive();
    random_phase(RandomRequests / 4, 2);

    step_age_idle();
    step_age_off_and_change();
    step_age_race();
    wait_ports_alive();
    step_age_random();

    wait_idle();
    if (full_seen < full_expected || full_seen > full_possible) begin
      fail($sformatf(
           "learn_full pulses %0d, expected %0d to %0d", full_seen, full_expected, full_possible));
    end
    if (model.errors != 0) errors += model.errors;

    $display("tb_fdb: %0d responses (%0d hits), %0d commands (ok %0d, not found %0d, full %0d)",
             responses, hits, cpu_done_count, cpu_results[0], cpu_results[1], cpu_results[2]);
    $display("tb_fdb: %0d flushes, %0d learns refused as full, %0d learns across a flush",
             flush_count, full_seen, stale_learns);
    $display("tb_fdb: %0d stall cycles, %0d resets, %0d cycles", stall_cycles, resets, cycle);
    $display("tb_fdb: %0d lookups missed an aged entry, %0d reads saw a clear age bit", aged_out,
             age_bits_clear);
    $display("tb_fdb: aging passes took %0d to %0d cycles", pass_min, pass_max);
    if (aged_out == 0 || age_bits_clear == 0) fail("aging was never seen in random traffic");
    $display("tb_fdb: %0d to %0d cycles from request to response", latency_min, latency_max);
    if (errors != 0) $fatal(1, "tb_fdb: FAILED with %0d errors", errors);
    $display("tb_fdb: PASSED");
    $finish;
  end

endmodule
