// Pin-level ring checkers for tb_ring: frame log, invariants and MAC counts seen at the PHYs

typedef class lrs_ring_watch;

// A ring-control frame that a ring port received good, or a continuity frame a switch sent, for
// the judgement of the topology-change sequences
typedef struct {
  realtime at;
  int      port;
  int      kind;
  int      flags;
  int      seq;
  int      topo_seq;
} lrs_seq_event_t;

// engine enable and role of a switch as the testbench sets them
typedef struct {
  realtime at;
  bit      on;
  bit      manager;
} lrs_engine_event_t;

// One frame sent by a switch port, as its PHY saw it
class lrs_wire_record;
  int       sw;
  int       port;
  realtime  sfd;
  realtime  stop;
  lrs_frame frame;
  bit       lost;   // its cable direction was broken at the SFD
  bit       cut;    // cut on the wire by a cable cut
  bit       corrupted;  // bits flipped by the cable
  bit       inverted;   // FCS complemented by the cable, so received as a sender's abort
  lrs_frame copy;       // the far PHY's copy, which a test may still spoil after the SFD
  bit       good;
  bit       aborted;
  bit       ring;   // ring-control frame
  bit       continuity;
  int       kind;
  int       flags;
  int       seq;
  int       topo_seq;
  mac_t     origin;
  mac_t     da;
  mac_t     sa;
  longint   id;

  function string describe();
    if (ring)
      return $sformatf("S%0d.port%0d ring type %0d flags %02h seq %0d topo %0d at %.3f us", sw,
                       port, kind, flags, seq, topo_seq, sfd / 1000.0);
    return $sformatf("S%0d.port%0d data id %0d da %012h sa %012h at %.3f us", sw, port, id, da,
                     sa, sfd / 1000.0);
  endfunction
endclass

class lrs_wire_tap extends lrs_frame_sink;
  lrs_ring_watch watch;
  int sw;
  int port;
  bit at_end;

  function new(lrs_ring_watch watch, int sw, int port, bit at_end);
    this.watch = watch;
    this.sw = sw;
    this.port = port;
    this.at_end = at_end;
  endfunction

  virtual function void put(lrs_frame frame);
    if (at_end) watch.frame_end(sw, port, frame);
    else watch.frame_start(sw, port, frame);
  endfunction
endclass

class lrs_ring_watch;
  localparam int NumSwitches = 4;
  // Flush to the first SFD that must see it. A frame checked at dequeue before the flush may
  // still wait for a continuity frame being handed over, one 64-byte frame and its gap.
  localparam realtime FlushMargin = 12_000.0;
  localparam realtime OpenGrace = 10_000.0;    // opening decision to its topology change SFD
  localparam realtime PollPeriod = 25_000.0;
  localparam int ContinuityType = 5;
  // A port sends a continuity frame once no word has been handed to its MAC for 10 us, and a
  // frame that becomes ready meanwhile waits for it. The gap between two frames at the pins may
  // therefore reach 10 us, one 64-byte frame time and about 2 us of MAC latency.
  localparam realtime IdleLimit = 18_000.0;
  // A port hears nothing 29 to 31 us after the end of the last frame it received. The flag is
  // decided when its word is handed to the MAC. The hand-over runs from shortly before the SFD
  // to about 2 us after it, and the flag byte (byte 15) is on the pins 1.2 us after the SFD, so
  // the decision falls between FlagLead before and FlagLag after the SFD. A frame that left back
  // to back behind another was handed over from the moment the MAC took the last byte of that
  // one, MacLead before it ended, so its decision can be that early.
  localparam realtime HeardLimit = 29_000.0;
  localparam realtime FlagLead = 3_000.0;
  localparam realtime FlagLag = 1_200.0;
  // a continuity frame may still leave for a hand-over that began before the disable
  localparam realtime DisableGrace = 8_000.0;
  // The first word of a continuity frame is handed over at most 3 us before its SFD, and a
  // received frame is polled up to 1 us after its end and acted on about 1 us after that.
  localparam realtime SampleLead = 6_000.0;
  localparam realtime SampleLag = 1_000.0;
  // A manager's change leaves after one frame in progress on its port, at most a 1522-byte one,
  // and the continuity frame after its flush goes out ahead of it.
  localparam realtime ChangeDelay = 140_000.0;
  // The continuity frame after a flush waits for the frames offered to the MAC before it, at most
  // a 1522-byte frame and a continuity frame. A flush falls up to 1 us before the poll that saw
  // its frame end, and a frame reaches an idle MAC's pins 0.75 to 1.5 us after its first word is
  // offered. Two frames less than BackToBack apart at the pins left back to back.
  localparam realtime EchoLimit = 140_000.0;
  localparam realtime FlushEarly = 900.0;
  localparam realtime HandoverSfd = 2_000.0;
  localparam realtime BackToBack = 2_500.0;
  localparam realtime MacLead = 4_500.0;

  lrs_rmii_phy   phy[NumSwitches][4];
  lrs_cable      cable[NumSwitches];
  lrs_switch_env env[NumSwitches];
  mac_t          switch_mac[NumSwitches];
  mac_t          station_mac[NumSwitches][4];
  int            manager = 0;
  int            primary = 0;
  bit            ring_mode;   // ring engines enabled in this test
  bit            polling;

  lrs_wire_record records[$];
  lrs_wire_record ring_log[$];
  lrs_wire_record inflight[NumSwitches][2][$];
  int             errors;
  realtime        last_data_at;

  // manager secondary: blocking from block_from until an opening
  bit             blocking;
  realtime        block_from;
  int             newest_change = -1;
  realtime        newest_change_at;
  realtime        open_times[$];
  lrs_wire_record leak_suspects[$];
  int             leaks_checked;

  // flushes seen at the pins, and the frames whose forwarding they constrain
  realtime        flush_times[NumSwitches][$];
  realtime        learn_seen[NumSwitches][2][mac_t][$];
  lrs_wire_record stale_suspects[$];
  realtime        stale_flush[$];
  int             stale_checked;
  int             entry_checked;
  realtime        link_events[NumSwitches][2][$];
  int             polls;
  int             polls_judged;

  // continuity frames and idle ring ports
  realtime        last_activity_at;  // end of the last frame other than a continuity frame
  int             continuity_sent[NumSwitches][2];
  bit             engine_on[NumSwitches];
  realtime        engine_changed[NumSwitches];
  realtime        longest_idle[NumSwitches][2];
  realtime        arrivals[NumSwitches][2][$];  // ends of the recent frames at each ring port
  bit             arrival_bad[NumSwitches][2][$];  // and whether each had an FCS error
  realtime        last_arrival[NumSwitches][2];      // end of the last frame, good or bad
  int             flagged[NumSwitches][2];
  int             idle_errors;
  bit             idle_watching;

  // topology-change sequences and closing rounds
  lrs_seq_event_t    received[NumSwitches][$];
  lrs_seq_event_t    shown[NumSwitches][$];
  lrs_engine_event_t engine_log[NumSwitches][$];
  lrs_frame          playing[NumSwitches][2];
  realtime           off_from[NumSwitches][2][$];  // spans with the link down or in reset
  realtime           off_to[NumSwitches][2][$];
  int                seq_checked;
  int                echo_checked;
  int                close_checked;
  int                seq_errors;
  int                seq_errors_of[4];  // shown sequences, continuity after flushes, order, closing
  // one enable of the manager, for the closing rounds
  lrs_wire_record    close_own[$];
  int                close_value[$];
  realtime           close_back[int][2];
  realtime           close_shown_at[$];
  int                close_shown_seq[$];

  function new(lrs_rmii_phy phys[NumSwitches][4], lrs_cable cables[NumSwitches],
               lrs_switch_env envs[NumSwitches]);
    phy = phys;
    cable = cables;
    env = envs;
    for (int s = 0; s < NumSwitches; s++) begin
      for (int p = 0; p < 4; p++) begin
        lrs_wire_tap tap_end = new(this, s, p, 1);
        phy[s][p].sinks.push_back(tap_end);
        if (p < 2) begin
          lrs_wire_tap tap_start = new(this, s, p, 0);
          phy[s][p].stream_taps.push_back(tap_start);
        end
      end
    end
  endfunction

  function void error(string text);
    errors++;
    tb_error($sformatf("ring check: %s", text));
  endfunction

  function int secondary();
    return 1 - primary;
  endfunction

  function bit local_mac(int sw, mac_t mac);
    if (mac == switch_mac[sw] || mac == switch_mac[sw] + 48'h10) return 1;
    for (int p = 2; p < 4; p++) if (mac == station_mac[sw][p]) return 1;
    return 0;
  endfunction

  function int home_of(mac_t mac);
    for (int s = 0; s < NumSwitches; s++) if (local_mac(s, mac)) return s;
    return -1;
  endfunction

  // far end of a ring port and the cable between them
  function void far_end(int sw, int port, output int far_sw, output int far_port, output int k,
                        output int direction);
    if (port == 1) begin
      far_sw = (sw + 1) % NumSwitches;
      far_port = 0;
      k = sw;
      direction = 0;
    end else begin
      far_sw = (sw + NumSwitches - 1) % NumSwitches;
      far_port = 1;
      k = far_sw;
      direction = 1;
    end
  endfunction

  // Receive SFD and end at the far switch. The far PHY starts the frame at its first clock
  // edge after the cable delay and sends the preamble again, so both times trail the sender's
  // by the delay and 32 reference clocks. One more clock is added as an upper bound.
  function realtime arrival(lrs_wire_record rec, bit at_end);
    int far_sw, far_port, k, direction;
    far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    return (at_end ? rec.stop : rec.sfd) + cable[k].delay + 33.0 * 20.0 * 1.0001;
  endfunction

  // frame taps

  function void frame_start(int sw, int port, lrs_frame frame);
    lrs_wire_record rec = new();
    int far_sw, far_port, k, direction;
    far_end(sw, port, far_sw, far_port, k, direction);
    rec.sw = sw;
    rec.port = port;
    rec.frame = frame;
    rec.sfd = frame.sfd_time;
    // the far PHY drops what arrives while its link is down
    rec.lost = cable[k].broken[direction] || !phy[far_sw][far_port].link;
    // the cable has just queued its copy, with any bit flips, at the far PHY
    for (int i = 0; i < phy[far_sw][far_port].pending.size(); i++)
      if (phy[far_sw][far_port].pending[i].feed == frame) begin
        rec.copy = phy[far_sw][far_port].pending[i];
        rec.corrupted = rec.copy.corrupted;
      end
    inflight[sw][port].push_back(rec);
  endfunction

  function void frame_end(int sw, int port, lrs_frame frame);
    lrs_wire_record rec;
    if (port < 2) begin
      for (int i = 0; i < inflight[sw][port].size(); i++)
        if (inflight[sw][port][i].frame == frame) begin
          rec = inflight[sw][port][i];
          inflight[sw][port].delete(i);
          break;
        end
      if (rec == null) begin
        error($sformatf("S%0d.port%0d: frame end without its SFD", sw, port));
        return;
      end
    end else begin
      rec = new();
      rec.sw = sw;
      rec.port = port;
      rec.frame = frame;
      rec.sfd = frame.sfd_time;
    end
    rec.stop = $realtime;
    if (rec.copy != null) begin
      rec.corrupted |= rec.copy.corrupted;
      rec.inverted = rec.copy.abort_on_cable;
    end
    decode(rec);
    if (port < 2 && !rec.lost) note_arrival(rec);
    if (!rec.ring) last_data_at = rec.stop;
    if (!rec.continuity) last_activity_at = rec.stop;
    records.push_back(rec);
    if (rec.continuity) begin
      check_continuity(rec);
      return;
    end
    if (port < 2) ring_port_frame(rec);
    if (ring_mode && sw == manager && port != secondary() && rec.good && !rec.ring && blocking &&
        rec.sfd > block_from)
      judge_entry(rec);
  endfunction

  function void decode(lrs_wire_record rec);
    byte_q_t data = rec.frame.data;
    rec.good = rec.frame.fcs_ok();
    rec.aborted = rec.frame.aborted();
    rec.da = rec.frame.da();
    rec.sa = rec.frame.sa();
    rec.id = rec.frame.has_uid ? longint'(rec.frame.uid) : -1;
    if (data.size() >= 21 && rec.da == env[rec.sw].model.ring_group &&
        get_be(data, 12, 2) == 64'(env[rec.sw].model.ring_etype)) begin
      rec.ring = 1;
      rec.kind = int'(data[OffsetType] & 8'h0F);
      rec.flags = int'(data[OffsetFlags]);
      rec.seq = int'(get_be(data, OffsetSeq, 2));
      rec.topo_seq = int'(get_be(data, OffsetTopoSeq, 2));
      rec.origin = rec.sa;
      rec.continuity = rec.kind == ContinuityType;
    end
  endfunction

  function void ring_port_frame(lrs_wire_record rec);
    int far_sw, far_port, k, direction;
    far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    if (rec.ring) begin
      ring_log.push_back(rec);
      if (rec.good) ring_frame(rec, far_sw);
      return;
    end
    if (!rec.good) return;

    // learning evidence at the far switch
    if (!rec.lost) learn_seen[far_sw][far_port][rec.sa].push_back(arrival(rec, 1));

    if (!ring_mode) return;
    if (rec.sw == manager && rec.port == secondary() && blocking && rec.sfd > block_from)
      leak_suspects.push_back(rec);
    stale_port(rec);
  endfunction

  // Topology changes: the manager's own ones move its secondary, every one flushes. A copy of a
  // change marked closed that was queued before an opening leaves after the urgent change that
  // overtook it, so a copy older than the newest change since the engine started is skipped.
  function void ring_frame(lrs_wire_record rec, int far_sw);
    if (rec.kind != RING_TOPO) return;
    if (!rec.lost && far_sw != manager) flush_times[far_sw].push_back(arrival(rec, 1));
    if (rec.sw != manager || rec.origin != switch_mac[manager]) return;
    if (engine_changed[manager] > newest_change_at) newest_change = -1;
    if (newest_change >= 0 && newer16(newest_change, rec.seq)) return;
    newest_change = rec.seq;
    newest_change_at = rec.sfd;
    if (flush_times[manager].size() == 0 || flush_times[manager][$] < rec.sfd - 1_000.0)
      flush_times[manager].push_back(rec.sfd);
    if (rec.flags[FlagOpen]) begin
      if (open_times.size() == 0 || open_times[$] < rec.sfd - 100_000.0)
        open_times.push_back(rec.sfd);
      if (blocking)
        $display("ring: manager opened, topology change %0d at %.3f us", rec.seq, rec.sfd / 1000.0);
      blocking = 0;
    end else if (!blocking) begin
      blocking = 1;
      block_from = rec.sfd;
      $display("ring: manager closed, topology change %0d at %.3f us", rec.seq, rec.sfd / 1000.0);
    end
  endfunction

  // The engine set-up starts the manager closed, with its secondary blocking from the enable on
  function void engine_started(realtime at, int primary_port);
    ring_mode = 1;
    primary = primary_port;
    blocking = 1;
    block_from = at;
    newest_change = -1;
  endfunction

  // A manager whose engine is off takes its ring ports from RegPortState, so the port blocked
  // there is judged as the secondary until the engine starts again.
  function void engine_stopped(realtime at, int blocked_port);
    primary = 1 - blocked_port;
    blocking = 1;
    block_from = at;
    newest_change = -1;
  endfunction

  // A client flushes when a ring port becomes Disabled. A port that fails finds its link down or
  // its cable broken here, and one that returns flushes nothing. A port that had heard nothing
  // for 31 us was already silent, so its flush came then and not with the link.
  function void link_event(int sw, int port, realtime at = $realtime);
    int far_sw, far_port, k, direction;
    bit down;
    if (port >= 2) return;
    link_events[sw][port].push_back(at);
    if (sw == manager) return;
    far_end(sw, port, far_sw, far_port, k, direction);
    down = !phy[sw][port].link || cable[k].broken[0] || cable[k].broken[1];
    if (!down) return;
    if (at - last_arrival[sw][port] > 31_000.0) flush_times[sw].push_back(last_arrival[sw][port] + 31_000.0);
    else flush_times[sw].push_back(at);
  endfunction

  // Frames on the wire of cable k, or queued at its far PHYs, are cut with it
  function void cable_cut(int k, int direction = 2);
    for (int d = 0; d < 2; d++) begin
      lrs_rmii_phy far = cable[k].side[1-d];
      if (direction != 2 && direction != d) continue;
      for (int i = 0; i < far.pending.size(); i++)
        if (far.pending[i].source == cable[k].name) mark_cut(far.pending[i].feed);
      if (far.current != null && far.current.source == cable[k].name) mark_cut(far.current.feed);
    end
  endfunction

  function void mark_cut(lrs_frame frame);
    foreach (records[i]) if (records[i].frame == frame) records[i].cut = 1;
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 2; p++)
        for (int i = 0; i < inflight[s][p].size(); i++)
          if (inflight[s][p][i].frame == frame) inflight[s][p][i].cut = 1;
  endfunction

  // After a flush every FDB entry of ports 0 and 1 is dead, so a unicast frame looked up later
  // leaves on one ring port only if its destination was learned there since the flush, and is
  // otherwise flooded. A frame that left a ring port more than FlushMargin after the flush (16
  // cycles for the FDB, the rest for a frame already handed to the MAC) on that port alone,
  // to a remote station not seen as a source on that port since, went to a stale port. Limits:
  // a flood copy that every other port tail-dropped looks like a stale frame, a learn from a
  // frame that the drop window discarded is taken as a learn, and the flush time of a client is
  // taken at the end of the topology change it received, not at its own decision.
  function void stale_port(lrs_wire_record rec);
    realtime flush_at = -1.0;
    int home;
    if (rec.id < 0 || rec.da[40]) return;
    home = home_of(rec.da);
    if (home < 0 || home == rec.sw) return;
    for (int i = 0; i < flush_times[rec.sw].size(); i++)
      if (flush_times[rec.sw][i] + FlushMargin < rec.sfd) flush_at = flush_times[rec.sw][i];
    if (flush_at < 0.0) return;
    if (learn_seen[rec.sw][rec.port].exists(rec.da))
      for (int i = 0; i < learn_seen[rec.sw][rec.port][rec.da].size(); i++)
        if (learn_seen[rec.sw][rec.port][rec.da][i] > flush_at &&
            learn_seen[rec.sw][rec.port][rec.da][i] < rec.sfd)
          return;
    stale_suspects.push_back(rec);
    stale_flush.push_back(flush_at);
  endfunction

  // Judged once every copy of a suspect has left: flooded copies clear it
  function void judge_stale();
    foreach (stale_suspects[i]) begin
      lrs_wire_record rec = stale_suspects[i];
      bit flooded = 0;
      foreach (records[j])
        if (records[j].sw == rec.sw && records[j].port != rec.port && records[j].id == rec.id &&
            records[j].sfd > rec.sfd - 2_000_000.0)
          flooded = 1;
      stale_checked++;
      if (!flooded) begin
        error($sformatf("stale port: %s went to %012h on that port alone, %.3f us after a flush at %.3f us",
                        rec.describe(), rec.da, (rec.sfd - stale_flush[i]) / 1000.0,
                        stale_flush[i] / 1000.0));
        trace(rec.id);
      end
    end
    stale_suspects.delete();
    stale_flush.delete();
  endfunction

  // A data frame on the blocking secondary is excused only by an opening that follows within
  // OpenGrace, the longest the urgent topology change can take to abort it after the decision.
  function void judge_leaks(bit final_pass);
    lrs_wire_record keep[$];
    foreach (leak_suspects[i]) begin
      lrs_wire_record rec = leak_suspects[i];
      bit excused = 0;
      foreach (open_times[j])
        if (open_times[j] >= rec.sfd - 1_000.0 && open_times[j] <= rec.sfd + OpenGrace) excused = 1;
      if (!excused && !final_pass && $realtime < rec.sfd + OpenGrace + 200_000.0) begin
        keep.push_back(rec);
        continue;
      end
      leaks_checked++;
      if (!excused)
        error($sformatf("data frame left the blocking secondary: %s (blocking since %.3f us)",
                        rec.describe(), block_from / 1000.0));
    end
    leak_suspects = keep;
  endfunction

  // A data frame that leaves the manager on a port other than the secondary while it blocks
  // must have come in on another port. Frames of the manager's own stations and CPU, and
  // frames for its CPU, are not judged.
  function void judge_entry(lrs_wire_record rec);
    realtime via_primary = -1.0;
    realtime via_secondary = -1.0;
    if (!ring_mode || rec.id < 0 || local_mac(manager, rec.sa)) return;
    foreach (records[i]) begin
      lrs_wire_record in_rec = records[i];
      int far_sw, far_port, k, direction;
      if (in_rec.port >= 2 || in_rec.id != rec.id || in_rec.lost || !in_rec.good) continue;
      far_end(in_rec.sw, in_rec.port, far_sw, far_port, k, direction);
      if (far_sw != manager) continue;
      if (far_port == primary && arrival(in_rec, 1) <= rec.sfd) via_primary = arrival(in_rec, 1);
      if (far_port == secondary()) via_secondary = arrival(in_rec, 0);
    end
    entry_checked++;
    if (via_primary < 0.0 && via_secondary > block_from + 1_000.0 && blocking)
      error($sformatf("data frame entered through the blocking secondary: %s", rec.describe()));
  endfunction

  // Register view of invariant (a): whenever the manager reads closed or loss, its primary
  // forwards and its secondary blocks. The state is read before and after the port
  // status, and a poll near a link change of the manager's ring ports is not judged.
  task poll_manager();
    logic [31:0] state_first, status, state_second;
    realtime started = $realtime;
    bit recent = 0;
    bit primary_silent;
    env[manager].read(RegRingStatus, state_first);
    env[manager].read(RegPortStatus, status);
    env[manager].read(RegRingStatus, state_second);
    polls++;
    for (int p = 0; p < 2; p++)
      for (int i = 0; i < link_events[manager][p].size(); i++)
        if (link_events[manager][p][i] > started - 20_000.0) recent = 1;
    if (recent || state_first[1:0] != state_second[1:0] || state_first[2] != state_second[2]) return;
    if (!(state_first[1:0] inside {RING_CLOSED, RING_LOSS}) && !state_first[2]) return;
    polls_judged++;
    // A secondary whose link is down is Disabled, which blocks as well. A silent primary is
    // Disabled too. In one-way loss it is only one end of the fault, and while another manager
    // is seen the ring does not open, so in these two cases the ring may keep its state. Both
    // status reads must show the port silent.
    primary_silent = state_first[7+primary] && state_second[7+primary] &&
                     ((state_first[1:0] == RING_LOSS && state_first[3] && state_second[3]) ||
                      state_first[2]);
    if (!(status[2*primary+:2] == lrs_pkg::PORT_FORWARDING ||
          (primary_silent && status[2*primary+:2] == lrs_pkg::PORT_DISABLED)) ||
        !(status[2*secondary()+:2] inside {lrs_pkg::PORT_BLOCKING, lrs_pkg::PORT_DISABLED}))
      error($sformatf("manager reads ring status 0x%08h but port status 0x%08h (primary %0d must forward, secondary block)",
                      state_first, status, primary));
  endtask

  task run_poller();
    polling = 1;
    while (polling) begin
      #(PollPeriod);
      if (!polling) break;
      poll_manager();
      judge_leaks(0);
    end
  endtask

  // first ring-control frame of the manager's making sent by one switch since a time
  function lrs_wire_record find_ring(int sw, int kind, int flag_mask, int flag_value,
                                     realtime since, int port = -1);
    int first = ring_log.size();
    // the log is in order of frame ends, so the search starts shortly before the time
    while (first > 0 && ring_log[first-1].sfd > since - 200_000.0) first--;
    for (int i = first; i < ring_log.size(); i++) begin
      lrs_wire_record rec = ring_log[i];
      if (rec.sw == sw && rec.kind == kind && (rec.flags & flag_mask) == flag_value &&
          rec.sfd > since && (port < 0 || rec.port == port) && rec.good &&
          rec.origin == switch_mac[manager])
        return rec;
    end
    return null;
  endfunction

  // MAC counters from the pins. Every frame a switch sent is in the log, and a ring port
  // receives what its neighbour sent unless the cable lost or cut it. A station port receives
  // what its station sent. Returns per port and counter the expected value, and marks the
  // counters that the pins cannot decide: transmit counts of a port that aborted or cut a frame
  // (the specification does not say whether such a frame is counted as sent) and the receive
  // error counters of a port that got a frame cut by a cable.
  function void pin_counts(ref longint unsigned count[NumSwitches][4][lrs_pkg::NumMacCnt],
                           ref bit unknown[NumSwitches][4][lrs_pkg::NumMacCnt],
                           input lrs_station stations[NumSwitches][2], input int sent_before[NumSwitches][2]);
    foreach (count[s, p, k]) begin
      count[s][p][k] = 0;
      unknown[s][p][k] = 0;
    end
    foreach (records[i]) begin
      lrs_wire_record rec = records[i];
      int far_sw, far_port, k, direction;
      if (rec.good) begin
        count[rec.sw][rec.port][lrs_pkg::MAC_CNT_TX_FRAMES]++;
        count[rec.sw][rec.port][lrs_pkg::MAC_CNT_TX_BYTES] += rec.frame.size() - 4;
      end else begin
        unknown[rec.sw][rec.port][lrs_pkg::MAC_CNT_TX_FRAMES] = 1;
        unknown[rec.sw][rec.port][lrs_pkg::MAC_CNT_TX_BYTES] = 1;
      end
      if (rec.port >= 2 || rec.lost) continue;
      far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
      if (rec.cut) begin
        for (int c = 0; c < lrs_pkg::NumMacCnt; c++)
          if (c != lrs_pkg::MAC_CNT_TX_FRAMES && c != lrs_pkg::MAC_CNT_TX_BYTES) unknown[far_sw][far_port][c] = 1;
        continue;
      end
      begin
        lrs_model_pkg::rx_fault_t fault;
        lrs_model_pkg::rx_class_e cls;
        fault = lrs_model_pkg::NoFault;
        fault.bad_fcs = !rec.good || rec.corrupted;
        fault.abort_fcs = rec.aborted || rec.inverted;
        fault.trailing_bits = 2 * rec.frame.tail_dibits.size();
        cls = lrs_model_pkg::rx_classify(rec.frame.size(), rec.frame.is_tagged(), fault);
        if (cls == lrs_model_pkg::RX_GOOD) begin
          count[far_sw][far_port][lrs_pkg::MAC_CNT_RX_FRAMES]++;
          count[far_sw][far_port][lrs_pkg::MAC_CNT_RX_BYTES] += rec.frame.size() - 4;
        end else count[far_sw][far_port][lrs_model_pkg::rx_class_counter(cls)]++;
      end
    end
    for (int s = 0; s < NumSwitches; s++)
      for (int l = 0; l < 2; l++)
        for (int i = sent_before[s][l]; i < stations[s][l].sent.size(); i++) begin
          lrs_frame frame = stations[s][l].sent[i];
          count[s][l+2][lrs_pkg::MAC_CNT_RX_FRAMES]++;
          count[s][l+2][lrs_pkg::MAC_CNT_RX_BYTES] += frame.size() - 4;
        end
  endfunction

  // Captures of ring PHYs may hold data frames that the switch aborted for an urgent frame
  function void allow_aborted();
    for (int s = 0; s < NumSwitches; s++)
      for (int p = 0; p < 2; p++) begin
        int aborted = 0;
        foreach (records[i])
          if (records[i].sw == s && records[i].port == p && records[i].aborted) aborted++;
        phy[s][p].pcap.bad_fcs_allowed += aborted;
      end
  endfunction

  // every transmission of one data frame, for the log of a failure
  function void trace(longint id);
    foreach (records[i])
      if (records[i].id == id)
        $display("  frame %0d: %s, ends %.3f us%s%s%s%s", id, records[i].describe(),
                 records[i].stop / 1000.0, records[i].good ? "" : " bad FCS",
                 records[i].aborted ? " aborted" : "", records[i].lost ? " lost on the cable" : "",
                 records[i].cut ? " cut" : "");
  endfunction

  // ring-control frames sent in a time span, for the log of a failure
  function void dump_ring(realtime from, realtime to);
    foreach (ring_log[i])
      if (ring_log[i].sfd >= from && ring_log[i].sfd <= to)
        $display("  %s origin %012h%s%s%s", ring_log[i].describe(), ring_log[i].origin,
                 ring_log[i].good ? "" : " bad FCS", ring_log[i].lost ? " lost on the cable" : "",
                 ring_log[i].cut ? " cut" : "");
  endfunction

  // continuity frames

  function void note_arrival(lrs_wire_record rec);
    int far_sw, far_port, k, direction;
    realtime ends = arrival(rec, 1);
    far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
    if (ends > last_arrival[far_sw][far_port]) last_arrival[far_sw][far_port] = ends;
    // Frames aborted by their sender are neither good nor errors, and so are those whose FCS the
    // cable complemented. One cut on the cable is taken as an error, which can only make a flag
    // look allowed.
    if (rec.aborted || rec.inverted) return;
    arrivals[far_sw][far_port].push_back(ends);
    arrival_bad[far_sw][far_port].push_back(!rec.good || rec.corrupted || rec.cut);
    if (arrivals[far_sw][far_port].size() > 16) begin
      void'(arrivals[far_sw][far_port].pop_front());
      void'(arrival_bad[far_sw][far_port].pop_front());
    end
  endfunction

  // Whether a ring port surely heard its neighbour when it decided the flag of a frame sent at
  // sfd: a good frame reached it before the earliest decision and within HeardLimit before the
  // latest one, and fewer than two bad frames followed that one up to the latest decision. A
  // good frame that may have ended after the decision is left out.
  function bit heard(int sw, int port, realtime sfd, realtime earliest);
    int bad = 0;
    for (int i = arrivals[sw][port].size() - 1; i >= 0; i--) begin
      realtime at = arrivals[sw][port][i];
      if (at > sfd + FlagLag) continue;
      if (arrival_bad[sw][port][i]) bad++;
      else if (at <= earliest) return bad < 2 && at > sfd + FlagLag - HeardLimit;
    end
    return 0;
  endfunction

  // Earliest hand-over of a frame that a port sent, from the end of the frame before it
  function realtime handed_from(lrs_wire_record rec);
    realtime earliest = rec.sfd - FlagLead;
    for (int i = records.size() - 1; i >= 0; i--) begin
      lrs_wire_record previous = records[i];
      if (previous == rec || previous.sw != rec.sw || previous.port != rec.port || previous.stop > rec.sfd)
        continue;
      if (rec.sfd - previous.stop <= BackToBack && previous.stop - MacLead < earliest)
        earliest = previous.stop - MacLead;
      break;
    end
    return earliest;
  endfunction

  // 0 while too little of a frame has arrived to tell, 1 for a continuity frame, 2 for any other
  function int frame_class(int sw, lrs_frame frame);
    lrs_frame bytes = (frame.feed != null) ? frame.feed : frame;
    byte_q_t data = bytes.data;
    if (data.size() < 15) return bytes.complete ? 2 : 0;
    if (get_mac(data, 0) == env[sw].model.ring_group &&
        get_be(data, 12, 2) == 64'(env[sw].model.ring_etype) &&
        int'(data[OffsetType] & 8'h0F) == ContinuityType)
      return 1;
    return 2;
  endfunction

  // Whether a ring port has a frame other than a continuity frame on its pins or queued toward
  // them. A frame too short to tell is reported in undecided.
  function bit ring_port_busy(int sw, int port, output bit undecided);
    lrs_rmii_phy port_phy = phy[sw][port];
    bit busy = 0;
    undecided = 0;
    foreach (inflight[sw][port][i])
      case (frame_class(sw, inflight[sw][port][i].frame))
        0: undecided = 1;
        2: busy = 1;
        default: ;
      endcase
    if (port_phy.vif.tx_en === 1'b1 && inflight[sw][port].size() == 0) undecided = 1;
    if (port_phy.current != null)
      case (frame_class(sw, port_phy.current))
        0: undecided = 1;
        2: busy = 1;
        default: ;
      endcase
    foreach (port_phy.pending[i])
      case (frame_class(sw, port_phy.pending[i]))
        0: undecided = 1;
        2: busy = 1;
        default: ;
      endcase
    return busy;
  endfunction

  // Layout of a continuity frame, and the ports and times it may leave on
  function void check_continuity(lrs_wire_record rec);
    byte_q_t data = rec.frame.data;
    string where = $sformatf("S%0d.port%0d continuity frame at %.3f us", rec.sw, rec.port,
                             rec.sfd / 1000.0);
    if (rec.port >= 2) begin
      error($sformatf("%s: sent on a station port", where));
      return;
    end
    continuity_sent[rec.sw][rec.port]++;
    if (!engine_on[rec.sw] && rec.sfd > engine_changed[rec.sw] + DisableGrace)
      error($sformatf("%s: sent %.3f us after the engine was disabled", where,
                      (rec.sfd - engine_changed[rec.sw]) / 1000.0));
    if (!rec.good) begin
      error($sformatf("%s: bad FCS%s", where, rec.aborted ? " (aborted)" : ""));
      return;
    end
    if (data.size() != 64) begin
      error($sformatf("%s: %0d bytes with the FCS, expected 64", where, data.size()));
      return;
    end
    if (rec.sa != env[rec.sw].model.station)
      error($sformatf("%s: origin %012h, expected the station address %012h", where, rec.sa,
                      env[rec.sw].model.station));
    // Flag bit 0 says the sending port hears nothing. We only check that it is clear while the
    // port clearly hears its neighbour, not that it is set in every frame that should carry it.
    if ((data[OffsetFlags] & 8'hFE) != 0)
      error($sformatf("%s: flags 0x%02h, only bit 0 may be set", where, data[OffsetFlags]));
    if ((data[OffsetFlags] & 8'h01) != 0) begin
      flagged[rec.sw][rec.port]++;
      if (heard(rec.sw, rec.port, rec.sfd, handed_from(rec)))
        error($sformatf("%s: flagged as hearing nothing, but a good frame reached the port within %.1f us before",
                        where, (HeardLimit - FlagLag) / 1000.0));
    end
    for (int b = OffsetFlags + 1; b < 60; b++) begin
      byte unsigned expected = (b == 20) ? 8'(rec.port) : 8'h00;
      if (b == OffsetSeq || b == OffsetSeq + 1) continue;
      if (data[b] != expected) begin
        error($sformatf("%s: byte %0d is 0x%02h, expected 0x%02h", where, b, data[b], expected));
        break;
      end
    end
    shown[rec.sw].push_back('{at: rec.sfd, port: rec.port, kind: ContinuityType, flags: 0,
                              seq: int'(get_be(data, OffsetSeq, 2)), topo_seq: 0});
  endfunction

  // Polls every ring port once a microsecond. A port counts as idle from the end of its last
  // frame at the pins, and only while its engine is enabled, its core and RMII domain are out of
  // reset and its link is up, so each of these restarts the idle time.
  task run_idle_check();
    realtime idle_from[NumSwitches][2];
    bit active[NumSwitches][2];
    bit reported[NumSwitches][2];
    idle_watching = 1;
    foreach (active[s, p]) begin
      active[s][p] = 0;
      reported[s][p] = 0;
      longest_idle[s][p] = 0.0;
    end
    while (idle_watching) begin
      #(1_000.0);
      for (int s = 0; s < NumSwitches; s++) begin
        bit on = env[s].model.ring_engine_on() && env[s].apb.vif.rst_n === 1'b1;
        bit manager_role = env[s].model.ctrl[CtrlRingManager];
        if (on != engine_on[s] || engine_log[s].size() == 0 ||
            engine_log[s][$].manager != manager_role) begin
          if (on != engine_on[s]) engine_changed[s] = $realtime;
          engine_on[s] = on;
          engine_log[s].push_back('{at: $realtime, on: on, manager: manager_role});
        end
        for (int p = 0; p < 2; p++) begin
          bit now_active = on && phy[s][p].link && phy[s][p].vif.rst_n === 1'b1;
          realtime from;
          poll_received(s, p);
          if (!now_active || !active[s][p] || phy[s][p].vif.tx_en === 1'b1) begin
            idle_from[s][p] = $realtime;
            reported[s][p] = 0;
          end
          active[s][p] = now_active;
          if (!now_active) continue;
          from = (phy[s][p].end_time > idle_from[s][p]) ? phy[s][p].end_time : idle_from[s][p];
          if ($realtime - from > longest_idle[s][p]) longest_idle[s][p] = $realtime - from;
          if ($realtime - from > IdleLimit && !reported[s][p]) begin
            reported[s][p] = 1;
            idle_errors++;
            error($sformatf("S%0d.port%0d idle at the pins since %.3f us with the engine enabled and the link up, beyond the %.1f us allowed",
                            s, p, from / 1000.0, IdleLimit / 1000.0));
          end
        end
      end
    end
  endtask

  // topology-change sequences, continuity frames after flushes and closing rounds

  localparam int OffsetCloseSeq = 22;

  function automatic bit newer16(int a, int b);
    return ((a - b) & 16'hFFFF) != 0 && ((a - b) & 16'hFFFF) < 16'h8000;
  endfunction

  function int frame_seq(lrs_frame frame, int offset);
    byte_q_t data = frame.data;
    return int'(get_be(data, offset, 2));
  endfunction

  // The frame a ring PHY played toward its switch is taken when the PHY moves on to the next one,
  // so its time is up to one poll after its end. Cut, damaged and RX_ER frames never reach the
  // engine, and neither does a frame that ends while the port is in reset.
  function void poll_received(int s, int p);
    lrs_frame now_playing = phy[s][p].current;
    bit port_up = phy[s][p].link && phy[s][p].vif.rst_n === 1'b1;
    if (!port_up && (off_from[s][p].size() == 0 || off_to[s][p][$] >= 0.0)) begin
      off_from[s][p].push_back($realtime - 1_000.0);
      off_to[s][p].push_back(-1.0);
    end else if (port_up && off_to[s][p].size() != 0 && off_to[s][p][$] < 0.0) begin
      off_to[s][p][$] = $realtime;
    end
    if (playing[s][p] != null && playing[s][p] != now_playing)
      frame_received(s, p, playing[s][p]);
    playing[s][p] = now_playing;
  endfunction

  function void frame_received(int s, int p, lrs_frame frame);
    byte_q_t data = frame.data;
    int kind;
    if (frame.cut || frame.abort_on_cable || frame.flips.size() != 0 || !frame.fcs_ok() ||
        frame.rx_er_dibit != NoDibit || data.size() < 28)
      return;
    if (phy[s][p].vif.rst_n !== 1'b1) return;
    if (get_mac(data, 0) != env[s].model.ring_group ||
        get_be(data, 12, 2) != 64'(env[s].model.ring_etype))
      return;
    kind = int'(data[OffsetType] & 8'h0F);
    if (!(kind inside {RING_TEST, RING_TOPO, RING_LINK_DOWN})) return;
    // own frames are marked by a negative port
    received[s].push_back('{at: $realtime,
                            port: (get_mac(data, 6) == env[s].model.station) ? -1 - p : p,
                            kind: kind, flags: int'(data[OffsetFlags]),
                            seq: int'(get_be(data, OffsetSeq, 2)),
                            topo_seq: int'(get_be(data, OffsetTopoSeq, 2))});
  endfunction

  function bit port_was_off(int s, int p, realtime from, realtime to);
    for (int i = 0; i < off_from[s][p].size(); i++) begin
      realtime ends = (off_to[s][p][i] < 0.0) ? $realtime : off_to[s][p][i];
      if (off_from[s][p][i] <= to && ends >= from) return 1;
    end
    return 0;
  endfunction

  function bit engine_moved(int s, realtime from, realtime to);
    foreach (engine_log[s][i]) if (engine_log[s][i].at >= from && engine_log[s][i].at <= to) return 1;
    return 0;
  endfunction

  // The first ten errors of each judgement are reported, the rest only counted.
  function void seq_error(int judgement, string text);
    seq_errors++;
    seq_errors_of[judgement]++;
    if (seq_errors_of[judgement] <= 10) error(text);
    else errors++;
  endfunction

  // A switch's topology-change sequence as the pins show it. A client starts from 0 at its enable,
  // takes the first test frame's sequence, a restart frame's and any newer one, and a newer
  // topology change's. A manager starts from 0 and takes the sequence of each change it sends,
  // which it decided up to ChangeDelay before the change's first SFD. Each flush that the pins
  // show is returned with the value after it: a client's on every topology change and link-down
  // report of another station and on every test frame that moves its sequence, a manager's on
  // every topology change it receives once it has started (its first test frame ends any hold).
  function void replay_sequence(int s, ref realtime change_at[$], ref int change_value[$],
                                ref realtime change_early[$], ref realtime flush_at[$],
                                ref int flush_value[$], ref bit flush_moved[$]);
    typedef struct {
      realtime at;
      int      source;  // 0 engine, 1 received, 2 change sent, 3 test frame sent
      int      index;
    } step_t;
    step_t steps[$];
    bit on = 0, manager_role = 0, test_seen = 0, started = 0;
    int value = 0;
    int sent_seen[int];
    foreach (engine_log[s][i]) steps.push_back('{at: engine_log[s][i].at, source: 0, index: i});
    foreach (received[s][i]) steps.push_back('{at: received[s][i].at, source: 1, index: i});
    foreach (ring_log[i])
      if (ring_log[i].sw == s && ring_log[i].good && ring_log[i].origin == switch_mac[s] &&
          ring_log[i].kind inside {RING_TOPO, RING_TEST})
        steps.push_back('{at: ring_log[i].sfd, source: ring_log[i].kind == RING_TOPO ? 2 : 3,
                          index: i});
    steps.sort() with (item.at);
    change_at.delete();
    change_value.delete();
    change_early.delete();
    flush_at.delete();
    flush_value.delete();
    flush_moved.delete();
    change_at.push_back(0.0);
    change_value.push_back(0);
    change_early.push_back(0.0);
    foreach (steps[i]) begin
      int previous = value;
      realtime at = steps[i].at;
      bit flush = 0;
      case (steps[i].source)
        0: begin
          lrs_engine_event_t e = engine_log[s][steps[i].index];
          if (e.on && (!on || e.manager != manager_role)) begin
            value = 0;
            test_seen = 0;
            started = 0;
            sent_seen.delete();
          end
          on = e.on;
          manager_role = e.manager;
        end
        1: begin
          lrs_seq_event_t r = received[s][steps[i].index];
          bit own = r.port < 0;
          if (!on) continue;
          if (manager_role) begin
            flush = r.kind == RING_TOPO && started;
          end else if (!own) begin
            case (r.kind)
              RING_TEST: begin
                if (!test_seen || r.flags[3] || newer16(r.topo_seq, value)) value = r.topo_seq;
                test_seen = 1;
                flush = value != previous;
              end
              RING_TOPO: begin
                if (newer16(r.seq, value)) value = r.seq;
                flush = 1;
              end
              default: flush = 1;
            endcase
          end
        end
        3: if (on && manager_role) started = 1;
        default: begin
          lrs_wire_record rec = ring_log[steps[i].index];
          if (!on || !manager_role || sent_seen.exists(rec.seq)) continue;
          sent_seen[rec.seq] = 1;
          value = rec.seq;
        end
      endcase
      if (value != previous || steps[i].source == 0) begin
        change_at.push_back(at);
        change_value.push_back(value);
        change_early.push_back(steps[i].source == 2 ? ChangeDelay : 0.0);
      end
      if (flush) begin
        flush_at.push_back(at);
        flush_value.push_back(value);
        flush_moved.push_back(value != previous);
      end
    end
  endfunction

  // Bytes 16 and 17 of every continuity frame against the sequence of its switch around the
  // moment its first word was handed over
  function void judge_shown(int s, ref realtime change_at[$], ref int change_value[$],
                            ref realtime change_early[$]);
    foreach (shown[s][i]) begin
      lrs_seq_event_t c = shown[s][i];
      int current = 0;
      bit fits = 0;
      string seen = "";
      for (int j = 0; j < change_at.size(); j++) begin
        if (change_at[j] <= c.at - SampleLead) current = change_value[j];
        else if (change_at[j] - change_early[j] <= c.at + SampleLag) begin
          if (change_value[j] == c.seq) fits = 1;
          seen = {seen, $sformatf(" %0d", change_value[j])};
        end
      end
      if (current == c.seq || (!fits && silent_change(s, c, current))) fits = 1;
      seq_checked++;
      if (!fits)
        seq_error(0, $sformatf("S%0d.port%0d continuity frame at %.3f us carries topology-change sequence %0d, and the switch held %0d%s around it",
                            s, c.port, c.at / 1000.0, c.seq, current,
                            seen == "" ? "" : {" then", seen}));
    end
  endfunction

  // A manager may decide a change that never leaves. An opening while no ring port is up drops
  // it, and an opening replaces a closing change that still waits for the generator or in a queue.
  // Its continuity frames then show a sequence that none of its changes carried in that enable,
  // newer than the one it held and older than every change it sends from then on.
  function bit silent_change(int s, lrs_seq_event_t c, int current);
    realtime from = 0.0;
    realtime to = $realtime + 1.0;
    bit manager_role = 0;
    foreach (engine_log[s][i])
      if (engine_log[s][i].at <= c.at) begin
        from = engine_log[s][i].at;
        manager_role = engine_log[s][i].on && engine_log[s][i].manager;
      end else if (engine_log[s][i].at < to) begin
        to = engine_log[s][i].at;
      end
    if (!manager_role || !newer16(c.seq, current)) return 0;
    foreach (ring_log[i]) begin
      lrs_wire_record rec = ring_log[i];
      if (rec.sw != s || rec.kind != RING_TOPO || !rec.good || rec.origin != switch_mac[s] ||
          rec.sfd < from || rec.sfd > to)
        continue;
      if (rec.seq == c.seq || (rec.sfd >= c.at - SampleLead && !newer16(rec.seq, c.seq))) return 0;
    end
    return 1;
  endfunction

  // Whether frame i of a port may have been offered to the MAC before time f: its SFD follows f
  // too closely for an idle MAC, or it left back to back behind a frame whose last byte the MAC
  // had taken by f (about 4 us before that frame ends at the pins), or behind a continuity frame
  // that was being handed over at f, which a frame offered meanwhile waits for.
  function bit handed_before(ref lrs_wire_record sent[$], input int i, input realtime f);
    if (sent[i].sfd <= f + HandoverSfd) return 1;
    if (i == 0 || sent[i].sfd - sent[i-1].stop > BackToBack) return 0;
    if (sent[i-1].stop - MacLead <= f) return 1;
    if (!sent[i-1].continuity) return 0;
    if (sent[i-1].sfd <= f + HandoverSfd) return 1;
    return i >= 2 && sent[i-1].sfd - sent[i-2].stop <= BackToBack &&
        sent[i-2].stop - MacLead <= f;
  endfunction

  // After each flush every ring port whose link is up sends a continuity frame ahead of any frame
  // from its queues but urgent ones, and behind the frames it had offered to the MAC before. A
  // continuity frame that may have been offered before the flush may be that frame or an older
  // one, so a queue frame may still follow it before the continuity frame of the flush. A
  // continuity frame of the idle count that comes later does not count. A data frame that left
  // after the flush's continuity frame must have been received after the flush.
  function void judge_echoes(int s, ref realtime flush_at[$], ref int flush_value[$],
                             ref bit flush_moved[$], ref lrs_wire_record sent[2][$],
                             ref realtime ingress[longint]);
    foreach (flush_at[i]) begin
      realtime f = flush_at[i];
      if (f + EchoLimit > $realtime || engine_moved(s, f - 2_000.0, f + EchoLimit)) continue;
      for (int p = 0; p < 2; p++) begin
        lrs_wire_record echo = null;
        lrs_wire_record maybe = null;
        lrs_wire_record ahead = null;
        int k = 0;
        int at = -1;
        if (port_was_off(s, p, f - 2_000.0, f + EchoLimit)) continue;
        while (k < sent[p].size() && sent[p][k].sfd <= f - FlushEarly) k++;
        for (int j = k; j < sent[p].size() && echo == null && ahead == null; j++) begin
          lrs_wire_record rec = sent[p][j];
          bit early = handed_before(sent[p], j, f);
          if (rec.ring && urgent_frame(rec)) continue;
          if (rec.continuity) begin
            bit older = flush_moved[i] && newer16(flush_value[i], frame_seq(rec.frame, OffsetSeq));
            if (!early) begin
              if (maybe != null && sent[p][j].sfd - sent[p][j-1].stop > BackToBack) echo = maybe;
              else echo = rec;
            end else if (!older) begin
              if (maybe == null) maybe = rec;
              else echo = rec;
            end
          end else if (!early) begin
            if (maybe != null) echo = maybe;
            else ahead = rec;
          end
        end
        if (echo == null) echo = maybe;
        echo_checked++;
        if (ahead != null) begin
          seq_error(1, $sformatf("S%0d.port%0d: %s left ahead of the continuity frame of the flush at %.3f us",
                                 s, p, ahead.describe(), f / 1000.0));
          continue;
        end
        if (echo == null || echo.sfd > f + EchoLimit) begin
          seq_error(1, $sformatf("S%0d.port%0d: no continuity frame followed the flush at %.3f us within %.0f us",
                                 s, p, f / 1000.0, EchoLimit / 1000.0));
          continue;
        end
        foreach (sent[p][j]) if (sent[p][j] == echo) at = j;
        for (int j = at + 1; j < sent[p].size() && sent[p][j].sfd < echo.sfd + 300_000.0; j++) begin
          lrs_wire_record rec = sent[p][j];
          if (rec.ring || rec.id < 0 || !ingress.exists(rec.id)) continue;
          if (ingress[rec.id] < f - 1_500.0)
            seq_error(2, $sformatf("%s, received at %.3f us, left after the continuity frame at %.3f us that follows the flush at %.3f us",
                                   rec.describe(), ingress[rec.id] / 1000.0, echo.sfd / 1000.0,
                                   f / 1000.0));
        end
      end
    end
  endfunction

  function bit urgent_frame(lrs_wire_record rec);
    return rec.kind == RING_LINK_DOWN || (rec.kind == RING_TOPO && rec.flags[FlagOpen]) ||
        (rec.kind == RING_TEST && rec.flags[FlagUrgent]);
  endfunction

  // End of each data frame's reception at switch s, from its neighbours and its stations
  function void ingress_times(int s, ref realtime ingress[longint]);
    ingress.delete();
    foreach (records[i]) begin
      lrs_wire_record rec = records[i];
      int far_sw, far_port, k, direction;
      if (rec.port >= 2 || rec.ring || rec.id < 0 || rec.lost || !rec.good) continue;
      far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
      if (far_sw != s) continue;
      if (!ingress.exists(rec.id) || arrival(rec, 1) < ingress[rec.id])
        ingress[rec.id] = arrival(rec, 1);
    end
    for (int p = 2; p < 4; p++)
      foreach (env[s].station[p].sent[i]) begin
        lrs_frame frame = env[s].station[p].sent[i];
        realtime ends;
        if (!frame.has_uid || frame.sfd_time == 0.0) continue;
        ends = frame.sfd_time + 80.0 * frame.size();
        if (!ingress.exists(longint'(frame.uid)) || ends < ingress[longint'(frame.uid)])
          ingress[longint'(frame.uid)] = ends;
      end
  endfunction

  // Closing rounds in bytes 22 and 23 of a manager's test frames and topology changes. Each
  // enable starts from 0. The end of the restart sets the round that ended it. A closing, or a
  // link-up round's return on a closed ring, sets that round and decides a change marked closed,
  // which an opening can replace before it leaves. A new value must therefore be the newest round
  // back in both directions when a frame first carries it, and apart from the restart round the
  // continuity frames must show a change decided between that return and that frame, either a
  // change marked closed that carries the value or one that never left. Values never go back,
  // allowing ChangeDelay for a frame offered before a change and sent after it. Reports carry 0.
  function void judge_closing(int s);
    realtime starts[$];
    foreach (engine_log[s][i])
      if (engine_log[s][i].on && engine_log[s][i].manager &&
          (i == 0 || !engine_log[s][i-1].on || !engine_log[s][i-1].manager))
        starts.push_back(engine_log[s][i].at - 1_000.0);
    foreach (ring_log[i]) begin
      lrs_wire_record rec = ring_log[i];
      if (rec.sw != s || !rec.good || rec.origin != switch_mac[s]) continue;
      if (rec.kind inside {RING_LINK_DOWN, RING_LINK_UP} && frame_seq(rec.frame, OffsetCloseSeq) != 0)
        seq_error(3, $sformatf("%s: bytes 22 and 23 hold %0d in a report", rec.describe(),
                            frame_seq(rec.frame, OffsetCloseSeq)));
    end
    foreach (starts[n]) begin
      realtime from = starts[n];
      realtime to = (n + 1 < starts.size()) ? starts[n+1] : $realtime + 1.0;
      realtime first_at[int];
      lrs_wire_record first_of[int];
      int values[$];
      bit sent_change[int];
      bit claimed[int];
      int newest_change = 0;
      int restart_round = -1;
      close_own.delete();
      close_value.delete();
      close_back.delete();
      close_shown_at.delete();
      close_shown_seq.delete();
      foreach (ring_log[i]) begin
        lrs_wire_record rec = ring_log[i];
        if (rec.sw == s && rec.good && rec.origin == switch_mac[s] && rec.sfd > from &&
            rec.sfd < to && rec.kind inside {RING_TEST, RING_TOPO})
          close_own.push_back(rec);
      end
      close_own.sort() with (item.sfd);
      foreach (close_own[i]) close_value.push_back(frame_seq(close_own[i].frame, OffsetCloseSeq));
      foreach (records[i]) begin
        lrs_wire_record rec = records[i];
        int far_sw, far_port, k, direction;
        if (!rec.ring || rec.kind != RING_TEST || rec.origin != switch_mac[s] || !rec.good ||
            rec.lost || rec.cut || rec.corrupted || rec.inverted || rec.sfd < from ||
            rec.sfd > to || rec.port >= 2)
          continue;
        far_end(rec.sw, rec.port, far_sw, far_port, k, direction);
        if (far_sw != s) continue;
        if (!close_back.exists(rec.seq)) close_back[rec.seq] = '{-1.0, -1.0};
        if (close_back[rec.seq][far_port] < 0.0) close_back[rec.seq][far_port] = arrival(rec, 1);
      end
      foreach (shown[s][i])
        if (shown[s][i].at > from && shown[s][i].at < to) begin
          close_shown_at.push_back(shown[s][i].at);
          close_shown_seq.push_back(shown[s][i].seq);
          if (newer16(shown[s][i].seq, newest_change)) newest_change = shown[s][i].seq;
        end

      foreach (close_own[i]) begin
        lrs_wire_record rec = close_own[i];
        int value = close_value[i];
        if (rec.kind == RING_TEST && rec.flags[3]) restart_round = rec.seq;
        if (rec.kind == RING_TOPO) begin
          sent_change[rec.seq] = 1;
          if (newer16(rec.seq, newest_change)) newest_change = rec.seq;
        end
        if (!first_at.exists(value)) begin
          first_at[value] = rec.sfd;
          first_of[value] = rec;
          values.push_back(value);
        end
      end

      // frame by frame
      foreach (close_own[i]) begin
        lrs_wire_record rec = close_own[i];
        int value = close_value[i];
        bit closing = rec.kind == RING_TOPO && !rec.flags[0] && !rec.flags[2];
        realtime back_at = both_back(value);
        int floor = 0;
        close_checked++;
        if (restart_round >= 0 && both_back(restart_round) >= 0.0 &&
            both_back(restart_round) < rec.sfd - ChangeDelay)
          floor = restart_round;
        foreach (close_own[j])
          if (close_own[j].sfd < rec.sfd - ChangeDelay &&
              newer16(close_value[j], floor))
            floor = close_value[j];
        if (closing && !(back_at >= 0.0 && back_at < rec.sfd))
          seq_error(3, $sformatf("%s: closing round %0d, but that round did not come back in both directions before the change",
                              rec.describe(), value));
        else if (closing && !decided_between(rec.seq, back_at, first_at[value]))
          seq_error(3, $sformatf("%s: closing round %0d, but the continuity frames show change %0d decided before round %0d came back at %.3f us or after its value was first sent at %.3f us",
                              rec.describe(), value, rec.seq, value, back_at / 1000.0,
                              first_at[value] / 1000.0));
        else if (newer16(floor, value))
          seq_error(3, $sformatf("%s: closing round %0d, older than the %0d set more than %.0f us before",
                              rec.describe(), value, floor, ChangeDelay / 1000.0));
      end

      // value by value, from the first frame that carries it
      foreach (values[i]) begin
        int value = values[i];
        lrs_wire_record rec = first_of[value];
        int newest = newest_back(first_at[value]);
        bit decided = 0;
        if (value == 0) continue;
        if (newest != value) begin
          seq_error(3, $sformatf("%s: closing round %0d first carried, but %s",
                              rec.describe(), value,
                              newest < 0 ? "no round had come back in both directions" :
                              $sformatf("the newest round back in both directions was %0d", newest)));
          continue;
        end
        if (value == restart_round) continue;
        foreach (close_own[j])
          if (close_own[j].kind == RING_TOPO && !close_own[j].flags[0] && !close_own[j].flags[2] &&
              close_value[j] == value &&
              decided_between(close_own[j].seq, both_back(value), first_at[value]))
            decided = 1;
        for (int k = 1; !decided && !newer16(k, newest_change) && k < 65536; k++)
          if (!sent_change.exists(k) && !claimed.exists(k) &&
              decided_between(k, both_back(value), first_at[value])) begin
            claimed[k] = 1;
            decided = 1;
          end
        if (!decided)
          seq_error(3, $sformatf("%s: closing round %0d first carried, but neither the restart, a change marked closed nor a change that never left was decided between its return at %.3f us and this frame",
                              rec.describe(), value, both_back(value) / 1000.0));
      end
    end
  endfunction

  // Time at which both frames of a round were back at the manager, or -1
  function realtime both_back(int round);
    if (!close_back.exists(round) || close_back[round][0] < 0.0 || close_back[round][1] < 0.0)
      return -1.0;
    return (close_back[round][0] > close_back[round][1]) ? close_back[round][0] :
        close_back[round][1];
  endfunction

  // Newest round with both frames back before a time, or -1
  function int newest_back(realtime limit);
    int newest = -1;
    foreach (close_back[round]) begin
      realtime at = both_back(round);
      if (at >= 0.0 && at < limit && (newest < 0 || newer16(round, newest))) newest = round;
    end
    return newest;
  endfunction

  // Whether the manager decided topology-change sequence k after a round came back and before a
  // frame left: no frame of its own showed k or a newer one before the return, and every continuity
  // frame that it handed over after that frame's SFD shows k or a newer one. The return time is an
  // upper bound and the decision follows it, so a continuity frame counts as earlier only when it
  // was handed over a microsecond before.
  function bit decided_between(int k, realtime back_at, realtime sent_at);
    foreach (close_own[i])
      if (close_own[i].kind == RING_TOPO && close_own[i].sfd < back_at && !newer16(k, close_own[i].seq))
        return 0;
    foreach (close_shown_at[i]) begin
      if (close_shown_at[i] + SampleLag < back_at - 1_000.0 && !newer16(k, close_shown_seq[i]))
        return 0;
      if (close_shown_at[i] - SampleLead > sent_at && newer16(k, close_shown_seq[i])) return 0;
    end
    return 1;
  endfunction

  function void judge_sequences();
    for (int s = 0; s < NumSwitches; s++) begin
      realtime change_at[$], change_early[$], flush_at[$];
      int change_value[$], flush_value[$];
      bit flush_moved[$];
      lrs_wire_record sent[2][$];
      realtime ingress[longint];
      foreach (records[i])
        if (records[i].sw == s && records[i].port < 2) sent[records[i].port].push_back(records[i]);
      for (int p = 0; p < 2; p++) sent[p].sort() with (item.sfd);
      replay_sequence(s, change_at, change_value, change_early, flush_at, flush_value, flush_moved);
      judge_shown(s, change_at, change_value, change_early);
      ingress_times(s, ingress);
      judge_echoes(s, flush_at, flush_value, flush_moved, sent, ingress);
      judge_closing(s);
    end
    $display("ring checks: %0d continuity sequences, %0d flushes by port and %0d closing rounds judged, errors %0d, %0d, %0d and %0d",
             seq_checked, echo_checked, close_checked, seq_errors_of[0], seq_errors_of[1],
             seq_errors_of[2], seq_errors_of[3]);
  endfunction

  // A run with the engines on must have judged the manager's ports at least once, or invariant
  // (a) went unchecked.
  function void report();
    int aborted = 0;
    foreach (records[i]) if (records[i].aborted) aborted++;
    $display("ring checks: %0d frames logged, %0d ring-control, %0d aborted at the sender, %0d register polls, %0d judged, %0d secondary leaks judged, %0d entries judged, %0d stale-port suspects judged, %0d errors",
             records.size(), ring_log.size(), aborted, polls, polls_judged, leaks_checked,
             entry_checked, stale_checked, errors);
    if (ring_mode && polls_judged == 0)
      error($sformatf("none of %0d register polls judged the manager's ring ports", polls));
    for (int s = 0; s < NumSwitches; s++)
      $display("ring checks: S%0d continuity frames %0d and %0d (%0d and %0d flagged), longest idle %.2f and %.2f us on ports 0 and 1",
               s, continuity_sent[s][0], continuity_sent[s][1], flagged[s][0], flagged[s][1],
               longest_idle[s][0] / 1000.0, longest_idle[s][1] / 1000.0);
    if (ring_mode && !idle_watching)
      error("the idle check of the ring ports was not running");
    if (ring_mode) judge_sequences();
    if (ring_mode && (seq_checked == 0 || close_checked == 0))
      error($sformatf("%0d continuity sequences and %0d closing rounds judged", seq_checked,
                      close_checked));
  endfunction
endclass
