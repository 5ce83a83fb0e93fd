// Receive stage of the ring manager
//
// Each ring-control frame is registered together with its sequence compares, which are made
// against the manager's state in the cycle the frame arrives. When the test round or the closing
// round moves at the edge between, the flags kept here give the compare against the new value.
// The test sequence only moves to a round whose frames are not sent yet, so a frame that met a
// round start is never current, and the close round only takes values that were compared too.
module lrs_ring_mgr_rx
  import lrs_ring_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic                rx_valid_i,
    input  logic                rx_port_i,
    input  logic                rx_own_i,
    // The manager reads no flags of what it receives.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_fields_t        rx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [31:0] rx_tstamp_i,
    input  ring_seq_t           test_seq_i,
    input  ring_seq_t           close_round_i,
    input  ring_seq_t           closing_round_i,
    input  logic                round_start_i,
    input  logic                close_from_closing_i,  // close round takes closing_round_i
    input  logic                close_from_test_i,     // close round takes test_seq_i
    output logic                valid_o,
    output ring_type_e          kind_o,
    output logic                port_o,
    output logic                own_o,
    output logic         [47:0] origin_o,
    output logic         [ 7:0] about_o,
    output logic         [31:0] carried_o,
    output logic         [31:0] tstamp_o,
    output ring_seq_t           topo_o,
    output logic                current_o,             // sequence of the round under way
    output logic                older_o                // sequence older than the close round
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef enum logic [1:0] {
    OLDER_CLOSE   = 2'd0,
    OLDER_CLOSING = 2'd1,
    OLDER_TEST    = 2'd2
  } older_e;

  logic              valid_q;
  logic              port_q;
  logic              own_q;
  ring_type_e        kind_q;
  logic       [47:0] origin_q;
  logic       [ 7:0] about_q;
  logic       [31:0] carried_q;
  logic       [31:0] tstamp_q;
  ring_seq_t         topo_q;
  logic              match_q;
  logic       [ 2:0] older_q;
  logic              round_moved_q;
  older_e            close_moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      port_q <= 1'b0;
      own_q <= 1'b0;
      kind_q <= RING_TEST;
      origin_q <= '0;
      about_q <= '0;
      carried_q <= '0;
      tstamp_q <= '0;
      topo_q <= '0;
      match_q <= 1'b0;
      older_q <= '0;
    end else begin
      valid_q <= rx_valid_i && enable_i;
      if (rx_valid_i) begin
        port_q <= rx_port_i;
        own_q <= rx_own_i;
        kind_q <= rx_i.kind;
        origin_q <= rx_i.origin;
        about_q <= rx_i.port;
        carried_q <= rx_i.tstamp;
        tstamp_q <= rx_tstamp_i;
        topo_q <= rx_i.topo_seq;
        match_q <= (rx_i.seq == test_seq_i);
        older_q[OLDER_CLOSE] <= seq_newer(close_round_i, rx_i.seq);
        older_q[OLDER_CLOSING] <= seq_newer(closing_round_i, rx_i.seq);
        older_q[OLDER_TEST] <= seq_newer(test_seq_i, rx_i.seq);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_moved_q <= 1'b0;
      close_moved_q <= OLDER_CLOSE;
    end else begin
      round_moved_q <= round_start_i;
      if (close_from_closing_i) begin
        close_moved_q <= OLDER_CLOSING;
      end else if (close_from_test_i) begin
        close_moved_q <= OLDER_TEST;
      end else begin
        close_moved_q <= OLDER_CLOSE;
      end
    end
  end

  assign valid_o = valid_q;
  assign kind_o = kind_q;
  assign port_o = port_q;
  assign own_o = own_q;
  assign origin_o = origin_q;
  assign about_o = about_q;
  assign carried_o = carried_q;
  assign tstamp_o = tstamp_q;
  assign topo_o = topo_q;
  assign current_o = match_q && !round_moved_q;

  always_comb begin
    unique case (close_moved_q)
      OLDER_CLOSING: older_o = older_q[OLDER_CLOSING];
      OLDER_TEST: older_o = older_q[OLDER_TEST];
      default: older_o = older_q[OLDER_CLOSE];
    endcase
  end

  // checks
  `LRS_ASSERT(OneCloseSource, !(close_from_closing_i && close_from_test_i), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ValidKnown, rx_valid_i, clk_i, rst_ni)

endmodule
