// Drop windows of the two ring ports
//
// A window opens with the time base as its start, and while it is active every busy or open
// request reloads a countdown of the margin in microsecond ticks. When the countdown runs out the
// window closes and keeps its stop time, so a frame whose SFD fell inside a window that has closed
// since is still recognised. The same counter then retires the window 256 us after it closed,
// long after any frame that overlapped it has ended, so an old window can never match a new frame
// once the 32-bit time base has wrapped.
module lrs_ring_window
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic                            tick_us_i,
    input  logic         [            31:0] time_i,
    input  logic         [            15:0] margin_us_i,
    input  logic         [NumRingPorts-1:0] open_i,
    input  logic         [NumRingPorts-1:0] busy_i,
    output drop_window_t [NumRingPorts-1:0] window_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned MarginW = 16;
  localparam int unsigned RetireUs = 256;

  typedef logic [MarginW-1:0] margin_t;

  drop_window_t [NumRingPorts-1:0] window_q;
  margin_t      [NumRingPorts-1:0] count_q;
  logic         [NumRingPorts-1:0] hold;
  logic         [NumRingPorts-1:0] last_tick;
  logic         [NumRingPorts-1:0] expire;
  logic         [NumRingPorts-1:0] retire;

  for (genvar p = 0; p < NumRingPorts; p++) begin : g_port
    // A margin of zero closes the window in the first cycle without a busy or open request.
    assign hold[p] = busy_i[p] || open_i[p];
    assign last_tick[p] = tick_us_i && (count_q[p] == margin_t'(1));
    assign expire[p] = !hold[p] && ((count_q[p] == '0) || last_tick[p]);
    assign retire[p] = window_q[p].valid && last_tick[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[p] <= '0;
        count_q[p]  <= '0;
      end else if (!enable_i) begin
        window_q[p] <= '0;
        count_q[p]  <= '0;
      end else if (!window_q[p].active) begin
        if (open_i[p]) begin
          window_q[p].valid  <= 1'b1;
          window_q[p].active <= 1'b1;
          window_q[p].start  <= time_i;
          count_q[p]         <= margin_us_i;
        end else if (retire[p]) begin
          window_q[p].valid <= 1'b0;
          count_q[p]        <= '0;
        end else if (tick_us_i && window_q[p].valid) begin
          count_q[p] <= count_q[p] - 1'b1;
        end
      end else if (hold[p]) begin
        count_q[p] <= margin_us_i;
      end else if (expire[p]) begin
        window_q[p].active <= 1'b0;
        window_q[p].stop   <= time_i;
        count_q[p]         <= margin_t'(RetireUs);
      end else if (tick_us_i) begin
        count_q[p] <= count_q[p] - 1'b1;
      end
    end

    // checks
    `LRS_ASSERT(ActiveIsValid, window_q[p].active |-> window_q[p].valid, clk_i, rst_ni)
    `LRS_ASSERT(InvalidCountsNothing, !window_q[p].valid |-> count_q[p] == '0, clk_i, rst_ni)
    `LRS_ASSERT(RetireWithinBound, !window_q[p].active |-> count_q[p] <= margin_t'(RetireUs), clk_i,
                rst_ni)
    `LRS_ASSERT(ClosedStaysValid,
                enable_i && window_q[p].active && !hold[p] && expire[p] |=> window_q[p].valid,
                clk_i, rst_ni)
    `LRS_ASSERT(OpenStartsNow,
                enable_i && open_i[p] && !window_q[p].active
                |=> window_q[p].active && window_q[p].start == $past(
                    time_i
                ),
                clk_i, rst_ni)
    `LRS_ASSERT(HoldKeepsOpen, enable_i && window_q[p].active && hold[p] |=> window_q[p].active,
                clk_i, rst_ni)
    `LRS_ASSERT(DisableClears, !enable_i |=> !window_q[p].valid, clk_i, rst_ni)
  end

  assign window_o = window_q;

  `LRS_ASSERT_KNOWN(InputsKnown, {enable_i, tick_us_i, open_i, busy_i}, clk_i, rst_ni)

endmodule
