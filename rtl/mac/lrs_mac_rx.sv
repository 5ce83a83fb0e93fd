// Port MAC receive engine, RMII domain
//
// We hunt for the SFD, pair dibits into nibbles and nibbles into bytes, and run the FCS over every
// whole byte. Each byte is held back four places, so the FCS never reaches the core, and the rest
// are packed into words for the receive FIFO. After the frame the status, the SFD timestamp and
// the last word follow, and the FIFO always keeps room for those three entries. A frame that finds
// no room for a data word and those entries at its SFD is dropped here and only counted.
module lrs_mac_rx
  import lrs_pkg::*;
  import lrs_mac_pkg::*;
#(
    parameter int unsigned FifoDepth = 16,
    parameter logic [31:0] TstampAdjust = 32'd1,
    localparam int unsigned FreeW = $clog2(FifoDepth) + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  cnt_rst_ni,
    input  logic                  crs_dv_i,
    input  logic      [      1:0] rxd_i,
    input  logic                  rx_er_i,
    input  logic      [     31:0] time_gray_i,
    output logic                  fifo_valid_o,
    input  logic                  fifo_ready_i,
    output rx_entry_t             fifo_entry_o,
    input  logic      [FreeW-1:0] fifo_free_i,
    input  logic                  fifo_held_i,
    output rx_drop_t              drop_gray_o
);

  import lrs_crc_pkg::*;
  import lrs_gray_pkg::*;

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned WireCntW = 12;
  localparam logic [WireCntW-1:0] WireCntMax = '1;
  localparam frame_len_t StoreMax = frame_len_t'(MaxTaggedWireBytes - FcsBytes);
  localparam logic [FreeW-1:0] DataRoom = FreeW'(RxEndEntries + 1);
  localparam logic [31:0] AbortResidue = 32'h0000_0000;

  typedef enum logic [2:0] {
    RX_HUNT       = 3'd0,
    RX_PREAMBLE   = 3'd1,
    RX_FRAME      = 3'd2,
    RX_DISCARD    = 3'd3,
    RX_END_STATUS = 3'd4,
    RX_END_TSTAMP = 3'd5,
    RX_END_LAST   = 3'd6
  } rx_state_e;

  rx_state_e state_q, state_d;

  logic crs_q, crs_low_q, rx_er_q;
  logic [1:0] rxd_q;

  logic phase_q, nibble_held_q;
  logic [1:0] dibit_q;
  logic [3:0] nibble_q;
  logic sfd, frame_end, nibble_valid, byte_valid;
  logic [3:0] nibble;
  logic [7:0] byte_data;

  logic [WireCntW-1:0] wire_cnt_q;
  logic [31:0] crc_q;
  logic tag_hi_q, tagged_q, rx_er_seen_q, overflow_q;

  logic [3:0][7:0] delay_q;
  logic [2:0] delay_cnt_q;
  logic release_byte, store_byte;
  frame_len_t stored_cnt_q;

  logic [31:0] pack_q;
  logic [2:0] pack_cnt_q;
  logic word_full, room, data_push, overflow_now;

  logic [31:0] tstamp;

  logic drop;
  rx_drop_t drop_bin, drop_bin_next, drop_next, drop_gray_q;

  rx_err_t err;
  frame_len_t len;
  rx_status_word_t status_word;

  // pin registers
  // Out of reset we may be in the middle of a frame, so the engine starts in discard and the pin
  // register pretends carrier until two real low samples have been seen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crs_q <= 1'b1;
      crs_low_q <= 1'b0;
      rxd_q <= '0;
      rx_er_q <= 1'b0;
    end else begin
      crs_q <= crs_dv_i;
      crs_low_q <= !crs_q;
      rxd_q <= rxd_i;
      rx_er_q <= rx_er_i;
    end
  end

  // frame boundaries
  // After carrier loss the PHY may drop CRS_DV on the first dibit of each nibble while data is
  // still valid, so only a low level on the second dibit closes the frame.
  assign sfd = (state_q == RX_PREAMBLE) && crs_q && (rxd_q == 2'b11);
  assign frame_end = (state_q == RX_FRAME) && phase_q && !crs_q;
  assign nibble_valid = (state_q == RX_FRAME) && phase_q && crs_q && !fifo_held_i;
  assign nibble = {rxd_q, dibit_q};
  assign byte_valid = nibble_valid && nibble_held_q;
  assign byte_data = {nibble, nibble_q};

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RX_HUNT: begin
        if (crs_q && rxd_q == 2'b01) begin
          state_d = RX_PREAMBLE;
        end else if (crs_q && rxd_q != 2'b00) begin
          state_d = RX_DISCARD;
        end
      end
      RX_PREAMBLE: begin
        if (!crs_q) begin
          state_d = RX_HUNT;
        end else if (sfd) begin
          state_d = (fifo_held_i || !room) ? RX_DISCARD : RX_FRAME;
        end else if (rxd_q != 2'b01) begin
          state_d = RX_DISCARD;
        end
      end
      RX_FRAME: begin
        if (fifo_held_i) begin
          state_d = RX_DISCARD;
        end else if (frame_end) begin
          state_d = RX_END_STATUS;
        end
      end
      RX_DISCARD: begin
        if (!crs_q && crs_low_q) begin
          state_d = RX_HUNT;
        end
      end
      RX_END_STATUS: state_d = RX_END_TSTAMP;
      RX_END_TSTAMP: state_d = RX_END_LAST;
      RX_END_LAST: state_d = RX_HUNT;
      default: state_d = RX_HUNT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_DISCARD;
    end else begin
      state_q <= state_d;
    end
  end

  // nibble and byte assembly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      dibit_q <= '0;
      nibble_q <= '0;
      nibble_held_q <= 1'b0;
    end else if (sfd) begin
      phase_q <= 1'b0;
      nibble_held_q <= 1'b0;
    end else if (state_q == RX_FRAME) begin
      phase_q <= !phase_q;
      if (!phase_q) begin
        dibit_q <= rxd_q;
      end
      if (nibble_valid) begin
        nibble_held_q <= !nibble_held_q;
        if (!nibble_held_q) begin
          nibble_q <= nibble;
        end
      end
    end
  end

  // per-frame byte state
  assign release_byte = byte_valid && (delay_cnt_q == 3'd4);
  assign store_byte = release_byte && (stored_cnt_q != StoreMax) && !overflow_q;
  assign room = (fifo_free_i >= DataRoom);
  assign word_full = (pack_cnt_q == 3'd4);
  assign data_push = store_byte && word_full && room;
  assign overflow_now = store_byte && word_full && !room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_cnt_q <= '0;
      crc_q <= CrcInit;
      tag_hi_q <= 1'b0;
      tagged_q <= 1'b0;
      rx_er_seen_q <= 1'b0;
      overflow_q <= 1'b0;
      delay_q <= '0;
      delay_cnt_q <= '0;
      stored_cnt_q <= '0;
      pack_q <= '0;
      pack_cnt_q <= '0;
    end else if (sfd) begin
      wire_cnt_q <= '0;
      crc_q <= CrcInit;
      tag_hi_q <= 1'b0;
      tagged_q <= 1'b0;
      rx_er_seen_q <= rx_er_q;
      overflow_q <= 1'b0;
      delay_cnt_q <= '0;
      stored_cnt_q <= '0;
      pack_q <= '0;
      pack_cnt_q <= '0;
    end else if (state_q == RX_FRAME) begin
      if (rx_er_q) begin
        rx_er_seen_q <= 1'b1;
      end

      if (byte_valid) begin
        if (wire_cnt_q != WireCntMax) begin
          wire_cnt_q <= wire_cnt_q + 1'b1;
        end
        crc_q <= crc32_step(crc_q, {24'd0, byte_data}, 8);
        if (wire_cnt_q == WireCntW'(12)) begin
          tag_hi_q <= (byte_data == 8'h81);
        end
        if (wire_cnt_q == WireCntW'(13)) begin
          tagged_q <= tag_hi_q && (byte_data == 8'h00);
        end
        delay_q <= {delay_q[2:0], byte_data};
        if (delay_cnt_q != 3'd4) begin
          delay_cnt_q <= delay_cnt_q + 1'b1;
        end
      end

      // On overflow the full word stays in the packer and goes out as the last word.
      if (overflow_now) begin
        overflow_q <= 1'b1;
      end else if (store_byte) begin
        stored_cnt_q <= stored_cnt_q + 1'b1;
        if (word_full) begin
          pack_q <= {24'd0, delay_q[3]};
          pack_cnt_q <= 3'd1;
        end else begin
          pack_q[8*pack_cnt_q[1:0]+:8] <= delay_q[3];
          pack_cnt_q <= pack_cnt_q + 1'b1;
        end
      end
    end
  end

  // frames dropped at the SFD
  // Only this engine takes FIFO space, so a frame that starts with room for one data word and the
  // three end entries can always write its end entries.
  assign drop = sfd && !fifo_held_i && !room;
  assign drop_bin = rx_drop_t'(gray2bin(GrayMaxW'(drop_gray_q)));
  assign drop_bin_next = drop_bin + 1'b1;
  assign drop_next = rx_drop_t'(bin2gray(GrayMaxW'(drop_bin_next)));

  // The count is cleared by the core reset only, so an RMII reset never takes back a drop that the
  // core has not seen yet. An RMII reset that lands on the clock edge of a drop can leave the one
  // changing bit undecided, and both outcomes are valid counts.
  always_ff @(posedge clk_i or negedge cnt_rst_ni) begin
    if (!cnt_rst_ni) begin
      drop_gray_q <= '0;
    end else if (drop) begin
      drop_gray_q <= drop_next;
    end
  end

  assign drop_gray_o = drop_gray_q;

  // SFD timestamp
  lrs_mac_tstamp #(
      .Adjust(TstampAdjust)
  ) u_tstamp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .capture_i  (sfd),
      .time_gray_i(time_gray_i),
      .tstamp_o   (tstamp)
  );

  // frame status
  // A sender abort carries the complement of the FCS, which is the register itself, and running
  // the register over its own value clears it. The residue of an aborted frame is therefore zero.
  always_comb begin
    logic crc_good, crc_abort, trailing;
    crc_good = (crc_q == CrcResidue);
    crc_abort = (crc_q == AbortResidue);
    trailing = nibble_held_q;
    err = '0;
    err.fcs = !crc_good && !crc_abort && !trailing;
    err.align = !crc_good && !crc_abort && trailing;
    err.aborted = crc_abort;
    err.runt = (wire_cnt_q < WireCntW'(MinWireBytes));
    err.oversize = tagged_q ? (wire_cnt_q > WireCntW'(MaxTaggedWireBytes))
                            : (wire_cnt_q > WireCntW'(MaxWireBytes));
    err.rx_er = rx_er_seen_q;
    err.overflow = overflow_q;
    if (wire_cnt_q < WireCntW'(FcsBytes)) begin
      len = '0;
    end else if (wire_cnt_q > WireCntW'((1 << LenW) - 1 + FcsBytes)) begin
      len = '1;
    end else begin
      len = LenW'(wire_cnt_q - WireCntW'(FcsBytes));
    end
    status_word = '0;
    status_word.err = err;
    status_word.len = len;
  end

  // FIFO writes
  always_comb begin
    fifo_valid_o = 1'b0;
    fifo_entry_o = '{kind: RX_DATA, bytes: 2'd3, data: pack_q};
    unique case (state_q)
      RX_END_STATUS: begin
        fifo_valid_o = 1'b1;
        fifo_entry_o = '{kind: RX_STATUS, bytes: 2'd3, data: status_word};
      end
      RX_END_TSTAMP: begin
        fifo_valid_o = 1'b1;
        fifo_entry_o = '{kind: RX_TSTAMP, bytes: 2'd3, data: tstamp};
      end
      RX_END_LAST: begin
        fifo_valid_o = 1'b1;
        fifo_entry_o.kind = RX_LAST;
        fifo_entry_o.bytes = (pack_cnt_q == '0) ? 2'd0 : 2'(pack_cnt_q - 1'b1);
      end
      default: fifo_valid_o = data_push;
    endcase
  end

  // checks
  `LRS_ASSERT(NoWriteIntoFullFifo, fifo_valid_o && !fifo_held_i |-> fifo_ready_i, clk_i, rst_ni)
  `LRS_ASSERT(DataLeavesEndRoom, data_push |-> fifo_free_i > FreeW'(RxEndEntries), clk_i, rst_ni)
  `LRS_ASSERT(
      EndEntryNeverIntoFull,
      fifo_valid_o && fifo_entry_o.kind != RX_DATA && !fifo_held_i |-> fifo_free_i != '0 && fifo_ready_i,
      clk_i, rst_ni)
  `LRS_ASSERT(EndEntriesHaveRoom,
              state_q == RX_END_STATUS && !fifo_held_i |-> fifo_free_i >= FreeW'(RxEndEntries),
              clk_i, rst_ni)
  `LRS_ASSERT(FrameStartsWithRoom, sfd && state_d == RX_FRAME |-> room, clk_i, rst_ni)
  `LRS_ASSERT(DropOneBit, drop |=> $onehot(drop_gray_q ^ $past(drop_gray_q)), clk_i, rst_ni)
  `LRS_ASSERT(DelayCountInRange, delay_cnt_q <= 3'd4, clk_i, rst_ni)
  `LRS_ASSERT(PackCountInRange, pack_cnt_q <= 3'd4, clk_i, rst_ni)
  `LRS_ASSERT(StoreCountInRange, stored_cnt_q <= StoreMax, clk_i, rst_ni)
  `LRS_ASSERT(NoDataAfterOverflow, overflow_q && state_q == RX_FRAME |-> !fifo_valid_o, clk_i,
              rst_ni)
  `LRS_ASSERT(TstampKnown, state_q == RX_END_TSTAMP |-> !$isunknown(tstamp), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(StateKnown, state_q, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(EntryKnown, fifo_valid_o ? fifo_entry_o : '0, clk_i, rst_ni)

endmodule
