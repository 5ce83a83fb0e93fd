// CPU receive ring
//
// Frames from port 4's egress are written into a 64-page ring RAM from the page after the
// current page's header slot, and the header goes into that slot only when the whole frame has
// fit, so a frame is either committed whole or leaves no trace. A reader streams committed frames
// on m_axis through a small prefetch FIFO, using the RAM in every cycle the writer leaves free,
// and releases a frame's pages when its last beat is taken.
module lrs_cpu_rx
  import lrs_pkg::*;
  import lrs_regs_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // egress stream of port 4
    input  logic                    tx_valid_i,
    output logic                    tx_ready_o,
    input  tx_word_t                tx_word_i,
    // stream to the CPU
    output logic                    m_axis_tvalid_o,
    input  logic                    m_axis_tready_i,
    output logic     [        31:0] m_axis_tdata_o,
    output logic     [         3:0] m_axis_tkeep_o,
    output logic                    m_axis_tlast_o,
    // ring control
    input  logic                    run_i,
    input  logic                    run_start_i,
    input  logic     [ RxPageW-1:0] start_page_i,
    input  logic     [RxCountW-1:0] stop_page_i,
    input  logic                    current_we_i,
    input  logic     [ RxPageW-1:0] current_page_i,
    output logic     [ RxPageW-1:0] current_page_o,
    output logic     [ RxPageW-1:0] boundary_page_o,
    output logic     [RxCountW-1:0] used_pages_o,
    // events
    output logic                    frame_stored_o,
    output logic                    overflow_o,
    output logic                    dropped_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned OffsetW = 6;
  localparam int unsigned RingWords = RxPages * (RxPageBytes / 4);
  localparam int unsigned RingAddrW = RxPageW + OffsetW;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned BeatWordsW = 9;
  localparam logic [OffsetW-1:0] LastOffset = '1;
  localparam logic [RxCountW-1:0] MaxStop = RxCountW'(RxPages);

  typedef logic [RxPageW-1:0] page_t;
  typedef logic [RxCountW-1:0] count_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [RingAddrW-1:0] ring_addr_t;

  typedef struct packed {
    logic        header;
    logic        last;
    logic [1:0]  bytes;
    logic [31:0] data;
  } beat_t;

  // verilator lint_off UNUSEDSIGNAL
  // Port 4 has no transmit timestamp.
  logic unused_tstamp;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_tstamp = tx_word_i.tstamp;

  // ring bounds, taken when the ring is started
  page_t start_q, current_q, boundary_q, current_d, boundary_d;
  count_t stop_q, pages_q, used_q, free_pages;
  count_t pending_q;
  logic empty_pending_q, empty_now, run;
  logic [1:0] reader_frames_q;

  function automatic page_t next_page(page_t page, page_t first, count_t stop);
    return (RxCountW'(page) + 1'b1 == stop) ? first : page + 1'b1;
  endfunction

  assign run = run_i && !empty_pending_q;
  assign free_pages = pages_q - used_q;

  // writer
  logic ready_q, fire, first_word, abort;
  logic active_q, store_q, over_q, stopped_q, group_q;
  logic header_q;
  page_t first_q, page_q, header_next_q;
  offset_t offset_q;
  count_t frame_pages_q, header_pages_q;
  frame_len_t len_q, header_len_q;

  page_t   word_page;
  offset_t word_offset;
  count_t  word_pages;
  logic want_store, fits, keep_word, word_we, frame_end;
  frame_len_t len_prev, len_total;

  assign tx_ready_o = ready_q;
  assign fire = tx_valid_i && ready_q;
  assign first_word = fire && !active_q;
  assign abort = tx_word_i.abort;
  assign frame_end = fire && (tx_word_i.last || abort);

  always_comb begin
    if (!active_q) begin
      word_page = current_q;
      word_offset = offset_t'(1);
      word_pages = count_t'(1);
      want_store = run;
      len_prev = '0;
    end else begin
      word_page = (offset_q == LastOffset) ? next_page(page_q, start_q, stop_q) : page_q;
      word_offset = offset_q + 1'b1;
      word_pages = frame_pages_q + count_t'(offset_q == LastOffset);
      want_store = store_q;
      len_prev = len_q;
    end
    fits = word_pages <= free_pages;
    keep_word = want_store && fits && !abort;
    word_we = fire && keep_word;
    len_total = len_prev + frame_len_t'(tx_word_i.bytes) + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      active_q <= 1'b0;
      store_q <= 1'b0;
      over_q <= 1'b0;
      stopped_q <= 1'b0;
      group_q <= 1'b0;
      first_q <= '0;
      page_q <= '0;
      offset_q <= '0;
      frame_pages_q <= '0;
      len_q <= '0;
      header_q <= 1'b0;
      header_next_q <= '0;
      header_pages_q <= '0;
      header_len_q <= '0;
    end else begin
      // The header takes the RAM in the cycle after the last word, so the egress waits then.
      ready_q  <= !(frame_end && keep_word);
      header_q <= frame_end && keep_word;

      if (fire) begin
        active_q <= !frame_end;
        store_q <= keep_word;
        page_q <= word_page;
        offset_q <= word_offset;
        frame_pages_q <= word_pages;
        len_q <= len_prev + frame_len_t'(4);
        over_q <= (first_word ? 1'b0 : over_q) || (want_store && !fits);
        if (first_word) begin
          first_q   <= current_q;
          group_q   <= tx_word_i.data[0];
          stopped_q <= !run;
        end
      end
      if (frame_end && keep_word) begin
        header_next_q  <= next_page(word_page, start_q, stop_q);
        header_pages_q <= word_pages;
        header_len_q   <= len_total;
      end
    end
  end

  // events at the end of a frame, an aborted frame counts nowhere
  logic stored_q, overflow_q, dropped_q, end_overflow, end_stopped;

  assign end_overflow = (first_word ? 1'b0 : over_q) || (want_store && !fits);
  assign end_stopped  = first_word ? !run : stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q   <= 1'b0;
      overflow_q <= 1'b0;
      dropped_q  <= 1'b0;
    end else begin
      stored_q   <= header_q;
      overflow_q <= frame_end && !abort && end_overflow;
      dropped_q  <= frame_end && !abort && end_stopped;
    end
  end

  assign frame_stored_o = stored_q;
  assign overflow_o = overflow_q;
  assign dropped_o = dropped_q;

  // reader
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_HEADER,
    FETCH_DATA
  } fetch_state_e;

  fetch_state_e fetch_q;
  page_t fetch_page_q, read_page_q;
  offset_t read_offset_q;
  logic [BeatWordsW-1:0] words_left_q;
  logic [1:0] last_bytes_q;
  logic [1:0] pipe_valid_q, pipe_header_q, pipe_last_q;
  logic [1:0][1:0] pipe_bytes_q;
  logic [FifoCountW-1:0] fifo_count;
  logic ram_free, credit, read_header, read_data, ram_read;
  page_t data_page;
  offset_t data_offset;

  logic [31:0] ram_rdata;
  logic [15:0] header_len;

  assign ram_free = !word_we && !header_q;
  assign credit = 32'(fifo_count) + 32'(pipe_valid_q[0]) + 32'(pipe_valid_q[1]) < FifoDepth;
  assign read_header = fetch_q == FETCH_IDLE && run && pending_q != '0 && credit && ram_free;
  assign data_page = (read_offset_q == LastOffset) ? next_page(
      read_page_q, start_q, stop_q
  ) : read_page_q;
  assign data_offset = read_offset_q + 1'b1;
  assign read_data = fetch_q == FETCH_DATA && credit && ram_free;
  assign ram_read = read_header || read_data;
  assign header_len = ram_rdata[RxHdrLen+:RxHdrLenW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= FETCH_IDLE;
      fetch_page_q <= '0;
      read_page_q <= '0;
      read_offset_q <= '0;
      words_left_q <= '0;
      last_bytes_q <= '0;
      pipe_valid_q <= '0;
      pipe_header_q <= '0;
      pipe_last_q <= '0;
      pipe_bytes_q <= '0;
    end else begin
      pipe_valid_q  <= {pipe_valid_q[0], ram_read};
      pipe_header_q <= {pipe_header_q[0], read_header};
      pipe_last_q   <= {pipe_last_q[0], read_data && words_left_q == BeatWordsW'(1)};
      pipe_bytes_q  <= {pipe_bytes_q[0], last_bytes_q};

      unique case (fetch_q)
        FETCH_IDLE: begin
          if (read_header) begin
            fetch_q <= FETCH_HEADER;
            read_page_q <= fetch_page_q;
            read_offset_q <= '0;
          end
        end
        FETCH_HEADER: begin
          if (pipe_valid_q[1] && pipe_header_q[1]) begin
            fetch_q <= FETCH_DATA;
            fetch_page_q <= ram_rdata[RxHdrNext+:RxPageW];
            words_left_q <= BeatWordsW'((header_len + 16'd3) >> 2);
            last_bytes_q <= header_len[1:0] - 2'd1;
          end
        end
        FETCH_DATA: begin
          if (read_data) begin
            read_page_q   <= data_page;
            read_offset_q <= data_offset;
            words_left_q  <= words_left_q - 1'b1;
            if (words_left_q == BeatWordsW'(1)) begin
              fetch_q <= FETCH_IDLE;
            end
          end
        end
        default: fetch_q <= FETCH_IDLE;
      endcase

      if (empty_now) begin
        fetch_page_q <= boundary_d;
      end
    end
  end

  // ring RAM
  ring_addr_t ram_addr;
  logic [31:0] ram_wdata;

  always_comb begin
    if (header_q) begin
      ram_addr                       = {first_q, offset_t'(0)};
      ram_wdata                      = '0;
      ram_wdata[RxHdrLen+:RxHdrLenW] = RxHdrLenW'(header_len_q);
      ram_wdata[RxHdrNext+:RxPageW]  = header_next_q;
      ram_wdata[RxHdrGroup]          = group_q;
      ram_wdata[RxHdrValid]          = 1'b1;
    end else if (word_we) begin
      ram_addr  = {word_page, word_offset};
      ram_wdata = tx_word_i.data;
    end else if (read_header) begin
      ram_addr  = {fetch_page_q, offset_t'(0)};
      ram_wdata = tx_word_i.data;
    end else begin
      ram_addr  = {data_page, data_offset};
      ram_wdata = tx_word_i.data;
    end
  end

  lrs_ram_sp #(
      .Depth(RingWords),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (header_q || word_we || ram_read),
      .we_i   (header_q || word_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // prefetch FIFO
  beat_t fifo_in, fifo_out;
  logic fifo_in_ready, fifo_out_valid, beat_taken;

  assign fifo_in = '{
          header: pipe_header_q[1],
          last: pipe_last_q[1],
          bytes: pipe_bytes_q[1],
          data: ram_rdata
      };

  lrs_fifo #(
      .Width($bits(beat_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pipe_valid_q[1]),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(m_axis_tready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign m_axis_tvalid_o = fifo_out_valid;
  assign m_axis_tdata_o = fifo_out.data;
  assign m_axis_tlast_o = fifo_out.last;
  assign beat_taken = fifo_out_valid && m_axis_tready_i;

  always_comb begin
    m_axis_tkeep_o = 4'hF;
    if (fifo_out.last) begin
      unique case (fifo_out.bytes)
        2'd0: m_axis_tkeep_o = 4'h1;
        2'd1: m_axis_tkeep_o = 4'h3;
        2'd2: m_axis_tkeep_o = 4'h7;
        default: m_axis_tkeep_o = 4'hF;
      endcase
    end
  end

  // release of a streamed frame
  page_t out_next_q;
  count_t out_pages_q;
  logic release_frame;
  logic [15:0] out_len;

  assign out_len = fifo_out.data[RxHdrLen+:RxHdrLenW];
  assign release_frame = beat_taken && fifo_out.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_next_q  <= '0;
      out_pages_q <= '0;
    end else if (beat_taken && fifo_out.header) begin
      out_next_q  <= fifo_out.data[RxHdrNext+:RxPageW];
      out_pages_q <= count_t'((17'(out_len) + 17'd259) >> 8);
    end
  end

  // ring pointers
  // A start waits until no frame is being stored or streamed, because those frames hold pages
  // under the old bounds. Frames for the CPU are dropped as stopped meanwhile.
  logic   commit;
  count_t stop_clamped;
  logic   current_outside;

  assign commit = header_q;
  assign stop_clamped = (stop_page_i > MaxStop) ? MaxStop : stop_page_i;
  assign empty_now = empty_pending_q && !(active_q && store_q) && !header_q
                     && reader_frames_q == '0;

  always_comb begin
    current_d = current_q;
    if (commit) begin
      current_d = header_next_q;
    end
    if (current_we_i) begin
      current_d = current_page_i;
    end
    current_outside = RxCountW'(current_d) >= stop_clamped || current_d < start_page_i;
    if (empty_now && current_outside) begin
      current_d = start_page_i;
    end
    boundary_d = empty_now ? current_d : release_frame ? out_next_q : boundary_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      stop_q <= MaxStop;
      pages_q <= MaxStop;
      current_q <= '0;
      boundary_q <= '0;
      used_q <= '0;
      pending_q <= '0;
      empty_pending_q <= 1'b0;
      reader_frames_q <= '0;
    end else begin
      current_q <= current_d;
      boundary_q <= boundary_d;
      reader_frames_q <= reader_frames_q + 2'(read_header) - 2'(release_frame);
      if (run_start_i) begin
        empty_pending_q <= 1'b1;
      end else if (empty_now) begin
        empty_pending_q <= 1'b0;
      end

      if (empty_now) begin
        start_q <= start_page_i;
        stop_q <= stop_clamped;
        pages_q <= (stop_clamped > RxCountW'(start_page_i)) ?
            stop_clamped - RxCountW'(start_page_i) : '0;
        used_q <= '0;
        pending_q <= '0;
      end else begin
        used_q <= used_q + (commit ? header_pages_q : '0) - (release_frame ? out_pages_q : '0);
        pending_q <= pending_q + count_t'(commit) - count_t'(read_header);
      end
    end
  end

  assign current_page_o  = current_q;
  assign boundary_page_o = boundary_q;
  assign used_pages_o    = used_q;

  // checks
  logic in_ring_check;
  assign in_ring_check = run && pages_q != '0;

  `LRS_ASSERT(TxHeld, tx_valid_i && !tx_ready_o |=> tx_valid_i && $stable(tx_word_i), clk_i, rst_ni)
  `LRS_ASSERT(TxReadyOnlyForHeader, !tx_ready_o && $past(tx_ready_o) |-> header_q, clk_i, rst_ni)
  `LRS_ASSERT(TxReadyBrief, header_q |=> tx_ready_o, clk_i, rst_ni)
  `LRS_ASSERT(AxisHeld, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                        ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o}), clk_i, rst_ni)
  `LRS_ASSERT(AxisKnown, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tlast_o}), clk_i,
              rst_ni)
  `LRS_ASSERT(FifoHasRoom, pipe_valid_q[1] |-> fifo_in_ready, clk_i, rst_ni)
  `LRS_ASSERT(UsedInRing, used_q <= pages_q, clk_i, rst_ni)
  `LRS_ASSERT(PendingInUsed, pending_q <= used_q, clk_i, rst_ni)
  `LRS_ASSERT(ReaderFrames, reader_frames_q <= 2'd2, clk_i, rst_ni)
  `LRS_ASSERT(StopInRange, stop_q <= MaxStop, clk_i, rst_ni)
  `LRS_ASSERT(CurrentInRing,
              in_ring_check |-> current_q >= start_q && RxCountW'(current_q) < stop_q, clk_i,
              rst_ni)
  `LRS_ASSERT(BoundaryInRing,
              in_ring_check |-> boundary_q >= start_q && RxCountW'(boundary_q) < stop_q, clk_i,
              rst_ni)
  `LRS_ASSERT(HeaderHasData, pipe_valid_q[1] && pipe_header_q[1] |-> header_len != '0, clk_i,
              rst_ni)

endmodule
