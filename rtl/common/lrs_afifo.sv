// Asynchronous flop FIFO with a reset handshake between its two sides
//
// Pointers cross as Gray code through three-stage synchronizers. A reset of either side empties the
// FIFO. The reset side raises a request, the other side holds, clears its pointer and answers with
// an acknowledge that follows the request, and the reset side stays held until it has seen that
// acknowledge rise and fall again. The request crosses in two stages, one fewer than the pointers,
// so a pointer that a reset clears asynchronously is never used by the other side before that side
// sees the request. The held state needs both clocks running to end.
module lrs_afifo #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 8,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW  = AddrW + 1
) (
    // write side
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic [ PtrW-1:0] wr_free_o,   // free entries, lags the reads
    output logic             wr_held_o,   // this side or the read side in reset

    // read side
    input  logic             rclk_i,
    input  logic             rrst_ni,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic [ PtrW-1:0] rd_count_o,   // entries present, lags the writes
    output logic             rd_held_o     // this side or the write side in reset
);

  import lrs_gray_pkg::*;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the resets in their disable iff, which is not a synchronous use.

  localparam int unsigned HandshakeStages = 2;
  localparam int unsigned PtrStages = HandshakeStages + 1;
  localparam logic [PtrW-1:0] DepthCount = PtrW'(Depth);

  logic [Width-1:0] mem_q[Depth];

  // write side state
  logic w_req_q, w_wait_q, w_ack_q;
  logic [PtrW-1:0] wptr_bin_q, wptr_gray_q, wptr_next;
  logic r_req_w, r_ack_w;
  logic [PtrW-1:0] rptr_gray_w, rptr_bin_w;
  logic w_hold, push;
  logic [PtrW-1:0] w_used;

  // read side state
  logic r_req_q, r_wait_q, r_ack_q;
  logic [PtrW-1:0] rptr_bin_q, rptr_gray_q, rptr_next;
  logic w_req_r, w_ack_r;
  logic [PtrW-1:0] wptr_gray_r, wptr_bin_r;
  logic r_hold, pop;
  logic [PtrW-1:0] r_used;

  // crossings into the write side
  lrs_sync #(
      .Width (2),
      .Stages(HandshakeStages)
  ) u_sync_handshake_w (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   ({r_req_q, r_ack_q}),
      .q_o   ({r_req_w, r_ack_w})
  );

  lrs_sync #(
      .Width (PtrW),
      .Stages(PtrStages)
  ) u_sync_rptr (
      .clk_i (wclk_i),
      .rst_ni(wrst_ni),
      .d_i   (rptr_gray_q),
      .q_o   (rptr_gray_w)
  );

  // write side
  // Once our own handshake is done, a late acknowledge is ignored, because it answers a request
  // that the read side saw after we had stopped waiting for it.
  assign w_hold = w_req_q || w_wait_q || r_req_w;
  assign rptr_bin_w = PtrW'(gray2bin(GrayMaxW'(rptr_gray_w)));
  assign w_used = wptr_bin_q - rptr_bin_w;
  assign in_ready_o = !w_hold && (w_used != DepthCount);
  assign push = in_valid_i && in_ready_o;
  assign wptr_next = wptr_bin_q + 1'b1;
  assign wr_free_o = w_hold ? '0 : DepthCount - w_used;
  assign wr_held_o = w_hold;

  always_ff @(posedge wclk_i or negedge wrst_ni) begin
    if (!wrst_ni) begin
      w_req_q <= 1'b1;
      w_wait_q <= 1'b0;
      w_ack_q <= 1'b0;
      wptr_bin_q <= '0;
      wptr_gray_q <= '0;
    end else begin
      w_ack_q <= r_req_w;
      if (w_req_q && r_ack_w) begin
        w_req_q  <= 1'b0;
        w_wait_q <= 1'b1;
      end
      if (w_wait_q && !r_ack_w) begin
        w_wait_q <= 1'b0;
      end
      if (w_hold) begin
        wptr_bin_q  <= '0;
        wptr_gray_q <= '0;
      end else if (push) begin
        wptr_bin_q  <= wptr_next;
        wptr_gray_q <= PtrW'(bin2gray(GrayMaxW'(wptr_next)));
      end
    end
  end

  always_ff @(posedge wclk_i) begin
    if (push) begin
      mem_q[wptr_bin_q[AddrW-1:0]] <= in_data_i;
    end
  end

  // crossings into the read side
  lrs_sync #(
      .Width (2),
      .Stages(HandshakeStages)
  ) u_sync_handshake_r (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   ({w_req_q, w_ack_q}),
      .q_o   ({w_req_r, w_ack_r})
  );

  lrs_sync #(
      .Width (PtrW),
      .Stages(PtrStages)
  ) u_sync_wptr (
      .clk_i (rclk_i),
      .rst_ni(rrst_ni),
      .d_i   (wptr_gray_q),
      .q_o   (wptr_gray_r)
  );

  // read side
  assign r_hold = r_req_q || r_wait_q || w_req_r;
  assign wptr_bin_r = PtrW'(gray2bin(GrayMaxW'(wptr_gray_r)));
  assign r_used = wptr_bin_r - rptr_bin_q;
  assign out_valid_o = !r_hold && (r_used != '0);
  assign pop = out_valid_o && out_ready_i;
  assign rptr_next = rptr_bin_q + 1'b1;
  assign rd_count_o = r_hold ? '0 : r_used;
  assign rd_held_o = r_hold;

  // The read mux crosses from the write clock. An entry is read only after its pointer has been
  // through the synchronizer, so the entry is stable long before.
  assign out_data_o = mem_q[rptr_bin_q[AddrW-1:0]];

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      r_req_q <= 1'b1;
      r_wait_q <= 1'b0;
      r_ack_q <= 1'b0;
      rptr_bin_q <= '0;
      rptr_gray_q <= '0;
    end else begin
      r_ack_q <= w_req_r;
      if (r_req_q && w_ack_r) begin
        r_req_q  <= 1'b0;
        r_wait_q <= 1'b1;
      end
      if (r_wait_q && !w_ack_r) begin
        r_wait_q <= 1'b0;
      end
      if (r_hold) begin
        rptr_bin_q  <= '0;
        rptr_gray_q <= '0;
      end else if (pop) begin
        rptr_bin_q  <= rptr_next;
        rptr_gray_q <= PtrW'(bin2gray(GrayMaxW'(rptr_next)));
      end
    end
  end

  // parameter checks
  if (Depth < 4 || (1 << AddrW) != Depth) begin : gen_depth_check
    $error("lrs_afifo depth must be a power of two, at least 4");
  end

  // write side checks
  `LRS_ASSERT_KNOWN(InValidKnown, in_valid_i, wclk_i, wrst_ni)
  `LRS_ASSERT(InDataKnown, push |-> !$isunknown(in_data_i), wclk_i, wrst_ni)
  `LRS_ASSERT(NoPushWhenHeld, w_hold |-> !in_ready_o, wclk_i, wrst_ni)
  `LRS_ASSERT(WriteUsedInRange, w_hold || w_used <= DepthCount, wclk_i, wrst_ni)
  `LRS_ASSERT(WriteClearedWhileHeld, w_hold |=> wptr_bin_q == '0, wclk_i, wrst_ni)
  `LRS_ASSERT(WriteOneOwnState, !(w_req_q && w_wait_q), wclk_i, wrst_ni)
  `LRS_ASSERT(WriteGrayMatches, wptr_gray_q == PtrW'(bin2gray(GrayMaxW'(wptr_bin_q))), wclk_i,
              wrst_ni)

  // read side checks
  `LRS_ASSERT_KNOWN(OutReadyKnown, out_ready_i, rclk_i, rrst_ni)
  `LRS_ASSERT(NoPopWhenHeld, r_hold |-> !out_valid_o, rclk_i, rrst_ni)
  `LRS_ASSERT(ReadUsedInRange, r_hold || r_used <= DepthCount, rclk_i, rrst_ni)
  `LRS_ASSERT(ReadOneOwnState, !(r_req_q && r_wait_q), rclk_i, rrst_ni)
  `LRS_ASSERT(ReadGrayMatches, rptr_gray_q == PtrW'(bin2gray(GrayMaxW'(rptr_bin_q))), rclk_i,
              rrst_ni)
  `LRS_ASSERT(ReadClearedWhileHeld, r_hold |=> rptr_bin_q == '0, rclk_i, rrst_ni)
  `LRS_ASSERT(OutDataKnown, out_valid_o |-> !$isunknown(out_data_o), rclk_i, rrst_ni)
  `LRS_ASSERT(OutValidHeld, out_valid_o && !out_ready_i |=> out_valid_o || r_hold, rclk_i, rrst_ni)
  `LRS_ASSERT(OutDataHeld, out_valid_o && !out_ready_i && !r_hold |=> $stable(out_data_o) || r_hold,
              rclk_i, rrst_ni)

endmodule
