// Proof harness for the drop windows
//
// Requests, holds, ticks and the time base are free. The margin register can be written only
// while the engine is disabled, so the margin changes only then.
module lrs_ring_window_fv
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input logic                            clk_i,
    input logic                            enable_i,
    input logic                            tick_us_i,
    input logic         [            31:0] time_i,
    input logic         [            15:0] margin_us_i,
    input logic         [NumRingPorts-1:0] open_i,
    input logic         [NumRingPorts-1:0] busy_i
);

  logic rst_n;
  logic init_q = 1'b1;
  logic enable_q;
  logic [15:0] margin_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    enable_q <= enable_i;
    margin_q <= margin_us_i;
  end
  assign rst_n = !init_q;

  always_comb begin
    if (rst_n && enable_q) begin
      assume (margin_us_i == margin_q);
    end
  end

  drop_window_t [NumRingPorts-1:0] window;

  lrs_ring_window u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable_i),
      .tick_us_i  (tick_us_i),
      .time_i     (time_i),
      .margin_us_i(margin_us_i),
      .open_i     (open_i),
      .busy_i     (busy_i),
      .window_o   (window)
  );

endmodule
