// Round-trip statistics of the two test directions
//
// A returned test frame gives its round trip as the receive SFD time minus the transmit time it
// carries. The difference is registered first and compared with the minimum and maximum of its
// direction in the next cycle, so no 32-bit subtraction feeds a 32-bit comparison directly.
module lrs_ring_rtt
  import lrs_ring_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           valid_i,
    input  logic                           dir_i,
    input  logic [             31:0]       rx_tstamp_i,
    input  logic [             31:0]       tx_tstamp_i,
    output logic [NumDirections-1:0][31:0] last_o,
    output logic [NumDirections-1:0][31:0] min_o,
    output logic [NumDirections-1:0][31:0] max_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef logic [NumDirections-1:0][31:0] per_dir_t;

  logic            sample_valid_q;
  logic            sample_dir_q;
  logic     [31:0] sample_q;
  per_dir_t        last_q;
  per_dir_t        min_q;
  per_dir_t        max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      sample_dir_q <= 1'b0;
      sample_q <= '0;
    end else begin
      sample_valid_q <= enable_i && valid_i;
      if (valid_i) begin
        sample_dir_q <= dir_i;
        sample_q <= rx_tstamp_i - tx_tstamp_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      min_q  <= '1;
      max_q  <= '0;
    end else if (!enable_i) begin
      last_q <= '0;
      min_q  <= '1;
      max_q  <= '0;
    end else if (sample_valid_q) begin
      last_q[sample_dir_q] <= sample_q;
      if (sample_q < min_q[sample_dir_q]) begin
        min_q[sample_dir_q] <= sample_q;
      end
      if (sample_q > max_q[sample_dir_q]) begin
        max_q[sample_dir_q] <= sample_q;
      end
    end
  end

  assign last_o = last_q;
  assign min_o  = min_q;
  assign max_o  = max_q;

  // checks
  for (genvar d = 0; d < NumDirections; d++) begin : gen_check
    `LRS_ASSERT(MinNotAboveMax, max_q[d] != '0 |-> min_q[d] <= max_q[d], clk_i, rst_ni)
  end
  `LRS_ASSERT_KNOWN(ValidKnown, valid_i, clk_i, rst_ni)

endmodule
