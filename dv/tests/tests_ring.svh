// Tests on the four-switch ring, included in tb_ring

import lrs_model_pkg::bytes_t;

`include "lrs_env.svh"

lrs_model_pkg::lrs_ring_model ring;
lrs_model_pkg::lrs_scoreboard sb;
lrs_switch_env env[NumSwitches];

// Ring model, scoreboard and one environment per switch
task automatic start_test(longint unsigned budget);
  ring = new();
  sb = new("scoreboard");
  for (int s = 0; s < NumSwitches; s++) begin
    lrs_station stations[4];
    lrs_rmii_phy phys[4];
    stations[2] = station[s][0];
    stations[3] = station[s][1];
    for (int p = 0; p < 4; p++) phys[p] = phy[s][p];
    env[s] = new($sformatf("S%0d.", s), ring.sw[s], sb, apb[s], stations, cpu[s], phys,
                 axis_tx[s], axis_rx[s]);
  end
  max_cycles = cycles + budget;
endtask

// All ring ports Forwarding but S0.port1
task automatic configure_ring();
  for (int s = 0; s < NumSwitches; s++) begin
    env[s].write(RegPortState, (s == 0) ? 32'h0000_02A6 : 32'h0000_02AA);
    env[s].write(RegStationLo, switch_mac(s));
    env[s].write(RegStationHi, 32'(switch_mac(s) >> 32));
  end
  wait_cycles(100);
endtask

// Expectations for a frame entering switch s on port src
task automatic inject(int s, int src, lrs_frame frame, bit [7:0] tuser = '0);
  lrs_model_pkg::lrs_delivery out[$];
  bytes_t data = env[s].body(frame);
  int queue = (src == 4 && tuser[0]) ? int'(tuser[7:6]) : env[s].model.data_queue(data, src);
  string key = $sformatf("from S%0d.%0d q%0d", s, src, queue);
  ring.inject(s, src, data, out, tuser);
  foreach (out[i]) begin
    lrs_switch_env target = env[out[i].switch_id];
    if (out[i].port == 4) sb.expect_frame(target.sink_name[4], out[i].data, key);
    else sb.expect_frame(target.sink_name[out[i].port], lrs_model_pkg::wire_image(out[i].data), key);
  end
  if (src == 4) axis_tx[s].send(data, tuser);
  else station[s][src-2].send(frame);
endtask

// Drains the ring: no PHY busy and nothing moving for quiet_ns
task automatic wait_ring_quiet(realtime quiet_ns = 30_000.0);
  realtime idle_since = $realtime;
  while ($realtime - idle_since < quiet_ns) begin
    bit busy = 0;
    #(1_000.0);
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 4; p++)
        busy |= phy[s][p].playing || phy[s][p].pending.size() > 0 ||
                phy[s][p].vif.tx_en === 1'b1;
    if (busy) idle_since = $realtime;
  end
endtask

task automatic end_test();
  wait_ring_quiet();
  if (sb.finish() != 0) tb_error($sformatf("scoreboard reported %0d errors", sb.errors));
  for (int s = 0; s < NumSwitches; s++) env[s].finish_switch();
endtask

// Every station and every CPU sends one broadcast, so all FDBs know every address
task automatic learn_ring();
  for (int s = 0; s < NumSwitches; s++) begin
    for (int l = 0; l < 2; l++)
      inject(s, l + 2, lrs_frame::build(BroadcastMac, station_mac(s, l + 2), 64));
    wait_ring_quiet(5_000.0);
  end
  for (int s = 0; s < NumSwitches; s++) begin
    bytes_t data = lrs_frame::build(BroadcastMac, switch_mac(s) + 48'h10, 64).data;
    inject(s, 4, lrs_frame::from_bytes(data));
    wait_ring_quiet(5_000.0);
  end
  wait_ring_quiet();
endtask

// One broadcast from S2's station on port 2 reaches every other station and CPU exactly once
task automatic test_smoke();
  start_test(1_000_000);
  configure_ring();
  inject(2, 2, lrs_frame::build(BroadcastMac, station_mac(2, 2), 100));
  end_test();
endtask

// Random unicast, broadcast and multicast among all stations and CPUs on learned addresses
task automatic test_ring_random();
  mac_t destinations[$];
  start_test(6_000_000);
  configure_ring();
  for (int s = 0; s < NumSwitches; s++) begin
    destinations.push_back(station_mac(s, 2));
    destinations.push_back(station_mac(s, 3));
    destinations.push_back(switch_mac(s) + 48'h10);
    destinations.push_back(switch_mac(s));
    env[s].write(RegMcastLo, 32'h8000_0000);
  end
  learn_ring();

  for (int s = 0; s < NumSwitches; s++)
    for (int src = 2; src < 5; src++) begin
      automatic int sw = s;
      automatic int port = src;
      fork
        for (int i = 0; i < 8; i++) begin
          int kind = $urandom_range(9);
          mac_t sa = (port == 4) ? switch_mac(sw) + 48'h10 : station_mac(sw, port);
          mac_t da;
          lrs_frame frame;
          if (kind < 6) da = destinations[$urandom_range(destinations.size() - 1)];
          else if (kind == 6) da = BroadcastMac;
          else if (kind == 7) da = 48'h01_00_5E_00_00_01;
          else if (kind == 8) da = 48'h01_00_5E_00_00_22;
          else da = 48'h0A_00_00_00_00_00 | 48'($urandom);
          if (da == sa) da = BroadcastMac;
          frame = lrs_frame::build(da, sa, $urandom_range(600, 64), 0, $urandom_range(1),
                                   3'($urandom_range(7)));
          #($urandom_range(60_000, 15_000) * 1.0);
          inject(sw, port, frame);
        end
      join_none
    end
  wait fork;
  end_test();
endtask

// Bit errors on one ring link: the damaged copy is dropped and counted at the next switch, copies
// on the other side of the break still arrive, and nothing else is lost
task automatic test_ring_bit_errors();
  start_test(3_000_000);
  configure_ring();
  learn_ring();

  // cable 2 from S2.port1 to S3.port0
  for (int i = 0; i < 4; i++) begin
    cable[2].flip_bit(0, 0, 8 * $urandom_range(59));
    ring.corrupt_next[2][0]++;
    inject(2, 2, lrs_frame::build((i % 2) ? BroadcastMac : station_mac(0, 3), station_mac(2, 2),
                                  64 + 100 * i));
    wait_ring_quiet(5_000.0);
  end

  // and from S3.port0 back to S2.port1
  cable[2].flip_bit(1, 0, 8 * 20 + 3);
  ring.corrupt_next[2][1]++;
  inject(0, 3, lrs_frame::build(station_mac(2, 3), station_mac(0, 3), 300));
  wait_ring_quiet(5_000.0);
  inject(0, 3, lrs_frame::build(station_mac(2, 3), station_mac(0, 3), 300));
  end_test();
endtask

// CPU frames to stations and stations to CPUs on every switch, looked up and directed, with
// receive rings of different sizes so that frames wrap in each of them. The load stays well
// below the ring links' rate because the model takes every queue as empty.
task automatic test_cpu_ring_traffic();
  int ring_pages[NumSwitches][3] = '{'{0, 64, 0}, '{8, 24, 20}, '{40, 64, 60}, '{0, 12, 11}};
  start_test(6_000_000);
  configure_ring();
  for (int s = 0; s < NumSwitches; s++) begin
    env[s].write(lrs_model_pkg::AddrRxCtrl, 0);
    env[s].write(lrs_model_pkg::AddrRxStart, ring_pages[s][0]);
    env[s].write(lrs_model_pkg::AddrRxStop, ring_pages[s][1]);
    env[s].write(lrs_model_pkg::AddrRxCurrent, ring_pages[s][2]);
    env[s].write(lrs_model_pkg::AddrRxCtrl, 1);
  end
  learn_ring();

  for (int s = 0; s < NumSwitches; s++) begin
    automatic int sw = s;
    fork
      // looked-up CPU frames to stations and other CPUs, and directed ones
      for (int i = 0; i < 16; i++) begin
        mac_t sa = switch_mac(sw) + 48'h10;
        int target = $urandom_range(NumSwitches - 1);
        mac_t da;
        bit [7:0] tuser = '0;
        case (i % 4)
          0: da = station_mac(target, 2 + i % 2);
          1: da = switch_mac(target);
          2: da = (target == sw) ? BroadcastMac : switch_mac(target) + 48'h10;
          default: begin
            da = station_mac($urandom_range(NumSwitches - 1), 2);
            tuser = {2'($urandom_range(3)), 5'($urandom_range(1, 15)), 1'b1};
          end
        endcase
        #($urandom_range(250_000, 100_000) * 1.0);
        inject(sw, 4, lrs_frame::build(da, sa, $urandom_range(800, 64)), tuser);
      end
      // stations to CPUs, sized to walk the pages
      for (int i = 0; i < 16; i++) begin
        int target = $urandom_range(NumSwitches - 1);
        int port = 2 + i % 2;
        mac_t da = (i % 5 == 4) ? BroadcastMac : switch_mac(target);
        #($urandom_range(250_000, 100_000) * 1.0);
        inject(sw, port, lrs_frame::build(da, station_mac(sw, port), $urandom_range(1000, 64)));
      end
    join_none
  end
  wait fork;
  end_test();
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "ring_random": test_ring_random();
    "ring_bit_errors": test_ring_bit_errors();
    "cpu_ring_traffic": test_cpu_ring_traffic();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
