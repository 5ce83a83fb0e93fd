// Link-down indications of the ring manager during the loss state
//
// We count the ends that have reported a failed link, up to two. An end is a reported station
// and port, or one of the manager's own ring ports, so the repeats of one report count once. An
// end shows in the cycle of its indication, and the count clears while not tracking.
module lrs_ring_mgr_ind
  import lrs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         track_i,
    input  logic                         report_i,
    input  mac_addr_t                    origin_i,
    input  logic      [             7:0] about_i,
    input  logic      [NumRingPorts-1:0] down_i,
    output logic                         one_o,     // at least one end
    output logic                         two_o      // two ends
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned CountW = 2;

  typedef logic [CountW-1:0] count_t;

  // An own port is marked as such instead of carrying the station address, which keeps the
  // address compare off this path.
  typedef struct packed {
    logic       own;
    mac_addr_t  station;
    logic [7:0] port;
  } indication_t;

  count_t      count_q;
  count_t      count;
  indication_t first_q;
  indication_t first;
  indication_t report;

  assign report = '{own: 1'b0, station: origin_i, port: about_i};

  always_comb begin
    indication_t candidate;
    logic        valid;
    count = count_q;
    first = first_q;
    for (int i = 0; i <= NumRingPorts; i++) begin
      if (i == NumRingPorts) begin
        candidate = report;
        valid = report_i;
      end else begin
        candidate = '{own: 1'b1, station: '0, port: 8'(i)};
        valid = down_i[i];
      end
      if (track_i && valid) begin
        if (count == '0) begin
          count = count_t'(1);
          first = candidate;
        end else if (count == count_t'(1) && candidate != first) begin
          count = count_t'(2);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      first_q <= '0;
    end else if (!track_i) begin
      count_q <= '0;
      first_q <= '0;
    end else begin
      count_q <= count;
      first_q <= first;
    end
  end

  assign one_o = track_i && (count != '0);
  assign two_o = track_i && (count == count_t'(2));

  // checks
  `LRS_ASSERT(CountBounded, count_q <= count_t'(2), clk_i, rst_ni)
  `LRS_ASSERT(RepeatCountsOnce,
              count_q == count_t'(1) && report_i && report == first_q && down_i == '0 |-> !two_o,
              clk_i, rst_ni)
  `LRS_ASSERT(NoEndWithoutIndication,
              track_i && count_q == '0 && !report_i && down_i == '0 |-> !one_o, clk_i, rst_ni)
  `LRS_ASSERT(EndsHeldWhileTracking, one_o |=> one_o || !track_i, clk_i, rst_ni)
  `LRS_ASSERT(TwoHeldWhileTracking, two_o |=> two_o || !track_i, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(InputsKnown, {track_i, report_i, down_i}, clk_i, rst_ni)

endmodule
