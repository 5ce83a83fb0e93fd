// SFD timestamp capture in an RMII domain
//
// We sample the synchronized Gray time base at the capture strobe, then convert it to binary and
// add the correction in two further register stages, which keeps the 32-bit paths short at the
// RMII clock. The result is read many cycles after the SFD, so the extra stages cost nothing.
module lrs_mac_tstamp #(
    parameter logic [31:0] Adjust = 32'd1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        capture_i,
    input  logic [31:0] time_gray_i,
    output logic [31:0] tstamp_o
);

  import lrs_gray_pkg::*;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  logic [31:0] gray_q, bin_q, tstamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gray_q <= '0;
      bin_q <= '0;
      tstamp_q <= '0;
    end else begin
      if (capture_i) begin
        gray_q <= time_gray_i;
      end
      bin_q <= gray2bin(gray_q);
      tstamp_q <= bin_q + Adjust;
    end
  end

  assign tstamp_o = tstamp_q;

  // checks
  `LRS_ASSERT_KNOWN(CaptureKnown, capture_i, clk_i, rst_ni)
  `LRS_ASSERT(SampleKnown, capture_i |-> !$isunknown(time_gray_i), clk_i, rst_ni)

endmodule
