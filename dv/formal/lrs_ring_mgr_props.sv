// Ring manager properties, bound into lrs_ring_mgr
//
// A manager opens both drop windows together, with a flush, whenever it decides a topology change
// (its sequence steps). A flush without windows comes only from a topology change received two
// cycles before, after the input register and the decision. While a copy of a decided change
// waits for the generator, both windows are requested in every cycle.
module lrs_ring_mgr_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            enable_i,
    input logic                            rx_valid_i,
    input ring_fields_t                    rx_i,
    input logic                            flush_o,
    input logic         [NumRingPorts-1:0] window_open_o,
    input port_state_e  [NumRingPorts-1:0] state_o,
    input ring_status_t                    status_o,
    input logic         [NumRingPorts-1:0] link_i,
    input logic                            tx_valid_o,
    input ring_tx_req_t                    tx_o,
    // instants at which a copy falls due, and the due count for the induction lemma
    input logic                            announce,
    input logic                            repeat_due,
    input logic         [             1:0] topo_pend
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

  assign window_split = window_open_o != '0 && window_open_o != '1;
  assign change_unmarked = enable_i && was_enabled_q && status_o.topo_seq != topo_seq_q
      && !(flush_o && window_open_o == '1);
  assign flush_unexplained = flush_o && window_open_o == '0 && !topo_acted_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      ring_one_blocks : assert (!(ring_shut && both_forward));
      mgr_windows_together : assert (!window_split);
      mgr_change_opens : assert (!change_unmarked);
      mgr_flush_cause : assert (!flush_unexplained);
      mgr_change_holds_windows : assert (!hold_missing);
      lemma_mgr_copies : assert (behind_q == topo_pend);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_ring_one_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_shut |-> !both_forward)
  else $error("%m: both ring ports forward while the ring is closed or in the loss state");
  a_mgr_windows_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !window_split)
  else $error("%m: manager opens one drop window alone");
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
