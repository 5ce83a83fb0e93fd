// Cell ownership tracker for simulation
//
// Follows every cell through free, chain being written and stored frame, from the queue manager's
// events and a shadow copy of the next-cell RAM. Each cycle it rebuilds the free set from the
// never-used range, the prefetch FIFO and a walk of the free list, and checks that it matches.
`ifndef SYNTHESIS
module lrs_qm_owner
  import lrs_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         alloc_gnt_i,
    input cell_t        alloc_cell_i,
    input logic         prefetch_push_i,
    input cell_t        prefetch_cell_i,
    input cell_count_t  fresh_i,
    input cell_t        list_head_i,
    input cell_count_t  list_len_i,
    input logic         head_pending_i,
    input logic         next_we_i,
    input cell_t        next_addr_i,
    input cell_t        next_wdata_i,
    input logic         enq_fire_i,
    input cell_t        enq_head_i,
    input cell_t        enq_tail_i,
    input frame_cells_t enq_ncells_i,
    input port_mask_t   enq_mask_i,
    input logic         rel_gnt_i,
    input cell_t        rel_head_i,
    input logic         splice_done_i,
    input cell_t        splice_head_i,
    input cell_t        splice_tail_i,
    input frame_cells_t splice_ncells_i,
    input cell_count_t  free_cells_i
);

  `include "lrs_assert.svh"

  typedef enum logic [1:0] {
    OWN_FREE,
    OWN_WRITING,
    OWN_STORED
  } owner_e;

  owner_e owner_q[NumCells];
  cell_t shadow_next_q[NumCells];
  logic frame_head_q[NumCells];
  int refs_q[NumCells];
  cell_t prefetch_q[$];

  logic free_set_ok_q;
  logic alloc_ok_q;
  logic enqueue_ok_q;
  logic release_ok_q;
  logic splice_ok_q;

  // Rebuilds the free set from the queue manager's own structures.
  function automatic logic free_set_ok();
    logic seen[NumCells];
    int count;
    int walk_at;
    logic ok;
    ok = 1'b1;
    count = 0;
    foreach (seen[c]) seen[c] = 1'b0;

    for (int c = int'(fresh_i); c < NumCells; c++) begin
      seen[c] = 1'b1;
      count++;
    end

    foreach (prefetch_q[i]) begin
      if (seen[prefetch_q[i]]) begin
        $display("%m: cell %0d twice in the free set (prefetch)", prefetch_q[i]);
        ok = 1'b0;
      end
      seen[prefetch_q[i]] = 1'b1;
      count++;
    end

    // While the head read is in flight, list_head_i still names the cell just taken.
    walk_at = head_pending_i ? int'(shadow_next_q[list_head_i]) : int'(list_head_i);
    for (int k = 0; k < int'(list_len_i); k++) begin
      if (seen[walk_at]) begin
        $display("%m: cell %0d twice in the free set (list position %0d)", walk_at, k);
        ok = 1'b0;
        break;
      end
      seen[walk_at] = 1'b1;
      count++;
      walk_at = int'(shadow_next_q[walk_at]);
    end

    foreach (seen[c]) begin
      if (seen[c] != (owner_q[c] == OWN_FREE)) begin
        $display("%m: cell %0d free-set membership %0d but owner %s", c, seen[c],
                 owner_q[c].name());
        ok = 1'b0;
      end
    end

    if (count != int'(free_cells_i)) begin
      $display("%m: free count %0d but %0d cells found", free_cells_i, count);
      ok = 1'b0;
    end
    return ok;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    int walk_at;
    if (!rst_ni) begin
      foreach (owner_q[c]) begin
        owner_q[c] <= OWN_FREE;
        frame_head_q[c] <= 1'b0;
        refs_q[c] <= 0;
      end
      prefetch_q.delete();
      free_set_ok_q <= 1'b1;
      alloc_ok_q <= 1'b1;
      enqueue_ok_q <= 1'b1;
      release_ok_q <= 1'b1;
      splice_ok_q <= 1'b1;
    end else begin
      free_set_ok_q <= free_set_ok();
      alloc_ok_q <= 1'b1;
      enqueue_ok_q <= 1'b1;
      release_ok_q <= 1'b1;
      splice_ok_q <= 1'b1;

      // allocation
      if (alloc_gnt_i) begin
        if (prefetch_q.size() == 0 || prefetch_q[0] != alloc_cell_i
            || owner_q[alloc_cell_i] != OWN_FREE) begin
          $display("%m: cell %0d allocated while not free", alloc_cell_i);
          alloc_ok_q <= 1'b0;
        end
        owner_q[alloc_cell_i] <= OWN_WRITING;
        if (prefetch_q.size() != 0) void'(prefetch_q.pop_front());
      end
      if (prefetch_push_i) prefetch_q.push_back(prefetch_cell_i);

      // enqueue
      if (enq_fire_i && enq_ncells_i != '0) begin
        walk_at = int'(enq_head_i);
        for (int k = 0; k < int'(enq_ncells_i); k++) begin
          if (owner_q[walk_at] != OWN_WRITING) begin
            $display("%m: enqueued chain %0d has cell %0d owned %s", enq_head_i, walk_at,
                     owner_q[walk_at].name());
            enqueue_ok_q <= 1'b0;
          end
          owner_q[walk_at] <= OWN_STORED;
          if (k == int'(enq_ncells_i) - 1 && walk_at != int'(enq_tail_i)) begin
            $display("%m: enqueued chain %0d ends at %0d, tail %0d", enq_head_i, walk_at,
                     enq_tail_i);
            enqueue_ok_q <= 1'b0;
          end
          walk_at = int'(shadow_next_q[walk_at]);
        end
        frame_head_q[enq_head_i] <= 1'b1;
        refs_q[enq_head_i] <= $countones(enq_mask_i);
      end

      // release
      if (rel_gnt_i) begin
        if (!frame_head_q[rel_head_i] || refs_q[rel_head_i] == 0) begin
          $display("%m: release of %0d, which holds no reference", rel_head_i);
          release_ok_q <= 1'b0;
        end
        refs_q[rel_head_i] <= refs_q[rel_head_i] - 1;
      end

      // splice back to free
      if (splice_done_i) begin
        if (!frame_head_q[splice_head_i] || refs_q[splice_head_i] != 0
            || (rel_gnt_i && rel_head_i == splice_head_i)) begin
          $display("%m: frame %0d freed with references left", splice_head_i);
          splice_ok_q <= 1'b0;
        end
        frame_head_q[splice_head_i] <= 1'b0;
        walk_at = int'(splice_head_i);
        for (int k = 0; k < int'(splice_ncells_i); k++) begin
          if (owner_q[walk_at] != OWN_STORED) begin
            $display("%m: freed chain %0d has cell %0d owned %s", splice_head_i, walk_at,
                     owner_q[walk_at].name());
            splice_ok_q <= 1'b0;
          end
          owner_q[walk_at] <= OWN_FREE;
          if (k == int'(splice_ncells_i) - 1 && walk_at != int'(splice_tail_i)) begin
            $display("%m: freed chain %0d ends at %0d, tail %0d", splice_head_i, walk_at,
                     splice_tail_i);
            splice_ok_q <= 1'b0;
          end
          walk_at = int'(shadow_next_q[walk_at]);
        end
      end
    end
  end

  // shadow of the next-cell RAM
  always_ff @(posedge clk_i) begin
    if (next_we_i) begin
      shadow_next_q[next_addr_i] <= next_wdata_i;
    end
  end

  `LRS_ASSERT(EveryCellOwnedOnce, free_set_ok_q, clk_i, rst_ni)
  `LRS_ASSERT(NoDoubleAllocation, alloc_ok_q, clk_i, rst_ni)
  `LRS_ASSERT(EnqueueOfWrittenChain, enqueue_ok_q, clk_i, rst_ni)
  `LRS_ASSERT(ReleaseHoldsReference, release_ok_q, clk_i, rst_ni)
  `LRS_ASSERT(NoDoubleFree, splice_ok_q, clk_i, rst_ni)

endmodule
`endif
