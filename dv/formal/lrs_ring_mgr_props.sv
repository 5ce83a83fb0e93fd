// Ring manager properties, bound into lrs_ring_mgr
//
// A manager opens both drop windows together, with a flush, whenever it decides a topology change
// (its sequence steps), and a single window only for a returned port that starts to forward,
// which then waits for our current sequence. A
// flush without windows comes only from a topology change received two cycles before, after the
// input register and the decision. While a copy of a decided change waits for the generator, both
// windows are requested in every cycle. The ring opens, a port leaves a return mark and a release
// goes out only after a link-down indication.
module lrs_ring_mgr_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            enable_i,
    input ring_cfg_t                       cfg_i,
    input logic                            rx_valid_i,
    input ring_fields_t                    rx_i,
    input logic                            flush_o,
    input logic         [NumRingPorts-1:0] window_open_o,
    input logic         [NumRingPorts-1:0] wait_start_o,
    input ring_seq_t    [NumRingPorts-1:0] wait_seq_o,
    input port_state_e  [NumRingPorts-1:0] state_o,
    input ring_status_t                    status_o,
    input logic         [NumRingPorts-1:0] link_i,
    input logic                            tx_valid_o,
    input ring_tx_req_t                    tx_o,
    // instants at which a copy falls due, and the due count for the induction lemma
    input logic                            announce,
    input logic                            repeat_due,
    input logic         [             1:0] topo_pend,
    // returned ports that have not forwarded yet, for the induction lemma
    input logic         [NumRingPorts-1:0] returning,
    input logic         [NumRingPorts-1:0] return_window
);

  logic ring_shut, both_forward;

  assign ring_shut = status_o.state == RING_CLOSED || status_o.state == RING_LOSS;
  assign both_forward = state_o[0] == PORT_FORWARDING && state_o[1] == PORT_FORWARDING;

  // received topology changes, as far as the decision
  logic topo_seen_q, topo_acted_q, was_enabled_q;
  ring_seq_t topo_seq_q;
  logic window_split, change_unmarked, flush_unexplained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      topo_seen_q <= 1'b0;
      topo_acted_q <= 1'b0;
      was_enabled_q <= 1'b0;
      topo_seq_q <= '0;
    end else begin
      topo_seen_q <= enable_i && rx_valid_i && rx_i.kind == RING_TOPO;
      topo_acted_q <= enable_i && topo_seen_q;
      topo_seq_q <= status_o.topo_seq;
      was_enabled_q <= enable_i;
    end
  end

  // Copies of the latest decided change that have fallen due and wait behind the offered frame.
  // A newer change replaces them, at most three wait, and none is kept while both ring ports
  // are down.
  logic [1:0] behind_q, behind_d;
  logic change_offered, change_waits, hold_missing;

  always_comb begin
    behind_d = behind_q;
    if (!tx_valid_o && link_i != '0 && behind_q != '0) begin
      behind_d = behind_q - 1'b1;
    end
    if (announce) begin
      behind_d = 2'd1;
    end else if (repeat_due && behind_d != 2'd3) begin
      behind_d = behind_d + 1'b1;
    end
    if (link_i == '0 || !enable_i) begin
      behind_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
    end else begin
      behind_q <= behind_d;
    end
  end

  assign change_offered = tx_valid_o && tx_o.kind == RING_TOPO;
  assign change_waits = behind_q != '0 || change_offered;
  assign hold_missing = change_waits && window_open_o != '1;

  // Ring ports whose link came back while the manager ran and that have not forwarded since.
  // The first cycle in which such a port forwards is its start after the return, however its
  // return mark cleared.
  logic [NumRingPorts-1:0] link_seen_q, back_q, return_forward, return_unopened;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_seen_q <= '0;
      back_q <= '0;
    end else begin
      link_seen_q <= link_i;
      for (int p = 0; p < NumRingPorts; p++) begin
        back_q[p] <= enable_i && was_enabled_q && link_i[p]
            && ((!link_seen_q[p]) || (back_q[p] && state_o[p] != PORT_FORWARDING));
      end
    end
  end

  for (genvar p = 0; p < NumRingPorts; p++) begin : g_return
    assign return_forward[p] = back_q[p] && state_o[p] == PORT_FORWARDING;
    assign return_unopened[p] = return_forward[p] && !(window_open_o[p] && wait_start_o[p]
        && wait_seq_o[p] == status_o.topo_seq);
  end

  assign window_split = (window_open_o & ~return_forward) != '0 && window_open_o != '1;
  assign change_unmarked = enable_i && was_enabled_q && status_o.topo_seq != topo_seq_q
      && !(flush_o && window_open_o == '1);
  assign flush_unexplained = flush_o && window_open_o == '0 && !topo_acted_q;

  // Link-down indications as seen at the ports: any link-down report received, stale or not, and
  // any ring port down. Each counts for four cycles after it, which covers the input register and
  // the decision. The checker keeps those seen since the ring was last open, and those of the
  // current and the previous round, a round starting when the test sequence steps.
  localparam int IndicationCycles = 4;
  logic ind_now, ind_recent, ind_since_open_q, round_ind_q, last_round_ind_q;
  logic [IndicationCycles-1:0] ind_hist_q;
  ring_state_e ring_q;
  ring_seq_t test_seq_q;
  port_state_e [NumRingPorts-1:0] state_q;
  logic [NumRingPorts-1:0] link_q;
  logic other_q;

  assign ind_now = enable_i && ((rx_valid_i && rx_i.kind == RING_LINK_DOWN) || link_i != '1);
  assign ind_recent = ind_now || ind_hist_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_hist_q <= '0;
      ind_since_open_q <= 1'b0;
      round_ind_q <= 1'b0;
      last_round_ind_q <= 1'b0;
      ring_q <= RING_DISABLED;
      test_seq_q <= '0;
      state_q <= {NumRingPorts{PORT_DISABLED}};
      link_q <= '0;
      other_q <= 1'b0;
    end else begin
      ind_hist_q <= {ind_hist_q[IndicationCycles-2:0], ind_now};
      ind_since_open_q <= enable_i
          && (ind_now || (ind_since_open_q && status_o.state != RING_OPEN));
      if (status_o.test_seq != test_seq_q) begin
        round_ind_q <= ind_now;
        last_round_ind_q <= round_ind_q;
      end else begin
        round_ind_q <= round_ind_q || ind_now;
      end
      ring_q <= status_o.state;
      test_seq_q <= status_o.test_seq;
      state_q <= state_o;
      link_q <= link_i;
      other_q <= status_o.other_manager;
    end
  end

  logic both_enabled, open_unindicated, secondary_unindicated, release_unindicated;
  logic mark_unindicated, shut_before;
  logic primary, secondary;

  assign primary = cfg_i.swap;
  assign secondary = !cfg_i.swap;
  assign both_enabled = enable_i && was_enabled_q;
  assign shut_before = ring_q == RING_CLOSED || ring_q == RING_LOSS;

  // an opening
  assign open_unindicated = both_enabled && shut_before && status_o.state == RING_OPEN
      && !ind_since_open_q && !ind_recent;

  // the secondary leaves Blocking while the ring is closed or in loss
  assign secondary_unindicated = both_enabled && shut_before
      && state_q[secondary] == PORT_BLOCKING && state_o[secondary] == PORT_FORWARDING
      && !ind_since_open_q && !ind_recent;

  // a release, the only change decided while the ring stays open
  assign release_unindicated = both_enabled && ring_q == RING_OPEN
      && status_o.state == RING_OPEN && status_o.topo_seq != topo_seq_q
      && !round_ind_q && !last_round_ind_q && !ind_recent;

  // A port that is up leaves Blocking on its own return mark after a failed round: the primary
  // while the secondary is not Blocking, the secondary on an open ring without another manager.
  assign mark_unindicated = both_enabled && !round_ind_q && !last_round_ind_q && !ind_recent
      && ((link_q[primary] && link_i[primary]
      && state_q[primary] == PORT_BLOCKING && state_o[primary] == PORT_FORWARDING
      && state_q[secondary] != PORT_BLOCKING && state_o[secondary] != PORT_BLOCKING)
      || (link_q[secondary] && link_i[secondary] && ring_q == RING_OPEN
      && status_o.state == RING_OPEN && !other_q && !status_o.other_manager
      && state_q[secondary] == PORT_BLOCKING && state_o[secondary] == PORT_FORWARDING));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      ring_one_blocks : assert (!(ring_shut && both_forward));
`ifdef MGR_INDICATION
      mgr_open_indicated : assert (!open_unindicated);
      mgr_secondary_indicated : assert (!secondary_unindicated);
      mgr_release_indicated : assert (!release_unindicated);
      mgr_mark_indicated : assert (!mark_unindicated);
`endif
      mgr_windows_together : assert (!window_split);
      mgr_return_waits : assert (return_unopened == '0);
      mgr_change_opens : assert (!change_unmarked);
      mgr_flush_cause : assert (!flush_unexplained);
      mgr_change_holds_windows : assert (!hold_missing);
      lemma_mgr_copies : assert (behind_q == topo_pend);
      lemma_mgr_returning : assert (back_q == (returning | return_window));
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_ring_one_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_shut |-> !both_forward)
  else $error("%m: both ring ports forward while the ring is closed or in the loss state");
  a_mgr_open_indicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_unindicated)
  else $error("%m: the ring opened without a link-down indication since it was last open");
  a_mgr_secondary_indicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !secondary_unindicated)
  else $error("%m: the secondary left Blocking on a closed ring or in loss without an indication");
  a_mgr_release_indicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !release_unindicated)
  else $error("%m: release without a link-down indication in its round");
  a_mgr_mark_indicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mark_unindicated)
  else $error("%m: a return mark cleared after a failed round without a link-down indication");
  a_mgr_windows_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !window_split)
  else $error("%m: manager opens one drop window alone");
  a_mgr_return_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_unopened == '0)
  else $error("%m: a returned port forwards without opening its window and waiting");
  a_mgr_change_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !change_unmarked)
  else $error("%m: topology-change sequence stepped without a flush and both windows");
  a_mgr_flush_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_unexplained)
  else $error("%m: manager flush without windows and without a received topology change");
  a_mgr_change_holds_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_missing)
  else $error("%m: decided topology change waits for the generator without both windows");
`endif

endmodule
