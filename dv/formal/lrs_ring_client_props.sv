// Ring client properties, bound into lrs_ring_client
//
// A shadow of the client keeps, from the rules of the interface specification, the sequences
// seen and the ring state, whether a test frame has arrived since the enable, the ports held with
// the sequences noted at their return and the test rounds seen since, and per port the link-down
// and link-up copies that have fallen due and not yet gone to the generator, with whether the
// link-down copies carry the unknown flag. Like the client, it acts on a received frame one cycle
// after the frame is presented. The properties compare the client's outputs with the shadow, and
// three state the closing-round rule of a release and the notes of a restart frame directly.
module lrs_ring_client_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
#(
    parameter int unsigned AgeW = $clog2(StaleAgeRounds) + 1
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       enable_i,
    input ring_cfg_t                                  cfg_i,
    input logic                                       tick_us_i,
    input logic         [NumRingPorts-1:0]            link_i,
    input logic         [NumRingPorts-1:0]            rx_busy_i,
    input logic                                       rx_valid_i,
    input logic                                       rx_port_i,
    input logic                                       rx_own_i,
    input ring_fields_t                               rx_i,
    input logic                                       tx_valid_o,
    input logic                                       tx_ready_i,
    // A link-down copy with the unknown flag stays loaded but is not offered while a frame
    // arrives on its port.
    input logic                                       tx_loaded_q,
    input ring_tx_req_t                               tx_o,
    input port_state_e  [NumRingPorts-1:0]            state_o,
    input logic                                       flush_o,
    input logic         [NumRingPorts-1:0]            window_open_o,
    input logic         [NumRingPorts-1:0]            wait_start_o,
    input ring_seq_t    [NumRingPorts-1:0]            wait_seq_o,
    input logic                                       wait_clear_o,
    input ring_status_t                               status_o,
    // client state, read by the induction lemmas and the restart note check
    input logic         [NumRingPorts-1:0]            link_q,
    input logic                                       test_seen_q,
    input ring_seq_t    [NumRingPorts-1:0]            noted_test_q,
    input ring_seq_t    [NumRingPorts-1:0]            noted_topo_q,
    input logic         [NumRingPorts-1:0][3:0]       down_left_q,
    input logic         [NumRingPorts-1:0][1:0]       down_pend_q,
    input ring_seq_t    [NumRingPorts-1:0]            down_test_q,
    input ring_seq_t    [NumRingPorts-1:0]            down_topo_q,
    input logic         [NumRingPorts-1:0]            down_unknown_q,
    input logic         [NumRingPorts-1:0][15:0]      down_count_q,
    input logic         [NumRingPorts-1:0]            down_expire_q,
    input logic         [NumRingPorts-1:0][AgeW-1:0]  held_age_q,
    input logic         [NumRingPorts-1:0][1:0]       up_pend_q,
    input logic         [NumRingPorts-1:0][15:0]      up_count_q,
    input logic         [NumRingPorts-1:0]            up_expire_q
);

  typedef logic [NumRingPorts-1:0] ports_t;
  typedef logic [15:0] ticks_t;
  typedef logic [AgeW-1:0] age_t;

  localparam age_t AgeMax = age_t'(StaleAgeRounds);

  // frame as the client registers it
  logic f_valid_q, f_port_q, f_own_q;
  ring_fields_t f_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
      f_port_q  <= 1'b0;
      f_own_q   <= 1'b0;
      f_q       <= '0;
    end else begin
      f_valid_q <= rx_valid_i && enable_i;
      if (rx_valid_i) begin
        f_port_q <= rx_port_i;
        f_own_q  <= rx_own_i;
        f_q      <= rx_i;
      end
    end
  end

  // received frame decoded
  logic f_test, f_first, f_later, f_topo, f_down, f_change, f_open, f_restart, f_closed, f_newer;
  logic f_locate, f_moves, f_again;
  ring_seq_t f_change_seq;

  // shadow state
  ports_t s_link_q, s_held_q;
  logic s_test_seen_q, s_test_seen_d, s_open_q, s_open_d;
  ring_seq_t s_seen_test_q, s_seen_topo_q;
  ring_seq_t [NumRingPorts-1:0] s_noted_test_q, s_noted_topo_q;
  age_t [NumRingPorts-1:0] s_age_q, s_age_d;
  ports_t s_link_d, s_held_d;
  ring_seq_t s_seen_test_d, s_seen_topo_d;
  ring_seq_t [NumRingPorts-1:0] s_noted_test_d, s_noted_topo_d;

  // link-down copies owed per failed port, and their schedule
  logic [NumRingPorts-1:0][2:0] owed_q, owed_d, owed_eff;
  ports_t defer_q, defer_d, held_back_q, held_back_d;
  logic [NumRingPorts-1:0][3:0] left_q, left_d;
  ticks_t [NumRingPorts-1:0] ticks_q, ticks_d;
  ports_t timing_q, timing_d, due_next_q, due_next_d;
  ring_seq_t [NumRingPorts-1:0] s_down_test_q, s_down_topo_q, s_down_test_d, s_down_topo_d;
  // The sequences a copy that was offered and then held back may go out with: those it was
  // offered with, or those a later restart frame gave the series.
  ring_seq_t [NumRingPorts-1:0] s_alt_test_q, s_alt_topo_q, s_alt_test_d, s_alt_topo_d;
  ports_t s_unknown_q, s_unknown_d, answer_now;

  // link-up copies owed per held port, and their schedule
  logic [NumRingPorts-1:0][2:0] up_owed_q, up_owed_d, up_owed_eff;
  ports_t up_defer_q, up_defer_d;
  ticks_t [NumRingPorts-1:0] up_ticks_q, up_ticks_d;
  ports_t up_timing_q, up_timing_d, up_due_next_q, up_due_next_d;
  ports_t up_offered, up_loaded, up_taken, up_cleared;

  function automatic logic [2:0] owe_one(logic [2:0] owed, logic offered);
    return (owed + 1'b1 > 3'd3 + 3'(offered)) ? owed : owed + 1'b1;
  endfunction

  // A flagged copy waits for a frame on its port until that frame has acted, two cycles after
  // rx_busy_i falls, because the frame may be the first test frame.
  ports_t busy_q, busy_late_q, busy_any;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      busy_late_q <= '0;
    end else begin
      busy_q <= rx_busy_i;
      busy_late_q <= busy_q;
    end
  end
  assign busy_any = rx_busy_i | busy_q | busy_late_q;

  ports_t down_edge, up_edge, release_now, closing_bad, restart_bad, stop_now, due_now, offered, loaded, taken;
  ports_t holding_back;
  ticks_t spacing;

  assign spacing = (cfg_i.spacing_us == '0) ? ticks_t'(1) : cfg_i.spacing_us;

  always_comb begin
    f_test = f_valid_q && !f_own_q && f_q.kind == RING_TEST;
    f_first = f_test && !s_test_seen_q;
    f_later = f_test && s_test_seen_q;
    f_topo = f_valid_q && !f_own_q && f_q.kind == RING_TOPO;
    f_down = f_valid_q && !f_own_q && f_q.kind == RING_LINK_DOWN;
    f_change = f_topo || (f_later && seq_newer(f_q.topo_seq, s_seen_topo_q));
    f_change_seq = f_topo ? f_q.seq : f_q.topo_seq;
    f_open = f_q.flags[FlagOpen];
    f_restart = f_test && f_q.flags[FlagRestart];
    f_again = f_restart && s_test_seen_q && f_q.seq == s_seen_test_q;
    f_locate = f_test && f_q.flags[FlagLocate];
    f_closed = (f_later || (f_topo && !f_q.flags[FlagRelease])) && !f_open;
    f_moves = (f_restart || f_first) && f_q.topo_seq != s_seen_topo_q;
    f_newer = f_later && seq_newer(f_q.seq, s_seen_test_q);
    down_edge = s_link_q & ~link_i;
    up_edge = ~s_link_q & link_i;
    for (int p = 0; p < NumRingPorts; p++) begin
      offered[p] = tx_valid_o && tx_o.kind == RING_LINK_DOWN && tx_o.port == 8'(p);
      loaded[p] = tx_loaded_q && tx_o.kind == RING_LINK_DOWN && tx_o.port == 8'(p);
      taken[p] = offered[p] && tx_ready_i;
      holding_back[p] = loaded[p] && tx_o.flags[FlagUnknown] && !taken[p] && rx_busy_i[p];
      up_offered[p] = tx_valid_o && tx_o.kind == RING_LINK_UP && tx_o.port == 8'(p);
      up_taken[p] = up_offered[p] && tx_ready_i;
      up_loaded[p] = tx_loaded_q && tx_o.kind == RING_LINK_UP && tx_o.port == 8'(p);
    end
  end

  always_comb begin
    s_link_d = link_i;
    s_held_d = s_held_q;
    s_test_seen_d = s_test_seen_q;
    s_open_d = s_open_q;
    s_seen_test_d = s_seen_test_q;
    s_seen_topo_d = s_seen_topo_q;
    s_noted_test_d = s_noted_test_q;
    s_noted_topo_d = s_noted_topo_q;
    s_age_d = s_age_q;
    // While a copy with the unknown flag waits for its port, which is up or receives a frame, the
    // specification leaves the cycle in which it is dropped or held back to the design (only the
    // take is ruled), so the shadow takes the client's count then.
    for (int p = 0; p < NumRingPorts; p++) begin
      owed_eff[p] = defer_q[p] ? 3'(down_pend_q[p]) + 3'(loaded[p]) : owed_q[p];
    end
    owed_d = owed_eff;
    left_d = left_q;
    ticks_d = ticks_q;
    timing_d = timing_q;
    due_next_d = '0;
    s_down_test_d = s_down_test_q;
    s_down_topo_d = s_down_topo_q;
    s_alt_test_d = s_alt_test_q;
    s_alt_topo_d = s_alt_topo_q;
    s_unknown_d = s_unknown_q;
    // A link-up copy left loaded for a port that is no longer held may be withdrawn, which the
    // specification does not rule, so the shadow takes the client's count then.
    for (int p = 0; p < NumRingPorts; p++) begin
      up_owed_eff[p] = up_defer_q[p] ? 3'(up_pend_q[p]) + 3'(up_loaded[p]) : up_owed_q[p];
    end
    up_owed_d = up_owed_eff;
    up_ticks_d = up_ticks_q;
    up_timing_d = up_timing_q;
    up_due_next_d = '0;
    up_cleared = '0;

    // latest sequences seen
    if (f_newer) begin
      s_seen_test_d = f_q.seq;
    end
    if (f_change && seq_newer(f_change_seq, s_seen_topo_q)) begin
      s_seen_topo_d = f_change_seq;
      s_open_d = f_open;
    end

    // Release rules, and link-down reports stopped by a newer open change. A frame marked closed
    // releases when its closing round (bytes 22 and 23) is newer than the test sequence noted for
    // the port, a test frame whether or not it acts as a change, and a port held for 16,384 test
    // rounds is freed by any such frame or release. Before the first test frame a change releases
    // and stops nothing, and a restart frame releases nothing.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (f_newer && s_held_q[p] && s_age_q[p] != AgeMax) begin
        s_age_d[p] = s_age_q[p] + 1'b1;
      end
      release_now[p] = s_held_q[p] && s_test_seen_q && !f_restart
          && ((f_closed && (seq_newer(f_q.close_seq, s_noted_test_q[p]) || s_age_q[p] == AgeMax))
          || (f_topo && f_q.flags[FlagRelease]
          && (seq_newer(f_q.topo_seq, s_noted_test_q[p]) || s_age_q[p] == AgeMax)));
      closing_bad[p] = enable_i && link_i[p] && s_held_q[p] && f_closed
          && !seq_newer(f_q.close_seq, s_noted_test_q[p]) && s_age_q[p] != AgeMax;
      restart_bad[p] = enable_i && link_i[p] && s_held_q[p] && f_restart;
      stop_now[p] = f_change && f_open && s_test_seen_q
          && (left_q[p] != '0 || owed_eff[p] > 3'(offered[p]))
          && seq_newer(f_change_seq, s_down_topo_q[p]);
      if (release_now[p]) begin
        s_held_d[p] = 1'b0;
        up_cleared[p] = 1'b1;
      end
    end

    // Restart frame, and the first test frame after the enable. Held ports note the test
    // sequence one less, or the sequence itself for a restart frame whose round the client has
    // already taken. A restart frame leaves the copy already offered as it is, while the first
    // test frame also converts an offered copy with the unknown flag, which goes out again if it
    // is held back.
    if (f_restart || f_first) begin
      s_seen_test_d = f_q.seq;
      s_seen_topo_d = f_q.topo_seq;
      for (int p = 0; p < NumRingPorts; p++) begin
        if (s_held_d[p]) begin
          s_noted_test_d[p] = f_again ? f_q.seq : f_q.seq - 1'b1;
          s_noted_topo_d[p] = f_q.topo_seq;
          s_age_d[p] = '0;
        end
        if (!stop_now[p] && (left_q[p] != '0 || owed_eff[p] > 3'(offered[p])
            || (f_first && offered[p] && tx_o.flags[FlagUnknown]))) begin
          s_down_test_d[p] = f_q.seq - 1'b1;
          s_down_topo_d[p] = f_q.topo_seq;
        end
        if ((!(f_change && f_open && seq_newer(f_change_seq, down_topo_q[p]))
            || held_back_q[p] || holding_back[p]) && (left_q[p] != '0
            || owed_eff[p] > 3'(loaded[p]) || (loaded[p] && tx_o.flags[FlagUnknown]))) begin
          s_alt_test_d[p] = f_q.seq - 1'b1;
          s_alt_topo_d[p] = f_q.topo_seq;
        end
      end
    end
    if (f_first) begin
      s_test_seen_d = 1'b1;
      s_unknown_d = '0;
    end

    // Each copy falls due on the S-th tick after the one before it (the first at the failure),
    // counting ticks from the cycle after. Copies wait behind the offered one, three at most.
    for (int p = 0; p < NumRingPorts; p++) begin
      due_now[p] = due_next_q[p] && left_q[p] != '0 && !stop_now[p] && !down_edge[p];
      if (timing_q[p] && tick_us_i) begin
        ticks_d[p] = ticks_q[p] + 1'b1;
        if (ticks_d[p] == spacing) begin
          timing_d[p] = 1'b0;
          due_next_d[p] = 1'b1;
        end
      end
      if (stop_now[p]) begin
        left_d[p] = '0;
        owed_d[p] = 3'(offered[p] && !taken[p]);
        timing_d[p] = 1'b0;
        due_next_d[p] = 1'b0;
      end else if (due_now[p]) begin
        owed_d[p] = ((owed_eff[p] + 1'b1 > 3'd3 + 3'(loaded[p])) ? owed_eff[p]
            : owed_eff[p] + 1'b1) - 3'(taken[p]);
        left_d[p] = left_q[p] - 1'b1;
        if (left_d[p] != '0) begin
          timing_d[p] = 1'b1;
          ticks_d[p] = '0;
          due_next_d[p] = 1'b0;
        end
      end else begin
        owed_d[p] = owed_eff[p] - 3'(taken[p]);
      end
    end

    // Link-up copies fall due at the return and on every S-th tick after the one before while the
    // port is held, and one more when the other ring port fails.
    for (int p = 0; p < NumRingPorts; p++) begin
      if (up_timing_q[p] && tick_us_i) begin
        up_ticks_d[p] = up_ticks_q[p] + 1'b1;
        if (up_ticks_d[p] == spacing) begin
          up_timing_d[p] = 1'b0;
          up_due_next_d[p] = 1'b1;
        end
      end
      if (up_cleared[p]) begin
        up_owed_d[p] = 3'(up_offered[p]);
        up_timing_d[p] = 1'b0;
        up_due_next_d[p] = 1'b0;
      end
    end

    // own ports
    for (int p = 0; p < NumRingPorts; p++) begin
      if (down_edge[p]) begin
        up_cleared[p] = 1'b1;
        up_owed_d[p] = 3'(up_offered[p]);
        up_timing_d[p] = 1'b0;
        up_due_next_d[p] = 1'b0;
        if (s_held_d[1-p]) begin
          up_owed_d[1-p] = owe_one(up_owed_d[1-p], up_offered[1-p]);
        end
        s_held_d[p] = 1'b0;
        s_down_test_d[p] = s_seen_test_d;
        s_down_topo_d[p] = s_seen_topo_d;
        s_alt_test_d[p] = s_seen_test_d;
        s_alt_topo_d[p] = s_seen_topo_d;
        s_unknown_d[p] = !s_test_seen_d;
        owed_d[p] = 3'(offered[p] && !taken[p]) + 3'(link_i[1-p]);
        left_d[p] = (link_i[1-p] && cfg_i.repeats > 4'd1) ? cfg_i.repeats - 1'b1 : '0;
        timing_d[p] = left_d[p] != '0;
        ticks_d[p] = '0;
        due_next_d[p] = 1'b0;
      end
    end
    // A locate frame from another station on the ring port that is up starts a new series of R
    // reports for the other port when that one is Disabled, also when it fails in this cycle,
    // with the frame's sequences and without the unknown flag. The copy already offered is still
    // taken, and a loaded one held back by its port's receive is dropped.
    for (int p = 0; p < NumRingPorts; p++) begin
      answer_now[p] = f_locate && f_port_q == !p && !link_i[p] && link_i[1-p];
      if (answer_now[p]) begin
        s_down_test_d[p] = f_q.seq;
        s_down_topo_d[p] = f_q.topo_seq;
        s_alt_test_d[p] = f_q.seq;
        s_alt_topo_d[p] = f_q.topo_seq;
        s_unknown_d[p] = 1'b0;
        owed_d[p] = 3'(offered[p] && !taken[p]) + 3'd1;
        left_d[p] = (cfg_i.repeats > 4'd1) ? cfg_i.repeats - 1'b1 : '0;
        timing_d[p] = left_d[p] != '0;
        ticks_d[p] = '0;
        due_next_d[p] = 1'b0;
      end
    end

    for (int p = 0; p < NumRingPorts; p++) begin
      if (up_edge[p]) begin
        up_owed_d[p] = owe_one(up_owed_d[p], up_offered[p]);
        up_timing_d[p] = 1'b1;
        up_ticks_d[p] = '0;
        up_due_next_d[p] = 1'b0;
        s_held_d[p] = 1'b1;
        s_noted_test_d[p] = s_seen_test_d;
        s_noted_topo_d[p] = s_seen_topo_d;
        s_age_d[p] = '0;
      end
      if (up_due_next_q[p] && s_held_d[p] && !up_cleared[p] && !up_edge[p]) begin
        up_owed_d[p] = owe_one(up_owed_d[p], up_offered[p]);
        up_timing_d[p] = 1'b1;
        up_ticks_d[p] = '0;
        up_due_next_d[p] = 1'b0;
      end
      up_owed_d[p] = up_owed_d[p] - 3'(up_taken[p]);

      // copies that fall due while the other port is down are dropped
      if (!link_i[1-p]) begin
        owed_d[p] = 3'(offered[p] && !taken[p]);
      end

      // A loaded copy keeps the unknown flag it was loaded with after the first test frame has
      // cleared it for the series, and it is dropped once its port is up and receives nothing.
      if (link_i[p] && !rx_busy_i[p] && loaded[p] && tx_o.flags[FlagUnknown] && !taken[p]
          && owed_d[p] != '0) begin
        owed_d[p] = owed_d[p] - 1'b1;
      end
      if (link_i == '0) begin
        up_owed_d[p] = 3'(up_offered[p] && !up_taken[p]);
      end
    end

    // A flagged copy held back by a frame on its port goes back to wait, and the series keeps
    // the mark until it has no copy waiting.
    for (int p = 0; p < NumRingPorts; p++) begin
      held_back_d[p] = enable_i && !down_edge[p] && !answer_now[p]
          && ((held_back_q[p] && !offered[p] && (down_pend_q[p] != '0 || loaded[p]))
          || holding_back[p]);
      up_defer_d[p] = enable_i && up_loaded[p] && !up_taken[p] && !s_held_d[p];
      defer_d[p] = enable_i && (held_back_d[p]
          || ((s_unknown_d[p] || (loaded[p] && tx_o.flags[FlagUnknown] && !taken[p]))
          && (link_i[p] || busy_any[p])));
    end

    // a disabled client starts again from its reset state
    if (!enable_i) begin
      s_link_d = '1;
      s_held_d = '0;
      s_test_seen_d = 1'b0;
      s_open_d = 1'b0;
      s_seen_test_d = '0;
      s_seen_topo_d = '0;
      s_noted_test_d = '0;
      s_noted_topo_d = '0;
      s_age_d = '0;
      owed_d = '0;
      left_d = '0;
      ticks_d = '0;
      timing_d = '0;
      due_next_d = '0;
      s_down_test_d = '0;
      s_down_topo_d = '0;
      s_alt_test_d = '0;
      s_alt_topo_d = '0;
      s_unknown_d = '0;
      up_owed_d = '0;
      up_ticks_d = '0;
      up_timing_d = '0;
      up_due_next_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_link_q <= '1;
      s_held_q <= '0;
      s_test_seen_q <= 1'b0;
      s_open_q <= 1'b0;
      s_seen_test_q <= '0;
      s_seen_topo_q <= '0;
      s_noted_test_q <= '0;
      s_noted_topo_q <= '0;
      s_age_q <= '0;
      owed_q <= '0;
      defer_q <= '0;
      held_back_q <= '0;
      left_q <= '0;
      ticks_q <= '0;
      timing_q <= '0;
      due_next_q <= '0;
      s_down_test_q <= '0;
      s_down_topo_q <= '0;
      s_alt_test_q <= '0;
      s_alt_topo_q <= '0;
      s_unknown_q <= '0;
      up_owed_q <= '0;
      up_defer_q <= '0;
      up_ticks_q <= '0;
      up_timing_q <= '0;
      up_due_next_q <= '0;
    end else begin
      s_link_q <= s_link_d;
      s_held_q <= s_held_d;
      s_test_seen_q <= s_test_seen_d;
      s_open_q <= s_open_d;
      s_seen_test_q <= s_seen_test_d;
      s_seen_topo_q <= s_seen_topo_d;
      s_noted_test_q <= s_noted_test_d;
      s_noted_topo_q <= s_noted_topo_d;
      s_age_q <= s_age_d;
      owed_q <= owed_d;
      defer_q <= defer_d;
      held_back_q <= held_back_d;
      left_q <= left_d;
      ticks_q <= ticks_d;
      timing_q <= timing_d;
      due_next_q <= due_next_d;
      s_down_test_q <= s_down_test_d;
      s_down_topo_q <= s_down_topo_d;
      s_alt_test_q <= s_alt_test_d;
      s_alt_topo_q <= s_alt_topo_d;
      s_unknown_q <= s_unknown_d;
      up_owed_q <= up_owed_d;
      up_defer_q <= up_defer_d;
      up_ticks_q <= up_ticks_d;
      up_timing_q <= up_timing_d;
      up_due_next_q <= up_due_next_d;
    end
  end

  // Flush, windows and waits expected from the frame and links of the cycle before. A first or
  // restart test frame that moves the sequence flushes and opens a window as a change does, and a
  // released port opens its own window and waits for the latest sequence seen.
  logic flush_due_q, clear_due_q;
  logic [NumRingPorts-1:0] window_due_q, closing_bad_q, restart_bad_q, note_due_q;
  ring_seq_t [NumRingPorts-1:0] wait_due_q;
  ring_seq_t note_expected_q;
  logic offer_new;
  logic tx_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_due_q <= 1'b0;
      clear_due_q <= 1'b0;
      window_due_q <= '0;
      wait_due_q <= '0;
      closing_bad_q <= '0;
      restart_bad_q <= '0;
      note_due_q <= '0;
      note_expected_q <= '0;
      tx_valid_q <= 1'b0;
    end else begin
      flush_due_q <= enable_i && (f_change || f_moves || f_down || down_edge != '0);
      clear_due_q <= enable_i && f_restart;
      window_due_q <= enable_i ? (((f_change || f_moves) ? ports_t'(1 << !f_port_q) : '0)
          | release_now) : '0;
      for (int p = 0; p < NumRingPorts; p++) begin
        wait_due_q[p] <= release_now[p] ? s_seen_topo_d : f_change_seq;
      end
      closing_bad_q <= closing_bad;
      restart_bad_q <= restart_bad;
      note_due_q <= restart_bad;
      note_expected_q <= f_again ? f_q.seq : f_q.seq - 1'b1;
      tx_valid_q <= tx_valid_o;
    end
  end

  // A request offered in a cycle after one without a request is newly loaded.
  assign offer_new = tx_valid_o && !tx_valid_q;

  // checks
  logic held_forwards, held_unreturned, held_released, seq_wrong, state_wrong, flush_wrong;
  logic window_wrong, wait_wrong, closing_release, restart_release, restart_note_wrong;
  logic [NumRingPorts-1:0] down_early, down_missing, down_fields_wrong, unknown_taken_wrong;
  logic [NumRingPorts-1:0] up_early, up_missing, up_fields_wrong;

  always_comb begin
    held_forwards = 1'b0;
    held_unreturned = 1'b0;
    held_released = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      held_forwards |= s_held_q[p] && state_o[p] == PORT_FORWARDING;
      held_unreturned |= status_o.held[p] && !s_held_q[p];
      held_released |= s_held_q[p] && !status_o.held[p];
      down_early[p] = taken[p] && owed_eff[p] == '0;
      down_fields_wrong[p] = offer_new && offered[p]
          && (((tx_o.seq != s_down_test_q[p] || tx_o.topo_seq != s_down_topo_q[p])
          && (tx_o.seq != s_alt_test_q[p] || tx_o.topo_seq != s_alt_topo_q[p]))
          || tx_o.flags != (s_unknown_q[p] ? 8'(1 << FlagUnknown) : 8'h00));
      unknown_taken_wrong[p] = taken[p] && tx_o.flags[FlagUnknown]
          && (link_i[p] || rx_busy_i[p]);
      up_early[p] = up_taken[p] && up_owed_eff[p] == '0;
      up_fields_wrong[p] = offer_new && up_offered[p]
          && (tx_o.seq != s_noted_test_q[p] || tx_o.topo_seq != s_noted_topo_q[p]);
    end
    seq_wrong = status_o.test_seq != s_seen_test_q || status_o.topo_seq != s_seen_topo_q;
    state_wrong = status_o.state != (s_open_q ? RING_OPEN : RING_CLOSED);
    flush_wrong = flush_o != flush_due_q;
    window_wrong = window_open_o != window_due_q;
    wait_wrong = wait_start_o != window_due_q || wait_clear_o != clear_due_q;
    closing_release = 1'b0;
    restart_release = 1'b0;
    restart_note_wrong = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      wait_wrong |= window_due_q[p] && wait_seq_o[p] != wait_due_q[p];
      closing_release |= closing_bad_q[p] && !status_o.held[p];
      restart_release |= restart_bad_q[p] && !status_o.held[p];
      restart_note_wrong |= note_due_q[p] && noted_test_q[p] != note_expected_q;
    end
  end

  // A copy owed while the generator is free goes out in the next cycle, link-down reports ahead
  // of link-up reports and port 0's ahead of port 1's.
  logic [NumRingPorts-1:0] down_waiting, down_sent_next, up_waiting, up_sent_next, flag_blocked;
  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      down_waiting[p] = enable_i && !tx_loaded_q && link_i[1-p] && owed_d[p] != '0
          && !(s_unknown_d[p] && busy_any[p]) && !defer_d[p];
      flag_blocked[p] = busy_any[p]
          && (s_unknown_q[p] || (loaded[p] && tx_o.flags[FlagUnknown]));
    end
    for (int p = 0; p < NumRingPorts; p++) begin
      up_waiting[p] = enable_i && !tx_loaded_q && link_i != '0 && up_owed_d[p] != '0
          && down_waiting == '0 && defer_d == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_sent_next <= '0;
      up_sent_next <= '0;
    end else begin
      down_sent_next <= down_waiting;
      up_sent_next <= up_waiting;
    end
  end

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      down_missing[p] = down_sent_next[p] && !flag_blocked[p]
          && !(tx_valid_o && tx_o.kind == RING_LINK_DOWN
          && (tx_o.port == 8'(p) || (p == 1 && tx_o.port == 8'd0)));
      up_missing[p] = up_sent_next[p] && !(tx_valid_o && tx_o.kind == RING_LINK_UP
          && (tx_o.port == 8'(p) || (p == 1 && tx_o.port == 8'd0)));
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      client_held_blocks : assert (!held_forwards);
      client_held_on_return : assert (!held_unreturned);
      client_release_rules : assert (!held_released);
      client_seq_seen : assert (!seq_wrong || !enable_i);
      client_state_seen : assert (!state_wrong || !enable_i);
      client_flush_rules : assert (!flush_wrong);
      client_window_on_change : assert (!window_wrong);
      client_wait_on_window : assert (!wait_wrong);
      client_release_closing : assert (!closing_release);
      client_restart_holds : assert (!restart_release);
      client_restart_note : assert (!restart_note_wrong);
      client_down_not_early : assert (down_early == '0);
      client_down_on_time : assert (down_missing == '0);
      client_down_fields : assert (down_fields_wrong == '0);
      client_unknown_gate : assert (unknown_taken_wrong == '0);
      client_up_not_early : assert (up_early == '0);
      client_up_on_time : assert (up_missing == '0);
      client_up_fields : assert (up_fields_wrong == '0);
    end
  end

  // Lemmas for the induction: the shadow agrees with the client's own state.
  logic shadow_apart;
  always_comb begin
    shadow_apart = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      shadow_apart |= s_link_q[p] != link_q[p];
      shadow_apart |= s_test_seen_q != test_seen_q;
      shadow_apart |= s_held_q[p] && (s_noted_test_q[p] != noted_test_q[p]
          || s_noted_topo_q[p] != noted_topo_q[p] || s_age_q[p] != held_age_q[p]);
      shadow_apart |= s_age_q[p] > AgeMax;
      shadow_apart |= left_q[p] != down_left_q[p];
      shadow_apart |= !defer_q[p] && owed_q[p] != 3'(down_pend_q[p]) + 3'(loaded[p]);
      shadow_apart |= (left_q[p] != '0 || down_pend_q[p] != '0 || loaded[p])
          && (((s_down_test_q[p] != down_test_q[p] || s_down_topo_q[p] != down_topo_q[p])
          && (s_alt_test_q[p] != down_test_q[p] || s_alt_topo_q[p] != down_topo_q[p]))
          || s_unknown_q[p] != down_unknown_q[p]);
      shadow_apart |= (left_q[p] != '0 || (down_pend_q[p] != '0 && !held_back_q[p])
          || 3'(down_pend_q[p]) + 3'(loaded[p]) > 3'd1)
          && (s_alt_test_q[p] != s_down_test_q[p] || s_alt_topo_q[p] != s_down_topo_q[p]);
      shadow_apart |= held_back_q[p] && !defer_q[p];
      shadow_apart |= down_count_q[p] != (timing_q[p] ? spacing - ticks_q[p] : '0);
      shadow_apart |= timing_q[p] && ticks_q[p] >= spacing;
      shadow_apart |= (timing_q[p] || due_next_q[p]) && left_q[p] == '0;
      shadow_apart |= left_q[p] >= cfg_i.repeats;
      shadow_apart |= s_test_seen_q && s_unknown_q[p];
      shadow_apart |= !s_test_seen_q && !s_unknown_q[p]
          && (left_q[p] != '0 || down_pend_q[p] != '0 || loaded[p]);
      shadow_apart |= s_held_q[p] && !s_link_q[p];
      shadow_apart |= tx_loaded_q && !(tx_o.kind inside {RING_LINK_DOWN, RING_LINK_UP});
      shadow_apart |= tx_loaded_q && tx_o.port > 8'd1;
      shadow_apart |= loaded[p] && !s_test_seen_q && !tx_o.flags[FlagUnknown];
      shadow_apart |= tx_loaded_q && (tx_o.kind == RING_LINK_UP ? tx_o.flags != '0
          : (tx_o.flags & ~8'(1 << FlagUnknown)) != '0);
      shadow_apart |= down_expire_q[p] != due_next_q[p];
      shadow_apart |= owed_q[p] > 3'd4;
      shadow_apart |= !up_defer_q[p] && up_owed_q[p] != 3'(up_pend_q[p]) + 3'(up_loaded[p]);
      shadow_apart |= up_count_q[p] != (up_timing_q[p] ? spacing - up_ticks_q[p] : '0);
      shadow_apart |= up_timing_q[p] && up_ticks_q[p] >= spacing;
      shadow_apart |= up_expire_q[p] != up_due_next_q[p];
      shadow_apart |= (up_timing_q[p] || up_due_next_q[p]) && !s_held_q[p];
      shadow_apart |= s_held_q[p] && !up_timing_q[p] && !up_due_next_q[p];
      shadow_apart |= up_pend_q[p] != '0 && !s_held_q[p];
    end
  end

  always_comb begin
    if (rst_ni) begin
      lemma_client_shadow : assert (!shadow_apart);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_client_held_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_forwards)
  else $error("%m: a held ring port is Forwarding");
  a_client_held_on_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_unreturned)
  else $error("%m: a ring port is held that did not return since its last release");
  a_client_release_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_released)
  else $error("%m: a held ring port was released without a release rule");
  a_client_seq_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i |-> !seq_wrong)
  else $error("%m: status sequences %0d/%0d, latest seen %0d/%0d", status_o.test_seq,
              status_o.topo_seq, s_seen_test_q, s_seen_topo_q);
  a_client_state_seen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i |-> !state_wrong)
  else $error("%m: ring state %0d where the newest change seen gives %s", status_o.state,
              s_open_q ? "open" : "closed");
  a_client_flush_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_wrong)
  else $error("%m: flush %0b where the rules give %0b", flush_o, flush_due_q);
  a_client_window_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !window_wrong)
  else $error("%m: window open %b where the rules give %b", window_open_o, window_due_q);
  a_client_wait_on_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_wrong)
  else $error("%m: window wait %b or its sequences differ from the windows opened", wait_start_o);
  a_client_release_closing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !closing_release)
  else $error("%m: held port released by a frame marked closed whose closing round is not newer");
  a_client_restart_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart_release)
  else $error("%m: held port released by a test frame with the restart flag");
  a_client_restart_note :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !restart_note_wrong)
  else $error("%m: held ports %b noted test sequences %0d and %0d after a restart frame, %0d due",
              note_due_q, noted_test_q[1], noted_test_q[0], note_expected_q);
  a_client_down_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) down_early == '0)
  else $error("%m: link-down report taken before it fell due");
  a_client_down_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) down_missing == '0)
  else $error("%m: link-down report due but not offered to a free generator");
  a_client_down_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) down_fields_wrong == '0)
  else $error("%m: link-down report with sequences or flags other than those of its series");
  a_client_unknown_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unknown_taken_wrong == '0)
  else $error("%m: link-down report with the unknown flag taken while its port is up or receives");
  a_client_up_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_early == '0)
  else $error("%m: link-up report taken before it fell due");
  a_client_up_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_missing == '0)
  else $error("%m: link-up report due but not offered to a free generator");
  a_client_up_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) up_fields_wrong == '0)
  else $error("%m: link-up report with sequences other than those noted for the port");
`endif

endmodule
