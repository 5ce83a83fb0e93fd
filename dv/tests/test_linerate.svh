// Line rate on every external port, included in tb_single

localparam int LinerateShortFrames = 2000;
localparam int LinerateLongFrames = 100;
localparam int LinerateMixedFrames = 200;
localparam realtime NominalRefPeriod = 20.0;

// The CPU sends one 64-byte frame every 640 core cycles (10 us), so 100,000 frames/s and
// 67.2 Mbps of line time. Port 3 carries nothing else in that phase.
localparam int CpuFramePeriod = 640;

// Allowance on the egress span for pipeline and clock-crossing jitter, well under one frame
// time at 64 bytes, so a switch that falls behind by one frame in 2,000 still fails
localparam realtime LatencySlack = 3_000.0;

// One stream of frames from a source to a single destination
class linerate_flow;
  int      source;
  int      destination;
  longint  ids[$];
  int      lengths[$];  // on the wire, FCS included
  realtime sent_at[$];  // SFD at the source PHY, or the first s_axis beat
  lrs_frame frames[$];
endclass

// Reference clocks a frame holds the line: preamble, SFD, frame and the minimum gap
function automatic int line_clocks(int wire_len);
  return 4 * (wire_len + 8) + int'(MinGapClocks);
endfunction

// Every error and drop counter reads zero, and every cell is back
task automatic linerate_counters(string phase);
  string kinds[3] = '{"blocked", "tail drop", "discard"};
  env.read_expect(RegCntNoCell, 0, {phase, " no cell"});
  for (int p = 0; p < 5; p++)
    for (int k = 0; k < 3; k++)
      env.read_expect(lrs_model_pkg::port_cnt_addr(p, 4 * k), 0,
                      $sformatf("%s port %0d %s", phase, p, kinds[k]));
  for (int p = 0; p < 4; p++)
    for (int k = lrs_pkg::MAC_CNT_FCS; k <= lrs_pkg::MAC_CNT_UNDERRUN; k++)
      env.read_expect(lrs_model_pkg::mac_cnt_addr(p, k), 0,
                      $sformatf("%s MAC %0d counter %0d", phase, p, k));
  env.check_free_cells();
endtask

// Delivery, order and egress throughput of one flow from the PHY and collector timestamps
function automatic void linerate_measure(string phase, linerate_flow flow, int first_seen);
  int position[longint];
  bit seen[longint];
  lrs_sb_tap tap = env.tap[flow.destination];
  int next = 0;
  int received = 0;
  int misplaced = 0;
  realtime first_time, last_time;
  realtime span_out, span_in, span_line, span_nominal, allowed;
  real rate, target, line_mbps, data_mbps;
  longint unsigned line_bits = 0;
  longint unsigned data_bits = 0;
  int count = flow.ids.size();
  int drops;
  int longest = 0;
  realtime latency_first, latency_last;

  foreach (flow.ids[i]) position[flow.ids[i]] = i;
  for (int k = first_seen; k < tap.ids.size(); k++) begin
    if (!position.exists(tap.ids[k]) || seen.exists(tap.ids[k])) continue;
    seen[tap.ids[k]] = 1;
    if (position[tap.ids[k]] != next) misplaced++;
    if (received == 0) first_time = tap.times[k];
    if (position[tap.ids[k]] == 0) latency_first = tap.times[k] - flow.sent_at[0];
    if (position[tap.ids[k]] == count - 1) latency_last = tap.times[k] - flow.sent_at[count-1];
    last_time = tap.times[k];
    next = position[tap.ids[k]] + 1;
    received++;
  end
  drops = count - received;
  if (drops != 0 || misplaced != 0)
    tb_error($sformatf("%s: flow %0d to %0d sent %0d, received %0d, %0d out of sequence", phase,
                       flow.source, flow.destination, count, received, misplaced));
  if (received < 2 || count < 2) begin
    tb_error($sformatf("%s: flow %0d to %0d too short to measure", phase, flow.source,
                       flow.destination));
    return;
  end

  // the last frame's own line time lies after its SFD, so it is left out of every span
  span_line = 0.0;
  span_nominal = 0.0;
  foreach (flow.lengths[i]) if (flow.lengths[i] > longest) longest = flow.lengths[i];
  for (int i = 0; i < count - 1; i++) begin
    span_nominal += line_clocks(flow.lengths[i]) * NominalRefPeriod;
    if (flow.destination < 4)
      span_line += line_clocks(flow.lengths[i]) * phy[flow.destination].period();
    line_bits += 8 * (flow.lengths[i] + 20);
    data_bits += 8 * flow.lengths[i];
  end
  span_out = last_time - first_time;
  span_in = flow.sent_at[count-1] - flow.sent_at[0];

  // A store-and-forward port sends frame k no earlier than the end of the longest frame up to
  // k has arrived, so mixed sizes stretch the span by up to one long frame.
  allowed = (span_in > span_line ? span_in : span_line) + LatencySlack
            + ((flow.destination < 4) ? 81.0 : 100.0) * (longest - flow.lengths[0]);

  rate = real'(count - 1) / span_out * 1.0e9;
  if (flow.source == lrs_pkg::CpuPort) target = 1.0e9 / (CpuFramePeriod * CorePeriod);
  else target = real'(count - 1) / span_nominal * 1.0e9;
  line_mbps = real'(line_bits) / span_out * 1.0e3;
  data_mbps = real'(data_bits) / span_out * 1.0e3;
  $write("LINERATE phase=%s port=%0d source=%0d frames=%0d rate=%0.0f fps (target %0.0f)", phase,
         flow.destination, flow.source, received, rate, target);
  $display(" line=%0.2f Mbps data=%0.2f Mbps latency=%0.2f..%0.2f us drops=%0d", line_mbps,
           data_mbps, latency_first / 1000.0, latency_last / 1000.0, drops);
  if (span_out > allowed)
    tb_error($sformatf("%s: port %0d took %0.3f us for %0d frames, source and line allow %0.3f us",
                       phase, flow.destination, span_out / 1000.0, count, allowed / 1000.0));
endfunction

// Every station sends frames at the minimum gap to destination[station], and the CPU, if
// cpu_destination is a port, sends 64-byte frames to it at CpuFramePeriod
task automatic linerate_phase(string phase, int destination[4], int frames, int min_len,
                              int max_len, int cpu_destination = -1);
  linerate_flow flows[$];
  int first_seen[5];
  realtime duration = 0.0;

  foreach (first_seen[p]) first_seen[p] = env.tap[p].ids.size();

  // station streams
  for (int p = 0; p < 4; p++) begin
    linerate_flow flow = new();
    mac_t da = (destination[p] == lrs_pkg::CpuPort) ? CpuMac : station_mac(destination[p]);
    flow.source = p;
    flow.destination = destination[p];
    for (int i = 0; i < frames; i++) begin
      lrs_frame frame = lrs_frame::build(da, station_mac(p), $urandom_range(max_len, min_len));
      lrs_decision dec;
      frame.gap_clocks = MinGapClocks;
      dec = env.send(p, frame);
      if (dec.mask != 5'(1 << destination[p]))
        tb_error($sformatf("%s: model sends frame %0d from %0d to mask %05b", phase, frame.uid, p,
                           dec.mask));
      flow.frames.push_back(frame);
      flow.ids.push_back(frame.uid);
      flow.lengths.push_back(frame.size());
      if (p == 0) duration += line_clocks(frame.size()) * NominalRefPeriod;
    end
    flows.push_back(flow);
  end

  // CPU stream, paced by the core clock for as long as the stations send
  if (cpu_destination >= 0) begin
    linerate_flow flow = new();
    longint unsigned start = cycles;
    int count = int'(duration / (CpuFramePeriod * CorePeriod));
    flow.source = lrs_pkg::CpuPort;
    flow.destination = cpu_destination;
    for (int i = 0; i < count; i++) begin
      bytes_t data = cpu_frame(station_mac(cpu_destination), CpuMac, 60);
      lrs_decision dec;
      while (cycles < start + longint'(i) * CpuFramePeriod) @(posedge clk);
      dec = model.cpu_send(data);
      env.expect_decision(lrs_pkg::CpuPort, dec);
      if (dec.mask != 5'(1 << cpu_destination))
        tb_error($sformatf("%s: model sends CPU frame to mask %05b", phase, dec.mask));
      flow.ids.push_back(lrs_model_pkg::frame_id(data));
      flow.lengths.push_back(data.size() + 4);
      flow.sent_at.push_back($realtime);
      axis_tx.send(data);
    end
    flows.push_back(flow);
  end

  foreach (phy[p]) phy[p].wait_idle();
  wait_quiet();

  foreach (flows[f]) begin
    linerate_flow flow = flows[f];
    for (int i = 0; i < flow.frames.size(); i++) flow.sent_at.push_back(flow.frames[i].sfd_time);
    linerate_measure(phase, flow, first_seen[flow.destination]);
  end
  linerate_counters(phase);
endtask

// Unicast at line rate on all four ports under permutations that oversubscribe no port
task automatic test_linerate();
  int ring[4] = '{1, 2, 3, 0};
  int pairs[4] = '{2, 3, 0, 1};
  int cpu_ring[4] = '{1, 2, 0, lrs_pkg::CpuPort};
  start_test(5_000_000);
  env.open_all();
  learn_stations();
  env.cpu_send(cpu_frame(BroadcastMac, CpuMac, 60));
  wait_quiet();

  linerate_phase("ring64", ring, LinerateShortFrames, 64, 64);
  linerate_phase("pairs64", pairs, LinerateShortFrames, 64, 64);
  linerate_phase("ring1518", ring, LinerateLongFrames, 1518, 1518);
  linerate_phase("ring_mixed", ring, LinerateMixedFrames, 64, 1518);

  // Station 3 sends to the CPU over m_axis while the CPU sends to port 3 below line rate,
  // so no egress port carries more than 100 Mbps.
  linerate_phase("cpu64", cpu_ring, LinerateShortFrames, 64, 64, 3);
  end_test();
endtask
