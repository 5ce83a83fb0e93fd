// Ports that fail under a frame, a full buffer and single-domain resets, included in tb_single

// A broadcast from port 0 to ports 1 to 3 loses port 3 while its copy waits there. Cases: 0 link
// drop, 1 RMII reset, 2 Blocking by software, each with port 3 busy with directed CPU frames, and
// 3 an RMII reset while port 3 sends the broadcast itself.
task automatic port_down_case(int kind);
  lrs_frame frame;
  lrs_decision dec;
  logic [31:0] discards_before, discards_after;
  int seen_before = sb.seen_count(env.sink_name[3]);
  int fillers = (kind == 3) ? 0 : 3;
  int delivered;
  int discarded;
  int wire_len = (kind == 3) ? 1500 : 600;

  apb.read_ok(lrs_model_pkg::port_cnt_addr(3, PortCntDiscard), discards_before);
  for (int i = 0; i < fillers; i++)
    env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1000), directed(5'b01000, 0), 1);

  // port 3 is Forwarding when the broadcast is enqueued
  frame = lrs_frame::build(BroadcastMac, station_mac(0), wire_len);
  void'(model.mac_receive(0, wire_len, 0, lrs_model_pkg::NoFault));
  dec = model.forward(0, env.body(frame));
  if (dec.mask[3:1] != 3'b111) tb_error($sformatf("broadcast mask %05b", dec.mask));
  station[0].send(frame);
  phy[0].wait_idle();
  if (kind == 3) #(60_000.0);
  else wait_cycles(200);

  case (kind)
    0: begin
      phy[3].set_link(0);
      model.link_up[3] = 0;
    end
    2: env.write(RegPortState, 32'h0000_026A);
    default: begin
      rmii_rst_n[3] = 1'b0;
      model.rmii_in_reset[3] = 1;
    end
  endcase

  // the queued copy is discarded, and one on the wire is cut by the RMII reset
  if (kind == 3) begin
    dec.mask[3] = 0;
    dec.mask = model.dequeue(dec);
  end else dec.mask = model.dequeue(dec);
  env.expect_decision(0, dec);

  #(20_000.0);
  case (kind)
    0: begin
      phy[3].set_link(1);
      model.link_up[3] = 1;
    end
    2: env.write(RegPortState, 32'h0000_02AA);
    default: begin
      @(posedge rmii_ref_clk[3]);
      rmii_rst_n[3] = 1'b1;
      model.rmii_in_reset[3] = 0;
    end
  endcase
  wait_quiet();
  env.check_free_cells();

  // A filler cut on the wire by a link drop or RMII reset is neither sent nor discarded. The
  // specification does not say whether the cut broadcast of case 3 counts as a discard.
  apb.read_ok(lrs_model_pkg::port_cnt_addr(3, PortCntDiscard), discards_after);
  delivered = sb.seen_count(env.sink_name[3]) - seen_before;
  discarded = discards_after - discards_before;
  if (kind == 3 ? !(discarded inside {0, 1}) :
      kind == 2 || delivered > 0 ? discarded != fillers + 1 - delivered :
      discarded != fillers + 1 && discarded != fillers)
    tb_error($sformatf("port 3 case %0d: %0d fillers, %0d delivered, %0d discarded", kind,
                       fillers, delivered, discarded));
  $display("mcast_port_down case %0d: %0d fillers, %0d delivered, %0d discarded", kind, fillers,
           delivered, discarded);
endtask

task automatic test_mcast_port_down();
  start_test(2_500_000);
  phy[3].strict_tx = 0;
  station[3].bad_fcs_allowed = 4;
  phy[3].pcap.bad_fcs_allowed = 4;
  env.open_all();
  env.write(RegCtrl, 32'h0);
  learn_stations();
  for (int kind = 0; kind < 4; kind++) port_down_case(kind);

  // discards and frames sent on port 3 were accounted for above
  env.skip_counter[lrs_model_pkg::port_cnt_addr(3, PortCntDiscard)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end_test();
endtask

// Ring-control frames still get reserved cells and are relayed while data fills the buffer. The
// CPU ring never holds cells, so the CPU keeps the buffer full with directed frames to ports 2
// and 3, which drain far slower than s_axis fills. A relay counts as made at the reserve when data
// frames were refused for want of a cell while the ring frame was in the switch.
task automatic test_reserve_full();
  mac_t origin = 48'h02_00_00_00_77_05;
  logic [31:0] free_cells;
  logic [31:0] no_cell;
  logic [31:0] refused_before, refused_after;
  int total = 0;
  int delivered;
  int seen_before;
  int least_free = 512;
  int relays_at_reserve = 0;
  bit filling = 1;
  start_test(3_000_000);
  env.open_all();
  sb.ring_ctrl_allowed[env.sink_name[0]] = 1;
  sb.ring_ctrl_allowed[env.sink_name[1]] = 1;
  learn_stations();
  for (int p = 2; p < 4; p++) env.write(lrs_model_pkg::thresh_addr(p, 0), 1023);
  env.clear_counters();
  seen_before = sb.seen_count(env.sink_name[2]) + sb.seen_count(env.sink_name[3]);

  fork
    while (filling) begin
      env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 1514), directed(5'(4 << (total % 2)), 0), 1);
      total++;
    end
    begin
      do begin
        wait_cycles(200);
        apb.read_ok(RegFreeCells, free_cells);
      end while (free_cells > lrs_pkg::ReserveCells + 12);

      // ring-control frames on port 0 while the buffer stays full
      for (int i = 0; i < 6; i++) begin
        bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, origin, DefaultEtype,
                                                       lrs_ring_pkg::RING_TOPO, 16'(16'h9000 + i));
        lrs_decision dec;
        apb.read_ok(RegCntNoCell, refused_before);
        apb.read_ok(RegFreeCells, free_cells);
        if (free_cells < least_free) least_free = free_cells;
        lrs_model_pkg::add_fcs(data);
        dec = env.send(0, lrs_frame::from_bytes(data));
        if (dec.mask != 5'b00010) tb_error($sformatf("model relays ring frame to %05b", dec.mask));
        phy[0].wait_idle();
        #(15_000.0);
        apb.read_ok(RegCntNoCell, refused_after);
        if (refused_after > refused_before) relays_at_reserve++;
      end
      filling = 0;
    end
  join

  // ports 2 and 3 drain the buffer
  wait_quiet();
  apb.read_ok(RegCntNoCell, no_cell);
  delivered = sb.seen_count(env.sink_name[2]) + sb.seen_count(env.sink_name[3]) - seen_before;
  if (no_cell < 10) tb_error($sformatf("only %0d frames truncated, expected at least 10", no_cell));
  if (least_free < lrs_pkg::ReserveCells)
    tb_error($sformatf("data frames took reserved cells: %0d free", least_free));
  if (relays_at_reserve != 6)
    tb_error($sformatf("only %0d of 6 ring frames arrived while data frames were refused",
                       relays_at_reserve));
  if (delivered + no_cell != total)
    tb_error($sformatf("%0d data frames sent, %0d delivered, %0d truncated", total, delivered,
                       no_cell));
  $display("reserve_full: %0d data frames, %0d delivered, %0d truncated, least free %0d, %0d relays at the reserve",
           total, delivered, no_cell, least_free, relays_at_reserve);
  env.skip_counter[RegCntNoCell] = 1;
  for (int p = 2; p < 4; p++) begin
    env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
    env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  end
  end_test();
endtask

// Reset of one RMII domain in mid-traffic, then frames at the first and the third edge after
task automatic rmii_reset_port(int port);
  logic [31:0] in_reset_mask = (32'h1 << (PortStatusDown + port)) | (32'h3 << (2 * port));
  lrs_frame long_frame = lrs_frame::build(BroadcastMac, station_mac(port), 1200);
  lrs_frame early = lrs_frame::build(BroadcastMac, station_mac(port), 64);
  lrs_frame third = lrs_frame::build(BroadcastMac, station_mac(port), 80);

  // a long frame from the port is cut by its reset while the others keep talking
  station[port].send(long_frame);
  model.mac_cnt[port][lrs_pkg::MAC_CNT_ABORTED]++;
  mixed_burst(4, port);
  for (int p = 0; p < 4; p++) if (p != port) void'(env.send(p, unicast(p, port, 300), 1));
  while (!phy[port].playing) @(posedge clk);
  #(30_000.0);
  rmii_rst_n[port] = 1'b0;
  model.rmii_in_reset[port] = 1;
  phy[port].flush(1);
  repeat (10) @(posedge rmii_ref_clk[port]);
  env.read_expect(RegPortStatus, 32'h1 << (PortStatusDown + port),
                  $sformatf("RegPortStatus with port %0d in RMII reset", port), in_reset_mask);
  repeat (10) @(posedge rmii_ref_clk[port]);

  // A carrier that rises at the first edge after the release is dropped and not counted, so the
  // model is not told of this frame and the scoreboard flags it if it arrives anywhere.
  // The PHY takes a queued frame at its next edge. Releasing and queueing 1 ns after an edge
  // keeps the PHY's own edge process out of the race, whatever order the simulator runs them in.
  phy[port].gap_clocks = 0;
  early.gap_clocks = 0;
  @(posedge rmii_ref_clk[port]);
  #(1.0);
  rmii_rst_n[port] = 1'b1;
  model.rmii_in_reset[port] = 0;
  station[port].send(early);
  while (!phy[port].playing) @(posedge rmii_ref_clk[port]);
  phy[port].gap_clocks = MinGapClocks;
  wait_quiet();
  env.read_expect(RegPortStatus, 32'h2 << (2 * port),
                  $sformatf("RegPortStatus after port %0d RMII reset", port), in_reset_mask);

  // second reset on an idle port, with a frame whose carrier is first sampled at the fifth edge
  rmii_rst_n[port] = 1'b0;
  model.rmii_in_reset[port] = 1;
  repeat (20) @(posedge rmii_ref_clk[port]);
  phy[port].gap_clocks = 0;
  third.gap_clocks = 0;
  @(posedge rmii_ref_clk[port]);
  #(1.0);
  rmii_rst_n[port] = 1'b1;
  model.rmii_in_reset[port] = 0;
  repeat (3) @(posedge rmii_ref_clk[port]);
  #(1.0);
  void'(env.send(port, third));
  while (!phy[port].playing) @(posedge rmii_ref_clk[port]);
  phy[port].gap_clocks = MinGapClocks;
  wait_quiet();

  // the port sends again
  void'(env.send((port + 1) % 4, unicast((port + 1) % 4, port, 120)));
  wait_quiet();
  env.skip_counter[lrs_model_pkg::port_cnt_addr(port, PortCntDiscard)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(port, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
endtask

task automatic test_rmii_reset_each();
  start_test(2_500_000);
  foreach (station[p]) station[p].bad_fcs_allowed = 2;
  foreach (phy[p]) begin
    phy[p].pcap.bad_fcs_allowed = 1;
    phy[p].strict_tx = 0;
  end
  // a client's ring engine may report the link changes of ports 0 and 1
  sb.ring_ctrl_allowed[env.sink_name[0]] = 1;
  sb.ring_ctrl_allowed[env.sink_name[1]] = 1;
  env.open_all();
  learn_stations();
  for (int port = 0; port < 4; port++) rmii_reset_port(port);
  mixed_burst(2);
  end_test();
endtask

// Core reset in mid-traffic, then APB, s_axis and RMII all start in the first cycle after it
task automatic test_core_reset_first();
  bytes_t first_cpu = cpu_frame(BroadcastMac, CpuMac, 70);
  lrs_frame first_rmii = lrs_frame::build(BroadcastMac, station_mac(3), 80);
  logic [31:0] words[$];
  logic [3:0] keeps[$];
  logic [31:0] rdata;
  bit slverr;
  int apb_waits = 0;
  int axis_stalls = 0;
  start_test(2_500_000);
  foreach (station[p]) station[p].bad_fcs_allowed = 4;
  foreach (phy[p]) phy[p].pcap.bad_fcs_allowed = 1;
  env.open_all();
  learn_stations();
  for (int i = 0; i < first_cpu.size(); i += 4) begin
    logic [31:0] word = '0;
    logic [3:0] keep = '0;
    for (int k = 0; k < 4 && i + k < first_cpu.size(); k++) begin
      word[8*k+:8] = first_cpu[i+k];
      keep[k] = 1'b1;
    end
    words.push_back(word);
    keeps.push_back(keep);
  end

  // frames around the reset may or may not arrive
  loose_burst(6);
  #(40_000.0);
  rst_n = 1'b0;
  wait_cycles(5);
  phy[3].flush(1);
  phy[3].gap_clocks = 0;
  wait_cycles(25);

  // Release 1 ns after an edge, so no simulator can let that edge see it. The pins driven now
  // are sampled first at the next edge, which ends the first cycle after the reset.
  #(1.0);
  rst_n = 1'b1;
  model.reset();
  first_rmii.gap_clocks = 0;
  fork
    begin
      apb_if.psel <= 1'b1;
      apb_if.penable <= 1'b0;
      apb_if.pwrite <= 1'b0;
      apb_if.paddr <= RegId;
      @(posedge clk);
      apb_if.penable <= 1'b1;
      @(posedge clk);
      while (apb_if.pready !== 1'b1 && apb_waits < 64) begin
        apb_waits++;
        @(posedge clk);
      end
      rdata = apb_if.prdata;
      slverr = apb_if.pslverr;
      apb_if.psel <= 1'b0;
      apb_if.penable <= 1'b0;
      if (apb_waits > 2 || slverr !== 1'b0 || rdata !== IdValue)
        tb_error($sformatf("first APB read after core reset: %0d wait cycles, 0x%08h, PSLVERR %0b",
                           apb_waits, rdata, slverr));
    end
    begin
      lrs_decision dec = model.cpu_send(first_cpu);
      int beat = 0;
      env.expect_decision(4, dec);
      s_axis_if.tvalid <= 1'b1;
      s_axis_if.tdata <= words[0];
      s_axis_if.tkeep <= keeps[0];
      s_axis_if.tlast <= (words.size() == 1);
      s_axis_if.tuser <= '0;
      while (beat < words.size() && axis_stalls < 4000) begin
        @(posedge clk);
        if (s_axis_if.tready === 1'b1) begin
          beat++;
          if (beat < words.size()) begin
            s_axis_if.tdata <= words[beat];
            s_axis_if.tkeep <= keeps[beat];
            s_axis_if.tlast <= (beat == words.size() - 1);
          end else begin
            s_axis_if.tvalid <= 1'b0;
            s_axis_if.tlast <= 1'b0;
          end
        end else if (beat == 0) axis_stalls++;
      end
      if (beat < words.size()) tb_error("s_axis frame offered after core reset never taken");
    end
    begin
      void'(env.send(3, first_rmii));
      while (!phy[3].playing) @(posedge clk);
      phy[3].gap_clocks = MinGapClocks;
    end
  join
  $display("core_reset_first: APB waited %0d cycles, first s_axis beat waited %0d cycles",
           apb_waits, axis_stalls);
  env.read_expect(RegPortState, PortStateReset, "RegPortState after core reset");
  foreach (phy[p]) phy[p].flush(0);
  wait_quiet();
  env.check_free_cells();

  // frames in flight may have been learned or counted, so start the checked part clean
  env.clear_counters();
  apb.write_ok(RegFdbFlush, 32'h1F);
  model.flush(5'h1F);
  wait_cycles(2000);
  env.open_all();
  learn_stations();
  mixed_burst(3);
  end_test();
endtask
