// Cell ownership properties, bound into lrs_qm
//
// We mark a cell used when it is granted and give it the head of its frame, the cell itself or,
// once a writer links it behind another cell, that cell's frame. A splice that completes returns
// every used cell of its frame to the free list. A used cell must never be granted again, and the
// free count must equal the cells not in use.
module lrs_qm_cell_props
  import lrs_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic        [NumSources-1:0] alloc_gnt_o,
    input cell_t                        alloc_cell_o,
    input logic        [NumSources-1:0] link_gnt_o,
    input cell_t       [NumSources-1:0] link_cell_i,
    input cell_t       [NumSources-1:0] link_next_i,
    input logic                         splice_done,
    input cell_t                        splice_head,
    input cell_count_t                  free_cells_o
);

  logic [NumCells-1:0] used_q, ever_q;
  cell_t [NumCells-1:0] frame_q;
  logic granted, used_granted, count_wrong;
  cell_count_t used_count;

  assign granted = alloc_gnt_o != '0;
  assign used_granted = granted && used_q[alloc_cell_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      ever_q  <= '0;
      frame_q <= '0;
    end else begin
      if (splice_done) begin
        for (int c = 0; c < NumCells; c++) begin
          if (used_q[c] && frame_q[c] == splice_head) begin
            used_q[c] <= 1'b0;
          end
        end
      end
      for (int s = 0; s < NumSources; s++) begin
        if (link_gnt_o[s]) begin
          frame_q[link_next_i[s]] <= frame_q[link_cell_i[s]];
        end
      end
      if (granted) begin
        used_q[alloc_cell_o]  <= 1'b1;
        ever_q[alloc_cell_o]  <= 1'b1;
        frame_q[alloc_cell_o] <= alloc_cell_o;
      end
    end
  end

  always_comb begin
    used_count = '0;
    for (int c = 0; c < NumCells; c++) begin
      used_count += cell_count_t'(used_q[c]);
    end
  end

  assign count_wrong = free_cells_o != cell_count_t'(NumCells) - used_count;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      cell_granted_free : assert (!used_granted);
      cell_count_kept : assert (!count_wrong);
    end
  end

  // A cell granted a second time shows that a bounded run gets as far as reuse.
  always_comb begin
    if (rst_ni) begin
      cell_reused : cover (granted && ever_q[alloc_cell_o]);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  a_cell_granted_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted |-> !used_q[alloc_cell_o])
  else $error("%m: cell %0d granted while it is still in a frame", alloc_cell_o);
  a_cell_count_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_wrong)
  else $error("%m: free count %0d but %0d cells in use", free_cells_o, used_count);
`endif

endmodule
