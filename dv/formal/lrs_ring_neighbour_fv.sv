// Proof harness for the neighbour sequences and window waits, every input free
module lrs_ring_neighbour_fv
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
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
    input ring_seq_t    [NumRingPorts-1:0] wait_seq_i
);

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  assign rst_n = !init_q;

  logic [NumRingPorts-1:0] window_wait;

  lrs_ring_neighbour u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .run_i        (run_i),
      .own_seq_i    (own_seq_i),
      .link_i       (link_i),
      .nbr_valid_i  (nbr_valid_i),
      .nbr_seq_i    (nbr_seq_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i),
      .rx_i         (rx_i),
      .wait_clear_i (wait_clear_i),
      .wait_start_i (wait_start_i),
      .wait_seq_i   (wait_seq_i),
      .window_wait_o(window_wait)
  );

endmodule
