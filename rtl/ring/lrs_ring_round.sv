// Test round timing of the ring manager
//
// The first round starts at the first microsecond tick after the enable. An urgent round ends
// U = max(P/2, 60) ticks after its start, and the next round starts P ticks after the one before
// or at the end of an urgent round if that comes later. A second count tracks the time since the
// last urgent round started, for the 140 us spacing of urgent rounds. Tick comparisons are
// registered between ticks, which are 64 cycles apart.
module lrs_ring_round
  import lrs_ring_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic                 tick_i,
    input  logic [IntervalW-1:0] interval_i,
    input  logic                 urgent_i,      // the round starting now is urgent
    output logic                 start_o,
    output logic                 urgent_end_o,  // an urgent round ends before the next start
    output logic                 spacing_ok_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned SinceW = 8;

  typedef logic [IntervalW-1:0] interval_t;
  typedef logic [SinceW-1:0] since_t;

  localparam since_t SinceMax = '1;
  localparam since_t SinceOk = since_t'(UrgentSpacingUs - 1);
  localparam interval_t WaitMin = interval_t'(UrgentWaitMinUs);

  logic      started_q;
  logic      urgent_q;
  interval_t wait_q;
  interval_t span_q;
  interval_t elapsed_q;
  logic      span_hit_q;
  logic      wait_hit_q;
  since_t    since_q;
  logic      spacing_ok_q;

  // urgent wait and the longest round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= WaitMin;
      span_q <= WaitMin;
    end else begin
      wait_q <= ((interval_i >> 1) > WaitMin) ? (interval_i >> 1) : WaitMin;
      span_q <= (interval_i > wait_q) ? interval_i : wait_q;
    end
  end

  assign start_o = tick_i && (!started_q || span_hit_q);
  assign urgent_end_o = tick_i && started_q && urgent_q && wait_hit_q && !span_hit_q;

  // The since count is taken before the tick that is evaluated, so a count of 139 means that
  // this tick is the 140th after the urgent round started.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      urgent_q <= 1'b0;
      elapsed_q <= '0;
      span_hit_q <= 1'b0;
      wait_hit_q <= 1'b0;
      since_q <= SinceMax;
      spacing_ok_q <= 1'b1;
    end else if (!enable_i) begin
      started_q <= 1'b0;
      urgent_q <= 1'b0;
      elapsed_q <= '0;
      span_hit_q <= 1'b0;
      wait_hit_q <= 1'b0;
      since_q <= SinceMax;
      spacing_ok_q <= 1'b1;
    end else begin
      span_hit_q   <= (elapsed_q + 1'b1 == (urgent_q ? span_q : interval_i));
      wait_hit_q   <= (elapsed_q + 1'b1 == wait_q);
      spacing_ok_q <= (since_q >= SinceOk);
      if (start_o) begin
        started_q  <= 1'b1;
        urgent_q   <= urgent_i;
        elapsed_q  <= '0;
        span_hit_q <= 1'b0;
        wait_hit_q <= 1'b0;
      end else if (tick_i) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (start_o && urgent_i) begin
        since_q <= '0;
        spacing_ok_q <= 1'b0;
      end else if (tick_i && since_q != SinceMax) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  assign spacing_ok_o = spacing_ok_q;

  // checks
  logic interval_legal;

  assign interval_legal = interval_i >= interval_t'(IntervalMinUs)
      && interval_i <= interval_t'(IntervalMaxUs);

  `LRS_ASSERT(UrgentOnlyAtStart, urgent_i |-> start_o, clk_i, rst_ni)
  `LRS_ASSERT(IntervalInRange, enable_i |-> interval_legal, clk_i, rst_ni)
  `LRS_ASSERT(ElapsedBelowSpan, enable_i && started_q |-> elapsed_q < span_q, clk_i, rst_ni)
  `LRS_ASSERT(StartAndEndApart, !(start_o && urgent_end_o), clk_i, rst_ni)
  `LRS_ASSERT(WaitAtLeastMin, wait_q >= WaitMin, clk_i, rst_ni)

endmodule
