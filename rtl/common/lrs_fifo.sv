// Synchronous flop FIFO
module lrs_fifo #(
    parameter  int unsigned Width  = 32,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CountW-1:0] count_q, count_d;
  logic in_ready_q;
  logic push, pop;

  // Ready is a flop that resets low, so nothing is taken before the first cycle out of reset.
  assign in_ready_o = in_ready_q;
  assign out_valid_o = (count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // read mux, no index past the last entry when Depth is not a power of two
  always_comb begin
    out_data_o = mem_q[0];
    for (int unsigned i = 1; i < Depth; i++) begin
      if (rd_ptr_q == PtrW'(i)) begin
        out_data_o = mem_q[i];
      end
    end
  end

  assign count_o = count_q;

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_d;
      in_ready_q <= (count_d != FullCount);
    end
  end

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // checks
  `LRS_ASSERT(NoPushWhenFull, count_q == FullCount |-> !in_ready_o, clk_i, rst_ni)
  `LRS_ASSERT(OutHeldUntilPopped,
              out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o), clk_i, rst_ni)
  if ((1 << CountW) - 1 != Depth) begin : gen_count_check
    `LRS_ASSERT(CountInRange, count_q <= FullCount, clk_i, rst_ni)
  end
`ifndef SYNTHESIS
  int unsigned pointer_distance;
  assign pointer_distance = (Depth + int'(wr_ptr_q) - int'(rd_ptr_q)) % Depth;
`endif

  `LRS_ASSERT(CountTracksHandshakes, count_q == $past(count_q + CountW'(push) - CountW'(pop)),
              clk_i, rst_ni)
  `LRS_ASSERT(PointersMatchCount, count_q == FullCount || 32'(count_q) == pointer_distance, clk_i,
              rst_ni)
  `LRS_ASSERT(DataKnownWhenValid, out_valid_o |-> !$isunknown(out_data_o), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(HandshakeKnown, {in_valid_i, out_ready_i}, clk_i, rst_ni)

endmodule
