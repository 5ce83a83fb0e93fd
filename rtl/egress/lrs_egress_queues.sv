// Queue lists of one egress port
//
// Every queue is a linked list of frames kept by head cell. The head frame of a queue sits in flops,
// and the link RAM entry at the head cell of a frame holds the entry of the frame queued behind it,
// so an enqueue costs one RAM write at the tail and a dequeue one RAM read at the old head. While
// that read is in flight the scheduler holds off, because the queue's new head is not yet known.
// At a flush we mark every data frame then queued as stale by counting them, and since the queues
// are first in, first out, the stale frames are always the ones at the front.
module lrs_egress_queues
  import lrs_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  queue_thresh_t                 thresh_i,
    // The tail cell and the mask are the buffer's business, and only this port's epoch is kept.
    // verilator lint_off UNUSEDSIGNAL
    input  enq_t                          enq_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          enq_accept_o,
    input  logic                          enq_commit_i,
    output logic                          ready_o,
    output logic          [NumQueues-1:0] busy_o,
    output qentry_t       [NumQueues-1:0] head_o,
    output logic          [NumQueues-1:0] stale_o,
    input  logic                          deq_i,
    input  queue_id_e                     deq_queue_i,
    input  logic                          flush_i
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam bit HasRing = (Port < NumRingPorts);
  localparam int unsigned RingQueue = int'(QUEUE_RING);
  localparam int unsigned RingFramesW = $clog2(RingQueueFrames + 1);
  localparam int unsigned SumW = $bits(cell_count_t) + 1;
  localparam int unsigned LinkLatency = 2;
  localparam int unsigned FramesW = $clog2(NumCells + 1);

  typedef struct packed {
    qentry_t      entry;
    frame_cells_t ncells;
  } link_t;

  localparam int unsigned LinkW = $bits(link_t);

  link_t       [  NumQueues-1:0] head_q;
  cell_t       [  NumQueues-1:0] tail_q;
  cell_count_t [  NumQueues-1:0] depth_q;
  cell_count_t [  NumQueues-1:0] depth_d;
  logic        [RingFramesW-1:0] ring_frames_q;
  logic                          ring_test_q;

  logic                          live_q;
  logic                          room;
  link_t                         enq_link;
  logic        [  NumQueues-1:0] more;
  logic        [  NumQueues-1:0] empty_after;
  logic                          enq_to_head;
  logic                          link_write;
  logic                          read_now;
  logic                          link_read;
  cell_t                         link_addr;
  logic        [      LinkW-1:0] link_rdata;

  logic                          fetch_wait_q;
  cell_t                         fetch_addr_q;
  logic        [  NumQueues-1:0] fetch_sel_q;
  logic        [  NumQueues-1:0] enq_sel;
  logic        [  NumQueues-1:0] deq_sel;
  cell_t                         enq_tail;
  cell_t                         deq_head;
  logic        [LinkLatency-1:0] fetch_pipe_q;

  logic        [NumDataQueues-1:0][FramesW-1:0] frames_q;
  logic        [NumDataQueues-1:0][FramesW-1:0] stale_q;
  logic        [NumDataQueues-1:0][FramesW-1:0] stale_now;

  // entry as held by the port
  always_comb begin
    enq_link.entry.head = enq_i.head;
    enq_link.entry.len = enq_i.len;
    enq_link.entry.epoch = enq_i.epochs[Port];
    enq_link.entry.ring_test = enq_i.ring_test;
    enq_link.entry.tstamp = enq_i.tstamp;
    enq_link.ncells = enq_i.ncells;
  end

  // accept, held low until the first clock edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Queues are picked by one-hot selects, so a queue code above the ring queue reads nothing.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      enq_sel[q] = (enq_i.queue == queue_id_e'(q));
      deq_sel[q] = (deq_queue_i == queue_id_e'(q));
    end
  end

  always_comb begin
    logic [SumW-1:0] sum;
    room = 1'b0;
    for (int q = 0; q < NumDataQueues; q++) begin
      sum = SumW'(depth_q[q]) + SumW'(enq_i.ncells);
      if (enq_sel[q]) begin
        room = (sum <= SumW'(thresh_i[q]));
      end
    end
    if (enq_sel[RingQueue]) begin
      room = HasRing && (ring_frames_q < RingFramesW'(RingQueueFrames))
          && !(enq_i.ring_test && ring_test_q);
    end
  end

  assign enq_accept_o = live_q && room;

  // queue occupancy
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      busy_o[q] = (depth_q[q] != '0) && (HasRing || (q != RingQueue));
      head_o[q] = head_q[q].entry;
      more[q] = (depth_q[q] != cell_count_t'(head_q[q].ncells));
      empty_after[q] = !busy_o[q] || (deq_i && deq_sel[q] && !more[q]);
    end
  end

  // link RAM port, writes first
  always_comb begin
    enq_tail = '0;
    deq_head = '0;
    for (int q = 0; q < NumQueues; q++) begin
      if (enq_sel[q]) begin
        enq_tail = tail_q[q];
      end
      if (deq_sel[q]) begin
        deq_head = head_q[q].entry.head;
      end
    end
  end

  assign enq_to_head = |(enq_sel & empty_after);
  assign link_write = enq_commit_i && !enq_to_head;
  assign read_now = deq_i && |(deq_sel & more);
  assign link_read = !link_write && (fetch_wait_q || read_now);
  assign ready_o = !fetch_wait_q && (fetch_pipe_q == '0);

  always_comb begin
    if (link_write) begin
      link_addr = enq_tail;
    end else if (fetch_wait_q) begin
      link_addr = fetch_addr_q;
    end else begin
      link_addr = deq_head;
    end
  end

  lrs_ram_sp #(
      .Depth(NumCells),
      .Width(LinkW)
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (link_write || link_read),
      .we_i   (link_write),
      .addr_i (link_addr),
      .wdata_i(LinkW'(enq_link)),
      .rdata_o(link_rdata)
  );

  // head load after a dequeue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_wait_q <= 1'b0;
      fetch_addr_q <= '0;
      fetch_sel_q  <= '0;
      fetch_pipe_q <= '0;
    end else begin
      if (read_now) begin
        fetch_addr_q <= deq_head;
        fetch_sel_q  <= deq_sel;
      end
      fetch_wait_q <= (fetch_wait_q || read_now) && !link_read;
      fetch_pipe_q <= {fetch_pipe_q[LinkLatency-2:0], link_read};
    end
  end

  // depths
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      depth_d[q] = depth_q[q];
      if (enq_commit_i && enq_sel[q]) begin
        depth_d[q] = depth_d[q] + cell_count_t'(enq_i.ncells);
      end
      if (deq_i && deq_sel[q]) begin
        depth_d[q] = depth_d[q] - cell_count_t'(head_q[q].ncells);
      end
      if (!HasRing && (q == RingQueue)) begin
        depth_d[q] = '0;
      end
    end
  end

  // stale frames
  // A frame committed in the flush cycle is left out, because its entry already carries the epoch
  // of its lookup and the epoch check judges it. The head frame counts as stale in that cycle.
  always_comb begin
    stale_o = '0;
    for (int q = 0; q < NumDataQueues; q++) begin
      stale_now[q] = flush_i ? frames_q[q] : stale_q[q];
      stale_o[q] = (stale_now[q] != '0);
    end
  end

  // lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      ring_frames_q <= '0;
      ring_test_q <= 1'b0;
      frames_q <= '0;
      stale_q <= '0;
    end else begin
      depth_q <= depth_d;

      for (int q = 0; q < NumQueues; q++) begin
        if (fetch_pipe_q[LinkLatency-1] && fetch_sel_q[q]) begin
          head_q[q] <= link_t'(link_rdata);
        end
        if (enq_commit_i && enq_sel[q]) begin
          tail_q[q] <= enq_i.head;
          if (enq_to_head) begin
            head_q[q] <= enq_link;
          end
        end
      end

      for (int q = 0; q < NumDataQueues; q++) begin
        frames_q[q] <= frames_q[q] + FramesW'(enq_commit_i && enq_sel[q])
            - FramesW'(deq_i && deq_sel[q]);
        stale_q[q] <= stale_now[q] - FramesW'(deq_i && deq_sel[q] && (stale_now[q] != '0));
      end

      if (HasRing) begin
        ring_frames_q <= ring_frames_q
            + RingFramesW'(enq_commit_i && (enq_i.queue == QUEUE_RING))
            - RingFramesW'(deq_i && (deq_queue_i == QUEUE_RING));
        if (enq_commit_i && (enq_i.queue == QUEUE_RING) && enq_i.ring_test) begin
          ring_test_q <= 1'b1;
        end else if (deq_i && (deq_queue_i == QUEUE_RING) && head_q[RingQueue].entry.ring_test) begin
          ring_test_q <= 1'b0;
        end
      end
    end
  end

  // checks
  `LRS_ASSERT(CommitOnlyIfAccepted, enq_commit_i |-> enq_accept_o, clk_i, rst_ni)
  `LRS_ASSERT(CommitHasCells, enq_commit_i |-> enq_i.ncells != '0, clk_i, rst_ni)
  `LRS_ASSERT(CommitHasBytes, enq_commit_i |-> enq_i.len != '0, clk_i, rst_ni)
  `LRS_ASSERT(DequeueWhenReady, deq_i |-> ready_o && busy_o[deq_queue_i], clk_i, rst_ni)
  `LRS_ASSERT(DepthNoUnderflow,
              deq_i |-> depth_q[deq_queue_i] >= cell_count_t'(head_q[deq_queue_i].ncells), clk_i,
              rst_ni)
  `LRS_ASSERT(DepthNoOverflow,
              enq_commit_i |-> SumW'(depth_q[enq_i.queue]) + SumW'(enq_i.ncells) <= SumW'(NumCells),
              clk_i, rst_ni)
  `LRS_ASSERT(
      HeadLoadHasNoRace,
      fetch_pipe_q[LinkLatency-1] |-> !(enq_commit_i && enq_to_head && |(enq_sel & fetch_sel_q)),
      clk_i, rst_ni)
  `LRS_ASSERT(RingQueueBounded, ring_frames_q <= RingFramesW'(RingQueueFrames), clk_i, rst_ni)
  `LRS_ASSERT(RingTestNeedsFrame, ring_test_q |-> ring_frames_q != '0, clk_i, rst_ni)
  if (!HasRing) begin : gen_local_checks
    `LRS_ASSERT(RingQueueUnused, depth_q[RingQueue] == '0, clk_i, rst_ni)
  end
  `LRS_ASSERT(RingFramesMatchDepth, (ring_frames_q == '0) == (depth_q[RingQueue] == '0), clk_i,
              rst_ni)
  for (genvar q = 0; q < NumDataQueues; q++) begin : gen_data_checks
    `LRS_ASSERT(StaleWithinFrames, stale_q[q] <= frames_q[q], clk_i, rst_ni)
    `LRS_ASSERT(FramesMatchDepth, (frames_q[q] == '0) == (depth_q[q] == '0), clk_i, rst_ni)
    `LRS_ASSERT(FramesWithinCells, frames_q[q] <= FramesW'(depth_q[q]), clk_i, rst_ni)
  end
  `LRS_ASSERT(StrictPriority, deq_i |-> ((busy_o >> (int'(deq_queue_i) + 1)) == '0), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ControlKnown, {enq_commit_i, deq_i}, clk_i, rst_ni)

endmodule
