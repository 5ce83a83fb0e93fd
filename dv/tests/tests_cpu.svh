// CPU receive ring and interrupt tests, included in tests_single.svh

// Frame from station src to the station address that carries len bytes into the ring
function automatic lrs_frame to_cpu(int src, int len, bit group = 0);
  return lrs_frame::build(group ? BroadcastMac : StationAddr, station_mac(src), len + 4);
endfunction

// Frame length that takes the given number of pages, either filling the last page or using one
// byte of it
function automatic int ring_length(int pages, bit fill);
  int length = fill ? lrs_model_pkg::RxPageBytes * pages - lrs_model_pkg::RxHeaderBytes
                    : lrs_model_pkg::RxPageBytes * (pages - 1) - lrs_model_pkg::RxHeaderBytes + 1;
  if (length < 60) length = 60;
  if (length > 1514) length = 1514;
  return length;
endfunction

task automatic cpu_station_address();
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
endtask

// Stops the ring, sets its pages and starts it again
task automatic ring_setup(int start_page, int stop_page, int current);
  env.write(lrs_model_pkg::AddrRxCtrl, 0);
  env.write(lrs_model_pkg::AddrRxStart, start_page);
  env.write(lrs_model_pkg::AddrRxStop, stop_page);
  env.write(lrs_model_pkg::AddrRxCurrent, current);
  env.write(lrs_model_pkg::AddrRxCtrl, 1);
  env.check_cpu_rx();
endtask

// A write that the running ring must refuse, checked against the model's own rule
task automatic refused_write(logic [11:0] addr, logic [31:0] data, string what);
  bit slverr;
  logic [31:0] value_before, value_after;
  apb.read_ok(addr, value_before);
  apb.write(addr, data, slverr);
  model.write_reg(addr, data);
  if (!model.write_refused) tb_error($sformatf("model accepts the write of %s", what));
  if (!slverr) tb_error($sformatf("write of %s while the ring runs without PSLVERR", what));
  apb.read_ok(addr, value_after);
  if (value_after !== value_before)
    tb_error($sformatf("write of %s while the ring runs changed it from 0x%0h to 0x%0h", what,
                       value_before, value_after));
endtask

// One frame while the CPU reads nothing, placed by the model as it reaches the ring
task automatic held_frame(int len, bit group = 0);
  model.cpu_rx.place_at_dequeue = 1;
  void'(env.send(2, to_cpu(2, len, group)));
  model.cpu_rx.place_at_dequeue = 0;
  phy[2].wait_idle();
  wait_cycles(3000);
endtask

// Frame starts on every page of the full ring and of a small one, a frame that exactly fills
// the ring, overflow and recovery, and stop and start
task automatic test_cpu_ring();
  start_test(3_000_000);
  env.open_all();
  cpu_station_address();
  learn_stations();

  // one-page frames walk every page of the full ring and wrap from 63 to 0
  for (int i = 0; i < lrs_model_pkg::RxRingPages + 3; i++)
    void'(env.send(2, to_cpu(2, $urandom_range(252, 60), i % 5 == 3)));
  wait_quiet();
  env.check_cpu_rx();

  // the same on pages 8 to 23, starting near the top, then frames of two to six pages so that
  // frames also straddle the wrap
  ring_setup(8, 24, 20);
  for (int i = 0; i < 17; i++) void'(env.send(3, to_cpu(3, $urandom_range(252, 60), i % 4 == 1)));
  for (int i = 0; i < 30; i++) begin
    int pages = 2 + i % 5;
    void'(env.send(3, to_cpu(3, ring_length(pages, i % 3 == 0), i % 7 == 2)));
  end
  wait_quiet();
  env.check_cpu_rx();

  // with the CPU held: 6 + 6 pages, a 5-page frame that overflows, a 4-page frame that exactly
  // fills the ring, and a one-page frame that overflows
  axis_rx.ready_percent = 0;
  held_frame(1514);
  held_frame(1514);
  held_frame(ring_length(5, 0));
  env.read_expect(lrs_model_pkg::AddrCntCpuRxOverflow, 1, "overflow count after a 5-page frame");
  held_frame(ring_length(4, 1), 1);
  env.read_expect(lrs_model_pkg::AddrRxUsed, 16, "RegRxUsed of a full ring");
  held_frame(60);
  if (model.cpu_rx.overflow != 2 || model.cpu_rx.used != 16)
    tb_error($sformatf("model: %0d overflows, %0d pages used", model.cpu_rx.overflow,
                       model.cpu_rx.used));
  env.check_counters();
  env.check_cpu_rx();
  env.check_free_cells();

  // the CPU reads again and the ring takes frames again
  axis_rx.ready_percent = 70;
  wait_quiet();
  for (int i = 0; i < 4; i++) void'(env.send(0, to_cpu(0, 700)));
  wait_quiet();
  env.check_cpu_rx();

  // a running ring refuses pointer writes
  refused_write(lrs_model_pkg::AddrRxStart, 2, "RegRxStart");
  refused_write(lrs_model_pkg::AddrRxStop, 40, "RegRxStop");
  refused_write(lrs_model_pkg::AddrRxCurrent, 9, "RegRxCurrent");

  // stopped: frames for the CPU are dropped and counted, other destinations still get them
  env.write(lrs_model_pkg::AddrRxCtrl, 0);
  for (int i = 0; i < 3; i++) void'(env.send(1, to_cpu(1, 200)));
  void'(env.send(1, to_cpu(1, 200, 1)));
  wait_quiet();
  if (model.cpu_rx.dropped != 4) tb_error($sformatf("model drops %0d frames", model.cpu_rx.dropped));
  env.check_counters();

  // restart with a new current page, which empties the ring there
  env.write(lrs_model_pkg::AddrRxCurrent, 13);
  env.write(lrs_model_pkg::AddrRxCtrl, 1);
  env.check_cpu_rx();
  for (int i = 0; i < 3; i++) void'(env.send(1, to_cpu(1, 300)));
  wait_quiet();
  env.check_cpu_rx();

  // a ring whose stop page is not above its start page takes nothing
  ring_setup(30, 30, 30);
  held_frame(100);
  wait_quiet();
  ring_setup(0, 64, 5);
  void'(env.send(2, to_cpu(2, 100)));
  end_test();
endtask

// Interrupt causes 0, 1, 2 and 7, the mask, irq_o and write-one-to-clear
task automatic test_cpu_irq();
  logic [31:0] data;
  start_test(1_500_000);
  env.open_all();
  cpu_station_address();
  wait_cycles(100);
  if (irq !== 1'b0) tb_error("irq_o high after reset");

  // link changes of the reset itself are cleared first
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFF);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 0, "RegIrqStatus after clearing all");

  // frame stored, masked and unmasked
  void'(env.send(2, to_cpu(2, 100)));
  wait_quiet();
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h01, "RegIrqStatus after a stored frame");
  if (irq !== 1'b0) tb_error("irq_o high with every cause masked");
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_00FE);
  wait_cycles(4);
  if (irq !== 1'b0) tb_error("irq_o high with cause 0 masked");
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_0001);
  wait_cycles(4);
  if (irq !== 1'b1) tb_error("irq_o low with cause 0 set and enabled");

  // writing zeros or the other bits clears nothing
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h0000_0000);
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFFFF_FFFE);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h01, "RegIrqStatus after clearing other bits");
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h0000_0001);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h00, "RegIrqStatus after clearing bit 0");
  wait_cycles(4);
  if (irq !== 1'b0) tb_error("irq_o high after its cause was cleared");

  // CPU transmit error
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_0002);
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1515));
  wait_quiet();
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h02, "RegIrqStatus after a CPU transmit error");
  if (irq !== 1'b1) tb_error("irq_o low after a CPU transmit error");
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h02);

  // overflow, from a ring with no pages
  ring_setup(10, 10, 10);
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_0004);
  model.cpu_rx.place_at_dequeue = 1;
  void'(env.send(2, to_cpu(2, 100)));
  model.cpu_rx.place_at_dequeue = 0;
  wait_quiet();
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h04, "RegIrqStatus after an overflow");
  env.read_expect(lrs_model_pkg::AddrCntCpuRxOverflow, 1, "overflow count");
  if (irq !== 1'b1) tb_error("irq_o low after an overflow");
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h04);
  ring_setup(0, 64, 0);

  // link down and up on port 1, each seen
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_0080);
  phy[1].set_link(0);
  model.link_up[1] = 0;
  wait_cycles(200);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h80, "RegIrqStatus after link down");
  if (irq !== 1'b1) tb_error("irq_o low after a link change");
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h80);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h00, "RegIrqStatus after clearing bit 7");
  phy[1].set_link(1);
  model.link_up[1] = 1;
  wait_cycles(200);
  env.read_expect(lrs_model_pkg::AddrIrqStatus, 32'h80, "RegIrqStatus after link up");
  env.write(lrs_model_pkg::AddrIrqStatus, 32'h80);
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_00FF);
  env.read_expect(lrs_model_pkg::AddrIrqMask, 32'hFF, "RegIrqMask");

  irq_clear_race();
  env.write(lrs_model_pkg::AddrIrqStatus, 32'hFF);
  end_test();
endtask

// Clears of cause 0 while frames are stored. The loop clears, reads the status and reads the
// current page, and the cycle of each store is found from its m_axis end through the delay from
// store to end of frame, which the current-page reads pin down. After each clear the status must
// show exactly the stores from the clear's own cycle up to the cycle before the read, so a store in
// the cycle of a clear must stay set.
task automatic irq_clear_race();
  localparam int Frames = 300;
  longint unsigned frame_end[$];
  longint unsigned clear_at[$], status_at[$], current_at[$];
  logic [31:0] status[$], current[$];
  longint delay_low = -1_000_000, delay_high = 1_000_000;
  int stored_before = 0;
  int frames_seen = axis_rx.frames.size();
  int same_cycle = 0, checked = 0, unclear = 0;
  int first = 0;
  bit fitted = 0;
  bit sending = 1;
  logic [31:0] data;

  // A read returns the value of its setup-phase cycle, one cycle before the access completes, so
  // each read is stamped with that cycle.
  env.write(lrs_model_pkg::AddrIrqMask, 32'h0000_0001);
  axis_rx.ready_percent = 100;
  apb.read_ok(lrs_model_pkg::AddrRxCurrent, data);
  current.push_back(data);
  current_at.push_back(cycles - 1);

  fork begin
  fork
    begin
      for (int i = 0; i < Frames; i++) begin
        lrs_frame frame = to_cpu(2, 60);
        frame.gap_clocks = MinGapClocks + $urandom_range(40);
        void'(env.send(2, frame));
      end
      phy[2].wait_idle();
      wait_cycles(2000);
      sending = 0;
    end
    forever begin
      @(negedge clk);
      while (axis_rx.frames.size() > frames_seen) begin
        frame_end.push_back(cycles - 1);
        frames_seen++;
      end
    end
    while (sending) begin
      apb.write_ok(lrs_model_pkg::AddrIrqStatus, 32'h1);
      clear_at.push_back(cycles);
      apb.read_ok(lrs_model_pkg::AddrIrqStatus, data);
      status.push_back(data);
      status_at.push_back(cycles - 1);
      apb.read_ok(lrs_model_pkg::AddrRxCurrent, data);
      current.push_back(data);
      current_at.push_back(cycles - 1);
    end
  join_any
  disable fork;
  end join

  // Delay from store to frame end. A store that moves the current page between two reads lies
  // in the cycles from the earlier read up to the one before the later read.
  for (int i = 1; i < current.size(); i++) begin
    int moved = (current[i] - current[i-1]) & 8'h3F;
    if (moved > 1) tb_error($sformatf("current page moved by %0d within one loop", moved));
    if (moved == 1 && stored_before < frame_end.size()) begin
      longint low = longint'(frame_end[stored_before]) - longint'(current_at[i]) + 1;
      longint high = longint'(frame_end[stored_before]) - longint'(current_at[i-1]);
      if (low > delay_low) delay_low = low;
      if (high < delay_high) delay_high = high;
    end
    stored_before += moved;
  end
  if (stored_before != Frames || frame_end.size() != Frames)
    tb_error($sformatf("clear race: %0d stores seen on the current page, %0d frames on m_axis, %0d sent",
                       stored_before, frame_end.size(), Frames));
  if (delay_low > delay_high) begin
    tb_error($sformatf("clear race: store-to-end delay not constant (%0d to %0d)", delay_low,
                       delay_high));
    return;
  end

  // The cause may be set some cycles after the current page moves. That lag is found as the one
  // under which every status read agrees. A design that dropped a cause set in the cycle of a
  // clear would shift only the lower end of the window, so no lag would fit.
  for (int lag = 0; lag < 4 && !fitted; lag++) begin
    int mismatches = 0;
    checked = 0;
    unclear = 0;
    same_cycle = 0;
    first = 0;
    foreach (clear_at[i]) begin
      bit expect_set[2] = '{0, 0};
      bit any_same = 0;
      while (first < frame_end.size() &&
             longint'(frame_end[first]) < longint'(clear_at[i]) + delay_low - lag)
        first++;
      for (longint delay = delay_low - lag; delay <= delay_high - lag; delay++) begin
        bit set = 0;
        for (int j = first; j < frame_end.size(); j++) begin
          longint cause = longint'(frame_end[j]) - delay;
          if (cause > longint'(status_at[i])) break;
          if (cause >= longint'(clear_at[i]) && cause < longint'(status_at[i])) set = 1;
          if (cause == longint'(clear_at[i]) && delay_low == delay_high) any_same = 1;
        end
        expect_set[set] = 1;
      end
      if (expect_set[0] && expect_set[1]) begin
        unclear++;
        continue;
      end
      checked++;
      if (any_same && status[i][0] === 1'b1) same_cycle++;
      if (status[i][0] !== expect_set[1]) begin
        mismatches++;
        if (lag == 3 && mismatches <= 10)
          tb_error($sformatf("clear race: clear at cycle %0d, status read at %0d, bit 0 reads %0b, expected %0b%s",
                             clear_at[i], status_at[i], status[i][0], expect_set[1],
                             any_same ? " (cause set in the cycle of the clear)" : ""));
      end
    end
    if (mismatches == 0) begin
      fitted = 1;
      $display("cpu_irq: %0d clears checked, %0d undecided, store-to-end delay %0d..%0d cycles, cause set %0d cycles after the current page moves, %0d causes set in the cycle of a clear and kept",
               checked, unclear, delay_low, delay_high, lag, same_cycle);
    end else if (lag == 3) begin
      tb_error($sformatf("clear race: no lag from 0 to 3 cycles explains the status reads (%0d of %0d disagree at 3)",
                         mismatches, checked));
    end
  end
  if (same_cycle == 0) tb_error("clear race: no cause was set in the cycle of a clear");
  axis_rx.ready_percent = 70;
endtask

// The CPU takes nothing for a long time while the four stations run at line rate among
// themselves: station traffic is complete, the ring overflows and counts, and nothing stalls
task automatic test_cpu_backpressure();
  int destination[4] = '{1, 2, 3, 0};
  int cpu_frames = 0;
  int pages = lrs_model_pkg::lrs_cpu_rx_model::pages_of(1000);
  int fitting = lrs_model_pkg::RxRingPages / pages;
  int seen_before;
  int delivered;
  logic [31:0] overflow;
  start_test(4_000_000);
  env.open_all();
  cpu_station_address();
  learn_stations();
  env.clear_counters();
  seen_before = sb.seen_count(env.sink_name[4]);
  axis_rx.ready_percent = 0;

  // every fourth frame of station p goes to the CPU, the rest to its neighbour
  for (int i = 0; i < 300; i++)
    for (int p = 0; p < 4; p++) begin
      lrs_frame frame;
      if (i % 4 == 3) begin
        frame = to_cpu(p, 1000);
        cpu_frames++;
        frame.gap_clocks = MinGapClocks;
        void'(env.send(p, frame, 1));
      end else begin
        frame = unicast(p, destination[p], $urandom_range(1518, 64));
        frame.gap_clocks = MinGapClocks;
        void'(env.send(p, frame));
      end
    end
  foreach (phy[p]) phy[p].wait_idle();
  wait_cycles(5000);

  // only the ring waits for the CPU
  env.check_free_cells();
  env.read_expect(lrs_model_pkg::AddrRxUsed, fitting * pages, "RegRxUsed with the CPU held");
  apb.read_ok(lrs_model_pkg::AddrCntCpuRxOverflow, overflow);
  axis_rx.ready_percent = 70;
  wait_quiet();

  delivered = sb.seen_count(env.sink_name[4]) - seen_before;
  if (delivered != fitting || delivered + overflow != cpu_frames)
    tb_error($sformatf("CPU: %0d frames sent, %0d delivered, %0d overflow, %0d fit", cpu_frames,
                       delivered, overflow, fitting));
  $display("cpu_backpressure: %0d CPU frames, %0d delivered, %0d overflow", cpu_frames, delivered,
           overflow);
  model.cpu_rx.overflow = overflow;
  model.cpu_rx.irq_status[lrs_model_pkg::IrqCpuRxOverflow] = 1;
  end_test();
endtask
