// Proof harness for the ring-control queue of ring port 0
//
// Inputs are free within the rules that lrs_egress_queues checks at its ports. Enqueues go to the
// ring-control queue only: data frames share no state with it and only hold off its dequeues.
module lrs_egress_queues_fv
  import lrs_pkg::*;
(
    input logic          clk_i,
    input queue_thresh_t thresh_i,
    input enq_t          enq_i,
    input logic          enq_commit_i,
    input logic          enq_engine_i,
    input lrs_ring_pkg::ring_hold_t ring_hold_i,
    input logic          deq_i,
    input queue_id_e     deq_queue_i,
    input logic          deq_send_i,
    input logic          ring_done_i,
    input logic          flush_i,
    input logic          victim_take_i
);

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic enq_accept, ready, victim_valid, ring_notify, ring_test_cut;
  logic [NumQueues-1:0] busy, stale;
  qentry_t [NumQueues-1:0] head;
  cell_t victim_head;
  lrs_ring_pkg::ring_room_t ring_room;

  lrs_egress_queues #(
      .Port(0)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .thresh_i       (thresh_i),
      .enq_i          (enq_i),
      .enq_accept_o   (enq_accept),
      .enq_commit_i   (enq_commit_i),
      .enq_engine_i   (enq_engine_i),
      .ring_hold_i    (ring_hold_i),
      .ready_o        (ready),
      .busy_o         (busy),
      .head_o         (head),
      .stale_o        (stale),
      .deq_i          (deq_i),
      .deq_queue_i    (deq_queue_i),
      .deq_send_i     (deq_send_i),
      .ring_done_i    (ring_done_i),
      .flush_i        (flush_i),
      .victim_valid_o (victim_valid),
      .victim_head_o  (victim_head),
      .victim_take_i  (victim_take_i),
      .ring_room_o    (ring_room),
      .ring_notify_o  (ring_notify),
      .ring_test_cut_o(ring_test_cut)
  );

  always_comb begin
    if (rst_n) begin
      assume (!enq_commit_i || (enq_accept && enq_i.queue == QUEUE_RING));
      assume (!enq_commit_i || (enq_i.ncells != '0 && enq_i.len != '0));
      assume (!deq_i || (ready && busy[deq_queue_i]));
      assume (!victim_take_i || victim_valid);
    end
  end

endmodule
