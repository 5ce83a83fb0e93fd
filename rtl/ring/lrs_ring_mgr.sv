// Ring manager
//
// The manager sends a test frame on both ring ports every round and counts the frames that do not
// come back, per direction and shared. It opens the ring only where a port is known to be Disabled,
// on a live link-down report or one of its own ring ports going down, while test-frame loss only
// takes it into the loss state, whose test frames ask the clients to report their Disabled ports.
// Every opening and closing is announced with repeated topology-change frames, and from the enable
// until a round comes back both ways only the answers to its own locate rounds count as reports.
module lrs_ring_mgr
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    // The role, the enable and the window margin are used outside the manager.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_cfg_t                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            tick_us_i,
    input  logic         [NumRingPorts-1:0] link_i,
    input  logic                            rx_valid_i,
    input  logic                            rx_port_i,
    input  logic                            rx_own_i,
    input  ring_fields_t                    rx_i,
    input  logic         [            31:0] rx_tstamp_i,
    output logic                            tx_valid_o,
    input  logic                            tx_ready_i,
    output ring_tx_req_t                    tx_o,
    output port_state_e  [NumRingPorts-1:0] state_o,
    output logic                            flush_o,
    output logic         [NumRingPorts-1:0] window_open_o,
    output logic         [NumRingPorts-1:0] wait_start_o,
    output ring_seq_t    [NumRingPorts-1:0] wait_seq_o,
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
  typedef logic [MissW-1:0] miss_t;
  typedef logic [RepeatW-1:0] repeat_t;
  typedef logic [1:0] pend_t;
  typedef logic [AgeW-1:0] age_t;

  localparam age_t AgeMax = age_t'(StaleAgeRounds);

  typedef struct packed {
    ring_state_e                    ring;
    logic                           closing;
    ring_seq_t                      closing_round;
    ring_seq_t                      test_seq;
    ring_seq_t                      topo_seq;
    ring_seq_t                      close_round;
    age_t                           close_age;
    logic                           restart;
    logic                           one_way;
    logic                           locate_seen;
    ring_seq_t                      locate_round;
    logic                           round_open;
    logic                           round_urgent;
    logic                           round_asked;
    logic                           probe;
    logic                           indicated;
    logic                           fresh;
    ports_t                         sent;
    ports_t                         returned;
    logic                           prev_lost;
    logic                           urgent_want;
    logic                           probe_want;
    ports_t                         mark;
    ports_t                         armed;
    ports_t                         returning;
    miss_t                          miss_shared;
    miss_t [NumDirections-1:0]      miss_dir;
    logic                           loss_told;
    logic                           test_due;
    pend_t                          topo_pend;
    logic                           topo_open;
    logic                           topo_release;
    ring_seq_t                      topo_field;
    repeat_t                        topo_left;
    logic                           tx_valid;
    ring_tx_req_t                   tx;
    logic                           tx_current;
    ports_t                         link;
    port_state_e [NumRingPorts-1:0] port_state;
    logic                           flush;
    ports_t                         window;
    ports_t                         return_window;
    ports_t                         wait_start;
    ring_events_t                   events;
    ring_irq_t                      irq;
    logic                           end_count;
    ports_t                         end_lost;
    logic                           end_urgent;
    logic                           end_lost_owed;
  } mgr_t;

  // Links start as up, so a ring port that is down at the enable counts as failing then.
  localparam mgr_t MgrReset = '{
      ring: RING_CLOSED,
      restart: 1'b1,
      miss_dir: '0,
      tx: '0,
      link: '1,
      port_state: {PORT_BLOCKING, PORT_FORWARDING},
      events: '0,
      irq: '0,
      default: '0
  };

  mgr_t mgr_q, mgr_d;

  logic primary;
  logic secondary;
  assign primary   = cfg_i.swap;
  assign secondary = !cfg_i.swap;

  // Copies that fall due while the generator is busy wait in a count that saturates at three.
  // A copy beyond that is dropped, which needs the generator held for three repeat spacings.
  function automatic pend_t pend_add(pend_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  function automatic miss_t miss_add(miss_t count, logic [1:0] step);
    logic [MissW:0] sum;
    sum = {1'b0, count} + (MissW + 1)'(step);
    return sum[MissW] ? '1 : sum[MissW-1:0];
  endfunction

  // Rounds run one cycle behind the tick. A frame that reaches the manager in the cycle of the
  // tick is then still in its receive stage when the round ends, and counts as returned.
  logic round_tick_q;
  logic round_start;
  logic round_wait_end;
  logic spacing_ok;
  logic start_urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_tick_q <= 1'b0;
    end else begin
      round_tick_q <= tick_us_i && enable_i;
    end
  end

  lrs_ring_round u_round (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .tick_i      (round_tick_q),
      .interval_i  (cfg_i.interval_us),
      .urgent_i    (start_urgent),
      .start_o     (round_start),
      .urgent_end_o(round_wait_end),
      .spacing_ok_o(spacing_ok)
  );

  // topology-change repeats
  logic repeat_start;
  logic repeat_expire;
  logic repeat_running;
  logic copy_lost;

  lrs_ring_timer #(
      .Width(16)
  ) u_repeat_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (!enable_i),
      .start_i  (repeat_start),
      .tick_i   (tick_us_i),
      .length_i (cfg_i.spacing_us),
      .running_o(repeat_running),
      .expire_o (repeat_expire)
  );

  // received frames
  logic              in_valid;
  ring_type_e        in_kind;
  logic              in_port;
  logic              in_own;
  logic              in_unknown;
  mac_addr_t         in_origin;
  logic       [ 7:0] in_about;
  logic       [31:0] in_carried;
  logic       [31:0] in_tstamp;
  logic              in_current;
  logic              in_behind;
  logic              in_older;
  logic              in_located;
  logic              close_now;
  logic              probe_close;
  logic              restart_close;
  logic              close_from_test;

  lrs_ring_mgr_rx u_rx (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .enable_i            (enable_i),
      .rx_valid_i          (rx_valid_i),
      .rx_port_i           (rx_port_i),
      .rx_own_i            (rx_own_i),
      .rx_i                (rx_i),
      .rx_tstamp_i         (rx_tstamp_i),
      .test_seq_i          (mgr_q.test_seq),
      .close_round_i       (mgr_q.close_round),
      .closing_round_i     (mgr_q.closing_round),
      .locate_seen_i       (mgr_q.locate_seen),
      .locate_round_i      (mgr_q.locate_round),
      .round_start_i       (round_start),
      .close_from_closing_i(close_now),
      .close_from_test_i   (close_from_test),
      .valid_o             (in_valid),
      .kind_o              (in_kind),
      .port_o              (in_port),
      .own_o               (in_own),
      .unknown_o           (in_unknown),
      .origin_o            (in_origin),
      .about_o             (in_about),
      .carried_o           (in_carried),
      .tstamp_o            (in_tstamp),
      .current_o           (in_current),
      .behind_o            (in_behind),
      .older_o             (in_older),
      .located_o           (in_located)
  );

  // round trips
  logic returned_valid;

  lrs_ring_rtt u_rtt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_i),
      .valid_i    (returned_valid),
      .dir_i      (!in_port),
      .rx_tstamp_i(in_tstamp),
      .tx_tstamp_i(in_carried),
      .last_o     (status_o.rtt_last),
      .min_o      (status_o.rtt_min),
      .max_o      (status_o.rtt_max)
  );

  logic   rx_test;
  logic   rx_topo;
  logic   rx_down;
  logic   rx_up;
  logic   rx_dir;
  logic   test_return;
  logic   test_late;
  logic   test_foreign;
  logic   report_stale;
  logic   report_live;
  logic   report_in_round;
  logic   report_up_answered;
  ports_t return_dir;
  logic   both_back;

  assign rx_test = in_valid && (in_kind == RING_TEST);
  assign rx_topo = in_valid && (in_kind == RING_TOPO);
  assign rx_down = in_valid && (in_kind == RING_LINK_DOWN);
  assign rx_up = in_valid && (in_kind == RING_LINK_UP);

  // Direction d is sent on port d and comes back on the other port.
  assign rx_dir = !in_port;
  assign test_return = rx_test && in_own && in_current
      && mgr_q.round_open && mgr_q.sent[rx_dir] && !mgr_q.returned[rx_dir];
  assign test_late = rx_test && in_own && !test_return;
  assign test_foreign = rx_test && !in_own;
  assign return_dir = test_return ? ports_t'(1 << rx_dir) : '0;
  assign both_back = test_return && mgr_q.returned[!rx_dir];
  assign returned_valid = test_return;

  // A report written before the enable can carry sequences newer than the restarted ones, so until
  // a round comes back both ways only an answer to our own locate rounds counts. That round becomes
  // the close round. Otherwise a report sent before its client's first test frame is current, and
  // past the age limit the close round may compare either way, so no report is stale.
  always_comb begin
    if (mgr_q.restart) begin
      report_stale = rx_down && (in_unknown || !in_located);
    end else begin
      report_stale = rx_down && !in_unknown && in_older && (mgr_q.close_age != AgeMax);
    end
  end

  assign restart_close = both_back && mgr_q.restart;
  assign close_from_test = probe_close || restart_close;
  assign report_live = rx_down && !report_stale;
  assign report_in_round = report_live && !in_unknown && !in_behind && mgr_q.round_open;
  // A closed manager takes a link-up report older than its closing round as answered, because
  // that closing released the port. Past the age limit the closing round compares either way.
  assign report_up_answered = (mgr_q.ring == RING_CLOSED) && in_older
      && (mgr_q.close_age != AgeMax);

  // other-manager hold
  logic other;
  logic other_next;

  lrs_ring_mgr_other u_other (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .tick_i      (tick_us_i),
      .threshold_i (cfg_i.threshold),
      .interval_i  (cfg_i.interval_us),
      .seen_i      (test_foreign),
      .other_o     (other),
      .other_next_o(other_next)
  );

  // own links
  ports_t down_edge;
  ports_t up_edge;

  assign down_edge = mgr_q.link & ~link_i;
  assign up_edge   = ~mgr_q.link & link_i;

  // end of the round under way
  logic   round_end;
  ports_t returned_now;
  ports_t lost;
  logic   none_back;
  logic   known_disabled;
  logic   failed_found;

  assign round_end = mgr_q.round_open && (round_start || (round_wait_end && mgr_q.round_urgent));
  assign returned_now = mgr_q.returned | return_dir;
  assign lost = round_end ? (mgr_q.sent & ~returned_now) : '0;
  assign none_back = (returned_now == '0);

  // A failed round frees held or returned ports only while a ring port is known to be Disabled,
  // because an outage that is already over can also cost a round both frames. A report sent
  // before its client's first test frame is no such sign, as its port may have come back since.
  assign known_disabled = (link_i != '1) || mgr_q.indicated || report_in_round;
  assign failed_found = round_end && mgr_q.round_urgent && none_back && known_disabled;

  // The losses of a round are counted in the cycle after its end, when no frame of the new round
  // can have returned yet, so the count update never meets a return.
  miss_t                      shared_next;
  miss_t  [NumDirections-1:0] dir_next;
  logic                       shared_hit;
  ports_t                     dir_hit;

  always_comb begin
    shared_next = miss_add(mgr_q.miss_shared, 2'(mgr_q.end_lost[0]) + 2'(mgr_q.end_lost[1]));
    for (int d = 0; d < NumDirections; d++) begin
      dir_next[d] = miss_add(mgr_q.miss_dir[d], 2'(mgr_q.end_lost[d]));
      dir_hit[d] = mgr_q.end_count && mgr_q.end_urgent && mgr_q.end_lost[d]
          && (dir_next[d] >= cfg_i.threshold);
    end
  end

  assign shared_hit = mgr_q.end_count && mgr_q.end_urgent && (mgr_q.end_lost != '0)
      && (shared_next >= cfg_i.threshold);

  // Indications of a Disabled ring port. The loss state keeps the ends that it has seen, so
  // they still open the ring once another manager is gone or one-way loss widens.
  logic indication;
  logic ind_track;
  logic ind_one;
  logic ind_two;

  assign indication = report_live || (down_edge != '0);
  assign ind_track  = enable_i && (mgr_q.ring == RING_LOSS);

  lrs_ring_mgr_ind u_ind (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .track_i (ind_track),
      .report_i(report_live),
      .origin_i(in_origin),
      .about_i (in_about),
      .down_i  (down_edge),
      .one_o   (ind_one),
      .two_o   (ind_two)
  );

  // decisions
  logic      open_now;
  logic      loss_now;
  logic      loss_widen;
  logic      loss_end;
  logic      closing_now;
  logic      release_now;
  logic      announce;
  logic      announce_open;
  ring_seq_t announce_seq;

  always_comb begin
    open_now = 1'b0;
    loss_now = 1'b0;
    loss_widen = 1'b0;
    loss_end = 1'b0;
    closing_now = 1'b0;
    close_now = 1'b0;
    probe_close = 1'b0;
    release_now = 1'b0;
    unique case (mgr_q.ring)
      // A live link-down report in the cycle of the closing return, or of the close step,
      // keeps the ring open.
      RING_OPEN: begin
        if (mgr_q.closing) begin
          close_now = (link_i == '1) && !report_live;
        end else if (both_back && mgr_q.fresh && (link_i == '1) && !report_live) begin
          closing_now = 1'b1;
        end
        release_now = failed_found && mgr_q.probe;
      end
      RING_LOSS: begin
        if (!other && (ind_two || (ind_one && (!mgr_q.one_way || shared_hit)))) begin
          open_now = 1'b1;
        end else if (mgr_q.one_way && shared_hit) begin
          loss_widen = 1'b1;
        end else if (both_back && (link_i == '1)) begin
          loss_end = 1'b1;
        end
      end
      default: begin
        if (!other && indication) begin
          open_now = 1'b1;
        end else if (shared_hit || ((dir_hit != '0) && (shared_next < cfg_i.threshold))) begin
          loss_now = 1'b1;
        end else if (both_back && mgr_q.probe) begin
          probe_close = 1'b1;
        end
      end
    endcase
  end

  assign announce = open_now || close_now || probe_close || release_now;
  assign announce_open = open_now || release_now;
  assign announce_seq = mgr_q.topo_seq + 1'b1;

  logic test_locate;

  assign test_locate = (mgr_q.ring == RING_LOSS)
      || (mgr_q.round_urgent && ((mgr_q.ring == RING_CLOSED) || mgr_q.round_asked));

  // The sequence a wait is for goes with its start pulse only, so a disable need not clear it.
  ring_seq_t [NumRingPorts-1:0] wait_seq_q;
  ring_seq_t [NumRingPorts-1:0] wait_seq_d;

  // next state
  always_comb begin
    ring_tx_req_t request;
    logic         secondary_blocks;

    mgr_d = mgr_q;
    wait_seq_d = wait_seq_q;
    mgr_d.link = link_i;
    mgr_d.flush = 1'b0;
    mgr_d.window = '0;
    mgr_d.return_window = '0;
    mgr_d.wait_start = '0;
    mgr_d.events = '0;
    mgr_d.irq = '0;
    mgr_d.end_count = 1'b0;
    start_urgent = 1'b0;
    repeat_start = 1'b0;
    copy_lost = 1'b0;

    // frames received
    if (both_back) begin
      mgr_d.restart = 1'b0;
    end
    if (test_return) begin
      mgr_d.returned[rx_dir] = 1'b1;
      mgr_d.miss_shared = '0;
      mgr_d.miss_dir[rx_dir] = '0;
      mgr_d.events[RCNT_TEST_RETURNED] = 1'b1;
    end
    mgr_d.events[RCNT_TEST_LATE] = test_late;
    if (test_foreign) begin
      mgr_d.events[RCNT_OTHER_MANAGER] = 1'b1;
      mgr_d.irq.other_manager = !other;
    end
    if (rx_topo) begin
      mgr_d.events[RCNT_TOPO_RECEIVED] = 1'b1;
      mgr_d.flush = 1'b1;
    end
    mgr_d.events[RCNT_DOWN_RECEIVED] = rx_down;
    mgr_d.events[RCNT_STALE_REPORT]  = report_stale;
    if (rx_up) begin
      mgr_d.events[RCNT_UP_RECEIVED] = 1'b1;
      if (!report_up_answered) begin
        mgr_d.probe_want = 1'b1;
      end
    end

    // own ring ports
    for (int p = 0; p < NumRingPorts; p++) begin
      if (down_edge[p]) begin
        mgr_d.mark[p]      = 1'b0;
        mgr_d.armed[p]     = 1'b0;
        mgr_d.returning[p] = 1'b0;
      end
      if (up_edge[p]) begin
        mgr_d.mark[p]      = 1'b1;
        mgr_d.armed[p]     = 1'b0;
        mgr_d.returning[p] = 1'b1;
        mgr_d.urgent_want  = 1'b1;
      end
    end

    // miss counts and the test-loss cause, raised once until every count is below N again
    if (mgr_q.end_count) begin
      mgr_d.miss_shared = shared_next;
      mgr_d.miss_dir = dir_next;
      if ((shared_next >= cfg_i.threshold || dir_next[0] >= cfg_i.threshold
           || dir_next[1] >= cfg_i.threshold) && !mgr_q.loss_told) begin
        mgr_d.loss_told = 1'b1;
        mgr_d.irq.test_loss = 1'b1;
      end
    end
    if (mgr_d.miss_shared < cfg_i.threshold && mgr_d.miss_dir[0] < cfg_i.threshold
        && mgr_d.miss_dir[1] < cfg_i.threshold) begin
      mgr_d.loss_told = 1'b0;
    end

    // ring state
    if (open_now) begin
      mgr_d.ring = RING_OPEN;
      mgr_d.one_way = 1'b0;
      mgr_d.fresh = 1'b0;
      mgr_d.irq.state_change = 1'b1;
      mgr_d.events[RCNT_OPENED] = 1'b1;
    end else if (loss_now) begin
      mgr_d.ring = RING_LOSS;
      mgr_d.one_way = !shared_hit;
      mgr_d.irq.test_loss = 1'b1;
      mgr_d.events[RCNT_LOSS] = 1'b1;
    end else if (loss_widen) begin
      mgr_d.one_way = 1'b0;
    end else if (loss_end) begin
      mgr_d.ring = RING_CLOSED;
      mgr_d.one_way = 1'b0;
    end
    if (closing_now) begin
      mgr_d.closing = 1'b1;
      mgr_d.closing_round = mgr_q.test_seq;
    end else if (mgr_q.closing) begin
      mgr_d.closing = 1'b0;
    end
    // A closing change releases every port reported so far, so no report still needs its round.
    if (close_now || probe_close) begin
      mgr_d.probe_want = 1'b0;
    end
    if (close_now) begin
      mgr_d.ring = RING_CLOSED;
      mgr_d.close_round = mgr_q.closing_round;
      mgr_d.close_age = '0;
      mgr_d.irq.state_change = 1'b1;
      mgr_d.events[RCNT_CLOSED] = 1'b1;
    end else if (close_from_test) begin
      mgr_d.close_round = mgr_q.test_seq;
      mgr_d.close_age   = '0;
    end

    // frame sent
    if (mgr_q.tx_valid && tx_ready_i) begin
      mgr_d.tx_valid = 1'b0;
      if (mgr_q.tx.kind == RING_TEST) begin
        mgr_d.events[RCNT_TEST_SENT] = 1'b1;
        if (mgr_q.tx_current && !round_end) begin
          mgr_d.sent = mgr_q.tx.mask & link_i;
        end
      end else begin
        mgr_d.events[RCNT_TOPO_SENT] = 1'b1;
      end
    end

    // Next request, topology changes ahead of test frames, taken from the registered due counts.
    // The mask is the frame's port set, and the generator leaves out the ports that are down.
    request = '0;
    request.mask = '1;
    request.notify = 1'b1;
    if (!mgr_q.tx_valid && link_i != '0) begin
      if (mgr_q.topo_pend != '0) begin
        request.kind = RING_TOPO;
        request.flags[FlagOpen] = mgr_q.topo_open;
        request.flags[FlagRelease] = mgr_q.topo_release;
        request.seq = mgr_q.topo_seq;
        request.topo_seq = mgr_q.topo_field;
        request.close_seq = mgr_q.close_round;
        request.urgent = mgr_q.topo_open;
        mgr_d.tx_valid = 1'b1;
        mgr_d.tx = request;
        mgr_d.topo_pend = mgr_q.topo_pend - 1'b1;
      end else if (mgr_q.test_due && !round_start && !round_end && !mgr_q.end_count) begin
        request.kind = RING_TEST;
        request.flags[FlagOpen] = (mgr_q.ring != RING_CLOSED);
        request.flags[FlagUrgent] = mgr_q.round_urgent;
        request.flags[FlagLocate] = test_locate;
        request.flags[FlagRestart] = mgr_q.restart;
        request.seq = mgr_q.test_seq;
        request.topo_seq = mgr_q.topo_seq;
        request.close_seq = mgr_q.close_round;
        request.urgent = mgr_q.round_urgent;
        mgr_d.tx_valid = 1'b1;
        mgr_d.tx = request;
        mgr_d.tx_current = 1'b1;
        mgr_d.test_due = 1'b0;
        if (test_locate && !mgr_q.locate_seen) begin
          mgr_d.locate_seen  = 1'b1;
          mgr_d.locate_round = mgr_q.test_seq;
        end
      end
    end

    // Topology change, due at once and then every S us, each copy with a flush and both windows
    // when it falls due. The copies keep their cadence while the generator is busy, and a newer
    // change replaces the copies of the one before that have not gone yet.
    if (announce) begin
      mgr_d.topo_seq = announce_seq;
      mgr_d.flush = 1'b1;
      mgr_d.window = '1;
      mgr_d.wait_start = '1;
      wait_seq_d = {NumRingPorts{announce_seq}};
      mgr_d.topo_pend = pend_t'(1);
      mgr_d.topo_open = announce_open;
      mgr_d.topo_release = release_now;
      mgr_d.topo_field = release_now ? mgr_q.test_seq : announce_seq;
      mgr_d.topo_left = (cfg_i.repeats > repeat_t'(1)) ? cfg_i.repeats - 1'b1 : '0;
      repeat_start = (cfg_i.repeats > repeat_t'(1));
    end else if (repeat_expire && mgr_q.topo_left != '0) begin
      mgr_d.flush = 1'b1;
      mgr_d.window = '1;
      mgr_d.wait_start = '1;
      wait_seq_d = {NumRingPorts{mgr_q.topo_seq}};
      copy_lost = (mgr_d.topo_pend == '1);
      mgr_d.topo_pend = pend_add(mgr_d.topo_pend);
      mgr_d.topo_left = mgr_q.topo_left - 1'b1;
      repeat_start = (mgr_q.topo_left > repeat_t'(1));
    end

    // rounds
    if (round_end) begin
      mgr_d.round_open = 1'b0;
      mgr_d.prev_lost  = (lost != '0);
      mgr_d.test_due   = 1'b0;
      mgr_d.tx_current = 1'b0;
      mgr_d.end_count  = 1'b1;
      mgr_d.end_lost   = lost;
      mgr_d.end_urgent = mgr_q.round_urgent;
      if (failed_found) begin
        mgr_d.mark  = mgr_d.mark & ~mgr_q.armed;
        mgr_d.armed = '0;
      end
    end
    if (report_in_round) begin
      mgr_d.indicated = 1'b1;
    end
    if (round_start) begin
      start_urgent   = (mgr_d.prev_lost || mgr_d.urgent_want || mgr_d.probe_want) && spacing_ok;
      mgr_d.test_seq = mgr_q.test_seq + 1'b1;
      if (mgr_d.close_age != AgeMax) begin
        mgr_d.close_age = mgr_d.close_age + 1'b1;
      end
      mgr_d.round_open = 1'b1;
      mgr_d.round_urgent = start_urgent;
      mgr_d.round_asked = start_urgent && (mgr_d.urgent_want || mgr_d.probe_want);
      mgr_d.probe = start_urgent && mgr_d.probe_want;
      mgr_d.indicated = 1'b0;
      mgr_d.fresh = (mgr_d.ring == RING_OPEN);
      mgr_d.sent = '0;
      mgr_d.returned = '0;
      mgr_d.prev_lost = 1'b0;
      mgr_d.test_due = 1'b1;
      mgr_d.tx_current = 1'b0;
      mgr_d.armed = start_urgent ? mgr_d.mark : '0;
      if (start_urgent) begin
        mgr_d.urgent_want = 1'b0;
        mgr_d.probe_want  = 1'b0;
      end
    end

    // A frame that falls due with both ring ports down is not sent later.
    if (link_i == '0) begin
      mgr_d.topo_pend = '0;
      mgr_d.test_due  = 1'b0;
    end

    // Both windows are kept open while a topology change waits for the generator, which reports
    // the frame itself as busy from the moment it takes it. A waiting test frame opens nothing,
    // because a window pulse would also open a window that has closed.
    if (mgr_d.topo_pend != '0 || (mgr_d.tx_valid && mgr_d.tx.kind == RING_TOPO)) begin
      mgr_d.window = '1;
    end

    // A returned secondary waits until the ring state would block it anyway. A returned primary
    // waits for the secondary to block, and is freed in the cycle the secondary shows Blocking.
    if (mgr_d.ring != RING_OPEN || mgr_d.closing || other_next) begin
      mgr_d.mark[secondary] = 1'b0;
    end
    secondary_blocks = mgr_d.mark[secondary] || mgr_d.closing || other_next
        || mgr_d.ring != RING_OPEN;
    if (secondary_blocks && link_i[secondary]) begin
      mgr_d.mark[primary] = 1'b0;
    end

    // port states
    mgr_d.port_state[primary]   = mgr_d.mark[primary] ? PORT_BLOCKING : PORT_FORWARDING;
    mgr_d.port_state[secondary] = secondary_blocks ? PORT_BLOCKING : PORT_FORWARDING;

    // A port that is down shows Blocking, which it keeps in the cycle its link comes back.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (!link_i[p]) begin
        mgr_d.port_state[p] = PORT_BLOCKING;
      end
    end

    // A returned port opens its window and waits for its neighbour to show our current sequence
    // when it first forwards. This is kept apart from the mark, because a mark can be set and
    // cleared in one cycle (both ports up together, or the primary up while the secondary
    // blocks), and a secondary whose mark the ring state cleared forwards only later.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (mgr_d.returning[p] && mgr_d.port_state[p] == PORT_FORWARDING) begin
        mgr_d.returning[p] = 1'b0;
        mgr_d.window[p] = 1'b1;
        mgr_d.return_window[p] = 1'b1;
        mgr_d.wait_start[p] = 1'b1;
        wait_seq_d[p] = mgr_d.topo_seq;
      end
    end

    // Two lost frames in one round give two counts in consecutive cycles.
    mgr_d.events[RCNT_TEST_LOST] = (mgr_q.end_lost_owed || (mgr_q.end_count
                                                            && mgr_q.end_lost != '0));
    mgr_d.end_lost_owed = mgr_q.end_count && (mgr_q.end_lost == '1);

    if (!enable_i) begin
      mgr_d = MgrReset;
      mgr_d.port_state[primary] = PORT_FORWARDING;
      mgr_d.port_state[secondary] = PORT_BLOCKING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mgr_q      <= MgrReset;
      wait_seq_q <= '0;
    end else begin
      mgr_q      <= mgr_d;
      wait_seq_q <= wait_seq_d;
    end
  end

  // outputs
  assign tx_valid_o = mgr_q.tx_valid;
  assign tx_o = mgr_q.tx;
  assign state_o = mgr_q.port_state;
  assign flush_o = mgr_q.flush;
  assign window_open_o = mgr_q.window;
  assign wait_start_o = mgr_q.wait_start;
  assign wait_seq_o = wait_seq_q;
  assign events_o = mgr_q.events;
  assign irq_o = mgr_q.irq;

  assign status_o.state = enable_i ? mgr_q.ring : RING_DISABLED;
  assign status_o.hold = 1'b0;
  assign status_o.other_manager = other;
  assign status_o.one_way = (mgr_q.ring == RING_LOSS) && mgr_q.one_way;
  assign status_o.held = mgr_q.mark;
  assign status_o.silent = '0;
  assign status_o.test_seq = mgr_q.test_seq;
  assign status_o.topo_seq = mgr_q.topo_seq;
  assign status_o.miss_shared = mgr_q.miss_shared;
  assign status_o.miss_dir = mgr_q.miss_dir;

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

  // Report sequences compared directly against the state of the decision cycle, as a reference
  // for the compares that the receive stage makes a cycle early.
  ring_seq_t check_seq_q;
  logic      check_indicated_q;
  logic      check_behind;
  logic      check_ahead;
  logic      check_before_locate;
  logic      check_in_round;
  logic      check_known;
  logic      check_located;
  logic      check_older;

  assign check_behind = seq_newer(mgr_q.test_seq, check_seq_q);
  assign check_ahead = seq_newer(check_seq_q, mgr_q.test_seq);
  assign check_before_locate = seq_newer(mgr_q.locate_round, check_seq_q);
  assign check_in_round = report_live && !in_unknown && mgr_q.round_open && !check_behind;
  assign check_known = (link_i != '1) || check_indicated_q || check_in_round;
  assign check_located = mgr_q.locate_seen && !check_before_locate && !check_ahead;
  assign check_older = seq_newer(mgr_q.close_round, check_seq_q) && (mgr_q.close_age != AgeMax);

  logic both_forward;
  logic blocks_expected;
  logic topo_waits;
  logic topo_stays;
  logic repeat_due;
  logic secondary_up_blocking;
  logic secondary_held_anyway;
  logic primary_free;
  logic secondary_free;

  assign both_forward = (state_o == {PORT_FORWARDING, PORT_FORWARDING});
  assign topo_waits = mgr_q.topo_pend != '0 || (mgr_q.tx_valid && mgr_q.tx.kind == RING_TOPO);
  assign topo_stays = enable_i && link_i != '0 && (mgr_q.topo_pend != '0
      || (mgr_q.tx_valid && mgr_q.tx.kind == RING_TOPO && !tx_ready_i));
  assign repeat_due = enable_i && repeat_expire && mgr_q.topo_left != '0;
  assign secondary_up_blocking = link_i[secondary] && mgr_d.port_state[secondary] == PORT_BLOCKING;
  assign secondary_held_anyway = mgr_d.ring != RING_OPEN || mgr_d.closing || other_next;
  assign primary_free = down_edge[primary] || secondary_up_blocking || (round_end && check_known);
  assign secondary_free = down_edge[secondary] || secondary_held_anyway
      || (round_end && check_known);

  // terms of the cycle before
  logic        enabled_q;
  logic        offered_q;
  logic        both_seen_q;
  ring_seq_t   test_seq_q;
  ring_state_e ring_q;
  ports_t      mark_q;
  ports_t      up_edge_q;
  logic        opener_q;
  logic        primary_free_q;
  logic        secondary_free_q;
  logic        quiet_end_q;
  logic        ports_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      offered_q <= 1'b0;
      both_seen_q <= 1'b0;
      test_seq_q <= '0;
      ring_q <= RING_CLOSED;
      mark_q <= '0;
      up_edge_q <= '0;
      opener_q <= 1'b0;
      primary_free_q <= 1'b0;
      secondary_free_q <= 1'b0;
      quiet_end_q <= 1'b0;
      ports_up_q <= 1'b0;
      check_seq_q <= '0;
      check_indicated_q <= 1'b0;
    end else begin
      enabled_q <= enable_i;
      offered_q <= tx_valid_o;
      both_seen_q <= enable_i && (both_seen_q || both_back);
      test_seq_q <= mgr_q.test_seq;
      ring_q <= mgr_q.ring;
      mark_q <= mgr_q.mark;
      up_edge_q <= enable_i ? up_edge : '0;
      opener_q <= (mgr_q.ring == RING_LOSS) ? ind_one : indication;
      primary_free_q <= primary_free;
      secondary_free_q <= secondary_free;
      quiet_end_q <= both_back && !announce;
      ports_up_q <= (link_i == '1);
      if (rx_valid_i) begin
        check_seq_q <= rx_i.seq;
      end
      if (!enable_i || round_start) begin
        check_indicated_q <= 1'b0;
      end else if (check_in_round) begin
        check_indicated_q <= 1'b1;
      end
    end
  end

  // The port states follow a swap one cycle after the enable, and the register file blocks both
  // ring ports in that cycle.
  logic steady;
  logic test_offered;

  assign steady = enable_i && enabled_q;
  assign blocks_expected = steady && (mgr_q.ring != RING_OPEN || other);
  assign test_offered = tx_valid_o && tx_o.kind == RING_TEST && !offered_q;

  logic loss_entered;
  logic release_fields;
  logic both_wait_current;

  assign both_wait_current = wait_start_o == '1 && wait_seq_o == {NumRingPorts{status_o.topo_seq}};

  assign loss_entered = steady && ring_q == RING_CLOSED && mgr_q.ring == RING_LOSS;
  assign release_fields = mgr_q.topo_release && mgr_q.topo_field == test_seq_q;

  // frames offered
  `LRS_ASSERT(TxStable,
              tx_valid_o && !tx_ready_i && enable_i |=> !enable_i || (tx_valid_o && $stable(tx_o)),
              clk_i, rst_ni)
  `LRS_ASSERT(TxKind, tx_valid_o |-> tx_o.kind inside {RING_TEST, RING_TOPO}, clk_i, rst_ni)
  `LRS_ASSERT(TxMask, tx_valid_o |-> tx_o.mask != '0, clk_i, rst_ni)
  `LRS_ASSERT(RestartFlagLoaded, test_offered |-> tx_o.flags[FlagRestart] == mgr_q.restart, clk_i,
              rst_ni)
  `LRS_ASSERT(LocateInLoss, test_offered && ring_q == RING_LOSS |-> tx_o.flags[FlagLocate], clk_i,
              rst_ni)
  `LRS_ASSERT(
      LocateOnUrgentClosed,
      test_offered && ring_q == RING_CLOSED |-> tx_o.flags[FlagLocate] == tx_o.flags[FlagUrgent],
      clk_i, rst_ni)
  `LRS_ASSERT(
      NoLocateOnNormalOpen,
      test_offered && ring_q == RING_OPEN && !tx_o.flags[FlagUrgent] |-> !tx_o.flags[FlagLocate],
      clk_i, rst_ni)

  // port states
  `LRS_ASSERT(ClosedBlocksOne, enable_i && mgr_q.ring != RING_OPEN |-> !both_forward, clk_i, rst_ni)
  `LRS_ASSERT(SecondaryBlocks, blocks_expected |-> state_o[secondary] == PORT_BLOCKING, clk_i,
              rst_ni)
  `LRS_ASSERT(SecondaryForwardsOnIndication,
              steady && ring_q != RING_OPEN && state_o[secondary] == PORT_FORWARDING |-> opener_q,
              clk_i, rst_ni)
  `LRS_ASSERT(PrimaryMarkClears,
              steady && mark_q[primary] && !mgr_q.mark[primary] |-> primary_free_q, clk_i, rst_ni)
  `LRS_ASSERT(SecondaryMarkClears,
              steady && mark_q[secondary] && !mgr_q.mark[secondary] |-> secondary_free_q, clk_i,
              rst_ni)

  // ring state
  `LRS_ASSERT(OpenClosedOnIndication,
              enable_i && open_now && mgr_q.ring == RING_CLOSED |-> indication, clk_i, rst_ni)
  `LRS_ASSERT(OpenLossOnEnd, enable_i && open_now && mgr_q.ring == RING_LOSS |-> ind_one, clk_i,
              rst_ni)
  `LRS_ASSERT(OpenOneWayOnTwoEnds,
              enable_i && open_now && status_o.one_way && !shared_hit |-> ind_two, clk_i, rst_ni)
  `LRS_ASSERT(ReleaseOnIndication, enable_i && release_now |-> check_known && none_back, clk_i,
              rst_ni)
  `LRS_ASSERT(ReleaseFields, enable_i && release_now |=> !enable_i || release_fields, clk_i, rst_ni)
  `LRS_ASSERT(LossEntered, loss_entered |-> events_o[RCNT_LOSS] && irq_o.test_loss, clk_i, rst_ni)
  `LRS_ASSERT(LossCountedOnEntry, steady && events_o[RCNT_LOSS] |-> loss_entered, clk_i, rst_ni)
  `LRS_ASSERT(LossEndsQuietly,
              steady && ring_q == RING_LOSS && mgr_q.ring == RING_CLOSED |-> quiet_end_q, clk_i,
              rst_ni)
  `LRS_ASSERT(LossEndsWithPortsUp,
              steady && ring_q == RING_LOSS && mgr_q.ring == RING_CLOSED |-> ports_up_q, clk_i,
              rst_ni)
  `LRS_ASSERT(OneWayOnlyInLoss, enable_i && status_o.one_way |-> status_o.state == RING_LOSS,
              clk_i, rst_ni)
  `LRS_ASSERT(OneAnnounce, $onehot0({open_now, close_now, probe_close, release_now}), clk_i, rst_ni)
  `LRS_ASSERT(ReportKeepsOpen,
              report_live && mgr_q.ring == RING_OPEN |-> !closing_now && !close_now, clk_i, rst_ni)
  `LRS_ASSERT(CloseAfterBlock, enable_i && close_now |-> state_o[secondary] == PORT_BLOCKING,
              clk_i, rst_ni)

  // staleness against the direct compares
  `LRS_ASSERT(
      RestartReportLocated,
      enable_i && rx_down && mgr_q.restart |-> report_live == (!in_unknown && check_located),
      clk_i, rst_ni)
  `LRS_ASSERT(
      ReportStaleByCloseRound,
      enable_i && rx_down && !mgr_q.restart |-> report_stale == (!in_unknown && check_older),
      clk_i, rst_ni)
  `LRS_ASSERT(
      UnknownReportNoIndication,
      enable_i && rx_down && in_unknown && !mgr_q.indicated |=> !enable_i || !mgr_q.indicated,
      clk_i, rst_ni)
  `LRS_ASSERT(IndicatedInRound,
              enable_i && mgr_q.round_open |-> mgr_q.indicated == check_indicated_q, clk_i, rst_ni)
  `LRS_ASSERT(RestartUntilBothBack, enable_i && !both_seen_q |-> mgr_q.restart, clk_i, rst_ni)
  `LRS_ASSERT(
      RestartCloseRound,
      enable_i && !both_seen_q && both_back |=> !enable_i || mgr_q.close_round == test_seq_q,
      clk_i, rst_ni)

  // windows, repeats and counts
  `LRS_ASSERT(WindowWithFlushOrWait,
              (window_open_o & ~mgr_q.return_window) != '0 |-> flush_o || $past(topo_waits), clk_i,
              rst_ni)
  `LRS_ASSERT(WaitWithWindow, (wait_start_o & ~window_open_o) == '0, clk_i, rst_ni)
  `LRS_ASSERT(AnnounceWaits, enable_i && announce |=> both_wait_current, clk_i, rst_ni)
  `LRS_ASSERT(RepeatWaitsForSequence, repeat_due |=> both_wait_current, clk_i, rst_ni)
  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_return_window
    `LRS_ASSERT(ReturnWindowOnMarkCleared,
                steady && (mark_q[p] || up_edge_q[p]) && !mgr_q.mark[p]
                && state_o[p] == PORT_FORWARDING |-> mgr_q.return_window[p],
                clk_i, rst_ni)
    `LRS_ASSERT(ReturnWindowOnFirstForward,
                steady && mgr_q.return_window[p] |-> state_o[p] == PORT_FORWARDING
                && $past(state_o[p]) != PORT_FORWARDING,
                clk_i, rst_ni)
    `LRS_ASSERT(ReturnWaitsForSequence,
                mgr_q.return_window[p] |-> window_open_o[p] && wait_start_o[p]
                && wait_seq_o[p] == status_o.topo_seq,
                clk_i, rst_ni)
  end
  `LRS_ASSERT(WindowWhileTopoWaits, topo_stays |=> !enable_i || window_open_o == '1, clk_i, rst_ni)
  `LRS_ASSERT(AnnounceFlushes, enable_i && announce |=> flush_o && window_open_o == '1, clk_i,
              rst_ni)
  `LRS_ASSERT(RepeatFlushes, repeat_due |=> flush_o && window_open_o == '1, clk_i, rst_ni)
  `LRS_ASSERT(RepeatWaits, repeat_due && link_i != '0 |=> topo_waits, clk_i, rst_ni)
  `LRS_ASSERT(AgeBounded, mgr_q.close_age <= AgeMax, clk_i, rst_ni)
  `LRS_ASSERT(LostOwedOnce, mgr_q.end_lost_owed |-> !mgr_q.end_count, clk_i, rst_ni)
  `LRS_ASSERT(CountApartFromReturn, !(mgr_q.end_count && test_return), clk_i, rst_ni)
  `LRS_ASSERT(CopyLostOnlyAfterLongHold,
              copy_lost |-> offer_held_us_q >= 3 * 32'(cfg_i.spacing_us), clk_i, rst_ni)
  `LRS_ASSERT(RepeatTimed, enable_i && mgr_q.topo_left != '0 |-> repeat_running || repeat_expire,
              clk_i, rst_ni)
  `LRS_ASSERT(AnsweredUpAsksNothing,
              rx_up && report_up_answered && !mgr_q.probe_want |=> !enable_i || !mgr_q.probe_want,
              clk_i, rst_ni)
  `LRS_ASSERT(ClosingWithdrawsProbe,
              enable_i && (close_now || probe_close) |=> !enable_i || !mgr_q.probe_want, clk_i,
              rst_ni)
  `LRS_ASSERT_KNOWN(OutputsKnown, {tx_valid_o, flush_o, window_open_o, events_o, irq_o, state_o},
                    clk_i, rst_ni)
`endif

endmodule
