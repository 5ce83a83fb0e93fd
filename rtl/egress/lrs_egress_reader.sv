// Frame reader of one egress port
//
// We take one frame at a time, walk its cell chain and read its words from the shared buffer into a
// small FIFO that feeds the transmit stream. The next-cell pointer is fetched as soon as we enter a
// cell, so the chain walk stays ahead of the reads. Reads are only issued against free FIFO slots,
// which lets the returning data be pushed without backpressure. A cut stops the reads of the frame,
// drops its words still in the FIFO or in flight, ends it with an abort word if any of its words
// went out, and hands the frame back unreleased once the buffer and the chain walk are quiet, or
// for release through the done handshake when the cut asked for it.
module lrs_egress_reader
  import lrs_pkg::*;
#(
    parameter int unsigned FifoDepth = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              job_valid_i,
    output logic              job_ready_o,
    input  cell_t             job_head_i,
    input  frame_len_t        job_len_i,
    input  logic              job_tstamp_i,
    output logic              buf_req_o,
    output buf_req_t          buf_o,
    input  logic              buf_gnt_i,
    input  logic              buf_rvalid_i,
    input  logic       [31:0] buf_rdata_i,
    output logic              walk_req_o,
    output cell_t             walk_cell_o,
    input  logic              walk_gnt_i,
    input  logic              walk_rvalid_i,
    input  cell_t             walk_next_i,
    output logic              tx_valid_o,
    input  logic              tx_ready_i,
    input  logic              tx_held_i,
    output tx_word_t          tx_word_o,
    output logic              tx_pending_o,
    output logic              done_valid_o,
    input  logic              done_ready_i,
    output cell_t             done_head_o,
    input  logic              cut_i,
    input  logic              cut_release_i,
    output logic              cut_done_o,
    output logic              done_cut_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned SlotW = $clog2(FifoDepth + 1);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned TxWordW = $bits(tx_word_t);
  localparam frame_len_t CellWordsLen = frame_len_t'(CellWords);
  localparam logic [WordOffW-1:0] LastOffset = WordOffW'(CellWords - 1);

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_BUSY,
    READ_DONE,
    READ_CUT
  } read_state_e;

  typedef struct packed {
    logic       first;
    logic       last;
    logic [1:0] bytes;
  } tag_t;

  read_state_e                      state_q;
  cell_t                            frame_head_q;
  logic                             frame_tstamp_q;
  logic        [               1:0] last_bytes_q;

  frame_len_t                       read_left_q;
  logic                             read_first_q;
  logic        [      WordOffW-1:0] read_offset_q;
  cell_t                            cell_q;
  cell_t                            next_cell_q;
  logic                             next_valid_q;
  logic                             cell_wait_q;

  logic                             walk_req_q;
  cell_t                            walk_cell_q;
  logic                             walk_wait_q;
  logic                             walk_return;

  logic        [         SlotW-1:0] slots_q;
  logic        [BufReadLatency-1:0] tag_valid_q;
  tag_t        [BufReadLatency-1:0] tag_q;
  tag_t                             tag_issue;

  logic                             pushed_q;
  logic                             abort_pending_q;
  logic                             cut_release_q;

  logic                             job_fire;
  logic                             read_fire;
  logic                             tx_fire;
  logic                             cut_take;
  logic                             withdraw;
  logic                             withdrawn;
  logic                             tx_waits;
  logic                             drained;
  logic                             cell_end;
  logic                             walk_start;
  cell_t                            walk_start_cell;
  frame_len_t                       job_words;
  frame_len_t                       left_after;

  tx_word_t                         push_word;
  tx_word_t                         fifo_word;
  tx_word_t                         abort_word;
  logic                             push_ready;
  logic                             fifo_valid;
  logic                             fifo_pop;
  logic        [       TxWordW-1:0] fifo_out;
  logic        [    FifoCountW-1:0] fifo_count;

  assign job_ready_o = (state_q == READ_IDLE);
  assign job_fire = job_valid_i && job_ready_o;
  assign job_words = (job_len_i + frame_len_t'(3)) >> 2;
  assign done_valid_o = (state_q == READ_DONE);
  assign done_head_o = frame_head_q;

  // buffer reads against free FIFO slots
  assign buf_req_o = ((state_q == READ_BUSY) || (state_q == READ_CUT)) && (read_left_q != '0)
      && !cell_wait_q && (slots_q < SlotW'(FifoDepth));
  assign buf_o.we = 1'b0;
  assign buf_o.addr = {cell_q, read_offset_q};
  assign buf_o.wdata = '0;
  assign read_fire = buf_req_o && buf_gnt_i;
  assign cell_end = read_fire && (read_offset_q == LastOffset) && (read_left_q != frame_len_t'(1));

  assign left_after = cell_end ? read_left_q - frame_len_t'(1) : read_left_q;

  assign tag_issue.first = read_first_q;
  assign tag_issue.last = (read_left_q == frame_len_t'(1));
  assign tag_issue.bytes = tag_issue.last ? last_bytes_q : 2'd3;

  // next-cell walk
  assign walk_req_o = walk_req_q;
  assign walk_cell_o = walk_cell_q;
  assign walk_return = walk_rvalid_i && (walk_wait_q || (walk_req_q && walk_gnt_i));

  // No new walk starts with a cut. One already under way is answered and its pointer ignored.
  always_comb begin
    walk_start = 1'b0;
    walk_start_cell = cell_q;
    if (cut_take) begin
      walk_start = 1'b0;
    end else if (job_fire) begin
      walk_start = (job_words > CellWordsLen);
      walk_start_cell = job_head_i;
    end else if (cell_end && next_valid_q) begin
      walk_start = (left_after > CellWordsLen);
      walk_start_cell = next_cell_q;
    end else if ((cell_end || cell_wait_q) && walk_return) begin
      walk_start = (left_after > CellWordsLen);
      walk_start_cell = walk_next_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_req_q  <= 1'b0;
      walk_cell_q <= '0;
      walk_wait_q <= 1'b0;
    end else begin
      if (walk_req_q && walk_gnt_i) begin
        walk_req_q  <= 1'b0;
        walk_wait_q <= !walk_rvalid_i;
      end else if (walk_return) begin
        walk_wait_q <= 1'b0;
      end
      if (walk_start) begin
        walk_req_q  <= 1'b1;
        walk_cell_q <= walk_start_cell;
      end
    end
  end

  // frame and read position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= READ_IDLE;
      frame_head_q <= '0;
      frame_tstamp_q <= 1'b0;
      last_bytes_q <= '0;
      read_left_q <= '0;
      read_first_q <= 1'b0;
      read_offset_q <= '0;
      cell_q <= '0;
      next_cell_q <= '0;
      next_valid_q <= 1'b0;
      cell_wait_q <= 1'b0;
    end else begin
      case (state_q)
        READ_IDLE: begin
          if (job_fire) begin
            state_q <= READ_BUSY;
          end
        end
        READ_BUSY: begin
          if (cut_take) begin
            state_q <= READ_CUT;
          end else if (tx_fire && tx_word_o.last) begin
            state_q <= READ_DONE;
          end
        end
        READ_CUT: begin
          if (drained) begin
            state_q <= cut_release_q ? READ_DONE : READ_IDLE;
          end
        end
        READ_DONE: begin
          if (done_ready_i) begin
            state_q <= READ_IDLE;
          end
        end
        default: state_q <= READ_IDLE;
      endcase

      if (job_fire) begin
        frame_head_q <= job_head_i;
        frame_tstamp_q <= job_tstamp_i;
        last_bytes_q <= 2'(job_len_i - frame_len_t'(1));
        read_left_q <= job_words;
        read_first_q <= 1'b1;
        read_offset_q <= '0;
        cell_q <= job_head_i;
        next_valid_q <= 1'b0;
        cell_wait_q <= 1'b0;
      end

      if (read_fire) begin
        read_left_q   <= read_left_q - frame_len_t'(1);
        read_first_q  <= 1'b0;
        read_offset_q <= read_offset_q + 1'b1;
      end

      // A read that is requested but not yet granted must still be served, so it is kept as the
      // only one left. Its word is dropped like the rest.
      if (cut_take) begin
        read_left_q <= frame_len_t'(buf_req_o && !buf_gnt_i);
      end

      // move to the next cell, or wait for its pointer
      if (cell_end) begin
        if (next_valid_q) begin
          cell_q <= next_cell_q;
          next_valid_q <= 1'b0;
        end else if (walk_return) begin
          cell_q <= walk_next_i;
        end else begin
          cell_wait_q <= 1'b1;
        end
      end else if (walk_return) begin
        if (cell_wait_q) begin
          cell_q <= walk_next_i;
          cell_wait_q <= 1'b0;
        end else begin
          next_cell_q  <= walk_next_i;
          next_valid_q <= 1'b1;
        end
      end
    end
  end

  // read tags, aligned with the fixed read latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_q <= '0;
      slots_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[BufReadLatency-2:0], read_fire};
      tag_q <= {tag_q[BufReadLatency-2:0], tag_issue};
      slots_q <= slots_q + SlotW'(read_fire) - SlotW'(fifo_pop);
    end
  end

  always_comb begin
    push_word.data   = buf_rdata_i;
    push_word.bytes  = tag_q[BufReadLatency-1].bytes;
    push_word.last   = tag_q[BufReadLatency-1].last;
    push_word.abort  = 1'b0;
    push_word.tstamp = tag_q[BufReadLatency-1].first && frame_tstamp_q;
  end

  lrs_fifo #(
      .Width(TxWordW),
      .Depth(FifoDepth)
  ) u_tx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_rvalid_i),
      .in_ready_o (push_ready),
      .in_data_i  (TxWordW'(push_word)),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign fifo_word = tx_word_t'(fifo_out);

  // transmit stream, or the abort word after a cut
  always_comb begin
    abort_word = '0;
    abort_word.last = 1'b1;
    abort_word.abort = 1'b1;
  end

  assign tx_valid_o = (state_q == READ_CUT) ? abort_pending_q : fifo_valid;
  assign tx_word_o = (state_q == READ_CUT) ? abort_word : fifo_word;
  assign tx_fire = tx_valid_o && tx_ready_i;
  assign fifo_pop = fifo_valid && ((state_q == READ_CUT) || tx_ready_i);

  // cut
  // A cut waits while a word is offered and not taken, so the stream never changes under
  // backpressure, and it never comes once the last word has gone. The exception is a frame whose
  // first word waits while the port hands over a frame of its own. That frame is withdrawn whole,
  // because a one-word frame with a complemented FCS would only delay the urgent frame further.
  assign withdraw = tx_held_i && !pushed_q;
  assign cut_take = cut_i && (state_q == READ_BUSY) && (!tx_valid_o || tx_ready_i || withdraw)
      && !(tx_fire && tx_word_o.last);
  assign withdrawn = cut_take && withdraw;
  assign tx_waits = tx_valid_o && !tx_ready_i && !withdrawn;
  assign drained = (state_q == READ_CUT) && (read_left_q == '0) && (tag_valid_q == '0)
      && (fifo_count == '0) && !walk_req_q && !walk_wait_q && !abort_pending_q;
  assign cut_done_o = drained && !cut_release_q;
  assign done_cut_o = done_valid_o && cut_release_q;

  // first word owed
  // A frame counts from the cycle after its take, and a cut frame that is taken again counts once
  // more, because its first word goes out a second time. The ring link holds an echo behind it.
  assign tx_pending_o = (state_q == READ_BUSY) && !pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= 1'b0;
      abort_pending_q <= 1'b0;
      cut_release_q <= 1'b0;
    end else begin
      if (job_fire) begin
        pushed_q <= 1'b0;
      end else if (tx_fire && (state_q == READ_BUSY)) begin
        pushed_q <= 1'b1;
      end
      if (job_fire) begin
        cut_release_q <= 1'b0;
      end else if (cut_take) begin
        cut_release_q <= cut_release_i;
      end
      if (cut_take) begin
        abort_pending_q <= pushed_q || tx_fire;
      end else if (tx_fire && (state_q == READ_CUT)) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  // checks
  `LRS_ASSERT(AbortAtOnce, cut_take && (pushed_q || tx_fire) |=> tx_valid_o && tx_word_o.abort,
              clk_i, rst_ni)
  `LRS_ASSERT(CutReleaseOnlyAfterCut, cut_release_q |-> state_q != READ_BUSY, clk_i, rst_ni)
  `LRS_ASSERT(JobHasBytes, job_fire |-> job_len_i != '0, clk_i, rst_ni)
  `LRS_ASSERT(ReturnMatchesTag, buf_rvalid_i == tag_valid_q[BufReadLatency-1], clk_i, rst_ni)
  `LRS_ASSERT(PushHasRoom, buf_rvalid_i |-> push_ready, clk_i, rst_ni)
  `LRS_ASSERT(SlotsCoverFifo, fifo_count <= slots_q, clk_i, rst_ni)
  `LRS_ASSERT(SlotsBounded, slots_q <= SlotW'(FifoDepth), clk_i, rst_ni)
  `LRS_ASSERT(TxOnlyWhenBusy, tx_valid_o |-> (state_q == READ_BUSY) || (state_q == READ_CUT),
              clk_i, rst_ni)
  `LRS_ASSERT(AbortOnlyAfterWords, tx_fire && tx_word_o.abort |-> pushed_q, clk_i, rst_ni)
  `LRS_ASSERT(NothingButAbortAfterCut, tx_fire && (state_q == READ_CUT) |-> tx_word_o.abort, clk_i,
              rst_ni)
  `LRS_ASSERT(CutDrainsReads, state_q == READ_CUT |-> read_left_q <= frame_len_t'(1), clk_i, rst_ni)
  `LRS_ASSERT(WalkOneAtATime, walk_start |-> !walk_req_q && (!walk_wait_q || walk_return), clk_i,
              rst_ni)
  `LRS_ASSERT(WalkOnlyWhenWaiting, walk_rvalid_i |-> walk_wait_q || (walk_req_q && walk_gnt_i),
              clk_i, rst_ni)
  `LRS_ASSERT(NoPointerOverwrite, walk_return |-> !next_valid_q, clk_i, rst_ni)
  `LRS_ASSERT(BufReqStable, buf_req_o && !buf_gnt_i |=> buf_req_o && $stable(buf_o), clk_i, rst_ni)
  `LRS_ASSERT(WalkReqStable, walk_req_o && !walk_gnt_i |=> walk_req_o && $stable(walk_cell_o),
              clk_i, rst_ni)
  `LRS_ASSERT(TxStable, tx_waits |=> tx_valid_o && $stable(tx_word_o), clk_i, rst_ni)
  `LRS_ASSERT(HeldNotReady, tx_held_i |-> !tx_ready_i, clk_i, rst_ni)
  `LRS_ASSERT(WithdrawnWhole, withdrawn |=> !tx_valid_o, clk_i, rst_ni)
  `LRS_ASSERT(DoneStable, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_head_o),
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(InputsKnown, {job_valid_i, buf_gnt_i, buf_rvalid_i, walk_gnt_i, walk_rvalid_i,
                                  tx_ready_i, tx_held_i, done_ready_i, cut_i, cut_release_i},
                    clk_i, rst_ni)

endmodule
