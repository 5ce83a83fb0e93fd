// Ring manager port-state property, bound into lrs_ring_mgr
module lrs_ring_mgr_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input port_state_e  [NumRingPorts-1:0] state_o,
    input ring_status_t                    status_o
);

  logic ring_shut, both_forward;

  assign ring_shut = status_o.state == RING_CLOSED || status_o.state == RING_ONE_WAY;
  assign both_forward = state_o[0] == PORT_FORWARDING && state_o[1] == PORT_FORWARDING;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      ring_one_blocks : assert (!(ring_shut && both_forward));
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_ring_one_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_shut |-> !both_forward)
  else $error("%m: both ring ports forward while the ring is closed or in one-way loss");
`endif

endmodule
