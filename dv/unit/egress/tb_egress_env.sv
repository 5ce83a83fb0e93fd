// One egress port with models of the buffer, the chain walk, the release and the consumer
module tb_egress_env
  import lrs_pkg::*;
  import tb_egress_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam bit HasRing = (Port < NumRingPorts);
  localparam int unsigned StallCycles = 20000;
  localparam int unsigned PaceCycles = 20;
  localparam int BurstLengths[5] = '{16, 17, 32, 40, 23};
  localparam int WindowGrantDelays[5] = '{0, 1, 3, 6, 12};

  // DUT ports
  logic                            rst_n;
  port_state_e                     state;
  epoch_t                          epoch;
  queue_thresh_t                   thresh;
  enq_t                            enq;
  logic                            enq_accept;
  logic                            enq_offer;
  logic                            enq_commit;
  logic                            enq_engine;
  lrs_ring_pkg::ring_hold_t        ring_hold;
  logic                            buf_req;
  buf_req_t                        buf_out;
  logic                            buf_gnt;
  logic                            buf_rvalid;
  logic                     [31:0] buf_rdata;
  logic                            walk_req;
  cell_t                           walk_cell;
  logic                            walk_gnt;
  logic                            walk_rvalid;
  cell_t                           walk_next;
  logic                            rel_req;
  cell_t                           rel_head;
  logic                            rel_gnt;
  logic                            tx_valid;
  logic                            tx_ready;
  tx_word_t                        tx_word;
  logic                            tail_drop;
  logic                            discard;
  lrs_ring_pkg::ring_room_t        ring_room;
  logic                            notify_busy;

  lrs_egress #(
      .Port(Port)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .state_i      (state),
      .epoch_i      (epoch),
      .thresh_i     (thresh),
      .enq_i        (enq),
      .enq_accept_o (enq_accept),
      .enq_offer_i  (enq_offer),
      .enq_commit_i (enq_commit),
      .enq_engine_i (enq_engine),
      .ring_hold_i  (ring_hold),
      .buf_req_o    (buf_req),
      .buf_o        (buf_out),
      .buf_gnt_i    (buf_gnt),
      .buf_rvalid_i (buf_rvalid),
      .buf_rdata_i  (buf_rdata),
      .walk_req_o   (walk_req),
      .walk_cell_o  (walk_cell),
      .walk_gnt_i   (walk_gnt),
      .walk_rvalid_i(walk_rvalid),
      .walk_next_i  (walk_next),
      .rel_req_o    (rel_req),
      .rel_head_o   (rel_head),
      .rel_gnt_i    (rel_gnt),
      .tx_valid_o   (tx_valid),
      .tx_ready_i   (tx_ready),
      .tx_held_i    (1'b0),
      .tx_word_o    (tx_word),
      .tail_drop_o  (tail_drop),
      .discard_o    (discard),
      .ring_room_o  (ring_room),
      .notify_busy_o(notify_busy)
  );

  // buffer contents and cell pool
  logic     [31:0] mem                              [ BufWords];
  cell_t           next_of                          [ NumCells];
  int              free_cells                       [        $];

  // reference queues
  tb_frame         queues                           [NumQueues] [$];
  tb_frame         sent                             [        $];
  tb_frame         unreleased                       [int];
  tb_frame         held;
  int              tx_index;
  tb_frame         offered;
  int              replaced_pending;
  int              replaced_other_pending;
  // Replaced frames of the test place (0) and the other place (1) not yet handed to the release
  // register. Outside the release-window phase they are dropped from here at their release.
  tb_frame         victims                          [2][$];
  bit              window_exact;
  int              handed_heads                     [$];
  int              handed_at;
  int              handed_head;
  int              discards_expected;
  int              discards_seen;
  bit              last_sent_notify;
  int              last_sent_cycle;

  // responder state
  int              cycle;
  int              buf_delay;
  int              read_due                         [        $];
  int              read_addr                        [        $];
  int              walk_delay;
  int              walk_due;
  cell_t           walk_value;
  int              rel_delay;
  int              rel_max_delay;
  int              pace_due;
  bit              in_frame;
  bit              live;
  int              since_reset;

  // knobs set by the phases
  bit              reset_req;
  tx_mode_e        tx_mode;
  int              tx_percent;
  int              max_grant_delay;
  int              enq_percent;
  int              stale_percent;
  int              ring_percent;
  int              max_len;
  bit              state_wander;
  int              flush_rate;  // per 10,000 cycles
  int              burst_left;
  int              burst_spacing;
  int              burst_due;
  int              slow_walk_percent;
  int              urgent_percent;
  int              force_urgent;
  bit              force_data;
  int              stream_left;
  int              stream_other_at;
  bit              force_test;
  bit              force_test_urgent;
  int              hold_percent;  // chance per cycle that the generator's hold changes
  bit              hold_forced;  // a directed round drives the hold
  int              force_other;  // 1 a relayed frame of the other place, 2 the generator's urgent one
  int              last_sent_id;

  // flushes of this port since time zero, kept apart from the 4-bit epoch
  int              flushes;
  bit              flush_now;
  int              burst_run;

  // tallies
  int              errors;
  int              next_id;
  int              last_progress;
  int              n_enq;
  int              n_drop;
  int              n_ring_refused;
  int              n_sent;
  int              n_discard;
  int              n_stale;
  int              n_stale_lookup;
  int              n_flushes;
  int              n_flush_queued;
  int              n_flush_enq;
  int              n_flush_deq;
  int              n_flush_enq_deq;
  int              n_flush_reading;
  int              n_flush_enq_stale;
  int              n_long_burst;
  int              n_wrap_discard;
  int              n_ring_sent_blocking;
  int              n_ring_discard;
  int              n_multi_cell;
  int              n_tstamp;
  int              n_paced_words;
  int              n_releases;
  int              n_reset_accesses;
  int              n_walk_same_cycle;
  int              n_fetch_wait;
  int              n_cell_wait;
  int              n_replaced;
  int              n_ring_other_refused;
  int              n_cuts;
  int              n_cut_silent;
  int              n_aborts;
  int              n_resent;
  int              n_held_flush_discard;
  int              n_held_state_discard;
  int              n_held_wrap_discard;
  int              n_recut;
  int              n_room_low;
  int              n_room_high;
  int              n_room_other_busy;
  int              n_room_replaceable;
  int              n_hold_shut;
  int              n_hold_urgent_over;
  int              n_hold_engine_in;
  int              n_hold_frozen;
  int              n_hold_frozen_data;
  int              n_urgent_first;
  int              n_urgent_behind_sent;
  int              n_test_cut_offers;
  int              n_test_cuts;
  int              n_test_cut_silent;
  int              n_test_cut_urgent;
  int              n_test_sent_whole;
  int              n_other_refused_sending;
  int              n_urgent_replaced;
  int              n_paced_cuts;
  int              n_notify_busy;
  int              n_notify_sending;
  int              n_window_offers;
  int              n_window_refused;
  int              n_window_one_waiting;
  int              n_window_handed;
  int              n_window_handed_other;
  int              n_window_refused_handover;
  int              n_window_pending_blocks;

  assign errors_o = errors;

  function automatic void fail(string msg);
    errors++;
    $error("port %0d cycle %0d: %s", Port, cycle, msg);
  endfunction

  function automatic int depth_of(int q);
    int sum = 0;
    for (int i = 0; i < queues[q].size(); i++) sum += queues[q][i].ncells;
    return sum;
  endfunction

  function automatic int ring_tests();
    int n = 0;
    for (int i = 0; i < queues[QUEUE_RING].size(); i++) n += queues[QUEUE_RING][i].ring_test;
    return n;
  endfunction

  function automatic int ring_others();
    return queues[QUEUE_RING].size() - ring_tests();
  endfunction

  function automatic bit ring_notify_waits();
    foreach (queues[QUEUE_RING][i]) if (queues[QUEUE_RING][i].notify) return 1;
    return 0;
  endfunction

  // ring-control frame being handed to the consumer that still holds its place, if any
  function automatic tb_frame ring_in_flight();
    if (sent.size() != 0 && sent[0].queue == QUEUE_RING && !sent[0].superseded) return sent[0];
    return null;
  endfunction

  function automatic tb_frame waiting_other();
    foreach (queues[QUEUE_RING][i])
    if (!queues[QUEUE_RING][i].ring_test) return queues[QUEUE_RING][i];
    return null;
  endfunction

  function automatic bit ring_urgent_waits();
    foreach (queues[QUEUE_RING][i]) if (queues[QUEUE_RING][i].urgent) return 1;
    return 0;
  endfunction

  // The oldest urgent frame leaves first, otherwise the oldest frame.
  function automatic int ring_head_index();
    foreach (queues[QUEUE_RING][i]) if (queues[QUEUE_RING][i].urgent) return i;
    return 0;
  endfunction

  // A frame that the generator's held urgent frame may replace waits, and so does the queue.
  function automatic bit ring_frozen();
    tb_frame head;
    if (!HasRing || !ring_hold.held || !ring_hold.urgent || queues[QUEUE_RING].size() == 0)
      return 0;
    head = queues[QUEUE_RING][ring_head_index()];
    return !head.ring_test && !head.urgent;
  endfunction

  // While the generator holds the place of other frames, another frame finds it taken, unless it
  // is urgent and the held frame is not.
  function automatic bit hold_shuts(enq_t e);
    return HasRing && !e.ring_test && ring_hold.held && !enq_engine && !(e.urgent && !ring_hold.urgent);
  endfunction

  // A test frame takes the place of a waiting test frame, cuts the one being sent or takes the free
  // place. Another frame gets in while its place is free, or when it is urgent and the frame
  // waiting there is not. A frame that would replace another is refused while both replaced-frame
  // registers of its place hold a waiting frame. Outside the release-window phase the stimulus
  // offers no replacement until the frame replaced before has been released, and the answer is
  // taken from that rule.
  function automatic bit ring_accept(enq_t e);
    tb_frame in_flight = ring_in_flight();
    tb_frame waiting = waiting_other();
    if (e.ring_test) begin
      if (ring_tests() == 0) return 1;
      return window_exact ? victims[0].size() < 2 : replaced_pending == 0;
    end
    if (hold_shuts(e)) return 0;
    if (in_flight != null && !in_flight.ring_test) return 0;
    if (waiting == null) return 1;
    return e.urgent && !waiting.urgent && victims[1].size() < 2;
  endfunction

  function automatic bit model_accept(enq_t e);
    if (!live) return 0;
    case (e.queue)
      QUEUE_DATA0, QUEUE_DATA1, QUEUE_DATA2, QUEUE_DATA3:
      return depth_of(int'(e.queue)) + int'(e.ncells) <= int'(thresh[e.queue]);
      QUEUE_RING: return HasRing && ring_accept(e);
      default: return 0;
    endcase
  endfunction

  function automatic int data_frames();
    int n = 0;
    for (int q = 0; q < NumDataQueues; q++) n += queues[q].size();
    return n;
  endfunction

  // A flush steps the epoch by one, as the database does.
  function automatic void flush_port();
    epoch = epoch + 1'b1;
    flushes++;
    flush_now = 1;
    n_flushes++;
    if (data_frames() != 0) n_flush_queued++;
    if (sent.size() != 0 && sent[0].queue != QUEUE_RING) n_flush_reading++;
  endfunction

  function automatic bit work_pending();
    foreach (queues[q]) if (queues[q].size() != 0) return 1;
    return sent.size() != 0 || unreleased.num() != 0 || held != null;
  endfunction

  function automatic void scrub_cell(int index);
    for (int w = 0; w < CellWords; w++) mem[index*CellWords+w] = $urandom;
    next_of[index] = cell_t'($urandom);
  endfunction

  function automatic void free_frame(tb_frame f);
    foreach (f.cells[i]) begin
      scrub_cell(f.cells[i]);
      free_cells.push_back(f.cells[i]);
    end
  endfunction

  function automatic void reset_model();
    foreach (queues[q]) queues[q].delete();
    sent.delete();
    unreleased.delete();
    held = null;
    replaced_pending = 0;
    replaced_other_pending = 0;
    victims[0].delete();
    victims[1].delete();
    handed_heads.delete();
    handed_at = -1;
    force_test = 0;
    force_data = 0;
    stream_left = 0;
    discards_expected = 0;
    discards_seen = 0;
    last_sent_notify = 0;
    force_urgent = 0;
    free_cells.delete();
    for (int c = 0; c < NumCells; c++) begin
      free_cells.push_back(c);
      scrub_cell(c);
    end
    tx_index  = 0;
    buf_delay = -1;
    read_due.delete();
    read_addr.delete();
    walk_delay = -1;
    walk_due = -1;
    rel_delay = -1;
    in_frame = 0;
    pace_due = 0;
    live = 0;
  endfunction

  // frame of random size in cells taken from the pool in random order
  // The egress unit holds one replaced frame per place until its release, so a frame that would
  // replace another is offered only once the one replaced before in that place has been released.
  // In the switch, frames for one place reach a port at least a frame time apart.
  function automatic tb_frame make_frame(bit urgent_ring = 0, bit one_cell = 0);
    tb_frame f = new();
    int pick;
    int mode;
    f.id = next_id++;
    if (urgent_ring || (!one_cell && $urandom_range(99) < ring_percent)) begin
      f.queue = QUEUE_RING;
      f.len = 60;
      f.ring_test = bit'($urandom_range(1));
      if (urgent_ring && ring_others() != 0) f.ring_test = 1;
      if (f.ring_test && ring_tests() != 0 && replaced_pending != 0) f.ring_test = 0;
      f.urgent = urgent_ring || ($urandom_range(99) < urgent_percent);
      if (!f.ring_test && f.urgent && replaced_other_pending != 0 && waiting_other() != null) begin
        if (urgent_ring) return null;
        f.urgent = 0;
      end
      f.notify = bit'($urandom_range(1));
    end else begin
      f.queue = queue_id_e'($urandom_range(3));
      f.ring_test = 0;
      mode = $urandom_range(9);
      if (mode < 3) f.len = $urandom_range(64, 60);
      else if (mode < 5) f.len = $urandom_range(59, 1);
      else if (mode < 8) f.len = $urandom_range(max_len, 65);
      else f.len = CellBytes * $urandom_range(max_len / CellBytes, 1) + $urandom_range(8) - 4;
      if (f.len < 1) f.len = 1;
      if (f.len > max_len) f.len = max_len;
      if (one_cell) f.len = $urandom_range(CellBytes, 1);
    end
    f.tstamp = ($urandom_range(3) == 0);
    // Looked up 1 to 15 flushes ago. The entry carries only 4 bits of epoch, so a lookup 16 or
    // more flushes before its enqueue cannot be told apart at the port.
    f.lookup_flushes = flushes;
    if ($urandom_range(99) < stale_percent || (flush_now && $urandom_range(1))) begin
      f.lookup_flushes = flushes - 1 - (flush_now ? 0 : $urandom_range(14));
    end
    f.epoch  = epoch - epoch_t'(flushes - f.lookup_flushes);
    f.ncells = (f.len + CellBytes - 1) / CellBytes;
    if (free_cells.size() < f.ncells) return null;
    for (int i = 0; i < f.ncells; i++) begin
      pick = $urandom_range(free_cells.size() - 1);
      f.cells.push_back(free_cells[pick]);
      free_cells.delete(pick);
    end
    f.head = cell_t'(f.cells[0]);
    for (int i = 0; i + 1 < f.ncells; i++) next_of[f.cells[i]] = cell_t'(f.cells[i+1]);
    for (int w = 0; w < f.nwords(); w++) begin
      f.words.push_back($urandom);
      mem[f.cells[w/CellWords]*CellWords+w%CellWords] = f.words[w];
    end
    return f;
  endfunction

  // one-cell ring-control frame of the given place and urgency
  function automatic tb_frame make_ring(bit test, bit urgent);
    tb_frame f;
    int pick;
    if (free_cells.size() == 0) return null;
    f = new();
    f.id = next_id++;
    f.queue = QUEUE_RING;
    f.len = 60;
    f.ring_test = test;
    f.urgent = urgent;
    f.notify = bit'($urandom_range(1));
    f.tstamp = test;
    f.lookup_flushes = flushes;
    f.epoch = epoch;
    f.ncells = 1;
    pick = $urandom_range(free_cells.size() - 1);
    f.cells.push_back(free_cells[pick]);
    free_cells.delete(pick);
    f.head = cell_t'(f.cells[0]);
    for (int w = 0; w < f.nwords(); w++) begin
      f.words.push_back($urandom);
      mem[f.cells[0]*CellWords+w] = f.words[w];
    end
    return f;
  endfunction

  // full-size data frame for queue 0, looked up in the current epoch
  function automatic tb_frame make_data();
    tb_frame f;
    int pick;
    f = new();
    f.id = next_id++;
    f.queue = QUEUE_DATA0;
    f.len = max_len;
    f.lookup_flushes = flushes;
    f.epoch = epoch;
    f.ncells = (f.len + CellBytes - 1) / CellBytes;
    if (free_cells.size() < f.ncells) return null;
    for (int i = 0; i < f.ncells; i++) begin
      pick = $urandom_range(free_cells.size() - 1);
      f.cells.push_back(free_cells[pick]);
      free_cells.delete(pick);
    end
    f.head = cell_t'(f.cells[0]);
    for (int i = 0; i + 1 < f.ncells; i++) next_of[f.cells[i]] = cell_t'(f.cells[i+1]);
    for (int w = 0; w < f.nwords(); w++) begin
      f.words.push_back($urandom);
      mem[f.cells[w/CellWords]*CellWords+w%CellWords] = f.words[w];
    end
    return f;
  endfunction

  function automatic enq_t enq_of(tb_frame f);
    enq_t e;
    e.head = f.head;
    e.tail = cell_t'(f.cells[f.ncells-1]);
    e.ncells = frame_cells_t'(f.ncells);
    e.len = frame_len_t'(f.len);
    e.queue = f.queue;
    e.ring_test = f.ring_test;
    e.urgent = f.urgent;
    e.notify = f.notify;
    e.tstamp = f.tstamp;
    e.mask = port_mask_t'($urandom) | port_mask_t'(1 << Port);
    for (int p = 0; p < NumPorts; p++) e.epochs[p] = epoch_t'($urandom);
    e.epochs[Port] = f.epoch;
    return e;
  endfunction

  // responders, driven in the middle of the cycle from the DUT's registered requests
  task automatic drive();
    // buffer arbiter and RAM
    buf_gnt = 0;
    if (buf_req && buf_out.we !== 1'b0) fail("write request from the reader");
    if (buf_req) begin
      if (buf_delay < 0) buf_delay = $urandom_range(max_grant_delay);
      if (buf_delay == 0) begin
        buf_gnt = 1;
        read_due.push_back(cycle + BufReadLatency);
        read_addr.push_back(int'(buf_out.addr));
        buf_delay = -1;
      end else begin
        buf_delay--;
      end
    end
    buf_rvalid = 0;
    buf_rdata  = $urandom;
    if (read_due.size() != 0 && read_due[0] == cycle) begin
      buf_rvalid = 1;
      buf_rdata  = mem[read_addr[0]];
      void'(read_due.pop_front());
      void'(read_addr.pop_front());
    end

    // next-cell walk
    walk_gnt = 0;
    walk_rvalid = 0;
    walk_next = cell_t'($urandom);
    if (walk_due == cycle) begin
      walk_rvalid = 1;
      walk_next = walk_value;
      walk_due = -1;
    end
    if (walk_req) begin
      if (walk_delay < 0) walk_delay = $urandom_range(3);
      if (walk_delay == 0) begin
        walk_gnt   = 1;
        walk_value = next_of[walk_cell];
        walk_due   = cycle + $urandom_range(4);
        if ($urandom_range(99) < slow_walk_percent) walk_due = cycle + $urandom_range(60, 30);
        walk_delay = -1;
        if (walk_due == cycle) begin
          walk_rvalid = 1;
          walk_next = walk_value;
          walk_due = -1;
          n_walk_same_cycle++;
        end
      end else begin
        walk_delay--;
      end
    end

    // release
    rel_gnt = 0;
    if (rel_req) begin
      if (rel_delay < 0) rel_delay = $urandom_range(rel_max_delay);
      if (rel_delay == 0) begin
        rel_gnt   = 1;
        rel_delay = -1;
      end else begin
        rel_delay--;
      end
    end

    // consumer
    case (tx_mode)
      TX_RANDOM: tx_ready = ($urandom_range(99) < tx_percent);
      TX_PACED:  tx_ready = (cycle >= pace_due);
      TX_ALWAYS: tx_ready = 1;
      default:   tx_ready = 0;
    endcase

    // port state
    if (state_wander && $urandom_range(1499) == 0) begin
      case ($urandom_range(
          9
      ))
        0: state = PORT_DISABLED;
        1, 2: state = PORT_BLOCKING;
        default: state = PORT_FORWARDING;
      endcase
    end
    // flushes, in bursts or at random
    flush_now = 0;
    if (burst_left > 0 && cycle >= burst_due) begin
      flush_port();
      burst_left--;
      burst_due = cycle + burst_spacing;
    end else if ($urandom_range(9999) < flush_rate) begin
      flush_port();
    end
    if (flush_now) begin
      burst_run = (data_frames() != 0) ? burst_run + 1 : 0;
      if (burst_run == 17) n_long_burst++;
    end else if (burst_left == 0) begin
      burst_run = 0;
    end

    // enqueue offer, or unrelated values that must not matter
    offered   = null;
    enq_offer = 0;
    if (stream_left > 0 && HasRing) begin
      // a test frame in every cycle, with a frame of the other place and an urgent one between
      if (stream_left == stream_other_at) offered = make_ring(0, 0);
      else if (stream_left == stream_other_at - 3) offered = make_ring(0, 1);
      else offered = make_ring(1, 0);
      stream_left--;
    end else if (force_data) begin
      offered = make_data();
      force_data = 0;
    end else if (force_urgent != 0 && HasRing) begin
      offered = make_frame(1);
      if (offered != null && model_accept(enq_of(offered))) force_urgent--;
    end else if (force_other != 0 && HasRing) begin
      offered = make_ring(0, force_other == 2);
      if (offered != null) offered.engine = (force_other == 2);
      force_other = 0;
    end else if (force_test && HasRing) begin
      offered = make_frame(1);
      if (offered != null) begin
        offered.ring_test = 1;
        offered.urgent = force_test_urgent;
        force_test = 0;
      end
    end else if (since_reset < 2) begin
      // one cell fits any threshold, so the offer right after a reset is taken
      offered = make_frame(0, 1);
    end else if ($urandom_range(99) < enq_percent) begin
      offered = make_frame();
    end
    if (offered != null) begin
      enq = enq_of(offered);
      enq_offer = 1;
    end else begin
      enq = enq_t'({$urandom, $urandom});
      enq.ncells = frame_cells_t'($urandom_range(MaxFrameCells, 1));
    end

    // generator's hold and the mark of its frames
    if (hold_forced) begin
      // left as the round set it
    end else if (hold_percent == 0) begin
      ring_hold = '0;
    end else if ($urandom_range(99) < hold_percent) begin
      ring_hold.held = bit'($urandom_range(2) != 0);
      ring_hold.urgent = ring_hold.held && bit'($urandom_range(1));
    end
    if (offered != null && hold_percent != 0) offered.engine = bit'($urandom_range(99) < 40);
    enq_engine = (offered != null) ? offered.engine : bit'($urandom_range(1));
  endtask

  task automatic check_tx();
    tb_frame       f;
    int            w;
    logic          last;
    logic    [1:0] bytes;
    if (sent.size() == 0) begin
      fail("word sent with no frame scheduled");
      return;
    end
    f = sent[0];
    // After a cut only the abort word may follow, and only when part of the frame went out.
    if (f.cut) begin
      if (tx_word.abort !== 1'b1 || !f.abort_expected) begin
        fail($sformatf("frame %0d: word after its cut (abort %0b)", f.id, tx_word.abort));
      end
      f.abort_expected = 0;
      n_aborts++;
      return;
    end
    w = tx_index;
    last = (w == f.nwords() - 1);
    bytes = last ? 2'((f.len - 1) % 4) : 2'd3;
    if (tx_word.data !== f.words[w]) begin
      fail($sformatf(
           "frame %0d word %0d data %08h, expected %08h", f.id, w, tx_word.data, f.words[w]));
    end
    if (tx_word.last !== last || (last && tx_word.bytes !== bytes)) begin
      fail($sformatf(
           "frame %0d word %0d last %0b bytes %0d, expected %0b %0d",
           f.id,
           w,
           tx_word.last,
           tx_word.bytes,
           last,
           bytes
           ));
    end
    if (tx_word.tstamp !== (w == 0 && f.tstamp)) begin
      fail($sformatf("frame %0d word %0d tstamp %0b", f.id, w, tx_word.tstamp));
    end
    if (tx_word.abort !== 1'b0) fail($sformatf("frame %0d: abort without a cut", f.id));
    tx_index++;
    if (last) begin
      void'(sent.pop_front());
      tx_index = 0;
      unreleased[int'(f.head)] = f;
      last_sent_notify = f.notify;
      last_sent_cycle = cycle;
      last_sent_id = f.id;
      if (f.superseded) n_test_sent_whole++;
      if (f.cuts != 0) n_resent++;
      n_sent++;
      if (f.ncells > 1) n_multi_cell++;
      if (f.tstamp) n_tstamp++;
    end
  endtask

  // reference updates, sampled late in the cycle when every DUT output has settled
  task automatic monitor(bit model_accept_now);
    tb_frame                  f;
    int                       top;
    bit                       send;
    bit                       cut_expected;
    bit                       notify_expected;
    tb_frame                  in_flight;
    tb_frame                  waiting;
    int                       index;
    lrs_ring_pkg::ring_room_t room_expected;

    top = -1;

    for (int q = 0; q < NumDataQueues; q++) begin
      if (int'(dut.u_queues.frames_q[q]) != queues[q].size()) begin
        fail($sformatf(
             "queue %0d holds %0d frames, expected %0d",
             q,
             dut.u_queues.frames_q[q],
             queues[q].size()
             ));
      end
      if (int'(dut.u_queues.depth_q[q]) != depth_of(q)) begin
        fail($sformatf("queue %0d depth %0d, expected %0d", q, dut.u_queues.depth_q[q], depth_of(q)
             ));
      end
    end
    if (int'(dut.u_queues.ring_test_waiting) + int'(dut.u_queues.ring_other_waiting)
        != queues[QUEUE_RING].size()) begin
      fail($sformatf(
           "ring queue holds %0d waiting frames, expected %0d",
           int'(dut.u_queues.ring_test_waiting) + int'(dut.u_queues.ring_other_waiting),
           queues[QUEUE_RING].size()
           ));
    end
    in_flight = ring_in_flight();
    if (dut.u_queues.ring_test_sending_q !== (in_flight != null && in_flight.ring_test)
        || dut.u_queues.ring_other_sending_q !== (in_flight != null && !in_flight.ring_test)) begin
      fail($sformatf(
           "ring places sending %0b %0b, expected frame %0d",
           dut.u_queues.ring_test_sending_q,
           dut.u_queues.ring_other_sending_q,
           (in_flight == null) ? -1 : in_flight.id
           ));
    end

    // ring room and notify, from the state at the start of the cycle
    waiting = waiting_other();
    room_expected = '0;
    if (HasRing) begin
      room_expected.other_busy = (waiting != null) || (in_flight != null && !in_flight.ring_test);
      room_expected.other_replaceable = (waiting != null) && !waiting.urgent;
    end
    if (ring_room !== room_expected) begin
      fail($sformatf(
           "ring room %02b, expected %02b (other busy, other replaceable)",
           ring_room,
           room_expected
           ));
    end
    if (HasRing && !ring_room.other_busy) n_room_high++;
    if (HasRing && ring_room.other_busy) n_room_low++;
    if (ring_room.other_busy) n_room_other_busy++;
    if (ring_room.other_replaceable) n_room_replaceable++;
    if (ring_urgent_waits() && in_flight != null && !in_flight.urgent) n_urgent_behind_sent++;
    // A cut ring-control frame holds the notify until it is released.
    notify_expected = ring_notify_waits() || (sent.size() != 0 && sent[0].notify
        && (!sent[0].cut || sent[0].queue == QUEUE_RING));
    if (notify_expected && notify_busy !== 1'b1) fail("notify busy low while a notify frame waits");
    // The release of a sent frame can wait a few cycles for the release register.
    if (!notify_expected && notify_busy !== 1'b0
        && !(last_sent_notify && cycle - last_sent_cycle <= 8)) begin
      fail("notify busy high with no notify frame waiting or being sent");
    end
    if (notify_busy) n_notify_busy++;
    if (notify_busy && sent.size() != 0 && sent[0].notify) n_notify_sending++;

    // A waiting urgent frame cuts the data frame being sent, and a newer test frame the test frame
    // whose place it took, unless the last word goes in this cycle. A word offered and not taken is
    // not withdrawn, so the cut waits for it to be taken. No other ring-control frame is cut.
    cut_expected = HasRing && sent.size() != 0;
    cut_expected = cut_expected && ((ring_urgent_waits() && sent[0].queue != QUEUE_RING)
        || sent[0].superseded) && !sent[0].cut;
    cut_expected = cut_expected && (!tx_valid || tx_ready);
    cut_expected = cut_expected && !(tx_valid && tx_ready && tx_word.last);
    if (dut.u_reader.cut_take !== cut_expected) begin
      fail($sformatf("cut %0b, expected %0b", dut.u_reader.cut_take, cut_expected));
    end

    // scheduler decision against the reference queues
    if (dut.take) begin
      top = -1;
      for (int q = 0; q < NumDataQueues; q++) if (queues[q].size() != 0) top = q;
      if (held != null) top = NumQueues;
      if (queues[QUEUE_RING].size() != 0 && !ring_frozen()) top = int'(QUEUE_RING);
      if (ring_frozen() && top >= 0 && top < int'(QUEUE_RING)) n_hold_frozen_data++;
      if (top < 0) begin
        fail("dequeue from empty queues");
      end else begin
        if (top == NumQueues) begin
          f = held;
          held = null;
        end else if (top == int'(QUEUE_RING)) begin
          index = ring_head_index();
          f = queues[top][index];
          queues[top].delete(index);
          if (index != 0) n_urgent_first++;
        end else begin
          f = queues[top].pop_front();
        end
        if ((top == NumQueues) != (dut.pick_source == 1) || (top < NumQueues
            && int'(dut.pick_queue) != top) || dut.pick.head !== f.head) begin
          fail($sformatf(
               "dequeued source %0d queue %0d head %0d, expected queue %0d head %0d",
               dut.pick_source,
               dut.pick_queue,
               dut.pick.head,
               top,
               f.head
               ));
        end
        if (top == int'(QUEUE_RING)) send = (state != PORT_DISABLED);
        else send = (state == PORT_FORWARDING) && (f.lookup_flushes == flushes);
        if (dut.sched_discard !== !send)
          fail($sformatf("frame %0d discard %0b, expected %0b", f.id, dut.sched_discard, !send));
        if (send) begin
          sent.push_back(f);
          if (top == int'(QUEUE_RING) && state == PORT_BLOCKING) n_ring_sent_blocking++;
          if (top == NumQueues) n_recut += (f.cuts > 1);
        end else begin
          unreleased[int'(f.head)] = f;
          discards_expected++;
          n_discard++;
          if (top == int'(QUEUE_RING)) n_ring_discard++;
          if (top == NumQueues && state == PORT_FORWARDING) n_held_flush_discard++;
          if (top == NumQueues && state == PORT_FORWARDING && f.epoch == epoch)
            n_held_wrap_discard++;
          if (top == NumQueues && state != PORT_FORWARDING) n_held_state_discard++;
          if (top < int'(QUEUE_RING) && state == PORT_FORWARDING) n_stale++;
          if (top < int'(QUEUE_RING) && f.stale_at_enqueue) n_stale_lookup++;
          if (top < int'(QUEUE_RING) && state == PORT_FORWARDING && f.epoch == epoch) begin
            n_wrap_discard++;
          end
        end
        last_progress = cycle;
      end
    end else if (dut.sched_discard !== 1'b0) begin
      fail("discard without a dequeue");
    end

    if (flush_now && dut.deq && top >= 0 && top < int'(QUEUE_RING)) n_flush_deq++;
    if (flush_now && dut.deq && enq_commit) n_flush_enq_deq++;

    // enqueue, where a test frame takes the place of one still waiting and goes to the tail
    // While a replaced frame still waits for its release, the answer to another frame that would
    // replace one in the same place is left open. The stimulus offers none then.
    if (enq_accept !== model_accept_now && !(enq.queue == QUEUE_RING && !enq_offer
        && (enq.ring_test ? replaced_pending != 0 : replaced_other_pending != 0))) begin
      fail($sformatf(
           "accept %0b, expected %0b (queue %0d cells %0d)",
           enq_accept,
           model_accept_now,
           enq.queue,
           enq.ncells
           ));
    end
    if (tail_drop !== (enq_offer && !model_accept_now)) fail("tail drop mismatch");
    if (ring_frozen()) n_hold_frozen++;
    if (offered != null && ring_hold.held && !offered.ring_test && offered.queue == QUEUE_RING) begin
      if (hold_shuts(enq)) n_hold_shut++;
      else if (enq_commit && !offered.engine) n_hold_urgent_over++;
      else if (enq_commit) n_hold_engine_in++;
    end
    if (window_exact && offered != null && offered.queue == QUEUE_RING && offered.ring_test) begin
      n_window_offers++;
      if (!model_accept_now) n_window_refused++;
      if (model_accept_now && ring_tests() != 0 && victims[0].size() == 1) n_window_one_waiting++;
      if (!model_accept_now && victims[0].size() == 2 && victims[0][0].replaced_cycle < cycle &&
          !rel_req)
        n_window_refused_handover++;
    end
    if (offered != null) begin
      if (enq_commit) begin
        // A test frame being sent loses its place and is cut from the next cycle, unless its last
        // word goes in this one.
        if (offered.queue == QUEUE_RING && offered.ring_test && in_flight != null
            && in_flight.ring_test) begin
          in_flight.superseded = 1;
          n_test_cut_offers++;
        end
        // a waiting frame of the same place is replaced
        if (offered.queue == QUEUE_RING) begin
          foreach (queues[QUEUE_RING][i]) begin
            if (queues[QUEUE_RING][i].ring_test == offered.ring_test) begin
              f = queues[QUEUE_RING][i];
              queues[QUEUE_RING].delete(i);
              f.replaced = 1;
              f.replaced_cycle = cycle;
              victims[offered.ring_test ? 0 : 1].push_back(f);
              unreleased[int'(f.head)] = f;
              if (offered.ring_test) replaced_pending++;
              else replaced_other_pending++;
              discards_expected++;
              n_discard++;
              if (offered.ring_test) n_replaced++;
              else n_urgent_replaced++;
              break;
            end
          end
        end
        queues[offered.queue].push_back(offered);
        offered.stale_at_enqueue = (offered.lookup_flushes != flushes);
        n_enq++;
        if (flush_now) n_flush_enq++;
        if (flush_now && offered.stale_at_enqueue) n_flush_enq_stale++;
        if (since_reset == 1) n_reset_accesses++;
      end else begin
        free_frame(offered);
        n_drop++;
        if (offered.queue == QUEUE_RING) n_ring_refused++;
        if (offered.queue == QUEUE_RING && !offered.ring_test) n_ring_other_refused++;
        if (offered.queue == QUEUE_RING && in_flight != null) begin
          if (!offered.ring_test && !offered.urgent && !in_flight.ring_test) begin
            n_other_refused_sending++;
          end
        end
      end
    end

    // transmit stream
    if (tx_mode == TX_PACED && in_frame && cycle >= pace_due && !tx_valid) begin
      fail("transmit underrun");
      in_frame = 0;
    end
    if (tx_valid && tx_ready) begin
      check_tx();
      last_progress = cycle;
      in_frame = !tx_word.last;
      pace_due = cycle + PaceCycles + (cycle % 2);
      if (tx_mode == TX_PACED) n_paced_words++;
    end
    if (cut_expected) begin
      f = sent[0];
      f.cut = 1;
      f.cuts++;
      f.cut_cycle = cycle;
      f.abort_expected = (tx_index != 0);
      if (f.queue == QUEUE_RING) begin
        if (tx_index == 0) n_test_cut_silent++;
        if (f.urgent) n_test_cut_urgent++;
        n_test_cuts++;
      end else begin
        if (tx_index == 0) n_cut_silent++;
        if (tx_mode == TX_PACED && tx_index != 0) n_paced_cuts++;
        n_cuts++;
      end
    end

    // The abort word is offered from the cycle after the cut until it is taken, ahead of the
    // words still in flight, so a consumer that has started the frame never runs dry.
    if (sent.size() != 0 && sent[0].cut && sent[0].abort_expected && cycle > sent[0].cut_cycle
        && tx_valid !== 1'b1) begin
      fail($sformatf("frame %0d: abort word not offered after its cut", sent[0].id));
    end

    // A cut test frame is handed back for release and counted as a discard.
    if (dut.job_release && dut.done_cut) begin
      if (sent.size() == 0 || !sent[0].cut || sent[0].abort_expected
          || sent[0].queue != QUEUE_RING) begin
        fail("frame released as cut without its cut and abort");
      end else begin
        f = sent.pop_front();
        unreleased[int'(f.head)] = f;
        discards_expected++;
        n_discard++;
        last_sent_notify = f.notify;
        last_sent_cycle = cycle;
        tx_index = 0;
      end
      last_progress = cycle;
    end

    // a cut data frame comes back whole and waits behind the ring queue
    if (dut.cut_done) begin
      if (sent.size() == 0 || !sent[0].cut || sent[0].abort_expected
          || sent[0].queue == QUEUE_RING) begin
        fail("frame handed back without its cut and abort");
      end else begin
        held = sent.pop_front();
        held.cut = 0;
        tx_index = 0;
      end
      last_progress = cycle;
    end

    // release
    if (rel_req && rel_gnt) begin
      if (!unreleased.exists(int'(rel_head))) begin
        fail($sformatf("release of head %0d, which is not done", rel_head));
      end else begin
        if (unreleased[int'(rel_head)].replaced) begin
          if (unreleased[int'(rel_head)].ring_test) replaced_pending--;
          else replaced_other_pending--;
          for (int p = 0; p < 2; p++) begin
            foreach (victims[p][i]) begin
              if (victims[p][i].head == rel_head) begin
                victims[p].delete(i);
                break;
              end
            end
          end
          if (handed_heads.size() != 0 && handed_heads[0] == int'(rel_head))
            void'(handed_heads.pop_front());
          else if (window_exact) fail($sformatf("replaced frame %0d released out of order", rel_head));
        end
        free_frame(unreleased[int'(rel_head)]);
        unreleased.delete(int'(rel_head));
        n_releases++;
      end
      last_progress = cycle;
    end

    // In the release-window phase the reader holds a data frame that it cannot finish, so the
    // release register serves only replaced frames. The oldest waiting one of the test place, else
    // of the other place, is handed over in the first cycle after its replacement in which no
    // release request is pending, and it is counted as a discard in that cycle and requested in
    // the next.
    if (window_exact) begin
      tb_frame next;
      int place;
      next = null;
      place = -1;
      for (int p = 0; p < 2 && next == null; p++) begin
        if (victims[p].size() != 0 && victims[p][0].replaced_cycle < cycle) begin
          next  = victims[p][0];
          place = p;
        end
      end
      if (handed_at == cycle - 1 && !(rel_req && int'(rel_head) == handed_head)) begin
        fail($sformatf("replaced frame %0d not requested for release in the cycle after its handover",
                       handed_head));
      end
      if (next != null && rel_req) n_window_pending_blocks++;
      if (discard !== (next != null && !rel_req)) begin
        fail($sformatf("release window: discard %0b, expected %0b (%0d and %0d replaced frames waiting, release request %0b)",
                       discard, next != null && !rel_req, victims[0].size(), victims[1].size(),
                       rel_req));
      end else if (next != null && !rel_req) begin
        void'(victims[place].pop_front());
        handed_heads.push_back(int'(next.head));
        handed_head = int'(next.head);
        handed_at = cycle;
        n_window_handed++;
        if (place == 1) n_window_handed_other++;
      end
    end

    // Discards are counted when the frame goes to the release register, so a replaced frame is
    // counted a few cycles after it was replaced.
    if (discard) discards_seen++;
    if (discards_seen > discards_expected) begin
      fail($sformatf("%0d discards counted, %0d expected", discards_seen, discards_expected));
      discards_seen = discards_expected;
    end

    // corners reached inside the unit
    if (dut.u_queues.fetch_wait_q) n_fetch_wait++;
    if (dut.u_reader.cell_wait_q) n_cell_wait++;

    if (work_pending() && cycle - last_progress > StallCycles) begin
      fail("no progress");
      last_progress = cycle;
    end
  endtask

  // one pass per cycle: respond at the falling edge, then check
  initial begin
    bit accept_now;
    rst_n = 0;
    reset_req = 1;
    since_reset = 0;
    cycle = 0;
    state = PORT_FORWARDING;
    epoch = epoch_t'($urandom);
    thresh = '0;
    enq = '0;
    enq_offer = 0;
    enq_commit = 0;
    enq_engine = 0;
    ring_hold = '0;
    buf_gnt = 0;
    buf_rvalid = 0;
    buf_rdata = '0;
    walk_gnt = 0;
    walk_rvalid = 0;
    walk_next = '0;
    rel_gnt = 0;
    tx_ready = 0;
    offered = null;
    reset_model();
    forever begin
      @(negedge clk_i);
      cycle++;
      if (reset_req) begin
        rst_n = 0;
        reset_model();
        enq_offer = 0;
        enq_commit = 0;
        buf_gnt = 0;
        buf_rvalid = 0;
        walk_gnt = 0;
        walk_rvalid = 0;
        rel_gnt = 0;
        since_reset = 0;
      end else begin
        rst_n = 1;
        drive();
        accept_now = model_accept(enq);
        #1;
        enq_commit = enq_offer && enq_accept;
        #1;
        monitor(accept_now);
        live = 1;
        since_reset++;
      end
    end
  end

  task automatic randomize_thresholds(int low, int high);
    for (int q = 0; q < NumQueues; q++) thresh[q] = cell_count_t'($urandom_range(high, low));
  endtask

  task automatic wait_drained(int limit);
    int start = cycle;
    enq_percent = 0;
    while (work_pending() && cycle - start < limit) @(negedge clk_i);
    @(negedge clk_i);
    if (work_pending()) begin
      fail($sformatf(
           "not drained: %0d queued to send, %0d unreleased", sent.size(), unreleased.num()));
    end
    if (discards_seen != discards_expected) begin
      fail($sformatf("%0d discards counted, %0d expected", discards_seen, discards_expected));
    end
    if (free_cells.size() != NumCells) begin
      fail($sformatf("%0d cells missing from the pool after draining", NumCells - free_cells.size()
           ));
    end
  endtask

  // A data frame part-way out meets an urgent ring-control frame. The frame is then left alone,
  // flushed, or its port leaves Forwarding while it is held, and we wait until it is resolved. A
  // burst of 16 flushes brings the epoch back to the frame's own, so only the stale mark stops it.
  task automatic abort_round(int mode, int flush_count);
    int start = cycle;
    while (!(sent.size() != 0 && sent[0].queue != QUEUE_RING && !sent[0].cut && tx_index >= 1
             && tx_index + 2 < sent[0].nwords()) && cycle - start < 50000) begin
      @(negedge clk_i);
    end
    if (cycle - start >= 50000) begin
      fail("no data frame part-way out for an abort");
      return;
    end
    // Two frames keep the held one waiting for long enough for a burst of flushes.
    force_urgent = (flush_count > 1) ? 2 : 1;
    start = cycle;
    while (held == null && cycle - start < 50000) @(negedge clk_i);
    case (mode)
      1: begin
        burst_spacing = 1;
        burst_due = cycle + 1;
        burst_left = flush_count;
      end
      2: state = PORT_BLOCKING;
      3: state = PORT_DISABLED;
      default: ;
    endcase
    start = cycle;
    while (held != null && cycle - start < 50000) @(negedge clk_i);
    if (held != null) fail("held frame never resolved");
    repeat (20) @(negedge clk_i);
    state = PORT_FORWARDING;
  endtask

  // A frame of the other place waits behind a data frame being sent when the generator holds the
  // place for an urgent frame. The waiting frame must stay put while the next data frame goes, and
  // the generator's frame then replaces it and cuts that data frame.
  task automatic hold_round();
    int start;
    int frozen_data = n_hold_frozen_data;
    wait_drained(100000);
    state = PORT_FORWARDING;
    tx_mode = TX_HOLD;
    force_data = 1;
    start = cycle;
    while (!(sent.size() != 0 && sent[0].queue == QUEUE_DATA0) && cycle - start < 10000) begin
      @(negedge clk_i);
    end
    force_other = 1;
    while (force_other != 0) @(negedge clk_i);
    force_data = 1;
    while (force_data) @(negedge clk_i);
    repeat (4) @(negedge clk_i);
    if (waiting_other() == null || queues[QUEUE_DATA0].size() == 0) begin
      fail("hold round: no frame waiting in the other place or no data frame queued");
    end
    hold_forced = 1;
    ring_hold = '{held: 1'b1, urgent: 1'b1};
    tx_mode = TX_ALWAYS;
    start = cycle;
    while (n_hold_frozen_data == frozen_data && cycle - start < 10000) @(negedge clk_i);
    repeat ($urandom_range(40, 5)) @(negedge clk_i);
    force_other = 2;
    while (force_other != 0) @(negedge clk_i);
    @(negedge clk_i);
    hold_forced = 0;
    tx_mode = TX_RANDOM;
    tx_percent = 50;
    wait_drained(100000);
    if (n_hold_frozen_data == frozen_data) fail("hold round: no data frame sent past the kept frame");
  endtask

  // A test frame being sent meets a newer test frame, urgent or not. The one being sent is cut and
  // released unsent as one discard, and the newer one goes out whole. Early offers meet the frame
  // before its first word has reached the consumer.
  task automatic test_cut_round(bit urgent, bit early);
    int start;
    int cuts;
    int discards;
    int first_id;
    int second_id;
    int grant_delay = max_grant_delay;
    wait_drained(100000);
    cuts = n_test_cuts;
    discards = discards_expected;
    tx_mode = early ? TX_HOLD : TX_RANDOM;
    tx_percent = 30;
    if (early) max_grant_delay = 30;
    force_test_urgent = 0;
    force_test = 1;
    start = cycle;
    while (!(sent.size() != 0 && sent[0].queue == QUEUE_RING && sent[0].ring_test
             && (early || tx_index >= 2)) && cycle - start < 10000) begin
      @(negedge clk_i);
    end
    if (cycle - start >= 10000) begin
      fail("no test frame being sent for a cut");
      force_test = 0;
      return;
    end
    first_id = sent[0].id;
    force_test_urgent = urgent;
    force_test = 1;
    while (force_test) @(negedge clk_i);
    second_id = next_id - 1;
    repeat (50) @(negedge clk_i);
    tx_mode = TX_RANDOM;
    wait_drained(100000);
    max_grant_delay = grant_delay;
    if (n_test_cuts != cuts + 1 || discards_expected != discards + 1) begin
      fail($sformatf(
           "test frame %0d: %0d cuts and %0d discards, expected one each",
           first_id,
           n_test_cuts - cuts,
           discards_expected - discards
           ));
    end
    if (last_sent_id != second_id) begin
      fail($sformatf("test frame %0d not sent whole after the cut of %0d", second_id, first_id));
    end
  endtask

  // Test frames are offered in every cycle while a data frame that the consumer never takes keeps
  // the reader busy, so every test frame after the first replaces a waiting one. The release grant
  // comes 0 to grant_delay cycles after each request, which sets how long replaced frames wait.
  // A frame of the other place and an urgent one that replaces it are offered among them.
  task automatic release_window_round(int grant_delay);
    int start;
    wait_drained(100000);
    tx_mode = TX_HOLD;
    rel_max_delay = grant_delay;
    force_data = 1;
    start = cycle;
    while (!(sent.size() != 0 && sent[0].queue == QUEUE_DATA0 && tx_valid === 1'b1)
           && cycle - start < 2000) begin
      @(negedge clk_i);
    end
    if (cycle - start >= 2000) begin
      fail("no data frame held at the consumer for the release window");
      return;
    end
    window_exact = 1;
    stream_other_at = 30;
    stream_left = 64;
    while (stream_left > 0) @(negedge clk_i);
    start = cycle;
    while (victims[0].size() + victims[1].size() != 0 && cycle - start < 5000) @(negedge clk_i);
    repeat (grant_delay + 4) @(negedge clk_i);
    if (victims[0].size() + victims[1].size() != 0) fail("replaced frames never handed over");
    window_exact = 0;
    rel_max_delay = 3;
    tx_mode = TX_RANDOM;
    tx_percent = 50;
    wait_drained(100000);
  endtask

  task automatic require(string what, int count);
    if (count == 0) fail($sformatf("never exercised: %s", what));
  endtask

  // phases
  initial begin
    done_o = 0;
    errors = 0;
    next_id = 0;
    last_progress = 0;
    tx_mode = TX_RANDOM;
    tx_percent = 60;
    max_grant_delay = 10;
    rel_max_delay = 3;
    window_exact = 0;
    enq_percent = 0;
    stale_percent = 0;
    ring_percent = 0;
    max_len = MaxTaggedWireBytes - FcsBytes;
    state_wander = 0;
    flush_rate = 0;
    burst_left = 0;
    burst_spacing = 1;
    burst_due = 0;
    burst_run = 0;
    flushes = 0;
    flush_now = 0;
    slow_walk_percent = 0;
    urgent_percent = 0;
    force_urgent = 0;
    hold_percent = 0;
    hold_forced = 0;
    force_other = 0;
    repeat (4) @(negedge clk_i);
    reset_req = 0;

    // mixed traffic with wandering state and flushes
    randomize_thresholds(4, 48);
    enq_percent   = 8;
    stale_percent = 15;
    ring_percent  = 20;
    urgent_percent = 30;
    state_wander  = 1;
    flush_rate    = 4;
    repeat (30000) @(negedge clk_i);

    // reset in mid-traffic, with an offer in the first cycle after it
    reset_req = 1;
    repeat (3) @(negedge clk_i);
    reset_req = 0;
    repeat (8000) @(negedge clk_i);

    // blocked then disabled: data and then ring frames go unsent
    state_wander = 0;
    flush_rate = 0;
    tx_mode = TX_HOLD;
    state = PORT_BLOCKING;
    ring_percent = 40;
    enq_percent = 20;
    randomize_thresholds(20, 60);
    repeat (2000) @(negedge clk_i);
    state = PORT_DISABLED;
    repeat (2000) @(negedge clk_i);
    state   = PORT_FORWARDING;
    tx_mode = TX_ALWAYS;
    wait_drained(100000);

    // flush with frames queued: the old epoch drains unsent
    tx_mode = TX_HOLD;
    stale_percent = 0;
    ring_percent = 10;
    enq_percent = 20;
    repeat (1000) @(negedge clk_i);
    burst_left = 1;
    repeat (1000) @(negedge clk_i);
    tx_mode = TX_RANDOM;
    tx_percent = 30;
    wait_drained(200000);

    // flush bursts with frames queued, past the epoch wrap, and then flushes while draining
    foreach (BurstLengths[i]) begin
      tx_mode = TX_HOLD;
      stale_percent = 10;
      ring_percent = (i % 2 == 0) ? 10 : 0;
      enq_percent = 25;
      randomize_thresholds(60, 160);
      repeat (300) @(negedge clk_i);
      burst_spacing = 1 + i % 2;
      burst_due = cycle + 1;
      burst_left = BurstLengths[i];
      wait (burst_left == 0);
      repeat (400) @(negedge clk_i);
      tx_mode = TX_RANDOM;
      tx_percent = 40;
      enq_percent = 20;
      flush_rate = 200;
      repeat (3000) @(negedge clk_i);
      flush_rate = 0;
      wait_drained(200000);
    end

    // urgent frames cutting long data frames: resend, flush while held, Blocking, Disabled
    if (HasRing) begin
      tx_mode = TX_RANDOM;
      tx_percent = 30;
      state = PORT_FORWARDING;
      stale_percent = 0;
      ring_percent = 0;
      urgent_percent = 0;
      enq_percent = 3;
      randomize_thresholds(60, 160);
      for (int round = 0; round < 32; round++) abort_round(round % 4, (round % 8 == 5) ? 16 : 1);
      wait_drained(200000);

      // cuts with a consumer that takes words at line rate and reports any gap in a frame
      tx_mode = TX_PACED;
      enq_percent = 3;
      for (int round = 0; round < 6; round++) abort_round(0, 1);
      wait_drained(200000);
      tx_mode = TX_RANDOM;

      // ring-control queue under pressure: replacements, refusals and cuts with a held consumer
      tx_mode = TX_HOLD;
      ring_percent = 50;
      urgent_percent = 50;
      enq_percent = 30;
      repeat (2000) @(negedge clk_i);
      tx_mode = TX_RANDOM;
      tx_percent = 20;
      repeat (6000) @(negedge clk_i);
      wait_drained(200000);
      urgent_percent = 20;

      // place of other frames held for the generator's frame, with the generator's frames marked
      tx_mode = TX_RANDOM;
      tx_percent = 30;
      ring_percent = 50;
      urgent_percent = 50;
      enq_percent = 30;
      hold_percent = 4;
      repeat (12000) @(negedge clk_i);
      hold_percent = 0;
      wait_drained(200000);
      for (int round = 0; round < 4; round++) hold_round();
      urgent_percent = 20;

      // test frame cut by a newer test frame, urgent and not, early and part-way out
      for (int round = 0; round < 8; round++) test_cut_round(round[0], round[1]);

      // a test frame offered in every cycle of the releases of replaced frames
      enq_percent = 0;
      ring_percent = 0;
      foreach (WindowGrantDelays[i]) release_window_round(WindowGrantDelays[i]);
    end

    // paced consumer at line rate
    tx_mode = TX_PACED;
    state = PORT_FORWARDING;
    stale_percent = 0;
    ring_percent = 5;
    enq_percent = 2;
    max_grant_delay = 10;
    randomize_thresholds(30, 100);
    repeat (60000) @(negedge clk_i);
    wait_drained(200000);

    // full speed: immediate grants and an eager consumer
    tx_mode = TX_ALWAYS;
    max_grant_delay = 0;
    slow_walk_percent = 20;
    enq_percent = 10;
    ring_percent = 10;
    repeat (10000) @(negedge clk_i);
    wait_drained(100000);

    repeat (10) @(negedge clk_i);
    for (int q = 0; q < NumDataQueues; q++) begin
      if (dut.u_queues.depth_q[q] != '0) fail($sformatf("queue %0d not empty at the end", q));
    end
    if (dut.u_queues.ring_test_valid_q || dut.u_queues.ring_other_valid_q
        || dut.u_queues.victim_valid_o || dut.held_valid_q || dut.job_valid_q) begin
      fail("ring queue, held frame or reader not empty at the end");
    end
    if (free_cells.size() != NumCells) fail("cells missing from the pool at the end");

    require("frame sent", n_sent);
    require("frame discarded", n_discard);
    require("stale epoch discard", n_stale);
    require("discard of a frame looked up before a flush", n_stale_lookup);
    require("flush with data frames queued", n_flush_queued);
    require("flush and enqueue in one cycle", n_flush_enq);
    require("flush and data dequeue in one cycle", n_flush_deq);
    require("flush, enqueue and dequeue in one cycle", n_flush_enq_deq);
    require("flush while a data frame is read out", n_flush_reading);
    require("frame looked up before a flush and enqueued in its cycle", n_flush_enq_stale);
    require("more than 16 flushes in a row with frames queued", n_long_burst);
    require("discard of a frame whose epoch has wrapped", n_wrap_discard);
    require("tail drop", n_drop);
    require("ring frame refused", n_ring_refused);
    require("multi-cell frame", n_multi_cell);
    require("timestamped frame", n_tstamp);
    require("paced word", n_paced_words);
    require("enqueue in the second cycle after reset", n_reset_accesses);
    require("walk answered in its grant cycle", n_walk_same_cycle);
    require("head load waiting for the link RAM", n_fetch_wait);
    require("read waiting for a cell pointer", n_cell_wait);
    if (HasRing) begin
      require("ring frame sent while blocking", n_ring_sent_blocking);
      require("ring frame discarded while disabled", n_ring_discard);
      require("waiting test frame replaced", n_replaced);
      require("second non-test ring frame refused", n_ring_other_refused);
      require("data frame cut by an urgent frame", n_cuts);
      require("abort word sent", n_aborts);
      require("aborted frame sent again", n_resent);
      require("held frame discarded after a flush", n_held_flush_discard);
      require("held frame discarded after leaving Forwarding", n_held_state_discard);
      require("held frame discarded after its epoch wrapped", n_held_wrap_discard);
      require("ring room low", n_room_low);
      require("ring room high", n_room_high);
      require("notify busy while a notify frame is sent", n_notify_sending);
      require("room: other place taken", n_room_other_busy);
      require("room: other place replaceable", n_room_replaceable);
      require("hold: frame refused at the held place", n_hold_shut);
      require("hold: urgent frame over a held frame that is not urgent", n_hold_urgent_over);
      require("hold: generator's frame accepted at the held place", n_hold_engine_in);
      require("hold: waiting frame kept for the held urgent frame", n_hold_frozen);
      require("hold: data frame sent while the ring queue waits for the held frame",
              n_hold_frozen_data);
      require("urgent frame sent ahead of an earlier non-urgent one", n_urgent_first);
      require("urgent frame waiting behind a non-urgent frame being sent", n_urgent_behind_sent);
      require("test frame cut by a newer test frame", n_test_cuts);
      require("test frame cut before any word went out", n_test_cut_silent);
      require("test frame cut by an urgent test frame", n_test_cut_urgent);
      require("replaced test frame sent whole as its last word went", n_test_sent_whole);
      require("non-urgent frame refused while a non-test frame is sent", n_other_refused_sending);
      require("waiting non-urgent frame replaced by an urgent one", n_urgent_replaced);
      require("cut with a paced consumer after words went out", n_paced_cuts);
      require("release window: test frame offered", n_window_offers);
      require("release window: replacement refused with both registers waiting", n_window_refused);
      require("release window: replacement accepted with one register waiting",
              n_window_one_waiting);
      require("release window: refused in the cycle of a handover", n_window_refused_handover);
      require("release window: handover held back by a pending release", n_window_pending_blocks);
      require("release window: replaced frame of the other place handed over",
              n_window_handed_other);
    end else begin
      if (n_cuts != 0 || n_replaced != 0 || n_urgent_replaced != 0 || n_room_high != 0
          || n_notify_busy != 0) begin
        fail("ring-control behaviour on a local port");
      end
    end
    if (discards_seen != discards_expected) begin
      fail($sformatf("%0d discards counted, %0d expected", discards_seen, discards_expected));
    end
    $display("port %0d: %0d enqueued, %0d refused (%0d ring), %0d sent, %0d discarded (%0d stale)",
             Port, n_enq, n_drop, n_ring_refused, n_sent, n_discard, n_stale);
    $display("port %0d: %0d flushes, %0d with frames queued, %0d wrapped discards", Port,
             n_flushes, n_flush_queued, n_wrap_discard);
    $display("port %0d: flush cycles with %0d enqueues, %0d dequeues, %0d both, %0d reads", Port,
             n_flush_enq, n_flush_deq, n_flush_enq_deq, n_flush_reading);
    $display("port %0d: %0d released, %0d paced words, %0d multi-cell, %0d errors", Port,
             n_releases, n_paced_words, n_multi_cell, errors);
    $display("port %0d: corners %0d walk same cycle, %0d link waits, %0d pointer waits", Port,
             n_walk_same_cycle, n_fetch_wait, n_cell_wait);
    $display("port %0d: %0d replaced, %0d non-test refused, %0d cuts (%0d before any word)", Port,
             n_replaced, n_ring_other_refused, n_cuts, n_cut_silent);
    $display("port %0d: %0d aborts, %0d resent, %0d cut again, held discards %0d flush %0d state",
             Port, n_aborts, n_resent, n_recut, n_held_flush_discard, n_held_state_discard);
    $display("port %0d: %0d urgent first, %0d urgent replaced, %0d other refused while sent", Port,
             n_urgent_first, n_urgent_replaced, n_other_refused_sending);
    $display("port %0d: %0d test cuts (%0d before any word, %0d urgent), %0d sent whole", Port,
             n_test_cuts, n_test_cut_silent, n_test_cut_urgent, n_test_sent_whole);
    if (HasRing)
      $display("port %0d: hold %0d refused, %0d urgent over it, %0d generator frames in, %0d cycles kept, %0d data taken then",
               Port, n_hold_shut, n_hold_urgent_over, n_hold_engine_in, n_hold_frozen,
               n_hold_frozen_data);
    if (HasRing)
      $display("port %0d: release window %0d offers, %0d refused, %0d with one waiting, %0d handed over",
               Port, n_window_offers, n_window_refused, n_window_one_waiting, n_window_handed);
    done_o = 1;
  end

endmodule
