// Frame writer of one ingress source
//
// Words from the source go through a small FIFO into buffer cells, and each full cell is followed
// by a new one linked behind it. The first four words wait in the FIFO until the parser has
// classified the frame, because the class decides whether the first cell may come from the
// ring-control reserve. When no cell is given, the rest of the frame is dropped and the record
// comes out truncated.
module lrs_ingress
  import lrs_pkg::*;
#(
    // take the length from the byte count instead of the status (sources without a MAC)
    parameter bit CountLen = 1'b0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       src_valid_i,
    output logic       src_ready_o,
    input  word_t      src_word_i,
    input  rx_status_t src_status_i,
    input  src_ctrl_t  src_ctrl_i,
    input  logic       class_valid_i,
    input  logic       class_ring_i,
    output logic       alloc_req_o,
    output logic       alloc_ring_o,
    input  logic       alloc_gnt_i,
    input  logic       alloc_fail_i,
    input  cell_t      alloc_cell_i,
    output logic       link_req_o,
    output cell_t      link_cell_o,
    output cell_t      link_next_o,
    input  logic       link_gnt_i,
    output logic       buf_req_o,
    output buf_req_t   buf_o,
    input  logic       buf_gnt_i,
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    output frame_rec_t rec_o,
    output logic       no_cell_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned HeaderWords = 4;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam logic [WordOffW-1:0] LastWordOff = WordOffW'(CellWords - 1);
  localparam frame_len_t MaxLen = '1;

  typedef struct packed {
    logic        last;
    logic [31:0] data;
  } fifo_word_t;

  logic running_q;

  // accept side
  logic src_fire, first_word;
  logic [2:0] header_count_q;
  logic got_last_q;
  logic class_known_q, ring_q;
  src_ctrl_t  ctrl_q;
  rx_status_t status_q;
  frame_len_t byte_count_q;
  frame_len_t word_bytes;

  // word FIFO
  logic fifo_ready, fifo_valid, fifo_pop;
  fifo_word_t fifo_in, fifo_out;
  // verilator lint_off UNUSEDSIGNAL
  // The word count only feeds an assertion.
  logic [FifoCountW-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // write side
  logic cell_valid_q;
  cell_t head_q, tail_q;
  logic [WordOffW-1:0] word_off_q;
  frame_cells_t ncells_q;
  logic truncated_q, written_q, link_pending_q;
  cell_t link_cell_q, link_next_q;
  logic no_cell_q;
  logic need_cell, too_long, rec_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Source acceptance
  //
  // Only the header is taken before the class is known, and nothing of the next frame before the
  // record of this one has been taken.
  assign src_ready_o = running_q && fifo_ready && !got_last_q
      && (class_known_q || header_count_q < 3'(HeaderWords));
  assign src_fire = src_valid_i && src_ready_o;
  assign first_word = (header_count_q == '0);
  assign word_bytes = src_word_i.last ? frame_len_t'(src_word_i.bytes) + 1'b1 : frame_len_t'(4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_count_q <= '0;
      got_last_q <= 1'b0;
      class_known_q <= 1'b0;
      ring_q <= 1'b0;
      ctrl_q <= '0;
      status_q <= '0;
      byte_count_q <= '0;
    end else if (rec_fire) begin
      header_count_q <= '0;
      got_last_q <= 1'b0;
      class_known_q <= 1'b0;
      byte_count_q <= '0;
    end else begin
      if (src_fire) begin
        if (header_count_q != 3'(HeaderWords)) begin
          header_count_q <= header_count_q + 1'b1;
        end
        if (first_word) begin
          ctrl_q <= src_ctrl_i;
        end
        if (src_word_i.last) begin
          got_last_q <= 1'b1;
          status_q   <= src_status_i;
        end
        byte_count_q <= (byte_count_q > MaxLen - word_bytes) ? MaxLen : byte_count_q + word_bytes;
      end

      // The parser holds class_valid_i until the record is taken, so it is sampled once the
      // header or the whole frame is in.
      if (!class_known_q && class_valid_i
          && (header_count_q == 3'(HeaderWords) || got_last_q)) begin
        class_known_q <= 1'b1;
        ring_q <= class_ring_i;
      end
    end
  end

  assign fifo_in = '{last: src_word_i.last, data: src_word_i.data};

  lrs_fifo #(
      .Width($bits(fifo_word_t)),
      .Depth(FifoDepth)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (src_fire),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // Cells
  //
  // A frame longer than MaxFrameCells cells is cut there like a frame that found no cell, but it
  // does not count as a missing cell.
  assign need_cell = class_known_q && !truncated_q && !cell_valid_q && !written_q;
  assign too_long = need_cell && (ncells_q == frame_cells_t'(MaxFrameCells));
  assign alloc_req_o = need_cell && !too_long && !link_pending_q;
  assign alloc_ring_o = ring_q;

  assign link_req_o = link_pending_q;
  assign link_cell_o = link_cell_q;
  assign link_next_o = link_next_q;

  // buffer writes, or dropping words after a truncation
  assign buf_req_o = fifo_valid && cell_valid_q && !truncated_q;
  assign buf_o = '{we: 1'b1, addr: {tail_q, word_off_q}, wdata: fifo_out.data};
  assign fifo_pop = fifo_valid && (truncated_q || (cell_valid_q && buf_gnt_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      word_off_q <= '0;
      ncells_q <= '0;
      truncated_q <= 1'b0;
      written_q <= 1'b0;
      link_pending_q <= 1'b0;
      link_cell_q <= '0;
      link_next_q <= '0;
      no_cell_q <= 1'b0;
    end else begin
      no_cell_q <= 1'b0;

      if (alloc_gnt_i) begin
        cell_valid_q <= 1'b1;
        word_off_q <= '0;
        ncells_q <= ncells_q + 1'b1;
        tail_q <= alloc_cell_i;
        if (ncells_q == '0) begin
          head_q <= alloc_cell_i;
        end else begin
          link_pending_q <= 1'b1;
          link_cell_q <= tail_q;
          link_next_q <= alloc_cell_i;
        end
      end else if (alloc_fail_i) begin
        truncated_q <= 1'b1;
        no_cell_q   <= 1'b1;
      end else if (too_long) begin
        truncated_q <= 1'b1;
      end

      if (link_req_o && link_gnt_i) begin
        link_pending_q <= 1'b0;
      end

      if (fifo_pop) begin
        if (fifo_out.last) begin
          written_q <= 1'b1;
        end
        if (!truncated_q) begin
          word_off_q <= word_off_q + 1'b1;
          if (word_off_q == LastWordOff) begin
            cell_valid_q <= 1'b0;
          end
        end
      end

      if (rec_fire) begin
        cell_valid_q <= 1'b0;
        head_q <= '0;
        tail_q <= '0;
        ncells_q <= '0;
        truncated_q <= 1'b0;
        written_q <= 1'b0;
      end
    end
  end

  // Frame record
  assign rec_valid_o = written_q && !link_pending_q;
  assign rec_fire = rec_valid_o && rec_ready_i;
  assign no_cell_o = no_cell_q;

  always_comb begin
    rec_o = '0;
    rec_o.head = head_q;
    rec_o.tail = tail_q;
    rec_o.ncells = ncells_q;
    rec_o.len = CountLen ? byte_count_q : status_q.len;
    rec_o.truncated = truncated_q;
    rec_o.status = status_q;
    rec_o.ctrl = ctrl_q;
  end

  // checks
  `LRS_ASSERT(AllocHeld, alloc_req_o && !alloc_gnt_i && !alloc_fail_i |=> alloc_req_o && $stable
                         (alloc_ring_o), clk_i, rst_ni)
  `LRS_ASSERT(AllocAnswerOnRequest, alloc_gnt_i || alloc_fail_i |-> alloc_req_o, clk_i, rst_ni)
  `LRS_ASSERT(AllocAnswerOneOf, !(alloc_gnt_i && alloc_fail_i), clk_i, rst_ni)
  `LRS_ASSERT(LinkHeld, link_req_o && !link_gnt_i |=> link_req_o && $stable(link_cell_o) && $stable
                        (link_next_o), clk_i, rst_ni)
  `LRS_ASSERT(WriteHeld, buf_req_o && !buf_gnt_i |=> buf_req_o && $stable(buf_o), clk_i, rst_ni)
  `LRS_ASSERT(GrantOnRequest, buf_gnt_i |-> buf_req_o, clk_i, rst_ni)
  `LRS_ASSERT(RecordHeld, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o), clk_i,
              rst_ni)
  `LRS_ASSERT(CellsInRange, ncells_q <= frame_cells_t'(MaxFrameCells), clk_i, rst_ni)
  `LRS_ASSERT(NoWordsAfterLast, got_last_q |-> !src_fire, clk_i, rst_ni)
  `LRS_ASSERT(OneLinkAtATime, alloc_gnt_i |-> !link_pending_q, clk_i, rst_ni)
  `LRS_ASSERT(EmptyFrameTruncated, rec_valid_o && ncells_q == '0 |-> truncated_q, clk_i, rst_ni)
  `LRS_ASSERT(FifoEmptyAtRecord, rec_valid_o |-> fifo_count == '0, clk_i, rst_ni)
  `LRS_ASSERT(SourceHeld, src_valid_i && !src_ready_o |=> src_valid_i && $stable(src_word_i),
              clk_i, rst_ni)

endmodule
