// Egress port: queues, scheduler and frame reader
//
// The scheduler takes the head of the highest non-empty queue, ring control first, then a data
// frame held after an abort, then data queues 3 to 0. A data frame goes to the reader only while
// the port forwards, its epoch is still the port's epoch and no flush of the port has come since it
// was queued, and a ring-control frame only while the port is not disabled. Any other frame is
// released unsent on the spot, so a dead or flushed port drains its queues at once. An urgent frame
// waiting in the ring-control queue cuts the data frame being read, which is held with its cells
// and tried again like a queue head once the ring-control queue is empty. A test frame being read
// is cut in the same way when a newer test frame takes its place, and it is released unsent.
module lrs_egress
  import lrs_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  port_state_e                     state_i,
    input  epoch_t                          epoch_i,
    input  queue_thresh_t                   thresh_i,
    input  enq_t                            enq_i,
    output logic                            enq_accept_o,
    input  logic                            enq_offer_i,
    input  logic                            enq_commit_i,
    input  logic                            enq_engine_i,
    input  lrs_ring_pkg::ring_hold_t        ring_hold_i,
    output logic                            buf_req_o,
    output buf_req_t                        buf_o,
    input  logic                            buf_gnt_i,
    input  logic                            buf_rvalid_i,
    input  logic                     [31:0] buf_rdata_i,
    output logic                            walk_req_o,
    output cell_t                           walk_cell_o,
    input  logic                            walk_gnt_i,
    input  logic                            walk_rvalid_i,
    input  cell_t                           walk_next_i,
    output logic                            rel_req_o,
    output cell_t                           rel_head_o,
    input  logic                            rel_gnt_i,
    output logic                            tx_valid_o,
    input  logic                            tx_ready_i,
    input  logic                            tx_held_i,
    output tx_word_t                        tx_word_o,
    output logic                            tx_pending_o,
    output logic                            tx_urgent_o,
    output logic                            tail_drop_o,
    output logic                            discard_o,
    output lrs_ring_pkg::ring_room_t        ring_room_o,
    output logic                            notify_busy_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef enum logic [1:0] {
    PICK_DATA = 2'd0,
    PICK_HELD = 2'd1,
    PICK_RING = 2'd2
  } pick_source_e;

  logic                         queues_ready;
  logic         [NumQueues-1:0] queue_busy;
  qentry_t      [NumQueues-1:0] queue_head;
  logic         [NumQueues-1:0] queue_stale;
  logic                         victim_valid;
  cell_t                        victim_head;
  logic                         victim_take;
  logic                         ring_notify;
  logic                         ring_arrival;
  logic                         ring_done;
  logic                         ring_test_cut;

  epoch_t                       epoch_q;
  logic                         epoch_seen_q;
  logic                         flush;

  logic                         pick_valid;
  pick_source_e                 pick_source;
  queue_id_e                    pick_queue;
  qentry_t                      pick;
  logic                         pick_stale;
  logic                         pick_send;
  logic                         take;
  logic                         deq;
  logic                         sched_discard;
  logic                         job_ready;
  logic                         done_valid;
  logic                         done_ready;
  cell_t                        done_head;
  logic                         cut;
  logic                         cut_done;
  logic                         done_cut;

  logic                         rel_pending_q;
  cell_t                        rel_head_q;
  logic                         rel_free;
  logic                         job_release;

  // frame in the reader, and a data frame held after an abort
  logic                         job_valid_q;
  qentry_t                      job_q;
  logic                         job_data_q;
  logic                         job_stale_q;
  logic                         job_replaced_q;
  logic                         held_valid_q;
  qentry_t                      held_q;
  logic                         held_stale_q;

  lrs_egress_queues #(
      .Port(Port)
  ) u_queues (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .thresh_i       (thresh_i),
      .enq_i          (enq_i),
      .enq_accept_o   (enq_accept_o),
      .enq_commit_i   (enq_commit_i),
      .enq_engine_i   (enq_engine_i),
      .ring_hold_i    (ring_hold_i),
      .ready_o        (queues_ready),
      .busy_o         (queue_busy),
      .head_o         (queue_head),
      .stale_o        (queue_stale),
      .deq_i          (deq),
      .deq_queue_i    (pick_queue),
      .deq_send_i     (pick_send),
      .ring_done_i    (ring_done),
      .flush_i        (flush),
      .victim_valid_o (victim_valid),
      .victim_head_o  (victim_head),
      .victim_take_i  (victim_take),
      .ring_room_o    (ring_room_o),
      .ring_notify_o  (ring_notify),
      .ring_test_cut_o(ring_test_cut)
  );

  assign tail_drop_o = enq_offer_i && !enq_accept_o;

  // flush detect
  // The epoch wraps after 16 flushes, so a queued frame's epoch alone can look current again. Every
  // flush steps the epoch by one, and we take any change as a flush of this port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      epoch_seen_q <= 1'b0;
    end else begin
      epoch_q <= epoch_i;
      epoch_seen_q <= 1'b1;
    end
  end

  assign flush = epoch_seen_q && (epoch_i != epoch_q);

  // strict priority: ring queue, held frame, data queues 3 to 0
  always_comb begin
    pick_valid = 1'b0;
    pick_source = PICK_DATA;
    pick_queue = QUEUE_DATA0;
    pick = queue_head[0];
    pick_stale = queue_stale[0];
    for (int q = 0; q < NumDataQueues; q++) begin
      if (queue_busy[q]) begin
        pick_valid = 1'b1;
        pick_queue = queue_id_e'(q);
        pick = queue_head[q];
        pick_stale = queue_stale[q];
      end
    end
    if (held_valid_q) begin
      pick_valid = 1'b1;
      pick_source = PICK_HELD;
      pick = held_q;
      pick_stale = held_stale_q || flush;
    end
    if (queue_busy[QUEUE_RING]) begin
      pick_valid = 1'b1;
      pick_source = PICK_RING;
      pick_queue = QUEUE_RING;
      pick = queue_head[QUEUE_RING];
      pick_stale = 1'b0;
    end
  end

  // send or discard
  always_comb begin
    if (pick_source == PICK_RING) begin
      pick_send = (state_i != PORT_DISABLED);
    end else begin
      pick_send = (state_i == PORT_FORWARDING) && (pick.epoch == epoch_i) && !pick_stale;
    end
  end

  // A discard needs the release register, and the reader's release and a replaced test frame go
  // first.
  assign rel_free = !rel_pending_q && !done_valid;
  assign victim_take = victim_valid && rel_free;
  // A ring-control frame is not taken while another is offered to the queue, so the new frame can
  // replace it or go ahead of it first.
  assign ring_arrival = enq_offer_i && (enq_i.queue == QUEUE_RING);
  assign take = queues_ready && pick_valid && !((pick_source == PICK_RING) && ring_arrival)
      && (pick_send ? job_ready : (rel_free && !victim_valid));
  assign deq = take && (pick_source != PICK_HELD);
  assign sched_discard = take && !pick_send;
  assign discard_o = sched_discard || victim_take || (job_release && done_cut);

  // An urgent ring-control frame cuts a data frame whose last word has not gone, and a newer test
  // frame the test frame that it replaced. Waiting urgent frames always head the ring-control
  // queue.
  assign cut = job_valid_q && ((job_data_q && queue_busy[QUEUE_RING]
      && queue_head[QUEUE_RING].urgent) || job_replaced_q);

  lrs_egress_reader u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (take && pick_send),
      .job_ready_o  (job_ready),
      .job_head_i   (pick.head),
      .job_len_i    (pick.len),
      .job_tstamp_i (pick.tstamp),
      .buf_req_o    (buf_req_o),
      .buf_o        (buf_o),
      .buf_gnt_i    (buf_gnt_i),
      .buf_rvalid_i (buf_rvalid_i),
      .buf_rdata_i  (buf_rdata_i),
      .walk_req_o   (walk_req_o),
      .walk_cell_o  (walk_cell_o),
      .walk_gnt_i   (walk_gnt_i),
      .walk_rvalid_i(walk_rvalid_i),
      .walk_next_i  (walk_next_i),
      .tx_valid_o   (tx_valid_o),
      .tx_ready_i   (tx_ready_i),
      .tx_held_i    (tx_held_i),
      .tx_word_o    (tx_word_o),
      .tx_pending_o (tx_pending_o),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_head_o  (done_head),
      .cut_i        (cut),
      .cut_release_i(!job_data_q),
      .cut_done_o   (cut_done),
      .done_cut_o   (done_cut)
  );

  // job and held frame
  // Every flush marks them stale, as the queues mark their frames, so a held frame is judged by
  // the same rule as a queue head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      job_data_q <= 1'b0;
      job_stale_q <= 1'b0;
      job_replaced_q <= 1'b0;
      held_valid_q <= 1'b0;
      held_q <= '0;
      held_stale_q <= 1'b0;
    end else begin
      if (flush) begin
        job_stale_q  <= 1'b1;
        held_stale_q <= 1'b1;
      end

      if (take && pick_send) begin
        job_valid_q <= 1'b1;
        job_q <= pick;
        job_data_q <= (pick_source != PICK_RING);
        job_stale_q <= flush;
        job_replaced_q <= 1'b0;
      end else if (done_valid && done_ready) begin
        job_valid_q <= 1'b0;
      end else if (cut_done) begin
        job_valid_q <= 1'b0;
      end

      if (ring_test_cut) begin
        job_replaced_q <= 1'b1;
      end

      if (cut_done) begin
        held_valid_q <= 1'b1;
        held_q <= job_q;
        held_stale_q <= job_stale_q || flush;
      end else if (take && (pick_source == PICK_HELD)) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  assign notify_busy_o = ring_notify || (job_valid_q && job_q.notify);

  // urgency of the next frame
  // While the reader offers a first word, or fetches that of a ring-control frame, the flag is that
  // frame's own. Otherwise the next frame to be offered is the head of the ring-control queue when
  // that head is urgent, because it cuts a data frame being read and is taken before anything else.
  // A data frame still being fetched counts as cut here, since an urgent head cuts it at once.
  logic ring_head_urgent;
  logic job_urgent;

  assign ring_head_urgent = queue_busy[QUEUE_RING] && queue_head[QUEUE_RING].urgent
      && (state_i != PORT_DISABLED);
  assign job_urgent = job_valid_q && !job_data_q && job_q.urgent;
  assign tx_urgent_o = (tx_pending_o && (tx_valid_o || !job_data_q)) ? job_urgent
      : ring_head_urgent;

  // A ring-control frame keeps its place in the queue until its last word has gone. A test frame
  // whose place was taken has no place left to free, and its abort word frees none.
  assign ring_done = tx_valid_o && tx_ready_i && tx_word_o.last && !tx_word_o.abort && job_valid_q
      && !job_data_q && !job_replaced_q;

  // release
  // The reader's own release goes first, then a replaced frame, then a discard.
  logic  rel_load;
  cell_t rel_load_head;

  assign done_ready = !rel_pending_q;
  assign rel_req_o = rel_pending_q;
  assign rel_head_o = rel_head_q;
  assign job_release = done_valid && done_ready;
  assign rel_load = job_release || victim_take || sched_discard;
  assign rel_load_head = job_release ? done_head : victim_take ? victim_head : pick.head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pending_q <= 1'b0;
      rel_head_q <= '0;
    end else begin
      if (rel_gnt_i) begin
        rel_pending_q <= 1'b0;
      end
      if (rel_load) begin
        rel_pending_q <= 1'b1;
        rel_head_q <= rel_load_head;
      end
    end
  end

  // checks
  logic held_discard;
  logic first_owed_q;
  logic cut_seen_q;
  logic taken_urgent_q;

  assign held_discard = sched_discard && (pick_source == PICK_HELD);

  // taken frames whose first word has not gone, apart from the reader
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_owed_q   <= 1'b0;
      cut_seen_q     <= 1'b0;
      taken_urgent_q <= 1'b0;
    end else begin
      if (take && pick_send) begin
        first_owed_q   <= 1'b1;
        taken_urgent_q <= (pick_source == PICK_RING) && pick.urgent;
      end else if ((tx_valid_o && tx_ready_i) || cut_done || job_release) begin
        first_owed_q <= 1'b0;
      end
      if (take && pick_send) begin
        cut_seen_q <= 1'b0;
      end else if (cut) begin
        cut_seen_q <= 1'b1;
      end
    end
  end

  `LRS_ASSERT(RelReqStable, rel_req_o && !rel_gnt_i |=> rel_req_o && $stable(rel_head_o), clk_i,
              rst_ni)
  `LRS_ASSERT(RelGntOnlyWithReq, rel_gnt_i |-> rel_req_o, clk_i, rst_ni)
  `LRS_ASSERT(BufGntOnlyWithReq, buf_gnt_i |-> buf_req_o, clk_i, rst_ni)
  `LRS_ASSERT(WalkGntOnlyWithReq, walk_gnt_i |-> walk_req_o, clk_i, rst_ni)
  `LRS_ASSERT(OneReleaseAtATime, rel_load |-> !rel_pending_q, clk_i, rst_ni)
  `LRS_ASSERT(OneDiscardAtATime, !(sched_discard && victim_take), clk_i, rst_ni)
  `LRS_ASSERT(TailDropOnlyOnRefusal, tail_drop_o |-> !enq_commit_i, clk_i, rst_ni)
  `LRS_ASSERT(EpochSingleStep, flush |-> epoch_i == epoch_q + 1'b1, clk_i, rst_ni)
  `LRS_ASSERT(RingFrameCutOnlyReplaced, cut |-> job_data_q || (job_q.ring_test && job_replaced_q),
              clk_i, rst_ni)
  `LRS_ASSERT(TestCutWhileRead, ring_test_cut |-> job_valid_q && !job_data_q && job_q.ring_test,
              clk_i, rst_ni)
  `LRS_ASSERT(CutRingFrameReleased, done_cut |-> !job_data_q, clk_i, rst_ni)
  `LRS_ASSERT(JobOneAtATime, take && pick_send |-> !job_valid_q, clk_i, rst_ni)
  `LRS_ASSERT(HeldFromDataJob, cut_done |-> job_valid_q && job_data_q && !held_valid_q, clk_i,
              rst_ni)
  `LRS_ASSERT(HeldOnlyBehindRing, held_valid_q |-> !(job_valid_q && job_data_q), clk_i, rst_ni)
  `LRS_ASSERT(HeldNeverReleased,
              rel_load && held_valid_q && !held_discard |-> rel_load_head != held_q.head, clk_i,
              rst_ni)
  `LRS_ASSERT(JobNotReleasedEarly,
              rel_load && job_valid_q && !job_release |-> rel_load_head != job_q.head, clk_i,
              rst_ni)
  `LRS_ASSERT(PendingAfterTake, take && pick_send |=> tx_pending_o, clk_i, rst_ni)
  `LRS_ASSERT(PendingOnlyWhenOwed, tx_pending_o |-> first_owed_q, clk_i, rst_ni)
  `LRS_ASSERT(PendingUntilFirstWord, first_owed_q && !cut_seen_q |-> tx_pending_o, clk_i, rst_ni)
  `LRS_ASSERT(FirstWordWhilePending, tx_valid_o && tx_ready_i && first_owed_q |-> tx_pending_o,
              clk_i, rst_ni)
  `LRS_ASSERT(PendingEndsAtFirstWord, tx_pending_o && tx_valid_o && tx_ready_i |=> !tx_pending_o,
              clk_i, rst_ni)
  `LRS_ASSERT(OfferedUrgency, tx_valid_o && first_owed_q |-> tx_urgent_o == taken_urgent_q, clk_i,
              rst_ni)
  `LRS_ASSERT(UrgentTakenNext,
              take && tx_urgent_o && !first_owed_q
              |-> pick_send && (pick_source == PICK_RING) && pick.urgent,
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(StateKnown, {state_i, epoch_i, enq_offer_i, rel_gnt_i}, clk_i, rst_ni)

endmodule
