// Proof harness for the ring manager's port states
//
// Every input is free, the received frames and the microsecond tick included. The configuration
// holds one value within the register ranges, because the register file refuses protocol and
// role writes while the engine is enabled.
module lrs_ring_mgr_fv
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            enable_i,
    input logic                            tick_us_i,
    input logic         [NumRingPorts-1:0] link_i,
    input logic                            rx_valid_i,
    input logic                            rx_port_i,
    input logic                            rx_own_i,
    input ring_fields_t                    rx_i,
    input logic         [            31:0] rx_tstamp_i,
    input logic                            tx_ready_i
);

  // read_slang keeps the attribute but leaves the value undriven, so the proof script turns it
  // into a solver constant with setundef.
  (* anyconst *) logic [$bits(ring_cfg_t)-1:0] cfg_bits;
  ring_cfg_t cfg;

  assign cfg = ring_cfg_t'(cfg_bits);

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ranges that the register file keeps
  always_comb begin
    assume (cfg.interval_us >= 50 && cfg.interval_us <= 20_000);
    assume (cfg.threshold >= 2 && cfg.threshold <= 8);
    assume (cfg.repeats >= 1);
    assume (cfg.spacing_us >= 124);
  end

  // The bounded run of the indication rules reaches the loss state within its depth only with a
  // tick in every cycle, the shortest interval and the lowest threshold.
`ifdef MGR_INDICATION
  always_comb begin
    assume (tick_us_i);
    assume (cfg.interval_us == 50);
    assume (cfg.threshold == 2);
  end
`endif

  logic tx_valid, flush;
  ring_tx_req_t tx;
  port_state_e [NumRingPorts-1:0] state;
  logic [NumRingPorts-1:0] window_open;
  logic [NumRingPorts-1:0] wait_start;
  ring_seq_t [NumRingPorts-1:0] wait_seq;
  ring_status_t status;
  ring_events_t events;
  ring_irq_t irq;

  lrs_ring_mgr u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable_i),
      .cfg_i        (cfg),
      .tick_us_i    (tick_us_i),
      .link_i       (link_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i),
      .rx_own_i     (rx_own_i),
      .rx_i         (rx_i),
      .rx_tstamp_i  (rx_tstamp_i),
      .tx_valid_o   (tx_valid),
      .tx_ready_i   (tx_ready_i),
      .tx_o         (tx),
      .state_o      (state),
      .flush_o      (flush),
      .window_open_o(window_open),
      .wait_start_o (wait_start),
      .wait_seq_o   (wait_seq),
      .status_o     (status),
      .events_o     (events),
      .irq_o        (irq)
  );

endmodule
