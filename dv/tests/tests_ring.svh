// Tests on the four-switch ring, included in tb_ring

import lrs_model_pkg::bytes_t;

`include "lrs_env.svh"
`include "lrs_ring_checks.svh"

lrs_model_pkg::lrs_ring_model ring;
lrs_model_pkg::lrs_scoreboard sb;
lrs_switch_env env[NumSwitches];
lrs_ring_watch watch;
int station_sent_at_start[NumSwitches][2];

localparam int RingManager = 0;

// Ring model, scoreboard, pin checkers and one environment per switch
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
    env[s].bus = apb[s].lock;
    for (int l = 0; l < 2; l++) station_sent_at_start[s][l] = station[s][l].sent.size();
  end
  watch = new(phy, cable, env);
  watch.manager = RingManager;
  for (int s = 0; s < NumSwitches; s++) begin
    watch.switch_mac[s] = switch_mac(s);
    for (int p = 2; p < 4; p++) watch.station_mac[s][p] = station_mac(s, p);
  end
  max_cycles = cycles + budget;

  // The idle check runs under a process of its own, so that a test's wait fork does not wait
  // for it.
  fork
    begin
      fork
        watch.run_idle_check();
      join_none
    end
  join
endtask

// ring engine set-up and status

// S0 is the manager with port 0 as its primary, S1 to S3 are clients. Every switch gets its
// station address, the protocol registers and a RegPortState that blocks S0.port1, so the ring
// stays closed the same way once the engines are disabled again. The clients are enabled first,
// so the manager's first round finds every relay running. RegRingHold is written 0 unless a test
// asks for a hold: the ring has just been reset, so no old frame of the manager can be on it,
// and with the reset hold every enable would wait 2.4 ms.
task automatic enable_ring_engine(int interval_us = 100, int threshold = 3, int repeats = 3,
                                  int spacing_us = 124, int window_us = 16, int hold_us = 0);
  for (int s = 0; s < NumSwitches; s++) begin
    logic [31:0] ctrl = env[s].model.ctrl;
    ctrl[CtrlRingManager] = (s == RingManager);
    if (env[s].model.ring_engine_on()) env[s].write(RegRingCtrl, 32'h0);
    env[s].write(RegStationLo, switch_mac(s));
    env[s].write(RegStationHi, 32'(switch_mac(s) >> 32));
    env[s].write(RegCtrl, ctrl);
    env[s].write(RegPortState, (s == RingManager) ? 32'h0000_02A6 : 32'h0000_02AA);
    env[s].write(RegRingInterval, interval_us);
    env[s].write(RegRingThreshold, threshold);
    env[s].write(RegRingRepeat, {16'(spacing_us), 16'(repeats)});
    env[s].write(RegRingWindow, window_us);
    env[s].write(RegRingHold, hold_us);
  end
  for (int s = NumSwitches - 1; s >= 0; s--) begin
    env[s].write(RegRingCtrl, 32'h1);
    if (s == RingManager) watch.engine_started($realtime, env[s].model.primary_port());
  end
  if (!watch.polling) fork watch.run_poller(); join_none
endtask

// Stops the poller, then every engine. Ports 0 and 1 go back to RegPortState.
task automatic disable_ring_engines();
  watch.polling = 0;
  for (int s = 0; s < NumSwitches; s++)
    if (env[s].model.ring_engine_on()) env[s].write(RegRingCtrl, 32'h0);
endtask

task automatic ring_status(int sw, output logic [31:0] status);
  env[sw].read(RegRingStatus, status);
endtask

task automatic wait_ring_state(int sw, int state, realtime timeout_ns);
  logic [31:0] status;
  realtime limit = $realtime + timeout_ns;
  ring_status(sw, status);
  while (int'(status[1:0]) != state && $realtime < limit) begin
    #(2_000.0);
    ring_status(sw, status);
  end
  if (int'(status[1:0]) != state)
    tb_error($sformatf("S%0d: ring state %0d after %.1f us, expected %0d (RegRingStatus 0x%08h)",
                       sw, status[1:0], timeout_ns / 1000.0, state, status));
endtask

task automatic ring_counter(int sw, ring_cnt_e counter, output logic [31:0] value);
  env[sw].read(reg_addr_t'(RegRingCntBase + 4 * int'(counter)), value);
endtask

task automatic ring_seq(int sw, output int test_seq, output int topo_seq);
  logic [31:0] value;
  env[sw].read(RegRingSeq, value);
  test_seq = int'(value[RingSeqTest+:RingSeqTestW]);
  topo_seq = int'(value[RingSeqTopo+:RingSeqTopoW]);
endtask

// round trip of direction d: last, minimum and maximum in core cycles
task automatic ring_rtt(int sw, int direction, output logic [31:0] last, output logic [31:0] min,
                        output logic [31:0] max);
  reg_addr_t base = reg_addr_t'(RegRingRttBase + RingRttStride * direction);
  env[sw].read(reg_addr_t'(base + RingRttLast), last);
  env[sw].read(reg_addr_t'(base + RingRttMin), min);
  env[sw].read(reg_addr_t'(base + RingRttMax), max);
endtask

// Cuts cable k in both directions. A negative link delay keeps that end's link up for good.
task automatic cut_ring_cable(int k, realtime link_delay = -1.0);
  watch.cable_cut(k);
  cable[k].cut(link_delay, link_delay);
  if (link_delay >= 0.0)
    fork
      begin
        #(link_delay);
        watch.link_event(k, 1);
        watch.link_event((k + 1) % NumSwitches, 0);
      end
    join_none
endtask

// Raises both links first and carries frames a little later, so that no frame meets a PHY
// whose link is still down
task automatic restore_ring_cable(int k);
  bit was_down = !cable[k].side[0].link || !cable[k].side[1].link;
  cable[k].side[0].set_link(1);
  cable[k].side[1].set_link(1);
  #(100.0);
  cable[k].broken[0] = 0;
  cable[k].broken[1] = 0;
  if (was_down) begin
    watch.link_event(k, 1);
    watch.link_event((k + 1) % NumSwitches, 0);
  end
endtask

// Waits until every frame the scoreboard must see has arrived, then a little longer for copies
task automatic wait_delivered(realtime timeout_ns = 2_000_000.0);
  realtime limit = $realtime + timeout_ns;
  while (sb.outstanding_strict() > 0 && $realtime < limit) #(5_000.0);
  if (sb.outstanding_strict() > 0)
    tb_error($sformatf("%0d expected frames still missing %.1f us on", sb.outstanding_strict(),
                       timeout_ns / 1000.0));
  #(20_000.0);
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

// Drains the ring: no PHY busy and nothing moving for quiet_ns. Ring ports that carry only
// continuity frames count as quiet, and a frame too short to tell keeps the wait going.
task automatic wait_ring_quiet(realtime quiet_ns = 30_000.0);
  realtime idle_since = $realtime;
  bit undecided = 0;
  while ($realtime - idle_since < quiet_ns || undecided) begin
    bit busy = 0;
    #(1_000.0);
    undecided = 0;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 4; p++)
        if (p < 2 && watch != null) begin
          bit unsure;
          busy |= watch.ring_port_busy(s, p, unsure);
          undecided |= unsure;
        end else begin
          busy |= phy[s][p].playing || phy[s][p].pending.size() > 0 ||
                  phy[s][p].vif.tx_en === 1'b1;
        end
    if (watch != null && watch.last_activity_at > idle_since) idle_since = watch.last_activity_at;
    if (busy) idle_since = $realtime;
  end
endtask

// With the ring engines on, the MAC counters are expected from the frames seen at the pins,
// which include the ring-control frames, and the port counters of ports 0 and 1 are not checked
// because ring-control frames also take tail drops and discards there. After a topology change
// no port counter is checked, because blocked, tail-dropped and discarded data frames then
// depend on queue timing that the model does not follow.
task automatic end_test();
  bit engines = watch.ring_mode;
  if (engines) disable_ring_engines();
  wait_ring_quiet();
  if (engines) begin
    longint unsigned count[NumSwitches][4][lrs_pkg::NumMacCnt];
    bit unknown[NumSwitches][4][lrs_pkg::NumMacCnt];
    watch.judge_leaks(1);
    watch.judge_stale();
    watch.pin_counts(count, unknown, station, station_sent_at_start);
    for (int s = 0; s < NumSwitches; s++) begin
      for (int p = 0; p < 4; p++)
        for (int k = 0; k < lrs_pkg::NumMacCnt; k++) begin
          if (k inside {lrs_pkg::MAC_CNT_RX_ER, lrs_pkg::MAC_CNT_OVERFLOW, lrs_pkg::MAC_CNT_UNDERRUN}) continue;
          env[s].model.mac_cnt[p][k] = count[s][p][k];
          if (unknown[s][p][k]) env[s].skip_counter[lrs_model_pkg::mac_cnt_addr(p, k)] = 1;
        end
      for (int p = 0; p < 5; p++)
        for (int k = 0; k < 3; k++)
          if ((p < 2 && k > 0) || sb.change_start.size() > 0)
            env[s].skip_counter[lrs_model_pkg::port_cnt_addr(p, 4 * k)] = 1;
    end
    watch.allow_aborted();
    watch.report();
    foreach (sb.repeated_ids[i]) watch.trace(sb.repeated_ids[i]);
  end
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

// ring targets

bit line_traffic_on;

// Full-size unicast from one station to a station on another switch, back to back at the
// station's line rate: two frames are kept queued in the PHY, which plays them with the minimum
// gap.
task automatic run_line_flow(int from_sw, int from_port, int to_sw, int to_port);
  lrs_rmii_phy source = phy[from_sw][from_port];
  while (line_traffic_on) begin
    if (source.pending.size() < 2)
      inject(from_sw, from_port,
             lrs_frame::build(station_mac(to_sw, to_port), station_mac(from_sw, from_port), 1518));
    else #(10_000.0);
  end
endtask

// Six flows fill both directions of cables 1 to 3, the ring links that carry data while S0.port1
// blocks, and every station port they use, without oversubscribing any of them
task automatic start_line_traffic();
  line_traffic_on = 1;
  fork
    run_line_flow(1, 2, 2, 2);
    run_line_flow(2, 2, 1, 2);
    run_line_flow(2, 3, 3, 2);
    run_line_flow(3, 2, 2, 3);
    run_line_flow(3, 3, 0, 2);
    run_line_flow(0, 2, 3, 3);
  join_none
endtask

// Stops the flows and waits until no data frame has been on any pin for quiet_ns
task automatic stop_line_traffic(realtime quiet_ns = 30_000.0);
  bit busy = 1;
  line_traffic_on = 0;
  while (busy) begin
    #(5_000.0);
    busy = $realtime - watch.last_data_at < quiet_ns;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 2; p < 4; p++) busy |= !phy[s][p].idle();
  end
endtask

// Every station sends a broadcast, which must reach every other station and CPU exactly once
task automatic ring_broadcast_check();
  for (int s = 0; s < NumSwitches; s++)
    for (int l = 0; l < 2; l++) begin
      inject(s, l + 2, lrs_frame::build(BroadcastMac, station_mac(s, l + 2), 128));
      #(3_000.0);
    end
  wait_delivered(500_000.0);
endtask

// Waits until the manager has sent count further test rounds
task automatic wait_test_rounds(int count);
  lrs_wire_record round;
  realtime since = $realtime;
  for (int i = 0; i < count; i++) begin
    wait_ring_frame(RingManager, RING_TEST, 0, 0, since, 25_000_000.0, round);
    if (round == null) return;
    since = round.sfd;
  end
endtask

task automatic wait_ring_frame(int sw, ring_type_e kind, int flag_mask, int flag_value,
                               realtime since, realtime timeout_ns, output lrs_wire_record rec,
                               input int port = -1);
  realtime limit = $realtime + timeout_ns;
  rec = watch.find_ring(sw, kind, flag_mask, flag_value, since, port);
  while (rec == null && $realtime < limit) begin
    #(1_000.0);
    rec = watch.find_ring(sw, kind, flag_mask, flag_value, since, port);
  end
  if (rec == null)
    tb_error($sformatf("no ring-control frame of type %0d from S%0d within %.1f us", kind, sw,
                       timeout_ns / 1000.0));
endtask

// Engines on with P = 100 us and N = 3 on a ring that has learned every station, checked once
// with broadcasts under the engines
task automatic ring_target_setup();
  configure_ring();
  learn_ring();
  enable_ring_engine(100, 3, 3, 124, 16);
  wait_ring_state(RingManager, int'(RING_CLOSED), 10_000.0);
  wait_test_rounds(2);
  ring_broadcast_check();
endtask

// Repairs cable k of an open ring and waits until the manager has closed it and both clients at
// the cable have released their held ports
task automatic repair_ring_cable(int k);
  logic [31:0] status;
  realtime limit;
  restore_ring_cable(k);
  $display("ring: cable %0d repaired at %.1f us", k, $realtime / 1000.0);
  wait_ring_state(RingManager, int'(RING_CLOSED), 2_000_000.0);
  for (int x = 0; x < 2; x++) begin
    int client = (k + x) % NumSwitches;
    limit = $realtime + 1_000_000.0;
    ring_status(client, status);
    while (status[RingStatusHeld+:RingStatusHeldW] != 0 && $realtime < limit) begin
      #(5_000.0);
      ring_status(client, status);
    end
    if (status[RingStatusHeld+:RingStatusHeldW] != 0)
      tb_error($sformatf("S%0d still holds a ring port after the ring closed (0x%08h)", client,
                         status));
  end
  $display("ring: closed again and released by %.1f us", $realtime / 1000.0);
  ring.engine_ports(1);
  ring.set_cable(k, 1, 1);
  ring.flush_ring_ports();
endtask

// First link-down report of an end of cable k that reached the manager between two times, or null
function automatic lrs_wire_record report_at_manager(int k, realtime from, realtime to);
  lrs_wire_record first = null;
  foreach (watch.ring_log[i]) begin
    lrs_wire_record rec = watch.ring_log[i];
    int far_sw, far_port, c, direction;
    if (rec.kind != RING_LINK_DOWN || !rec.good || rec.lost || rec.sfd < from) continue;
    if (rec.origin != switch_mac(k) && rec.origin != switch_mac((k + 1) % NumSwitches)) continue;
    watch.far_end(rec.sw, rec.port, far_sw, far_port, c, direction);
    if (far_sw != RingManager || watch.arrival(rec, 1) > to) continue;
    if (first == null || rec.sfd < first.sfd) first = rec;
  end
  return first;
endfunction

// The manager's opening after a cable cut between two clients. The link indication of both ends
// drops 1.1 ms after the cut, so the cut shows first as the silence of both ends, which then
// report it. The manager opens only at a port known to be Disabled, so every opening must follow
// a link-down report of an end of the cut cable, whether sent at the silence or in answer to a
// locate flag. Full-size frames fill every ring link that carries data. The cut falls at several
// instants across one test interval, on cables 1 and 2 in turn. The figure runs from the cut to
// the SFD at the manager's pins of its first topology change marked open. That frame is urgent
// and is written in the cycle of the decision, so it leaves after at most one MAC transmit FIFO
// and one gap, and the figure bounds the decision time from above.
task automatic test_ring_cut_timing();
  localparam realtime LinkDelay = 1_100_000.0;
  realtime offsets[4] = '{5_000.0, 30_000.0, 55_000.0, 80_000.0};
  realtime worst = 0.0;
  logic [31:0] openings_before, openings;
  start_test(2_000_000);
  ring_target_setup();
  sb.change_lag = 1_000_000.0;
  ring_counter(RingManager, RCNT_OPENED, openings_before);
  start_line_traffic();
  #(300_000.0);

  foreach (offsets[i]) begin
    int k = 1 + i % 2;
    lrs_wire_record round, opened, other, report;
    realtime cut_at, figure;

    // the intact ring under this load must still be closed, or the figure would mean nothing
    ring_counter(RingManager, RCNT_OPENED, openings);
    if (openings != openings_before + 32'(i))
      tb_error($sformatf("ring_cut_timing: %0d openings before cut %0d, expected %0d", openings,
                         i, openings_before + 32'(i)));

    wait_ring_frame(RingManager, RING_TEST, 0, 0, $realtime, 200_000.0, round);
    if (round == null) break;
    if (round.sfd + offsets[i] > $realtime) #(round.sfd + offsets[i] - $realtime);
    sb.change_begin();
    cut_at = $realtime;
    cut_ring_cable(k, LinkDelay);

    wait_ring_frame(RingManager, RING_TOPO, 1 << FlagOpen, 1 << FlagOpen, cut_at, 1_000_000.0,
                    opened);
    if (opened == null) break;
    #(2_000.0);
    other = watch.find_ring(RingManager, RING_TOPO, 1 << FlagOpen, 1 << FlagOpen, cut_at,
                            1 - opened.port);
    if (other != null && other.sfd < opened.sfd) opened = other;
    figure = (opened.sfd - cut_at) / 1000.0;
    if (figure > worst) worst = figure;
    $display("ring_cut_timing: cable %0d cut at %.1f us, %.1f us after test round %0d, opened after %.1f us",
             k, cut_at / 1000.0, (cut_at - round.sfd) / 1000.0, round.seq, figure);
    report = report_at_manager(k, cut_at, opened.sfd);
    if (report == null)
      tb_error($sformatf("ring_cut_timing: the manager opened after the cut of cable %0d with no link-down report of its ends",
                         k));
    else
      $display("ring_cut_timing: a link-down report of S%0d with test sequence %0d, sent %.1f us after the cut, reached the manager before it opened",
               watch.home_of(report.origin), report.seq, (report.sfd - cut_at) / 1000.0);

    wait_ring_state(RingManager, int'(RING_OPEN), 20_000.0);
    ring.engine_ports(0);
    ring.set_cable(k, 0, 1);
    ring.flush_ring_ports();
    #(cut_at + LinkDelay + 20_000.0 - $realtime);
    ring.set_cable(k, 0, 0);
    repair_ring_cable(k);
    #(150_000.0);
  end

  stop_line_traffic();
  sb.change_end();
  ring_broadcast_check();
  $display("FIGURE ring_cut_timing %.1f us", worst);
  if (worst == 0.0 || worst > 320.0)
    tb_error($sformatf("ring_cut_timing: worst opening %.1f us after a cut, limit 320 us", worst));
  end_test();
endtask

// Link-down of a client's ring link (both ends at once) while full-size
// frames are in progress on every ring link that carries data. The ring is healed when the
// manager's secondary forwards and every switch has flushed. At the pins that is the end of the
// first topology change marked open reaching the last switch, since a client flushes once it
// has received it and the manager flushes when it decides to send it. The links are those
// between two clients first, then those from a client to the manager's secondary and primary.
task automatic test_ring_link_down_heal();
  int links[4] = '{1, 2, 0, 3};
  realtime worst = 0.0;
  start_test(1_500_000);
  ring_target_setup();
  sb.change_lag = 1_000_000.0;
  start_line_traffic();
  #(300_000.0);

  foreach (links[i]) begin
    int k = links[i];
    realtime down_at, healed, reached[NumSwitches];
    realtime limit;
    bit all_busy = 0;

    // every loaded ring link mid-frame
    limit = $realtime + 400_000.0;
    while (!all_busy && $realtime < limit) begin
      #(1_000.0);
      all_busy = 1;
      for (int c = 1; c < NumSwitches; c++)
        all_busy &= phy[c][1].vif.tx_en === 1'b1 && phy[(c+1)%NumSwitches][0].vif.tx_en === 1'b1;
    end
    if (!all_busy) tb_error("ring_link_down_heal: the ring links were never all busy at once");

    sb.change_begin();
    down_at = $realtime;
    cut_ring_cable(k, 0.0);

    // topology change marked open from the manager, as it reaches each switch
    limit = $realtime + 1_000_000.0;
    foreach (reached[x]) reached[x] = -1.0;
    while ($realtime < limit) begin
      bit missing = 0;
      #(1_000.0);
      foreach (watch.ring_log[j]) begin
        lrs_wire_record rec = watch.ring_log[j];
        int far_sw, far_port, c, direction;
        if (rec.sfd <= down_at || rec.kind != RING_TOPO || !rec.flags[FlagOpen] || !rec.good ||
            rec.origin != switch_mac(RingManager))
          continue;
        if (rec.sw == RingManager && (reached[RingManager] < 0.0 || rec.sfd < reached[RingManager]))
          reached[RingManager] = rec.sfd;
        watch.far_end(rec.sw, rec.port, far_sw, far_port, c, direction);
        if (rec.lost || far_sw == RingManager) continue;
        if (reached[far_sw] < 0.0 || watch.arrival(rec, 1) < reached[far_sw])
          reached[far_sw] = watch.arrival(rec, 1);
      end
      foreach (reached[x]) missing |= reached[x] < 0.0;
      if (!missing) break;
    end
    healed = 0.0;
    foreach (reached[x]) begin
      if (reached[x] < 0.0) tb_error($sformatf("ring_link_down_heal: no opening reached S%0d", x));
      else if (reached[x] - down_at > healed) healed = reached[x] - down_at;
    end
    healed /= 1000.0;
    if (healed > worst) worst = healed;
    $display("ring_link_down_heal: cable %0d down at %.1f us, opening reached S0 to S3 after %.1f, %.1f, %.1f and %.1f us",
             k, down_at / 1000.0, (reached[0] - down_at) / 1000.0, (reached[1] - down_at) / 1000.0,
             (reached[2] - down_at) / 1000.0, (reached[3] - down_at) / 1000.0);
    if (healed > 200.0) watch.dump_ring(down_at - 10_000.0, down_at + healed * 1000.0);

    wait_ring_state(RingManager, int'(RING_OPEN), 20_000.0);
    ring.engine_ports(0);
    ring.set_cable(k, 0, 0);
    ring.flush_ring_ports();
    #(100_000.0);
    repair_ring_cable(k);
    #(150_000.0);
  end

  stop_line_traffic();
  sb.change_end();
  ring_broadcast_check();
  $display("FIGURE ring_link_down_heal %.1f us", worst);
  if (worst == 0.0 || worst > 200.0)
    tb_error($sformatf("ring_link_down_heal: worst heal %.1f us after a link-down, limit 200 us",
                       worst));
  end_test();
endtask

// receive SFDs at the manager's ring ports, taken from the PHYs as they play each frame
realtime  rtt_rx_sfd[2][$];
lrs_frame rtt_rx_frame[2][$];
bit       rtt_sampling;

task automatic sample_rx_sfd(int port);
  lrs_frame last;
  while (rtt_sampling) begin
    lrs_frame playing = phy[RingManager][port].current;
    #(500.0);
    if (playing != null && playing != last && playing.sfd_time > 0.0 && playing.feed != null) begin
      last = playing;
      rtt_rx_sfd[port].push_back(playing.sfd_time);
      rtt_rx_frame[port].push_back(playing.feed);
    end
  end
endtask

// receive SFD at the manager of its own test frame of one round, on one port
function automatic realtime rtt_arrival(int port, int seq);
  for (int i = 0; i < rtt_rx_frame[port].size(); i++) begin
    lrs_frame frame = rtt_rx_frame[port][i];
    if (frame.size() < 20 || frame.da() != DefaultGroup || frame.sa() != switch_mac(RingManager))
      continue;
    if ((frame.data[OffsetType] & 8'h0F) == 8'(RING_TEST) && int'(get_be(frame.data, OffsetSeq, 2)) == seq)
      return rtt_rx_sfd[port][i];
  end
  return -1.0;
endfunction

// The manager's round trip against the testbench's own: from the SFD of a test frame leaving one
// manager ring port to the SFD of the same frame (by its sequence) arriving at the other, in
// the manager's core cycles. Every cable delay is set in turn, once equal on all cables and once
// different on each, over the harness's PHY clock offsets.
task automatic test_ring_rtt();
  realtime delays[4][NumSwitches] = '{'{50.0, 50.0, 50.0, 50.0},
                                      '{1_000.0, 1_000.0, 1_000.0, 1_000.0},
                                      '{250.0, 4_000.0, 70.0, 12_500.0},
                                      '{9_300.0, 20.0, 2_700.0, 600.0}};
  real core_period = CorePeriod / (1.0 + CorePpm[RingManager] * 1.0e-6);
  real worst = 0.0;
  int samples = 0;
  start_test(800_000);
  configure_ring();
  enable_ring_engine(100, 3, 3, 124, 16);
  wait_ring_state(RingManager, int'(RING_CLOSED), 10_000.0);
  rtt_sampling = 1;
  fork
    sample_rx_sfd(0);
    sample_rx_sfd(1);
  join_none

  foreach (delays[setting]) begin
    for (int k = 0; k < NumSwitches; k++) cable[k].delay = delays[setting][k];
    wait_test_rounds(2);
    for (int n = 0; n < 3; n++) begin
      lrs_wire_record sent[2];
      realtime back[2];
      realtime limit;
      int seq, seq_after, topo;
      logic [31:0] last[2], min, max;
      wait_ring_frame(RingManager, RING_TEST, 0, 0, $realtime, 200_000.0, sent[0], 0);
      if (sent[0] == null) break;
      wait_ring_frame(RingManager, RING_TEST, 0, 0, sent[0].sfd - 20_000.0, 20_000.0, sent[1], 1);
      if (sent[1] == null || sent[1].seq != sent[0].seq) begin
        tb_error($sformatf("ring_rtt: round %0d did not leave on both manager ports", sent[0].seq));
        continue;
      end
      limit = $realtime + 80_000.0;
      do begin
        #(1_000.0);
        back[0] = rtt_arrival(1, sent[0].seq);
        back[1] = rtt_arrival(0, sent[0].seq);
      end while ((back[0] < 0.0 || back[1] < 0.0) && $realtime < limit);
      if (back[0] < 0.0 || back[1] < 0.0) begin
        tb_error($sformatf("ring_rtt: round %0d did not come back in both directions", sent[0].seq));
        continue;
      end
      // the frame ends 5.12 us after its SFD, then the engine takes the return
      #(10_000.0);
      ring_seq(RingManager, seq, topo);
      for (int d = 0; d < 2; d++) ring_rtt(RingManager, d, last[d], min, max);
      ring_seq(RingManager, seq_after, topo);
      if (seq != sent[0].seq || seq_after != seq) begin
        tb_error($sformatf("ring_rtt: round %0d was over before its round trip could be read",
                           sent[0].seq));
        continue;
      end
      for (int d = 0; d < 2; d++) begin
        real measured = (back[d] - sent[d].sfd) / core_period;
        real difference = real'(last[d]) - measured;
        if (difference < 0.0) difference = -difference;
        if (difference > worst) worst = difference;
        samples++;
        $display("ring_rtt: delays %.0f/%.0f/%.0f/%.0f ns, round %0d direction %0d: RegRingRtt %0d cycles, testbench %.2f cycles",
                 delays[setting][0], delays[setting][1], delays[setting][2], delays[setting][3],
                 seq, d, last[d], measured);
        if (difference > 2.0)
          tb_error($sformatf("ring_rtt: direction %0d round %0d reads %0d cycles, testbench %.2f",
                             d, seq, last[d], measured));
      end
    end
  end
  rtt_sampling = 0;
  for (int k = 0; k < NumSwitches; k++) cable[k].delay = 50.0;
  ring_broadcast_check();
  $display("ring_rtt: %0d round trips compared", samples);
  $display("FIGURE ring_rtt %.2f cycles", worst);
  if (samples < 2 * 3 * $size(delays, 1))
    tb_error($sformatf("ring_rtt: %0d round trips compared, %0d wanted", samples,
                       2 * 3 * $size(delays, 1)));
  end_test();
endtask

`include "tests_ring_cases.svh"

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "ring_random": test_ring_random();
    "ring_bit_errors": test_ring_bit_errors();
    "cpu_ring_traffic": test_cpu_ring_traffic();
    "ring_cut_timing": test_ring_cut_timing();
    "ring_link_down_heal": test_ring_link_down_heal();
    "ring_rtt": test_ring_rtt();
    default: run_case_test(name);
  endcase
endtask
