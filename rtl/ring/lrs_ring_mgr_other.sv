// Other-manager hold of the ring manager
//
// A test frame from another station sets the hold, which clears once N x P microseconds pass
// without such a frame. The next value is given as well, so the manager can set its ports in the
// same cycle as the flag.
module lrs_ring_mgr_other
  import lrs_ring_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic                 tick_i,
    input  logic [          3:0] threshold_i,
    input  logic [IntervalW-1:0] interval_i,
    input  logic                 seen_i,
    output logic                 other_o,
    output logic                 other_next_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned HoldW = IntervalW + 4;

  logic [HoldW-1:0] hold_len_q;
  logic             other_q;
  logic             expire;
  logic             running;

  // The product is registered, and the settings do not change while the engine runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_len_q <= '0;
    end else begin
      hold_len_q <= HoldW'(threshold_i) * HoldW'(interval_i);
    end
  end

  lrs_ring_timer #(
      .Width(HoldW)
  ) u_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (!enable_i),
      .start_i  (seen_i && enable_i),
      .tick_i   (tick_i),
      .length_i (hold_len_q),
      .running_o(running),
      .expire_o (expire)
  );

  always_comb begin
    other_next_o = other_q;
    if (seen_i) begin
      other_next_o = 1'b1;
    end else if (expire) begin
      other_next_o = 1'b0;
    end
    if (!enable_i) begin
      other_next_o = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_q <= 1'b0;
    end else begin
      other_q <= other_next_o;
    end
  end

  assign other_o = other_q;

  // checks
  `LRS_ASSERT(HeldWhileTimed, enable_i && other_q && !expire |-> running, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(SeenKnown, seen_i, clk_i, rst_ni)

endmodule
