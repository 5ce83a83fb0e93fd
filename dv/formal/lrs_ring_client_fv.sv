// Proof harness for the ring client
//
// Every input is free, the received frames, links and the microsecond tick included. The repeat
// settings hold one value within the register ranges, because they cannot be written while the
// engine is enabled.
module lrs_ring_client_fv
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            enable_i,
    input logic                            tick_us_i,
    input logic         [NumRingPorts-1:0] link_i,
    input logic         [NumRingPorts-1:0] rx_busy_i,
    input logic                            rx_valid_i,
    input logic                            rx_port_i,
    input logic                            rx_own_i,
    input ring_fields_t                    rx_i,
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
    assume (cfg.repeats >= RepeatsMin);
    assume (cfg.spacing_us >= SpacingMinUs);
  end

  // The switch raises rx_busy_i in every cycle in which a ring port's link returns, which the
  // client's flagged-report gate relies on.
  logic [NumRingPorts-1:0] link_prev_q = '1;

  always_ff @(posedge clk_i) link_prev_q <= link_i;

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      assume (!(link_i[p] && !link_prev_q[p]) || rx_busy_i[p]);
    end
  end

  logic tx_valid, flush;
  ring_tx_req_t tx;
  port_state_e [NumRingPorts-1:0] state;
  logic [NumRingPorts-1:0] window_open;
  logic [NumRingPorts-1:0] wait_start;
  ring_seq_t [NumRingPorts-1:0] wait_seq;
  logic wait_clear;
  ring_status_t status;
  ring_events_t events;
  ring_irq_t irq;

  lrs_ring_client u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable_i),
      .cfg_i        (cfg),
      .tick_us_i    (tick_us_i),
      .link_i       (link_i),
      .rx_busy_i    (rx_busy_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i),
      .rx_own_i     (rx_own_i),
      .rx_i         (rx_i),
      .tx_valid_o   (tx_valid),
      .tx_ready_i   (tx_ready_i),
      .tx_o         (tx),
      .state_o      (state),
      .flush_o      (flush),
      .window_open_o(window_open),
      .wait_start_o (wait_start),
      .wait_seq_o   (wait_seq),
      .wait_clear_o (wait_clear),
      .status_o     (status),
      .events_o     (events),
      .irq_o        (irq)
  );

endmodule
