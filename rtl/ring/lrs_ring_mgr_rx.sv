// Receive stage of the ring manager
//
// Each ring-control frame is registered together with its sequence compares, which are made
// against the manager's state in the cycle the frame arrives. When the test round, the closing
// round or the first locate round moves at the edge between, the flags kept here give the compare
// against the new value. The test sequence only moves to a round whose frames are not sent yet,
// and the first locate round is only taken in a cycle in which no round starts.
module lrs_ring_mgr_rx
  import lrs_ring_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                enable_i,
    input  logic                rx_valid_i,
    input  logic                rx_port_i,
    input  logic                rx_own_i,
    // The manager reads only the unknown flag of what it receives.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_fields_t        rx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [31:0] rx_tstamp_i,
    input  ring_seq_t           test_seq_i,
    input  ring_seq_t           close_round_i,
    input  ring_seq_t           closing_round_i,
    input  logic                locate_seen_i,         // a locate round since the enable
    input  ring_seq_t           locate_round_i,        // the first of them
    input  logic                round_start_i,
    input  logic                close_from_closing_i,  // close round takes closing_round_i
    input  logic                close_from_test_i,     // close round takes test_seq_i
    output logic                valid_o,
    output ring_type_e          kind_o,
    output logic                port_o,
    output logic                own_o,
    output logic                unknown_o,
    output logic         [47:0] origin_o,
    output logic         [ 7:0] about_o,
    output logic         [31:0] carried_o,
    output logic         [31:0] tstamp_o,
    output logic                current_o,             // sequence of the round under way
    output logic                behind_o,              // sequence older than the round under way
    output logic                older_o,               // sequence older than the close round
    output logic                located_o              // from the first locate round to the current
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
  logic              unknown_q;
  ring_type_e        kind_q;
  logic       [47:0] origin_q;
  logic       [ 7:0] about_q;
  logic       [31:0] carried_q;
  logic       [31:0] tstamp_q;
  logic              match_q;
  logic              match_next_q;
  logic              ahead_q;
  logic              before_locate_q;
  logic              locate_seen_q;
  logic       [ 2:0] older_q;
  logic              round_moved_q;
  older_e            close_moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      port_q <= 1'b0;
      own_q <= 1'b0;
      unknown_q <= 1'b0;
      kind_q <= RING_TEST;
      origin_q <= '0;
      about_q <= '0;
      carried_q <= '0;
      tstamp_q <= '0;
      match_q <= 1'b0;
      match_next_q <= 1'b0;
      ahead_q <= 1'b0;
      before_locate_q <= 1'b0;
      locate_seen_q <= 1'b0;
      older_q <= '0;
    end else begin
      valid_q <= rx_valid_i && enable_i;
      if (rx_valid_i) begin
        port_q <= rx_port_i;
        own_q <= rx_own_i;
        unknown_q <= rx_i.flags[FlagUnknown];
        kind_q <= rx_i.kind;
        origin_q <= rx_i.origin;
        about_q <= rx_i.port;
        carried_q <= rx_i.tstamp;
        tstamp_q <= rx_tstamp_i;
        match_q <= (rx_i.seq == test_seq_i);
        match_next_q <= (rx_i.seq == test_seq_i + 1'b1);
        ahead_q <= seq_newer(rx_i.seq, test_seq_i);
        before_locate_q <= seq_newer(locate_round_i, rx_i.seq);
        locate_seen_q <= locate_seen_i;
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
  assign unknown_o = unknown_q;
  assign origin_o = origin_q;
  assign about_o = about_q;
  assign carried_o = carried_q;
  assign tstamp_o = tstamp_q;

  // After a round start the round under way is one newer than the one compared.
  logic ahead;

  assign current_o = match_q && !round_moved_q;
  assign behind_o = round_moved_q ? (older_q[OLDER_TEST] || match_q) : older_q[OLDER_TEST];
  assign ahead = round_moved_q ? (ahead_q && !match_next_q) : ahead_q;

  // A first locate round taken at the edge between is the round under way.
  always_comb begin
    if (!locate_seen_i) begin
      located_o = 1'b0;
    end else if (!locate_seen_q) begin
      located_o = match_q;
    end else begin
      located_o = !before_locate_q && !ahead;
    end
  end

  always_comb begin
    unique case (close_moved_q)
      OLDER_CLOSING: older_o = older_q[OLDER_CLOSING];
      OLDER_TEST: older_o = older_q[OLDER_TEST];
      default: older_o = older_q[OLDER_CLOSE];
    endcase
  end

  // checks
  `LRS_ASSERT(OneCloseSource, !(close_from_closing_i && close_from_test_i), clk_i, rst_ni)
  `LRS_ASSERT(LocateNotAtRoundStart, locate_seen_i && !locate_seen_q && valid_q |-> !round_moved_q,
              clk_i, rst_ni)
  `LRS_ASSERT(LocateKept, valid_q && locate_seen_q |-> locate_seen_i, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ValidKnown, rx_valid_i, clk_i, rst_ni)

endmodule
