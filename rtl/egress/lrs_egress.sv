// Egress port: queues, scheduler and frame reader
//
// The scheduler takes the head of the highest non-empty queue, ring control first and then data
// queues 3 to 0. A data frame goes to the reader only while the port forwards, its epoch is still
// the port's epoch and no flush of the port has come since it was queued. A ring-control frame goes
// only while the port is not disabled. Any other frame is released unsent on the spot, so a dead or
// flushed port drains its queues at once.
module lrs_egress
  import lrs_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  port_state_e          state_i,
    input  epoch_t               epoch_i,
    input  queue_thresh_t        thresh_i,
    input  enq_t                 enq_i,
    output logic                 enq_accept_o,
    input  logic                 enq_offer_i,
    input  logic                 enq_commit_i,
    output logic                 buf_req_o,
    output buf_req_t             buf_o,
    input  logic                 buf_gnt_i,
    input  logic                 buf_rvalid_i,
    input  logic          [31:0] buf_rdata_i,
    output logic                 walk_req_o,
    output cell_t                walk_cell_o,
    input  logic                 walk_gnt_i,
    input  logic                 walk_rvalid_i,
    input  cell_t                walk_next_i,
    output logic                 rel_req_o,
    output cell_t                rel_head_o,
    input  logic                 rel_gnt_i,
    output logic                 tx_valid_o,
    input  logic                 tx_ready_i,
    output tx_word_t             tx_word_o,
    output logic                 tail_drop_o,
    output logic                 discard_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  logic                      queues_ready;
  logic      [NumQueues-1:0] queue_busy;
  qentry_t   [NumQueues-1:0] queue_head;
  logic      [NumQueues-1:0] queue_stale;

  epoch_t                    epoch_q;
  logic                      epoch_seen_q;
  logic                      flush;

  logic                      pick_valid;
  queue_id_e                 pick_queue;
  // The ring test flag only matters to the ring queue limit.
  // verilator lint_off UNUSEDSIGNAL
  qentry_t                   pick;
  // verilator lint_on UNUSEDSIGNAL
  logic                      pick_stale;
  logic                      pick_send;
  logic                      deq;
  logic                      job_ready;
  logic                      done_valid;
  logic                      done_ready;
  cell_t                     done_head;

  logic                      rel_pending_q;
  cell_t                     rel_head_q;

  lrs_egress_queues #(
      .Port(Port)
  ) u_queues (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .thresh_i    (thresh_i),
      .enq_i       (enq_i),
      .enq_accept_o(enq_accept_o),
      .enq_commit_i(enq_commit_i),
      .ready_o     (queues_ready),
      .busy_o      (queue_busy),
      .head_o      (queue_head),
      .stale_o     (queue_stale),
      .deq_i       (deq),
      .deq_queue_i (pick_queue),
      .flush_i     (flush)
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

  // strict priority, ring queue first
  always_comb begin
    pick_valid = 1'b0;
    pick_queue = QUEUE_DATA0;
    pick = queue_head[0];
    pick_stale = queue_stale[0];
    for (int q = 0; q < NumQueues; q++) begin
      if (queue_busy[q]) begin
        pick_valid = 1'b1;
        pick_queue = queue_id_e'(q);
        pick = queue_head[q];
        pick_stale = queue_stale[q];
      end
    end
  end

  // send or discard
  always_comb begin
    if (pick_queue == QUEUE_RING) begin
      pick_send = (state_i != PORT_DISABLED);
    end else begin
      pick_send = (state_i == PORT_FORWARDING) && (pick.epoch == epoch_i) && !pick_stale;
    end
  end

  // A discard needs the release register, and the reader's own release goes first.
  assign deq = queues_ready && pick_valid
      && (pick_send ? job_ready : (!rel_pending_q && !done_valid));
  assign discard_o = deq && !pick_send;

  lrs_egress_reader u_reader (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_valid_i  (deq && pick_send),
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
      .tx_word_o    (tx_word_o),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_head_o  (done_head)
  );

  // release
  assign done_ready = !rel_pending_q;
  assign rel_req_o  = rel_pending_q;
  assign rel_head_o = rel_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pending_q <= 1'b0;
      rel_head_q <= '0;
    end else begin
      if (rel_gnt_i) begin
        rel_pending_q <= 1'b0;
      end
      if (done_valid && done_ready) begin
        rel_pending_q <= 1'b1;
        rel_head_q <= done_head;
      end else if (discard_o) begin
        rel_pending_q <= 1'b1;
        rel_head_q <= pick.head;
      end
    end
  end

  // checks
  `LRS_ASSERT(RelReqStable, rel_req_o && !rel_gnt_i |=> rel_req_o && $stable(rel_head_o), clk_i,
              rst_ni)
  `LRS_ASSERT(RelGntOnlyWithReq, rel_gnt_i |-> rel_req_o, clk_i, rst_ni)
  `LRS_ASSERT(BufGntOnlyWithReq, buf_gnt_i |-> buf_req_o, clk_i, rst_ni)
  `LRS_ASSERT(WalkGntOnlyWithReq, walk_gnt_i |-> walk_req_o, clk_i, rst_ni)
  `LRS_ASSERT(DiscardHasRoom, discard_o |-> !rel_pending_q && !done_valid, clk_i, rst_ni)
  `LRS_ASSERT(TailDropOnlyOnRefusal, tail_drop_o |-> !enq_commit_i, clk_i, rst_ni)
  `LRS_ASSERT(EpochSingleStep, flush |-> epoch_i == epoch_q + 1'b1, clk_i, rst_ni)
  `LRS_ASSERT(RingNeverStale, !queue_stale[QUEUE_RING], clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(StateKnown, {state_i, epoch_i, enq_offer_i, rel_gnt_i}, clk_i, rst_ni)

endmodule
