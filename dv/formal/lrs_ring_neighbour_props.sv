// Neighbour sequence and window wait properties, bound into lrs_ring_neighbour
//
// A shadow per ring port keeps the sequence that the neighbour showed last and the wait of the
// port's window, as the interface specification states them. Arrivals reach the shadow through
// one register stage, as they reach the unit. The properties compare the unit with it.
module lrs_ring_neighbour_props
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            run_i,
    input ring_seq_t                       own_seq_i,
    input logic         [NumRingPorts-1:0] link_i,
    input logic         [NumRingPorts-1:0] nbr_valid_i,
    input ring_seq_t    [NumRingPorts-1:0] nbr_seq_i,
    input logic                            rx_valid_i,
    input logic                            rx_port_i,
    input ring_fields_t                    rx_i,
    input logic                            wait_clear_i,
    input logic         [NumRingPorts-1:0] wait_start_i,
    input ring_seq_t    [NumRingPorts-1:0] wait_seq_i,
    input logic         [NumRingPorts-1:0] window_wait_o,
    // unit state, read by the properties and the induction lemma
    input logic         [NumRingPorts-1:0] cont_valid_q,
    input ring_seq_t    [NumRingPorts-1:0] cont_seq_q,
    input logic         [NumRingPorts-1:0] frame_valid_q,
    input ring_seq_t                       frame_seq_q,
    input logic         [NumRingPorts-1:0] shown_valid_q,
    input ring_seq_t    [NumRingPorts-1:0] shown_q,
    input logic         [NumRingPorts-1:0] wait_q,
    input ring_seq_t    [NumRingPorts-1:0] wait_seq_q
);

  typedef logic [NumRingPorts-1:0] ports_t;

  // arrivals of the cycle before
  ports_t                       arrive_q;
  ring_seq_t [NumRingPorts-1:0] arrive_seq_q;
  ports_t                       shows;

  for (genvar p = 0; p < NumRingPorts; p++) begin : g_shows
    assign shows[p] = rx_valid_i && rx_port_i == 1'(p)
        && (rx_i.kind == RING_TEST || rx_i.kind == RING_TOPO);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_q     <= '0;
      arrive_seq_q <= '0;
    end else begin
      for (int p = 0; p < NumRingPorts; p++) begin
        arrive_q[p] <= nbr_valid_i[p] || shows[p];
        if (nbr_valid_i[p]) begin
          arrive_seq_q[p] <= nbr_seq_i[p];
        end else if (shows[p]) begin
          arrive_seq_q[p] <= (rx_i.kind == RING_TOPO) ? rx_i.seq : rx_i.topo_seq;
        end
      end
    end
  end

  // last value shown and the wait
  // A start during a wait keeps the older sequence only when the new one is not newer, which
  // includes a sequence exactly half the space away.
  ports_t                       s_known_q;
  ring_seq_t [NumRingPorts-1:0] s_shown_q;
  ports_t                       s_wait_q;
  ring_seq_t [NumRingPorts-1:0] s_for_q;
  ports_t                       s_done;

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      s_done[p] = s_known_q[p] && !seq_newer(s_for_q[p], s_shown_q[p])
          && !seq_newer(s_shown_q[p], own_seq_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_known_q <= '0;
      s_shown_q <= '0;
      s_wait_q  <= '0;
      s_for_q   <= '0;
    end else begin
      for (int p = 0; p < NumRingPorts; p++) begin
        logic going;

        s_known_q[p] <= run_i && (s_known_q[p] || arrive_q[p]);
        if (arrive_q[p]) begin
          s_shown_q[p] <= arrive_seq_q[p];
        end

        going = s_wait_q[p] && !s_done[p] && !wait_clear_i;
        if (!run_i || !link_i[p]) begin
          s_wait_q[p] <= 1'b0;
        end else if (wait_start_i[p]) begin
          s_wait_q[p] <= 1'b1;
          if (!going || seq_newer(wait_seq_i[p], s_for_q[p])) begin
            s_for_q[p] <= wait_seq_i[p];
          end
        end else begin
          s_wait_q[p] <= going;
        end
      end
    end
  end

  // checks
  logic shown_wrong, wait_early, wait_late;

  always_comb begin
    shown_wrong = 1'b0;
    wait_early = 1'b0;
    wait_late = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      shown_wrong |= shown_valid_q[p] != s_known_q[p]
          || (s_known_q[p] && shown_q[p] != s_shown_q[p]);
      wait_early |= s_wait_q[p] && link_i[p] && run_i && !window_wait_o[p];
      wait_late |= window_wait_o[p] && !(s_wait_q[p] && link_i[p] && run_i);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      nbr_shown_last : assert (!shown_wrong);
      nbr_wait_kept : assert (!wait_early);
      nbr_wait_ended : assert (!wait_late);
    end
  end

  // Lemma for the induction: the unit's stages hold what the shadow's do.
  logic stage_apart;
  always_comb begin
    stage_apart = 1'b0;
    for (int p = 0; p < NumRingPorts; p++) begin
      stage_apart |= arrive_q[p] != (cont_valid_q[p] || frame_valid_q[p]);
      stage_apart |= cont_valid_q[p] && cont_seq_q[p] != arrive_seq_q[p];
      stage_apart |= frame_valid_q[p] && !cont_valid_q[p] && frame_seq_q != arrive_seq_q[p];
      stage_apart |= frame_valid_q == '1;
      stage_apart |= wait_q[p] != s_wait_q[p] || (s_wait_q[p] && wait_seq_q[p] != s_for_q[p]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      lemma_nbr_stages : assert (!stage_apart);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_nbr_shown_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shown_wrong)
  else $error("%m: sequence kept for a port is not the one its neighbour showed last");
  a_nbr_wait_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_early)
  else $error("%m: a window wait ended before the value shown lay between its sequence and ours");
  a_nbr_wait_ended :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wait_late)
  else $error("%m: a window waits after its end");
`endif

endmodule
