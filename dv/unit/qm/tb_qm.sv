// Shared buffer unit testbench: writers, cell RAM and queue manager against behavioral consumers
module tb_qm;
  import lrs_pkg::*;

  // verilator lint_off BLKSEQ
  // The monitors keep their counts in variables that only the test sequence reads.

  localparam int unsigned RingSource = SrcRing;
  localparam int unsigned RingBudget = 7;
  localparam int unsigned MacWordCycles = 20;
  localparam int unsigned MaxMacLateness = 64;
  localparam int unsigned WalkLatency = 2;

  typedef struct {
    int         uid;
    int         source;
    int         len;
    bit         ring;
    src_ctrl_t  ctrl;
    rx_status_t status;
  } frame_t;

  typedef struct {
    frame_t     frame;
    frame_rec_t rec;
    port_mask_t mask;
  } stored_t;

  // run control
  int unsigned seed;
  longint run_cycles, stall_cycles, drain_limit, max_cycles;
  int discard_percent;
  bit traffic_on, stop_sources, stall_consumer;
  longint cycle;
  int errors;

  logic clk, rst_n;

  // sources and parsers
  logic [NumSources-1:0] src_valid, src_ready;
  word_t [NumSources-1:0] src_word;
  rx_status_t [NumSources-1:0] src_status;
  src_ctrl_t [NumSources-1:0] src_ctrl;
  logic [NumSources-1:0] class_valid, class_ring;
  bit current_ring[NumSources];
  bit source_done [NumSources];

  // writers to queue manager and buffer
  logic [NumSources-1:0] alloc_req, alloc_ring, alloc_gnt, alloc_fail;
  cell_t alloc_cell;
  logic [NumSources-1:0] link_req, link_gnt;
  cell_t [NumSources-1:0] link_cell, link_next;
  logic [NumSources-1:0] wr_req;
  buf_req_t [NumSources-1:0] wr_data;
  logic [NumSources-1:0] rec_valid, rec_ready, no_cell;
  frame_rec_t [NumSources-1:0] rec;

  // buffer
  logic [NumBufReq-1:0] buf_req, buf_gnt, buf_rvalid;
  buf_req_t [NumBufReq-1:0] buf_data;
  logic [31:0] buf_rdata;

  // consumers
  logic [NumPorts-1:0] rd_req;
  buf_req_t [NumPorts-1:0] rd_data;
  logic [NumPorts-1:0] walk_req, walk_gnt, walk_rvalid;
  cell_t [NumPorts-1:0] walk_cell;
  cell_t walk_next;
  logic enq_valid, enq_ready;
  enq_t enq;
  logic [NumPorts-1:0] rel_req, rel_gnt;
  cell_t [NumPorts-1:0] rel_head;
  cell_count_t free_cells;

  // scoreboard
  frame_t sent_q[NumSources][$];
  stored_t enq_pending[$];
  stored_t port_q[NumPorts][$];
  logic [31:0] expect_q[NumPorts][$];
  int refs_left[int];
  int ring_outstanding;
  int frames_started, frames_finished, frames_total;

  // statistics
  int frames_read, words_checked, truncated_frames, no_cell_pulses, ring_frames;
  int zero_mask_frames, releases, same_cycle_releases, back_to_back_releases;
  int
      release_after_enqueue,
      enqueue_with_release,
      reserve_grants,
      data_fails,
      ring_fails,
      stall_truncations;
  int unsigned max_buf_wait[NumBufReq];
  int unsigned buf_wait[NumBufReq];
  int unsigned max_lateness;
  int min_free;

  // clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "tb_qm stopped by the cycle watchdog");
    end
  end

  // Devices under test
  for (genvar s = 0; s < NumSources; s++) begin : gen_writers
    lrs_ingress #(
        .CountLen(s >= CpuPort)
    ) u_ingress (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .src_valid_i  (src_valid[s]),
        .src_ready_o  (src_ready[s]),
        .src_word_i   (src_word[s]),
        .src_status_i (src_status[s]),
        .src_ctrl_i   (src_ctrl[s]),
        .class_valid_i(class_valid[s]),
        .class_ring_i (class_ring[s]),
        .alloc_req_o  (alloc_req[s]),
        .alloc_ring_o (alloc_ring[s]),
        .alloc_gnt_i  (alloc_gnt[s]),
        .alloc_fail_i (alloc_fail[s]),
        .alloc_cell_i (alloc_cell),
        .link_req_o   (link_req[s]),
        .link_cell_o  (link_cell[s]),
        .link_next_o  (link_next[s]),
        .link_gnt_i   (link_gnt[s]),
        .buf_req_o    (wr_req[s]),
        .buf_o        (wr_data[s]),
        .buf_gnt_i    (buf_gnt[s]),
        .rec_valid_o  (rec_valid[s]),
        .rec_ready_i  (rec_ready[s]),
        .rec_o        (rec[s]),
        .no_cell_o    (no_cell[s])
    );
  end

  assign buf_req  = {rd_req, wr_req};
  assign buf_data = {rd_data, wr_data};

  lrs_buf u_buf (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .req_i     (buf_req),
      .req_data_i(buf_data),
      .gnt_o     (buf_gnt),
      .rvalid_o  (buf_rvalid),
      .rdata_o   (buf_rdata)
  );

  lrs_qm u_qm (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_req_i  (alloc_req),
      .alloc_ring_i (alloc_ring),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_fail_o (alloc_fail),
      .alloc_cell_o (alloc_cell),
      .link_req_i   (link_req),
      .link_cell_i  (link_cell),
      .link_next_i  (link_next),
      .link_gnt_o   (link_gnt),
      .walk_req_i   (walk_req),
      .walk_cell_i  (walk_cell),
      .walk_gnt_o   (walk_gnt),
      .walk_rvalid_o(walk_rvalid),
      .walk_next_o  (walk_next),
      .enq_valid_i  (enq_valid),
      .enq_ready_o  (enq_ready),
      .enq_i        (enq),
      .rel_req_i    (rel_req),
      .rel_head_i   (rel_head),
      .rel_gnt_o    (rel_gnt),
      .free_cells_o (free_cells)
  );

  // Test data
  function automatic logic [31:0] word_data(int uid, int index);
    logic [31:0] x;
    x = 32'(uid) * 32'h9E37_79B1 + 32'(index) * 32'h85EB_CA6B;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    return x ^ (x >> 13);
  endfunction

  function automatic int frame_length(int source, bit ring);
    int pick;
    if (source == RingSource || ring) return 60;
    pick = $urandom_range(0, 99);
    if (pick < 30) return $urandom_range(14, 64);
    if (pick < 60) return $urandom_range(1400, 1518);
    return $urandom_range(14, 1518);
  endfunction

  function automatic port_mask_t random_mask();
    port_mask_t mask;
    int count, pick;
    pick  = $urandom_range(0, 99);
    count = (pick < 40) ? 1 : (pick < 65) ? 2 : (pick < 80) ? 3 : (pick < 90) ? 4 : 5;
    mask  = '0;
    while ($countones(mask) < count) mask[$urandom_range(0, NumPorts-1)] = 1'b1;
    return mask;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Sources
  //
  // MAC sources offer one word every 20 or 21 cycles and note how late each word is taken. The
  // CPU source never idles. The ring source sends ring-control frames, and the MACs a few, with
  // at most RingBudget of them not yet released, as the ring-control queue limits promise.
  task automatic run_source(int s);
    frame_t f;
    int nwords, step;
    longint due;
    static int next_uid[NumSources];
    forever begin
      if (stop_sources) begin
        src_valid[s] <= 1'b0;
        source_done[s] = 1'b1;
        wait (!stop_sources);
        source_done[s] = 1'b0;
      end
      if (s == RingSource) begin
        while (ring_outstanding >= RingBudget && !stop_sources) @(posedge clk);
        repeat ($urandom_range(100, 2000)) @(posedge clk);
      end else if (s < CpuPort) begin
        repeat ($urandom_range(100, 400)) @(posedge clk);
      end
      if (stop_sources) continue;

      f.uid = s * 1_000_000 + next_uid[s]++;
      f.source = s;
      f.ring = (s == RingSource) ||
          (s < CpuPort && ring_outstanding < RingBudget && $urandom_range(0, 99) < 3);
      f.len = frame_length(s, f.ring);
      f.ctrl = src_ctrl_t'($urandom);
      f.status = '{err: rx_err_t'($urandom), len: frame_len_t'(f.len), tstamp: $urandom};
      sent_q[s].push_back(f);
      current_ring[s] = f.ring;
      frames_started++;
      frames_total++;
      if (f.ring) begin
        ring_frames++;
        ring_outstanding++;
      end

      nwords = (f.len + 3) / 4;
      due = cycle;
      for (int w = 0; w < nwords; w++) begin
        src_word[s] <= '{
            data: word_data(f.uid, w),
            bytes: (w == nwords - 1) ? 2'((f.len - 1) % 4) : 2'd3,
            last: w == nwords - 1
        };
        src_status[s] <= (w == nwords - 1) ? f.status : rx_status_t'('0);
        if (w == 0) src_ctrl[s] <= f.ctrl;
        else src_ctrl[s] <= src_ctrl_t'($urandom);
        src_valid[s] <= 1'b1;
        @(posedge clk);
        while (!src_ready[s]) @(posedge clk);
        if (s < CpuPort) begin
          if (cycle - due > longint'(max_lateness)) max_lateness = int'(cycle - due);
          step = int'(MacWordCycles) + w % 2;
          due += longint'(step);
          if (cycle < due) begin
            src_valid[s] <= 1'b0;
            while (cycle < due) @(posedge clk);
          end
        end
      end
      if (s != CpuPort) src_valid[s] <= 1'b0;
    end
  endtask

  // The parser classifies after the fourth word or the last one and holds the class until the
  // record is taken.
  task automatic run_parser(int s);
    int words;
    bit last;
    forever begin
      class_valid[s] <= 1'b0;
      words = 0;
      last  = 1'b0;
      while (words < 4 && !last) begin
        @(posedge clk);
        if (src_valid[s] && src_ready[s]) begin
          words++;
          last = src_word[s].last;
        end
      end
      repeat ($urandom_range(0, 4)) @(posedge clk);
      class_valid[s] <= 1'b1;
      class_ring[s]  <= current_ring[s];
      @(posedge clk);
      while (!(rec_valid[s] && rec_ready[s])) @(posedge clk);
    end
  endtask

  // Forwarding decision
  task automatic take_record(int s, frame_rec_t r);
    frame_t f;
    stored_t item;
    int cells;
    if (sent_q[s].size() == 0) begin
      fail($sformatf("source %0d: record with no frame sent", s));
      return;
    end
    f = sent_q[s].pop_front();
    cells = (f.len + CellBytes - 1) / CellBytes;
    if (r.len != frame_len_t'(f.len))
      fail($sformatf("frame %0d: length %0d, sent %0d", f.uid, r.len, f.len));
    if (r.ctrl != f.ctrl)
      fail($sformatf("frame %0d: ctrl %h, first word had %h", f.uid, r.ctrl, f.ctrl));
    if (r.status != f.status) fail($sformatf("frame %0d: status not the last word's", f.uid));
    if (r.truncated) begin
      truncated_frames++;
      if (stall_consumer) stall_truncations++;
      if (int'(r.ncells) >= cells)
        fail($sformatf("frame %0d: truncated with all %0d cells", f.uid, cells));
      if (f.ring) fail($sformatf("ring-control frame %0d truncated", f.uid));
    end else if (int'(r.ncells) != cells) begin
      fail($sformatf("frame %0d: %0d cells, expected %0d", f.uid, r.ncells, cells));
    end
    item.frame = f;
    item.rec   = r;
    item.mask  = (r.truncated || $urandom_range(0, 99) < 10) ? '0 : random_mask();
    if (item.mask == '0) zero_mask_frames++;
    enq_pending.push_back(item);
  endtask

  always @(posedge clk) begin
    for (int s = 0; s < NumSources; s++) begin
      if (rst_n && rec_valid[s] && rec_ready[s]) take_record(s, rec[s]);
      rec_ready[s] <= rst_n && ($urandom_range(0, 3) != 0);
    end
  end

  function automatic void frame_done(frame_t f);
    frames_finished++;
    if (f.ring) ring_outstanding--;
  endfunction

  // Enqueue, one frame at a time
  task automatic run_enqueue();
    stored_t item;
    forever begin
      while (enq_pending.size() == 0) begin
        enq_valid <= 1'b0;
        @(posedge clk);
      end
      item = enq_pending.pop_front();

      // now and then line the enqueue up with a release
      if ($urandom_range(0, 3) == 0) begin
        enq_valid <= 1'b0;
        for (int i = 0; i < 50; i++) begin
          @(negedge clk);
          if (rel_req != '0) break;
        end
      end
      enq <= '{
          head: item.rec.head,
          tail: item.rec.tail,
          ncells: item.rec.ncells,
          len: item.rec.len,
          queue: QUEUE_DATA0,
          ring_test: 1'b0,
          urgent: 1'b0,
          notify: 1'b0,
          tstamp: 1'b0,
          mask: item.mask,
          epochs: '0
      };
      enq_valid <= 1'b1;
      @(posedge clk);
      while (!enq_ready) @(posedge clk);
      if (item.mask == '0 || item.rec.ncells == '0) begin
        frame_done(item.frame);
      end else begin
        refs_left[item.frame.uid] = $countones(item.mask);
        for (int p = 0; p < NumPorts; p++) begin
          if (item.mask[p]) port_q[p].push_back(item);
        end
      end
      if ($urandom_range(0, 3) == 0) begin
        enq_valid <= 1'b0;
        @(posedge clk);
      end
    end
  endtask

  // Consumers
  //
  // Each port reads a frame by walking its chain and reading every word through the buffer, or
  // drops it unread, and then releases it. A dropped frame is released in the cycle after it
  // shows up, which is the cycle after its enqueue at the earliest. While the consumers stall,
  // ring-control frames still leave ahead of the data, as from their own queue of top priority.
  function automatic int next_frame(logic [PortIdW-1:0] p);
    if (!stall_consumer) return (port_q[p].size() != 0) ? 0 : -1;
    for (int i = 0; i < port_q[p].size(); i++) begin
      if (port_q[p][i].frame.ring) return i;
    end
    return -1;
  endfunction

  // Follows one more link at the end of the chain.
  task automatic walk_link(int p, ref int chain[$]);
    walk_req[p]  <= 1'b1;
    walk_cell[p] <= cell_t'(chain[$]);
    @(posedge clk);
    while (!walk_gnt[p]) @(posedge clk);
    walk_req[p] <= 1'b0;
    @(posedge clk);
    while (!walk_rvalid[p]) @(posedge clk);
    chain.push_back(int'(walk_next));
  endtask

  // Half of the frames read are walked to the tail first, which loads the next-cell RAM. A
  // request is dropped only before a wait, because Verilator 5.052 can lose the later of two
  // nonblocking writes that one process makes to a signal in one time step.
  task automatic run_egress(int p);
    stored_t item;
    int chain[$];
    int nwords, first, count;
    bit drop, walk_first;
    forever begin
      @(negedge clk);
      while (next_frame(PortIdW'(p)) < 0) @(negedge clk);
      item = port_q[p][next_frame(PortIdW'(p))];
      port_q[p].delete(next_frame(PortIdW'(p)));
      drop = ($urandom_range(0, 99) < discard_percent);
      walk_first = ($urandom_range(0, 1) == 1);
      if (!drop) begin
        chain.delete();
        chain.push_back(int'(item.rec.head));
        if (walk_first) begin
          for (int k = 1; k < int'(item.rec.ncells); k++) walk_link(p, chain);
        end
        nwords = (item.frame.len + 3) / 4;
        for (int k = 0; k < int'(item.rec.ncells); k++) begin
          first = k * CellWords;
          count = (nwords - first < int'(CellWords)) ? nwords - first : int'(CellWords);
          for (int w = 0; w < count; w++) begin
            rd_req[p]  <= 1'b1;
            rd_data[p] <= '{we: 1'b0, addr: {cell_t'(chain[k]), WordOffW'(w)}, wdata: '0};
            @(posedge clk);
            while (!buf_gnt[BufReqEgress0+p]) @(posedge clk);
            expect_q[p].push_back(word_data(item.frame.uid, first + w));
          end
          if (!walk_first && k < int'(item.rec.ncells) - 1) begin
            rd_req[p] <= 1'b0;
            walk_link(p, chain);
          end
        end
        rd_req[p] <= 1'b0;
        if (chain[$] != int'(item.rec.tail)) begin
          fail($sformatf(
               "port %0d frame %0d: chain ends at %0d, tail %0d",
               p,
               item.frame.uid,
               chain[$],
               item.rec.tail
               ));
        end
        while (expect_q[p].size() != 0) @(posedge clk);
        frames_read++;
      end
      rel_req[p]  <= 1'b1;
      rel_head[p] <= item.rec.head;
      @(posedge clk);
      while (!rel_gnt[p]) @(posedge clk);
      rel_req[p] <= 1'b0;
      refs_left[item.frame.uid]--;
      if (refs_left[item.frame.uid] == 0) begin
        refs_left.delete(item.frame.uid);
        frame_done(item.frame);
      end
    end
  endtask

  // Monitors
  logic [WalkLatency-1:0][NumPorts-1:0] walk_gnt_pipe;
  logic enq_fire_d1, rel_fire_d1;
  cell_t enq_head_d1, rel_gnt_head_d1;

  always @(posedge clk) begin
    logic  rel_fire;
    cell_t rel_gnt_head;
    if (!rst_n) begin
      walk_gnt_pipe <= '0;
      enq_fire_d1   <= 1'b0;
      rel_fire_d1   <= 1'b0;
    end else begin
      // read data
      for (int p = 0; p < NumPorts; p++) begin
        if (buf_rvalid[BufReqEgress0+p]) begin
          if (expect_q[p].size() == 0) begin
            fail($sformatf("port %0d: read data with no read outstanding", p));
          end else begin
            if (buf_rdata != expect_q[p][0]) begin
              fail($sformatf("port %0d: read %08x, expected %08x", p, buf_rdata, expect_q[p][0]));
            end
            void'(expect_q[p].pop_front());
            words_checked++;
          end
        end
      end

      // walk latency
      walk_gnt_pipe <= {walk_gnt_pipe[WalkLatency-2:0], walk_gnt};
      if (walk_rvalid != walk_gnt_pipe[WalkLatency-1]) begin
        fail($sformatf(
             "walk answer %b, grants %0d cycles before %b",
             walk_rvalid,
             WalkLatency,
             walk_gnt_pipe[WalkLatency-1]
             ));
      end

      // buffer fairness
      for (int r = 0; r < NumBufReq; r++) begin
        if (buf_req[r] && !buf_gnt[r]) begin
          buf_wait[r]++;
        end else begin
          if (buf_req[r] && buf_wait[r] > max_buf_wait[r]) max_buf_wait[r] = buf_wait[r];
          buf_wait[r] = 0;
        end
      end

      // allocation rule and record timing
      for (int s = 0; s < NumSources; s++) begin
        if (alloc_gnt[s] && !alloc_ring[s] && free_cells <= cell_count_t'(ReserveCells)) begin
          fail($sformatf("source %0d: data cell granted with %0d free", s, free_cells));
        end
        if (alloc_fail[s] && (alloc_ring[s] ? free_cells != '0
                                              : free_cells > cell_count_t'(ReserveCells))) begin
          fail($sformatf("source %0d: refused with %0d free", s, free_cells));
        end
        if (rec_valid[s] && (wr_req[s] || link_req[s])) begin
          fail($sformatf("source %0d: record presented with a write still waiting", s));
        end
      end

      // allocation and release events
      for (int s = 0; s < NumSources; s++) begin
        if (no_cell[s]) no_cell_pulses++;
        if (alloc_fail[s] && alloc_ring[s]) ring_fails++;
        if (alloc_fail[s] && !alloc_ring[s]) data_fails++;
        if (alloc_gnt[s] && alloc_ring[s] && free_cells <= cell_count_t'(ReserveCells)) begin
          reserve_grants++;
        end
      end
      if (int'(free_cells) < min_free) min_free = int'(free_cells);

      rel_fire = 1'b0;
      rel_gnt_head = '0;
      for (int p = 0; p < NumPorts; p++) begin
        if (rel_gnt[p]) begin
          rel_fire = 1'b1;
          rel_gnt_head = rel_head[p];
          releases++;
        end
        for (int q = p + 1; q < NumPorts; q++) begin
          if (rel_req[p] && rel_req[q] && rel_head[p] == rel_head[q]) same_cycle_releases++;
        end
      end
      if (rel_fire && rel_fire_d1 && rel_gnt_head == rel_gnt_head_d1) back_to_back_releases++;
      if (enq_valid && rel_req != '0) enqueue_with_release++;
      if (rel_fire && enq_fire_d1 && rel_gnt_head == enq_head_d1) release_after_enqueue++;
      rel_fire_d1 <= rel_fire;
      rel_gnt_head_d1 <= rel_gnt_head;
      enq_fire_d1 <= enq_valid && enq_ready && enq.mask != '0;
      enq_head_d1 <= enq.head;
    end
  end

  // Every stimulus process stops when the reset is asserted and starts afresh when it ends.
  for (genvar s = 0; s < NumSources; s++) begin : gen_sources
    initial begin
      forever begin
        wait (traffic_on && rst_n);
        fork
          run_source(s);
          run_parser(s);
          wait (!rst_n);
        join_any
        disable fork;
      end
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ports
    initial begin
      forever begin
        wait (traffic_on && rst_n);
        fork
          run_egress(p);
          wait (!rst_n);
        join_any
        disable fork;
      end
    end
  end

  initial begin
    forever begin
      wait (traffic_on && rst_n);
      fork
        run_enqueue();
        wait (!rst_n);
      join_any
      disable fork;
    end
  end

  // Test sequence
  task automatic check_ready_in_reset();
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      if (src_ready != '0) fail("source ready while in reset");
      if (enq_ready) fail("enqueue ready while in reset");
    end
  endtask

  // Forgets every frame in flight, as the reset does.
  task automatic clear_state();
    foreach (sent_q[s]) sent_q[s].delete();
    foreach (port_q[p]) port_q[p].delete();
    foreach (expect_q[p]) expect_q[p].delete();
    enq_pending.delete();
    refs_left.delete();
    ring_outstanding = 0;
    frames_started = 0;
    frames_finished = 0;
    src_valid = '0;
    class_valid = '0;
    rd_req = '0;
    walk_req = '0;
    rel_req = '0;
    enq_valid = 1'b0;
  endtask

  task automatic wait_cycles(longint count);
    longint stop;
    stop = cycle + count;
    while (cycle < stop) @(posedge clk);
  endtask

  task automatic drain();
    longint stop;
    stop_sources = 1'b1;
    stall_consumer = 1'b0;
    stop = cycle + drain_limit;
    while (cycle < stop) begin
      @(posedge clk);
      if (frames_finished == frames_started && enq_pending.size() == 0) begin
        bit all_done;
        all_done = 1'b1;
        for (int s = 0; s < NumSources; s++) all_done &= source_done[s];
        if (all_done) break;
      end
    end
    wait_cycles(64);
    if (frames_finished != frames_started) begin
      fail($sformatf("drain: %0d of %0d frames finished", frames_finished, frames_started));
    end
    if (free_cells != cell_count_t'(NumCells)) begin
      fail($sformatf("drain: %0d cells free, expected %0d", free_cells, NumCells));
    end
  endtask

  initial begin
    // The simulator's own seed drives $urandom unless +seed is given.
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("run_cycles=%d", run_cycles)) run_cycles = 60_000;
    if (!$value$plusargs("stall_cycles=%d", stall_cycles)) stall_cycles = 30_000;
    if (!$value$plusargs("discard=%d", discard_percent)) discard_percent = 25;
    drain_limit = 200_000;
    max_cycles  = 3 * run_cycles + stall_cycles + 2 * drain_limit + 30_000;
    $display("tb_qm: %0d + %0d stalled + %0d cycles, then a reset in traffic", run_cycles,
             stall_cycles, run_cycles);

    cycle = 0;
    errors = 0;
    min_free = NumCells;
    foreach (max_buf_wait[r]) begin
      max_buf_wait[r] = 0;
      buf_wait[r] = 0;
    end
    src_valid = '0;
    src_word = '0;
    src_status = '0;
    src_ctrl = '0;
    class_valid = '0;
    class_ring = '0;
    rd_req = '0;
    rd_data = '0;
    walk_req = '0;
    walk_cell = '0;
    rel_req = '0;
    rel_head = '0;
    enq_valid = 1'b0;
    enq = '0;

    rst_n = 1'b0;
    check_ready_in_reset();
    @(negedge clk);
    rst_n = 1'b1;

    // the CPU source presents its first word in the first cycle after reset
    traffic_on = 1'b1;

    wait_cycles(run_cycles);
    $display("tb_qm: consumers stalled at cycle %0d, %0d cells free", cycle, free_cells);
    stall_consumer = 1'b1;
    wait_cycles(stall_cycles);
    $display("tb_qm: consumers resumed at cycle %0d, %0d cells free", cycle, free_cells);
    stall_consumer = 1'b0;
    wait_cycles(run_cycles);
    $display("tb_qm: sources stopped at cycle %0d", cycle);
    drain();

    // reset in the middle of traffic, then traffic again from the first cycle after it
    stop_sources = 1'b0;
    wait_cycles(longint'($urandom_range(1000, 20_000)));
    $display("tb_qm: reset at cycle %0d, %0d cells free", cycle, free_cells);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    clear_state();
    check_ready_in_reset();
    if (free_cells != cell_count_t'(NumCells)) begin
      fail($sformatf("%0d cells free in reset", free_cells));
    end
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(run_cycles);
    $display("tb_qm: sources stopped at cycle %0d", cycle);
    drain();

    // coverage goals
    if (frames_read < 50) fail($sformatf("only %0d frames read back", frames_read));
    if (stall_truncations == 0) fail("no data frame truncated while the consumers stalled");
    if (data_fails == 0) fail("no data allocation refused");
    if (ring_fails != 0) fail($sformatf("%0d ring-control allocations refused", ring_fails));
    if (reserve_grants == 0) fail("no ring-control cell taken from the reserve");
    if (no_cell_pulses != truncated_frames) begin
      fail($sformatf("%0d no-cell pulses for %0d truncated frames", no_cell_pulses, truncated_frames
           ));
    end
    if (same_cycle_releases == 0) fail("no two releases of one frame in one cycle");
    if (back_to_back_releases == 0) fail("no back-to-back releases of one frame");
    if (release_after_enqueue == 0) fail("no release in the cycle after its enqueue");
    if (enqueue_with_release == 0) fail("no enqueue and release in one cycle");
    if (max_lateness > MaxMacLateness) begin
      fail($sformatf("a MAC word waited %0d cycles", max_lateness));
    end
    foreach (max_buf_wait[r]) begin
      if (max_buf_wait[r] >= NumBufReq)
        fail($sformatf("requester %0d waited %0d cycles", r, max_buf_wait[r]));
    end

    $display("tb_qm: %0d frames, %0d read back, %0d words checked, %0d truncated (%0d stalled)",
             frames_total, frames_read, words_checked, truncated_frames, stall_truncations);
    $display("tb_qm: %0d ring-control frames, %0d reserve grants, %0d data refusals", ring_frames,
             reserve_grants, data_fails);
    $display("tb_qm: %0d releases, %0d same-cycle pairs, %0d back-to-back, %0d after enqueue",
             releases, same_cycle_releases, back_to_back_releases, release_after_enqueue);
    $display("tb_qm: %0d freed unsent, lowest free count %0d, latest MAC word %0d cycles",
             zero_mask_frames, min_free, max_lateness);
    $display("tb_qm: %0d cycles with an enqueue and a release presented together",
             enqueue_with_release);
    for (int r = 0; r < NumBufReq; r++) begin
      $display("tb_qm: buffer requester %0d longest wait %0d cycles", r, max_buf_wait[r]);
    end
    if (errors != 0) $fatal(1, "tb_qm: FAIL, %0d errors", errors);
    $display("tb_qm: PASSED");
    $finish;
  end

endmodule
