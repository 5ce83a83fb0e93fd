// Proof harness for the ring engine's two roles
//
// Every input is free. The role bit and the enable sit in different registers, the role bit
// cannot be written while the engine is enabled, and the other settings hold one value within the
// register ranges. A neighbour's sequence comes as a one-cycle pulse at the end of a continuity
// frame, so a port never has it in two cycles in a row.
module lrs_ring_fv
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            enable_i,
    input logic                            manager_i,
    input logic                            tick_us_i,
    input logic         [            31:0] time_i,
    input logic         [NumRingPorts-1:0] link_i,
    input logic         [NumRingPorts-1:0] rx_busy_i,
    input logic                            rx_valid_i,
    input port_id_t                        rx_port_i,
    input ring_fields_t                    rx_i,
    input logic         [            31:0] rx_tstamp_i,
    input logic                            tx_ready_i,
    input logic         [NumRingPorts-1:0] nbr_valid_i,
    input ring_seq_t    [NumRingPorts-1:0] nbr_seq_i
);

  // read_slang keeps the attribute but leaves the value undriven, so the proof script turns it
  // into a solver constant with setundef.
  (* anyconst *) logic [$bits(ring_cfg_t)-1:0] cfg_bits;
  ring_cfg_t cfg, cfg_fixed;

  assign cfg_fixed = ring_cfg_t'(cfg_bits);

  always_comb begin
    cfg = cfg_fixed;
    cfg.enable = enable_i;
    cfg.manager = manager_i;
  end

  logic rst_n;
  logic init_q = 1'b1;
  logic enable_q, manager_q;
  logic [NumRingPorts-1:0] nbr_valid_q = '0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    enable_q <= enable_i;
    manager_q <= manager_i;
    nbr_valid_q <= nbr_valid_i;
  end
  assign rst_n = !init_q;

  // register ranges and write rules
  always_comb begin
    assume (cfg.interval_us >= IntervalMinUs && cfg.interval_us <= IntervalMaxUs);
    assume (cfg.threshold >= ThresholdMin && cfg.threshold <= ThresholdMax);
    assume (cfg.repeats >= RepeatsMin);
    assume (cfg.spacing_us >= SpacingMinUs);
    if (rst_n) begin
      assume (!rx_valid_i || rx_port_i < port_id_t'(NumRingPorts));
      assume (manager_i == manager_q || (!enable_q && !enable_i));
      assume ((nbr_valid_i & nbr_valid_q) == '0);
    end
  end

  logic tx_valid, flush;
  ring_tx_req_t tx;
  port_state_e [NumRingPorts-1:0] state;
  logic [NumRingPorts-1:0] window_open;
  logic [NumRingPorts-1:0] window_wait;
  logic [NumRingPorts-1:0] echo;
  ring_seq_t topo_seq;
  ring_status_t status;
  ring_events_t events;
  ring_irq_t irq;

  // The switch raises rx_busy_i in every cycle in which a ring port's link returns, which the
  // client's flagged-report gate relies on.
  logic [NumRingPorts-1:0] link_prev_q = '1;

  always_ff @(posedge clk_i) link_prev_q <= link_i;

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      assume (!(link_i[p] && !link_prev_q[p]) || rx_busy_i[p]);
    end
  end

  lrs_ring u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .tick_us_i    (tick_us_i),
      .time_i       (time_i),
      .link_i       (link_i),
      .rx_busy_i    (rx_busy_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i),
      .rx_i         (rx_i),
      .rx_tstamp_i  (rx_tstamp_i),
      .tx_valid_o   (tx_valid),
      .tx_ready_i   (tx_ready_i),
      .tx_o         (tx),
      .state_o      (state),
      .flush_o      (flush),
      .window_open_o(window_open),
      .window_wait_o(window_wait),
      .topo_seq_o   (topo_seq),
      .echo_o       (echo),
      .nbr_valid_i  (nbr_valid_i),
      .nbr_seq_i    (nbr_seq_i),
      .status_o     (status),
      .events_o     (events),
      .irq_o        (irq)
  );

endmodule
