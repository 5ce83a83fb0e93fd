// Port MAC transmit engine, RMII domain
//
// A frame starts once the core side has passed a start token, which it does when the FIFO holds
// the frame's first words or all of it. We send preamble and SFD, the data words, zero padding up
// to the minimum size and the FCS, then hold TX_EN low for the inter-frame gap. An abort entry or
// an empty FIFO in mid-frame ends the frame with the complemented FCS instead, and so does a core
// reset at any byte after the SFD.
module lrs_mac_tx
  import lrs_pkg::*;
  import lrs_mac_pkg::*;
#(
    parameter logic [31:0] TstampAdjust = 32'd1,
    parameter int unsigned GapCycles = 48
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic              tx_en_o,
    output logic       [ 1:0] txd_o,
    input  logic       [31:0] time_gray_i,
    input  logic              fifo_valid_i,
    output logic              fifo_ready_o,
    input  tx_word_t          fifo_word_i,
    input  logic              fifo_held_i,
    input  token_t            token_gray_i,
    output logic              result_valid_o,
    input  logic              result_ready_i,
    output tx_result_t        result_o
);

  import lrs_crc_pkg::*;
  import lrs_gray_pkg::*;
  import lrs_ring_pkg::OffsetTstamp;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned GapW = $clog2(GapCycles + 1);
  localparam logic [GapW-1:0] GapLast = GapW'(GapCycles - 1);
  localparam frame_len_t FrameCntMax = '1;

  typedef enum logic [2:0] {
    TX_IDLE     = 3'd0,
    TX_PREAMBLE = 3'd1,
    TX_DATA     = 3'd2,
    TX_PAD      = 3'd3,
    TX_FCS      = 3'd4,
    TX_GAP      = 3'd5
  } tx_state_e;

  tx_state_e state_q, state_d;

  logic [1:0] dibit_q;
  logic [2:0] count_q, count_d;
  logic [7:0] byte_q, byte_d;
  frame_len_t frame_cnt_q;
  logic [31:0] word_q, word_d;
  logic [1:0] word_left_q, word_left_d;
  logic word_last_q, word_last_d;
  logic [31:0] crc_q, fcs_q, fcs_d;
  logic invert_q, invert_d, underrun_q, underrun_d;
  logic tstamp_en_q, tstamp_en_d;
  logic drop_q, core_reset_q, core_reset;
  logic [GapW-1:0] gap_q;

  token_t tokens_used_q;
  logic token_avail, start;
  logic byte_end, active;

  logic data_byte, pop_data, drop_pop, frame_done;
  logic [7:0] frame_byte;

  logic tx_en_q, sfd_out_q;
  logic [ 1:0] txd_q;
  logic [31:0] tstamp;

  assign token_avail = (token_t'(gray2bin(GrayMaxW'(token_gray_i))) != tokens_used_q);
  // A waiting frame starts in the last gap cycle, so back-to-back frames keep exactly 48 idle
  // clocks between them.
  assign start = ((state_q == TX_IDLE) || (state_q == TX_GAP && gap_q == GapLast)) && token_avail
      && !drop_q && !fifo_held_i;
  assign active = (state_q == TX_PREAMBLE) || (state_q == TX_DATA) || (state_q == TX_PAD)
      || (state_q == TX_FCS);
  assign byte_end = active && (dibit_q == 2'd3);

  // A core reset is remembered for the rest of the frame, so a short held pulse in the preamble
  // still kills it after the SFD.
  assign core_reset = fifo_held_i || core_reset_q;

  // timestamp bytes replace frame bytes OffsetTstamp to OffsetTstamp + 3, big-endian
  always_comb begin
    logic [1:0] tstamp_byte;
    tstamp_byte = 2'd3 - frame_cnt_q[1:0];
    frame_byte  = byte_d;
    if (tstamp_en_q && frame_cnt_q >= frame_len_t'(OffsetTstamp)
        && frame_cnt_q < frame_len_t'(OffsetTstamp + 4)) begin
      frame_byte = tstamp[8*tstamp_byte+:8];
    end
  end

  // byte sequencer, runs at the end of every byte
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    byte_d = 8'h00;
    word_d = word_q;
    word_left_d = word_left_q;
    word_last_d = word_last_q;
    fcs_d = fcs_q;
    invert_d = invert_q;
    underrun_d = underrun_q;
    tstamp_en_d = tstamp_en_q;
    data_byte = 1'b0;
    pop_data = 1'b0;
    frame_done = 1'b0;

    if (state_q == TX_GAP && gap_q == GapLast) begin
      state_d = TX_IDLE;
    end

    if (start) begin
      state_d = TX_PREAMBLE;
      count_d = '0;
      byte_d = 8'h55;
      word_left_d = '0;
      word_last_d = 1'b0;
      invert_d = 1'b0;
      underrun_d = 1'b0;
      tstamp_en_d = 1'b0;
    end else if (byte_end) begin
      unique case (state_q)
        TX_PREAMBLE: begin
          count_d = count_q + 1'b1;
          byte_d  = (count_q == 3'd6) ? 8'hD5 : 8'h55;
          if (count_q == 3'd7) begin
            state_d = TX_DATA;
          end
        end
        TX_FCS: begin
          count_d = count_q + 1'b1;
          byte_d  = fcs_q[7:0];
          fcs_d   = fcs_q >> 8;
          // Part of the true FCS is already out, so we complement the rest to make sure the
          // frame fails its check.
          if (core_reset && !invert_q) begin
            byte_d   = ~fcs_q[7:0];
            fcs_d    = ~fcs_q >> 8;
            invert_d = 1'b1;
          end
          if (count_q == 3'd3) begin
            state_d = TX_GAP;
            frame_done = 1'b1;
          end
        end
        default: ;
      endcase

      // next data byte, pad byte or the first FCS byte
      if (state_d == TX_DATA || state_d == TX_PAD) begin
        if (core_reset) begin
          // The core went into reset and emptied the FIFO. The frame is killed, not counted.
          state_d = TX_FCS;
          invert_d = 1'b1;
          word_left_d = '0;
        end else if (word_left_q != '0) begin
          byte_d = word_q[7:0];
          word_d = word_q >> 8;
          word_left_d = word_left_q - 1'b1;
          data_byte = 1'b1;
        end else if (word_last_q) begin
          if (frame_cnt_q < frame_len_t'(MinTxBytes)) begin
            state_d   = TX_PAD;
            data_byte = 1'b1;
          end else begin
            state_d = TX_FCS;
          end
        end else if (!fifo_valid_i) begin
          state_d = TX_FCS;
          invert_d = 1'b1;
          underrun_d = 1'b1;
        end else if (fifo_word_i.abort) begin
          state_d  = TX_FCS;
          invert_d = 1'b1;
          pop_data = 1'b1;
        end else begin
          byte_d = fifo_word_i.data[7:0];
          word_d = fifo_word_i.data >> 8;
          word_left_d = fifo_word_i.last ? fifo_word_i.bytes : 2'd3;
          word_last_d = fifo_word_i.last;
          if (frame_cnt_q == '0) begin
            tstamp_en_d = fifo_word_i.tstamp;
          end
          data_byte = 1'b1;
          pop_data  = 1'b1;
        end

        // A complemented FCS is the register itself.
        if (state_d == TX_FCS) begin
          count_d = '0;
          byte_d  = invert_d ? crc_q[7:0] : ~crc_q[7:0];
          fcs_d   = (invert_d ? crc_q : ~crc_q) >> 8;
        end
      end
    end
  end

  // The rest of an underrun frame is read out and dropped.
  assign drop_pop = drop_q && fifo_valid_i && !fifo_held_i;
  assign fifo_ready_o = pop_data || drop_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TX_IDLE;
      dibit_q <= '0;
      count_q <= '0;
      byte_q <= '0;
      frame_cnt_q <= '0;
      word_q <= '0;
      word_left_q <= '0;
      word_last_q <= 1'b0;
      crc_q <= CrcInit;
      fcs_q <= '0;
      invert_q <= 1'b0;
      underrun_q <= 1'b0;
      tstamp_en_q <= 1'b0;
      drop_q <= 1'b0;
      core_reset_q <= 1'b0;
      gap_q <= '0;
      tokens_used_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      word_q <= word_d;
      word_left_q <= word_left_d;
      word_last_q <= word_last_d;
      fcs_q <= fcs_d;
      invert_q <= invert_d;
      underrun_q <= underrun_d;
      tstamp_en_q <= tstamp_en_d;

      if (start || byte_end) begin
        dibit_q <= '0;
        byte_q  <= data_byte ? frame_byte : byte_d;
      end else begin
        dibit_q <= dibit_q + 1'b1;
        byte_q  <= byte_q >> 2;
      end

      if (start) begin
        frame_cnt_q <= '0;
        crc_q <= CrcInit;
      end else if (data_byte) begin
        if (frame_cnt_q != FrameCntMax) begin
          frame_cnt_q <= frame_cnt_q + 1'b1;
        end
        crc_q <= crc32_step(crc_q, {24'd0, frame_byte}, 8);
      end

      if (state_q == TX_GAP && gap_q != GapLast) begin
        gap_q <= gap_q + 1'b1;
      end else begin
        gap_q <= '0;
      end

      if (fifo_held_i) begin
        tokens_used_q <= '0;
      end else if (start) begin
        tokens_used_q <= tokens_used_q + 1'b1;
      end

      if (start) begin
        core_reset_q <= 1'b0;
      end else if (fifo_held_i) begin
        core_reset_q <= 1'b1;
      end

      if (fifo_held_i) begin
        drop_q <= 1'b0;
      end else if (byte_end && underrun_d && !underrun_q) begin
        drop_q <= 1'b1;
      end else if (drop_pop && (fifo_word_i.last || fifo_word_i.abort)) begin
        drop_q <= 1'b0;
      end
    end
  end

  // results back to the core
  assign result_valid_o = frame_done;
  always_comb begin
    result_o.len = frame_cnt_q;
    if (underrun_q) begin
      result_o.kind = TX_UNDERRUN;
    end else if (invert_q) begin
      result_o.kind = TX_ABORTED;
    end else begin
      result_o.kind = TX_GOOD;
    end
  end

  // output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_en_q <= 1'b0;
      txd_q <= '0;
      sfd_out_q <= 1'b0;
    end else begin
      tx_en_q <= active;
      txd_q <= active ? byte_q[1:0] : 2'b00;
      sfd_out_q <= (state_q == TX_PREAMBLE) && (count_q == 3'd7) && (dibit_q == 2'd3);
    end
  end

  assign tx_en_o = tx_en_q;
  assign txd_o   = txd_q;

  // SFD timestamp, taken one cycle after the last SFD dibit left the output register
  lrs_mac_tstamp #(
      .Adjust(TstampAdjust)
  ) u_tstamp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .capture_i  (sfd_out_q),
      .time_gray_i(time_gray_i),
      .tstamp_o   (tstamp)
  );

  // checks
  `LRS_ASSERT(ResultNeverLost, result_valid_o && !fifo_held_i |-> result_ready_i, clk_i, rst_ni)
  `LRS_ASSERT(PopOnlyValid, fifo_ready_o |-> fifo_valid_i, clk_i, rst_ni)
  `LRS_ASSERT(FcsCountInRange, state_q == TX_FCS |-> count_q <= 3'd3, clk_i, rst_ni)
  `LRS_ASSERT(GapInRange, gap_q <= GapLast, clk_i, rst_ni)
  `LRS_ASSERT(WordLeftOnlyInData, word_left_q != '0 |-> state_q == TX_DATA, clk_i, rst_ni)
  `LRS_ASSERT(TstampKnown, tstamp_en_q |-> !$isunknown(tstamp), clk_i, rst_ni)
  `LRS_ASSERT(PadOnlyShortFrames, state_q == TX_PAD |-> frame_cnt_q <= frame_len_t'(MinTxBytes),
              clk_i, rst_ni)
  `LRS_ASSERT(IdleAfterFrame, state_q == TX_GAP |=> !tx_en_o, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(PinsKnown, {tx_en_o, txd_o}, clk_i, rst_ni)

endmodule
