// Queue manager core: cell allocation, next-cell links, frame descriptors and release
//
// A cell is free when it has never been handed out since reset (index at or above fresh_q), when
// it sits in the prefetch FIFO, or when it is on the free list that runs through the next-cell
// RAM from list_head_q to list_tail_q. Writers take cells from the prefetch FIFO, which refills
// from the never-used range first and then from the list head. A frame's descriptor holds its
// tail, cell count and reference count, and every release decrements the count. The release that
// brings it to zero splices the whole chain onto the list tail in one link write.
module lrs_qm
  import lrs_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [NumSources-1:0] alloc_req_i,
    input  logic        [NumSources-1:0] alloc_ring_i,
    output logic        [NumSources-1:0] alloc_gnt_o,
    output logic        [NumSources-1:0] alloc_fail_o,
    output cell_t                        alloc_cell_o,
    input  logic        [NumSources-1:0] link_req_i,
    input  cell_t       [NumSources-1:0] link_cell_i,
    input  cell_t       [NumSources-1:0] link_next_i,
    output logic        [NumSources-1:0] link_gnt_o,
    input  logic        [  NumPorts-1:0] walk_req_i,
    input  cell_t       [  NumPorts-1:0] walk_cell_i,
    output logic        [  NumPorts-1:0] walk_gnt_o,
    output logic        [  NumPorts-1:0] walk_rvalid_o,
    output cell_t                        walk_next_o,
    input  logic                         enq_valid_i,
    output logic                         enq_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the chain and the mask are used here, the rest goes to the egress queues.
    input  enq_t                         enq_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [  NumPorts-1:0] rel_req_i,
    input  cell_t       [  NumPorts-1:0] rel_head_i,
    output logic        [  NumPorts-1:0] rel_gnt_o,
    output cell_count_t                  free_cells_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned SpliceDepth = 4;
  localparam int unsigned RefW = $clog2(NumPorts + 1);
  localparam int unsigned RamLatency = 2;

  // next-cell RAM requesters
  localparam int unsigned NextRefill = 0;
  localparam int unsigned NextLink0 = 1;
  localparam int unsigned NextWalk0 = NextLink0 + NumSources;
  localparam int unsigned NextSplice = NextWalk0 + NumPorts;
  localparam int unsigned NumNextReq = NextSplice + 1;

  typedef logic [RefW-1:0] refs_t;

  typedef struct packed {
    frame_cells_t ncells;
    cell_t        tail;
    refs_t        refs;
  } desc_t;

  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t ncells;
  } chain_t;

  localparam int unsigned DescW = $bits(desc_t);
  localparam int unsigned ChainW = $bits(chain_t);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned SpliceCountW = $clog2(SpliceDepth + 1);

  logic running_q;

  // free list state
  cell_count_t fresh_q;
  cell_t list_head_q, list_tail_q;
  cell_count_t list_len_q, list_len_mid;
  logic head_pending_q;

  // prefetch FIFO
  logic prefetch_push, prefetch_room, prefetch_valid, prefetch_pop;
  cell_t prefetch_in;
  logic [PrefetchCountW-1:0] prefetch_count;

  // refill
  logic refill_fresh, refill_single, refill_read_req, refill_read;

  // splices
  logic splice_push, splice_valid, splice_done, splice_needs_ram;
  // verilator lint_off UNUSEDSIGNAL
  // The FIFO's ready only feeds an assertion, because room is counted ahead.
  logic splice_ready;
  // verilator lint_on UNUSEDSIGNAL
  chain_t splice_in, splice_chain;
  logic [SpliceCountW-1:0] splice_count;
  int splice_room;

  // next-cell RAM port
  logic [NumNextReq-1:0] next_req, next_choice;
  logic next_valid;
  logic next_ram_req, next_ram_we;
  cell_t next_ram_addr, next_ram_wdata, next_ram_rdata;
  logic [RamLatency-1:0] next_read_q;
  logic [RamLatency-1:0][NumNextReq-1:0] next_read_id_q;
  logic next_return;
  logic [NumNextReq-1:0] next_return_id;

  // allocation
  logic alloc_valid, alloc_allowed, alloc_take;
  logic [NumSources-1:0] alloc_choice;

  // descriptors and release
  logic enq_fire, enq_write, enq_free;
  refs_t enq_refs;
  logic rel_valid, rel_take, rel_first_q;
  logic [NumPorts-1:0] rel_choice;
  cell_t rel_head;
  logic r1_valid_q, r2_valid_q;
  cell_t r1_head_q, r2_head_q;
  desc_t r2_desc;
  refs_t r2_refs;
  logic  wb_prev_valid_q;
  cell_t wb_prev_head_q;
  desc_t wb_prev_desc_q;
  logic desc_ram_req, desc_ram_we;
  cell_t desc_ram_addr;
  desc_t desc_ram_wdata, desc_ram_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign free_cells_o = cell_count_t'(NumCells) - fresh_q + list_len_q
      + cell_count_t'(prefetch_count);

  // Refill
  //
  // The never-used range needs no RAM read, so it goes first. Taking the list head needs the
  // head's link to find the new head, so only one such read is in flight at a time. A list of one
  // cell is emptied without a read.
  assign refill_fresh = prefetch_room && (fresh_q != cell_count_t'(NumCells));
  assign refill_single = prefetch_room && !refill_fresh && !head_pending_q
      && (list_len_q == cell_count_t'(1));
  assign refill_read_req = prefetch_room && !refill_fresh && !head_pending_q
      && (list_len_q > cell_count_t'(1));
  assign refill_read = next_choice[NextRefill];

  assign prefetch_push = refill_fresh || refill_single || refill_read;
  assign prefetch_in = refill_fresh ? fresh_q[CellW-1:0] : list_head_q;

  lrs_fifo #(
      .Width(CellW),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prefetch_push),
      .in_ready_o (prefetch_room),
      .in_data_i  (prefetch_in),
      .out_valid_o(prefetch_valid),
      .out_ready_i(prefetch_pop),
      .out_data_o (alloc_cell_o),
      .count_o    (prefetch_count)
  );

  // Allocation
  //
  // A data request needs more than ReserveCells free, a ring-control request any free cell. When
  // the count allows a grant but the prefetch FIFO is empty for a moment, the winner waits and
  // keeps its turn.
  lrs_buf_arb #(
      .N(NumSources)
  ) u_alloc_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (alloc_req_i),
      .take_i  (alloc_take),
      .valid_o (alloc_valid),
      .choice_o(alloc_choice)
  );

  assign alloc_allowed = |(alloc_ring_i & alloc_choice) ? (free_cells_o != '0)
      : (free_cells_o > cell_count_t'(ReserveCells));
  assign alloc_take = alloc_valid && running_q && (!alloc_allowed || prefetch_valid);
  assign prefetch_pop = alloc_take && alloc_allowed;
  assign alloc_gnt_o = prefetch_pop ? alloc_choice : '0;
  assign alloc_fail_o = (alloc_take && !alloc_allowed) ? alloc_choice : '0;

  // Splice FIFO
  //
  // Chains wait here for a link write. Room is counted for the releases still in the pipeline,
  // each of which can push one chain when its count reaches zero.
  lrs_fifo #(
      .Width(ChainW),
      .Depth(SpliceDepth)
  ) u_splice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (splice_push),
      .in_ready_o (splice_ready),
      .in_data_i  (splice_in),
      .out_valid_o(splice_valid),
      .out_ready_i(splice_done),
      .out_data_o (splice_chain),
      .count_o    (splice_count)
  );

  assign splice_room = int'(SpliceDepth) - int'(splice_count) - int'(r1_valid_q) - int'(r2_valid_q);

  // A single-cell list emptied this cycle leaves the splice with an empty list, which takes no
  // link write.
  assign list_len_mid = list_len_q - cell_count_t'(refill_single);
  assign splice_needs_ram = (list_len_mid != '0);
  assign splice_done = splice_valid && (!splice_needs_ram || next_choice[NextSplice]);

  // Next-cell RAM arbitration
  //
  // Flat round robin over the refill read, the six link writes, the five walk reads and the
  // splice write, so a waiting requester is served within NumNextReq cycles.
  always_comb begin
    next_req = '0;
    next_req[NextRefill] = refill_read_req;
    for (int unsigned s = 0; s < NumSources; s++) begin
      next_req[NextLink0+s] = link_req_i[s];
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      next_req[NextWalk0+p] = walk_req_i[p];
    end
    next_req[NextSplice] = splice_valid && splice_needs_ram;
  end

  lrs_buf_arb #(
      .N(NumNextReq)
  ) u_next_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (next_req),
      .take_i  (1'b1),
      .valid_o (next_valid),
      .choice_o(next_choice)
  );

  always_comb begin
    for (int unsigned s = 0; s < NumSources; s++) begin
      link_gnt_o[s] = next_choice[NextLink0+s];
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      walk_gnt_o[p] = next_choice[NextWalk0+p];
    end
  end

  // RAM port mux, one-hot from the arbiter
  always_comb begin
    next_ram_req = next_valid;
    next_ram_we = 1'b0;
    next_ram_addr = '0;
    next_ram_wdata = '0;
    if (next_choice[NextRefill]) begin
      next_ram_addr = list_head_q;
    end
    for (int unsigned s = 0; s < NumSources; s++) begin
      if (next_choice[NextLink0+s]) begin
        next_ram_we = 1'b1;
        next_ram_addr |= link_cell_i[s];
        next_ram_wdata |= link_next_i[s];
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (next_choice[NextWalk0+p]) begin
        next_ram_addr |= walk_cell_i[p];
      end
    end
    if (next_choice[NextSplice]) begin
      next_ram_we = 1'b1;
      next_ram_addr |= list_tail_q;
      next_ram_wdata |= splice_chain.head;
    end
  end

  lrs_ram_sp #(
      .Depth(NumCells),
      .Width(CellW)
  ) u_next_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (next_ram_req),
      .we_i   (next_ram_we),
      .addr_i (next_ram_addr),
      .wdata_i(next_ram_wdata),
      .rdata_o(next_ram_rdata)
  );

  // read return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_read_q <= '0;
      next_read_id_q <= '0;
    end else begin
      next_read_q <= {next_read_q[RamLatency-2:0], next_ram_req && !next_ram_we};
      next_read_id_q <= {next_read_id_q[RamLatency-2:0], next_choice};
    end
  end

  assign next_return = next_read_q[RamLatency-1];
  assign next_return_id = next_read_id_q[RamLatency-1];
  assign walk_next_o = next_ram_rdata;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      walk_rvalid_o[p] = next_return && next_return_id[NextWalk0+p];
    end
  end

  // Free list update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      list_head_q <= '0;
      list_tail_q <= '0;
      list_len_q <= '0;
      head_pending_q <= 1'b0;
    end else begin
      if (refill_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end

      if (refill_read) begin
        head_pending_q <= 1'b1;
      end else if (next_return && next_return_id[NextRefill]) begin
        head_pending_q <= 1'b0;
        list_head_q <= next_ram_rdata;
      end

      if (splice_done) begin
        list_len_q  <= list_len_mid + cell_count_t'(splice_chain.ncells);
        list_tail_q <= splice_chain.tail;
        if (!splice_needs_ram) begin
          list_head_q <= splice_chain.head;
        end
      end else begin
        list_len_q <= list_len_q - cell_count_t'(refill_single || refill_read);
      end
    end
  end

  // Descriptor port
  //
  // One access per cycle, in this order: the write-back of the release read two cycles ago, an
  // enqueue write, a new release read. The enqueue write lands in the enqueue cycle, so a release
  // of the same frame can be taken from the next cycle on. A release that lost a cycle to an
  // enqueue holds off the next enqueue for one cycle, to avoid starving releases.
  always_comb begin
    enq_refs = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      enq_refs += refs_t'(enq_i.mask[p]);
    end
  end

  assign enq_ready_o = running_q && !r2_valid_q && !rel_first_q && (splice_room >= 1);
  assign enq_fire = enq_valid_i && enq_ready_o;
  assign enq_write = enq_fire && (enq_refs != '0);
  assign enq_free = enq_fire && (enq_refs == '0) && (enq_i.ncells != '0);

  lrs_buf_arb #(
      .N(NumPorts)
  ) u_rel_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (rel_req_i),
      .take_i  (rel_take),
      .valid_o (rel_valid),
      .choice_o(rel_choice)
  );

  always_comb begin
    rel_head = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rel_choice[p]) begin
        rel_head |= rel_head_i[p];
      end
    end
  end

  assign rel_take = rel_valid && running_q && !r2_valid_q && !enq_fire && (splice_room >= 1);
  assign rel_gnt_o = rel_take ? rel_choice : '0;

  // The write-back one cycle earlier is the only write this read did not see.
  assign r2_desc = (wb_prev_valid_q && wb_prev_head_q == r2_head_q) ? wb_prev_desc_q
      : desc_ram_rdata;
  assign r2_refs = r2_desc.refs - 1'b1;

  always_comb begin
    desc_ram_req = r2_valid_q || enq_write || rel_take;
    desc_ram_we = r2_valid_q || enq_write;
    desc_ram_addr = rel_head;
    desc_ram_wdata = '{ncells: enq_i.ncells, tail: enq_i.tail, refs: enq_refs};
    if (r2_valid_q) begin
      desc_ram_addr  = r2_head_q;
      desc_ram_wdata = '{ncells: r2_desc.ncells, tail: r2_desc.tail, refs: r2_refs};
    end else if (enq_write) begin
      desc_ram_addr = enq_i.head;
    end
  end

  lrs_ram_sp #(
      .Depth(NumCells),
      .Width(DescW)
  ) u_desc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (desc_ram_req),
      .we_i   (desc_ram_we),
      .addr_i (desc_ram_addr),
      .wdata_i(desc_ram_wdata),
      .rdata_o(desc_ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r2_valid_q <= 1'b0;
      r1_head_q <= '0;
      r2_head_q <= '0;
      wb_prev_valid_q <= 1'b0;
      wb_prev_head_q <= '0;
      wb_prev_desc_q <= '0;
      rel_first_q <= 1'b0;
    end else begin
      r1_valid_q <= rel_take;
      r1_head_q <= rel_head;
      r2_valid_q <= r1_valid_q;
      r2_head_q <= r1_head_q;
      wb_prev_valid_q <= r2_valid_q;
      wb_prev_head_q <= r2_head_q;
      wb_prev_desc_q <= desc_ram_wdata;
      if (rel_take) begin
        rel_first_q <= 1'b0;
      end else if (rel_valid && enq_fire) begin
        rel_first_q <= 1'b1;
      end
    end
  end

  // splices from a release reaching zero or an enqueue with no destination
  assign splice_push = (r2_valid_q && r2_refs == '0) || enq_free;
  assign splice_in = r2_valid_q ?
      '{head: r2_head_q, tail: r2_desc.tail, ncells: r2_desc.ncells}
      : '{head: enq_i.head, tail: enq_i.tail, ncells: enq_i.ncells};

  // checks
  `LRS_ASSERT(AllocOneHot, $onehot0(alloc_gnt_o | alloc_fail_o), clk_i, rst_ni)
  `LRS_ASSERT(AllocAnswersRequest, ((alloc_gnt_o | alloc_fail_o) & ~alloc_req_i) == '0, clk_i,
              rst_ni)
  `LRS_ASSERT(AllocRequestHeld, (alloc_req_i & ~alloc_gnt_o & ~alloc_fail_o) != '0 |=> ($past
                                (alloc_req_i & ~alloc_gnt_o & ~alloc_fail_o) & ~alloc_req_i) == '0,
              clk_i, rst_ni)
  `LRS_ASSERT(FreeCountInRange, free_cells_o <= cell_count_t'(NumCells), clk_i, rst_ni)
  `LRS_ASSERT(ListNotEmptyWhilePending, head_pending_q |-> list_len_q != '0, clk_i, rst_ni)
  `LRS_ASSERT(FailOnlyWhenShort,
              alloc_fail_o != '0 |-> free_cells_o <= cell_count_t'(ReserveCells), clk_i, rst_ni)
  `LRS_ASSERT(SpliceNoOverflow, splice_push |-> splice_ready, clk_i, rst_ni)
  `LRS_ASSERT(ReleaseHasReference, r2_valid_q |-> r2_desc.refs != '0, clk_i, rst_ni)
  `LRS_ASSERT(EnqueueHasCells, enq_valid_i && enq_i.mask != '0 |-> enq_i.ncells != '0, clk_i,
              rst_ni)
  `LRS_ASSERT(NextReadReturnsOnTime, next_return |-> $past(next_ram_req && !next_ram_we, RamLatency
                                                              ), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(AllocCellKnown, prefetch_valid ? alloc_cell_o : '0, clk_i, rst_ni)

  // A frame is released only by destinations that got it at enqueue, never in the enqueue cycle.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_release_checks
    `LRS_ASSERT(ReleaseAfterEnqueue, enq_write && rel_req_i[p] |-> rel_head_i[p] != enq_i.head,
                clk_i, rst_ni)
    `LRS_ASSERT(ReleaseHeld,
                rel_req_i[p] && !rel_gnt_o[p] |=> rel_req_i[p] && $stable(rel_head_i[p]), clk_i,
                rst_ni)
    `LRS_ASSERT(WalkHeld,
                walk_req_i[p] && !walk_gnt_o[p] |=> walk_req_i[p] && $stable(walk_cell_i[p]), clk_i,
                rst_ni)
  end

  for (genvar s = 0; s < NumSources; s++) begin : gen_link_checks
    `LRS_ASSERT(LinkHeld,
                link_req_i[s] && !link_gnt_o[s] |=> link_req_i[s] && $stable(
                    link_cell_i[s]
                ) && $stable(
                    link_next_i[s]
                ),
                clk_i, rst_ni)
  end

`ifndef SYNTHESIS
  // A waiting enqueue may lose destinations to a flush, and nothing else may change.
  enq_t enq_fixed;

  always_comb begin
    enq_fixed = enq_i;
    enq_fixed.mask = '0;
  end

  `LRS_ASSERT(EnqueueHeld, enq_valid_i && !enq_ready_o |=> enq_valid_i && $stable(enq_fixed),
              clk_i, rst_ni)
  `LRS_ASSERT(EnqueueMaskOnlyFalls, enq_valid_i && !enq_ready_o |=> (enq_i.mask & ~$past
                                    (enq_i.mask)) == '0, clk_i, rst_ni)

  // Count the cycles each next-cell RAM requester has waited with its request up.
  localparam int unsigned WaitW = $clog2(NumNextReq) + 1;

  logic [NumNextReq-1:0][WaitW-1:0] next_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumNextReq; r++) begin
        next_wait_q[r] <= (next_req[r] && !next_choice[r]) ? next_wait_q[r] + 1'b1 : '0;
      end
    end
  end

  for (genvar r = 0; r < NumNextReq; r++) begin : gen_next_checks
    `LRS_ASSERT(NextServedInTurn, next_wait_q[r] < WaitW'(NumNextReq), clk_i, rst_ni)
  end

  lrs_qm_owner u_owner (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_gnt_i    (alloc_gnt_o != '0),
      .alloc_cell_i   (alloc_cell_o),
      .prefetch_push_i(prefetch_push),
      .prefetch_cell_i(prefetch_in),
      .fresh_i        (fresh_q),
      .list_head_i    (list_head_q),
      .list_len_i     (list_len_q),
      .head_pending_i (head_pending_q),
      .next_we_i      (next_ram_req && next_ram_we),
      .next_addr_i    (next_ram_addr),
      .next_wdata_i   (next_ram_wdata),
      .enq_fire_i     (enq_fire),
      .enq_head_i     (enq_i.head),
      .enq_tail_i     (enq_i.tail),
      .enq_ncells_i   (enq_i.ncells),
      .enq_mask_i     (enq_i.mask),
      .rel_gnt_i      (rel_gnt_o != '0),
      .rel_head_i     (rel_head),
      .splice_done_i  (splice_done),
      .splice_head_i  (splice_chain.head),
      .splice_tail_i  (splice_chain.tail),
      .splice_ncells_i(splice_chain.ncells),
      .free_cells_i   (free_cells_o)
  );
`endif

endmodule
