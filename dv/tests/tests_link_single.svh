// Link continuity of the ring ports on one switch, included in tb_single

localparam int LinkSilentBit = 7;
localparam real LinkFeedUs = 10.0;
localparam mac_t NeighbourMac[2] = '{48'h02_00_00_00_4E_00, 48'h02_00_00_00_4E_01};
localparam mac_t ForeignMac = 48'h02_00_00_00_4F_00;

// Every frame a PHY decoded from the switch, with the time its TX_EN fell
class link_frame_log extends lrs_frame_sink;
  lrs_frame frames[$];
  realtime  ends[$];

  virtual function void put(lrs_frame frame);
    frames.push_back(frame);
    ends.push_back($realtime);
  endfunction

  function void clear();
    frames.delete();
    ends.delete();
  endfunction
endclass

link_frame_log link_log[4];
bit link_feed[2];
int link_fed[2];

function automatic bit link_is_ring(lrs_frame frame);
  return frame.size() >= 21 && get_mac(frame.data, 0) == DefaultGroup &&
         get_be(frame.data, 12, 2) == 64'(DefaultEtype);
endfunction

function automatic bit link_is_check(lrs_frame frame);
  return link_is_ring(frame) && frame.data[14][3:0] == 4'(LinkCheckType);
endfunction

function automatic int link_kind(lrs_frame frame);
  return link_is_ring(frame) ? int'(frame.data[14][3:0]) : 0;
endfunction

// Continuity frame as the neighbour of ring port `port` would send it from its own ring port
function automatic lrs_frame link_neighbour_frame(int port);
  bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, NeighbourMac[port], DefaultEtype,
                                                 lrs_ring_pkg::RING_TEST, 16'h0000);
  data[14] = 8'(LinkCheckType);
  data[20] = 8'(1 - port);
  lrs_model_pkg::add_fcs(data);
  return lrs_frame::from_bytes(data);
endfunction

// The same frame from a neighbour that hears nothing
function automatic lrs_frame link_flagged_frame(int port);
  bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, NeighbourMac[port], DefaultEtype,
                                                 lrs_ring_pkg::RING_TEST, 16'h0000);
  data[14] = 8'(LinkCheckType);
  data[15] = 8'h01;
  data[20] = 8'(1 - port);
  lrs_model_pkg::add_fcs(data);
  return lrs_frame::from_bytes(data);
endfunction

// The same frame with a wrong FCS, or with the complemented FCS of a sender's abort
function automatic lrs_frame link_damaged_frame(int port, bit abort);
  lrs_frame frame = link_neighbour_frame(port);
  int last = frame.size() - 1;
  if (abort) for (int i = last - 3; i <= last; i++) frame.data[i] = ~frame.data[i];
  else frame.data[last] ^= 8'h01;
  return frame;
endfunction

// Plays one frame toward the switch and returns once its end has passed the pins
task automatic link_play(int port, lrs_frame frame);
  phy[port].put(frame);
  phy[port].wait_idle();
  while (!phy[port].idle()) #(20.0);
endtask

// The neighbours of both ring ports send a continuity frame every 10 us while link_feed is set
task automatic link_feeder(int port);
  forever begin
    if (link_feed[port] && phy[port].idle()) begin
      phy[port].put(link_neighbour_frame(port));
      link_fed[port]++;
    end
    #(LinkFeedUs * 1_000.0);
  end
endtask

task automatic link_start(bit feed0, bit feed1);
  for (int p = 0; p < 4; p++) begin
    link_log[p] = new();
    phy[p].sinks.push_back(link_log[p]);
  end
  link_feed = '{feed0, feed1};
  fork
    link_feeder(0);
    link_feeder(1);
  join_none
  sb.ring_ctrl_allowed[env.sink_name[0]] = 1;
  sb.ring_ctrl_allowed[env.sink_name[1]] = 1;
  env.write(RegStationLo, StationAddr[31:0]);
  env.write(RegStationHi, 32'(StationAddr[47:32]));
endtask

// Continuity frames and the neighbours' frames are outside the model, so the MAC counters and
// the discard and tail-drop counters of the ring ports are left out of the final comparison.
// The blocked counters are checked as the model has them.
task automatic link_end();
  env.write(RegRingCtrl, 32'h0);
  link_feed = '{0, 0};
  for (int p = 0; p < 2; p++) begin
    for (int k = 0; k < lrs_pkg::NumMacCnt; k++)
      env.skip_counter[lrs_model_pkg::mac_cnt_addr(p, k)] = 1;
    env.skip_counter[lrs_model_pkg::port_cnt_addr(p, PortCntTailDrop)] = 1;
    env.skip_counter[lrs_model_pkg::port_cnt_addr(p, PortCntDiscard)] = 1;
  end
  end_test();
endtask

task automatic link_enable(bit manager, int hold_us);
  logic [31:0] ctrl = model.ctrl;
  ctrl[CtrlRingManager] = manager;
  env.write(RegCtrl, ctrl);
  env.write(RegRingHold, hold_us);
  env.write(RegRingCtrl, 32'h1);
endtask

// Polls RegRingStatus until the masked bits equal value. Returns the time of the read that saw
// it, or -1 once limit_us has passed.
task automatic link_wait_status(logic [31:0] mask, logic [31:0] value, real limit_us,
                                output realtime at);
  logic [31:0] data;
  realtime limit = $realtime + limit_us * 1_000.0;
  at = -1.0;
  do begin
    apb.read_ok(RegRingStatus, data);
    if ((data & mask) == value) begin
      at = $realtime;
      return;
    end
  end while ($realtime < limit);
endtask

task automatic link_expect_status(logic [31:0] mask, logic [31:0] value, string what);
  env.read_expect(RegRingStatus, value, what, mask);
endtask

// Byte for byte layout of a continuity frame from ring port `port`, which carries the switch's
// topology-change sequence in bytes 16 and 17
function automatic void link_check_layout(int port, lrs_frame frame, string when,
                                          logic [7:0] flags = 8'h00, logic [15:0] topo = '0);
  string fault = "";
  if (frame.size() != 64) fault = $sformatf("%0d bytes", frame.size());
  else if (!frame.fcs_ok()) fault = "bad FCS";
  else if (get_mac(frame.data, 6) != StationAddr)
    fault = $sformatf("origin %012h", get_mac(frame.data, 6));
  else if (frame.data[15] != flags)
    fault = $sformatf("flags 0x%02h, expected 0x%02h", frame.data[15], flags);
  else if (frame.data[20] != 8'(port)) fault = $sformatf("byte 20 is %0d", frame.data[20]);
  else if (get_be(frame.data, 16, 2) != 64'(topo))
    fault = $sformatf("topology-change sequence %0d, expected %0d", get_be(frame.data, 16, 2), topo);
  else
    for (int i = 18; i < 60; i++)
      if (i != 20 && frame.data[i] != 8'h00) begin
        fault = $sformatf("byte %0d is 0x%02h", i, frame.data[i]);
        break;
      end
  if (fault != "") tb_error($sformatf("%s: continuity frame on port %0d: %s", when, port, fault));
endfunction

// Frames of port `port` in a window: every continuity frame is laid out as specified and starts
// at least 9 us after the SFD of the frame before it, and no idle gap at the pins, from the end
// of one frame to the SFD of the next, is longer than 12 us. The 10 us send count ends after 9
// to 10 us, counted from the last word handed to the MAC, which is handed over before the frame
// ends at the pins and not before its SFD. We allow 2 us from a handover to the SFD at the pins.
// Returns the number of continuity frames.
function automatic int link_check_window(int port, realtime from, realtime till, string when);
  int checks = 0;
  int previous = -1;
  real least_spacing_us = 1.0e9;
  real most_idle_us = 0.0;
  for (int i = 0; i < link_log[port].frames.size(); i++) begin
    lrs_frame frame = link_log[port].frames[i];
    bit own;
    if (frame.sfd_time < from || frame.sfd_time > till) continue;
    own = link_is_check(frame) && get_mac(frame.data, 6) == StationAddr;
    if (link_is_check(frame) && !own)
      tb_error($sformatf("%s: port %0d relayed a continuity frame from %012h", when, port,
                         get_mac(frame.data, 6)));
    if (own) begin
      checks++;
      link_check_layout(port, frame, when);
    end
    if (previous >= 0) begin
      real spacing_us = (frame.sfd_time - link_log[port].frames[previous].sfd_time) / 1_000.0;
      real idle_us = (frame.sfd_time - link_log[port].ends[previous]) / 1_000.0;
      if (own && spacing_us < least_spacing_us) least_spacing_us = spacing_us;
      if (idle_us > most_idle_us) most_idle_us = idle_us;
      if (own && spacing_us < 9.0)
        tb_error($sformatf("%s: port %0d continuity frame %0.2f us after the SFD of the frame before",
                           when, port, spacing_us));
      if (idle_us > 12.0)
        tb_error($sformatf("%s: port %0d idle for %0.2f us between two frames", when, port,
                           idle_us));
    end
    previous = i;
  end
  if (previous >= 0 && (till - link_log[port].ends[previous]) / 1_000.0 > 12.0)
    tb_error($sformatf("%s: port %0d idle for %0.2f us at the end of the window", when, port,
                       (till - link_log[port].ends[previous]) / 1_000.0));
  if (previous < 0) tb_error($sformatf("%s: port %0d sent nothing", when, port));
  $display("%s: port %0d sent %0d continuity frames, each at least %0.2f us after the SFD before, idle gaps up to %0.2f us",
           when, port, checks, least_spacing_us, most_idle_us);
  return checks;
endfunction

// The send count starts from zero at the enable, so on an idle port the first continuity frame is
// handed over 9 to 10 us later, and its SFD follows within 2 us.
function automatic void link_check_first(int port, realtime enabled_at, string when);
  real after_us = -1.0;
  foreach (link_log[port].frames[i])
    if (link_log[port].frames[i].sfd_time >= enabled_at) begin
      after_us = (link_log[port].frames[i].sfd_time - enabled_at) / 1_000.0;
      if (!link_is_check(link_log[port].frames[i]))
        tb_error($sformatf("%s: port %0d sent another frame before its first continuity frame",
                           when, port));
      break;
    end
  if (after_us < 9.0 || after_us > 12.0)
    tb_error($sformatf("%s: first continuity frame of port %0d %0.2f us after the enable, expected 9 to 12",
                       when, port, after_us));
  else $display("%s: first continuity frame of port %0d %0.2f us after the enable", when, port,
                after_us);
endfunction

function automatic int link_count(int port, int kind, realtime from, realtime till = 1.0e18,
                                  mac_t origin = StationAddr);
  int found = 0;
  foreach (link_log[port].frames[i]) begin
    lrs_frame frame = link_log[port].frames[i];
    if (frame.sfd_time < from || frame.sfd_time > till || !link_is_ring(frame)) continue;
    if (link_kind(frame) == kind && get_mac(frame.data, 6) == origin) found++;
  end
  return found;
endfunction

function automatic int link_frames_in(int port, realtime from, realtime till);
  int found = 0;
  foreach (link_log[port].frames[i])
    if (link_log[port].frames[i].sfd_time >= from && link_log[port].frames[i].sfd_time <= till)
      found++;
  return found;
endfunction

// Continuity frames at the pins: none while the engine is disabled, on ports 0 and 1 only and
// spaced by the idle timer on a client, between the test frames of a manager, and during a
// manager's restart hold
task automatic test_link_frames();
  realtime from;
  int checks;
  logic [31:0] data;
  start_test(64 * 1_000);
  link_start(1, 1);
  env.open_all();

  // disabled engine
  from = $realtime;
  #(50_000.0);
  for (int p = 0; p < 4; p++)
    if (link_frames_in(p, from, $realtime) != 0)
      tb_error($sformatf("port %0d sent %0d frames in 50 us with the engine disabled", p,
                         link_frames_in(p, from, $realtime)));
  link_expect_status(32'hFFFF_FFFF, 0, "RegRingStatus with the engine disabled");

  // client, nothing else to send
  link_enable(0, 2_400);
  from = $realtime;
  #(150_000.0);
  for (int p = 0; p < 2; p++) begin
    link_check_first(p, from, "client");
    checks = link_check_window(p, from, $realtime, "client");
    if (checks < 8)
      tb_error($sformatf("client: port %0d sent %0d continuity frames in 150 us", p, checks));
    if (link_frames_in(p, from, $realtime) != checks)
      tb_error($sformatf("client: port %0d sent %0d frames besides continuity frames", p,
                         link_frames_in(p, from, $realtime) - checks));
  end
  for (int p = 2; p < 4; p++)
    if (link_frames_in(p, from, $realtime) != 0)
      tb_error($sformatf("client: local port %0d sent %0d frames", p, link_frames_in(p, from, $realtime)));
  link_expect_status(32'h0000_01B0, 0, "client RegRingStatus with both ports fed");
  for (int k = 0; k < RingCounters; k++)
    env.read_expect(ring_cnt_addr(k), 0, $sformatf("RegRingCnt %0d after continuity frames alone", k));

  // manager with its test rounds, P = 100 us, disabled before the urgent second round ends
  env.write(RegRingCtrl, 32'h0);
  #(30_000.0);
  link_enable(1, 0);
  from = $realtime;
  #(140_000.0);
  for (int p = 0; p < 2; p++) begin
    checks = link_check_window(p, from, $realtime, "manager");
    if (checks < 6)
      tb_error($sformatf("manager: port %0d sent %0d continuity frames in 140 us", p, checks));
    if (link_count(p, lrs_ring_pkg::RING_TEST, from) != 2)
      tb_error($sformatf("manager: port %0d sent %0d test frames in 140 us, expected 2", p,
                         link_count(p, lrs_ring_pkg::RING_TEST, from)));
  end
  link_expect_status(32'h0000_0180, 0, "manager RegRingStatus with both ports fed");
  env.write(RegRingCtrl, 32'h0);

  // manager held by the restart hold, with nobody feeding its ports
  #(30_000.0);
  link_feed = '{0, 0};
  link_enable(1, 2_400);
  from = $realtime;
  #(70_000.0);
  link_expect_status(32'hFFFF_FFFF, 32'h40, "RegRingStatus in the restart hold");
  for (int p = 0; p < 2; p++) begin
    link_check_first(p, from, "restart hold");
    checks = link_check_window(p, from, $realtime, "restart hold");
    if (checks < 4 || link_frames_in(p, from, $realtime) != checks)
      tb_error($sformatf("restart hold: port %0d sent %0d frames, %0d of them continuity frames",
                         p, link_frames_in(p, from, $realtime), checks));
  end
  env.read_expect(ring_cnt_addr(RingCntTestSent), 2, "test frames sent, none in the hold");
  apb.read_ok(RegPortStatus, data);
  if (data[3:0] !== 4'b0101)
    tb_error($sformatf("ring ports in the restart hold: states %0d and %0d, expected Blocking",
                       data[1:0], data[3:2]));
  link_end();
endtask

// A client ring port that hears nothing for 30 us is silent and Disabled: the client flushes and
// reports it on the other ring port, and a data frame into it is dropped as blocked. That frame
// ends the silence, and the port comes back held with link-up reports. A link-down or an RMII
// reset of a silent port ends the silence too. The client never gets a test frame, so its reports
// carry flag bit 3, and their repeats are dropped once the port is back.
task automatic test_link_silence();
  realtime quiet_from, silent_at, from;
  real waited_us;
  logic [31:0] data;
  lrs_frame frame;
  start_test(64 * 1_600);
  link_start(1, 1);
  env.open_all();
  link_enable(0, 2_400);
  #(20_000.0);

  // stations learned on ports 1 and 2
  void'(env.send(1, lrs_frame::build(BroadcastMac, station_mac(1), 64)));
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 64)));
  #(20_000.0);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(1));
  link_expect_status(32'h0000_01B3, 32'h1, "client RegRingStatus before the silence");

  // Port 0 goes quiet after a full-size frame, which lasts about 122 us at the pins. Every word
  // of it restarts the silence count. The frame goes to port 2 alone, because the link-down
  // report that follows on port 1 would cut a copy there.
  link_feed[0] = 0;
  #(LinkFeedUs * 1_000.0);
  while (!phy[0].idle()) #(20.0);
  void'(env.send(0, lrs_frame::build(station_mac(2), station_mac(0), 1518)));
  #(100_000.0);
  if (phy[0].idle()) tb_error("the full-size frame into port 0 ended within 100 us");
  link_expect_status(32'h0000_0180, 0, "RegRingStatus 100 us into a full-size frame on port 0");
  while (!phy[0].idle()) #(20.0);
  quiet_from = phy[0].idle_since;
  link_wait_status(32'h0000_0180, 32'h0000_0080, 40.0, silent_at);
  waited_us = (silent_at - quiet_from) / 1_000.0;
  if (silent_at < 0.0) tb_error("port 0 not silent 40 us after its last frame");
  else begin
    $display("link_silence: port 0 silent %0.2f us after its last frame", waited_us);
    if (waited_us < 29.0 || waited_us > 31.2)
      tb_error($sformatf("port 0 silent %0.2f us after the end of its last frame, expected 29 to 31",
                         waited_us));
  end
  apb.read_ok(RegPortStatus, data);
  if (data[1:0] !== 2'd0 || data[3:2] !== 2'd2)
    tb_error($sformatf("silent port 0: states %0d and %0d, expected Disabled and Forwarding",
                       data[1:0], data[3:2]));
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);

  // flush and link-down report
  #(15_000.0);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(1));
  if (link_count(1, lrs_ring_pkg::RING_LINK_DOWN, silent_at) != 1)
    tb_error($sformatf("port 1 sent %0d link-down reports within 15 us of the silence, expected 1",
                       link_count(1, lrs_ring_pkg::RING_LINK_DOWN, silent_at)));
  foreach (link_log[1].frames[i]) begin
    frame = link_log[1].frames[i];
    if (frame.sfd_time >= silent_at && link_kind(frame) == lrs_ring_pkg::RING_LINK_DOWN &&
        frame.data[20] != 8'd0)
      tb_error($sformatf("link-down report names port %0d, expected 0", frame.data[20]));
  end
  if (link_count(0, lrs_ring_pkg::RING_LINK_DOWN, silent_at) != 0)
    tb_error("silent port 0 sent a link-down report");

  // No test frame has arrived since the enable, so the report carries flag bit 3 and sequence 0.
  link_check_reports(1, 0, silent_at, $realtime, 8'h08, 16'd0, 16'd0, "first silence");
  if (link_count(0, LinkCheckType, silent_at) == 0)
    tb_error("silent port 0 sent no continuity frame in 15 us");
  env.read_expect(ring_cnt_addr(lrs_ring_pkg::RCNT_DOWN_SENT), 1, "link-down reports sent");

  // a data frame ends the silence and is dropped as blocked
  from = $realtime;
  void'(env.send(0, lrs_frame::build(BroadcastMac, station_mac(0), 80)));
  while (!phy[0].idle()) #(20.0);
  link_feed[0] = 1;
  #(2_000.0);
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);
  link_expect_status(32'h0000_01B0, 32'h0000_0010, "RegRingStatus after a frame on the silent port");
  apb.read_ok(RegPortStatus, data);
  if (data[1:0] !== 2'd1)
    tb_error($sformatf("port 0 in state %0d after the silence ended, expected Blocking", data[1:0]));
  env.read_expect(lrs_model_pkg::port_cnt_addr(0, PortCntBlocked), model.port_cnt[0][0],
                  "port 0 blocked frames");
  #(15_000.0);
  for (int p = 0; p < 2; p++) begin
    bit named = 0;
    foreach (link_log[p].frames[i])
      if (link_log[p].frames[i].sfd_time >= from &&
          link_kind(link_log[p].frames[i]) == lrs_ring_pkg::RING_LINK_UP)
        named |= link_log[p].frames[i].data[20] == 8'd0;
    if (!named) tb_error($sformatf("port %0d sent no link-up report for port 0", p));
  end

  // silent again, then the link drops
  link_feed[0] = 0;
  link_wait_status(32'h0000_0080, 32'h0000_0080, 45.0, silent_at);
  if (silent_at < 0.0) tb_error("held port 0 not silent 45 us after its feed stopped");
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);
  phy[0].set_link(0);
  model.link_up[0] = 0;
  #(1_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus once the link of silent port 0 is down");
  #(40_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus with the link of port 0 down");

  // the link returns and both watches start again
  phy[0].set_link(1);
  model.link_up[0] = 1;
  quiet_from = $realtime;
  #(10_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus 10 us after the link returned");
  link_wait_status(32'h0000_0080, 32'h0000_0080, 30.0, silent_at);
  waited_us = (silent_at - quiet_from) / 1_000.0;
  if (silent_at < 0.0) tb_error("port 0 not silent 40 us after its link returned");
  else if (waited_us < 29.0 || waited_us > 31.5)
    tb_error($sformatf("port 0 silent %0.2f us after its link returned, expected 29 to 31",
                       waited_us));

  // an RMII reset ends the silence, taken just after a continuity frame so none is cut
  @(negedge rmii_tx_en[0]);
  rmii_rst_n[0] = 1'b0;
  model.rmii_in_reset[0] = 1;
  repeat (20) @(posedge rmii_ref_clk[0]);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus with port 0 in RMII reset");
  rmii_rst_n[0] = 1'b1;
  model.rmii_in_reset[0] = 0;
  link_feed[0] = 1;
  #(50_000.0);
  link_expect_status(32'h0000_0180, 0, "RegRingStatus with port 0 fed after its reset");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);

  // Each of the three failures sent its first report at once, and the next failure replaced its
  // repeats before they fell due. The last failure's repeats fall due 124 and 248 us after it,
  // while port 0 is back, and they carry flag bit 3, so they are dropped and not counted.
  #(260_000.0);
  link_check_reports(1, 0, 0.0, $realtime, 8'h08, 16'd0, 16'd0, "every silence");
  if (link_count(1, lrs_ring_pkg::RING_LINK_DOWN, silent_at + 50_000.0) != 0)
    tb_error($sformatf("port 1 sent %0d link-down reports from 50 us after the last silence, expected none",
                       link_count(1, lrs_ring_pkg::RING_LINK_DOWN, silent_at + 50_000.0)));
  env.read_expect(ring_cnt_addr(lrs_ring_pkg::RCNT_DOWN_SENT), 3,
                  "link-down reports sent for three failures");
  link_end();
endtask

// Two bad frames in a row make a ring port silent and one does not. Frames that their sender
// aborted and runts count neither as errors nor as good frames, and continuity frames from a
// neighbour are neither relayed nor counted.
task automatic test_link_errors();
  realtime from;
  logic [31:0] data;
  int bad = 0;
  int aborted = 0;
  start_test(64 * 800);
  link_start(1, 1);
  env.open_all();
  env.clear_counters();

  // repeats 1 ms apart, so that each return and failure below is counted once
  env.write(RegRingRepeat, 32'h03E8_0003);
  link_enable(0, 2_400);
  #(60_000.0);
  from = $realtime;

  // bad, good, bad, good
  link_feed[0] = 0;
  #(LinkFeedUs * 1_000.0);
  while (!phy[0].idle()) #(20.0);
  for (int i = 0; i < 4; i++) begin
    if (i % 2 == 0) begin
      link_play(0, link_damaged_frame(0, 0));
      bad++;
    end else link_play(0, link_neighbour_frame(0));
    #(2_000.0);
    link_expect_status(32'h0000_0080, 0, $sformatf("RegRingStatus after frame %0d of bad, good, bad, good", i));
  end

  // aborted frames alone
  for (int i = 0; i < 2; i++) begin
    link_play(0, link_damaged_frame(0, 1));
    aborted++;
    #(2_000.0);
    link_expect_status(32'h0000_0080, 0, $sformatf("RegRingStatus after aborted frame %0d", i));
  end
  link_play(0, link_neighbour_frame(0));
  #(2_000.0);

  // bad, aborted, bad: the aborted frame does not end the run of errors
  link_play(0, link_damaged_frame(0, 0));
  bad++;
  #(2_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus after one bad frame");
  link_play(0, link_damaged_frame(0, 1));
  aborted++;
  #(2_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus after a bad and an aborted frame");
  link_play(0, link_damaged_frame(0, 0));
  bad++;
  #(2_000.0);
  link_expect_status(32'h0000_0190, 32'h0000_0080, "RegRingStatus after bad, aborted, bad");
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);

  // a good frame ends it, and the port comes back held
  link_play(0, link_neighbour_frame(0));
  #(2_000.0);
  link_feed[0] = 1;
  link_expect_status(32'h0000_0190, 32'h0000_0010, "RegRingStatus after the good frame");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);

  // two bad frames in a row
  link_feed[0] = 0;
  #(LinkFeedUs * 1_000.0);
  while (!phy[0].idle()) #(20.0);
  link_play(0, link_damaged_frame(0, 0));
  bad++;
  #(2_000.0);
  link_expect_status(32'h0000_0080, 0, "RegRingStatus after the first of two bad frames");
  link_play(0, link_damaged_frame(0, 0));
  bad++;
  #(2_000.0);
  link_expect_status(32'h0000_0190, 32'h0000_0080, "RegRingStatus after two bad frames");
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);
  link_play(0, link_neighbour_frame(0));
  #(2_000.0);
  link_feed[0] = 1;
  link_expect_status(32'h0000_0190, 32'h0000_0010, "RegRingStatus after the good frame that follows");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);

  // RX_ER counts as an error, a runt neither way
  link_feed[0] = 0;
  #(LinkFeedUs * 1_000.0);
  while (!phy[0].idle()) #(20.0);
  begin
    lrs_frame runt = link_neighbour_frame(0);
    lrs_frame marked = link_neighbour_frame(0);
    runt.data = runt.data[0:39];
    lrs_model_pkg::add_fcs(runt.data);
    marked.rx_er_dibit = 100;
    link_play(0, marked);
    #(2_000.0);
    link_expect_status(32'h0000_0080, 0, "RegRingStatus after an RX_ER frame");
    link_play(0, runt);
    #(2_000.0);
    link_expect_status(32'h0000_0080, 0, "RegRingStatus after an RX_ER frame and a runt");
    link_play(0, link_damaged_frame(0, 0));
    bad++;
    #(2_000.0);
  end
  link_expect_status(32'h0000_0190, 32'h0000_0080,
                     "RegRingStatus after an RX_ER frame, a runt and a bad frame");
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);
  link_play(0, link_neighbour_frame(0));
  #(2_000.0);
  link_feed[0] = 1;
  link_expect_status(32'h0000_0190, 32'h0000_0010, "RegRingStatus after the good frame that follows");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);
  env.read_expect(lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_RUNT), 1, "port 0 runts");
  env.read_expect(lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_RX_ER), 1, "port 0 RX_ER frames");
  env.read_expect(lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_FCS), bad, "port 0 FCS errors");
  env.read_expect(lrs_model_pkg::mac_cnt_addr(0, lrs_pkg::MAC_CNT_ABORTED), aborted,
                  "port 0 aborted frames");
  #(20_000.0);

  // neighbours' continuity frames are never relayed, and no ring counter counts them
  for (int p = 0; p < 2; p++)
    if (link_count(1 - p, LinkCheckType, 0.0, 1.0e18, NeighbourMac[p]) != 0)
      tb_error($sformatf("continuity frame of the neighbour on port %0d relayed", p));
  env.read_expect(ring_cnt_addr(lrs_ring_pkg::RCNT_DOWN_SENT), 3, "link-down reports sent");
  env.read_expect(ring_cnt_addr(lrs_ring_pkg::RCNT_UP_SENT), 3, "link-up reports sent");
  for (int k = 0; k < RingCounters; k++)
    if (k != lrs_ring_pkg::RCNT_DOWN_SENT && k != lrs_ring_pkg::RCNT_UP_SENT)
      env.read_expect(ring_cnt_addr(k), 0, $sformatf("RegRingCnt %0d", k));
  $display("link_errors: %0d and %0d continuity frames fed to ports 0 and 1", link_fed[0],
           link_fed[1]);
  link_end();
endtask

// Continuity frames of port `port` with their SFD in a window all carry `flags`, and there is one
function automatic void link_check_flags(int port, realtime from, realtime till, logic [7:0] flags,
                                         string when);
  int found = 0;
  foreach (link_log[port].frames[i]) begin
    lrs_frame frame = link_log[port].frames[i];
    if (frame.sfd_time < from || frame.sfd_time > till || !link_is_check(frame)) continue;
    if (get_mac(frame.data, 6) != StationAddr) continue;
    found++;
    link_check_layout(port, frame, when, flags);
  end
  if (found == 0) tb_error($sformatf("%s: port %0d sent no continuity frame", when, port));
endfunction

// A port that hears nothing flags its continuity frames until it hears a good frame. A port that
// receives a flagged continuity frame is silent, although it hears, until an unflagged
// continuity frame arrives, and its own continuity frames stay unflagged. While it is silent, a
// locate frame on the other port brings reports of it, and one on the silent port does not.
task automatic test_link_flagged();
  realtime silent_at, from;
  int found;
  start_test(64 * 800);
  link_start(1, 1);
  env.open_all();
  link_enable(0, 2_400);
  #(20_000.0);
  link_expect_status(32'h0000_01B3, 32'h1, "RegRingStatus before the test");

  // port 0 hears nothing
  link_feed[0] = 0;
  link_wait_status(32'h0000_0080, 32'h0000_0080, 45.0, silent_at);
  if (silent_at < 0.0) tb_error("port 0 not silent 45 us after its feed stopped");
  model.ring_ports(lrs_pkg::PORT_DISABLED, lrs_pkg::PORT_FORWARDING);
  model.flush(5'b00011);
  #(30_000.0);
  link_check_flags(0, silent_at + 2_000.0, $realtime, 8'h01, "port 0 hearing nothing");
  link_check_flags(1, silent_at, $realtime, 8'h00, "port 1 while port 0 hears nothing");

  // it hears a good frame, and its frames go out unflagged again
  link_play(0, link_neighbour_frame(0));
  from = $realtime;
  link_feed[0] = 1;
  #(30_000.0);
  link_check_flags(0, from + 2_000.0, $realtime, 8'h00, "port 0 hearing again");
  link_expect_status(32'h0000_01B0, 32'h0000_0010, "RegRingStatus after port 0 heard again");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_FORWARDING);

  // a flagged continuity frame makes port 1 silent
  link_feed[1] = 0;
  #(LinkFeedUs * 1_000.0);
  while (!phy[1].idle()) #(20.0);
  from = $realtime;
  link_play(1, link_flagged_frame(1));
  #(2_000.0);
  link_expect_status(32'h0000_01B0, 32'h0000_0110, "RegRingStatus after a flagged frame on port 1");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_DISABLED);
  model.flush(5'b00011);

  // Neither more flagged frames nor a good data frame end it, and port 1 keeps hearing, so
  // its own frames are not flagged.
  for (int i = 0; i < 3; i++) begin
    #(6_000.0);
    link_play(1, link_flagged_frame(1));
    #(2_000.0);
    link_expect_status(32'h0000_0100, 32'h0000_0100,
                       $sformatf("RegRingStatus after flagged frame %0d more on port 1", i + 1));
  end
  void'(env.send(1, lrs_frame::build(BroadcastMac, station_mac(1), 80)));
  while (!phy[1].idle()) #(20.0);
  #(2_000.0);
  link_expect_status(32'h0000_0100, 32'h0000_0100, "RegRingStatus after a data frame on port 1");
  env.read_expect(lrs_model_pkg::port_cnt_addr(1, PortCntBlocked), model.port_cnt[1][0],
                  "port 1 blocked frames");
  link_check_flags(1, from, $realtime, 8'h00, "port 1 silent by its neighbour's flag");
  link_check_reports(0, 1, from, $realtime, 8'h08, 16'd0, 16'd0,
                     "port 1 silent before any test frame");

  // A locate frame that arrives on the silent port itself is not answered. One from another
  // station on port 0 is answered with reports of port 1 that carry its sequences, and the
  // answer flushes nothing.
  void'(env.send(2, lrs_frame::build(BroadcastMac, station_mac(2), 64)));
  #(10_000.0);
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(2));
  link_play(1, link_locate_frame(16'h0104, 16'h0021));
  from = $realtime;
  #(15_000.0);
  if (link_count(0, lrs_ring_pkg::RING_LINK_DOWN, from) != 0)
    tb_error($sformatf("port 0 sent %0d link-down reports after a locate frame on the silent port 1, expected none",
                       link_count(0, lrs_ring_pkg::RING_LINK_DOWN, from)));
  link_play(0, link_locate_frame(16'h0105, 16'h0021));
  from = $realtime;
  #(15_000.0);
  link_check_reports(0, 1, from, $realtime, 8'h00, 16'h0105, 16'h0021, "answer to a locate frame");
  env.fdb_expect(lrs_pkg::FDB_CMD_READ, station_mac(2));

  // an unflagged continuity frame ends it, and the port comes back held
  link_play(1, link_neighbour_frame(1));
  link_feed[1] = 1;
  #(2_000.0);
  link_expect_status(32'h0000_01B0, 32'h0000_0030, "RegRingStatus after an unflagged frame on port 1");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_BLOCKING);
  #(20_000.0);
  link_end();
endtask

// Urgent test frame with the locate flag from another station
function automatic lrs_frame link_locate_frame(logic [15:0] test_seq, logic [15:0] topo_seq);
  bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, ForeignMac, DefaultEtype,
                                                 lrs_ring_pkg::RING_TEST, test_seq);
  data[lrs_ring_pkg::OffsetFlags] = 8'h06;
  data[lrs_ring_pkg::OffsetTopoSeq] = topo_seq[15:8];
  data[lrs_ring_pkg::OffsetTopoSeq+1] = topo_seq[7:0];
  lrs_model_pkg::add_fcs(data);
  return lrs_frame::from_bytes(data);
endfunction

// Every link-down report of this switch on `port` for port `named` with its SFD in a window
// carries the given flags and sequences, and there is one
function automatic void link_check_reports(int port, int named, realtime from, realtime till,
                                           logic [7:0] flags, logic [15:0] test_seq,
                                           logic [15:0] topo_seq, string when);
  int found = 0;
  foreach (link_log[port].frames[i]) begin
    lrs_frame frame = link_log[port].frames[i];
    if (frame.sfd_time < from || frame.sfd_time > till ||
        link_kind(frame) != lrs_ring_pkg::RING_LINK_DOWN ||
        get_mac(frame.data, 6) != StationAddr || frame.data[20] != 8'(named))
      continue;
    found++;
    if (frame.data[15] != flags || get_be(frame.data, 16, 2) != 64'(test_seq) ||
        get_be(frame.data, 18, 2) != 64'(topo_seq))
      tb_error($sformatf("%s: link-down report for port %0d on port %0d with flags 0x%02h and sequences %0d and %0d, expected 0x%02h, %0d and %0d",
                         when, named, port, frame.data[15], get_be(frame.data, 16, 2),
                         get_be(frame.data, 18, 2), flags, test_seq, topo_seq));
  end
  if (found == 0)
    tb_error($sformatf("%s: no link-down report for port %0d on port %0d", when, named, port));
endfunction

// Start of the last transmission at the pins of each port
realtime link_tx_start[4] = '{-1.0, -1.0, -1.0, -1.0};
always @(posedge rmii_tx_en[0]) link_tx_start[0] = $realtime;
always @(posedge rmii_tx_en[1]) link_tx_start[1] = $realtime;
always @(posedge rmii_tx_en[2]) link_tx_start[2] = $realtime;
always @(posedge rmii_tx_en[3]) link_tx_start[3] = $realtime;

localparam real LinkFrameUs = 6.72;  // 64-byte frame with preamble and gap

function automatic bit link_own_check(lrs_frame frame);
  return link_is_check(frame) && get_mac(frame.data, 6) == StationAddr;
endfunction

function automatic string link_describe(lrs_frame frame);
  if (link_own_check(frame)) return $sformatf("continuity frame (flags 0x%02h)", frame.data[15]);
  if (link_is_ring(frame))
    return $sformatf("ring-control frame type %0d from %012h", link_kind(frame),
                     get_mac(frame.data, 6));
  if (frame.aborted())
    return $sformatf("data frame %0d of %0d bytes ending with the complemented FCS",
                     lrs_model_pkg::frame_id(frame.data), frame.size());
  return $sformatf("data frame %0d of %0d bytes", lrs_model_pkg::frame_id(frame.data),
                   frame.size());
endfunction

// Waits until port `port` starts a frame after `after`. Returns its start, or -1 after limit_us.
task automatic link_wait_start(int port, realtime after, real limit_us, output realtime at);
  realtime limit = $realtime + limit_us * 1_000.0;
  while (link_tx_start[port] <= after && $realtime < limit) #(10.0);
  at = (link_tx_start[port] > after) ? link_tx_start[port] : -1.0;
endtask

// Index of the first frame of a port's log that ended after `at`, or -1
function automatic int link_first_ending_after(int port, realtime at);
  foreach (link_log[port].ends[i]) if (link_log[port].ends[i] > at) return i;
  return -1;
endfunction

// Frame `index` of a port's log and the next one are separated by no more than the gap and a
// preamble, with some margin
function automatic bit link_back_to_back(int port, int index);
  return index + 1 < link_log[port].frames.size() &&
         link_log[port].frames[index+1].sfd_time - link_log[port].ends[index] < 2_000.0;
endfunction

// 60-byte CPU frame for the station on `port`
function automatic bytes_t link_cpu_data(int port);
  return cpu_frame(station_mac(port), CpuMac, 60);
endfunction

localparam int ResetHoldClocks = 200;  // 4 us of RMII reset
localparam int ResetLocalRounds = 72;
localparam int ResetRingRounds = 72;
localparam int ResetStepCycles = 6;

// One RMII reset of `port`, asserted `delay` core cycles after the first of three CPU frames
// for the port starts at the pins. Every frame queued before the reset ends must be gone once it
// ends, so the port may start only a frame queued later, and on a held ring port no data frame
// at all. Returns the frames of the three sent whole before the reset and the frames that broke
// the rule.
task automatic link_reset_once(int port, int delay, bit ring, output int whole, output int late);
  bytes_t marker;
  longint burst[3];
  longint marker_id;
  realtime burst_at, started, asserted, released, limit;
  int first;
  string which;
  whole = 0;
  late = 0;

  // three frames back to back, the first one timed at the pins
  burst_at = $realtime;
  for (int i = 0; i < 3; i++) begin
    bytes_t data = link_cpu_data(port);
    burst[i] = lrs_model_pkg::frame_id(data);
    env.cpu_send(data, directed(5'(1 << port), 0), 1);
  end
  link_wait_start(port, burst_at, 20.0, started);
  if (started < 0.0) begin
    tb_error($sformatf("port %0d started no frame within 20 us of the burst", port));
    return;
  end
  repeat (delay) @(posedge clk);

  rmii_rst_n[port] = 1'b0;
  model.rmii_in_reset[port] = 1;
  asserted = $realtime;
  repeat (ResetHoldClocks) @(posedge rmii_ref_clk[port]);
  rmii_rst_n[port] = 1'b1;
  model.rmii_in_reset[port] = 0;
  released = $realtime;
  if (ring) model.ring_ports(port == 0 ? lrs_pkg::PORT_BLOCKING : lrs_pkg::PORT_FORWARDING,
                             port == 1 ? lrs_pkg::PORT_BLOCKING : lrs_pkg::PORT_FORWARDING);

  // nothing from before the reset, then a frame queued after it
  #(15_000.0);
  if (ring) link_expect_status(32'(1) << (4 + port), 32'(1) << (4 + port),
                               $sformatf("RegRingStatus after the RMII reset of port %0d", port));
  marker = link_cpu_data(port);
  marker_id = lrs_model_pkg::frame_id(marker);
  env.cpu_send(marker, directed(5'(1 << port), 0), 0);
  limit = $realtime + 20_000.0;
  if (ring) #(15_000.0);
  else
    while ($realtime < limit && station[port].count(int'(marker_id)) == 0) #(100.0);

  foreach (link_log[port].frames[i]) begin
    lrs_frame frame = link_log[port].frames[i];
    longint id = lrs_model_pkg::frame_id(frame.data);
    if (frame.sfd_time < burst_at) continue;
    if (link_log[port].ends[i] <= asserted && frame.fcs_ok() && !link_is_ring(frame)) whole++;
    if (frame.sfd_time <= released) continue;
    if (link_is_ring(frame) && ring && get_mac(frame.data, 6) == StationAddr) continue;
    if (!ring && id == marker_id) continue;
    late++;
    which = "";
    foreach (burst[b]) if (id == burst[b]) which = $sformatf(" (frame %0d of the burst)", b + 1);
    tb_error($sformatf("port %0d reset %0d cycles after the burst started, from %0.3f to %0.3f us: %s%s started %0.2f us after the reset ended",
                       port, delay, asserted / 1_000.0, released / 1_000.0, link_describe(frame),
                       which, (frame.sfd_time - released) / 1_000.0));
  end
  if (!ring) begin
    first = link_first_ending_after(port, released);
    if (first < 0 || lrs_model_pkg::frame_id(link_log[port].frames[first].data) != marker_id)
      tb_error($sformatf("port %0d reset %0d cycles after the burst started: the frame queued after the reset %s",
                         port, delay, first < 0 ? "never started" : "was not the first to start"));
  end
endtask

// RMII resets of a port fed with back-to-back frames, asserted at instants one frame time wide in
// steps of a few core cycles, so that some fall while the port holds a frame taken from its queue
// that has not reached the pins. No frame queued before a reset may start after it, on a local
// port, and on a client ring port, which comes back held, no data frame at all.
task automatic test_link_reset_taken();
  int whole_count[4];
  int whole, late, late_total;
  start_test(64 * 8_000);
  link_start(1, 1);
  axis_tx.idle_percent = 0;
  foreach (whole_count[i]) whole_count[i] = 0;
  for (int p = 0; p < 4; p += 3) begin
    phy[p].strict_tx = 0;
    phy[p].pcap.bad_fcs_allowed = 1_000;
    station[p].bad_fcs_allowed = 1_000;
  end
  env.open_all();
  #(20_000.0);

  // local port 3
  late_total = 0;
  for (int k = 0; k < ResetLocalRounds; k++) begin
    link_reset_once(3, k * ResetStepCycles, 0, whole, late);
    late_total += late;
    whole_count[whole > 3 ? 3 : whole]++;
  end
  $display("link_reset_taken: port 3, %0d resets, frames sent whole before the reset 0/1/2/3: %0d/%0d/%0d/%0d, %0d frames after a reset",
           ResetLocalRounds, whole_count[0], whole_count[1], whole_count[2], whole_count[3],
           late_total);

  // client ring port 0, enabled afresh for every reset so that it forwards again
  late_total = 0;
  foreach (whole_count[i]) whole_count[i] = 0;
  for (int k = 0; k < ResetRingRounds; k++) begin
    link_enable(0, 2_400);
    #(2_000.0);
    link_reset_once(0, k * ResetStepCycles, 1, whole, late);
    late_total += late;
    whole_count[whole > 3 ? 3 : whole]++;
    env.write(RegRingCtrl, 32'h0);
    #(2_000.0);
  end
  $display("link_reset_taken: port 0, %0d resets, frames sent whole before the reset 0/1/2/3: %0d/%0d/%0d/%0d, %0d data frames after a reset",
           ResetRingRounds, whole_count[0], whole_count[1], whole_count[2], whole_count[3],
           late_total);

  env.skip_counter[lrs_model_pkg::port_cnt_addr(3, PortCntDiscard)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_FRAMES)] = 1;
  env.skip_counter[lrs_model_pkg::mac_cnt_addr(3, lrs_pkg::MAC_CNT_TX_BYTES)] = 1;
  link_end();
endtask

// Test frames of another manager into port 1 and directed CPU frames for port 0, while enabled
bit link_foreign_tests;
bit link_load;
real link_load_spacing_us = 5.0;

task automatic link_foreign_manager(int port);
  logic [15:0] seq = 16'h0100;
  forever begin
    if (link_foreign_tests) begin
      bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, ForeignMac, DefaultEtype,
                                                     lrs_ring_pkg::RING_TEST, seq++);
      lrs_model_pkg::add_fcs(data);
      phy[port].put(lrs_frame::from_bytes(data));
    end
    #(40_000.0);
  end
endtask

// The load and the test's own frames share s_axis, so each frame waits for the one before
bit link_axis_busy;

task automatic link_cpu_send(bytes_t data, bit [7:0] tuser, bit optional);
  while (link_axis_busy) @(posedge clk);
  link_axis_busy = 1;
  env.cpu_send(data, tuser, optional);
  link_axis_busy = 0;
endtask

task automatic link_cpu_load(int port);
  forever begin
    if (link_load) link_cpu_send(link_cpu_data(port), directed(5'(1 << port), 0), 1);
    #(link_load_spacing_us * 1_000.0);
  end
endtask

localparam int UnflagRounds = 8;

// A manager's primary that hears nothing, with its secondary held Blocking by another manager's
// test frames, comes back Forwarding at once when it hears again, and CPU frames for it arrive
// every 5 us, faster than it can send them. The frame that ends its deafness is played at
// instants spread over the 12 us of its flagged continuity frames. The first frame that the port
// starts after the one in progress at that moment must be an unflagged continuity frame, within
// 3 us of the end of either (the receive latency, the gap and the preamble), and the data frames
// must follow it. Without that frame the neighbour would stay silent while the load lasts. A
// frame that starts up to 2 us after the good frame ends may have been handed over before the
// port learned of it, so a flagged one there counts as the frame in progress.
task automatic test_link_unflag_busy();
  realtime silent_at, flagged_start, restored, base, loss_at;
  logic [31:0] data;
  int first, next, data_at;
  real lag_us, clear_us, worst_lag_us = 0.0, worst_clear_us = 0.0;
  start_test(64 * 1_600);
  link_start(1, 1);
  axis_tx.idle_percent = 0;
  phy[0].pcap.bad_fcs_allowed = 1_000;
  env.open_all();
  link_foreign_tests = 1;
  fork
    link_foreign_manager(1);
    link_cpu_load(0);
  join_none
  #(5_000.0);
  link_enable(1, 0);
  #(60_000.0);
  link_expect_status(32'h0000_01B7, 32'h0000_0005,
                     "manager RegRingStatus with another manager seen");
  env.read_expect(RegPortStatus, 32'h0000_0006, "RegPortStatus of the ring ports", 32'h0000_000F);

  // No round comes back, so the manager enters the loss state at the end of the urgent round 2,
  // and there the other manager's frames keep it from opening on port 0's silences.
  link_wait_status(32'h0000_000F, 32'h0000_0007, 150.0, loss_at);
  if (loss_at < 0.0) tb_error("manager not in the loss state 215 us after its enable");
  link_load = 1;
  #(30_000.0);

  for (int k = 0; k < UnflagRounds; k++) begin
    string when = $sformatf("round %0d", k);

    // port 0 hears nothing, and flags what it sends
    link_feed[0] = 0;
    link_wait_status(32'h0000_0080, 32'h0000_0080, 45.0, silent_at);
    if (silent_at < 0.0) begin
      tb_error($sformatf("%s: port 0 not silent 45 us after its feed stopped", when));
      break;
    end
    link_wait_start(0, silent_at + 8_000.0, 30.0, flagged_start);
    if (flagged_start < 0.0) begin
      tb_error($sformatf("%s: silent port 0 started no frame within 30 us", when));
      break;
    end

    // a good frame ends the deafness, placed k * 1.5 us after a flagged frame started
    #(k * 1_500.0);
    link_play(0, link_neighbour_frame(0));
    restored = phy[0].idle_since;
    link_feed[0] = 1;

    // Four more CPU frames reach the queue just after the port comes back, so that data waits
    // when the unflagged frame is due. Frames queued before the return are discarded at dequeue.
    #(500.0);
    for (int i = 0; i < 4; i++) link_cpu_send(link_cpu_data(0), directed(5'b00001, 0), 1);
    #(30_000.0);

    link_check_flags(0, silent_at + 2_000.0, restored, 8'h01, $sformatf("%s, deaf", when));
    foreach (link_log[0].frames[i])
      if (link_log[0].frames[i].sfd_time > silent_at + 8_000.0 &&
          link_log[0].frames[i].sfd_time < restored && !link_is_ring(link_log[0].frames[i]))
        tb_error($sformatf("%s: silent port 0 started a %s", when,
                           link_describe(link_log[0].frames[i])));

    // the frame in progress, if any, then the unflagged continuity frame
    first = link_first_ending_after(0, restored);
    if (first < 0) begin
      tb_error($sformatf("%s: port 0 sent nothing after it heard again", when));
      continue;
    end
    next = first;
    base = restored;
    if (link_log[0].frames[first].sfd_time <= restored + 2_000.0 &&
        link_own_check(link_log[0].frames[first]) && link_log[0].frames[first].data[15][0]) begin
      next = first + 1;
      base = link_log[0].ends[first];
    end
    if (next >= link_log[0].frames.size()) begin
      tb_error($sformatf("%s: port 0 sent nothing after the frame in progress", when));
      continue;
    end
    if (!link_own_check(link_log[0].frames[next]) || link_log[0].frames[next].data[15] != 8'h00)
      tb_error($sformatf("%s: port 0 heard again %0.2f us before, and the next frame it started was a %s, expected an unflagged continuity frame",
                         when, (link_log[0].frames[next].sfd_time - restored) / 1_000.0,
                         link_describe(link_log[0].frames[next])));
    else begin
      link_check_layout(0, link_log[0].frames[next], when);
      lag_us = (link_log[0].frames[next].sfd_time - base) / 1_000.0;
      clear_us = (link_log[0].ends[next] - restored) / 1_000.0;
      if (lag_us > worst_lag_us) worst_lag_us = lag_us;
      if (clear_us > worst_clear_us) worst_clear_us = clear_us;
    end
    lag_us = (link_log[0].frames[next].sfd_time - base) / 1_000.0;
    clear_us = (link_log[0].ends[next] - restored) / 1_000.0;
    if (lag_us > 3.0)
      tb_error($sformatf("%s: the frame after the deafness started %0.2f us after %s, expected 3 at most",
                         when, lag_us, next == first ? "it ended" : "the frame in progress ended"));
    if (clear_us > 2.0 * LinkFrameUs + 1.0)
      tb_error($sformatf("%s: the neighbour had an unflagged frame %0.2f us after port 0 heard again",
                         when, clear_us));

    // The queue was waiting, so a data frame follows at once, or behind one ring-control frame
    // of the manager's own.
    data_at = -1;
    for (int j = next + 1; j <= next + 2 && j < link_log[0].frames.size(); j++) begin
      if (!link_back_to_back(0, j - 1)) break;
      if (!link_is_ring(link_log[0].frames[j])) begin
        data_at = j;
        break;
      end
    end
    if (data_at < 0)
      tb_error($sformatf("%s: no data frame followed the unflagged continuity frame at once, so the load did not compete with it",
                         when));
    link_check_flags(0, link_log[0].frames[next].sfd_time, $realtime, 8'h00,
                     $sformatf("%s, heard again", when));
    link_expect_status(32'h0000_018F, 32'h0000_0007, $sformatf("%s: RegRingStatus after port 0 heard again", when));
    env.read_expect(RegPortStatus, 32'h0000_0006, $sformatf("%s: RegPortStatus after port 0 heard again", when),
                    32'h0000_000F);
  end
  $display("link_unflag_busy: %0d rounds, unflagged frame at most %0.2f us after the frame in progress, flag clear at the neighbour at most %0.2f us after the good frame",
           UnflagRounds, worst_lag_us, worst_clear_us);

  link_load = 0;
  link_foreign_tests = 0;
  #(20_000.0);
  link_end();
endtask

// Urgent ring-control frame from another station, as a client relays it
function automatic lrs_frame link_urgent_frame(lrs_ring_pkg::ring_type_e kind, logic [15:0] seq);
  bytes_t data = lrs_model_pkg::build_ring_frame(DefaultGroup, ForeignMac, DefaultEtype, kind, seq);
  if (kind == lrs_ring_pkg::RING_TEST) data[15] = 8'h02;
  else data[20] = 8'd1;
  lrs_model_pkg::add_fcs(data);
  return lrs_frame::from_bytes(data);
endfunction

localparam real UrgentHopUs = 13.5;  // one hop with a continuity frame ahead
localparam int UrgentTestRounds = 60;
localparam int UrgentReportRounds = 20;

// One data frame for port 0 and one urgent frame into port 1 for relay on port 0, both close to
// the moment at which the idle port 0 starts its next continuity frame. `offset_us` places the
// data frame against the continuity frame's expected start and `lead_us` the end of the urgent
// frame at port 1 after that. The urgent frame waits at most UrgentHopUs from its SFD at port 1
// to its SFD at port 0. When it had ended at port 1 before the continuity frame ahead of it
// started at port 0, it reached the queue before that frame's last word could be handed over,
// and so before the data frame could start, and no data frame may be cut ahead of it.
task automatic link_urgent_once(lrs_ring_pkg::ring_type_e kind, logic [15:0] seq, real period_us,
                                real offset_us, real lead_us, bit data_required,
                                inout real worst_us, inout int ahead, inout int judged);
  lrs_frame urgent = link_urgent_frame(kind, seq);
  bytes_t data = link_cpu_data(0);
  longint data_id = lrs_model_pkg::frame_id(data);
  realtime anchor, previous, urgent_end, limit;
  int at = -1;
  real wait_us;
  string when = $sformatf("type %0d seq %0d, data %0.2f us, urgent frame %0.2f us after it",
                          kind, seq, offset_us, lead_us);

  // Port 1 hears a frame now, so that its feed can pause until the urgent frame
  link_feed[1] = 0;
  while (!phy[1].idle()) #(20.0);
  link_play(1, link_neighbour_frame(1));

  // the next frame of the idle port 0, after which it waits a period for the next one
  previous = $realtime;
  link_wait_start(0, previous, 30.0, anchor);
  if (anchor < 0.0) begin
    tb_error($sformatf("%s: port 0 idle for 30 us", when));
    return;
  end
  previous = anchor;
  anchor += period_us * 1_000.0;

  fork
    begin
      realtime delay = anchor + offset_us * 1_000.0 - $realtime;
      if (delay > 0.0) #(delay);
      env.cpu_send(data, directed(5'b00001, 0), !data_required);
    end
    begin
      // a 64-byte frame plays for 288 reference clocks
      realtime delay = anchor + (offset_us + lead_us) * 1_000.0 - 288.0 * phy[1].period() -
                       $realtime;
      if (delay > 0.0) #(delay);
      phy[1].put(urgent);
      while (!phy[1].idle()) #(10.0);
      urgent_end = phy[1].idle_since;
    end
  join
  link_feed[1] = 1;

  // both frames out, the data frame possibly discarded after a flush
  limit = $realtime + 40_000.0;
  while ($realtime < limit) begin
    at = -1;
    foreach (link_log[0].frames[i])
      if (link_log[0].frames[i].sfd_time > previous && link_kind(link_log[0].frames[i]) == kind &&
          get_mac(link_log[0].frames[i].data, 6) == ForeignMac &&
          get_be(link_log[0].frames[i].data, 16, 2) == 64'(seq))
        at = i;
    if (at >= 0 && (!data_required || station[0].count(int'(data_id)) > 0)) break;
    #(200.0);
  end
  if (at < 0) begin
    tb_error($sformatf("%s: urgent frame not relayed on port 0 within 40 us", when));
    return;
  end

  wait_us = (link_log[0].frames[at].sfd_time - urgent.sfd_time) / 1_000.0;
  begin
    string line = "";
    for (int i = 0; i <= at; i++)
      if (link_log[0].frames[i].sfd_time > previous)
        line = {line, $sformatf(" | %0.2f %s", (link_log[0].frames[i].sfd_time - anchor) / 1_000.0,
                                link_describe(link_log[0].frames[i]))};
    $display("%s: urgent frame ended at port 1 at %0.2f, hop %0.2f us, port 0:%s", when,
             (urgent_end - anchor) / 1_000.0, wait_us, line);
  end
  if (wait_us > worst_us) worst_us = wait_us;
  if (wait_us > UrgentHopUs)
    tb_error($sformatf("%s: urgent frame took %0.2f us from port 1 to port 0, more than %0.1f us (%s, then %s ahead of it)",
                       when, wait_us, UrgentHopUs,
                       at >= 2 ? link_describe(link_log[0].frames[at-2]) : "nothing",
                       at >= 1 ? link_describe(link_log[0].frames[at-1]) : "nothing"));

  // a continuity frame just ahead, with or without a cut data frame in between
  if (at >= 1 && link_own_check(link_log[0].frames[at-1]) && link_back_to_back(0, at - 1)) ahead++;
  if (at >= 2 && link_own_check(link_log[0].frames[at-2]) &&
      !link_is_ring(link_log[0].frames[at-1]) && link_back_to_back(0, at - 2) &&
      link_back_to_back(0, at - 1)) begin
    lrs_frame check = link_log[0].frames[at-2];
    ahead++;
    if (urgent_end <= check.sfd_time) begin
      judged++;
      tb_error($sformatf("%s: a %s went out between a continuity frame and the urgent frame, which ended at port 1 %0.2f us before the continuity frame started",
                         when, link_describe(link_log[0].frames[at-1]),
                         (check.sfd_time - urgent_end) / 1_000.0));
    end
  end else if (at >= 1 && link_own_check(link_log[0].frames[at-1]) && link_back_to_back(0, at - 1) &&
               urgent_end <= link_log[0].frames[at-1].sfd_time)
    judged++;
  if (data_required && station[0].count(int'(data_id)) == 0)
    tb_error($sformatf("%s: data frame %0d never arrived whole", when, data_id));
endtask

// A client ring port that has been idle for nearly 10 us gets a data frame and an urgent frame
// relayed from port 1, at instants swept over 5 us around the start of its next continuity frame.
// The urgent frames are urgent test frames, which flush nothing, so every data frame must arrive,
// and then link-down reports, after which the client flushes and the data frame may be dropped.
task automatic test_link_urgent_wait();
  realtime starts[4];
  real period_us, worst_us = 0.0;
  int ahead = 0, judged = 0;
  start_test(64 * 4_000);
  link_start(1, 1);
  axis_tx.idle_percent = 0;
  phy[0].pcap.bad_fcs_allowed = 1_000;
  env.open_all();
  link_enable(0, 2_400);
  #(30_000.0);

  // continuity period of the idle port
  starts[0] = $realtime;
  for (int i = 1; i < 4; i++) link_wait_start(0, starts[i-1], 30.0, starts[i]);
  period_us = (starts[3] - starts[1]) / 2_000.0;
  $display("link_urgent_wait: continuity frames every %0.2f us on the idle port 0", period_us);
  if (period_us < 9.0 || period_us > 13.0)
    tb_error($sformatf("continuity frames %0.2f us apart on an idle port", period_us));

  for (int k = 0; k < UrgentTestRounds; k++)
    link_urgent_once(lrs_ring_pkg::RING_TEST, 16'(k + 1), period_us,
                     -3.0 + 5.0 * k / (UrgentTestRounds - 1), 0.1 + 0.3 * (k % 4), 1, worst_us,
                     ahead, judged);
  for (int k = 0; k < UrgentReportRounds; k++)
    link_urgent_once(lrs_ring_pkg::RING_LINK_DOWN, 16'(k + 1), period_us,
                     -3.0 + 5.0 * k / (UrgentReportRounds - 1), 0.1 + 0.3 * (k % 4), 0, worst_us,
                     ahead, judged);
  $display("link_urgent_wait: %0d urgent frames, %0d behind a continuity frame, %0d of them queued before it started, longest hop %0.2f us",
           UrgentTestRounds + UrgentReportRounds, ahead, judged, worst_us);
  if (ahead == 0) tb_error("no urgent frame waited behind a continuity frame");
  if (judged == 0) tb_error("no urgent frame reached the queue before a continuity frame ahead of it started");
  link_end();
endtask
