// Microsecond one-shot timer of the ring engine
module lrs_ring_timer #(
    parameter int unsigned Width = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             start_i,
    input  logic             tick_i,
    input  logic [Width-1:0] length_i,
    output logic             running_o,
    output logic             expire_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef logic [Width-1:0] count_t;

  count_t count_q;
  logic   expire_q;

  // A length of 0 runs as 1 so that every start ends in an expiry. The count ends on the
  // length-th tick, which is between length - 1 and length microseconds after the start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      expire_q <= 1'b0;
    end else begin
      expire_q <= 1'b0;
      if (clear_i) begin
        count_q <= '0;
      end else if (start_i) begin
        count_q <= (length_i == '0) ? count_t'(1) : length_i;
      end else if (tick_i && count_q != '0) begin
        count_q  <= count_q - 1'b1;
        expire_q <= (count_q == count_t'(1));
      end
    end
  end

  assign running_o = (count_q != '0);
  assign expire_o  = expire_q;

  // checks
  `LRS_ASSERT(ExpireAfterCount, expire_o |-> $past(tick_i) && !running_o, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ControlKnown, {clear_i, start_i, tick_i}, clk_i, rst_ni)

endmodule
