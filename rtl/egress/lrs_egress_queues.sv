// Queue lists of one egress port
//
// Every data queue is a linked list of frames kept by head cell. The head frame of a queue sits in
// flops, and the link RAM entry at the head cell of a frame holds the entry of the frame queued
// behind it, so an enqueue costs one RAM write at the tail and a dequeue one RAM read at the old
// head. While that read is in flight the scheduler holds off, because the queue's new head is not
// yet known. At a flush we mark every data frame then queued as stale by counting them, and since
// the queues are first in, first out, the stale frames are always the ones at the front. The
// ring-control queue of a ring port has one place for a test frame and one for any other frame,
// both in flops. A frame keeps its place while it is sent, urgent frames leave first, and a frame
// that arrives for a waiting place may replace the frame there. A test frame that arrives while
// another is sent takes its place at once, and the reader cuts and releases the one sent. Each
// place keeps two replaced frames, oldest first, until the release register takes them. While the
// ring generator holds the place of other frames for a frame on its way, only that frame (or an
// urgent relayed frame over a held frame that is not urgent) may take or replace it, and a frame
// that the held frame may replace is not started.
module lrs_egress_queues
  import lrs_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  queue_thresh_t                            thresh_i,
    // The tail cell and the mask are the buffer's business, and only this port's epoch is kept.
    // verilator lint_off UNUSEDSIGNAL
    input  enq_t                                     enq_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                     enq_accept_o,
    input  logic                                     enq_commit_i,
    input  logic                                     enq_engine_i,
    input  lrs_ring_pkg::ring_hold_t                 ring_hold_i,
    output logic                                     ready_o,
    output logic                     [NumQueues-1:0] busy_o,
    output qentry_t                  [NumQueues-1:0] head_o,
    output logic                     [NumQueues-1:0] stale_o,
    input  logic                                     deq_i,
    input  queue_id_e                                deq_queue_i,
    input  logic                                     deq_send_i,
    input  logic                                     ring_done_i,
    input  logic                                     flush_i,
    output logic                                     victim_valid_o,
    output cell_t                                    victim_head_o,
    input  logic                                     victim_take_i,
    output lrs_ring_pkg::ring_room_t                 ring_room_o,
    output logic                                     ring_notify_o,
    output logic                                     ring_test_cut_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam bit HasRing = (Port < NumRingPorts);
  localparam int unsigned RingQueue = int'(QUEUE_RING);
  localparam int unsigned SumW = $bits(cell_count_t) + 1;
  localparam int unsigned LinkLatency = 2;
  localparam int unsigned FramesW = $clog2(NumCells + 1);
  localparam int unsigned PlaceTest = 0;
  localparam int unsigned PlaceOther = 1;
  localparam int unsigned NumPlaces = 2;

  typedef struct packed {
    qentry_t      entry;
    frame_cells_t ncells;
  } link_t;

  localparam int unsigned LinkW = $bits(link_t);

  // data queues
  link_t       [NumDataQueues-1:0]              head_q;
  cell_t       [NumDataQueues-1:0]              tail_q;
  cell_count_t [NumDataQueues-1:0]              depth_q;
  cell_count_t [NumDataQueues-1:0]              depth_d;
  logic        [NumDataQueues-1:0][FramesW-1:0] frames_q;
  logic        [NumDataQueues-1:0][FramesW-1:0] stale_q;
  logic        [NumDataQueues-1:0][FramesW-1:0] stale_now;

  logic                                         live_q;
  logic                                         room;
  link_t                                        enq_link;
  logic        [NumDataQueues-1:0]              data_busy;
  logic        [NumDataQueues-1:0]              more;
  logic        [NumDataQueues-1:0]              empty_after;
  logic                                         enq_to_head;
  logic                                         link_write;
  logic                                         read_now;
  logic                                         link_read;
  cell_t                                        link_addr;
  logic        [        LinkW-1:0]              link_rdata;

  logic                                         fetch_wait_q;
  cell_t                                        fetch_addr_q;
  logic        [NumDataQueues-1:0]              fetch_sel_q;
  logic        [    NumQueues-1:0]              enq_sel;
  logic        [    NumQueues-1:0]              deq_sel;
  logic        [NumDataQueues-1:0]              enq_data_sel;
  logic        [NumDataQueues-1:0]              deq_data_sel;
  cell_t                                        enq_tail;
  cell_t                                        deq_head;
  logic        [  LinkLatency-1:0]              fetch_pipe_q;

  // ring-control queue
  qentry_t                                      ring_test_q;
  qentry_t                                      ring_other_q;
  logic                                         ring_test_valid_q;
  logic                                         ring_other_valid_q;
  logic                                         ring_test_sending_q;
  logic                                         ring_other_sending_q;
  logic                                         ring_test_first_q;
  logic        [    NumPlaces-1:0]              victim_q;
  cell_t       [    NumPlaces-1:0]              victim_head_q;
  logic        [    NumPlaces-1:0]              victim_back_q;
  cell_t       [    NumPlaces-1:0]              victim_back_head_q;
  logic        [    NumPlaces-1:0]              victims_full;
  logic        [    NumPlaces-1:0]              replace;
  cell_t       [    NumPlaces-1:0]              replaced_head;
  logic        [    NumPlaces-1:0]              take_victim;
  logic                                         ring_test_waiting;
  logic                                         ring_other_waiting;
  logic                                         ring_enq;
  logic                                         ring_deq;
  logic                                         ring_head_test;
  logic                                         held;
  logic                                         held_shut;
  logic                                         held_frozen;

  // entry as held by the port
  always_comb begin
    enq_link.entry.head = enq_i.head;
    enq_link.entry.len = enq_i.len;
    enq_link.entry.epoch = enq_i.epochs[Port];
    enq_link.entry.ring_test = enq_i.ring_test;
    enq_link.entry.urgent = enq_i.urgent;
    enq_link.entry.notify = enq_i.notify;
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
    enq_data_sel = enq_sel[NumDataQueues-1:0];
    deq_data_sel = deq_sel[NumDataQueues-1:0];
  end

  // A frame that would replace another is refused only while two frames replaced before in the
  // same place still wait for their release.
  assign victims_full = victim_q & victim_back_q;

  // place of other frames held for the generator
  // A relayed frame finds a held place taken. Only an urgent one over a held frame that is not
  // urgent goes in, because it would have replaced that frame had it been queued at its take.
  assign held = HasRing && ring_hold_i.held;
  assign held_shut = held && !enq_engine_i && !(enq_i.urgent && !ring_hold_i.urgent);
  assign held_frozen = held && ring_hold_i.urgent && ring_other_waiting && !ring_other_q.urgent;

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
      if (enq_i.ring_test) begin
        room = HasRing && !(ring_test_waiting && victims_full[PlaceTest]);
      end else begin
        room = HasRing && !held_shut && (!ring_other_valid_q || (ring_other_waiting
            && !ring_other_q.urgent && enq_i.urgent && !victims_full[PlaceOther]));
      end
    end
  end

  assign enq_accept_o = live_q && room;

  // data queue occupancy
  always_comb begin
    for (int q = 0; q < NumDataQueues; q++) begin
      data_busy[q] = (depth_q[q] != '0);
      more[q] = (depth_q[q] != cell_count_t'(head_q[q].ncells));
      empty_after[q] = !data_busy[q] || (deq_i && deq_data_sel[q] && !more[q]);
    end
  end

  // link RAM port, writes first
  always_comb begin
    enq_tail = '0;
    deq_head = '0;
    for (int q = 0; q < NumDataQueues; q++) begin
      if (enq_data_sel[q]) begin
        enq_tail = tail_q[q];
      end
      if (deq_data_sel[q]) begin
        deq_head = head_q[q].entry.head;
      end
    end
  end

  assign enq_to_head = |(enq_data_sel & empty_after);
  assign link_write = enq_commit_i && |enq_data_sel && !enq_to_head;
  assign read_now = deq_i && |(deq_data_sel & more);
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
        fetch_sel_q  <= deq_data_sel;
      end
      fetch_wait_q <= (fetch_wait_q || read_now) && !link_read;
      fetch_pipe_q <= {fetch_pipe_q[LinkLatency-2:0], link_read};
    end
  end

  // depths
  always_comb begin
    for (int q = 0; q < NumDataQueues; q++) begin
      depth_d[q] = depth_q[q];
      if (enq_commit_i && enq_data_sel[q]) begin
        depth_d[q] = depth_d[q] + cell_count_t'(enq_i.ncells);
      end
      if (deq_i && deq_data_sel[q]) begin
        depth_d[q] = depth_d[q] - cell_count_t'(head_q[q].ncells);
      end
    end
  end

  // stale frames
  // A frame committed in the flush cycle is left out, because its entry already carries the epoch
  // of its lookup and the epoch check judges it. The head frame counts as stale in that cycle.
  always_comb begin
    for (int q = 0; q < NumDataQueues; q++) begin
      stale_now[q] = flush_i ? frames_q[q] : stale_q[q];
    end
  end

  // lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q  <= '0;
      tail_q   <= '0;
      head_q   <= '0;
      frames_q <= '0;
      stale_q  <= '0;
    end else begin
      depth_q <= depth_d;

      for (int q = 0; q < NumDataQueues; q++) begin
        if (fetch_pipe_q[LinkLatency-1] && fetch_sel_q[q]) begin
          head_q[q] <= link_t'(link_rdata);
        end
        if (enq_commit_i && enq_data_sel[q]) begin
          tail_q[q] <= enq_i.head;
          if (enq_to_head) begin
            head_q[q] <= enq_link;
          end
        end
        frames_q[q] <= frames_q[q] + FramesW'(enq_commit_i && enq_data_sel[q])
            - FramesW'(deq_i && deq_data_sel[q]);
        stale_q[q] <= stale_now[q] - FramesW'(deq_i && deq_data_sel[q] && (stale_now[q] != '0));
      end
    end
  end

  // ring-control places
  // Urgent frames leave first and frames of equal urgency in arrival order. The scheduler never
  // dequeues from this queue in a cycle with an enqueue offered to it, so a frame is never
  // replaced as it leaves and a new urgent frame is never passed by a non-urgent one.
  assign ring_test_waiting = ring_test_valid_q && !ring_test_sending_q;
  assign ring_other_waiting = ring_other_valid_q && !ring_other_sending_q;
  assign ring_enq = HasRing && enq_commit_i && enq_sel[RingQueue];
  assign ring_deq = HasRing && deq_i && deq_sel[RingQueue];
  assign replace[PlaceTest] = ring_enq && enq_i.ring_test && ring_test_waiting;
  assign replace[PlaceOther] = ring_enq && !enq_i.ring_test && ring_other_valid_q;
  assign replaced_head[PlaceTest] = ring_test_q.head;
  assign replaced_head[PlaceOther] = ring_other_q.head;

  always_comb begin
    if (!ring_test_waiting) begin
      ring_head_test = 1'b0;
    end else if (!ring_other_waiting) begin
      ring_head_test = 1'b1;
    end else if (ring_test_q.urgent != ring_other_q.urgent) begin
      ring_head_test = ring_test_q.urgent;
    end else begin
      ring_head_test = ring_test_first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_test_q <= '0;
      ring_other_q <= '0;
      ring_test_valid_q <= 1'b0;
      ring_other_valid_q <= 1'b0;
      ring_test_sending_q <= 1'b0;
      ring_other_sending_q <= 1'b0;
      ring_test_first_q <= 1'b0;
    end else begin
      // last word handed over
      if (ring_done_i) begin
        if (ring_test_sending_q) begin
          ring_test_valid_q   <= 1'b0;
          ring_test_sending_q <= 1'b0;
        end else begin
          ring_other_valid_q   <= 1'b0;
          ring_other_sending_q <= 1'b0;
        end
      end

      // taken by the scheduler, to send or to drop
      if (ring_deq) begin
        if (ring_head_test) begin
          ring_test_valid_q   <= deq_send_i;
          ring_test_sending_q <= deq_send_i;
        end else begin
          ring_other_valid_q   <= deq_send_i;
          ring_other_sending_q <= deq_send_i;
        end
      end

      // new frame, in a free place, over a waiting one or over a test frame being sent
      if (ring_enq) begin
        if (enq_i.ring_test) begin
          ring_test_q <= enq_link.entry;
          ring_test_valid_q <= 1'b1;
          ring_test_sending_q <= 1'b0;
        end else begin
          ring_other_q <= enq_link.entry;
          ring_other_valid_q <= 1'b1;
        end
        ring_test_first_q <= !enq_i.ring_test;
      end
    end
  end

  // replaced frames, released unsent, the test place first and each place oldest first
  assign take_victim[PlaceTest]  = victim_take_i && victim_q[PlaceTest];
  assign take_victim[PlaceOther] = victim_take_i && !victim_q[PlaceTest];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
      victim_head_q <= '0;
      victim_back_q <= '0;
      victim_back_head_q <= '0;
    end else begin
      for (int place = 0; place < NumPlaces; place++) begin
        if (take_victim[place]) begin
          victim_q[place] <= victim_back_q[place];
          victim_head_q[place] <= victim_back_head_q[place];
          victim_back_q[place] <= 1'b0;
        end
        if (replace[place]) begin
          if (take_victim[place] ? !victim_back_q[place] : !victim_q[place]) begin
            victim_q[place] <= 1'b1;
            victim_head_q[place] <= replaced_head[place];
          end else begin
            victim_back_q[place] <= 1'b1;
            victim_back_head_q[place] <= replaced_head[place];
          end
        end
      end
    end
  end

  assign victim_valid_o = |victim_q;
  assign victim_head_o = victim_q[PlaceTest] ? victim_head_q[PlaceTest] : victim_head_q[PlaceOther];

  // room as the generator sees it
  always_comb begin
    ring_room_o = '0;
    if (HasRing) begin
      ring_room_o.other_busy = ring_other_valid_q;
      ring_room_o.other_replaceable = ring_other_waiting && !ring_other_q.urgent;
    end
  end

  assign ring_notify_o = (ring_test_valid_q && ring_test_q.notify)
      || (ring_other_valid_q && ring_other_q.notify);

  // The frame cut here is now held by the reader alone, which releases it.
  assign ring_test_cut_o = ring_enq && enq_i.ring_test && ring_test_sending_q && !ring_done_i;

  // queue heads for the scheduler
  always_comb begin
    busy_o  = '0;
    head_o  = '0;
    stale_o = '0;
    for (int q = 0; q < NumDataQueues; q++) begin
      busy_o[q]  = data_busy[q];
      head_o[q]  = head_q[q].entry;
      stale_o[q] = (stale_now[q] != '0);
    end
    // A waiting frame that the held frame may replace is not started, and nothing behind it.
    busy_o[RingQueue] = (ring_test_waiting || ring_other_waiting)
        && !(held_frozen && !ring_head_test);
    head_o[RingQueue] = ring_head_test ? ring_test_q : ring_other_q;
  end

  // checks
  logic head_race;
  logic ring_urgent_waits;

  assign head_race = enq_commit_i && enq_to_head && |(enq_data_sel & fetch_sel_q);
  assign ring_urgent_waits = (ring_test_waiting && ring_test_q.urgent)
      || (ring_other_waiting && ring_other_q.urgent);

  `LRS_ASSERT(CommitOnlyIfAccepted, enq_commit_i |-> enq_accept_o, clk_i, rst_ni)
  `LRS_ASSERT(CommitHasCells, enq_commit_i |-> enq_i.ncells != '0, clk_i, rst_ni)
  `LRS_ASSERT(CommitHasBytes, enq_commit_i |-> enq_i.len != '0, clk_i, rst_ni)
  `LRS_ASSERT(DequeueWhenReady, deq_i |-> ready_o && busy_o[deq_queue_i], clk_i, rst_ni)
  for (genvar q = 0; q < NumDataQueues; q++) begin : gen_depth_checks
    `LRS_ASSERT(DepthNoUnderflow,
                deq_i && deq_data_sel[q] |-> depth_q[q] >= cell_count_t'(head_q[q].ncells), clk_i,
                rst_ni)
    `LRS_ASSERT(DepthNoOverflow,
                enq_commit_i && enq_data_sel[q]
                |-> SumW'(depth_q[q]) + SumW'(enq_i.ncells) <= SumW'(NumCells),
                clk_i, rst_ni)
  end
  `LRS_ASSERT(HeadLoadHasNoRace, fetch_pipe_q[LinkLatency-1] |-> !head_race, clk_i, rst_ni)
  `LRS_ASSERT(RingTestPlaceHoldsTest, ring_test_valid_q |-> ring_test_q.ring_test, clk_i, rst_ni)
  `LRS_ASSERT(RingOtherPlaceHoldsOther, ring_other_valid_q |-> !ring_other_q.ring_test, clk_i,
              rst_ni)
  `LRS_ASSERT(SendingHoldsPlace, ring_test_sending_q |-> ring_test_valid_q, clk_i, rst_ni)
  `LRS_ASSERT(SendingHoldsPlaceOther, ring_other_sending_q |-> ring_other_valid_q, clk_i, rst_ni)
  `LRS_ASSERT(OneRingFrameSent, !(ring_test_sending_q && ring_other_sending_q), clk_i, rst_ni)
  `LRS_ASSERT(RingDoneWhileSending, ring_done_i |-> ring_test_sending_q || ring_other_sending_q,
              clk_i, rst_ni)
  `LRS_ASSERT(RingDeqOnlyWhenIdle,
              ring_deq && deq_send_i |-> !ring_test_sending_q && !ring_other_sending_q, clk_i,
              rst_ni)
  `LRS_ASSERT(NoRingEnqAndDeq, !(ring_enq && ring_deq), clk_i, rst_ni)
  `LRS_ASSERT(TestCutFreesPlace, ring_test_cut_o |=> ring_test_valid_q && !ring_test_sending_q,
              clk_i, rst_ni)
  `LRS_ASSERT(TestCutNoVictim, ring_test_cut_o |-> !replace[PlaceTest], clk_i, rst_ni)
  `LRS_ASSERT(NoOtherOverSent, ring_enq && !enq_i.ring_test |-> !ring_other_sending_q, clk_i,
              rst_ni)
  `LRS_ASSERT(ReplaceOnlyNonUrgent, replace[PlaceOther] |-> enq_i.urgent && !ring_other_q.urgent,
              clk_i, rst_ni)
  `LRS_ASSERT(
      HeldPlaceForEngine,
      ring_enq && !enq_i.ring_test && held && !enq_engine_i |-> enq_i.urgent && !ring_hold_i.urgent,
      clk_i, rst_ni)
  `LRS_ASSERT(HeldFrameNotStarted,
              ring_deq && held && ring_hold_i.urgent && !ring_head_test |-> ring_other_q.urgent,
              clk_i, rst_ni)
  `LRS_ASSERT(UrgentNeverBehindNonUrgent, ring_urgent_waits |-> head_o[RingQueue].urgent, clk_i,
              rst_ni)
  if (!HasRing) begin : gen_local_checks
    `LRS_ASSERT(RingQueueUnused, !ring_test_valid_q && !ring_other_valid_q && !victim_valid_o,
                clk_i, rst_ni)
  end
  `LRS_ASSERT(VictimTakenOnce, victim_take_i |-> victim_valid_o, clk_i, rst_ni)
  for (genvar place = 0; place < NumPlaces; place++) begin : gen_victim_checks
    logic place_valid;

    assign place_valid = (place == PlaceTest) ? ring_test_valid_q : ring_other_valid_q;

    `LRS_ASSERT(VictimRoom, replace[place] |-> !victims_full[place], clk_i, rst_ni)
    `LRS_ASSERT(VictimsInOrder, victim_back_q[place] |-> victim_q[place], clk_i, rst_ni)
    `LRS_ASSERT(VictimNotHead,
                victim_q[place] && place_valid |-> victim_head_q[place] != replaced_head[place],
                clk_i, rst_ni)
    `LRS_ASSERT(
        VictimBackNotHead,
        victim_back_q[place] && place_valid |-> victim_back_head_q[place] != replaced_head[place],
        clk_i, rst_ni)
    `LRS_ASSERT(VictimsApart,
                victims_full[place] |-> victim_head_q[place] != victim_back_head_q[place], clk_i,
                rst_ni)
  end
  for (genvar q = 0; q < NumDataQueues; q++) begin : gen_data_checks
    `LRS_ASSERT(StaleWithinFrames, stale_q[q] <= frames_q[q], clk_i, rst_ni)
    `LRS_ASSERT(FramesMatchDepth, (frames_q[q] == '0) == (depth_q[q] == '0), clk_i, rst_ni)
    `LRS_ASSERT(FramesWithinCells, frames_q[q] <= FramesW'(depth_q[q]), clk_i, rst_ni)
  end
  `LRS_ASSERT(StrictPriority, deq_i |-> ((busy_o >> (int'(deq_queue_i) + 1)) == '0), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ControlKnown, {enq_commit_i, deq_i, deq_send_i, ring_done_i, victim_take_i,
                                   ring_hold_i}, clk_i, rst_ni)

endmodule
