// Ring engine role properties, bound into lrs_ring
//
// A role acts in a cycle when it offers a frame, flushes, opens a window, counts an event or sets
// an interrupt cause.
module lrs_ring_roles_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input ring_cfg_t                       cfg_i,
    input port_state_e  [NumRingPorts-1:0] state_o,
    input ring_status_t                    status_o,
    input logic                            mgr_tx_valid,
    input logic                            mgr_flush,
    input logic         [NumRingPorts-1:0] mgr_window,
    input ring_events_t                    mgr_events,
    input ring_irq_t                       mgr_irq,
    input logic                            client_tx_valid,
    input logic                            client_flush,
    input logic         [NumRingPorts-1:0] client_window,
    input ring_events_t                    client_events,
    input ring_irq_t                       client_irq
);

  logic mgr_acts, client_acts, mgr_enabled, client_enabled, mgr_was_enabled, client_was_enabled;
  logic held_forwards;

  assign mgr_acts = mgr_tx_valid || mgr_flush || mgr_window != '0 || mgr_events != '0
      || mgr_irq != '0;
  assign client_acts = client_tx_valid || client_flush || client_window != '0
      || client_events != '0 || client_irq != '0;
  assign mgr_enabled = cfg_i.enable && cfg_i.manager;
  assign client_enabled = cfg_i.enable && !cfg_i.manager;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mgr_was_enabled <= 1'b0;
      client_was_enabled <= 1'b0;
    end else begin
      mgr_was_enabled <= mgr_enabled;
      client_was_enabled <= client_enabled;
    end
  end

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
`endif

endmodule
