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

endmodule
