// Ring client
//
// A client follows the manager's test and topology-change sequences, taking them whole from the
// first test frame after the enable and from every restart frame, and flushes and opens the drop
// window of the relay port on each topology change and whenever its own sequence moves. A ring
// port that comes up is held Blocking and reported with link-up frames until a frame marked
// closed carries a closing round newer than its note, or a release frees it. A ring port that
// fails, or that is Disabled when a locate test frame arrives, is reported R times with link-down
// frames on the other port. Reports written before the first test frame carry the unknown flag,
// and the generator takes one only while its port is Disabled and no frame is arriving there.
module lrs_ring_client
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    // A client needs only the repeat settings.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_cfg_t                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            tick_us_i,
    input  logic         [NumRingPorts-1:0] link_i,
    // A frame is arriving on the port, or its link returns in this cycle.
    input  logic         [NumRingPorts-1:0] rx_busy_i,
    input  logic                            rx_valid_i,
    input  logic                            rx_port_i,
    input  logic                            rx_own_i,
    // A client acts on types, flags and sequences only.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_fields_t                    rx_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                            tx_valid_o,
    input  logic                            tx_ready_i,
    output ring_tx_req_t                    tx_o,
    output port_state_e  [NumRingPorts-1:0] state_o,
    output logic                            flush_o,
    output logic         [NumRingPorts-1:0] window_open_o,
    output logic         [NumRingPorts-1:0] wait_start_o,
    output ring_seq_t    [NumRingPorts-1:0] wait_seq_o,
    output logic                            wait_clear_o,
    output ring_status_t                    status_o,
    output ring_events_t                    events_o,
    output ring_irq_t                       irq_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned RepeatW = 4;
  localparam int unsigned AgeW = $clog2(StaleAgeRounds) + 1;

  typedef logic [NumRingPorts-1:0] ports_t;
  typedef logic [RepeatW-1:0] repeat_t;
  typedef logic [1:0] pend_t;
  typedef logic [AgeW-1:0] age_t;

  localparam age_t AgeMax = age_t'(StaleAgeRounds);

  typedef struct packed {
    ports_t                         link;
    ports_t                         held;
    ring_seq_t [NumRingPorts-1:0]   noted_test;
    ring_seq_t [NumRingPorts-1:0]   noted_topo;
    age_t [NumRingPorts-1:0]        held_age;
    ring_seq_t                      last_test;
    ring_seq_t                      last_topo;
    logic                           test_seen;
    logic                           open_seen;
    repeat_t [NumRingPorts-1:0]     down_left;
    pend_t [NumRingPorts-1:0]       down_pend;
    ring_seq_t [NumRingPorts-1:0]   down_test;
    ring_seq_t [NumRingPorts-1:0]   down_topo;
    ports_t                         down_unknown;
    pend_t [NumRingPorts-1:0]       up_pend;
    logic                           tx_valid;
    ring_tx_req_t                   tx;
    port_state_e [NumRingPorts-1:0] port_state;
    logic                           flush;
    ports_t                         window;
    ports_t                         wait_start;
    logic                           wait_clear;
    ring_events_t                   events;
    ring_irq_t                      irq;
  } client_t;

  // Links start as up, so a ring port that is down at the enable counts as failing then.
  localparam client_t ClientReset = '{
      link: '1,
      noted_test: '0,
      noted_topo: '0,
      held_age: '0,
      down_left: '0,
      down_test: '0,
      down_topo: '0,
      tx: '0,
      port_state: {PORT_FORWARDING, PORT_FORWARDING},
      events: '0,
      irq: '0,
      default: '0
  };

  client_t client_q, client_d;

  // Reports that fall due while the generator is busy wait in a count that saturates at three.
  // A report beyond that is dropped. The repeats alone fill it only while the generator holds a
  // frame for three repeat spacings.
  function automatic pend_t pend_add(pend_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // report timers
  ports_t down_start;
  ports_t down_clear;
  ports_t down_running;
  ports_t down_expire;
  ports_t up_start;
  ports_t up_clear;
  logic   report_lost;
  ports_t up_running;
  ports_t up_expire;

  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_timer
    lrs_ring_timer #(
        .Width(16)
    ) u_down_timer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (down_clear[p]),
        .start_i  (down_start[p]),
        .tick_i   (tick_us_i),
        .length_i (cfg_i.spacing_us),
        .running_o(down_running[p]),
        .expire_o (down_expire[p])
    );

    lrs_ring_timer #(
        .Width(16)
    ) u_up_timer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (up_clear[p]),
        .start_i  (up_start[p]),
        .tick_i   (tick_us_i),
        .length_i (cfg_i.spacing_us),
        .running_o(up_running[p]),
        .expire_o (up_expire[p])
    );
  end

  // frames arriving on the ring ports
  // A ring-control frame reaches us one cycle after the classifier takes its record, and we act
  // on it one cycle later, so the busy flag of its port is stretched by two cycles.
  ports_t busy_q;
  ports_t busy_late_q;
  ports_t busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      busy_late_q <= '0;
    end else begin
      busy_q      <= rx_busy_i;
      busy_late_q <= busy_q;
    end
  end

  assign busy = rx_busy_i | busy_q | busy_late_q;

  // received frames
  logic             in_valid_q;
  logic             in_port_q;
  logic             in_own_q;
  ring_type_e       in_kind_q;
  logic       [7:0] in_flags_q;
  ring_seq_t        in_seq_q;
  ring_seq_t        in_topo_q;
  ring_seq_t        in_change_seq_q;
  ring_seq_t        in_seq_less_q;
  ring_seq_t        rx_change_seq;

  // The sequence compares of a frame are made in the cycle before it acts, against the values
  // that the client will hold when it does. A frame can follow another in the next cycle, so
  // those values include what the frame before decides.
  logic             newer_test_q;
  logic             same_test_q;
  logic             newer_topo_q;
  logic             differ_topo_q;
  ports_t           newer_noted_test_q;
  ports_t           newer_noted_close_q;
  ports_t           newer_down_topo_q;

  assign rx_change_seq = (rx_i.kind == RING_TOPO) ? rx_i.seq : rx_i.topo_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q      <= 1'b0;
      in_port_q       <= 1'b0;
      in_own_q        <= 1'b0;
      in_kind_q       <= RING_TEST;
      in_flags_q      <= '0;
      in_seq_q        <= '0;
      in_topo_q       <= '0;
      in_change_seq_q <= '0;
      in_seq_less_q   <= '1;
    end else begin
      in_valid_q <= rx_valid_i && enable_i;
      if (rx_valid_i) begin
        in_port_q       <= rx_port_i;
        in_own_q        <= rx_own_i;
        in_kind_q       <= rx_i.kind;
        in_flags_q      <= rx_i.flags;
        in_seq_q        <= rx_i.seq;
        in_topo_q       <= rx_i.topo_seq;
        in_change_seq_q <= rx_change_seq;
        in_seq_less_q   <= rx_i.seq - 1'b1;
      end
    end
  end

  // A flagged copy is not taken while its port is up or a frame arrives there. One that is offered
  // when that happens goes back to the waiting copies of its port if a frame arrives, so a flagged
  // copy in the request register still counts as a report being repeated. The offer is gated with
  // last cycle's link, because the port state is too deep for the generator's take path. A port
  // that comes up in this cycle has its busy flag set, so the gate still holds then.
  logic   tx_port;
  logic   tx_gated;
  logic   tx_blocked;
  ports_t tx_back;

  assign tx_port    = client_q.tx.port[0];
  assign tx_gated   = client_q.tx.flags[FlagUnknown] && (link_i[tx_port] || busy[tx_port]);
  assign tx_blocked = client_q.tx.flags[FlagUnknown] && (client_q.link[tx_port] || busy[tx_port]);

  // frames from other stations
  logic   rx_test;
  logic   rx_topo;
  logic   rx_down;
  logic   rx_up;
  logic   rx_other;
  logic   rx_closed;
  logic   rx_locate;
  logic   seq_known;
  logic   test_first;
  logic   test_later;
  logic   test_restart;
  logic   test_again;
  logic   test_take;
  logic   test_newer;
  logic   test_change;
  logic   test_moves;
  logic   change;
  logic   change_open;
  logic   change_newest;
  ports_t release_port;
  ports_t down_active;
  ports_t stop_down;
  ports_t held_kept;
  ports_t down_kept;
  ports_t locate_answer;

  assign rx_test = in_valid_q && !in_own_q && (in_kind_q == RING_TEST);
  assign rx_topo = in_valid_q && !in_own_q && (in_kind_q == RING_TOPO);
  assign rx_down = in_valid_q && !in_own_q && (in_kind_q == RING_LINK_DOWN);
  assign rx_up = in_valid_q && !in_own_q && (in_kind_q == RING_LINK_UP);
  assign rx_other = !in_port_q;

  // The first test frame after the enable only sets the sequences, because ours are still those
  // of the reset and compare either way with a running manager's. Only later test frames are
  // compared, and one that carries a newer topology-change sequence acts as that change.
  assign test_first = rx_test && !client_q.test_seen;
  assign test_later = rx_test && client_q.test_seen;
  assign rx_closed = (test_later || (rx_topo && !in_flags_q[FlagRelease])) && !in_flags_q[FlagOpen];
  assign test_restart = rx_test && in_flags_q[FlagRestart];
  assign test_again = test_restart && client_q.test_seen && same_test_q;
  assign test_take = test_restart || test_first;
  assign test_newer = test_later && newer_test_q;
  assign test_change = test_later && newer_topo_q;
  assign test_moves = test_take && differ_topo_q;
  assign change = rx_topo || test_change;
  assign change_open = in_flags_q[FlagOpen];
  assign change_newest = change && newer_topo_q;
  assign seq_known = client_q.test_seen || rx_test;

  // A locate frame that arrives on an up port asks for the other port if that one is Disabled. One
  // that arrives on the Disabled port itself is not answered, because its end may bring the port
  // back, and the round could then close the ring ahead of the answer.
  assign rx_locate = rx_test && in_flags_q[FlagLocate];

  // A frame marked closed releases a held port only when its closing round is newer than the
  // test sequence noted for the port, because that round then passed us after the return and the
  // manager takes every report of the port's failure as stale. A test frame does so whether or not
  // it is a newer change, so a port whose closing change was lost is freed by the next round.
  // Before the first test frame nothing is released or stopped, because the sequences noted then
  // are those of the reset, and an old frame would compare newer than them. A restart frame
  // releases nothing either, because its closing round restarts from 0 and can compare newer than
  // a note in the upper half of the sequence space.
  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      release_port[p] = client_q.test_seen && !test_restart && client_q.held[p] &&
          ((rx_closed && (newer_noted_close_q[p] || client_q.held_age[p] == AgeMax)) ||
           (rx_topo && in_flags_q[FlagRelease] &&
            (newer_noted_test_q[p] || client_q.held_age[p] == AgeMax)));
      tx_back[p] = client_q.tx_valid && tx_gated && busy[p] && (tx_port == 1'(p));
      down_active[p] = client_q.down_left[p] != '0 || client_q.down_pend[p] != '0
          || (client_q.tx_valid && client_q.tx.flags[FlagUnknown] && tx_port == 1'(p));
      stop_down[p] = client_q.test_seen && change && change_open && down_active[p]
          && newer_down_topo_q[p];
      held_kept[p] = client_q.held[p] && !release_port[p];
      down_kept[p] = down_active[p] && !stop_down[p];
      locate_answer[p] = rx_locate && !link_i[p] && link_i[1-p] && (in_port_q == 1'(1 - p));
    end
  end

  // own links
  ports_t down_edge;
  ports_t up_edge;

  assign down_edge = client_q.link & ~link_i;
  assign up_edge   = ~client_q.link & link_i;

  ring_seq_t                    last_test_next;
  ring_seq_t                    last_topo_next;
  ring_seq_t                    restart_note;
  ring_seq_t [NumRingPorts-1:0] noted_test_next;
  ring_seq_t [NumRingPorts-1:0] noted_topo_next;
  ring_seq_t [NumRingPorts-1:0] down_test_next;
  ring_seq_t [NumRingPorts-1:0] down_topo_next;

  // The sequences of a restarted manager, and those of the first test frame after the enable,
  // are taken even when older. Held ports and reports still being repeated note the round before
  // the frame's. The round that closes the ring next may be the frame's own, and a note one less
  // keeps the reports stale after it and lets a release naming it free the ports. A held port
  // notes the round itself when we have already taken it from the round's other frame, because
  // that frame may have passed us before the port failed, and a closing by that round must then
  // leave the port held. A port whose link changes notes the sequences after the frame's, and a
  // locate answer carries the frame's own.
  assign restart_note = test_again ? in_seq_q : in_seq_less_q;

  always_comb begin
    last_test_next = client_q.last_test;
    last_topo_next = client_q.last_topo;
    if (test_newer) begin
      last_test_next = in_seq_q;
    end
    if (change_newest) begin
      last_topo_next = in_change_seq_q;
    end
    if (test_take) begin
      last_test_next = in_seq_q;
      last_topo_next = in_topo_q;
    end

    for (int p = 0; p < NumRingPorts; p++) begin
      noted_test_next[p] = client_q.noted_test[p];
      noted_topo_next[p] = client_q.noted_topo[p];
      down_test_next[p]  = client_q.down_test[p];
      down_topo_next[p]  = client_q.down_topo[p];
      if (test_take && held_kept[p]) begin
        noted_test_next[p] = restart_note;
        noted_topo_next[p] = in_topo_q;
      end
      if (test_take && down_kept[p]) begin
        down_test_next[p] = in_seq_less_q;
        down_topo_next[p] = in_topo_q;
      end
      if (up_edge[p]) begin
        noted_test_next[p] = last_test_next;
        noted_topo_next[p] = last_topo_next;
      end
      if (down_edge[p]) begin
        down_test_next[p] = last_test_next;
        down_topo_next[p] = last_topo_next;
      end
      if (locate_answer[p]) begin
        down_test_next[p] = in_seq_q;
        down_topo_next[p] = in_topo_q;
      end
    end
  end

  // early compares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newer_test_q        <= 1'b0;
      same_test_q         <= 1'b0;
      newer_topo_q        <= 1'b0;
      differ_topo_q       <= 1'b0;
      newer_noted_test_q  <= '0;
      newer_noted_close_q <= '0;
      newer_down_topo_q   <= '0;
    end else if (rx_valid_i) begin
      newer_test_q  <= seq_newer(rx_i.seq, last_test_next);
      same_test_q   <= (rx_i.seq == last_test_next);
      newer_topo_q  <= seq_newer(rx_change_seq, last_topo_next);
      differ_topo_q <= (rx_i.topo_seq != last_topo_next);
      for (int p = 0; p < NumRingPorts; p++) begin
        newer_noted_test_q[p]  <= seq_newer(rx_i.topo_seq, noted_test_next[p]);
        newer_noted_close_q[p] <= seq_newer(rx_i.close_seq, noted_test_next[p]);
        newer_down_topo_q[p]   <= seq_newer(rx_change_seq, down_topo_next[p]);
      end
    end
  end

  // The sequence a wait is for goes with its start pulse only, so a disable need not clear it.
  ring_seq_t [NumRingPorts-1:0] wait_seq_q;
  ring_seq_t [NumRingPorts-1:0] wait_seq_d;

  always_comb begin
    ring_tx_req_t request;
    logic         loaded;

    client_d = client_q;
    wait_seq_d = wait_seq_q;
    client_d.link = link_i;
    client_d.flush = 1'b0;
    client_d.window = '0;
    client_d.wait_start = '0;
    client_d.wait_clear = 1'b0;
    client_d.events = '0;
    client_d.irq = '0;
    down_start = '0;
    down_clear = '0;
    up_start = '0;
    up_clear = '0;
    report_lost = 1'b0;

    // flagged copy withdrawn
    if (client_q.tx_valid && tx_gated) begin
      client_d.tx_valid = 1'b0;
      for (int p = 0; p < NumRingPorts; p++) begin
        if (tx_back[p]) begin
          report_lost |= (client_q.down_pend[p] == '1);
          client_d.down_pend[p] = pend_add(client_q.down_pend[p]);
        end
      end
    end

    // sequences seen
    client_d.last_test  = last_test_next;
    client_d.last_topo  = last_topo_next;
    client_d.noted_test = noted_test_next;
    client_d.noted_topo = noted_topo_next;
    client_d.down_test  = down_test_next;
    client_d.down_topo  = down_topo_next;
    if (change_newest) begin
      client_d.open_seen = change_open;
    end

    // A failure found before the first test frame is reported with the unknown flag until that
    // frame gives its reports the manager's sequences.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (test_take && down_kept[p]) begin
        client_d.down_unknown[p] = 1'b0;
      end
      if (down_edge[p]) begin
        client_d.down_unknown[p] = !seq_known;
      end
      if (locate_answer[p]) begin
        client_d.down_unknown[p] = 1'b0;
      end
    end

    // topology changes and link reports from others
    // Our sequence never moves without a flush, so a first or restart test frame that changes it
    // flushes and opens the relay port's window as a change does. A restart frame ends the waits
    // before any new one starts from it.
    client_d.wait_clear = test_restart;
    if (change || test_moves) begin
      client_d.flush = 1'b1;
      client_d.window[rx_other] = 1'b1;
      client_d.wait_start[rx_other] = 1'b1;
      wait_seq_d[rx_other] = in_change_seq_q;
    end
    client_d.events[RCNT_TOPO_RECEIVED] = rx_topo;
    if (rx_down) begin
      client_d.flush = 1'b1;
      client_d.events[RCNT_DOWN_RECEIVED] = 1'b1;
    end
    client_d.events[RCNT_UP_RECEIVED] = rx_up;

    // A held port counts the rounds it has seen. Once the count is full any release frees it,
    // because its noted test sequence can then compare either way.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (test_newer && client_q.held[p] && client_q.held_age[p] != AgeMax) begin
        client_d.held_age[p] = client_q.held_age[p] + 1'b1;
      end
      if (release_port[p]) begin
        client_d.held[p] = 1'b0;
        client_d.up_pend[p] = '0;
        client_d.irq.state_change = 1'b1;
        client_d.window[p] = 1'b1;
        client_d.wait_start[p] = 1'b1;
        wait_seq_d[p] = last_topo_next;
        up_clear[p] = 1'b1;
      end
      if (stop_down[p]) begin
        client_d.down_left[p] = '0;
        client_d.down_pend[p] = '0;
        down_clear[p] = 1'b1;
      end
    end

    for (int p = 0; p < NumRingPorts; p++) begin
      if (test_take && held_kept[p]) begin
        client_d.held_age[p] = '0;
      end
    end
    client_d.test_seen = client_q.test_seen || rx_test;

    // own ring ports
    for (int p = 0; p < NumRingPorts; p++) begin
      if (down_edge[p]) begin
        client_d.flush = 1'b1;
        client_d.held[p] = 1'b0;
        client_d.up_pend[p] = '0;
        up_clear[p] = 1'b1;

        // The other port's reports would leave through this one. Their repeats go on and are
        // dropped while this port is down.
        client_d.down_pend[1-p] = '0;
        if (client_d.held[1-p]) begin
          report_lost |= (client_d.up_pend[1-p] == '1);
          client_d.up_pend[1-p] = pend_add(client_d.up_pend[1-p]);
        end
      end
    end
    for (int p = 0; p < NumRingPorts; p++) begin
      if (up_edge[p]) begin
        client_d.held[p] = 1'b1;
        client_d.held_age[p] = '0;
        report_lost |= (client_d.up_pend[p] == '1);
        client_d.up_pend[p] = pend_add(client_d.up_pend[p]);
        client_d.irq.state_change = 1'b1;
        up_start[p] = 1'b1;
      end
    end

    // A failure or a locate answer starts R link-down reports, in place of those still repeated
    // for the port. An answer always has the other port up.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (down_edge[p] || locate_answer[p]) begin
        client_d.down_left[p] = '0;
        client_d.down_pend[p] = pend_t'(link_i[1-p]);
        down_clear[p] = 1'b1;
        if (link_i[1-p] && cfg_i.repeats > repeat_t'(1)) begin
          client_d.down_left[p] = cfg_i.repeats - 1'b1;
          down_start[p] = 1'b1;
        end
      end
    end

    // Repeats keep their cadence from one due time to the next, whether or not the generator
    // has taken the report before. A report that falls due while the one before still waits is
    // queued behind it. A flagged copy that falls due while its port is up is dropped.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (down_expire[p] && client_d.down_left[p] != '0 && !down_clear[p] && !down_start[p]) begin
        if (!client_d.down_unknown[p] || !link_i[p]) begin
          report_lost |= (client_d.down_pend[p] == '1);
          client_d.down_pend[p] = pend_add(client_d.down_pend[p]);
        end
        client_d.down_left[p] = client_d.down_left[p] - 1'b1;
        down_start[p] = (client_d.down_left[p] != '0);
      end
      if (up_expire[p] && client_d.held[p] && !up_clear[p] && !up_start[p]) begin
        report_lost |= (client_d.up_pend[p] == '1);
        client_d.up_pend[p] = pend_add(client_d.up_pend[p]);
        up_start[p] = 1'b1;
      end
    end
    down_clear = down_clear & ~down_start;
    up_clear   = up_clear & ~up_start;

    // frame sent
    if (tx_valid_o && tx_ready_i) begin
      client_d.tx_valid = 1'b0;
      client_d.events[RCNT_UP_SENT] = (client_q.tx.kind == RING_LINK_UP);
      client_d.events[RCNT_DOWN_SENT] = (client_q.tx.kind == RING_LINK_DOWN);
    end

    // Next request, link-down reports ahead of link-up reports. The mask is the frame's port set,
    // and the generator leaves out the ports that are down. A flagged copy that may not be taken
    // yet lets the others pass.
    loaded  = 1'b0;
    request = '0;
    if (!client_q.tx_valid) begin
      for (int p = 0; p < NumRingPorts; p++) begin
        if (!loaded && client_d.down_pend[p] != '0 && link_i[1-p]
            && (!client_d.down_unknown[p] || (!link_i[p] && !busy[p]))) begin
          loaded = 1'b1;
          request.kind = RING_LINK_DOWN;
          request.flags[FlagUnknown] = client_d.down_unknown[p];
          request.seq = client_d.down_test[p];
          request.topo_seq = client_d.down_topo[p];
          request.port = 8'(p);
          request.mask = ports_t'(1 << (1 - p));
          request.urgent = 1'b1;
          client_d.down_pend[p] = client_d.down_pend[p] - 1'b1;
        end
      end
      for (int p = 0; p < NumRingPorts; p++) begin
        if (!loaded && client_d.up_pend[p] != '0 && link_i != '0) begin
          loaded = 1'b1;
          request.kind = RING_LINK_UP;
          request.seq = client_d.noted_test[p];
          request.topo_seq = client_d.noted_topo[p];
          request.port = 8'(p);
          request.mask = '1;
          client_d.up_pend[p] = client_d.up_pend[p] - 1'b1;
        end
      end
      if (loaded) begin
        client_d.tx_valid = 1'b1;
        client_d.tx = request;
      end
    end

    // A report that falls due with none of its ports up is not sent later, and neither is a
    // flagged copy whose port is up with no frame arriving.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (!link_i[1-p] || (client_d.down_unknown[p] && link_i[p] && !busy[p])) begin
        client_d.down_pend[p] = '0;
      end
      if (link_i == '0) begin
        client_d.up_pend[p] = '0;
      end
    end

    // A port that is down shows Blocking, which it keeps in the cycle its link comes back.
    for (int p = 0; p < NumRingPorts; p++) begin
      client_d.port_state[p] = (client_d.held[p] || !link_i[p]) ? PORT_BLOCKING : PORT_FORWARDING;
    end

    if (!enable_i) begin
      client_d   = ClientReset;
      down_clear = '1;
      up_clear   = '1;
      down_start = '0;
      up_start   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_q   <= ClientReset;
      wait_seq_q <= '0;
    end else begin
      client_q   <= client_d;
      wait_seq_q <= wait_seq_d;
    end
  end

  // outputs
  assign tx_valid_o = client_q.tx_valid && !tx_blocked;
  assign tx_o = client_q.tx;
  assign state_o = client_q.port_state;
  assign flush_o = client_q.flush;
  assign window_open_o = client_q.window;
  assign wait_start_o = client_q.wait_start;
  assign wait_seq_o = wait_seq_q;
  assign wait_clear_o = client_q.wait_clear;
  assign events_o = client_q.events;
  assign irq_o = client_q.irq;

  always_comb begin
    status_o = RingStatusOff;
    if (enable_i) begin
      status_o.state = client_q.open_seen ? RING_OPEN : RING_CLOSED;
    end
    status_o.held = client_q.held;
    status_o.test_seq = client_q.last_test;
    status_o.topo_seq = client_q.last_topo;
  end

  // checks
`ifndef SYNTHESIS
  // The pending count drops a copy once four wait, which the specification allows only after
  // the generator has held the offered frame for three repeat spacings. We time that hold.
  logic [31:0] offer_held_us_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_us_q <= '0;
    end else if (!tx_valid_o || tx_ready_i) begin
      offer_held_us_q <= '0;
    end else if (tick_us_i) begin
      offer_held_us_q <= offer_held_us_q + 1'b1;
    end
  end

  // flagged copies and locate answers
  localparam logic [7:0] UnknownFlags = 8'(1 << FlagUnknown);

  logic      tx_flagged;
  logic      load_flagged;
  ports_t    answered_q;
  ports_t    answer_offered;
  ring_seq_t answer_test_q;
  ring_seq_t answer_topo_q;
  ports_t    busy_before_q;
  logic      request_flags_ok;
  ring_seq_t in_close_q;
  ports_t    released_q;
  ring_seq_t acted_seq_q;

  // Only a link-down report in the request register carries a flag, and only bit 3.
  assign request_flags_ok = client_q.tx.flags == '0
      || (client_q.tx.kind == RING_LINK_DOWN && client_q.tx.flags == UnknownFlags);
  assign tx_flagged = tx_valid_o && tx_o.flags[FlagUnknown];
  assign load_flagged = enable_i && client_d.tx_valid && !client_q.tx_valid
      && client_d.tx.flags[FlagUnknown];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q    <= '0;
      answer_test_q <= '0;
      answer_topo_q <= '0;
      busy_before_q <= '0;
      in_close_q    <= '0;
      released_q    <= '0;
      acted_seq_q   <= '0;
    end else begin
      answered_q    <= enable_i ? locate_answer : '0;
      answer_test_q <= in_seq_q;
      answer_topo_q <= in_topo_q;
      busy_before_q <= busy;
      released_q    <= enable_i ? release_port : '0;
      acted_seq_q   <= in_seq_q;
      if (rx_valid_i) begin
        in_close_q <= rx_i.close_seq;
      end
    end
  end

  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_answer
    assign answer_offered[p] = client_q.tx_valid && client_q.tx.kind == RING_LINK_DOWN
        && client_q.tx.port == 8'(p) && client_q.tx.seq == answer_test_q
        && client_q.tx.topo_seq == answer_topo_q;
  end
`endif

  // Only a flagged copy may be withdrawn, and only when its port is up or a frame arrives there.
  `LRS_ASSERT(
      TxStable,
      tx_valid_o && !tx_ready_i && enable_i |=> !enable_i || tx_blocked || (tx_valid_o && $stable
      (tx_o)), clk_i, rst_ni)
  `LRS_ASSERT(TxKind, tx_valid_o |-> tx_o.kind inside {RING_LINK_DOWN, RING_LINK_UP}, clk_i, rst_ni)
  `LRS_ASSERT(TxMask, tx_valid_o |-> tx_o.mask != '0, clk_i, rst_ni)
  `LRS_ASSERT(TxFlags, request_flags_ok, clk_i, rst_ni)
  `LRS_ASSERT(FlaggedTakenWhileDisabled,
              tx_flagged && tx_ready_i |-> !link_i[tx_port] && !rx_busy_i[tx_port], clk_i, rst_ni)
  `LRS_ASSERT(GateCoversPort, client_q.tx_valid && tx_gated |-> tx_blocked, clk_i, rst_ni)
  `LRS_ASSERT(FlaggedBeforeFirstTest, load_flagged |-> !client_d.test_seen, clk_i, rst_ni)
  `LRS_ASSERT(FlaggedSequenceUnknown, tx_flagged |-> tx_o.kind == RING_LINK_DOWN && tx_o.seq == '0,
              clk_i, rst_ni)
  `LRS_ASSERT(AnswerFlushesNothing,
              enable_i && locate_answer != '0 && !change && down_edge == '0 |=> !flush_o, clk_i,
              rst_ni)
  `LRS_ASSERT(NothingFreedBeforeFirstTest,
              !client_q.test_seen |-> release_port == '0 && stop_down == '0, clk_i, rst_ni)
  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_check
    `LRS_ASSERT(
        HeldUntilFirstTest,
        enable_i && !client_q.test_seen && client_q.held[p] && !down_edge[p] |=> client_q.held[p],
        clk_i, rst_ni)
    `LRS_ASSERT(BusyOnReturn, enable_i && link_i[p] && !client_q.link[p] |-> rx_busy_i[p], clk_i,
                rst_ni)
    `LRS_ASSERT(FlaggedWaitsOnlyWhileDisabled,
                client_q.down_unknown[p] && client_q.down_pend[p] != '0
                |-> !client_q.link[p] || busy_before_q[p],
                clk_i, rst_ni)
    `LRS_ASSERT(AnswerOnlyFromUpPort,
                enable_i && locate_answer[p] |-> in_port_q != 1'(p) && link_i[1-p] && !link_i[p],
                clk_i, rst_ni)
    `LRS_ASSERT(AnswerCarriesFrameSequences,
                answered_q[p] |-> client_q.down_test[p] == answer_test_q
                && client_q.down_topo[p] == answer_topo_q && !client_q.down_unknown[p]
                && (client_q.down_pend[p] == pend_t'(1) || answer_offered[p]),
                clk_i, rst_ni)
    `LRS_ASSERT(HeldBlocks, client_q.held[p] |-> state_o[p] == PORT_BLOCKING, clk_i, rst_ni)
    `LRS_ASSERT(HeldOnlyWhenUp, enable_i && client_q.held[p] |-> client_q.link[p], clk_i, rst_ni)
    `LRS_ASSERT(DownRepeatTimed,
                enable_i && client_q.down_left[p] != '0 |-> down_running[p] || down_expire[p],
                clk_i, rst_ni)
    `LRS_ASSERT(UpRepeatTimed, enable_i && client_q.held[p] |-> up_running[p] || up_expire[p],
                clk_i, rst_ni)
    `LRS_ASSERT(AgeBounded, client_q.held_age[p] <= AgeMax, clk_i, rst_ni)
    `LRS_ASSERT(
        EarlyNotedTest,
        in_valid_q |-> newer_noted_test_q[p] == seq_newer(in_topo_q, client_q.noted_test[p]), clk_i,
        rst_ni)
    `LRS_ASSERT(
        EarlyNotedClose,
        in_valid_q |-> newer_noted_close_q[p] == seq_newer(in_close_q, client_q.noted_test[p]),
        clk_i, rst_ni)
    `LRS_ASSERT(
        EarlyDownTopo,
        in_valid_q |-> newer_down_topo_q[p] == seq_newer(in_change_seq_q, client_q.down_topo[p]),
        clk_i, rst_ni)
    `LRS_ASSERT(ClosedTestReleases,
                enable_i && test_later && !in_flags_q[FlagOpen] && !in_flags_q[FlagRestart]
                && client_q.held[p] && seq_newer(
                    in_close_q, client_q.noted_test[p]
                ) |=> !client_q.held[p],
                clk_i, rst_ni)
    `LRS_ASSERT(RestartReleasesNothing,
                enable_i && test_restart && client_q.held[p] && !down_edge[p] |=> client_q.held[p],
                clk_i, rst_ni)
    `LRS_ASSERT(RestartSameRoundNotesRound,
                enable_i && test_restart && client_q.test_seen && in_seq_q == client_q.last_test
                && client_q.held[p] && !down_edge[p] |=> client_q.noted_test[p] == acted_seq_q,
                clk_i, rst_ni)
    `LRS_ASSERT(RestartNewRoundNotesRoundBefore,
                enable_i && test_restart && !(client_q.test_seen && in_seq_q == client_q.last_test)
                && client_q.held[p] && !down_edge[p]
                |=> client_q.noted_test[p] == ring_seq_t'(acted_seq_q - 1'b1),
                clk_i, rst_ni)
    `LRS_ASSERT(RestartReportsRoundBefore,
                enable_i && test_restart && down_kept[p] && !down_edge[p] && !locate_answer[p]
                |=> client_q.down_test[p] == ring_seq_t'(acted_seq_q - 1'b1),
                clk_i, rst_ni)
    `LRS_ASSERT(ClosedReleaseNeedsNewerRound,
                release_port[p] && rx_closed |-> seq_newer(
                    in_close_q, client_q.noted_test[p]
                ) || client_q.held_age[p] == AgeMax,
                clk_i, rst_ni)
    `LRS_ASSERT(HeldForwardsOnlyWithWindow,
                enable_i && $past(enable_i) && $past(client_q.held[p]) && !client_q.held[p]
                && state_o[p] == PORT_FORWARDING |-> window_open_o[p] && wait_start_o[p],
                clk_i, rst_ni)
    `LRS_ASSERT(ReleaseOpensAndWaits,
                enable_i && release_port[p]
                |=> window_open_o[p] && wait_start_o[p] && wait_seq_o[p] == client_q.last_topo,
                clk_i, rst_ni)
  end
  // early compares against the sequences held when the frame acts
  `LRS_ASSERT(EarlyTest, in_valid_q |-> newer_test_q == seq_newer(in_seq_q, client_q.last_test),
              clk_i, rst_ni)
  `LRS_ASSERT(EarlySameTest, in_valid_q |-> same_test_q == (in_seq_q == client_q.last_test), clk_i,
              rst_ni)
  `LRS_ASSERT(EarlyTopo, in_valid_q |-> newer_topo_q == seq_newer(in_change_seq_q,
                                                                  client_q.last_topo), clk_i,
              rst_ni)
  `LRS_ASSERT(ChangeSeqFollows,
              in_change_seq_q == ((in_kind_q == RING_TOPO) ? in_seq_q : in_topo_q), clk_i, rst_ni)
  `LRS_ASSERT(SeqLessFollows, in_seq_less_q == in_seq_q - 1'b1, clk_i, rst_ni)
  `LRS_ASSERT(EarlyDiffer, in_valid_q |-> differ_topo_q == (in_topo_q != client_q.last_topo),
              clk_i, rst_ni)
  `LRS_ASSERT(ChangeFlushesAndOpens,
              enable_i && (change || test_moves) |=> flush_o && window_open_o[$past(rx_other)
              ] && wait_start_o[$past(rx_other)], clk_i, rst_ni)
  `LRS_ASSERT(SequenceMovesWithFlush,
              enable_i && client_q.last_topo != client_d.last_topo |=> flush_o, clk_i, rst_ni)
  `LRS_ASSERT(RestartEndsWaits, enable_i && test_restart |=> wait_clear_o, clk_i, rst_ni)
  `LRS_ASSERT(WaitWithWindow, wait_start_o == window_open_o, clk_i, rst_ni)
  `LRS_ASSERT(ReportLostOnlyAfterLongHold,
              report_lost |-> offer_held_us_q >= 3 * 32'(cfg_i.spacing_us), clk_i, rst_ni)
  `LRS_ASSERT(WindowWithFlush, (window_open_o & ~released_q) != '0 |-> flush_o, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(OutputsKnown, {tx_valid_o, flush_o, window_open_o, events_o, irq_o, state_o},
                    clk_i, rst_ni)

endmodule
