// Proof harness for the queue manager's cells
//
// One writer (source 0) builds frames of up to three cells, linking each new cell behind the
// last, and enqueues them to egress ports 0 and 1 or to none. Those two ports release every
// reference they were given, in any order. The other sources, ports and the chain walks stay
// idle. Requests are held until they are served, as lrs_qm requires.
module lrs_qm_fv
  import lrs_pkg::*;
(
    input logic        clk_i,
    input logic        alloc_go_i,
    input logic        alloc_ring_i,
    input logic        end_i,
    input logic  [1:0] mask_i,
    input logic  [1:0] rel_go_i,
    input cell_t [1:0] rel_head_i
);

  localparam int unsigned MaxCells = 3;
  localparam int unsigned RelPorts = 2;

  logic rst_n;
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic [NumSources-1:0] alloc_req, alloc_ring, alloc_gnt, alloc_fail, link_req, link_gnt;
  cell_t [NumSources-1:0] link_cell, link_next;
  logic [NumPorts-1:0] walk_req, walk_gnt, walk_rvalid, rel_req, rel_gnt;
  cell_t [NumPorts-1:0] walk_cell, rel_head;
  cell_t alloc_cell, walk_next;
  logic enq_valid, enq_ready;
  enq_t enq;
  cell_count_t free_cells;

  // writer
  logic open_q, alloc_q, ring_q, link_q, enq_q;
  cell_t head_q, tail_q, link_cell_q, link_next_q;
  frame_cells_t ncells_q;
  port_mask_t   mask_q;
  logic idle, end_frame, start_alloc;

  assign idle = !alloc_q && !link_q && !enq_q;
  assign end_frame = idle && open_q && end_i;
  assign start_alloc = idle && !end_frame && alloc_go_i && ncells_q < frame_cells_t'(MaxCells);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      alloc_q <= 1'b0;
      ring_q <= 1'b0;
      link_q <= 1'b0;
      enq_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      link_cell_q <= '0;
      link_next_q <= '0;
      ncells_q <= '0;
      mask_q <= '0;
    end else begin
      if (start_alloc) begin
        alloc_q <= 1'b1;
        ring_q  <= alloc_ring_i;
      end
      if (alloc_gnt[0]) begin
        alloc_q  <= 1'b0;
        tail_q   <= alloc_cell;
        ncells_q <= ncells_q + 1'b1;
        if (!open_q) begin
          open_q <= 1'b1;
          head_q <= alloc_cell;
        end else begin
          link_q <= 1'b1;
          link_cell_q <= tail_q;
          link_next_q <= alloc_cell;
        end
      end

      // A refused cell ends the frame with no destination.
      if (alloc_fail[0]) begin
        alloc_q <= 1'b0;
        if (open_q) begin
          enq_q  <= 1'b1;
          mask_q <= '0;
        end
      end
      if (link_gnt[0]) begin
        link_q <= 1'b0;
      end
      if (end_frame) begin
        enq_q  <= 1'b1;
        mask_q <= port_mask_t'(mask_i);
      end
      if (enq_valid && enq_ready) begin
        enq_q <= 1'b0;
        open_q <= 1'b0;
        ncells_q <= '0;
      end
    end
  end

  always_comb begin
    alloc_req = '0;
    alloc_ring = '0;
    link_req = '0;
    link_cell = '0;
    link_next = '0;
    alloc_req[0] = alloc_q;
    alloc_ring[0] = ring_q;
    link_req[0] = link_q;
    link_cell[0] = link_cell_q;
    link_next[0] = link_next_q;

    enq = '0;
    enq.head = head_q;
    enq.tail = tail_q;
    enq.ncells = ncells_q;
    enq.len = LenW'(1);
    enq.mask = mask_q;
  end

  assign enq_valid = enq_q;
  assign walk_req  = '0;
  assign walk_cell = '0;

  // references held by ports 0 and 1
  logic [NumCells-1:0][RelPorts-1:0] held_q;
  logic [RelPorts-1:0] rel_q;
  cell_t [RelPorts-1:0] rel_head_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      rel_q <= '0;
      rel_head_q <= '0;
    end else begin
      for (int p = 0; p < RelPorts; p++) begin
        if (!rel_q[p] && rel_go_i[p] && held_q[rel_head_i[p]][p]) begin
          rel_q[p] <= 1'b1;
          rel_head_q[p] <= rel_head_i[p];
        end
        if (rel_gnt[p]) begin
          rel_q[p] <= 1'b0;
          held_q[rel_head_q[p]][p] <= 1'b0;
        end
      end
      if (enq_valid && enq_ready) begin
        for (int p = 0; p < RelPorts; p++) begin
          held_q[head_q][p] <= mask_q[p];
        end
      end
    end
  end

  always_comb begin
    rel_req  = '0;
    rel_head = '0;
    for (int p = 0; p < RelPorts; p++) begin
      rel_req[p]  = rel_q[p];
      rel_head[p] = rel_head_q[p];
    end
  end

  lrs_qm u_dut (
      .clk_i        (clk_i),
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

  function automatic cell_t cell_frame(cell_t c);
    return u_dut.u_cell_props.frame_q[c];
  endfunction

  // Strengthening invariants
  //
  // With these the cell properties hold by induction. A cell is free exactly once (never used,
  // in the prefetch FIFO, or on the free list walked from its head), or it is in exactly one chain:
  // the frame being written, a frame held by ports or in the release pipeline, or a chain waiting
  // to be spliced. Each chain runs through the next-cell RAM to its tail, and a held frame's
  // descriptor counts the references not yet written back.
  localparam int unsigned RefW = $clog2(NumPorts + 1);
  localparam int unsigned NextRefill = 0;
  localparam int unsigned NumNextReq = 2 + NumSources + NumPorts;

  typedef logic [NumCells-1:0] cells_t;

  cell_t next_mem[NumCells];
  frame_cells_t desc_ncells[NumCells];
  cell_t desc_tail[NumCells];
  logic [RefW-1:0] desc_refs[NumCells];
  cell_t prefetch_mem[4];
  cell_t splice_head[4], splice_tail[4];
  frame_cells_t splice_ncells[4];

  for (genvar c = 0; c < NumCells; c++) begin : gen_ram_view
    assign next_mem[c] = u_dut.u_next_ram.gen_flops.mem_q[c];
    assign {desc_ncells[c], desc_tail[c], desc_refs[c]} = u_dut.u_desc_ram.gen_flops.mem_q[c];
  end
  for (genvar i = 0; i < 4; i++) begin : gen_fifo_view
    assign prefetch_mem[i] = u_dut.u_prefetch.mem_q[i];
    assign {splice_head[i], splice_tail[i], splice_ncells[i]} = u_dut.u_splice.mem_q[i];
  end

  // cells of a chain, with a flag for a chain that is too long, repeats a cell or misses its tail
  function automatic cells_t chain_cells(cell_t head, frame_cells_t ncells, cell_t tail,
                                         output logic bad);
    cell_t at;
    chain_cells = '0;
    bad = ncells == '0 || ncells > frame_cells_t'(MaxCells);
    at = head;
    for (int k = 0; k < MaxCells; k++) begin
      if (frame_cells_t'(k) < ncells) begin
        bad |= chain_cells[at];
        chain_cells[at] = 1'b1;
        if (frame_cells_t'(k) == ncells - 1'b1) begin
          bad |= at != tail;
        end
        at = next_mem[at];
      end
    end
  endfunction

  logic [5:0] lemma_bad;
  always_comb begin
    logic bad, chain_bad;
    logic [5:0] part;
    cells_t free_set, in_chain, pending_tail, chain, heads;
    int free_count, chain_count, used_count;
    int unsigned prefetch_n, splice_n, rd;
    cell_t walk;
    logic [RefW-1:0] refs;
    logic [NumCells-1:0] stored;

    bad = 1'b0;
    free_set = '0;
    in_chain = '0;
    heads = '0;
    free_count = 0;
    chain_count = 0;
    used_count = 0;

    // FIFOs and RAM read pipelines
    prefetch_n = int'(u_dut.u_prefetch.count_q);
    splice_n = int'(u_dut.u_splice.count_q);
    bad |= prefetch_n > 4 || splice_n > 4;
    bad |= u_dut.u_prefetch.in_ready_q && prefetch_n == 4;
    bad |= u_dut.u_splice.in_ready_q && splice_n == 4;
    bad |= (u_dut.u_prefetch.wr_ptr_q - u_dut.u_prefetch.rd_ptr_q) != 2'(prefetch_n);
    bad |= (u_dut.u_splice.wr_ptr_q - u_dut.u_splice.rd_ptr_q) != 2'(splice_n);
    bad |= u_dut.u_next_ram.read_q != u_dut.next_read_q[0];
    bad |= u_dut.u_desc_ram.read_q != u_dut.r1_valid_q;
    for (int k = 0; k < 2; k++) begin
      bad |= u_dut.next_read_q[k] && u_dut.next_read_id_q[k] != NumNextReq'(1 << NextRefill);
    end
    bad |= u_dut.head_pending_q != (u_dut.next_read_q[0] || u_dut.next_read_q[1]);
    bad |= u_dut.next_read_q[0] && u_dut.next_read_q[1];
    bad |= u_dut.next_read_q[0] && u_dut.u_next_ram.gen_flops.addr_q != u_dut.list_head_q;
    bad |= u_dut.r1_valid_q && u_dut.u_desc_ram.gen_flops.addr_q != u_dut.r1_head_q;

    part[0] = bad;
    bad = 1'b0;

    // free cells
    bad |= u_dut.fresh_q > cell_count_t'(NumCells);
    for (int c = 0; c < NumCells; c++) begin
      if (cell_count_t'(c) >= u_dut.fresh_q) begin
        free_set[c] = 1'b1;
        free_count++;
      end
    end
    rd = int'(u_dut.u_prefetch.rd_ptr_q);
    for (int i = 0; i < 4; i++) begin
      if (i < prefetch_n) begin
        bad |= free_set[prefetch_mem[(rd + i) % 4]];
        free_set[prefetch_mem[(rd + i) % 4]] = 1'b1;
        free_count++;
      end
    end
    if (!u_dut.head_pending_q) begin
      walk = u_dut.list_head_q;
    end else if (u_dut.next_read_q[1]) begin
      walk = u_dut.u_next_ram.rdata_q;
    end else begin
      walk = next_mem[u_dut.list_head_q];
    end
    bad |= u_dut.list_len_q > cell_count_t'(NumCells);
    bad |= u_dut.head_pending_q && u_dut.list_len_q == '0;
    for (int k = 0; k < NumCells; k++) begin
      if (cell_count_t'(k) < u_dut.list_len_q) begin
        bad |= free_set[walk];
        free_set[walk] = 1'b1;
        free_count++;
        if (cell_count_t'(k) == u_dut.list_len_q - 1'b1) begin
          bad |= walk != u_dut.list_tail_q;
        end
        walk = next_mem[walk];
      end
    end

    part[1] = bad;
    bad = 1'b0;

    // writer
    bad |= !open_q && (link_q || enq_q || ncells_q != '0);
    bad |= open_q && (ncells_q == '0 || ncells_q > frame_cells_t'(MaxCells));
    bad |= alloc_q && (link_q || enq_q || ncells_q >= frame_cells_t'(MaxCells));
    bad |= mask_q[NumPorts-1:RelPorts] != '0;
    bad |= link_q && (enq_q || ncells_q < 2 || link_next_q != tail_q);
    pending_tail = '0;
    if (open_q) begin
      if (link_q) begin
        chain = chain_cells(head_q, ncells_q - 1'b1, link_cell_q, chain_bad);
        pending_tail[tail_q] = 1'b1;
        bad |= chain[tail_q] || cell_frame(tail_q) != tail_q;
      end else begin
        chain = chain_cells(head_q, ncells_q, tail_q, chain_bad);
      end
      bad |= chain_bad;
      for (int c = 0; c < NumCells; c++) begin
        bad |= chain[c] && (in_chain[c] || cell_frame(c) != head_q);
      end
      in_chain |= chain;
      heads[head_q] = 1'b1;
      chain_count += int'(ncells_q) - int'(link_q);
    end

    part[2] = bad;
    bad = 1'b0;

    // frames held by ports or in the release pipeline
    for (int h = 0; h < NumCells; h++) begin
      refs = RefW'(held_q[h][0]) + RefW'(held_q[h][1])
          + RefW'(u_dut.r1_valid_q && u_dut.r1_head_q == cell_t'(h))
          + RefW'(u_dut.r2_valid_q && u_dut.r2_head_q == cell_t'(h));
      stored[h] = refs != '0;
      if (stored[h]) begin
        bad |= heads[h] || desc_refs[h] != refs;
        heads[h] = 1'b1;
        chain = chain_cells(cell_t'(h), desc_ncells[h], desc_tail[h], chain_bad);
        bad |= chain_bad;
        for (int c = 0; c < NumCells; c++) begin
          bad |= chain[c] && (in_chain[c] || cell_frame(c) != cell_t'(h));
        end
        in_chain |= chain;
        chain_count += int'(desc_ncells[h]);
      end
    end
    for (int p = 0; p < RelPorts; p++) begin
      bad |= rel_q[p] && !held_q[rel_head_q[p]][p];
    end
    bad |= u_dut.r2_valid_q && !((u_dut.wb_prev_valid_q && u_dut.wb_prev_head_q == u_dut.r2_head_q)
        || u_dut.u_desc_ram.rdata_q == u_dut.u_desc_ram.gen_flops.mem_q[u_dut.r2_head_q]);
    bad |= u_dut.wb_prev_valid_q
        && u_dut.u_desc_ram.gen_flops.mem_q[u_dut.wb_prev_head_q] != u_dut.wb_prev_desc_q;

    part[3] = bad;
    bad = 1'b0;

    // chains waiting for the splice
    rd = int'(u_dut.u_splice.rd_ptr_q);
    for (int i = 0; i < 4; i++) begin
      if (i < splice_n) begin
        bad |= heads[splice_head[(rd + i) % 4]];
        heads[splice_head[(rd + i) % 4]] = 1'b1;
        chain = chain_cells(splice_head[(rd + i) % 4], splice_ncells[(rd + i) % 4],
                            splice_tail[(rd + i) % 4], chain_bad);
        bad |= chain_bad;
        for (int c = 0; c < NumCells; c++) begin
          bad |= chain[c] && (in_chain[c] || cell_frame(c) != splice_head[(rd + i) % 4]);
        end
        in_chain |= chain;
        chain_count += int'(splice_ncells[(rd + i) % 4]);
      end
    end

    part[4] = bad;
    bad = 1'b0;

    // every cell free or in one chain
    for (int c = 0; c < NumCells; c++) begin
      bad |= u_dut.u_cell_props.used_q[c] == free_set[c];
      bad |= u_dut.u_cell_props.used_q[c] != (in_chain[c] || pending_tail[c]);
      used_count += int'(u_dut.u_cell_props.used_q[c]);
    end
    bad |= chain_count + int'(link_q && open_q) != used_count;
    bad |= free_count + used_count != NumCells;
    part[5] = bad;
    lemma_bad = part;
  end

  always_comb begin
    if (rst_n) begin
      lemma_cells_pipes : assert (!lemma_bad[0]);
      lemma_cells_free : assert (!lemma_bad[1]);
      lemma_cells_writer : assert (!lemma_bad[2]);
      lemma_cells_held : assert (!lemma_bad[3]);
      lemma_cells_splice : assert (!lemma_bad[4]);
      lemma_cells_owned : assert (!lemma_bad[5]);
    end
  end

endmodule
