// Forwarding database tests at full size and under contention, included in tb_single

typedef lrs_model_pkg::model_entry_t fdb_ways_t[lrs_pkg::FdbWays];

// FDB read by software, without the entry write that fdb_command makes first
task automatic fdb_read_quick(mac_t mac, output logic [1:0] result, output logic [31:0] entry);
  logic [31:0] status;
  int polls = 0;
  apb.write_ok(RegFdbMacLo, mac[31:0]);
  apb.write_ok(RegFdbMacHi, {16'd0, mac[47:32]});
  apb.write_ok(RegFdbCmd, 32'(lrs_pkg::FDB_CMD_READ));
  do begin
    apb.read_ok(RegFdbCmd, status);
    polls++;
  end while (status[31] === 1'b1 && polls < 200);
  if (status[31] !== 1'b0) tb_error($sformatf("FDB read of %012h still busy", mac));
  result = status[1:0];
  apb.read_ok(RegFdbEntry, entry);
endtask

// Address of way w in set s for the capacity test, unicast and distinct for every pair
function automatic mac_t capacity_mac(int set, int way);
  return lrs_model_pkg::mac_in_set(lrs_pkg::fdb_set_t'(set), {7'h05, 8'h00, 8'(way), 16'(set)});
endfunction

// All 2,048 entries hold an address at once when every set gets four
task automatic test_fdb_capacity();
  mac_t home[4];
  mac_t extra;
  int wrong = 0;
  int flooded = 0;
  start_test(1_500_000);
  env.open_all();

  // Each port first teaches its home address with a broadcast. Every later frame of that port
  // goes to its own home address, so it is filtered and the egress side stays idle.
  for (int p = 0; p < 4; p++) begin
    home[p] = capacity_mac(0, p);
    void'(env.send(p, lrs_frame::build(BroadcastMac, home[p], 64)));
  end
  for (int s = 0; s < lrs_pkg::FdbSets; s++)
    for (int w = 0; w < lrs_pkg::FdbWays; w++) begin
      int port = (s + w) % 4;
      if (s == 0) continue;
      void'(env.send(port, lrs_frame::build(home[port], capacity_mac(s, w), 64)));
    end
  wait_quiet();
  if (model.live_entries() != lrs_pkg::FdbSets * lrs_pkg::FdbWays)
    tb_error($sformatf("model holds %0d entries, the test needs 2048", model.live_entries()));

  // every address reads back on its port
  for (int s = 0; s < lrs_pkg::FdbSets; s++)
    for (int w = 0; w < lrs_pkg::FdbWays; w++) begin
      mac_t mac = capacity_mac(s, w);
      lrs_model_pkg::model_entry_t expected;
      lrs_pkg::fdb_res_e expected_result = model.fdb_read(mac, expected);
      logic [1:0] result;
      logic [31:0] entry;
      fdb_read_quick(mac, result, entry);
      if (result !== expected_result || entry[9] !== 1'b1 || entry[3] !== 1'b0 ||
          entry[2:0] !== 3'(expected.port)) begin
        wrong++;
        if (wrong <= 10)
          tb_error($sformatf("FDB read %s (set %0d): result %0d entry 0x%03h, expected port %0d",
                             lrs_model_pkg::mac_str(mac), s, result, entry[9:0], expected.port));
      end
    end
  if (wrong > 0) tb_error($sformatf("%0d of 2048 addresses not resident", wrong));

  // unicast to a sample goes to the learned port alone
  for (int i = 0; i < 64; i++) begin
    int s = $urandom_range(lrs_pkg::FdbSets - 1);
    int w = $urandom_range(lrs_pkg::FdbWays - 1);
    int port = (s + w) % 4;
    int from = (port + 1 + i % 3) % 4;
    lrs_decision dec = env.send(from, lrs_frame::build(capacity_mac(s, w), home[from], 100));
    if (dec.mask != 5'(1 << port)) flooded++;
  end
  if (flooded > 0) tb_error($sformatf("model floods %0d sample frames", flooded));
  wait_quiet();

  // a fifth address in a full set is refused and counted
  extra = lrs_model_pkg::mac_in_set(9'd123, {7'h05, 8'h01, 24'h00_007B});
  void'(env.send(2, lrs_frame::build(home[2], extra, 64)));
  wait_quiet();
  if (model.learn_full != 1) tb_error($sformatf("model counts %0d refusals, the test needs one",
                                                model.learn_full));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, extra);
  for (int w = 0; w < lrs_pkg::FdbWays; w++) env.fdb_expect(lrs_pkg::FDB_CMD_READ, capacity_mac(123, w));
  void'(env.send(3, lrs_frame::build(extra, home[3], 80)));
  $display("fdb_capacity: 2048 entries read back, %0d wrong", wrong);
  end_test();
endtask

// model set contents, saved and restored around the two serial orders of a race
function automatic void save_set(lrs_pkg::fdb_set_t set, output fdb_ways_t ways);
  for (int w = 0; w < lrs_pkg::FdbWays; w++) ways[w] = model.fdb[set][w];
endfunction

function automatic void load_set(lrs_pkg::fdb_set_t set, fdb_ways_t ways);
  for (int w = 0; w < lrs_pkg::FdbWays; w++) model.fdb[set][w] = ways[w];
endfunction

// Result code and, for a read, the port, of a software command applied to the model
function automatic logic [4:0] model_command(lrs_pkg::fdb_cmd_e cmd, mac_t mac, int port);
  lrs_model_pkg::model_entry_t entry;
  lrs_pkg::fdb_res_e result;
  case (cmd)
    lrs_pkg::FDB_CMD_ADD: return {model.fdb_add(mac, port, 0), 3'd0};
    lrs_pkg::FDB_CMD_DELETE: return {model.fdb_delete(mac), 3'd0};
    default: begin
      result = model.fdb_read(mac, entry);
      return {result, (result == lrs_pkg::FDB_RES_OK) ? 3'(entry.port) : 3'd0};
    end
  endcase
endfunction

// What reads of two addresses show, as result and port of each
function automatic logic [9:0] model_view(mac_t first, mac_t second);
  lrs_model_pkg::model_entry_t entry;
  logic [9:0] view;
  view[9:8] = model.fdb_read(first, entry);
  view[7:5] = (view[9:8] == lrs_pkg::FDB_RES_OK) ? 3'(entry.port) : 3'd0;
  view[4:3] = model.fdb_read(second, entry);
  view[2:0] = (view[4:3] == lrs_pkg::FDB_RES_OK) ? 3'(entry.port) : 3'd0;
  return view;
endfunction

task automatic design_view(mac_t first, mac_t second, output logic [9:0] view);
  logic [1:0] result;
  logic [31:0] entry;
  fdb_read_quick(first, result, entry);
  view[9:5] = {result, (result == lrs_pkg::FDB_RES_OK) ? entry[2:0] : 3'd0};
  fdb_read_quick(second, result, entry);
  view[4:0] = {result, (result == lrs_pkg::FDB_RES_OK) ? entry[2:0] : 3'd0};
endtask

// A learn of racer from port 2 meets a software command on the same set. Kinds: 0 add of the
// same address, 1 delete of it, 2 add of rival into the last free way, 3 read of it. The design
// must end as one of the two serial orders, and the model takes that order.
task automatic fdb_race(int kind, int offset, mac_t racer, mac_t rival, ref int order_seen[4][2]);
  lrs_pkg::fdb_set_t set = lrs_pkg::fdb_hash(racer);
  lrs_pkg::fdb_cmd_e cmd;
  mac_t target = racer;
  int cmd_port = 0;
  fdb_ways_t start_ways, learn_first, command_first;
  longint unsigned full_before, full_learn_first, full_command_first;
  logic [4:0] answer_learn_first, answer_command_first, answer;
  logic [9:0] view_learn_first, view_command_first, view;
  logic [31:0] status, entry;
  lrs_frame frame;
  int polls = 0;

  case (kind)
    0: begin
      cmd = lrs_pkg::FDB_CMD_ADD;
      cmd_port = 3;
    end
    1: cmd = lrs_pkg::FDB_CMD_DELETE;
    2: begin
      cmd = lrs_pkg::FDB_CMD_ADD;
      target = rival;
      cmd_port = 3;
    end
    default: begin
      cmd = lrs_pkg::FDB_CMD_READ;
      env.fdb_expect(lrs_pkg::FDB_CMD_ADD, racer, 1, 0);
    end
  endcase

  // both serial orders on the model
  save_set(set, start_ways);
  full_before = model.learn_full;
  model.learn(racer, 2);
  answer_learn_first = model_command(cmd, target, cmd_port);
  save_set(set, learn_first);
  full_learn_first = model.learn_full;
  view_learn_first = model_view(racer, rival);
  load_set(set, start_ways);
  model.learn_full = full_before;
  answer_command_first = model_command(cmd, target, cmd_port);
  model.learn(racer, 2);
  save_set(set, command_first);
  full_command_first = model.learn_full;
  view_command_first = model_view(racer, rival);
  load_set(set, start_ways);
  model.learn_full = full_before;

  // The racing frame goes to station 2's own address, so it is filtered after its learn.
  apb.write_ok(RegFdbMacLo, target[31:0]);
  apb.write_ok(RegFdbMacHi, {16'd0, target[47:32]});
  apb.write_ok(RegFdbEntry, 32'(cmd_port));
  frame = lrs_frame::build(station_mac(2), racer, 64);
  void'(model.mac_receive(2, 64, 0, lrs_model_pkg::NoFault));
  station[2].send(frame);
  while (!phy[2].playing) @(posedge clk);
  while (phy[2].playing) @(posedge clk);
  wait_cycles(offset);
  apb.write_ok(RegFdbCmd, 32'(cmd));
  do begin
    apb.read_ok(RegFdbCmd, status);
    polls++;
  end while (status[31] === 1'b1 && polls < 200);
  if (status[31] !== 1'b0)
    tb_error($sformatf("FDB race kind %0d offset %0d: command still busy after %0d polls", kind,
                       offset, polls));
  apb.read_ok(RegFdbEntry, entry);
  answer = {status[1:0], (cmd == lrs_pkg::FDB_CMD_READ && status[1:0] == 2'd0) ? entry[2:0] : 3'd0};
  wait_cycles(100);
  design_view(racer, rival, view);

  if (answer == answer_learn_first && view == view_learn_first) begin
    load_set(set, learn_first);
    model.learn_full = full_learn_first;
    order_seen[kind][0]++;
  end else if (answer == answer_command_first && view == view_command_first) begin
    load_set(set, command_first);
    model.learn_full = full_command_first;
    order_seen[kind][1]++;
  end else begin
    tb_error($sformatf({"FDB race kind %0d offset %0d: answer %05b view %010b, learn first ",
                        "gives %05b %010b, command first %05b %010b"}, kind, offset, answer, view,
                       answer_learn_first, view_learn_first, answer_command_first,
                       view_command_first));
    load_set(set, learn_first);
    model.learn_full = full_learn_first;
  end

  // a delete leaves no second copy behind
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, racer);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, racer);
  if (kind == 2) begin
    env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, rival);
    env.fdb_expect(lrs_pkg::FDB_CMD_READ, rival);
  end
endtask

// Software add, delete and read against learns in flight while traffic runs
task automatic test_fdb_cpu_traffic();
  lrs_pkg::fdb_set_t set = 9'd77;
  mac_t fillers[3];
  mac_t racer;
  mac_t rival;
  int order_seen[4][2];
  bit traffic = 1;
  int background = 0;
  start_test(2_000_000);
  env.open_all();
  learn_stations();
  repeat (4)
    for (int p = 0; p < 4; p++) if (lrs_pkg::fdb_hash(station_mac(p)) == set) set++;

  // three static ways leave one free way in the set
  foreach (fillers[i]) begin
    fillers[i] = lrs_model_pkg::mac_in_set(set, {7'h09, 32'(i + 1)});
    env.fdb_expect(lrs_pkg::FDB_CMD_ADD, fillers[i], i, 1);
  end
  racer = lrs_model_pkg::mac_in_set(set, {7'h09, 32'h100});
  rival = lrs_model_pkg::mac_in_set(set, {7'h09, 32'h200});

  fork
    while (traffic) begin
      void'(env.send(0, unicast(0, 1, 300)));
      void'(env.send(1, unicast(1, 3, 200)));
      void'(env.send(3, unicast(3, 0, 250)));
      background += 3;
      phy[0].wait_idle();
    end
    begin
      for (int rep = 0; rep < 96; rep++) fdb_race(rep % 4, rep / 4, racer, rival, order_seen);
      traffic = 0;
    end
  join
  wait_quiet();

  // the rest of the table is as the model has it
  for (int p = 0; p < 4; p++) env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(p));
  foreach (fillers[i]) env.fdb_expect(lrs_pkg::FDB_CMD_READ, fillers[i]);
  if (model.live_entries() != 7)
    tb_error($sformatf("model holds %0d live entries, expected 7", model.live_entries()));
  for (int k = 0; k < 4; k++)
    $display("fdb_cpu_traffic: race kind %0d, learn first %0d times, command first %0d times", k,
             order_seen[k][0], order_seen[k][1]);
  $display("fdb_cpu_traffic: %0d background frames", background);
  end_test();
endtask

// One address learned from ports 0 and 2 at nearly the same time ends on the later port
task automatic test_learn_two_ports();
  mac_t roamer = 48'h02_00_00_00_7E_01;
  realtime margin = 150.0;
  int won[4];
  int close_calls = 0;
  start_test(2_000_000);
  env.open_all();
  learn_stations();

  for (int rep = 0; rep < 40; rep++) begin
    int offset = (rep < 36) ? rep - 18 : 40 * (rep % 2 ? 1 : -1);
    lrs_frame on_zero = lrs_frame::build(station_mac(1), roamer, 100);
    lrs_frame on_two = lrs_frame::build(station_mac(1), roamer, 100);
    realtime delta;
    logic [1:0] result;
    logic [31:0] entry;
    int port;

    // offset in reference clocks, positive when port 2 starts later
    if (offset >= 0) begin
      void'(env.send(0, on_zero));
      repeat (offset) @(posedge rmii_ref_clk[2]);
      void'(env.send(2, on_two));
    end else begin
      void'(env.send(2, on_two));
      repeat (-offset) @(posedge rmii_ref_clk[0]);
      void'(env.send(0, on_zero));
    end
    phy[0].wait_idle();
    phy[2].wait_idle();
    wait_cycles(200);
    delta = on_two.sfd_time - on_zero.sfd_time;

    fdb_read_quick(roamer, result, entry);
    port = entry[2:0];
    if (result !== 2'd0 || !(port inside {0, 2}))
      tb_error($sformatf("roamer after offset %0.1f ns: result %0d port %0d", delta, result, port));
    else if (delta > margin && port != 2)
      tb_error($sformatf("roamer on port %0d, port 2 learned %0.1f ns later", port, delta));
    else if (delta < -margin && port != 0)
      tb_error($sformatf("roamer on port %0d, port 0 learned %0.1f ns later", port, -delta));
    if (delta <= margin && delta >= -margin) close_calls++;
    if (port inside {0, 2}) begin
      won[port]++;
      model.learn(roamer, port);
    end

    // frames to it go to that port only, and a delete leaves no copy
    void'(env.send(3, lrs_frame::build(roamer, station_mac(3), 80)));
    phy[3].wait_idle();
    wait_cycles(300);
    env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, roamer);
    env.fdb_expect(lrs_pkg::FDB_CMD_READ, roamer);
  end
  $display("learn_two_ports: port 0 kept it %0d times, port 2 %0d times, %0d within %0.0f ns",
           won[0], won[2], close_calls, margin);
  end_test();
endtask

// Aging with a 1 ms period: idle entries go, busy and static ones stay, period 0 stops it
task automatic test_aging();
  mac_t quiet = 48'h02_00_00_00_A6_01;
  mac_t busy = 48'h02_00_00_00_A6_02;
  mac_t fixed = 48'h02_00_00_00_A6_03;
  mac_t kept = 48'h02_00_00_00_A6_04;
  logic [31:0] data;
  bit slverr;
  start_test(1_200_000);

  apb.read(lrs_model_pkg::FdbAgePeriodAddr, data, slverr);
  if (slverr || data !== lrs_model_pkg::FdbAgePeriodReset) begin
    tb_error($sformatf("RegFdbAgePeriod reads %0d with PSLVERR %0b, expected %0d", data, slverr,
                       lrs_model_pkg::FdbAgePeriodReset));
    return;
  end
  env.open_all();
  env.write(lrs_model_pkg::FdbAgePeriodAddr, 1);
  env.read_expect(lrs_model_pkg::FdbAgePeriodAddr, 1, "RegFdbAgePeriod");
  learn_stations();
  void'(env.send(1, lrs_frame::build(BroadcastMac, quiet, 64)));
  void'(env.send(2, lrs_frame::build(BroadcastMac, busy, 64)));
  env.fdb_expect(lrs_pkg::FDB_CMD_ADD, fixed, 3, 1);
  wait_quiet();

  // the busy station sends to itself every half period for three periods
  for (int i = 0; i < 6; i++) begin
    void'(env.send(2, lrs_frame::build(busy, busy, 64)));
    #(500_000.0);
  end

  // Everything else learned went quiet three periods ago.
  void'(model.expire(quiet));
  for (int p = 0; p < 4; p++) void'(model.expire(station_mac(p)));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, quiet);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(1));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, busy);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);
  void'(env.send(0, lrs_frame::build(quiet, station_mac(0), 100)));
  void'(env.send(0, lrs_frame::build(busy, station_mac(0), 100)));
  void'(env.send(0, lrs_frame::build(fixed, station_mac(0), 100)));
  wait_quiet();

  // period 0 turns aging off
  env.write(lrs_model_pkg::FdbAgePeriodAddr, 0);
  void'(env.send(1, lrs_frame::build(BroadcastMac, kept, 64)));
  #(3_000_000.0);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, kept);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(0));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);
  void'(env.send(3, lrs_frame::build(kept, station_mac(3), 100)));
  end_test();
endtask

// Read and delete find an entry by address alone, so the port field of RegFdbEntry may hold any
// of its eight values when they are written, 5 to 7 included.
task automatic test_fdb_port_field();
  mac_t learned = station_mac(2);
  mac_t absent = 48'h02_00_00_00_F5_01;
  start_test(400_000);
  env.open_all();

  // learned on port 2 by a frame from its station
  void'(env.send(2, lrs_frame::build(BroadcastMac, learned, 64)));
  wait_quiet();

  // A delete leaves RegFdbEntry as written, so its port field still reads back.
  for (int field = 5; field < 8; field++) begin
    logic [31:0] result, entry;
    env.fdb_expect(lrs_pkg::FDB_CMD_READ, learned, field);
    if (model.fdb_delete(absent) != lrs_pkg::FDB_RES_NOT_FOUND)
      tb_error("model finds the absent address");
    env.fdb_command(lrs_pkg::FDB_CMD_DELETE, absent, field, 0, result, entry);
    if (result[1:0] !== lrs_pkg::FDB_RES_NOT_FOUND || entry[3:0] !== 4'(field))
      tb_error($sformatf("FDB delete of an absent address with port field %0d: result %0d, entry 0x%03h",
                         field, result[1:0], entry[9:0]));
  end

  // delete with the field at 5, then the address is gone
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, learned, 5);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, learned, 6);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, learned, 7);

  // unknown again, so a frame to it floods
  void'(env.send(3, lrs_frame::build(learned, station_mac(3), 100)));
  end_test();
endtask
