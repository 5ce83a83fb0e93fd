// A manager and three clients joined by behavioural links, with the protocol's invariants
module tb_ring_loop
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
  import tb_ring_pkg::*;
#(
    parameter int TickCycles = 4,
    parameter int Early = 8,
    parameter int Late = 16
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  longint cycle_i,
    input  logic   tick_us_i,
    input  logic   start_i,
    output logic   done_o,
    output int     errors_o,
    output int     checks_o
);

  // verilator lint_off BLKSEQ

  localparam int NumStations = 4;
  localparam int NumLinks = 4;

  // Station s port 1 is cabled to station s + 1 port 0 by link s. Station 0 is the manager with
  // port 0 primary.
  localparam int IntervalUs = 100;
  localparam int Threshold = 3;
  localparam int Repeats = 3;

  // S = 2 P keeps every repeat and report at the same point of a round as the link event that
  // started it, away from the round edges.
  localparam int SpacingUs = 200;

  // One 60-byte frame with preamble and gap takes 6.7 us at 100 Mbps.
  localparam int GenCycles = 15;
  localparam int FrameCycles = 7 * TickCycles;
  localparam int PreambleCycles = 2;
  localparam int WireCycles = 2;
  localparam int ClassifyCycles = 4;

  // After the last link event the ring must be settled within this time. Loss detection takes at
  // most (N / 2 + 2) rounds and one urgent round of U = max(P/2, 60) us, a link-up report waits
  // at most one round and the 140 us urgent spacing for its urgent round, and up to R - 1 lost
  // copies of a topology change are made up by the repeats. We allow
  // (N + 3) P + 2 x 140 + R S + 100 us for all of it.
  localparam int SettleUs = (Threshold + 3) * IntervalUs + 2 * UrgentSpacingUs + Repeats * SpacingUs
      + 100;

  // The held flag and the state of a port may change a cycle or two apart.
  localparam int Grace = 3;

  typedef struct {
    ring_fields_t fields;
    bit           stamp;   // test frame of the engine, stamped by the sending MAC
  } frame_t;

  typedef struct {
    longint       at;
    int           port;
    ring_fields_t fields;
    logic [31:0]  tstamp;
    int           link;
    bit           continuity;  // seq holds the sender's sequence, for the neighbour input only
  } arrival_t;

  mac_addr_t stations[NumStations];
  int errors, checks;
  string scenario;

  function automatic void fail(string text);
    errors++;
    if (errors < 40) $error("tb_ring_loop: cycle %0d: %s: %s", cycle_i, scenario, text);
  endfunction

  function automatic void check(bit ok, string text);
    if (ok) checks++;
    else fail(text);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stations
  // ---------------------------------------------------------------------------------------

  ring_cfg_t cfg[NumStations];
  logic [1:0] link_of[NumStations];
  logic [1:0] rx_busy[NumStations];
  logic rx_valid[NumStations];
  port_id_t rx_port[NumStations];
  ring_fields_t rx[NumStations];
  logic [31:0] rx_tstamp[NumStations];
  logic gen_free[NumStations];
  logic tx_valid[NumStations], tx_ready[NumStations];
  ring_tx_req_t tx[NumStations];
  port_state_e [1:0] state[NumStations];
  logic flush[NumStations];
  logic [1:0] window[NumStations];
  logic [1:0] window_wait[NumStations];
  ring_seq_t topo_out[NumStations];
  logic [1:0] echo_out[NumStations];
  logic [1:0] nbr_valid[NumStations];
  ring_seq_t [1:0] nbr_seq[NumStations];
  ring_status_t status[NumStations];
  ring_events_t events[NumStations];
  ring_irq_t irq[NumStations];
  ring_engine_checker checkers[NumStations];

  for (genvar s = 0; s < NumStations; s++) begin : g_station
    tb_ring_node #(
        .Name (s == 0 ? "manager" : s == 1 ? "client1" : s == 2 ? "client2" : "client3"),
        .Early(Early),
        .Late (Late)
    ) node (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .cycle_i       (cycle_i),
        .cfg_i         (cfg[s]),
        .tick_us_i     (tick_us_i),
        .link_i        (link_of[s]),
        .rx_busy_i     (rx_busy[s]),
        .rx_valid_i    (rx_valid[s]),
        .rx_port_i     (rx_port[s]),
        .rx_i          (rx[s]),
        .rx_tstamp_i   (rx_tstamp[s]),
        .gen_free_i    (gen_free[s]),
        .accept_delay_i(0),
        .take_i        (1'b0),
        .tx_valid_o    (tx_valid[s]),
        .tx_ready_o    (tx_ready[s]),
        .tx_o          (tx[s]),
        .state_o       (state[s]),
        .flush_o       (flush[s]),
        .window_open_o (window[s]),
        .window_wait_o (window_wait[s]),
        .topo_seq_o    (topo_out[s]),
        .echo_o        (echo_out[s]),
        .nbr_valid_i   (nbr_valid[s]),
        .nbr_seq_i     (nbr_seq[s]),
        .status_o      (status[s]),
        .events_o      (events[s]),
        .irq_o         (irq[s])
    );

    initial begin
      #1;
      checkers[s] = node.chk;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Links, ring-control queues, generators and relays
  // ---------------------------------------------------------------------------------------

  bit link_up[NumLinks];
  longint link_event_at;

  // Loss faults per link and direction: direction 0 runs from station l to station l + 1.
  bit cut_one_way[NumLinks][2];
  // every frame is lost from outage_from to outage_until, too briefly to silence a port
  longint outage_from[NumLinks][2];
  longint outage_until[NumLinks][2];
  int drop_topo[NumLinks][2];
  int drop_reports[NumLinks][2];
  int drop_tests[NumLinks][2];
  bit echo_pending[NumStations][2];
  int echoes_sent, echoes_lost;

  frame_t queue[NumStations][2][$];
  longint busy_until[NumStations][2];
  bit sending_test[NumStations][2];
  bit sending_other[NumStations][2];
  frame_t gen_frame[NumStations];
  logic [1:0] gen_mask[NumStations];
  longint gen_ready_at[NumStations];
  bit gen_busy[NumStations];
  arrival_t arrivals[NumStations][$];
  logic [31:0] true_rtt[2];
  int relayed, relay_dropped, replaced;

  function automatic int link_at(int s, int p);
    return (p == 1) ? s : (s + NumStations - 1) % NumStations;
  endfunction

  function automatic int far_station(int s, int p);
    return (p == 1) ? (s + 1) % NumStations : (s + NumStations - 1) % NumStations;
  endfunction

  // A silent end is Disabled for its engine, still receives, and still sends continuity frames.
  bit deaf[NumStations][2];
  bit flagged[NumStations][2];

  always_comb begin
    for (int s = 0; s < NumStations; s++) begin
      for (int p = 0; p < 2; p++)
        link_of[s][p] = link_up[link_at(s, p)] && !deaf[s][p] && !flagged[s][p];
    end
  end

  function automatic bit urgent_of(ring_fields_t f);
    return f.kind == RING_LINK_DOWN || (f.kind == RING_TOPO && f.flags[FlagOpen]) ||
        (f.kind == RING_TEST && f.flags[FlagUrgent]);
  endfunction

  // A ring-control queue has one place for a test frame and one for any other frame, and a frame
  // being sent keeps its place. A test frame replaces a waiting one. An urgent frame replaces a
  // waiting other frame that is not urgent. Returns 0 when the frame is refused.
  function automatic bit enqueue(int s, int p, frame_t f);
    bit is_test;
    is_test = (f.fields.kind == RING_TEST);
    if (sending_test[s][p] && cycle_i < busy_until[s][p] && is_test) return 0;
    if (sending_other[s][p] && cycle_i < busy_until[s][p] && !is_test) return 0;
    for (int i = 0; i < queue[s][p].size(); i++) begin
      if ((queue[s][p][i].fields.kind == RING_TEST) == is_test) begin
        if (!is_test && (urgent_of(queue[s][p][i].fields) || !urgent_of(f.fields))) return 0;
        queue[s][p].delete(i);
        replaced++;
        break;
      end
    end
    queue[s][p].push_back(f);
    return 1;
  endfunction

  // The generator waits until its frame would be accepted.
  function automatic bit has_room(int s, int p, frame_t f);
    bit is_test;
    is_test = (f.fields.kind == RING_TEST);
    if (cycle_i < busy_until[s][p] && (is_test ? sending_test[s][p] : sending_other[s][p]))
      return 0;
    if (is_test) return 1;
    for (int i = 0; i < queue[s][p].size(); i++)
    if (queue[s][p][i].fields.kind != RING_TEST && (urgent_of(
            queue[s][p][i].fields
        ) || !urgent_of(
            f.fields
        )))
      return 0;
    return 1;
  endfunction

  // urgent frames first, then in arrival order
  function automatic frame_t next_frame(int s, int p);
    int pick;
    pick = 0;
    for (int i = 0; i < queue[s][p].size(); i++) begin
      if (urgent_of(queue[s][p][i].fields)) begin
        pick = i;
        break;
      end
    end
    next_frame = queue[s][p][pick];
    queue[s][p].delete(pick);
  endfunction

  function automatic void add_arrival(int s, arrival_t a);
    int i;
    i = 0;
    while (i < arrivals[s].size() && arrivals[s][i].at <= a.at) i++;
    arrivals[s].insert(i, a);
  endfunction

  // the frame leaves station s on port p
  function automatic void transmit(int s, int p, frame_t f);
    arrival_t a;
    int l, direction;
    longint sfd;
    l = link_at(s, p);
    direction = (p == 1) ? 0 : 1;
    sfd = cycle_i + PreambleCycles;
    if (f.stamp) f.fields.tstamp = 32'(sfd);
    busy_until[s][p] = cycle_i + FrameCycles;
    sending_test[s][p] = (f.fields.kind == RING_TEST);
    sending_other[s][p] = (f.fields.kind != RING_TEST);
    if (cut_one_way[l][direction] || in_outage(l, direction)) return;
    if (f.fields.kind == RING_TOPO && drop_topo[l][direction] > 0) begin
      drop_topo[l][direction]--;
      return;
    end
    if (f.fields.kind == RING_TEST && drop_tests[l][direction] > 0) begin
      drop_tests[l][direction]--;
      return;
    end
    if ((f.fields.kind == RING_LINK_DOWN || f.fields.kind == RING_LINK_UP) &&
        drop_reports[l][direction] > 0) begin
      drop_reports[l][direction]--;
      return;
    end
    a.port = 1 - p;
    a.fields = f.fields;
    a.tstamp = 32'(sfd + WireCycles);
    a.at = sfd + WireCycles + FrameCycles + ClassifyCycles;
    a.link = l;
    a.continuity = 0;
    add_arrival(far_station(s, p), a);
  endfunction

  // The continuity frame asked for by a flush leaves after the frame being sent, ahead of the
  // queue, and carries the sequence of its handover.
  function automatic void send_continuity(int s, int p);
    arrival_t a;
    int l, direction;
    l = link_at(s, p);
    direction = (p == 1) ? 0 : 1;
    busy_until[s][p] = cycle_i + FrameCycles;
    sending_test[s][p] = 0;
    sending_other[s][p] = 0;
    echoes_sent++;
    if (cut_one_way[l][direction] || in_outage(l, direction)) begin
      echoes_lost++;
      return;
    end
    a = '{default: 0};
    a.port = 1 - p;
    a.fields.seq = topo_out[s];
    a.at = cycle_i + PreambleCycles + WireCycles + FrameCycles;
    a.link = l;
    a.continuity = 1;
    add_arrival(far_station(s, p), a);
  endfunction

  function automatic bit in_outage(int l, int d);
    return cycle_i >= outage_from[l][d] && cycle_i < outage_until[l][d];
  endfunction

  function automatic void outage(int l, int d, longint from_us, longint length_us);
    outage_from[l][d]  = cycle_i + from_us * TickCycles;
    outage_until[l][d] = cycle_i + (from_us + length_us) * TickCycles;
  endfunction

  function automatic void link_down(int l);
    int s0, s1;
    link_up[l] = 0;
    s0 = l;
    s1 = (l + 1) % NumStations;
    queue[s0][1].delete();
    queue[s1][0].delete();
    for (int s = 0; s < NumStations; s++) begin
      for (int i = arrivals[s].size() - 1; i >= 0; i--)
      if (arrivals[s][i].link == l) arrivals[s].delete(i);
    end
  endfunction

  function automatic void link_restore(int l);
    link_up[l] = 1;
  endfunction

  typedef struct {
    longint at;
    int     s;
    int     p;
    bit     flag;   // the end hears flagged continuity frames, else it hears nothing
    bit     value;
  } silence_event_t;

  silence_event_t silence_events[$];
  int silences;

  function automatic void silence_at(longint at, int s, int p, bit flag, bit value);
    silence_event_t e;
    int i;
    e.at = at;
    e.s = s;
    e.p = p;
    e.flag = flag;
    e.value = value;
    i = 0;
    while (i < silence_events.size() && silence_events[i].at <= at) i++;
    silence_events.insert(i, e);
  endfunction

  always @(negedge clk_i) begin
    while (silence_events.size() > 0 && silence_events[0].at <= cycle_i) begin
      silence_event_t e;
      e = silence_events.pop_front();
      if (e.flag) flagged[e.s][e.p] = e.value;
      else deaf[e.s][e.p] = e.value;
      if (e.value && !e.flag) silences++;
    end
  end

  // An outage of length_us on link l in the directions of mask (bit d for direction d), starting
  // now. Continuity frames are not sent here, so the silence of each end is worked out from where
  // its last frame would have fallen: an end hears nothing 30 us after the last frame it got, up to
  // 12 us before the outage, and hears again with the first frame after it. The far end of an end
  // that hears nothing gets its flagged frames and is silent too, until that end's first unflagged
  // frame arrives. A frame takes 7 us.
  function automatic void silent_outage(int l, int mask, int length_us);
    longint t0, deaf_from[2], deaf_to[2], last[2];
    int ends_station[2], ends_port[2];
    t0 = cycle_i;
    ends_station = '{l, (l + 1) % NumStations};
    ends_port = '{1, 0};
    for (int d = 0; d < 2; d++) begin
      last[d] = t0;
      if (mask[d]) begin
        outage(l, d, 0, length_us);
        last[d] = t0 + longint'(length_us) * TickCycles;
      end
    end

    // end e receives direction 1 - e
    for (int e = 0; e < 2; e++) begin
      int since_us;
      since_us = $urandom_range(11);
      deaf_from[e] = -1;
      deaf_to[e] = -1;
      if (mask[1-e] && length_us > 30 - since_us) begin
        deaf_from[e] = t0 + longint'(30 - since_us) * TickCycles;
        deaf_to[e] = last[1-e] + longint'($urandom_range(1, 12) + 7) * TickCycles;
        silence_at(deaf_from[e], ends_station[e], ends_port[e], 0, 1);
        silence_at(deaf_to[e], ends_station[e], ends_port[e], 0, 0);
      end
    end

    // flagged frames from the other end, which cross direction 1 - e once it carries frames
    for (int e = 0; e < 2; e++) begin
      longint from, to, open_at;
      int f;
      f = 1 - e;
      if (deaf_from[f] < 0) continue;
      open_at = last[1-e];
      from = deaf_from[f] + longint'($urandom_range(1, 12) + 7) * TickCycles;
      if (from < open_at + 7 * TickCycles) from = open_at + longint'($urandom_range(1, 12) + 7) * TickCycles;
      to = deaf_to[f] + 7 * TickCycles;
      if (to < open_at + 7 * TickCycles) to = open_at + 7 * TickCycles;
      if (from >= to) continue;
      silence_at(from, ends_station[e], ends_port[e], 1, 1);
      silence_at(to, ends_station[e], ends_port[e], 1, 0);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStations; s++) begin
        gen_busy[s] = 0;
        for (int p = 0; p < 2; p++) begin
          queue[s][p].delete();
          busy_until[s][p] = 0;
        end
        arrivals[s].delete();
      end
    end else begin
      for (int s = 0; s < NumStations; s++) begin
        // generator: take a request, write it, then wait for room in every queue it goes to
        if (tx_valid[s] && tx_ready[s]) begin
          gen_frame[s].fields = '0;
          gen_frame[s].fields.kind = tx[s].kind;
          gen_frame[s].fields.flags = tx[s].flags;
          gen_frame[s].fields.seq = tx[s].seq;
          gen_frame[s].fields.topo_seq = tx[s].topo_seq;
          gen_frame[s].fields.port = tx[s].port;
          gen_frame[s].fields.close_seq = tx[s].close_seq;
          gen_frame[s].fields.origin = stations[s];
          gen_frame[s].stamp = (tx[s].kind == RING_TEST);
          gen_mask[s] = tx[s].mask;
          gen_ready_at[s] = cycle_i + GenCycles;
          gen_busy[s] = 1;
        end else if (gen_busy[s] && cycle_i >= gen_ready_at[s]) begin
          bit room;
          room = 1;
          for (int p = 0; p < 2; p++)
          if (gen_mask[s][p] && link_of[s][p] && !has_room(s, p, gen_frame[s])) room = 0;
          if (room) begin
            for (int p = 0; p < 2; p++)
            if (gen_mask[s][p] && link_of[s][p]) void'(enqueue(s, p, gen_frame[s]));
            gen_busy[s] = 0;
          end
        end

        // transmitters
        for (int p = 0; p < 2; p++) begin
          if (echo_out[s][p] && cfg[s].enable) echo_pending[s][p] = 1;
          if (!link_up[link_at(s, p)]) echo_pending[s][p] = 0;
          if (!link_of[s][p]) queue[s][p].delete();
          if (echo_pending[s][p] && cycle_i >= busy_until[s][p]) begin
            echo_pending[s][p] = 0;
            send_continuity(s, p);
          end else if (link_of[s][p] && queue[s][p].size() > 0 && cycle_i >= busy_until[s][p]) begin
            transmit(s, p, next_frame(s, p));
          end
        end
      end

      // receivers: hand the frame to the engine, and relay it on a client
      for (int s = 0; s < NumStations; s++) begin
        rx_valid[s] <= 1'b0;
        nbr_valid[s] <= '0;
        // continuity frames go to the neighbour input, one per port and cycle
        for (int i = 0; i < arrivals[s].size(); i++) begin
          if (arrivals[s][i].at > cycle_i) break;
          if (arrivals[s][i].continuity && !nbr_valid[s][arrivals[s][i].port]) begin
            nbr_valid[s][arrivals[s][i].port] <= 1'b1;
            nbr_seq[s][arrivals[s][i].port] <= arrivals[s][i].fields.seq;
            arrivals[s].delete(i);
            break;
          end
        end
        if (arrivals[s].size() > 0 && arrivals[s][0].at <= cycle_i && !arrivals[s][0].continuity)
            begin
          arrival_t a;
          a = arrivals[s].pop_front();
          rx_valid[s] <= 1'b1;
          rx_port[s] <= port_id_t'(a.port);
          rx[s] <= a.fields;
          rx_tstamp[s] <= a.tstamp;
          if (s == 0 && a.fields.kind == RING_TEST && a.fields.origin == stations[0])
            true_rtt[1-a.port] = a.tstamp - a.fields.tstamp;
          if (!cfg[s].manager && a.fields.origin != stations[s] && link_of[s][1-a.port]) begin
            frame_t f;
            f.fields = a.fields;
            f.stamp  = 0;
            if (enqueue(s, 1 - a.port, f)) relayed++;
            else relay_dropped++;
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumStations; s++) gen_free[s] = !gen_busy[s];
  end

  // A frame arrives from its first word, a frame time before it is classified, until the engine
  // gets it in the next cycle. A port also counts as receiving in the cycle its link comes up.
  logic [1:0] link_before[NumStations];
  logic [1:0] frame_busy[NumStations];
  always @(posedge clk_i) for (int s = 0; s < NumStations; s++) link_before[s] <= link_of[s];

  always_comb
    for (int s = 0; s < NumStations; s++)
      rx_busy[s] = frame_busy[s] | (link_of[s] & ~link_before[s]);

  always @(negedge clk_i) begin
    for (int s = 0; s < NumStations; s++) begin
      logic [1:0] busy;
      busy = '0;
      for (int i = 0; i < arrivals[s].size(); i++) begin
        if (arrivals[s][i].at - FrameCycles - ClassifyCycles <= cycle_i)
          busy[arrivals[s][i].port] = 1'b1;
      end
      frame_busy[s] = busy;
    end
  end

  // topology changes anywhere in the network
  function automatic int topo_in_flight();
    int n;
    n = 0;
    for (int s = 0; s < NumStations; s++) begin
      if (gen_busy[s] && gen_frame[s].fields.kind == RING_TOPO) n++;
      if (tx_valid[s] && tx[s].kind == RING_TOPO) n++;
      for (int p = 0; p < 2; p++)
      for (int i = 0; i < queue[s][p].size(); i++) if (queue[s][p][i].fields.kind == RING_TOPO) n++;
      for (int i = 0; i < arrivals[s].size(); i++) if (arrivals[s][i].fields.kind == RING_TOPO) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------------------

  function automatic port_state_e effective(int s, int p);
    if (!link_of[s][p]) return PORT_DISABLED;
    return state[s][p];
  endfunction

  int held_wrong[NumStations][2];
  bit looped;
  longint closed_since, topo_quiet_since;
  bit invariants_on;

  always @(posedge clk_i) begin
    if (rst_ni && invariants_on) begin
      bit all_up, all_forwarding;
      bit intact[2];

      // No loop of forwarding ports. A one-way fault stops frames in its direction, so a loop
      // also needs one direction that no link loses.
      all_up = 1;
      all_forwarding = 1;
      intact = '{1, 1};
      for (int l = 0; l < NumLinks; l++) begin
        all_up &= link_up[l];
        for (int d = 0; d < 2; d++) intact[d] &= !cut_one_way[l][d] && !in_outage(l, d);
      end
      for (int s = 0; s < NumStations; s++)
      for (int p = 0; p < 2; p++) all_forwarding &= (effective(s, p) == PORT_FORWARDING);
      // one error for each time the loop forms
      if (all_up && all_forwarding && (intact[0] || intact[1])) begin
        if (!looped) fail("data loop: every ring port forwards while the links carry frames");
        looped = 1;
      end else begin
        checks++;
        looped = 0;
      end

      // held ports block
      for (int s = 1; s < NumStations; s++) begin
        for (int p = 0; p < 2; p++) begin
          if (link_of[s][p] && status[s].held[p] && state[s][p] != PORT_BLOCKING)
            held_wrong[s][p]++;
          else held_wrong[s][p] = 0;
          if (held_wrong[s][p] > Grace) begin
            fail($sformatf("station %0d port %0d held but not Blocking", s, p));
            held_wrong[s][p] = 0;
          end
        end
      end

      // a closed ring with no topology change in flight has exactly one blocking manager port
      if (status[0].state != RING_CLOSED) closed_since = cycle_i;
      if (topo_in_flight() != 0) topo_quiet_since = cycle_i;
      if (cycle_i > closed_since + Late && cycle_i > topo_quiet_since + Late &&
          cycle_i > link_event_at + Late && link_of[0] == 2'b11) begin
        check(state[0][0] == PORT_FORWARDING && state[0][1] == PORT_BLOCKING, $sformatf(
              "closed ring: manager ports %s %s", state[0][0].name(), state[0][1].name()));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------------------

  // the manager's counter pulses, also while the model comparison is stopped
  int manager_counts[NumRingCnt];
  always @(posedge clk_i) begin
    if (rst_ni) for (int k = 0; k < NumRingCnt; k++) if (events[0][k]) manager_counts[k]++;
  end

  longint last_round_at;
  ring_tx_req_t manager_sent[$];
  longint manager_sent_at[$];
  always @(posedge clk_i) begin
    if (tx_valid[0] && tx_ready[0]) begin
      if (tx[0].kind == RING_TEST) last_round_at = cycle_i;
      manager_sent.push_back(tx[0]);
      manager_sent_at.push_back(cycle_i);
    end
  end

  // Waits for the manager to take its next test frame, urgent only if asked. Returns the request.
  task automatic next_round(bit urgent, output ring_tx_req_t round);
    int seen;
    longint limit;
    seen  = manager_sent.size();
    limit = cycle_i + 8 * IntervalUs * TickCycles;
    round = '0;
    while (cycle_i < limit) begin
      @(posedge clk_i);
      for (; seen < manager_sent.size(); seen++) begin
        if (manager_sent[seen].kind == RING_TEST && (!urgent || manager_sent[seen].urgent)) begin
          round = manager_sent[seen];
          return;
        end
      end
    end
    if (urgent) fail($sformatf("no urgent test round within %0d us", 8 * IntervalUs));
    else fail($sformatf("no test round within %0d us", 8 * IntervalUs));
  endtask

  // Both frames of a round taken now are lost on link l. A frame leaves the manager about 4 us
  // after the take and is sent on about 9 us a hop later, so direction 0 crosses link l after l
  // hops and direction 1 after 3 - l. Each direction stops for 20 us around that time, well short
  // of the silence.
  task automatic lose_round_on(int l);
    outage(l, 0, l * 9, 20);
    outage(l, 1, (3 - l) * 9, 20);
  endtask

  function automatic int releases_since(longint since, ring_seq_t failed);
    int n;
    n = 0;
    foreach (manager_sent[i])
      if (manager_sent_at[i] >= since && manager_sent[i].kind == RING_TOPO &&
          manager_sent[i].flags == 8'h05 && manager_sent[i].topo_seq == failed)
        n++;
    return n;
  endfunction

  task automatic wait_us(longint n);
    repeat (n * TickCycles) @(posedge clk_i);
  endtask

  // Link events fall 15 to 20 us into a manager round, so that reports and repeats reach the
  // manager away from the edges of its rounds.
  task automatic at_phase();
    longint target;
    @(posedge clk_i);
    target = last_round_at + (15 + $urandom_range(5)) * TickCycles;
    if (target <= cycle_i) target += IntervalUs * TickCycles;
    while (cycle_i < target) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  task automatic cut(int l);
    link_down(l);
    link_event_at = cycle_i;
  endtask

  // at a falling edge, so that the rise and the busy pulse that marks it reach the engine together
  task automatic restore(int l);
    @(negedge clk_i);
    link_restore(l);
    link_event_at = cycle_i;
  endtask

  function automatic bit settled(output string why);
    bit all_up;
    all_up = 1;
    for (int l = 0; l < NumLinks; l++) all_up &= link_up[l];
    if (all_up) begin
      if (status[0].state != RING_CLOSED) begin
        why = $sformatf("manager %s with every link up", status[0].state.name());
        return 0;
      end
      if (state[0][0] != PORT_FORWARDING || state[0][1] != PORT_BLOCKING) begin
        why = "manager ports not primary Forwarding and secondary Blocking";
        return 0;
      end
    end else begin
      if (status[0].state != RING_OPEN) begin
        why = $sformatf("manager %s with a link down", status[0].state.name());
        return 0;
      end
      for (int p = 0; p < 2; p++) begin
        if (link_of[0][p] && state[0][p] != PORT_FORWARDING) begin
          why = $sformatf("open ring: manager port %0d %s", p, state[0][p].name());
          return 0;
        end
      end
    end
    for (int s = 1; s < NumStations; s++) begin
      for (int p = 0; p < 2; p++) begin
        if (link_of[s][p] && (status[s].held[p] || state[s][p] != PORT_FORWARDING)) begin
          why = $sformatf(
              "station %0d port %0d %s%s",
              s,
              p,
              state[s][p].name(),
              status[s].held[p] ? " held" : ""
          );
          return 0;
        end
      end
    end
    why = "";
    return 1;
  endfunction

  // The ring must settle within the bound after the last link event and stay settled.
  task automatic expect_settled(string what);
    longint limit, took;
    string why, last_why;
    limit = link_event_at + longint'(SettleUs) * TickCycles;
    last_why = "";
    while (!settled(
        why
    ) && cycle_i < limit) begin
      last_why = why;
      @(posedge clk_i);
    end
    took = (cycle_i - link_event_at) / TickCycles;
    check(settled(why), $sformatf(
          "%s: not settled %0d us after the last link event: %s", what, SettleUs, why));
    if (last_why == "") $display("tb_ring_loop: %s: settled after %0d us", what, took);
    else
      $display("tb_ring_loop: %s: settled after %0d us, waiting last for %s", what, took, last_why);
    wait_us(Repeats * SpacingUs + 50);
    check(settled(why), $sformatf("%s: left the settled state: %s", what, why));

    // the manager's last round trips against the links' own timing, within 2 cycles
    if (status[0].state == RING_CLOSED) begin
      for (int d = 0; d < 2; d++) begin
        longint diff;
        diff = longint'(status[0].rtt_last[d]) - longint'(true_rtt[d]);
        check(diff >= -2 && diff <= 2, $sformatf(
              "%s: round trip of direction %0d is %0d cycles, the links took %0d",
              what,
              d,
              status[0].rtt_last[d],
              true_rtt[d]
              ));
      end
    end
  endtask

  // A link-down report must open the ring within 200 us of the cut.
  task automatic expect_opened_by_report(string what);
    longint limit;
    limit = link_event_at + 200 * TickCycles;
    while ((status[0].state != RING_OPEN || (state[0][1] != PORT_FORWARDING && link_of[0][1])) &&
           cycle_i < limit)
      @(posedge clk_i);
    check(status[0].state == RING_OPEN && (state[0][1] == PORT_FORWARDING || !link_of[0][1]),
          $sformatf("%s: ring not open 200 us after the cut", what));
  endtask

  task automatic expect_manager(ring_state_e s, longint limit_us, string what);
    longint limit;
    limit = cycle_i + limit_us * TickCycles;
    while (status[0].state != s && cycle_i < limit) @(posedge clk_i);
    check(status[0].state == s, $sformatf(
          "%s: manager %s, expected %s", what, status[0].state.name(), s.name()));
  endtask

  // a second link, not both of the manager's (that case has a scenario of its own)
  function automatic int other_link(int l);
    int m;
    do m = $urandom_range(NumLinks - 1); while (m == l || (l + m == 3 && (l == 0 || l == 3)));
    return m;
  endfunction

  task automatic run_scenarios();
    int l, m;

    scenario = "start";
    for (int s = 0; s < NumStations; s++) begin
      cfg[s] = '0;
      cfg[s].enable = 1'b1;
      cfg[s].manager = (s == 0);
      cfg[s].interval_us = IntervalUs;
      cfg[s].threshold = Threshold;
      cfg[s].repeats = Repeats;
      cfg[s].spacing_us = SpacingUs;
      cfg[s].window_us = 16;
      cfg[s].station = stations[s];
    end
    link_event_at = cycle_i;
    invariants_on = 1;
    expect_settled("start");

    // single cuts, one of them at the manager
    for (int i = 0; i < 3; i++) begin
      l = (i == 0) ? 0 : $urandom_range(NumLinks - 1);
      scenario = $sformatf("cut link %0d", l);
      at_phase();
      cut(l);
      expect_opened_by_report(scenario);
      expect_settled(scenario);
      scenario = $sformatf("restore link %0d", l);
      at_phase();
      restore(l);
      expect_settled(scenario);
    end

    // a flap during the flush, then down and up again
    l = $urandom_range(NumLinks - 1);
    scenario = $sformatf("flap link %0d", l);
    at_phase();
    cut(l);
    wait_us(30);
    restore(l);
    wait_us(90);
    cut(l);
    wait_us(250);
    restore(l);
    expect_settled(scenario);

    // two cuts at once, healed together and one at a time
    l = $urandom_range(NumLinks - 1);
    m = other_link(l);
    scenario = $sformatf("cut links %0d and %0d", l, m);
    at_phase();
    cut(l);
    cut(m);
    expect_settled(scenario);
    scenario = $sformatf("restore links %0d and %0d", l, m);
    at_phase();
    restore(l);
    restore(m);
    expect_settled(scenario);
    l = $urandom_range(NumLinks - 1);
    m = other_link(l);
    scenario = $sformatf("cut links %0d and %0d, heal one at a time", l, m);
    at_phase();
    cut(l);
    cut(m);
    expect_settled(scenario);
    at_phase();
    restore(l);
    expect_settled(scenario);
    at_phase();
    restore(m);
    expect_settled(scenario);

    // lost topology changes on the way to the far side of a cut
    l = $urandom_range(1, NumLinks - 2);
    scenario = $sformatf("cut link %0d, first copies of each change lost", l);
    for (int k = 0; k < NumLinks; k++) begin
      drop_topo[k][0] = Repeats - 1;
      drop_topo[k][1] = Repeats - 1;
    end
    at_phase();
    cut(l);
    expect_settled(scenario);
    at_phase();
    restore(l);
    expect_settled(scenario);
    for (int k = 0; k < NumLinks; k++) drop_topo[k] = '{0, 0};

    // the first report of each end is lost, so the manager finds the cut through the answers to
    // its locate round
    l = $urandom_range(1, NumLinks - 2);
    scenario = $sformatf("cut link %0d, first reports lost", l);
    for (int k = 0; k < NumLinks; k++) drop_reports[k] = '{1, 1};
    at_phase();
    cut(l);
    expect_manager(RING_OPEN, 320, scenario);
    expect_settled(scenario);
    for (int k = 0; k < NumLinks; k++) drop_reports[k] = '{0, 0};
    at_phase();
    restore(l);
    expect_settled(scenario);

    // one-way loss, ended by the fault going away
    l = $urandom_range(NumLinks - 1);
    scenario = $sformatf("one-way loss on link %0d", l);
    at_phase();
    cut_one_way[l][0] = 1;
    expect_manager(RING_LOSS, 1000, scenario);
    check(state[0][1] == PORT_BLOCKING, "secondary must block in one-way loss");
    at_phase();
    cut_one_way[l][0] = 0;
    expect_manager(RING_CLOSED, 300, scenario);

    // one-way loss, ended by the link going down at both ends
    l = $urandom_range(NumLinks - 1);
    scenario = $sformatf("one-way loss on link %0d, then cut", l);
    at_phase();
    cut_one_way[l][1] = 1;
    expect_manager(RING_LOSS, 1000, scenario);
    at_phase();
    cut(l);
    expect_settled(scenario);
    cut_one_way[l][1] = 0;
    at_phase();
    restore(l);
    expect_settled(scenario);

    // both manager links at once, so rounds start with no manager port up
    scenario = "cut both manager links";
    at_phase();
    cut(0);
    cut(3);
    expect_settled(scenario);
    scenario = "restore both manager links";
    at_phase();
    restore(0);
    restore(3);
    expect_settled(scenario);

    // The manager is disabled and enabled again. The register file sets its ports meanwhile, so
    // the invariants pause, and the clients must take the restarted sequences.
    scenario = "manager restart";
    at_phase();
    invariants_on = 0;
    cfg[0].enable = 1'b0;
    wait_us(300);
    cfg[0].enable = 1'b1;
    link_event_at = cycle_i;
    invariants_on = 1;
    expect_settled(scenario);
    at_phase();
    cut($urandom_range(1, NumLinks - 2));
    expect_settled("cut after the restart");
    for (int k = 0; k < NumLinks; k++) if (!link_up[k]) restore(k);
    expect_settled("restore after the restart");

    short_outage_rounds();
    failed_link_up_round(0);
    failed_link_up_round(1);
    restarted_clients();
    late_report_after_return();

    random_events(25);
    random_outages(30);
    random_silent_outages(40);
  endtask

  // Outages of 2 to 45 us, one at a time, in one direction or both, long enough now and then to
  // make one end silent and then the other, with single test frames lost between them and now and
  // then the first copy of a report. While the ring is open, half of the outages start one way
  // just after the next round has crossed the link in that direction, so that the round can close
  // the ring while the end is silent or just back. The ring must never be whole with every ring
  // port forwarding, and must settle after the last outage. The model comparison stays off, as for
  // the random events before, because the ends fall silent at any moment of a tick.
  task automatic random_silent_outages(int count);
    int first_silences, opened;
    scenario = "random short outages with silent ends";
    first_silences = silences;
    opened = manager_counts[RCNT_OPENED];
    for (int k = 0; k < count; k++) begin
      int l, mask, length;
      wait_us($urandom_range(20, 260));
      @(negedge clk_i);
      l = $urandom_range(NumLinks - 1);
      mask = $urandom_range(1, 3);
      length = $urandom_range(2, 45);
      if (status[0].state == RING_OPEN && link_of[0] == 2'b11 && $urandom_range(1)) begin
        ring_tx_req_t round;
        int d, hops;
        // a frame leaves the manager about 4 us after the take and takes 9 us a hop
        d = $urandom_range(1);
        hops = (d == 0) ? l + 1 : NumLinks - l;
        mask = 1 << d;
        length = $urandom_range(28, 40);
        next_round(0, round);
        wait_us(4 + 9 * hops + $urandom_range(4));
        @(negedge clk_i);
      end
      silent_outage(l, mask, length);
      if ($urandom_range(3) == 0) drop_reports[$urandom_range(NumLinks - 1)][$urandom_range(1)] = 1;
      while (silence_events.size() > 0 || in_outage(l, 0) || in_outage(l, 1)) @(posedge clk_i);
      if ($urandom_range(1)) drop_tests[$urandom_range(NumLinks - 1)][$urandom_range(1)] = 1;
    end
    for (int k = 0; k < NumLinks; k++) begin
      drop_reports[k] = '{0, 0};
      drop_tests[k] = '{0, 0};
    end
    wait_us(40);
    link_event_at = cycle_i;
    expect_settled("after random short outages");
    $display("tb_ring_loop: random short outages: %0d ends silent, %0d openings",
             silences - first_silences, manager_counts[RCNT_OPENED] - opened);
    check(silences > first_silences, "no outage was long enough to make an end silent");
  endtask

  // outages of 4 to 28 us on one to three links, in one or both directions, starting within 30 us
  task automatic random_windows();
    int links;
    @(negedge clk_i);
    links = $urandom_range(1, 3);
    for (int i = 0; i < links; i++) begin
      int l, d;
      longint from_us;
      l = $urandom_range(NumLinks - 1);
      d = $urandom_range(2);
      from_us = $urandom_range(0, 30);
      for (int dir = 0; dir < 2; dir++)
        if (d == 2 || d == dir) outage(l, dir, from_us, $urandom_range(4, 28));
    end
  endtask

  // A normal round loses one frame on link 0 and the next, urgent, round both frames on link 1,
  // by outages shorter than the silence. The manager enters the loss state and never opens, and
  // the next round back both ways closes it again.
  task automatic short_outage_rounds();
    ring_tx_req_t round;
    longint since;
    bit opened;
    int entries;
    scenario = "short outages cost an urgent round its test frames";
    entries = manager_counts[RCNT_LOSS];
    at_phase();
    next_round(0, round);
    outage(0, 0, 0, 12);
    next_round(1, round);
    lose_round_on(1);
    since = cycle_i;
    opened = 0;
    while (cycle_i < since + 3 * IntervalUs * TickCycles) begin
      @(posedge clk_i);
      opened |= (status[0].state == RING_OPEN);
    end
    check(!opened && status[0].state == RING_CLOSED && manager_counts[RCNT_LOSS] == entries + 1,
          $sformatf("manager %s, opened %0d, loss state entered %0d times", status[0].state.name(),
                    opened, manager_counts[RCNT_LOSS] - entries));
    link_event_at = cycle_i;
    expect_settled(scenario);
  endtask

  // Link 2 is cut and restored, so its ends come back held and ask the open manager for a
  // link-up round. Outages on link 1 lose every round up to and including that urgent round while
  // every link is up, which must leave the held ports held and send no release. A round before it
  // that came back would close the ring. With `disabled` set, link 0 is cut as the urgent round
  // starts instead, so the manager's port is Disabled at the round's end and the release frees
  // them.
  task automatic failed_link_up_round(bit disabled);
    ring_tx_req_t round;
    longint since;
    if (disabled) scenario = "failed link-up round, link 0 cut";
    else scenario = "failed link-up round, every link up";
    at_phase();
    cut(2);
    expect_opened_by_report(scenario);
    wait_us(Repeats * SpacingUs);
    at_phase();
    restore(2);
    wait_us(5);
    check(status[2].held[1] && status[3].held[0], $sformatf(
          "ends of link 2 not held after the return (held %b and %b)", status[2].held,
          status[3].held));
    since = cycle_i;
    for (int k = 0; k < 4; k++) begin
      next_round(0, round);
      if (round.urgent) break;
      lose_round_on(1);
    end
    check(round.urgent, "no link-up round in 4 rounds");
    if (disabled) cut(0);
    else lose_round_on(1);
    wait_us(UrgentWaitMinUs + 10);
    if (disabled) begin
      check(releases_since(since, round.seq) > 0,
            $sformatf("no release after round %0d", round.seq));
      wait_us(60);
      check(!status[2].held[1] && !status[3].held[0],
            "ends of link 2 still held after the release");
      at_phase();
      restore(0);
    end else begin
      check(releases_since(since, round.seq) == 0 && status[2].held[1] && status[3].held[0] &&
              status[0].state == RING_OPEN, $sformatf(
            "after round %0d, %0d releases, ends held %0d %0d, manager %s", round.seq,
            releases_since(since, round.seq), status[2].held[1], status[3].held[0],
            status[0].state.name()));
      link_event_at = cycle_i;
    end
    expect_settled(scenario);
  endtask

  // Clients 2 and 3 are disabled 40 us after the manager took a round's frame, once both frames
  // have passed them, enabled again 5 us later, and link 2 between them goes down 5 us after that,
  // before either has seen a test frame. Their reports carry flag bit 3 and must open the ring
  // within 200 us. Loss alone would take the next two rounds, about 210 us.
  task automatic restarted_clients();
    ring_tx_req_t round;
    scenario = "clients 2 and 3 restarted, link 2 down before their first test frame";
    at_phase();
    next_round(0, round);
    wait_us(40);
    @(negedge clk_i);
    invariants_on = 0;
    cfg[2].enable = 1'b0;
    cfg[3].enable = 1'b0;
    wait_us(5);
    @(negedge clk_i);
    cfg[2].enable = 1'b1;
    cfg[3].enable = 1'b1;
    wait_us(5);
    invariants_on = 1;
    @(negedge clk_i);
    cut(2);
    expect_opened_by_report(scenario);
    expect_settled(scenario);
    at_phase();
    restore(2);
    expect_settled({scenario, ", restored"});
  endtask

  // Outages shorter than the silence on one or several links, many of them across the start of a
  // round so that they cost test frames, and now and then a short cut. Half of the draws lose
  // rounds one after another until an urgent one is lost too, which is the case that used to open
  // the ring. The ring must never forward all the way round while every link carries frames, must
  // reach the loss state at least once, and must settle once the faults are over.
  task automatic random_outages(int count);
    ring_tx_req_t round;
    int entries, lost;
    scenario = "random outages";
    entries = manager_counts[RCNT_LOSS];
    lost = manager_counts[RCNT_TEST_LOST];
    for (int k = 0; k < count; k++) begin
      wait_us($urandom_range(20, 300));
      // A manager with both links down sends no test frame. The first draw always loses whole
      // rounds.
      if ((k == 0 || $urandom_range(1)) && link_of[0] != 2'b00) begin
        for (int r = 0; r < 4; r++) begin
          next_round(0, round);
          if (k == 0 || $urandom_range(3) != 0) lose_round_on($urandom_range(NumLinks - 1));
          else random_windows();
          if (round.urgent && r > 0) break;
        end
      end else begin
        if ($urandom_range(3) != 0 && link_of[0] != 2'b00) next_round(0, round);
        random_windows();
      end
      // now and then a cut of 40 to 150 us, long enough for both ends to see it
      if (k > 0 && $urandom_range(9) == 0) begin
        int l;
        @(negedge clk_i);
        l = $urandom_range(NumLinks - 1);
        cut(l);
        wait_us($urandom_range(40, 150));
        restore(l);
      end
    end
    wait_us(40);
    link_event_at = cycle_i;
    expect_settled("after random outages");
    $display("tb_ring_loop: random outages: %0d test frames lost, loss state entered %0d times",
             manager_counts[RCNT_TEST_LOST] - lost, manager_counts[RCNT_LOSS] - entries);
    check(manager_counts[RCNT_LOSS] > entries, "random outages never reached the loss state");
  endtask

  // The ring is opened by a cut of link 0 and closed again by round u, the first round after its
  // repair. Round u passes client 2 on port 1, and then link 2 stops carrying frames toward
  // client 2 long enough for that port to become silent after 30 us, too briefly for a flagged
  // continuity frame to reach client 3. The report of the failure carries u and reaches the
  // manager after u has closed the ring, and the port is back, held with u noted, before the
  // closing change reaches it. That change carries closing round u, which must leave the port
  // held, so the late report opens the ring at a held port. A release by the change's newer
  // topology-change sequence, the rule before, made the ring a loop from the opening on.
  task automatic late_report_after_return();
    ring_tx_req_t round;
    longint heard_at, closing_at, limit;
    bit opened_held;
    scenario = "late report of a port that came back before the closing change";
    at_phase();
    cut(0);
    expect_opened_by_report(scenario);
    wait_us(Repeats * SpacingUs);
    at_phase();
    restore(0);
    next_round(0, round);

    // round u reaches client 2 on port 1
    limit = cycle_i + 80 * TickCycles;
    heard_at = -1;
    while (heard_at < 0 && cycle_i < limit) begin
      @(posedge clk_i);
      if (rx_valid[2] && rx_port[2] == 1 && rx[2].kind == RING_TEST && rx[2].seq == round.seq)
        heard_at = cycle_i;
    end
    check(heard_at >= 0, $sformatf("round %0d never reached client 2 on port 1", round.seq));
    if (heard_at < 0) return;
    @(negedge clk_i);
    outage_from[2][1] = cycle_i;
    outage_until[2][1] = cycle_i + 200 * TickCycles;

    // the closing change of round u
    limit = cycle_i + 80 * TickCycles;
    closing_at = -1;
    while (closing_at < 0 && cycle_i < limit) begin
      @(posedge clk_i);
      if (tx_valid[0] && tx_ready[0] && tx[0].kind == RING_TOPO && tx[0].flags == 8'h00)
        closing_at = cycle_i;
    end
    check(closing_at >= 0 && closing_at < heard_at + 30 * TickCycles, $sformatf(
          "closing change of round %0d taken at %0d, the port is silent from %0d", round.seq,
          closing_at, heard_at + 30 * TickCycles));
    @(negedge clk_i);
    if (closing_at < 0 || closing_at >= heard_at + 30 * TickCycles) begin
      outage_until[2][1] = cycle_i;
      return;
    end
    outage_until[2][1] = closing_at + 12 * TickCycles;
    silence_at(heard_at + 30 * TickCycles, 2, 1, 0, 1);
    silence_at(closing_at + 15 * TickCycles, 2, 1, 0, 0);

    // the report opens the ring, and client 2's port must still be held then
    opened_held = 0;
    limit = cycle_i + 100 * TickCycles;
    while (status[0].state != RING_OPEN && cycle_i < limit) @(posedge clk_i);
    opened_held = status[2].held[1];
    check(status[0].state == RING_OPEN && opened_held, $sformatf(
          "after closing round %0d: manager %s, client 2 port 1 held %0d", round.seq,
          status[0].state.name(), opened_held));
    link_event_at = cycle_i;
    expect_settled(scenario);
  endtask

  // Random link events, one-way faults and lost changes at any time. The engines' timers and
  // these events can meet within a tick, where the model cannot say which comes first, so the
  // model comparison stops here and only the invariants and the settling are checked.
  task automatic random_events(int count);
    scenario = "random events";
    for (int s = 0; s < NumStations; s++) checkers[s].suspend(cycle_i);
    for (int k = 0; k < count; k++) begin
      int l, choice;
      wait_us($urandom_range(30, 600));
      @(negedge clk_i);
      l = $urandom_range(NumLinks - 1);
      choice = $urandom_range(99);
      if (choice < 30) begin
        cut(l);
      end else if (choice < 55) begin
        restore(l);
      end else if (choice < 70) begin
        cut(l);
        wait_us($urandom_range(10, 80));
        @(negedge clk_i);
        restore(l);
      end else if (choice < 80) begin
        cut_one_way[l][$urandom_range(1)] = $urandom_range(1);
      end else if (choice < 90) begin
        drop_topo[l] = '{$urandom_range(Repeats - 1), $urandom_range(Repeats - 1)};
      end else begin
        drop_reports[l] = '{$urandom_range(Repeats), $urandom_range(Repeats)};
      end
    end
    @(negedge clk_i);
    for (int k = 0; k < NumLinks; k++) begin
      cut_one_way[k] = '{0, 0};
      drop_topo[k] = '{0, 0};
      drop_reports[k] = '{0, 0};
      if (!link_up[k]) restore(k);
    end
    expect_settled("after random events");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    done_o = 1'b0;
    invariants_on = 0;
    looped = 0;
    closed_since = 0;
    topo_quiet_since = 0;
    link_event_at = 0;
    last_round_at = 0;
    manager_counts = '{default: 0};
    for (int s = 0; s < NumStations; s++) begin
      stations[s] = 48'h02_00_00_00_01_00 + 48'(s);
      cfg[s] = '0;
      rx_valid[s] = 1'b0;
      rx_port[s] = '0;
      rx[s] = '0;
      rx_tstamp[s] = '0;
      frame_busy[s] = '0;
      link_before[s] = '1;
      nbr_valid[s] = '0;
      nbr_seq[s] = '0;
      for (int p = 0; p < 2; p++) begin
        deaf[s][p] = 0;
        flagged[s][p] = 0;
        echo_pending[s][p] = 0;
      end
    end
    for (int l = 0; l < NumLinks; l++) begin
      link_up[l] = 1;
      cut_one_way[l] = '{0, 0};
      outage_from[l] = '{0, 0};
      outage_until[l] = '{0, 0};
      drop_topo[l] = '{0, 0};
      drop_reports[l] = '{0, 0};
      drop_tests[l] = '{0, 0};
    end
    silences = 0;
    echoes_sent = 0;
    echoes_lost = 0;
    wait (start_i === 1'b1);
    run_scenarios();
    invariants_on = 0;
    @(negedge clk_i);
    for (int s = 0; s < NumStations; s++) cfg[s].enable = 1'b0;
    repeat (4 * (Early + Late)) @(posedge clk_i);
    for (int s = 0; s < NumStations; s++) begin
      checkers[s].drain(cycle_i);
      errors += checkers[s].errors;
      checks += checkers[s].checks;
      $display("tb_ring_loop: %s %0d checks, %0d errors, %0d requests taken", checkers[s].name,
               checkers[s].checks, checkers[s].errors, checkers[s].requests_accepted);
    end
    $display("tb_ring_loop: %0d frames relayed, %0d relays dropped, %0d test frames replaced",
             relayed, relay_dropped, replaced);
    $display("tb_ring_loop: %0d continuity frames after flushes, %0d of them lost", echoes_sent,
             echoes_lost);
    errors_o = errors;
    checks_o = checks;
    done_o   = 1'b1;
  end

endmodule
