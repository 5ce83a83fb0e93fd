// Tests on one switch, included in tb_single

import lrs_model_pkg::bytes_t;
import lrs_model_pkg::lrs_decision;

`include "lrs_env.svh"

lrs_model_pkg::lrs_switch_model model;
lrs_model_pkg::lrs_scoreboard sb;
lrs_switch_env env;

localparam mac_t CpuMac = 48'h02_00_00_00_00_C0;
localparam mac_t StationAddr = 48'h02_4C_52_53_57_01;

function automatic bit [7:0] directed(bit [4:0] mask, int queue);
  return {2'(queue), mask, 1'b1};
endfunction

// Fresh model and scoreboard, and a cycle budget for the test
task automatic start_test(longint unsigned budget);
  model = new("S");
  sb = new("scoreboard");
  env = new("", model, sb, apb, station, cpu, phy, axis_tx, axis_rx);
  max_cycles = cycles + budget;
endtask

task automatic end_test();
  wait_quiet();
  env.finish();
endtask

// Every station sends one broadcast so that the FDB knows it
task automatic learn_stations();
  for (int p = 0; p < 4; p++)
    if (model.forwarding(p)) void'(env.send(p, lrs_frame::build(BroadcastMac, station_mac(p), 64)));
  wait_quiet();
endtask

function automatic lrs_frame unicast(int from, int to, int wire_len = 100, bit vlan = 0,
                                     bit [2:0] pcp = 0);
  return lrs_frame::build(station_mac(to), station_mac(from), wire_len, 0, vlan, pcp);
endfunction

// CPU frame of len bytes, no FCS
function automatic bytes_t cpu_frame(mac_t da, mac_t sa, int len, bit [2:0] pcp = 0,
                                     bit vlan = 0);
  bytes_t data = lrs_frame::build(da, sa, len + 4, 0, vlan, pcp).data;
  repeat (4) void'(data.pop_back());
  return data;
endfunction

function automatic mac_t random_unicast();
  mac_t mac = {$urandom, $urandom};
  mac[47:40] = 8'h0A;
  return mac;
endfunction

// One broadcast from station 2 reaches the other three stations and the CPU exactly once
task automatic test_smoke();
  lrs_frame frame;
  start_test(400_000);
  env.open_all();
  wait_cycles(100);
  frame = lrs_frame::build(BroadcastMac, station_mac(2), 100);
  void'(env.send(2, frame));
  end_test();
  foreach (station[p])
    if (p != 2 && station[p].count(frame.uid) != 1)
      tb_error($sformatf("station%0d got the broadcast %0d times", p, station[p].count(frame.uid)));
endtask

// Learned stations get unicast frames alone, in both directions between every pair
task automatic test_learn_forward();
  start_test(1_000_000);
  env.open_all();
  learn_stations();
  for (int from = 0; from < 4; from++)
    for (int to = 0; to < 4; to++)
      if (from != to) void'(env.send(from, unicast(from, to, 64 + 37 * to)));
  wait_quiet();

  // moving a station to another port relearns it there
  void'(env.send(3, lrs_frame::build(BroadcastMac, station_mac(1), 80)));
  wait_quiet();
  void'(env.send(0, unicast(0, 1)));
  end_test();
endtask

// Unknown unicast, broadcast and multicast go to every forwarding port but the source
task automatic test_flood();
  start_test(1_000_000);
  env.open_all();
  for (int p = 0; p < 4; p++) begin
    void'(env.send(p, lrs_frame::build(random_unicast(), station_mac(p), 64 + 100 * p)));
    void'(env.send(p, lrs_frame::build(48'h01_00_5E_00_00_07, station_mac(p), 72)));
  end
  wait_quiet();

  // a blocking and a disabled port are left out
  env.write(RegPortState, 32'h0000_02A6);
  phy[3].set_link(0);
  model.link_up[3] = 0;
  wait_cycles(200);
  void'(env.send(2, lrs_frame::build(random_unicast(), station_mac(2), 90)));
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 90)));
  wait_quiet();
  phy[3].set_link(1);
  model.link_up[3] = 1;
  wait_cycles(200);
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 90)));
  end_test();
endtask

// A frame whose destination was learned on its own source port goes nowhere
task automatic test_filter_source();
  mac_t neighbour = 48'h02_00_00_00_0A_00;
  start_test(800_000);
  env.open_all();
  learn_stations();
  void'(env.send(0, lrs_frame::build(BroadcastMac, neighbour, 64)));
  wait_quiet();
  void'(env.send(0, lrs_frame::build(neighbour, station_mac(0), 200)));
  void'(env.send(0, lrs_frame::build(station_mac(0), neighbour, 200)));
  wait_quiet();

  // promiscuous CPU still gets the filtered frame
  env.write(RegCtrl, 32'h3);
  void'(env.send(0, lrs_frame::build(neighbour, station_mac(0), 120)));
  end_test();
endtask

// Data frames on a blocking port are dropped unlearned and counted
task automatic test_blocked_port();
  start_test(800_000);
  // reset state: ports 0 and 1 Blocking
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 64)));
  void'(env.send(1, lrs_frame::build(station_mac(2), station_mac(1), 64)));
  wait_quiet();
  void'(env.send(2, unicast(2, 0)));
  void'(env.send(3, unicast(3, 1)));
  wait_quiet();

  // CPU port Blocking
  env.write(RegPortState, 32'h0000_01A5);
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 60));
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 60), directed(5'b01100, 1));
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 64)));
  end_test();
endtask

// CPU delivery: station address, broadcast switch, multicast enabled_bins, promiscuous, FDB hit on port 4,
// directed frames
task automatic test_cpu_delivery();
  mac_t groups[6] = '{48'h01_00_5E_00_00_01, 48'h33_33_00_00_00_01, 48'h01_80_C2_00_00_00,
                      48'h01_00_5E_7F_00_02, 48'h03_00_00_00_00_44, 48'h01_1B_19_00_00_00};
  bit [63:0] enabled_bins = '0;
  start_test(1_500_000);
  env.open_all();
  learn_stations();

  // station address
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  void'(env.send(1, lrs_frame::build(StationAddr, station_mac(1), 64)));

  // broadcast on, then off
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 70)));
  wait_quiet();
  env.write(RegCtrl, 32'h0);
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 70)));
  wait_quiet();

  // multicast enabled_bins: half of the groups enabled
  for (int i = 0; i < 6; i += 2) enabled_bins[lrs_model_pkg::mcast_bin(groups[i])] = 1;
  env.write(RegMcastLo, enabled_bins[31:0]);
  env.write(RegMcastHi, enabled_bins[63:32]);
  foreach (groups[i]) void'(env.send(3, lrs_frame::build(groups[i], station_mac(3), 80)));
  wait_quiet();

  // promiscuous
  env.write(RegCtrl, 32'h2);
  void'(env.send(0, unicast(0, 1, 90)));
  void'(env.send(0, lrs_frame::build(random_unicast(), station_mac(0), 90)));
  void'(env.send(0, lrs_frame::build(groups[1], station_mac(0), 90)));
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 90)));
  wait_quiet();
  env.write(RegCtrl, 32'h1);

  // a CPU frame teaches its address on port 4, short frames are padded on the wire
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 60));
  wait_quiet();
  void'(env.send(2, lrs_frame::build(CpuMac, station_mac(2), 100)));
  env.cpu_send(cpu_frame(station_mac(3), CpuMac, 196));
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 30));
  wait_quiet();

  // directed frames: mask and queue from tuser, bit 4 ignored, source not learned
  env.cpu_send(cpu_frame(station_mac(0), 48'h02_00_00_00_0C_01, 96),
               directed(5'b10110, 2));
  env.cpu_send(cpu_frame(BroadcastMac, 48'h02_00_00_00_0C_01, 96),
               directed(5'b01001, 0));
  wait_quiet();
  void'(env.send(3, lrs_frame::build(48'h02_00_00_00_0C_01, station_mac(3), 64)));
  wait_quiet();

  // a group station address is flooded and also goes to the CPU
  env.write(RegStationLo, 32'h5E00_0077);
  env.write(RegStationHi, 32'h0000_0100);
  void'(env.send(2, lrs_frame::build(48'h01_00_5E_00_00_77, station_mac(2), 90)));
  end_test();
endtask

// Strict priority at a port fed by three others at line rate, queues from PCP and port default
task automatic test_pcp_priority();
  int unsigned queue_of[int unsigned];
  realtime arrival_end[int unsigned];
  lrs_frame sent[$];
  realtime worst_wait;
  int inversions;
  start_test(3_000_000);
  env.open_all();
  env.write(RegDefaultPrio, 32'h0000_0003);  // untagged from port 0 to queue 3
  env.write(RegPcpMap, 32'h0000_E4E4);       // PCP 0..3 to queues 0..3, 4..7 again
  learn_stations();

  for (int i = 0; i < 24; i++) begin
    for (int p = 0; p < 3; p++) begin
      lrs_frame frame;
      lrs_decision dec;
      bit vlan = (p != 0) || (i % 4 == 0);
      frame = unicast(p, 3, 128, vlan, 3'($urandom_range(7)));
      dec = env.send(p, frame);
      queue_of[frame.uid] = dec.queue;
      sent.push_back(frame);
    end
  end
  wait_quiet();

  foreach (sent[i]) arrival_end[sent[i].uid] = sent[i].sfd_time + 80.0 * sent[i].data.size();

  // A frame already queued 12 us before a lower-priority one started must not leave after it.
  // The margin covers the transmit FIFO and the lookup.
  for (int i = 0; i < env.tap[3].ids.size(); i++) begin
    int unsigned uid_i = env.tap[3].ids[i];
    realtime start_i = env.tap[3].times[i];
    if (!queue_of.exists(uid_i)) continue;
    if (start_i - arrival_end[uid_i] > worst_wait) worst_wait = start_i - arrival_end[uid_i];
    for (int j = i + 1; j < env.tap[3].ids.size(); j++) begin
      int unsigned uid_j = env.tap[3].ids[j];
      if (!queue_of.exists(uid_j)) continue;
      if (queue_of[uid_j] > queue_of[uid_i] && arrival_end[uid_j] + 12_000.0 < start_i) begin
        inversions++;
        if (inversions <= 5)
          tb_error($sformatf("frame %0d (queue %0d) waited behind frame %0d (queue %0d)", uid_j,
                             queue_of[uid_j], uid_i, queue_of[uid_i]));
      end
    end
  end
  if (worst_wait < 100_000.0)
    tb_error($sformatf("port 3 never congested (longest wait %0t), priority unchecked", worst_wait));
  $display("pcp_priority: %0d frames at port 3, longest wait %0.1f us, %0d inversions",
           env.tap[3].ids.size(), worst_wait / 1000.0, inversions);
  end_test();
endtask

// Bad frame of a given class, FCS included
function automatic lrs_frame bad_frame(string kind, int wire_len, int port, bit vlan = 0);
  lrs_frame frame = lrs_frame::build(BroadcastMac, station_mac(port), wire_len, 0, vlan, 3'd1);
  int last = frame.data.size() - 1;
  case (kind)
    "fcs": frame.data[last] ^= 8'h40;
    "align": begin
      frame.data[last-1] ^= 8'h01;
      frame.tail_dibits = '{2'b01};
    end
    "align_nibble": begin
      frame.data[last-1] ^= 8'h01;
      frame.tail_dibits = '{2'b01, 2'b10};
    end
    "trailing": frame.tail_dibits = '{2'b10, 2'b11};
    "abort": for (int i = 0; i < 4; i++) frame.data[last-i] = ~frame.data[last-i];
    "abort_trailing": begin
      for (int i = 0; i < 4; i++) frame.data[last-i] = ~frame.data[last-i];
      frame.tail_dibits = '{2'b01, 2'b01, 2'b01};
    end
    "rx_er": frame.rx_er_dibit = 4 * wire_len / 2;
    "rx_er_last": frame.rx_er_dibit = 4 * wire_len - 1;
    "crs_toggle": frame.crs_toggle_nibbles = 3;
    default: ;
  endcase
  return frame;
endfunction

// Every error class is dropped and counted once, by precedence; good frames in between pass
task automatic test_mac_errors();
  string kinds[$] = '{"fcs", "align", "align_nibble", "trailing", "abort", "abort_trailing", "rx_er",
                      "rx_er_last", "crs_toggle", "good"};
  start_test(2_000_000);
  env.open_all();
  for (int p = 0; p < 4; p++) begin
    foreach (kinds[k]) void'(env.send(p, bad_frame(kinds[k], 80 + 8 * k, p)));
    // runts and their precedence over FCS and under RX_ER
    void'(env.send(p, bad_frame("good", 63, p)));
    void'(env.send(p, bad_frame("fcs", 40, p)));
    void'(env.send(p, bad_frame("abort", 60, p)));
    void'(env.send(p, bad_frame("rx_er", 50, p)));
    void'(env.send(p, bad_frame("good", 64, p)));
  end
  wait_quiet();

  // a bad frame teaches nothing: its source still floods afterwards
  learn_stations();
  begin
    lrs_frame frame = lrs_frame::build(BroadcastMac, 48'h02_00_00_00_BA_D0, 64);
    frame.data[frame.data.size()-1] ^= 8'h40;
    void'(env.send(1, frame));
  end
  wait_quiet();
  void'(env.send(2, lrs_frame::build(48'h02_00_00_00_BA_D0, station_mac(2), 64)));
  end_test();
endtask

// Size limits: 63/64, 1518/1519, tagged 1522/1523, with FCS and RX_ER precedence on long frames
task automatic test_size_boundaries();
  start_test(2_500_000);
  env.open_all();
  void'(env.send(2, bad_frame("good", 63, 2)));
  void'(env.send(2, bad_frame("good", 64, 2)));
  void'(env.send(2, bad_frame("good", 1518, 2)));
  void'(env.send(2, bad_frame("good", 1519, 2)));
  void'(env.send(3, bad_frame("good", 1519, 3, 1)));
  void'(env.send(3, bad_frame("good", 1522, 3, 1)));
  void'(env.send(3, bad_frame("good", 1523, 3, 1)));
  void'(env.send(0, bad_frame("fcs", 1519, 0)));
  void'(env.send(1, bad_frame("rx_er", 1530, 1)));
  void'(env.send(1, bad_frame("abort", 1600, 1)));
  end_test();
endtask

// Five addresses of one set: the fifth learn is refused and counted, and a flush frees the set
task automatic test_learn_full();
  mac_t same_set[5];
  start_test(1_500_000);
  env.open_all();
  learn_stations();
  foreach (same_set[i]) same_set[i] = lrs_model_pkg::mac_in_set(9'd301, {7'h05, 32'($urandom)});
  foreach (same_set[i]) void'(env.send(2, lrs_frame::build(BroadcastMac, same_set[i], 64)));
  wait_quiet();
  if (model.learn_full != 1) tb_error($sformatf("model expects %0d refusals, test needs one",
                                                model.learn_full));
  foreach (same_set[i]) void'(env.send(3, lrs_frame::build(same_set[i], station_mac(3), 64)));
  void'(env.send(2, lrs_frame::build(BroadcastMac, same_set[4], 64)));
  wait_quiet();

  // relearning a held address in another port takes no new way
  void'(env.send(1, lrs_frame::build(BroadcastMac, same_set[0], 64)));
  wait_quiet();
  void'(env.send(3, lrs_frame::build(same_set[0], station_mac(3), 64)));

  // flushed entries are free ways
  env.write(RegFdbFlush, 32'h4);
  wait_cycles(20);
  void'(env.send(2, lrs_frame::build(BroadcastMac, same_set[4], 64)));
  wait_quiet();
  void'(env.send(3, lrs_frame::build(same_set[4], station_mac(3), 64)));
  end_test();
endtask

// Buffer full: directed CPU frames fill it, later frames are truncated and counted
task automatic test_buffer_full();
  int total;
  int delivered;
  logic [31:0] free_cells;
  logic [31:0] no_cell;
  int least_free = 512;
  int matched_before;
  bit filling = 1;
  start_test(3_000_000);
  env.open_all();
  learn_stations();
  for (int p = 0; p < 4; p++) env.write(lrs_model_pkg::thresh_addr(p, 0), 1023);
  env.clear_counters();
  matched_before = sb.matched;

  fork
    begin
      for (int i = 0; i < 72; i++) begin
        env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1514), directed(5'(1 << (i % 4)), 0), 1);
        total++;
      end
      for (int i = 0; i < 6; i++) begin
        void'(env.send(2, unicast(2, 3, 1000), 1));
        total++;
      end
      filling = 0;
    end
    while (filling) begin
      apb.read_ok(RegFreeCells, free_cells);
      if (free_cells < least_free) least_free = free_cells;
      wait_cycles(50);
    end
  join
  wait_quiet();

  apb.read_ok(RegCntNoCell, no_cell);
  delivered = sb.matched - matched_before;
  if (no_cell == 0) tb_error("buffer never ran out, RegCntNoCell is 0");
  if (least_free < lrs_pkg::ReserveCells)
    tb_error($sformatf("data frames took reserved cells: %0d free", least_free));
  if (least_free > 40) tb_error($sformatf("buffer never filled: at least %0d free", least_free));
  if (delivered + no_cell != total)
    tb_error($sformatf("%0d frames sent, %0d delivered, %0d truncated", total, delivered,
                       no_cell));
  $display("buffer_full: %0d sent, %0d delivered, %0d truncated, least free %0d", total,
           delivered, no_cell, least_free);

  // counters that depend on timing were checked above
  env.skip_counter[RegCntNoCell] = 1;
  for (int p = 0; p < 4; p++) begin
    env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
    env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end
  end_test();
endtask

// Tail drop: a zero threshold refuses one destination only, a low one under congestion drops
task automatic test_tail_drop();
  logic [31:0] tail_drops;
  int sent_to_three;
  int seen_before;
  int delivered;
  start_test(2_500_000);
  env.open_all();
  learn_stations();

  env.write(lrs_model_pkg::thresh_addr(3, 0), 0);
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 100)));
  void'(env.send(1, unicast(1, 3, 100)));
  wait_quiet();

  // three ports into port 3 queue 1 with room for two frames of two cells
  env.write(RegDefaultPrio, 32'h0000_0015);
  env.write(lrs_model_pkg::thresh_addr(3, 1), 4);
  env.clear_counters();
  seen_before = sb.seen_count(env.sink_name[3]);
  for (int i = 0; i < 8; i++)
    for (int p = 0; p < 3; p++) begin
      void'(env.send(p, unicast(p, 3, 250), 1));
      sent_to_three++;
    end
  wait_quiet();
  apb.read_ok(lrs_model_pkg::port_cnt_addr(3, PortCntTailDrop), tail_drops);
  if (tail_drops == 0) tb_error("no tail drop at a threshold of four cells");
  delivered = sb.seen_count(env.sink_name[3]) - seen_before;
  if (delivered + tail_drops != sent_to_three)
    tb_error($sformatf("port 3: %0d sent, %0d delivered, %0d tail drops", sent_to_three,
                       delivered, tail_drops));
  $display("tail_drop: %0d sent, %0d delivered, %0d dropped", sent_to_three, delivered,
           tail_drops);
  env.skip_counter[lrs_model_pkg::port_cnt_addr(3, PortCntTailDrop)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end_test();
endtask

// FDB software commands and flush
task automatic test_fdb_commands();
  mac_t fixed = 48'h02_00_00_00_5A_01;
  mac_t same_set[4];
  start_test(1_500_000);
  env.open_all();
  learn_stations();

  // read of a learned entry, add static, read it back
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(2));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);
  env.fdb_expect(lrs_pkg::FDB_CMD_ADD, fixed, 3, 1);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);
  void'(env.send(0, lrs_frame::build(fixed, station_mac(0), 64)));
  wait_quiet();

  // a learn does not move a static entry
  void'(env.send(1, lrs_frame::build(BroadcastMac, fixed, 64)));
  wait_quiet();
  void'(env.send(0, lrs_frame::build(fixed, station_mac(0), 64)));
  wait_quiet();

  // delete, then delete again and read
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, fixed);
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, fixed);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);
  void'(env.send(0, lrs_frame::build(fixed, station_mac(0), 64)));
  wait_quiet();

  // add into a full set
  foreach (same_set[i]) begin
    same_set[i] = lrs_model_pkg::mac_in_set(lrs_pkg::fdb_hash(fixed), {7'h11, 32'(i + 1)});
    env.fdb_expect(lrs_pkg::FDB_CMD_ADD, same_set[i], i % 4, i % 2);
  end
  env.fdb_expect(lrs_pkg::FDB_CMD_ADD, fixed, 2, 0);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, fixed);

  // flush of ports 1 and 2: dynamic entries go dead, static ones stay
  env.write(RegFdbFlush, 32'h6);
  wait_cycles(20);
  void'(env.send(0, unicast(0, 2, 64)));
  void'(env.send(0, lrs_frame::build(same_set[1], station_mac(0), 64)));
  void'(env.send(3, lrs_frame::build(same_set[2], station_mac(3), 64)));
  wait_quiet();
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, same_set[1]);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(3));

  // dead entries read and delete as NOT_FOUND, and a delete leaves nothing behind
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(2));
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, same_set[2]);
  env.fdb_expect(lrs_pkg::FDB_CMD_DELETE, station_mac(3));
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(3));
  void'(env.send(0, unicast(0, 3, 64)));
  end_test();
endtask

// Frames queued for a port that is flushed are discarded and counted, later ones are sent
task automatic test_flush_queued();
  mac_t fixed = 48'h02_00_00_00_5A_03;
  logic [31:0] discards;
  int sent_to_three;
  int seen_before;
  int delivered;
  start_test(2_500_000);
  env.open_all();
  learn_stations();
  env.fdb_expect(lrs_pkg::FDB_CMD_ADD, fixed, 3, 1);
  env.clear_counters();
  seen_before = sb.seen_count(env.sink_name[3]);

  for (int i = 0; i < 10; i++)
    for (int p = 0; p < 3; p++) begin
      void'(env.send(p, lrs_frame::build(fixed, station_mac(p), 600), 1));
      sent_to_three++;
    end
  // port 3 is then about 15 frames behind
  #(300_000.0);
  env.write(RegFdbFlush, 32'h8);
  wait_quiet();
  apb.read_ok(lrs_model_pkg::port_cnt_addr(3, PortCntDiscard), discards);
  if (discards == 0) tb_error("flush of a congested port discarded nothing");
  delivered = sb.seen_count(env.sink_name[3]) - seen_before;
  if (delivered + discards != sent_to_three)
    tb_error($sformatf("port 3: %0d sent, %0d delivered, %0d discarded", sent_to_three,
                       delivered, discards));
  $display("flush_queued: %0d sent, %0d delivered, %0d discarded", sent_to_three, delivered,
           discards);

  // frames looked up after the flush are sent
  for (int p = 0; p < 3; p++) void'(env.send(p, lrs_frame::build(fixed, station_mac(p), 200)));
  env.skip_counter[lrs_model_pkg::port_cnt_addr(3, PortCntDiscard)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end_test();
endtask

// Ring engine registers
localparam int RingCounters = 16;
localparam logic [11:0] RingHoldAddr = 12'h380;
localparam int RingCntTestSent = 0;
localparam int LinkCheckType = 5;  // continuity frame
localparam logic [11:0] RingProtocolRegs[4] = '{RegRingInterval, RegRingThreshold, RegRingRepeat,
                                                RegRingWindow};

function automatic logic [11:0] ring_rtt_addr(int direction, int offset);
  return RegRingRttBase + 12'(16 * direction + offset);
endfunction

function automatic logic [11:0] ring_cnt_addr(int index);
  return RegRingCntBase + 12'(4 * index);
endfunction

// Reset values, unmapped addresses, byte strobes and counter clearing
task automatic test_regs();
  logic [11:0] unmapped[$] = '{12'h02C, 12'h03C, 12'h058, 12'h05C, 12'h07C, 12'h08C,
                               12'h0CC, 12'h0F0, 12'h114, 12'h1A0, 12'h230, 12'h2FC, 12'h32C,
                               12'h33C, 12'h384, 12'h388, 12'h3C0, 12'h3FC, 12'h400, 12'hFFC};
  logic [11:0] read_only[4] = '{RegId, RegVersion, RegPortStatus, RegFreeCells};
  logic [11:0] rx_pointers[3] = '{lrs_model_pkg::AddrRxStart, lrs_model_pkg::AddrRxStop,
                                  lrs_model_pkg::AddrRxCurrent};
  logic [11:0] rx_read_only[2] = '{lrs_model_pkg::AddrRxBoundary, lrs_model_pkg::AddrRxUsed};
  logic [31:0] data;
  bit slverr;
  start_test(400_000);

  env.read_expect(RegId, IdValue, "RegId");
  env.read_expect(RegVersion, VersionValue, "RegVersion");
  env.read_expect(RegCtrl, CtrlReset, "RegCtrl");
  env.read_expect(RegStationLo, 0, "RegStationLo");
  env.read_expect(RegStationHi, 0, "RegStationHi");
  env.read_expect(RegMcastLo, 0, "RegMcastLo");
  env.read_expect(RegMcastHi, 0, "RegMcastHi");
  env.read_expect(RegPcpMap, PcpMapReset, "RegPcpMap");
  env.read_expect(RegRingEtype, 32'h0000_88B5, "RegRingEtype");
  env.read_expect(RegRingGroupLo, 32'h5253_0001, "RegRingGroupLo");
  env.read_expect(RegRingGroupHi, 32'h0000_034C, "RegRingGroupHi");
  env.read_expect(RegPortState, PortStateReset, "RegPortState");
  env.read_expect(RegPortStatus, 32'h000F_02A5, "RegPortStatus", 32'h00FF_03FF);
  env.read_expect(RegDefaultPrio, 0, "RegDefaultPrio");
  env.read_expect(RegFdbMacLo, 0, "RegFdbMacLo");
  env.read_expect(RegFdbMacHi, 0, "RegFdbMacHi");
  env.read_expect(RegFdbEntry, 0, "RegFdbEntry");
  env.read_expect(RegFdbCmd, 0, "RegFdbCmd");
  env.read_expect(RegFreeCells, 512, "RegFreeCells");
  env.read_expect(lrs_model_pkg::FdbAgePeriodAddr, lrs_model_pkg::FdbAgePeriodReset,
                  "RegFdbAgePeriod");
  for (int p = 0; p < 5; p++)
    for (int q = 0; q < 4; q++)
      env.read_expect(lrs_model_pkg::thresh_addr(p, q), ThreshReset, $sformatf("RegThresh %0d %0d", p, q));
  env.check_counters();
  env.read_expect(lrs_model_pkg::AddrRxCtrl, 1, "RegRxCtrl");
  env.read_expect(lrs_model_pkg::AddrRxStart, 0, "RegRxStart");
  env.read_expect(lrs_model_pkg::AddrRxStop, 64, "RegRxStop");
  env.read_expect(lrs_model_pkg::AddrRxCurrent, 0, "RegRxCurrent");
  env.read_expect(lrs_model_pkg::AddrRxBoundary, 0, "RegRxBoundary");
  env.read_expect(lrs_model_pkg::AddrRxUsed, 0, "RegRxUsed");
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 0, "RegIrqStatus", 32'hFFFF_FF7F);
  env.read_expect(lrs_model_pkg::AddrIrqMask, 0, "RegIrqMask");
  env.check_cpu_rx(8'h7F);
  env.read_expect(RegRingCtrl, 0, "RegRingCtrl");
  env.read_expect(RegRingInterval, 100, "RegRingInterval");
  env.read_expect(RegRingThreshold, 3, "RegRingThreshold");
  env.read_expect(RegRingRepeat, 32'h007C_0003, "RegRingRepeat");
  env.read_expect(RegRingWindow, 16, "RegRingWindow");
  env.read_expect(RegRingStatus, 0, "RegRingStatus");
  env.read_expect(RegRingSeq, 0, "RegRingSeq");
  env.read_expect(RegRingMiss, 0, "RegRingMiss");
  for (int d = 0; d < 2; d++) begin
    env.read_expect(ring_rtt_addr(d, 0), 0, $sformatf("RegRingRtt %0d last", d));
    env.read_expect(ring_rtt_addr(d, 4), 32'hFFFF_FFFF, $sformatf("RegRingRtt %0d minimum", d));
    env.read_expect(ring_rtt_addr(d, 8), 0, $sformatf("RegRingRtt %0d maximum", d));
  end
  for (int k = 0; k < RingCounters; k++)
    env.read_expect(ring_cnt_addr(k), 0, $sformatf("RegRingCnt %0d", k));
  env.read_expect(RingHoldAddr, 32'd2_400, "RegRingHold");

  // CPU ring registers: fields, writes only while stopped, read-only pointers, write-one-to-clear
  foreach (rx_pointers[i]) begin
    apb.write(rx_pointers[i], 32'h0000_0011, slverr);
    if (!slverr) tb_error($sformatf("write of 0x%03h while the ring runs without PSLVERR", rx_pointers[i]));
  end
  env.read_expect(lrs_model_pkg::AddrRxStart, 0, "RegRxStart after a refused write");
  env.read_expect(lrs_model_pkg::AddrRxStop, 64, "RegRxStop after a refused write");
  env.read_expect(lrs_model_pkg::AddrRxCurrent, 0, "RegRxCurrent after a refused write");
  env.write(lrs_model_pkg::AddrRxCtrl, 32'hFFFF_FFFE);
  env.read_expect(lrs_model_pkg::AddrRxCtrl, 0, "RegRxCtrl after writing zero to bit 0");
  foreach (rx_pointers[i]) env.write(rx_pointers[i], 32'hFFFF_FFFF);
  env.read_expect(lrs_model_pkg::AddrRxStart, 32'h3F, "RegRxStart field");
  env.read_expect(lrs_model_pkg::AddrRxStop, 32'h7F, "RegRxStop field");
  env.read_expect(lrs_model_pkg::AddrRxCurrent, 32'h3F, "RegRxCurrent field");
  env.write(lrs_model_pkg::AddrRxStart, 0);
  env.write(lrs_model_pkg::AddrRxStop, 64);
  env.write(lrs_model_pkg::AddrRxCurrent, 0);
  env.write(lrs_model_pkg::AddrRxCtrl, 1);
  foreach (rx_read_only[i]) begin
    apb.write(rx_read_only[i], 32'h0000_0005, slverr);
    if (!slverr) tb_error($sformatf("write of read-only 0x%03h without PSLVERR", rx_read_only[i]));
  end
  env.write(lrs_model_pkg::AddrIrqMask, 32'hFFFF_FFFF);
  env.read_expect(lrs_model_pkg::AddrIrqMask, 32'hFF, "RegIrqMask field");
  env.write(lrs_model_pkg::AddrIrqMask, 0);
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFFFF_FFFF);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 0, "RegIrqStatus after clearing every bit");
  env.write(lrs_model_pkg::AddrCntCpuRxOverflow, 32'h1234);
  env.write(lrs_model_pkg::AddrCntCpuRxDrop, 32'h1234);
  env.check_cpu_rx(8'hFF);
  env.check_counters();

  // unmapped: PSLVERR, reads zero, writes nothing
  foreach (unmapped[i]) begin
    apb.read(unmapped[i], data, slverr);
    if (!slverr || data !== 0)
      tb_error($sformatf("read of unmapped 0x%03h: PSLVERR %0b data 0x%08h", unmapped[i], slverr, data));
    apb.write(unmapped[i], 32'hFFFF_FFFF, slverr);
    if (!slverr) tb_error($sformatf("write of unmapped 0x%03h without PSLVERR", unmapped[i]));
  end
  env.read_expect(RegCtrl, CtrlReset, "RegCtrl after unmapped writes");
  env.read_expect(RegPortState, PortStateReset, "RegPortState after unmapped writes");
  env.read_expect(lrs_model_pkg::thresh_addr(0, 0), ThreshReset, "RegThresh after unmapped writes");

  // read-only registers refuse writes, the flush register refuses reads
  foreach (read_only[i]) begin
    apb.write(read_only[i], 32'h0000_0000, slverr);
    if (!slverr) tb_error($sformatf("write of read-only 0x%03h without PSLVERR", read_only[i]));
  end
  env.read_expect(RegId, IdValue, "RegId after write");
  env.read_expect(RegFreeCells, 512, "RegFreeCells after write");

  // the ring-control queue's threshold is read-only on every port
  for (int p = 0; p < 5; p++) begin
    apb.write(lrs_model_pkg::thresh_addr(p, 4), 32'h0000_0007, slverr);
    if (!slverr) tb_error($sformatf("write of RegThresh %0d 4 without PSLVERR", p));
    env.read_expect(lrs_model_pkg::thresh_addr(p, 4), ThreshReset,
                    $sformatf("RegThresh %0d 4 after a refused write", p));
  end
  apb.read(RegFdbFlush, data, slverr);
  if (!slverr || data !== 0)
    tb_error($sformatf("read of RegFdbFlush: PSLVERR %0b data 0x%08h", slverr, data));

  // a write without strobes does nothing, a port state of 3 reads back and acts as Disabled
  apb.write(RegMcastLo, 32'hFFFF_FFFF, slverr, 4'b0000);
  env.read_expect(RegMcastLo, 0, "RegMcastLo after a write without strobes");
  env.write(RegPortState, 32'h0000_02AB);
  env.read_expect(RegPortState, 32'h0000_02AB, "RegPortState with a field of 3");
  env.read_expect(RegPortStatus, 32'h0000_02A8, "effective states with a field of 3", 32'h0000_03FF);

  // byte strobes
  apb.write(RegStationLo, 32'hAABB_CCDD, slverr, 4'b0101);
  env.read_expect(RegStationLo, 32'h00BB_00DD, "RegStationLo after strobes 0101");
  apb.write(RegMcastHi, 32'h1234_5678, slverr, 4'b1000);
  env.read_expect(RegMcastHi, 32'h1200_0000, "RegMcastHi after strobe 1000");

  // RW fields
  env.write(RegPcpMap, 32'h0000_1B1B);
  env.read_expect(RegPcpMap, 32'h0000_1B1B, "RegPcpMap", 32'h0000_FFFF);
  env.write(lrs_model_pkg::thresh_addr(2, 3), 32'h0000_03FF);
  env.read_expect(lrs_model_pkg::thresh_addr(2, 3), 32'h3FF, "RegThresh 2 3", 32'h3FF);
  env.write(lrs_model_pkg::FdbAgePeriodAddr, 32'hFFF1_2345);
  env.read_expect(lrs_model_pkg::FdbAgePeriodAddr, 32'h0001_2345, "RegFdbAgePeriod", 32'h000F_FFFF);
  env.write(lrs_model_pkg::FdbAgePeriodAddr, lrs_model_pkg::FdbAgePeriodReset);

  ring_register_checks();

  // a counter reads without clearing and clears on any write
  env.open_all();
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 64)));
  wait_quiet();
  env.check_counters();
  env.check_counters();
  apb.write_ok(lrs_model_pkg::mac_cnt_addr(2, lrs_pkg::MAC_CNT_RX_FRAMES), 32'h1234);
  model.mac_cnt[2][lrs_pkg::MAC_CNT_RX_FRAMES] = 0;
  env.read_expect(lrs_model_pkg::mac_cnt_addr(2, lrs_pkg::MAC_CNT_RX_FRAMES), 0, "cleared counter");
  end_test();
endtask

function automatic mac_t frame_mac(lrs_frame frame, int offset);
  mac_t mac;
  for (int i = 0; i < 6; i++) mac = {mac[39:0], frame.data[offset+i]};
  return mac;
endfunction

task automatic ring_write_expect(logic [11:0] addr, logic [31:0] data, logic [31:0] expected,
                                 string what);
  apb.write_ok(addr, data);
  env.read_expect(addr, expected, what);
endtask

// Ring-control frames other than continuity frames that reached the station of a ring port, and
// the test frames among them. Continuity frames are collected apart.
function automatic int ring_frames_at(int port, ref lrs_frame test_frames[$],
                                      ref lrs_frame continuity_frames[$]);
  int count = 0;
  foreach (station[port].received[i]) begin
    lrs_frame frame = station[port].received[i];
    if (frame.data.size() < 64 || frame_mac(frame, 0) != DefaultGroup) continue;
    if (frame.data[14][3:0] == 4'(LinkCheckType)) begin
      continuity_frames.push_back(frame);
      continue;
    end
    count++;
    if (frame.data[14][3:0] == lrs_ring_pkg::RING_TEST) test_frames.push_back(frame);
  end
  return count;
endfunction

// A short enable as manager on the lone switch. The engine sends the test frames of its first
// round on both ring ports within 2 us, and the round would end only after P = 100 us, so the
// engine is disabled again well before that and nothing is lost, opened or flushed. The test
// frames are checked here (flags 0x08, the restart flag of a manager whose rounds have not yet
// returned) and added to the model's transmit counters of ports 0 and 1.
task automatic ring_enable_window(bit swap, ref int seen_before[2], ref int checks_before[2]);
  logic [31:0] data;
  lrs_frame test_frames[$];
  lrs_frame continuity_frames[$];
  int primary = swap ? 1 : 0;
  bit slverr;

  // The lone switch has no earlier frame on any ring, so it starts without the restart hold.
  apb.write_ok(RingHoldAddr, 0);
  apb.write_ok(RegRingCtrl, {30'd0, swap, 1'b1});
  wait_cycles(640);
  env.read_expect(RegRingCtrl, {30'd0, swap, 1'b1}, "RegRingCtrl while enabled");
  env.read_expect(RegRingStatus, 32'h1, "RegRingStatus of a closed ring", 32'h3F);
  env.read_expect(RegRingSeq, 32'h0000_0001, "RegRingSeq after the first round");
  env.read_expect(RegRingMiss, 0, "RegRingMiss within the first round");
  apb.read_ok(RegPortStatus, data);
  if (data[2*primary+:2] !== 2'd2 || data[2*(1-primary)+:2] !== 2'd1)
    tb_error($sformatf("ring ports with primary %0d: effective states %0d and %0d, expected Forwarding and Blocking",
                       primary, data[1:0], data[3:2]));

  // protocol registers are locked
  foreach (RingProtocolRegs[i]) begin
    apb.write(RingProtocolRegs[i], 32'h0000_00C8, slverr);
    if (!slverr)
      tb_error($sformatf("write of 0x%03h while the engine runs without PSLVERR", RingProtocolRegs[i]));
  end
  env.read_expect(RegRingInterval, 100, "RegRingInterval after a refused write");
  env.read_expect(RegRingThreshold, 3, "RegRingThreshold after a refused write");
  env.read_expect(RegRingRepeat, 32'h007C_0003, "RegRingRepeat after a refused write");
  env.read_expect(RegRingWindow, 16, "RegRingWindow after a refused write");

  // the restart hold is not locked
  ring_write_expect(RingHoldAddr, 32'd1_000, 32'd1_000, "RegRingHold written while enabled");
  ring_write_expect(RingHoldAddr, 32'd2_400, 32'd2_400, "RegRingHold restored while enabled");

  // RegRingCtrl bit 1 and RegCtrl bit 2 keep their values while enabled
  ring_write_expect(RegRingCtrl, {30'd0, !swap, 1'b1}, {30'd0, swap, 1'b1},
                    "RegRingCtrl after writing bit 1 while enabled");
  apb.write_ok(RegCtrl, 32'h0000_0003);
  model.write_reg(RegCtrl, 32'h0000_0007);
  env.read_expect(RegCtrl, 32'h0000_0007, "RegCtrl after clearing bit 2 while enabled");
  env.write(RegCtrl, 32'h0000_0005);
  env.read_expect(RegCtrl, 32'h0000_0005, "RegCtrl restored");

  // Disabling changes bit 0 only, so a set bit 1 stays until the next write.
  ring_write_expect(RegRingCtrl, 32'h0, {30'd0, swap, 1'b0}, "RegRingCtrl after disabling");
  wait_cycles(4);
  env.read_expect(RegRingStatus, 0, "RegRingStatus after disabling");
  env.read_expect(RegPortStatus, 32'h0000_02AA, "effective states after disabling", 32'h0000_03FF);
  ring_write_expect(RegRingCtrl, 32'h0, 32'h0, "RegRingCtrl cleared");
  wait_quiet();

  for (int p = 0; p < 2; p++) begin
    int count;
    int checks;
    lrs_frame frame;
    continuity_frames.delete();
    count = ring_frames_at(p, test_frames, continuity_frames) - seen_before[p];
    seen_before[p] += count;

    // The enable lasts about 10 us, so at most one continuity frame fits in it. Each one is
    // counted by the MAC like any frame.
    checks = continuity_frames.size() - checks_before[p];
    if (checks > 1)
      tb_error($sformatf("port %0d sent %0d continuity frames in an enable of 10 us", p, checks));
    for (int i = checks_before[p]; i < continuity_frames.size(); i++) begin
      link_check_layout(p, continuity_frames[i], "enable window");
      model.mac_cnt[p][lrs_pkg::MAC_CNT_TX_FRAMES]++;
      model.mac_cnt[p][lrs_pkg::MAC_CNT_TX_BYTES] += continuity_frames[i].data.size() - 4;
    end
    checks_before[p] = continuity_frames.size();
    if (count != 1) begin
      tb_error($sformatf("port %0d sent %0d ring-control frames in an enable of one round, expected one test frame",
                         p, count));
      continue;
    end
    frame = test_frames[$];
    for (int i = 21; i < 60; i++)
      if ((i < 24 || i > 27) && frame.data[i] != 8'h00) begin
        tb_error($sformatf("port %0d test frame: byte %0d is 0x%02h, expected zero", p, i,
                           frame.data[i]));
        break;
      end
    if (frame.data.size() != 64 || frame_mac(frame, 6) != StationAddr ||
        {frame.data[12], frame.data[13]} != DefaultEtype || frame.data[15] != 8'h08 ||
        {frame.data[16], frame.data[17]} != 16'd1 || {frame.data[18], frame.data[19]} != 16'd0 ||
        frame.data[20] != 8'd0)
      tb_error($sformatf("port %0d test frame of round 1: %0d bytes, origin %012h, EtherType %02h%02h, flags %02h, sequence %02h%02h, topology %02h%02h, port %0d",
                         p, frame.data.size(), frame_mac(frame, 6), frame.data[12], frame.data[13],
                         frame.data[15], frame.data[16], frame.data[17], frame.data[18],
                         frame.data[19], frame.data[20]));
    model.mac_cnt[p][lrs_pkg::MAC_CNT_TX_FRAMES]++;
    model.mac_cnt[p][lrs_pkg::MAC_CNT_TX_BYTES] += frame.data.size() - 4;
  end
  env.read_expect(ring_cnt_addr(RingCntTestSent), 1, "test frames sent by the enable");
  for (int k = 1; k < RingCounters; k++)
    env.read_expect(ring_cnt_addr(k), 0, $sformatf("RegRingCnt %0d after the enable", k));
  for (int d = 0; d < 2; d++)
    env.read_expect(ring_rtt_addr(d, 4), 32'hFFFF_FFFF,
                    $sformatf("RegRingRtt %0d minimum with no return", d));
  apb.write_ok(ring_cnt_addr(RingCntTestSent), 32'h0000_0001);
  env.read_expect(ring_cnt_addr(RingCntTestSent), 0, "test frames sent after a clear");
endtask

task automatic ring_register_checks();
  logic [11:0] read_only[$] = '{RegRingStatus, RegRingSeq, RegRingMiss};
  int seen[2] = '{0, 0};
  int checks_seen[2] = '{0, 0};
  bit slverr;

  // fields and clamping while the engine is disabled
  ring_write_expect(RegRingCtrl, 32'hFFFF_FFFE, 32'h2, "RegRingCtrl bit 1");
  ring_write_expect(RegRingCtrl, 32'h0, 32'h0, "RegRingCtrl cleared");
  ring_write_expect(RegRingInterval, 0, 50, "RegRingInterval 0");
  ring_write_expect(RegRingInterval, 49, 50, "RegRingInterval 49");
  ring_write_expect(RegRingInterval, 50, 50, "RegRingInterval 50");
  ring_write_expect(RegRingInterval, 51, 51, "RegRingInterval 51");
  ring_write_expect(RegRingInterval, 20_000, 20_000, "RegRingInterval 20,000");
  ring_write_expect(RegRingInterval, 20_001, 20_000, "RegRingInterval 20,001");
  ring_write_expect(RegRingInterval, 32'h7FFF, 20_000, "RegRingInterval 0x7FFF");
  ring_write_expect(RegRingInterval, 32'hFFFF_FFFF, 20_000, "RegRingInterval all ones");
  ring_write_expect(RegRingThreshold, 0, 2, "RegRingThreshold 0");
  ring_write_expect(RegRingThreshold, 1, 2, "RegRingThreshold 1");
  ring_write_expect(RegRingThreshold, 2, 2, "RegRingThreshold 2");
  ring_write_expect(RegRingThreshold, 5, 5, "RegRingThreshold 5");
  ring_write_expect(RegRingThreshold, 8, 8, "RegRingThreshold 8");
  ring_write_expect(RegRingThreshold, 9, 8, "RegRingThreshold 9");
  ring_write_expect(RegRingThreshold, 32'hFFFF_FFFF, 8, "RegRingThreshold all ones");
  ring_write_expect(RegRingRepeat, 32'h007C_0000, 32'h007C_0001, "RegRingRepeat count 0");
  ring_write_expect(RegRingRepeat, 32'h007C_000F, 32'h007C_000F, "RegRingRepeat count 15");
  ring_write_expect(RegRingRepeat, 32'h007B_0003, 32'h007C_0003, "RegRingRepeat spacing 123");
  ring_write_expect(RegRingRepeat, 32'h0000_0003, 32'h007C_0003, "RegRingRepeat spacing 0");
  ring_write_expect(RegRingRepeat, 32'h007D_0003, 32'h007D_0003, "RegRingRepeat spacing 125");
  ring_write_expect(RegRingRepeat, 32'hFFFF_FFFF, 32'hFFFF_000F, "RegRingRepeat all ones");
  ring_write_expect(RegRingWindow, 32'hFFFF_FFFF, 32'h0000_FFFF, "RegRingWindow all ones");

  // bits outside a field are dropped before the field is clamped
  ring_write_expect(RegRingInterval, 32'h0000_8064, 100, "RegRingInterval with bit 15 set");
  ring_write_expect(RegRingThreshold, 32'h0000_0015, 5, "RegRingThreshold with bit 4 set");
  ring_write_expect(RegRingRepeat, 32'h007C_0013, 32'h007C_0003, "RegRingRepeat with bit 4 set");
  apb.write(RegRingRepeat, 32'hAA80_0005, slverr, 4'b0100);
  env.read_expect(RegRingRepeat, 32'h0080_0003, "RegRingRepeat after strobe 0100");
  apb.write(RegRingRepeat, 32'h0000_0000, slverr, 4'b0011);
  env.read_expect(RegRingRepeat, 32'h0080_0001, "RegRingRepeat after a strobed write of count 0");
  ring_write_expect(RegRingWindow, 0, 0, "RegRingWindow 0");
  ring_write_expect(RegRingInterval, 100, 100, "RegRingInterval restored");
  ring_write_expect(RegRingThreshold, 3, 3, "RegRingThreshold restored");
  ring_write_expect(RegRingRepeat, 32'h007C_0003, 32'h007C_0003, "RegRingRepeat restored");
  ring_write_expect(RegRingWindow, 16, 16, "RegRingWindow restored");

  // restart hold, a 16-bit field stored as written
  ring_write_expect(RingHoldAddr, 32'hFFFF_FFFF, 32'h0000_FFFF, "RegRingHold all ones");
  ring_write_expect(RingHoldAddr, 32'h1234_5678, 32'h0000_5678, "RegRingHold 0x5678");
  ring_write_expect(RingHoldAddr, 0, 0, "RegRingHold 0");
  ring_write_expect(RingHoldAddr, 32'hFFFF_0001, 1, "RegRingHold 1 with the upper bits set");
  apb.write(RingHoldAddr, 32'hAAAA_BBCC, slverr, 4'b0010);
  if (slverr) tb_error("PSLVERR on a strobed write of RegRingHold");
  env.read_expect(RingHoldAddr, 32'h0000_BB01, "RegRingHold after strobe 0010");
  apb.write(RingHoldAddr, 32'hAAAA_BBCC, slverr, 4'b1100);
  if (slverr) tb_error("PSLVERR on a strobed write of RegRingHold");
  env.read_expect(RingHoldAddr, 32'h0000_BB01, "RegRingHold after strobes 1100");
  ring_write_expect(RingHoldAddr, 32'd2_400, 32'd2_400, "RegRingHold restored");

  // read-only ring registers
  for (int d = 0; d < 2; d++)
    for (int offset = 0; offset < 12; offset += 4) read_only.push_back(ring_rtt_addr(d, offset));
  foreach (read_only[i]) begin
    apb.write(read_only[i], 32'h1234_5678, slverr);
    if (!slverr) tb_error($sformatf("write of read-only 0x%03h without PSLVERR", read_only[i]));
  end
  env.read_expect(RegRingStatus, 0, "RegRingStatus after a refused write");
  env.read_expect(RegRingSeq, 0, "RegRingSeq after a refused write");
  env.read_expect(RegRingMiss, 0, "RegRingMiss after a refused write");
  for (int d = 0; d < 2; d++) begin
    env.read_expect(ring_rtt_addr(d, 0), 0, $sformatf("RegRingRtt %0d last after a refused write", d));
    env.read_expect(ring_rtt_addr(d, 4), 32'hFFFF_FFFF,
                    $sformatf("RegRingRtt %0d minimum after a refused write", d));
    env.read_expect(ring_rtt_addr(d, 8), 0, $sformatf("RegRingRtt %0d maximum after a refused write", d));
  end

  // two short enables as manager, with port 0 and then port 1 as primary
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  env.open_all();
  env.write(RegCtrl, 32'h0000_0005);
  sb.ring_ctrl_allowed[env.sink_name[0]] = 1;
  sb.ring_ctrl_allowed[env.sink_name[1]] = 1;
  ring_enable_window(0, seen, checks_seen);
  ring_enable_window(1, seen, checks_seen);

  // every register is writable again once the engine is off
  env.write(RegCtrl, CtrlReset);
  env.read_expect(RegCtrl, CtrlReset, "RegCtrl bit 2 cleared with the engine off");
  ring_write_expect(RegRingInterval, 200, 200, "RegRingInterval with the engine off");
  ring_write_expect(RegRingInterval, 100, 100, "RegRingInterval restored");
endtask

// Bus accesses placed cycle by cycle. Each one starts at the clock edge the caller has just
// waited for and leaves the bus selected, so the next one follows with no idle cycle. The setup
// edge returned is the value of cycles at that edge.
task automatic bus_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output longint unsigned setup_edge);
  setup_edge = cycles;
  apb_if.psel <= 1'b1;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= write;
  apb_if.paddr <= addr;
  apb_if.pwdata <= write ? wdata : '0;
  apb_if.pstrb <= write ? 4'hF : 4'h0;
  @(posedge clk);
  apb_if.penable <= 1'b1;
  @(posedge clk);
  if (apb_if.pready !== 1'b1 || apb_if.pslverr !== 1'b0)
    tb_error($sformatf("access to 0x%03h at edge %0d: PREADY %b PSLVERR %b", addr, setup_edge,
                       apb_if.pready, apb_if.pslverr));
  rdata = apb_if.prdata;
endtask

task automatic bus_release();
  apb_if.psel <= 1'b0;
  apb_if.penable <= 1'b0;
  apb_if.pwrite <= 1'b0;
endtask

// Frames for the CPU are stored while the bus reads one register back to back. irq_o, sampled
// at every edge, shows the cycle of each store: with cause 0 enabled, a store that moves
// RegRxUsed at edge E sets the cause at E + 1 and irq_o at E + 2. Each read must return the value
// after its setup edge, so a store at the edge that begins its access phase is not seen yet.
// Reads of RegRxUsed and of RegIrqStatus are checked this way.
task automatic reg_read_race(logic [11:0] addr, int frames);
  longint unsigned read_at[$], store_at[$], clear_at[$];
  longint unsigned sample_at[$];
  logic sample[$];
  logic [31:0] value[$];
  logic [31:0] data;
  longint unsigned setup_edge;
  longint unsigned deadline = cycles + 200_000;
  int used_before;
  int rises = 0, cleared = 0, reads_since = 0;
  int late = 0, early = 0;
  bit sampling = 1, sampled = 0;

  env.read(lrs_model_pkg::AddrRxUsed, data);
  used_before = data;
  for (int i = 0; i < frames; i++) void'(env.send(2, lrs_frame::build(StationAddr, station_mac(2), 64)));

  fork
    while (sampling) begin
      @(posedge clk);
      sample.push_back(irq);
      sample_at.push_back(cycles);
      if (sample.size() > 1 && sample[$] === 1'b1 && sample[$-1] === 1'b0) rises++;
    end
    sampled = 1;
  join_none

  @(posedge clk);
  while (cleared < frames && cycles < deadline) begin
    if (rises > cleared && reads_since >= 2) begin
      bus_access(1, lrs_model_pkg::AddrIrqStatus, 32'h1, data, setup_edge);
      clear_at.push_back(setup_edge + 2);
      cleared++;
      reads_since = 0;
      // an idle cycle now and then moves the read grid against the stores
      if ($urandom_range(1)) begin
        bus_release();
        @(posedge clk);
      end
    end else begin
      bus_access(0, addr, 0, data, setup_edge);
      read_at.push_back(setup_edge);
      value.push_back(data);
      if (rises > cleared) reads_since++;
    end
  end
  bus_release();
  repeat (4) @(posedge clk);
  sampling = 0;
  wait (sampled);
  if (cleared < frames) tb_error($sformatf("read race: %0d of %0d stores seen on irq_o", cleared, frames));

  // store edges from irq_o, and the clears seen on irq_o as well
  foreach (sample[i]) begin
    if (i == 0 || sample[i] !== 1'b1 || sample[i-1] !== 1'b0) continue;
    store_at.push_back(sample_at[i] - 3);
  end
  foreach (clear_at[i]) begin
    int at = -1;
    foreach (sample_at[k])
      if (sample_at[k] == clear_at[i] + 1) at = k;
    if (at < 0 || sample[at] !== 1'b1 || sample[at+1] !== 1'b0)
      tb_error($sformatf("read race: irq_o does not fall one cycle after the clear that ends at edge %0d",
                         clear_at[i]));
  end

  foreach (read_at[i]) begin
    int stored = 0;
    bit pending = 0;
    logic [31:0] expected;
    foreach (store_at[j]) begin
      if (store_at[j] <= read_at[i]) stored++;
      if (store_at[j] == read_at[i] + 1) late++;
      if (store_at[j] == read_at[i]) early++;
    end
    // cause 0 is set from the edge after a store until the clear that follows it
    foreach (store_at[j])
      if (store_at[j] + 1 <= read_at[i] && (j >= clear_at.size() || clear_at[j] > read_at[i]))
        pending = 1;
    if (addr == lrs_model_pkg::AddrRxUsed) begin
      expected = used_before + stored;
      if (value[i] !== expected)
        tb_error($sformatf("RegRxUsed read with setup edge %0d gives %0d, expected %0d", read_at[i],
                           value[i], expected));
    end else if (value[i][0] !== pending) begin
      tb_error($sformatf("RegIrqStatus read with setup edge %0d gives bit 0 = %b, expected %b",
                         read_at[i], value[i][0], pending));
    end
  end
  $display("read race on 0x%03h: %0d reads, %0d stores, %0d at the first edge of an access phase, %0d at the first edge of a setup phase",
           addr, read_at.size(), store_at.size(), late, early);
  if (late == 0 || early == 0)
    tb_error($sformatf("read race on 0x%03h: no store fell on the edge that starts an access phase (%0d) or a setup phase (%0d)",
                       addr, late, early));
endtask

// The last beat of a stored frame is taken at an edge H chosen by the testbench, while the bus
// reads one register with setup edges H - 3, H - 1, H + 1 and H + 3. The read whose access phase
// begins at H must still give the old value and the read at H + 1 the new one. No read has its
// setup edge at H, so the check holds whether the register moves at H or one edge later.
task automatic reg_release_race(logic [11:0] addr);
  logic [31:0] value[4];
  longint unsigned setup_edge[4];
  longint unsigned taken_at = 0;
  logic [31:0] step;

  // every beat but the last, one every two cycles
  axis_rx.ready_percent = 0;
  forever begin
    @(negedge clk);
    if (m_axis_if.tvalid === 1'b1 && m_axis_if.tlast === 1'b1 && m_axis_if.tready !== 1'b1) break;
    axis_rx.ready_percent = (m_axis_if.tvalid === 1'b1 && m_axis_if.tready !== 1'b1) ? 100 : 0;
  end

  @(posedge clk);
  fork
    begin
      repeat (2) @(negedge clk);
      axis_rx.ready_percent = 100;
      @(negedge clk);
      axis_rx.ready_percent = 0;
    end
    repeat (8) begin
      @(posedge clk);
      if (m_axis_if.tvalid === 1'b1 && m_axis_if.tready === 1'b1 && m_axis_if.tlast === 1'b1)
        taken_at = cycles;
    end
    for (int i = 0; i < 4; i++) bus_access(0, addr, 0, value[i], setup_edge[i]);
  join
  bus_release();

  if (taken_at != setup_edge[1] + 1) begin
    tb_error($sformatf("release race: last beat taken at edge %0d, planned for %0d", taken_at,
                       setup_edge[1] + 1));
    return;
  end
  step = addr == lrs_model_pkg::AddrRxUsed ? 32'hFFFF_FFFF : 32'h1;
  if (value[1] !== value[0] || value[2] !== value[0] + step || value[3] !== value[2])
    tb_error($sformatf("0x%03h read with setup edges %0d, %0d, %0d and %0d around a frame end at %0d gives %0d %0d %0d %0d, expected a step of %0d between the second and the third",
                       addr, setup_edge[0], setup_edge[1], setup_edge[2], setup_edge[3], taken_at,
                       value[0], value[1], value[2], value[3], $signed(step)));
endtask

// Read and write timing seen from the pins
task automatic test_reg_timing();
  logic [31:0] data;
  longint unsigned setup_edge, write_edge;
  logic irq_after[3];
  start_test(600_000);
  env.open_all();
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFF);
  axis_rx.ready_percent = 0;

  // a read that follows a write on the bus sees the written value
  @(posedge clk);
  for (int i = 0; i < 8; i++) begin
    logic [31:0] pattern = {$urandom};
    bus_access(1, RegMcastLo, pattern, data, setup_edge);
    bus_access(0, RegMcastLo, 0, data, setup_edge);
    if (data !== pattern)
      tb_error($sformatf("RegMcastLo read right after a write of 0x%08h gives 0x%08h", pattern, data));
    model.write_reg(RegMcastLo, pattern);
  end
  bus_release();

  // stores into the CPU ring, read as a page count and as a cause
  env.write(lrs_model_pkg::AddrIrqMask, 32'h1);
  reg_read_race(lrs_model_pkg::AddrRxUsed, 20);
  reg_read_race(lrs_model_pkg::AddrIrqStatus, 20);

  // A mask write takes effect at the end of its access phase, so irq_o, one cycle behind the
  // mask, moves at the edge after it.
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0);
  void'(env.send(2, lrs_frame::build(StationAddr, station_mac(2), 64)));
  for (int polls = 0; polls < 500; polls++) begin
    apb.read_ok(lrs_model_pkg::AddrIrqStatus, data);
    if (data[0] === 1'b1) break;
  end
  if (data[0] !== 1'b1) tb_error("cause 0 not set by a stored frame before the mask checks");
  for (int i = 0; i < 4; i++) begin
    logic [31:0] mask = i % 2 ? 32'h0 : 32'h1;
    @(posedge clk);
    bus_access(1, lrs_model_pkg::AddrIrqMask, mask, data, write_edge);
    bus_release();
    for (int k = 0; k < 3; k++) begin
      @(posedge clk);
      irq_after[k] = irq;
    end
    // samples at write_edge + 3, + 4 and + 5 show irq_o after edges + 2, + 3 and + 4
    if (irq_after[0] !== !mask[0] || irq_after[1] !== mask[0] || irq_after[2] !== mask[0])
      tb_error($sformatf("mask write of %0d ending at edge %0d: irq_o %b %b %b at the next three edges, expected %b %b %b",
                         mask[0], write_edge + 2, irq_after[0], irq_after[1], irq_after[2],
                         !mask[0], mask[0], mask[0]));
    model.write_reg(lrs_model_pkg::AddrIrqMask, mask);
  end

  // frame ends placed on the bus, then the rest of the stored frames leave for the scoreboard
  reg_release_race(lrs_model_pkg::AddrRxUsed);
  reg_release_race(lrs_model_pkg::AddrRxBoundary);
  reg_release_race(lrs_model_pkg::AddrRxUsed);
  axis_rx.ready_percent = 100;
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0);
  wait_quiet();
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFF);
  axis_rx.ready_percent = 70;
  end_test();
endtask

// Traffic in every direction, for the reset tests
task automatic mixed_burst(int frames, int avoid_port = -1);
  for (int i = 0; i < frames; i++)
    for (int p = 0; p < 4; p++) begin
      int to = (p + 1 + i % 3) % 4;
      if (p == avoid_port || to == avoid_port) continue;
      void'(env.send(p, unicast(p, to, 100 + 40 * (i % 5))));
    end
endtask

// Traffic the model does not follow: each frame may show up at any other station, once
task automatic loose_burst(int frames);
  for (int i = 0; i < frames; i++)
    for (int p = 0; p < 4; p++) begin
      lrs_frame frame = unicast(p, (p + 1 + i % 3) % 4, 100 + 40 * (i % 5));
      for (int q = 0; q < 4; q++)
        if (q != p) sb.expect_frame(env.sink_name[q], frame.data, "", 1);
      station[p].send(frame);
    end
endtask

// Core reset alone in mid-traffic, then an APB access and an s_axis frame in the first cycle
task automatic test_core_reset();
  logic [31:0] data;
  bit slverr;
  bytes_t first_cpu = cpu_frame(BroadcastMac, CpuMac, 60);
  lrs_frame first_rmii = lrs_frame::build(BroadcastMac, station_mac(2), 80);
  start_test(2_500_000);
  // A frame in transmission at the core reset ends with the complemented FCS.
  foreach (station[p]) station[p].bad_fcs_allowed = 4;
  foreach (phy[p]) phy[p].pcap.bad_fcs_allowed = 1;
  env.open_all();
  learn_stations();

  // frames around the reset may or may not arrive
  loose_burst(6);
  #(40_000.0);
  fork
    reset_core();
    begin
      wait_cycles(5);
      phy[2].flush(1);
      phy[2].gap_clocks = 0;
    end
  join
  model.reset();

  // APB, s_axis and an RMII frame all start in the first cycle after the release
  first_rmii.gap_clocks = 0;
  fork
    begin
      apb.read(RegId, data, slverr);
      if (slverr || data !== IdValue)
        tb_error($sformatf("first APB read after core reset: 0x%08h, PSLVERR %0b", data, slverr));
    end
    env.cpu_send(first_cpu);
    begin
      void'(env.send(2, first_rmii));
      while (!phy[2].playing) @(posedge clk);
      phy[2].gap_clocks = MinGapClocks;
    end
  join
  env.read_expect(RegPortState, PortStateReset, "RegPortState after core reset");
  env.read_expect(RegCtrl, CtrlReset, "RegCtrl after core reset");
  foreach (phy[p]) phy[p].flush(0);
  wait_quiet();
  env.check_free_cells();

  // whatever the frames in flight did to counters and FDB is cleared before the checked part
  env.clear_counters();
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, CpuMac);
  apb.write_ok(RegFdbFlush, 32'h1F);
  model.flush(5'h1F);
  wait_cycles(2000);
  env.open_all();
  learn_stations();
  mixed_burst(3);
  end_test();
endtask

// Reset of port 1's RMII domain alone while it receives; a frame starts right after the release
task automatic test_rmii_reset();
  lrs_frame long_frame;
  lrs_frame first_frame;
  start_test(2_500_000);
  foreach (station[p]) station[p].bad_fcs_allowed = 2;
  foreach (phy[p]) phy[p].pcap.bad_fcs_allowed = 1;
  env.open_all();
  learn_stations();

  // long frame on port 1, cut by the reset; traffic among the others goes on
  long_frame = lrs_frame::build(BroadcastMac, station_mac(1), 1200);
  station[1].send(long_frame);
  model.mac_cnt[1][lrs_pkg::MAC_CNT_ABORTED]++;
  mixed_burst(4, 1);
  for (int p = 0; p < 4; p++) if (p != 1) void'(env.send(p, unicast(p, 1, 300), 1));
  while (!phy[1].playing) @(posedge clk);
  #(30_000.0);

  rmii_rst_n[1] = 1'b0;
  model.rmii_in_reset[1] = 1;
  phy[1].flush(1);
  repeat (10) @(posedge rmii_ref_clk[1]);
  env.read_expect(RegPortStatus, 32'h0020_0000, "RegPortStatus in RMII reset", 32'h0020_000C);
  repeat (10) @(posedge rmii_ref_clk[1]);
  phy[1].gap_clocks = 0;
  first_frame = lrs_frame::build(BroadcastMac, station_mac(1), 64);
  first_frame.gap_clocks = 0;
  @(posedge rmii_ref_clk[1]);
  rmii_rst_n[1] = 1'b1;
  model.rmii_in_reset[1] = 0;
  // A carrier that rises at the first edge after the release is dropped and not counted, so the
  // model is not told of this frame and the scoreboard flags it if it arrives anywhere.
  station[1].send(first_frame);
  while (!phy[1].playing) @(posedge rmii_ref_clk[1]);
  phy[1].gap_clocks = MinGapClocks;
  wait_quiet();

  void'(env.send(1, unicast(1, 2, 100)));
  mixed_burst(2);
  // port 1 sends and discards around its reset depend on timing
  env.skip_counter[lrs_model_pkg::port_cnt_addr(1, PortCntDiscard)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(1, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(1, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end_test();
endtask

// 64-byte frames at the minimum gap on every port at once, without oversubscription
task automatic test_back_to_back();
  start_test(1_500_000);
  env.open_all();
  learn_stations();
  for (int i = 0; i < 20; i++)
    for (int p = 0; p < 4; p++) begin
      lrs_frame frame = unicast(p, (p + 1) % 4, 64);
      frame.gap_clocks = MinGapClocks;
      if (i % 5 == 4) frame.crs_toggle_nibbles = 2;
      void'(env.send(p, frame));
    end
  end_test();
endtask

// Ring-control frames: client relay through a blocking port, manager consumes, local ports drop
task automatic test_ring_ctrl();
  mac_t origin = 48'h02_00_00_00_77_01;
  bytes_t frame_bytes;
  lrs_frame frame;
  start_test(1_000_000);
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  env.write(RegPortState, 32'h0000_02A5);
  sb.ring_ctrl_allowed[env.sink_name[0]] = 1;
  sb.ring_ctrl_allowed[env.sink_name[1]] = 1;

  // client: relayed 0 to 1 and 1 to 0, both ports Blocking
  for (int i = 0; i < 4; i++) begin
    frame_bytes = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype,
                                                  lrs_ring_pkg::RING_TEST, 16'h8000 + i);
    lrs_model_pkg::add_fcs(frame_bytes);
    void'(env.send(i % 2, lrs_frame::from_bytes(frame_bytes)));
  end
  // own frames are not relayed, local ports drop
  frame_bytes = lrs_model_pkg::build_ring_frame(DefaultGroup, StationAddr, DefaultEtype,
                                                lrs_ring_pkg::RING_TEST, 16'h8010);
  lrs_model_pkg::add_fcs(frame_bytes);
  void'(env.send(0, lrs_frame::from_bytes(frame_bytes)));
  for (int p = 2; p < 4; p++) begin
    frame_bytes = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype,
                                                  lrs_ring_pkg::RING_TEST, 16'(16'h8020 + p));
    lrs_model_pkg::add_fcs(frame_bytes);
    void'(env.send(p, lrs_frame::from_bytes(frame_bytes)));
  end
  wait_quiet();

  // a tagged frame to the group address is data: multicast flood
  env.open_all();
  frame = lrs_frame::build(DefaultGroup, origin, 80, 0, 1, 3'd2, 12'd1, DefaultEtype);
  void'(env.send(2, frame));
  wait_quiet();

  // manager consumes
  env.write(RegCtrl, 32'h5);
  frame_bytes = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype,
                                                lrs_ring_pkg::RING_TEST, 16'h8030);
  lrs_model_pkg::add_fcs(frame_bytes);
  void'(env.send(0, lrs_frame::from_bytes(frame_bytes)));
  end_test();
  if (sb.ring_frames != 0)
    $display("ring_ctrl: %0d ring-control frames from the ring engine ignored", sb.ring_frames);
endtask

// Random mixed traffic among stations and the CPU on learned addresses
task automatic test_random_single();
  mac_t groups[4] = '{48'h01_00_5E_00_00_01, 48'h33_33_00_00_00_01, 48'h01_80_C2_00_00_0E,
                      48'h01_00_5E_12_34_56};
  start_test(3_000_000);
  env.open_all();
  env.write(RegMcastLo, 32'h8000_0000);
  env.write(RegDefaultPrio, {22'd0, 10'($urandom)});
  learn_stations();
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 60));
  wait_quiet();
  fork
    for (int p = 0; p < 4; p++) begin
      automatic int port = p;
      fork
        for (int i = 0; i < 10; i++) begin
          int kind = $urandom_range(9);
          int wire_len = $urandom_range(1000, 64);
          mac_t da;
          bit vlan = $urandom_range(1);
          if (kind < 5) da = station_mac((port + 1 + $urandom_range(2)) % 4);
          else if (kind == 5) da = CpuMac;
          else if (kind == 6) da = BroadcastMac;
          else if (kind == 7) da = groups[$urandom_range(3)];
          else da = random_unicast();
          void'(env.send(port, lrs_frame::build(da, station_mac(port), wire_len, 0, vlan,
                                                3'($urandom_range(7)))));
          phy[port].wait_idle();
        end
      join_none
    end
    for (int i = 0; i < 10; i++) begin
      bytes_t data = cpu_frame(station_mac($urandom_range(3)), CpuMac, $urandom_range(600, 60));
      if (i % 3 == 2) env.cpu_send(data, directed(5'($urandom_range(15)), $urandom_range(3)));
      else env.cpu_send(data);
      wait_cycles($urandom_range(2000, 200));
    end
  join
  wait fork;
  end_test();
endtask

// CPU frames that break the length or keep rules are dropped; good ones around them pass
task automatic test_cpu_tx_errors();
  logic [31:0] words[$];
  logic [3:0] keeps[$];
  bytes_t data;
  start_test(800_000);
  env.open_all();
  learn_stations();
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 14));
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1514));
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1518, 3'd5, 1));
  wait_quiet();
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1515));
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1519, 3'd5, 1));
  data = cpu_frame(BroadcastMac, CpuMac, 60);
  env.cpu_send(data[0:12]);

  // keep 0x5 on the last beat, then a partial keep on a middle beat
  data = cpu_frame(BroadcastMac, CpuMac, 64);
  for (int i = 0; i < 16; i++) begin
    words.push_back({data[4*i+3], data[4*i+2], data[4*i+1], data[4*i]});
    keeps.push_back(4'hF);
  end
  keeps[15] = 4'h5;
  axis_tx.send_beats(words, keeps, 8'h00);
  keeps[15] = 4'hF;
  keeps[7] = 4'h7;
  axis_tx.send_beats(words, keeps, 8'h00);
  model.cpu_tx_err += 2;

  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 100));
  end_test();
endtask

// A CPU that holds m_axis back fills the receive ring, and further frames for it overflow
// while the shared buffer keeps draining
task automatic test_cpu_hold();
  logic [31:0] overflow;
  int sent_to_cpu;
  int seen_before;
  int delivered;
  int fitting = lrs_model_pkg::RxRingPages / lrs_model_pkg::lrs_cpu_rx_model::pages_of(1514);
  start_test(2_500_000);
  env.open_all();
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
  learn_stations();
  env.clear_counters();
  seen_before = sb.seen_count(env.sink_name[4]);

  axis_rx.ready_percent = 0;
  for (int i = 0; i < 6; i++)
    for (int p = 0; p < 4; p++) begin
      void'(env.send(p, lrs_frame::build(StationAddr, station_mac(p), 1518), 1));
      sent_to_cpu++;
    end
  foreach (phy[p]) phy[p].wait_idle();
  wait_cycles(6000);

  // the ring holds what fits, and no cell waits for the CPU
  env.read_expect(lrs_model_pkg::AddrRxUsed, fitting * lrs_model_pkg::lrs_cpu_rx_model::pages_of(1514),
                  "RegRxUsed with the CPU held");
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h5, "RegIrqStatus with the CPU held", 32'h7);
  env.check_free_cells();
  axis_rx.ready_percent = 70;
  wait_quiet();

  apb.read_ok(lrs_model_pkg::AddrCntCpuRxOverflow, overflow);
  delivered = sb.seen_count(env.sink_name[4]) - seen_before;
  if (delivered != fitting)
    tb_error($sformatf("port 4: %0d frames delivered from a held ring, %0d fit", delivered, fitting));
  if (delivered + overflow != sent_to_cpu)
    tb_error($sformatf("port 4: %0d sent, %0d delivered, %0d overflow", sent_to_cpu, delivered,
                       overflow));
  $display("cpu_hold: %0d sent, %0d delivered, %0d overflow", sent_to_cpu, delivered, overflow);
  model.cpu_rx.overflow = overflow;
  model.cpu_rx.irq_status[lrs_model_pkg::IrqCpuRxOverflow] = 1;
  end_test();
endtask

// The two places of a ring-control queue on a client, one for a test frame and one for a frame of
// another type. Relays from port 0 meet port 1 busy with a long data frame, then with long test
// frames and a long link-up report being sent, so they find frames waiting and frames being sent.
task automatic test_ring_queue_limit();
  mac_t origin = 48'h02_00_00_00_77_02;
  lrs_ring_pkg::ring_type_e kinds[$];
  logic [7:0] flag_values[$];
  int lengths[$];
  bit relayed[$];
  int tail_drops[3] = '{2, 2, 1};
  int discards[3] = '{2, 3, 1};
  int cuts[3] = '{0, 2, 0};
  int aborted_before;
  logic [15:0] seq = 16'h8100;
  start_test(1_000_000);
  env.open_all();
  phy[1].pcap.bad_fcs_allowed = 2;

  for (int phase = 0; phase < 3; phase++) begin
    case (phase)
      // behind a data frame: T1 T2 U1 U2 C1 T3, port 1 then sends U1 and T3
      0: begin
        kinds = '{lrs_ring_pkg::RING_TEST, lrs_ring_pkg::RING_TEST, lrs_ring_pkg::RING_LINK_UP,
                  lrs_ring_pkg::RING_LINK_UP, lrs_ring_pkg::RING_TOPO, lrs_ring_pkg::RING_TEST};
        flag_values = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
        lengths = '{60, 60, 60, 60, 60, 60};
        relayed = '{0, 0, 1, 0, 0, 1};
      end
      // while test frames are sent: T0 U1 D1 U2 C1 T1, then T2 once T1 is under way. The link-down
      // report replaces the waiting link-up report and holds its place against U2 and the urgent
      // change, the urgent T1 cuts T0, and the plain T2 cuts T1, so port 1 sends D1 and T2 whole
      1: begin
        kinds = '{lrs_ring_pkg::RING_TEST, lrs_ring_pkg::RING_LINK_UP,
                  lrs_ring_pkg::RING_LINK_DOWN, lrs_ring_pkg::RING_LINK_UP,
                  lrs_ring_pkg::RING_TOPO, lrs_ring_pkg::RING_TEST, lrs_ring_pkg::RING_TEST};
        flag_values = '{8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00};
        lengths = '{1196, 60, 60, 60, 60, 500, 60};
        relayed = '{0, 0, 1, 0, 0, 0, 1};
      end
      // while a long link-up report is sent: an urgent change is a tail drop, because a frame
      // being sent keeps its place, and the test place still works
      default: begin
        kinds = '{lrs_ring_pkg::RING_LINK_UP, lrs_ring_pkg::RING_TOPO, lrs_ring_pkg::RING_TEST,
                  lrs_ring_pkg::RING_TEST};
        flag_values = '{8'h00, 8'h01, 8'h00, 8'h00};
        lengths = '{1196, 60, 60, 60};
        relayed = '{1, 0, 0, 1};
      end
    endcase

    if (phase == 0) begin
      void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 1518)));
      wait (rmii_tx_en[1] === 1'b1);
    end

    aborted_before = station[1].aborted;
    foreach (kinds[i]) begin
      bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype, kinds[i],
                                                     seq);
      seq++;

      // U1 to T1 arrive while T0 is sent, and T1 is received whole about 25 us before T0 ends
      if (phase == 1 && i == 1) wait (rmii_tx_en[1] === 1'b1);

      // After the cut port 1 sends D1 and then T1, both urgent, in arrival order. T2 is sent 8 us
      // after the cut T0 ends, so it arrives while T1 is sent
      if (phase == 1 && i == 6) begin
        wait (rmii_tx_en[1] === 1'b0);
        wait_cycles(512);
      end

      data[lrs_ring_pkg::OffsetFlags] = flag_values[i];
      while (data.size() < lengths[i]) data.push_back(8'h00);
      if (relayed[i]) begin
        sb.expect_frame(env.sink_name[1], lrs_model_pkg::wire_image(data), "ring");
        model.mac_send(1, lengths[i]);
      end
      void'(model.mac_receive(0, lengths[i] + 4, 0, lrs_model_pkg::NoFault));
      lrs_model_pkg::add_fcs(data);
      station[0].send(lrs_frame::from_bytes(data));
    end
    model.port_cnt[1][PortCntTailDrop/4] += tail_drops[phase];
    model.port_cnt[1][PortCntDiscard/4] += discards[phase];
    wait_quiet();

    // a cut frame ends with the complemented FCS
    if (station[1].aborted - aborted_before != cuts[phase])
      tb_error($sformatf("ring queue phase %0d: port 1 sent %0d cut frames, expected %0d", phase,
                         station[1].aborted - aborted_before, cuts[phase]));

    env.read_expect(lrs_model_pkg::port_cnt_addr(1, PortCntTailDrop),
                    model.port_cnt[1][PortCntTailDrop/4],
                    $sformatf(" ring queue phase %0d: port 1 tail drops", phase));
    env.read_expect(lrs_model_pkg::port_cnt_addr(1, PortCntDiscard),
                    model.port_cnt[1][PortCntDiscard/4],
                    $sformatf(" ring queue phase %0d: port 1 discards", phase));
  end
  end_test();
endtask

`include "test_linerate.svh"
`include "tests_fdb.svh"
`include "tests_faults.svh"
`include "tests_cpu.svh"
`include "tests_link_single.svh"

task automatic run_test(string name);
  case (name)
    "linerate": test_linerate();
    "smoke": test_smoke();
    "learn_forward": test_learn_forward();
    "flood": test_flood();
    "filter_source": test_filter_source();
    "blocked_port": test_blocked_port();
    "cpu_delivery": test_cpu_delivery();
    "pcp_priority": test_pcp_priority();
    "mac_errors": test_mac_errors();
    "size_boundaries": test_size_boundaries();
    "learn_full": test_learn_full();
    "buffer_full": test_buffer_full();
    "tail_drop": test_tail_drop();
    "fdb_commands": test_fdb_commands();
    "flush_queued": test_flush_queued();
    "regs": test_regs();
    "reg_timing": test_reg_timing();
    "core_reset": test_core_reset();
    "rmii_reset": test_rmii_reset();
    "back_to_back": test_back_to_back();
    "ring_ctrl": test_ring_ctrl();
    "random_single": test_random_single();
    "cpu_tx_errors": test_cpu_tx_errors();
    "cpu_hold": test_cpu_hold();
    "ring_queue_limit": test_ring_queue_limit();
    "fdb_capacity": test_fdb_capacity();
    "fdb_port_field": test_fdb_port_field();
    "link_frames": test_link_frames();
    "link_silence": test_link_silence();
    "link_errors": test_link_errors();
    "link_flagged": test_link_flagged();
    "link_reset_taken": test_link_reset_taken();
    "link_unflag_busy": test_link_unflag_busy();
    "link_urgent_wait": test_link_urgent_wait();
    "fdb_cpu_traffic": test_fdb_cpu_traffic();
    "learn_two_ports": test_learn_two_ports();
    "mcast_port_down": test_mcast_port_down();
    "reserve_full": test_reserve_full();
    "rmii_reset_each": test_rmii_reset_each();
    "core_reset_first": test_core_reset_first();
    "aging": test_aging();
    "cpu_ring": test_cpu_ring();
    "cpu_irq": test_cpu_irq();
    "cpu_backpressure": test_cpu_backpressure();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
