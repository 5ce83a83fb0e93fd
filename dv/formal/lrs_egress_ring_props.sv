// Ring-control queue properties, bound into lrs_egress_queues
//
// Three trackers each follow one accepted ring-control frame by its head cell through the states
// that the specification gives it: waiting, being sent, replaced and waiting for its release, and
// gone. A test frame being sent is gone from the queue as soon as a newer test frame takes its
// place, because the reader then holds it alone. Each tracked frame must sit in exactly the matching place of the queue, and a gone frame
// in none. In the proof a tracker picks its frame freely, and in simulation it takes the next
// frame that arrives while it is free. A place of other frames held for the ring generator goes to
// the generator's frame alone, or to an urgent frame over a held frame that is not urgent.
module lrs_egress_ring_props
  import lrs_pkg::*;
#(
    parameter int unsigned Trackers = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input enq_t                      enq_i,
    input logic                      enq_accept_o,
    input logic                      enq_commit_i,
    input logic                      enq_engine_i,
    input lrs_ring_pkg::ring_hold_t  ring_hold_i,
    input logic                      deq_i,
    input queue_id_e                 deq_queue_i,
    input logic                      deq_send_i,
    input logic                      ring_done_i,
    input logic                      victim_take_i,
    input logic                      victim_valid_o,
    input cell_t                     victim_head_o,
    input qentry_t   [NumQueues-1:0] head_o,
    input logic      [NumQueues-1:0] busy_o,
    input qentry_t                   ring_test_q,
    input qentry_t                   ring_other_q,
    input logic                      ring_test_valid_q,
    input logic                      ring_other_valid_q,
    input logic                      ring_test_sending_q,
    input logic                      ring_other_sending_q,
    input logic                      ring_test_first_q,
    input logic      [          1:0] victim_q,
    input cell_t     [          1:0] victim_head_q,
    input logic      [          1:0] victim_back_q,
    input cell_t     [          1:0] victim_back_head_q,
    input logic                      ring_test_cut_o,
    input logic                      live_q,
    input logic                      has_ring
);

  typedef enum logic [2:0] {
    FREE,
    WAITING,
    SENDING,
    REPLACED,
    GONE
  } track_e;

  logic ring_enq, ring_deq, test_refused, other_refused;
  cell_t ring_head;

  // victim registers by place, test place first
  logic test_victim_q, other_victim_q, test_victim_back_q, other_victim_back_q;
  cell_t test_victim_head_q, other_victim_head_q, test_victim_back_head_q, other_victim_back_head_q;
  assign test_victim_q = victim_q[0];
  assign other_victim_q = victim_q[1];
  assign test_victim_back_q = victim_back_q[0];
  assign other_victim_back_q = victim_back_q[1];
  assign test_victim_head_q = victim_head_q[0];
  assign other_victim_head_q = victim_head_q[1];
  assign test_victim_back_head_q = victim_back_head_q[0];
  assign other_victim_back_head_q = victim_back_head_q[1];

  // held place, shut to every frame but the generator's and an urgent one over a held frame that
  // is not urgent
  logic held_shut, held_start;
  assign held_shut = has_ring && ring_hold_i.held && !enq_engine_i
      && !(enq_i.urgent && !ring_hold_i.urgent);

  assign ring_enq = enq_commit_i && enq_i.queue == QUEUE_RING;
  // A test frame is refused only while both replaced test frames of its place wait for their
  // release and another test frame waits to be sent, never because a test frame is being sent.
  logic test_victims_full, other_victims_full;
  assign test_victims_full = test_victim_q && test_victim_back_q;
  assign other_victims_full = other_victim_q && other_victim_back_q;
  assign test_refused = has_ring && live_q && enq_i.queue == QUEUE_RING && enq_i.ring_test
      && !enq_accept_o && !(test_victims_full && ring_test_valid_q && !ring_test_sending_q);
  // A frame of another type is refused only while its place is taken, except that an urgent one
  // takes the place of a waiting frame that is not urgent unless two frames replaced there before
  // still wait for their release.
  assign other_refused = has_ring && live_q && enq_i.queue == QUEUE_RING && !enq_i.ring_test
      && !enq_accept_o && !held_shut && !(ring_other_valid_q && !(!ring_other_sending_q
      && !ring_other_q.urgent && enq_i.urgent && !other_victims_full));
  assign ring_deq = deq_i && deq_queue_i == QUEUE_RING;
  assign ring_head = head_o[QUEUE_RING].head;
  // A waiting frame that the held urgent frame may replace is not started.
  assign held_start = ring_deq && has_ring && ring_hold_i.held && ring_hold_i.urgent
      && ring_other_valid_q && !ring_other_sending_q && ring_head == ring_other_q.head
      && !ring_other_q.urgent;

`ifdef FORMAL
  // read_slang leaves this undriven, and the proof script makes it a free input with setundef.
  (* anyseq *) logic [Trackers-1:0] pick;
`else
  logic [Trackers-1:0] pick;
  assign pick = '1;
`endif

  track_e [Trackers-1:0] state_q;
  cell_t  [Trackers-1:0] head_q;
  logic [Trackers-1:0] test_q, urgent_q;
  logic [Trackers-1:0][Trackers-1:0] before_q;

  // a new frame goes to the lowest free tracker that picks it
  logic [Trackers-1:0] take;
  always_comb begin
    logic taken;
    taken = 1'b0;
    take  = '0;
    for (int i = 0; i < Trackers; i++) begin
      if (ring_enq && pick[i] && !taken && (state_q[i] == FREE || state_q[i] == GONE)) begin
        take[i] = 1'b1;
        taken   = 1'b1;
      end
    end
  end

  // tracker events
  logic [Trackers-1:0] alive, waiting, deq_hit, victim_hit, reused, cut_hit;
  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      alive[i] = state_q[i] inside {WAITING, SENDING, REPLACED};
      waiting[i] = state_q[i] == WAITING;
      deq_hit[i] = ring_deq && ring_head == head_q[i];
      cut_hit[i] = state_q[i] == SENDING && test_q[i] && ring_enq && enq_i.ring_test && !ring_done_i;
      victim_hit[i] = victim_take_i && victim_head_o == head_q[i];
      reused[i] = ring_enq && enq_i.head == head_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {Trackers{FREE}};
      head_q   <= '0;
      test_q   <= '0;
      urgent_q <= '0;
      before_q <= '0;
    end else begin
      for (int i = 0; i < Trackers; i++) begin
        unique case (state_q[i])
          WAITING: begin
            if (deq_hit[i]) begin
              state_q[i] <= deq_send_i ? SENDING : GONE;
            end else if (ring_enq && enq_i.ring_test == test_q[i]) begin
              state_q[i] <= REPLACED;
            end
          end
          SENDING: begin
            if (ring_done_i || cut_hit[i]) begin
              state_q[i] <= GONE;
            end
          end
          REPLACED: begin
            if (victim_hit[i]) begin
              state_q[i] <= GONE;
            end
          end
          GONE: begin
            if (reused[i]) begin
              state_q[i] <= FREE;
            end
          end
          default: begin
          end
        endcase

        if (take[i]) begin
          state_q[i]  <= WAITING;
          head_q[i]   <= enq_i.head;
          test_q[i]   <= enq_i.ring_test;
          urgent_q[i] <= enq_i.urgent;
          for (int j = 0; j < Trackers; j++) begin
            before_q[j][i] <= alive[j] && !(j == i);
            before_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // counts and checks over the trackers
  logic two_tests, three_frames, out_of_order, bad_accept, bad_leave, lost, copied, bad_cut;
  logic head_in_use;

  always_comb begin
    int tests, frames;
    tests = 0;
    frames = 0;
    out_of_order = 1'b0;
    bad_accept = 1'b0;
    bad_leave = 1'b0;
    lost = 1'b0;
    copied = 1'b0;
    bad_cut = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      if (state_q[i] inside {WAITING, SENDING}) begin
        frames++;
        if (test_q[i]) begin
          tests++;
        end
      end

      // the frame taken must not pass a waiting frame that is more urgent, or as urgent and older
      for (int j = 0; j < Trackers; j++) begin
        if (deq_hit[i] && waiting[i] && waiting[j] && j != i
            && ((urgent_q[j] && !urgent_q[i]) || (urgent_q[j] == urgent_q[i] && before_q[j][i]))) begin
          out_of_order = 1'b1;
        end
      end

      // An accepted frame of the same kind may only replace a waiting frame or, for a test frame,
      // cut one being sent, and a frame of another type only when it is urgent over a non-urgent
      // one.
      if (ring_enq && enq_i.ring_test == test_q[i]) begin
        if (state_q[i] == SENDING && !test_q[i]) begin
          bad_accept = 1'b1;
        end
        if (waiting[i] && !test_q[i] && !(enq_i.urgent && !urgent_q[i])) begin
          bad_accept = 1'b1;
        end
      end

      // The reader is told to cut exactly the test frame being sent that lost its place.
      if ((cut_hit[i] && !ring_test_cut_o) || (ring_test_cut_o && test_q[i] && waiting[i])) begin
        bad_cut = 1'b1;
      end

      // leaving only from the right state
      if ((deq_hit[i] && !waiting[i] && state_q[i] != FREE)
          || (victim_hit[i] && state_q[i] != REPLACED && state_q[i] != FREE)) begin
        bad_leave = 1'b1;
      end

      // where the frame must be
      unique case (state_q[i])
        WAITING: begin
          if (test_q[i]) begin
            lost |= !(ring_test_valid_q && !ring_test_sending_q && ring_test_q.head == head_q[i]
                && ring_test_q.urgent == urgent_q[i]);
          end else begin
            lost |= !(ring_other_valid_q && !ring_other_sending_q
                && ring_other_q.head == head_q[i] && ring_other_q.urgent == urgent_q[i]);
          end
        end
        SENDING: begin
          if (test_q[i]) begin
            lost |= !(ring_test_sending_q && ring_test_q.head == head_q[i]);
          end else begin
            lost |= !(ring_other_sending_q && ring_other_q.head == head_q[i]);
          end
        end
        REPLACED: begin
          if (test_q[i]) begin
            lost |= !((test_victim_q && test_victim_head_q == head_q[i])
                || (test_victim_back_q && test_victim_back_head_q == head_q[i]));
          end else begin
            lost |= !((other_victim_q && other_victim_head_q == head_q[i])
                || (other_victim_back_q && other_victim_back_head_q == head_q[i]));
          end
        end
        GONE: begin
          copied |= (ring_test_valid_q && ring_test_q.head == head_q[i])
              || (ring_other_valid_q && ring_other_q.head == head_q[i])
              || (test_victim_q && test_victim_head_q == head_q[i])
              || (other_victim_q && other_victim_head_q == head_q[i])
              || (test_victim_back_q && test_victim_back_head_q == head_q[i])
              || (other_victim_back_q && other_victim_back_head_q == head_q[i]);
        end
        default: begin
        end
      endcase
    end
    two_tests = tests > 1;
    three_frames = frames > 2;
  end

  // A replaced frame is offered for release until it is taken.
  logic victim_hidden;
  always_comb begin
    victim_hidden = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      victim_hidden |= state_q[i] == REPLACED && !victim_valid_o;
    end
  end

  // Replaced frames are released test place first, each place oldest first.
  logic victim_out_of_order;
  always_comb begin
    victim_out_of_order = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      for (int j = 0; j < Trackers; j++) begin
        if (victim_hit[i] && state_q[i] == REPLACED && state_q[j] == REPLACED && j != i
            && ((test_q[j] && !test_q[i]) || (test_q[j] == test_q[i] && before_q[j][i]))) begin
          victim_out_of_order = 1'b1;
        end
      end
    end
  end

  // The buffer never hands out a cell that a queued frame still holds.
  assign head_in_use = (ring_test_valid_q && ring_test_q.head == enq_i.head)
      || (ring_other_valid_q && ring_other_q.head == enq_i.head)
      || (test_victim_q && test_victim_head_q == enq_i.head)
      || (other_victim_q && other_victim_head_q == enq_i.head)
      || (test_victim_back_q && test_victim_back_head_q == enq_i.head)
      || (other_victim_back_q && other_victim_back_head_q == enq_i.head);

`ifdef FORMAL
  // input rules of the queues, as lrs_egress_queues states them
  always_comb begin
    if (rst_ni) begin
      assume (!(ring_enq && head_in_use));
      assume (!(ring_enq && ring_deq));
      assume (!(ring_deq && deq_send_i) || !(ring_test_sending_q || ring_other_sending_q));
      assume (!ring_done_i || ring_test_sending_q || ring_other_sending_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      ring_one_test : assert (!two_tests);
      ring_two_frames : assert (!three_frames);
      ring_urgent_first : assert (!out_of_order);
      ring_accept_rules : assert (!bad_accept);
      ring_leave_once : assert (!bad_leave);
      ring_not_lost : assert (!lost);
      ring_not_copied : assert (!copied);
      ring_cut_sent_test : assert (!bad_cut);
      ring_test_taken : assert (!test_refused);
      ring_other_taken : assert (!other_refused);
      ring_held_for_engine : assert (!(ring_enq && !enq_i.ring_test && held_shut));
      ring_held_not_started : assert (!held_start);
      ring_victim_offered : assert (!victim_hidden);
      ring_victims_in_order : assert (!victim_out_of_order);
    end
  end

  // Lemmas for the induction. Those on the queue's own state are also checked by
  // lrs_egress_queues, and a tracker state outside the enum counts as a head clash.
  logic heads_distinct, one_sending, order_kept;
  always_comb begin
    int sending;
    heads_distinct = 1'b1;
    sending = 0;
    for (int i = 0; i < Trackers; i++) begin
      if (state_q[i] == SENDING) begin
        sending++;
      end
      for (int j = i + 1; j < Trackers; j++) begin
        if (state_q[i] != FREE && state_q[j] != FREE && head_q[i] == head_q[j]) begin
          heads_distinct = 1'b0;
        end
      end
    end
    one_sending = sending <= 1;
    order_kept  = 1'b1;
    for (int i = 0; i < Trackers; i++) begin
      for (int j = 0; j < Trackers; j++) begin
        if (waiting[i] && waiting[j] && test_q[i] && !test_q[j]
            && ring_test_first_q != before_q[i][j]) begin
          order_kept = 1'b0;
        end
        if (alive[i] && alive[j] && j != i && before_q[i][j] == before_q[j][i]) begin
          order_kept = 1'b0;
        end
      end
    end
    for (int i = 0; i < Trackers; i++) begin
      if (state_q[i] > GONE) begin
        heads_distinct = 1'b0;
      end
    end
  end

  // Every victim register that holds a frame holds a head cell of its own, and a back register
  // holds a frame only behind a front one, replaced after it.
  logic victims_apart, victims_ordered;
  always_comb begin
    logic [5:0] used;
    cell_t [5:0] heads;
    used = {ring_test_valid_q, ring_other_valid_q, test_victim_q, test_victim_back_q,
            other_victim_q, other_victim_back_q};
    heads = {ring_test_q.head, ring_other_q.head, test_victim_head_q, test_victim_back_head_q,
             other_victim_head_q, other_victim_back_head_q};
    victims_apart = 1'b1;
    for (int a = 0; a < 6; a++) begin
      for (int b = a + 1; b < 6; b++) begin
        if (used[a] && used[b] && heads[a] == heads[b]) begin
          victims_apart = 1'b0;
        end
      end
    end
    victims_ordered = (!test_victim_back_q || test_victim_q)
        && (!other_victim_back_q || other_victim_q);
    for (int i = 0; i < Trackers; i++) begin
      for (int j = 0; j < Trackers; j++) begin
        if (state_q[i] == REPLACED && state_q[j] == REPLACED && test_q[i] == test_q[j]
            && (test_q[i] ? (test_victim_q && test_victim_head_q == head_q[i]
                             && test_victim_back_q && test_victim_back_head_q == head_q[j])
                          : (other_victim_q && other_victim_head_q == head_q[i]
                             && other_victim_back_q && other_victim_back_head_q == head_q[j]))
            && !before_q[i][j]) begin
          victims_ordered = 1'b0;
        end
        if (state_q[i] == REPLACED && state_q[j] inside {WAITING, SENDING} && test_q[i] == test_q[j]
            && !before_q[i][j]) begin
          victims_ordered = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      lemma_heads_distinct : assert (heads_distinct);
      lemma_one_sending : assert (one_sending);
      lemma_order_kept : assert (order_kept);
      lemma_one_place_sent : assert (!(ring_test_sending_q && ring_other_sending_q));
      lemma_test_sent_held : assert (!ring_test_sending_q || ring_test_valid_q);
      lemma_other_sent_held : assert (!ring_other_sending_q || ring_other_valid_q);
      lemma_test_place : assert (!ring_test_valid_q || ring_test_q.ring_test);
      lemma_other_place : assert (!ring_other_valid_q || !ring_other_q.ring_test);
      lemma_places_apart :
      assert (!(ring_test_valid_q && ring_other_valid_q) || ring_test_q.head != ring_other_q.head);
      lemma_victims_apart : assert (victims_apart);
      lemma_victims_in_order : assert (victims_ordered);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_ring_cell_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_enq |-> !head_in_use)
  else $error("%m: ring frame enqueued on a cell still queued");
  a_ring_one_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !two_tests)
  else $error("%m: two test frames in the ring-control queue");
  a_ring_two_frames :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !three_frames)
  else $error("%m: more than two frames in the ring-control queue");
  a_ring_urgent_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_deq |-> !out_of_order)
  else $error("%m: ring frame dequeued ahead of a more urgent or older one");
  a_ring_accept_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_enq |-> !bad_accept)
  else $error("%m: ring frame accepted over a frame it may not replace");
  a_ring_leave_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_deq || victim_take_i |-> !bad_leave)
  else $error("%m: ring frame left twice or from the wrong state");
  a_ring_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|alive) |-> !lost)
  else $error("%m: tracked ring frame missing from its place");
  a_ring_not_copied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copied)
  else $error("%m: ring frame still held after it left");
  a_ring_cut_sent_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_cut)
  else $error("%m: test frame cut that was not being sent, or not cut when replaced");
  a_ring_test_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !test_refused)
  else $error("%m: test frame refused outside the release window of a replaced one");
  a_ring_other_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !other_refused)
  else $error("%m: ring frame of another type refused while the rules give it a place");
  a_ring_held_for_engine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_enq && !enq_i.ring_test |-> !held_shut)
  else $error("%m: held ring-control place given to a frame that is not the generator's");
  a_ring_held_not_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !held_start)
  else $error("%m: frame started that the held generator frame may replace");
  a_ring_victim_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !victim_hidden)
  else $error("%m: replaced ring frame not offered for release");
  a_ring_victims_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !victim_out_of_order)
  else $error("%m: replaced ring frame released ahead of an older one or one of the test place");
`endif

endmodule
