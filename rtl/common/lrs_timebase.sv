// Core cycle counter, microsecond tick and Gray-coded time for the RMII domains
module lrs_timebase #(
    parameter int unsigned TickCycles = 64
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] time_o,
    output logic [31:0] time_gray_o,  // flop output, one bit changes per cycle
    output logic        tick_us_o
);

  import lrs_gray_pkg::*;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned DividerW = $clog2(TickCycles);
  localparam logic [DividerW-1:0] DividerLast = DividerW'(TickCycles - 1);

  logic [31:0] time_q, time_d, gray_q;
  logic [DividerW-1:0] divider_q;
  logic tick_q;

  assign time_d = time_q + 32'd1;

  // The Gray copy is taken from the next count so that it stays in step with time_q, and it is
  // registered with no logic after it because the RMII domains sample it asynchronously.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
      gray_q <= '0;
      divider_q <= '0;
      tick_q <= 1'b0;
    end else begin
      time_q <= time_d;
      gray_q <= bin2gray(time_d);
      divider_q <= (divider_q == DividerLast) ? '0 : divider_q + 1'b1;
      tick_q <= (divider_q == DividerLast);
    end
  end

  assign time_o = time_q;
  assign time_gray_o = gray_q;
  assign tick_us_o = tick_q;

  if (TickCycles < 2) begin : gen_tick_check
    $error("lrs_timebase needs at least two cycles per tick");
  end

  // checks
  `LRS_ASSERT(GrayMatchesTime, gray_q == bin2gray(time_q), clk_i, rst_ni)
  `LRS_ASSERT(GrayOneBitSteps, $onehot(gray_q ^ $past(gray_q)) || $past(!rst_ni), clk_i, rst_ni)
  `LRS_ASSERT(TickSpacing, tick_q |=> !tick_q [* (TickCycles - 1)] ##1 tick_q, clk_i, rst_ni)

endmodule
