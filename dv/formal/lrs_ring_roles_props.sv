// Ring engine role properties, bound into lrs_ring
//
// A role acts in a cycle when it offers a frame, flushes, opens a window, counts an event or sets
// an interrupt cause. The checker keeps its own count of the quiet time since the last disable or
// reset, and from it the cycle in which an enabled manager may start. It also checks the echo
// after each flush, the sequence shown to the neighbours and the ports that may wait.
module lrs_ring_roles_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input ring_cfg_t                       cfg_i,
    input logic                            tick_us_i,
    input logic                            tx_valid_o,
    input logic                            flush_o,
    input logic         [NumRingPorts-1:0] window_open_o,
    input logic         [NumRingPorts-1:0] window_wait_o,
    input ring_seq_t                       topo_seq_o,
    input logic         [NumRingPorts-1:0] echo_o,
    input logic         [NumRingPorts-1:0] link_i,
    input logic                            run_o,
    input ring_events_t                    events_o,
    input ring_irq_t                       irq_o,
    input port_state_e  [NumRingPorts-1:0] state_o,
    input ring_status_t                    status_o,
    input logic                            manager_enable,
    input logic                            client_enable,
    input logic                            mgr_tx_valid,
    input logic                            mgr_flush,
    input logic         [NumRingPorts-1:0] mgr_window,
    input ring_events_t                    mgr_events,
    input ring_irq_t                       mgr_irq,
    input logic                            client_tx_valid,
    input logic                            client_flush,
    input logic         [NumRingPorts-1:0] client_window,
    input ring_events_t                    client_events,
    input ring_irq_t                       client_irq,
    // hold state, read by the induction lemma only
    input logic                            enable_q,
    input logic         [   RingHoldW-1:0] quiet_q,
    input logic                            quiet_done_q,
    input logic                            running_q
);

  logic mgr_acts, client_acts, mgr_enabled, client_enabled, mgr_was_enabled, client_was_enabled;
  logic held_forwards;

  assign mgr_acts = mgr_tx_valid || mgr_flush || mgr_window != '0 || mgr_events != '0
      || mgr_irq != '0;
  assign client_acts = client_tx_valid || client_flush || client_window != '0
      || client_events != '0 || client_irq != '0;
  assign mgr_enabled = manager_enable;
  assign client_enabled = client_enable;

  // restart hold
  logic was_enabled_q, quiet_ok_q, started_q, disable_edge, mgr_due, holding, hold_loud;
  logic [RingHoldW-1:0] quiet_count_q;
  ring_status_t hold_status;

  assign disable_edge = was_enabled_q && !cfg_i.enable;
  assign mgr_due = cfg_i.enable && cfg_i.manager && (started_q || quiet_ok_q);
  assign holding = cfg_i.enable && cfg_i.manager && !mgr_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_enabled_q <= 1'b0;
      quiet_count_q <= '0;
      quiet_ok_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      was_enabled_q <= cfg_i.enable;
      quiet_ok_q <= !disable_edge && quiet_count_q >= cfg_i.hold_us;
      started_q <= mgr_due || (cfg_i.enable && !cfg_i.manager);
      if (disable_edge) begin
        quiet_count_q <= '0;
      end else if (tick_us_i && quiet_count_q != '1) begin
        quiet_count_q <= quiet_count_q + 1'b1;
      end
    end
  end

  always_comb begin
    hold_status = RingStatusOff;
    hold_status.hold = 1'b1;
  end

  assign hold_loud = holding && (tx_valid_o || flush_o || window_open_o != '0 || events_o != '0
      || irq_o != '0 || state_o != {NumRingPorts{PORT_BLOCKING}} || status_o != hold_status);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mgr_was_enabled <= 1'b0;
      client_was_enabled <= 1'b0;
    end else begin
      mgr_was_enabled <= mgr_enabled;
      client_was_enabled <= client_enabled;
    end
  end

  // echo, sequence shown and waits
  // A wait follows the run of the cycle before.
  logic flush_q, run_q;
  ring_seq_t shown_q;
  logic echo_wrong, shown_wrong, wait_wrong;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      run_q <= 1'b0;
      shown_q <= '0;
    end else begin
      flush_q <= flush_o;
      run_q <= run_o;
      shown_q <= status_o.topo_seq;
    end
  end

  assign echo_wrong = echo_o != {NumRingPorts{flush_q}};
  assign shown_wrong = topo_seq_o != shown_q;
  assign wait_wrong = (window_wait_o & ~(run_q ? link_i : '0)) != '0;

  always_comb begin
    held_forwards = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      held_forwards |= client_enabled && status_o.held[p] && state_o[p] == PORT_FORWARDING;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      ring_roles_apart : assert (!(mgr_acts && client_acts));
      ring_idle_role_quiet : assert (!(mgr_acts && !mgr_was_enabled)
          && !(client_acts && !client_was_enabled));
      ring_held_blocks : assert (!held_forwards);
      ring_hold_start : assert (manager_enable == mgr_due);
      ring_hold_quiet : assert (!hold_loud);
      ring_echo_after_flush : assert (!echo_wrong);
      ring_seq_shown : assert (!shown_wrong);
      ring_wait_while_up : assert (!wait_wrong);
    end
  end

  // Lemma for the induction: the hold state matches the checker's.
  always_comb begin
    if (rst_ni) begin
      lemma_hold : assert (enable_q == was_enabled_q && quiet_q == quiet_count_q
          && quiet_done_q == quiet_ok_q && running_q == started_q);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_ring_roles_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(mgr_acts && client_acts))
  else $error("%m: manager and client act in the same cycle");
  a_ring_idle_role_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mgr_acts && !mgr_was_enabled) && !(client_acts && !client_was_enabled))
  else $error("%m: a role acts that was not enabled in the cycle before");
  a_ring_held_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_forwards)
  else $error("%m: a held client port is Forwarding at the engine's outputs");
  a_ring_hold_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) manager_enable == mgr_due)
  else $error("%m: manager enable %0b where the restart hold gives %0b", manager_enable, mgr_due);
  a_ring_hold_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hold_loud)
  else $error("%m: a held manager acts, or its ports or status differ from the hold's");
  a_ring_echo_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !echo_wrong)
  else $error("%m: echo %b where the flush of the cycle before gives %0b", echo_o, flush_q);
  a_ring_seq_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shown_wrong)
  else $error("%m: sequence shown %0d, status of the cycle before %0d", topo_seq_o, shown_q);
  a_ring_wait_while_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_wrong)
  else $error("%m: a window waits on a port that is Disabled or while the engine is stopped");
`endif

endmodule
