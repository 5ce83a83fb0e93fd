// Link continuity of the ring ports on one switch, included in tb_single

localparam int LinkSilentBit = 7;
localparam real LinkFeedUs = 10.0;
localparam mac_t NeighbourMac[2] = '{48'h02_00_00_00_4E_00, 48'h02_00_00_00_4E_01};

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

// Byte for byte layout of a continuity frame from ring port `port`
function automatic void link_check_layout(int port, lrs_frame frame, string when,
                                          logic [7:0] flags = 8'h00);
  string fault = "";
  if (frame.size() != 64) fault = $sformatf("%0d bytes", frame.size());
  else if (!frame.fcs_ok()) fault = "bad FCS";
  else if (get_mac(frame.data, 6) != StationAddr)
    fault = $sformatf("origin %012h", get_mac(frame.data, 6));
  else if (frame.data[15] != flags)
    fault = $sformatf("flags 0x%02h, expected 0x%02h", frame.data[15], flags);
  else if (frame.data[20] != 8'(port)) fault = $sformatf("byte 20 is %0d", frame.data[20]);
  else
    for (int i = 16; i < 60; i++)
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

  // manager with its test rounds, P = 100 us, disabled before the second round could open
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
// reset of a silent port ends the silence too.
task automatic test_link_silence();
  realtime quiet_from, silent_at, from;
  real waited_us;
  logic [31:0] data;
  lrs_frame frame;
  start_test(64 * 1_200);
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
// continuity frame arrives, and its own continuity frames stay unflagged.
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
  if (!sent_report(0, lrs_ring_pkg::RING_LINK_DOWN, 1, from))
    tb_error("no link-down report for port 1 on port 0");

  // an unflagged continuity frame ends it, and the port comes back held
  link_play(1, link_neighbour_frame(1));
  link_feed[1] = 1;
  #(2_000.0);
  link_expect_status(32'h0000_01B0, 32'h0000_0030, "RegRingStatus after an unflagged frame on port 1");
  model.ring_ports(lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_BLOCKING);
  #(20_000.0);
  link_end();
endtask

// A ring-control frame of a kind from this switch on a port, naming a port in byte 20
function automatic bit sent_report(int port, int kind, int named, realtime from);
  foreach (link_log[port].frames[i]) begin
    lrs_frame frame = link_log[port].frames[i];
    if (frame.sfd_time >= from && link_kind(frame) == kind &&
        get_mac(frame.data, 6) == StationAddr && frame.data[20] == 8'(named))
      return 1;
  end
  return 0;
endfunction
