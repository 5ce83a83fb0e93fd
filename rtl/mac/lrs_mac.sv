// Port MAC: one 100 Mbps RMII port
//
// The receive and transmit engines run on the port's reference clock and talk to the core through
// asynchronous FIFOs. On the core side we hold the status and timestamp entries of a received
// frame until its last word goes out, pass start tokens for transmit frames to the RMII side, and
// keep the port counters. Frames that the receive engine drops for lack of FIFO room reach us only
// as a count, which goes to the overflow counter.
module lrs_mac
  import lrs_pkg::*;
  import lrs_mac_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       rmii_clk_i,
    input  logic                       rmii_rst_ni,
    input  logic                       rmii_crs_dv_i,
    input  logic       [          1:0] rmii_rxd_i,
    input  logic                       rmii_rx_er_i,
    output logic                       rmii_tx_en_o,
    output logic       [          1:0] rmii_txd_o,
    input  logic                       phy_link_i,
    input  logic       [         31:0] time_gray_i,
    output logic                       rx_valid_o,
    input  logic                       rx_ready_i,
    output word_t                      rx_word_o,
    output rx_status_t                 rx_status_o,
    input  logic                       tx_valid_i,
    output logic                       tx_ready_o,
    input  tx_word_t                   tx_word_i,
    output logic                       link_up_o,
    output logic                       rmii_down_o,
    output mac_cnt_t                   cnt_o,
    input  logic       [NumMacCnt-1:0] cnt_clr_i
);

  import lrs_gray_pkg::*;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the resets in their disable iff, which is not a synchronous use.

  localparam int unsigned RxFifoDepth = 16;
  localparam int unsigned TxFifoDepth = 8;
  localparam int unsigned ResultFifoDepth = 4;
  localparam int unsigned RxFreeW = $clog2(RxFifoDepth) + 1;
  localparam int unsigned TxFreeW = $clog2(TxFifoDepth) + 1;
  localparam int unsigned ResultFreeW = $clog2(ResultFifoDepth) + 1;

  // A transmit frame starts once this many of its words, or all of it, are in the FIFO. The
  // egress reader refills a word in well under the 20.5 core cycles that one takes on the wire,
  // so four words plus the preamble time cover any service gap.
  localparam int unsigned TxStartWords = 4;
  localparam int unsigned StartCountW = $clog2(TxStartWords);
  localparam logic [StartCountW-1:0] StartCountLast = StartCountW'(TxStartWords - 1);

  // Timestamp correction in core cycles. Both engines capture the synchronized time base one RMII
  // cycle after the SFD edge at the pins (the input register on receive, the launch on transmit),
  // and the two-flop synchronizer shows the time base as it was one cycle before the capture. The
  // sample is therefore one RMII cycle, 1.28 core cycles, older than the SFD, and adding one
  // leaves the result 0 or 1 count early, plus the one count of Gray sampling uncertainty.
  localparam logic [31:0] TstampAdjust = 32'd1;

  // RMII-side resets, time base and link
  // The receive drop count is part of the core's counters, so it takes the core reset, brought into
  // the RMII domain, instead of the RMII reset.
  logic rmii_rst_n, core_rst_rmii_n;
  logic [31:0] time_gray_rmii;

  lrs_rst_sync u_rmii_rst_sync (
      .clk_i (rmii_clk_i),
      .rst_ni(rmii_rst_ni),
      .rst_no(rmii_rst_n)
  );

  lrs_rst_sync u_core_rst_sync (
      .clk_i (rmii_clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_rmii_n)
  );

  lrs_sync #(
      .Width(32)
  ) u_time_sync (
      .clk_i (rmii_clk_i),
      .rst_ni(rmii_rst_n),
      .d_i   (time_gray_i),
      .q_o   (time_gray_rmii)
  );

  lrs_sync u_link_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (phy_link_i),
      .q_o   (link_up_o)
  );

  // receive engine and FIFO
  logic rx_in_valid, rx_in_ready, rx_in_held;
  rx_entry_t rx_in_entry;
  logic [RxFreeW-1:0] rx_in_free;
  logic rx_out_valid, rx_out_ready, rx_out_held;
  rx_entry_t rx_out_entry;
  logic [RxFreeW-1:0] unused_rx_count;
  rx_drop_t rx_drop_gray;

  lrs_mac_rx #(
      .FifoDepth   (RxFifoDepth),
      .TstampAdjust(TstampAdjust)
  ) u_rx (
      .clk_i       (rmii_clk_i),
      .rst_ni      (rmii_rst_n),
      .cnt_rst_ni  (core_rst_rmii_n),
      .crs_dv_i    (rmii_crs_dv_i),
      .rxd_i       (rmii_rxd_i),
      .rx_er_i     (rmii_rx_er_i),
      .time_gray_i (time_gray_rmii),
      .fifo_valid_o(rx_in_valid),
      .fifo_ready_i(rx_in_ready),
      .fifo_entry_o(rx_in_entry),
      .fifo_free_i (rx_in_free),
      .fifo_held_i (rx_in_held),
      .drop_gray_o (rx_drop_gray)
  );

  lrs_afifo #(
      .Width($bits(rx_entry_t)),
      .Depth(RxFifoDepth)
  ) u_rx_fifo (
      .wclk_i     (rmii_clk_i),
      .wrst_ni    (rmii_rst_n),
      .in_valid_i (rx_in_valid),
      .in_ready_o (rx_in_ready),
      .in_data_i  (rx_in_entry),
      .wr_free_o  (rx_in_free),
      .wr_held_o  (rx_in_held),
      .rclk_i     (clk_i),
      .rrst_ni    (rst_ni),
      .out_valid_o(rx_out_valid),
      .out_ready_i(rx_out_ready),
      .out_data_o (rx_out_entry),
      .rd_count_o (unused_rx_count),
      .rd_held_o  (rx_out_held)
  );

  // receive output stage
  // Status and timestamp entries come ahead of the last word and wait here, so the status is
  // valid with that word. A frame cut off by an RMII reset is closed with an aborted last word.
  logic rx_meta, rx_load, rx_in_frame_q, rx_valid_q;
  word_t rx_word_q;
  rx_status_t rx_status_q;
  rx_err_t rx_pend_err_q;
  frame_len_t rx_pend_len_q;
  logic [31:0] rx_pend_tstamp_q;

  assign rx_meta = rx_out_valid
      && ((rx_out_entry.kind == RX_STATUS) || (rx_out_entry.kind == RX_TSTAMP));
  assign rx_load = !rx_valid_q || rx_ready_i;
  assign rx_out_ready = rx_meta || rx_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_word_q <= '0;
      rx_status_q <= '0;
      rx_in_frame_q <= 1'b0;
      rx_pend_err_q <= '0;
      rx_pend_len_q <= '0;
      rx_pend_tstamp_q <= '0;
    end else begin
      if (rx_meta && rx_out_entry.kind == RX_STATUS) begin
        {rx_pend_err_q, rx_pend_len_q} <= rx_out_entry.data[$bits(rx_err_t)+LenW-1:0];
      end
      if (rx_meta && rx_out_entry.kind == RX_TSTAMP) begin
        rx_pend_tstamp_q <= rx_out_entry.data;
      end

      if (rx_load) begin
        if (rx_out_valid && !rx_meta) begin
          rx_valid_q <= 1'b1;
          rx_word_q.data <= rx_out_entry.data;
          rx_word_q.bytes <= rx_out_entry.bytes;
          rx_word_q.last <= (rx_out_entry.kind == RX_LAST);
          rx_in_frame_q <= (rx_out_entry.kind != RX_LAST);
          if (rx_out_entry.kind == RX_LAST) begin
            rx_status_q.err <= rx_pend_err_q;
            rx_status_q.len <= rx_pend_len_q;
            rx_status_q.tstamp <= rx_pend_tstamp_q;
          end
        end else if (rx_out_held && rx_in_frame_q) begin
          rx_valid_q <= 1'b1;
          rx_word_q <= '{data: '0, bytes: 2'd0, last: 1'b1};
          rx_status_q <= '0;
          rx_status_q.err.aborted <= 1'b1;
          rx_in_frame_q <= 1'b0;
        end else begin
          rx_valid_q <= 1'b0;
        end
      end
    end
  end

  assign rx_valid_o  = rx_valid_q;
  assign rx_word_o   = rx_word_q;
  assign rx_status_o = rx_status_q;

  // receive drops
  // Both ends of the count are cleared by the core reset alone, so every change we see is a drop,
  // in or out of an RMII reset. Drops are several reference clocks apart, so every change is a
  // single Gray step.
  rx_drop_t rx_drop_core, rx_drop_seen_q;
  logic rx_drop, rx_drop_q;

  lrs_sync #(
      .Width(RxDropW)
  ) u_drop_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_drop_gray),
      .q_o   (rx_drop_core)
  );

  assign rx_drop = (rx_drop_core != rx_drop_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_drop_seen_q <= '0;
      rx_drop_q <= 1'b0;
    end else begin
      rx_drop_seen_q <= rx_drop_core;
      rx_drop_q <= rx_drop;
    end
  end

  // transmit start tokens
  logic tx_push, tx_end, tx_in_held, token_issue, token_sent_q;
  logic [StartCountW-1:0] tx_words_q;
  token_t tokens_q, tokens_next, token_gray_q, token_gray_rmii;
  logic [TxFreeW-1:0] unused_tx_free;

  // While the RMII side is in reset, every word offered is taken and dropped, and a frame still
  // open when the reset ends is dropped up to its end. A frame taken from the queue just before the
  // reset thus never reaches the pins, and no frame tail goes out as a frame of its own. After a
  // core reset the FIFO is held by its own handshake, and a frame offered then must wait for it,
  // which is why the drop only starts once the FIFO has been released after the core reset.
  logic tx_fifo_ready, tx_drop, tx_accept, tx_open_q, tx_open_next, tx_skip_q, tx_up_q, tx_down;

  assign tx_end = tx_word_i.last || tx_word_i.abort;
  assign tx_down = tx_in_held && tx_up_q;
  assign tx_drop = tx_skip_q || tx_down;
  assign tx_ready_o = tx_drop || tx_fifo_ready;
  assign tx_accept = tx_valid_i && tx_ready_o;
  assign tx_push = tx_valid_i && !tx_drop && tx_fifo_ready;
  assign tx_open_next = tx_accept ? !tx_end : tx_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_open_q <= 1'b0;
      tx_skip_q <= 1'b0;
      tx_up_q   <= 1'b0;
    end else begin
      tx_open_q <= tx_open_next;
      tx_up_q   <= tx_up_q || !tx_in_held;
      if (tx_down) begin
        tx_skip_q <= tx_open_next;
      end else if (tx_accept && tx_end) begin
        tx_skip_q <= 1'b0;
      end
    end
  end

  assign tokens_next = tokens_q + 1'b1;
  assign token_issue = tx_push && !token_sent_q && (tx_end || tx_words_q == StartCountLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_words_q <= '0;
      token_sent_q <= 1'b0;
      tokens_q <= '0;
      token_gray_q <= '0;
    end else if (tx_in_held) begin
      tx_words_q <= '0;
      token_sent_q <= 1'b0;
      tokens_q <= '0;
      token_gray_q <= '0;
    end else begin
      if (tx_push) begin
        if (tx_end) begin
          tx_words_q   <= '0;
          token_sent_q <= 1'b0;
        end else begin
          if (tx_words_q != StartCountLast) begin
            tx_words_q <= tx_words_q + 1'b1;
          end
          if (token_issue) begin
            token_sent_q <= 1'b1;
          end
        end
      end
      if (token_issue) begin
        tokens_q <= tokens_next;
        token_gray_q <= token_t'(bin2gray(GrayMaxW'(tokens_next)));
      end
    end
  end

  // transmit FIFO and engine
  logic tx_out_valid, tx_out_ready, tx_out_held;
  tx_word_t tx_out_word;
  logic [TxFreeW-1:0] unused_tx_count;
  logic result_in_valid, result_in_ready;
  tx_result_t result_in;

  lrs_afifo #(
      .Width($bits(tx_word_t)),
      .Depth(TxFifoDepth)
  ) u_tx_fifo (
      .wclk_i     (clk_i),
      .wrst_ni    (rst_ni),
      .in_valid_i (tx_valid_i && !tx_drop),
      .in_ready_o (tx_fifo_ready),
      .in_data_i  (tx_word_i),
      .wr_free_o  (unused_tx_free),
      .wr_held_o  (tx_in_held),
      .rclk_i     (rmii_clk_i),
      .rrst_ni    (rmii_rst_n),
      .out_valid_o(tx_out_valid),
      .out_ready_i(tx_out_ready),
      .out_data_o (tx_out_word),
      .rd_count_o (unused_tx_count),
      .rd_held_o  (tx_out_held)
  );

  // Same stage count as the FIFO pointers, so a token is never seen ahead of the handshake that
  // clears it after a reset.
  lrs_sync #(
      .Width (TokenW),
      .Stages(3)
  ) u_token_sync (
      .clk_i (rmii_clk_i),
      .rst_ni(rmii_rst_n),
      .d_i   (token_gray_q),
      .q_o   (token_gray_rmii)
  );

  lrs_mac_tx #(
      .TstampAdjust(TstampAdjust)
  ) u_tx (
      .clk_i         (rmii_clk_i),
      .rst_ni        (rmii_rst_n),
      .tx_en_o       (rmii_tx_en_o),
      .txd_o         (rmii_txd_o),
      .time_gray_i   (time_gray_rmii),
      .fifo_valid_i  (tx_out_valid),
      .fifo_ready_o  (tx_out_ready),
      .fifo_word_i   (tx_out_word),
      .fifo_held_i   (tx_out_held),
      .token_gray_i  (token_gray_rmii),
      .result_valid_o(result_in_valid),
      .result_ready_i(result_in_ready),
      .result_o      (result_in)
  );

  // transmit results
  logic result_valid, unused_result_held, unused_result_wr_held;
  tx_result_t result;
  logic [ResultFreeW-1:0] unused_result_free, unused_result_count;

  lrs_afifo #(
      .Width($bits(tx_result_t)),
      .Depth(ResultFifoDepth)
  ) u_result_fifo (
      .wclk_i     (rmii_clk_i),
      .wrst_ni    (rmii_rst_n),
      .in_valid_i (result_in_valid),
      .in_ready_o (result_in_ready),
      .in_data_i  (result_in),
      .wr_free_o  (unused_result_free),
      .wr_held_o  (unused_result_wr_held),
      .rclk_i     (clk_i),
      .rrst_ni    (rst_ni),
      .out_valid_o(result_valid),
      .out_ready_i(1'b1),
      .out_data_o (result),
      .rd_count_o (unused_result_count),
      .rd_held_o  (unused_result_held)
  );

  assign rmii_down_o = rx_out_held || tx_in_held;

  // counters
  // Each bad frame goes to exactly one error counter, the first of its errors in this order.
  logic rx_done_q, tx_done_q;
  rx_err_t rx_err_q;
  logic [NumMacCnt-1:0][31:0] step, increment;
  mac_cnt_t   cnt_q;

  // Frame ends are registered before they are counted, to keep the ingress handshake off the
  // counter carry chains.
  frame_len_t rx_len_q;
  tx_result_t tx_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_done_q   <= 1'b0;
      rx_err_q    <= '0;
      rx_len_q    <= '0;
      tx_done_q   <= 1'b0;
      tx_result_q <= '0;
    end else begin
      rx_done_q   <= rx_valid_o && rx_ready_i && rx_word_o.last;
      rx_err_q    <= rx_status_o.err;
      rx_len_q    <= rx_status_o.len;
      tx_done_q   <= result_valid;
      tx_result_q <= result;
    end
  end

  always_comb begin
    step = '0;
    if (rx_done_q) begin
      if (rx_err_q == '0) begin
        step[MAC_CNT_RX_FRAMES] = 32'd1;
        step[MAC_CNT_RX_BYTES]  = 32'(rx_len_q);
      end else if (rx_err_q.overflow) begin
        step[MAC_CNT_OVERFLOW] = 32'd1;
      end else if (rx_err_q.rx_er) begin
        step[MAC_CNT_RX_ER] = 32'd1;
      end else if (rx_err_q.runt) begin
        step[MAC_CNT_RUNT] = 32'd1;
      end else if (rx_err_q.oversize) begin
        step[MAC_CNT_OVERSIZE] = 32'd1;
      end else if (rx_err_q.aborted) begin
        step[MAC_CNT_ABORTED] = 32'd1;
      end else if (rx_err_q.align) begin
        step[MAC_CNT_ALIGN] = 32'd1;
      end else begin
        step[MAC_CNT_FCS] = 32'd1;
      end
    end
    if (tx_done_q && tx_result_q.kind == TX_GOOD) begin
      step[MAC_CNT_TX_FRAMES] = 32'd1;
      step[MAC_CNT_TX_BYTES]  = 32'(tx_result_q.len);
    end
    if (tx_done_q && tx_result_q.kind == TX_UNDERRUN) begin
      step[MAC_CNT_UNDERRUN] = 32'd1;
    end
  end

  // frames dropped at the SFD, which can coincide with an overflowed frame end
  always_comb begin
    increment = step;
    increment[MAC_CNT_OVERFLOW] = step[MAC_CNT_OVERFLOW] + 32'(rx_drop_q);
  end

  // A clear and an increment in one cycle leave the increment counted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumMacCnt; k++) begin
        cnt_q[k] <= cnt_clr_i[k] ? increment[k] : sat_inc(cnt_q[k], increment[k]);
      end
    end
  end

  assign cnt_o = cnt_q;

  // checks
  logic rx_wait, tx_wait;
  assign rx_wait = rx_valid_o && !rx_ready_i;
  assign tx_wait = tx_valid_i && !tx_ready_o && !rmii_down_o;

`ifndef SYNTHESIS
  // sum of the receive error counters, FCS up to overflow
  logic [34:0] error_total, error_next;
  logic [1:0] error_step;
  logic error_room;

  assign error_step = 2'(rx_done_q && rx_err_q != '0) + 2'(rx_drop_q);
  assign error_next = error_total + 35'(error_step);

  always_comb begin
    error_total = '0;
    error_room  = 1'b1;
    for (int k = int'(MAC_CNT_FCS); k <= int'(MAC_CNT_OVERFLOW); k++) begin
      error_total += 35'(cnt_q[k]);
      error_room &= (cnt_q[k] != '1) && !cnt_clr_i[k];
    end
  end
`endif

  `LRS_ASSERT(RxHeldUntilReady, rx_wait |=> rx_valid_o && $stable({rx_word_o, rx_status_o}), clk_i,
              rst_ni)
  `LRS_ASSERT(TxHeldUntilReady, tx_wait |=> rmii_down_o || (tx_valid_i && $stable(tx_word_i)),
              clk_i, rst_ni)
  `LRS_ASSERT(RxStatusKnown, rx_valid_o && rx_word_o.last |-> !$isunknown(rx_status_o), clk_i,
              rst_ni)
  `LRS_ASSERT(RxWordKnown, rx_valid_o |-> !$isunknown(rx_word_o), clk_i, rst_ni)
  `LRS_ASSERT(OneErrorCountPerBadFrame, error_room |=> error_total == $past(error_next), clk_i,
              rst_ni)
  `LRS_ASSERT(NoPushWhileDown, tx_in_held |-> !tx_push, clk_i, rst_ni)
  `LRS_ASSERT(FrameTakenWhileDownDropped, tx_down && tx_accept && !tx_end |=> tx_drop, clk_i,
              rst_ni)
  `LRS_ASSERT(WaitAfterCoreReset, tx_in_held && !tx_up_q |-> !tx_ready_o, clk_i, rst_ni)
  `LRS_ASSERT(DropOneStep, rx_drop |-> $onehot(rx_drop_core ^ rx_drop_seen_q), clk_i, rst_ni)
  `LRS_ASSERT(SkipEndsAtFrameEnd, tx_skip_q && !tx_in_held && tx_accept && tx_end |=> !tx_skip_q,
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(HandshakeKnown, {rx_valid_o, rx_ready_i, tx_valid_i, tx_ready_o}, clk_i, rst_ni)

endmodule
