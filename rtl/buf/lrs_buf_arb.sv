// Round-robin arbiter with a combinational choice
module lrs_buf_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         take_i,
    output logic         valid_o,
    output logic [N-1:0] choice_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  logic [IndexW-1:0] pointer_q;
  logic [IndexW-1:0] upper_index, lower_index, index;
  logic upper_found, lower_found;

  // search from the pointer, then wrap
  always_comb begin
    upper_found = 1'b0;
    lower_found = 1'b0;
    upper_index = '0;
    lower_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        lower_found = 1'b1;
        lower_index = IndexW'(i);
        if (IndexW'(i) >= pointer_q) begin
          upper_found = 1'b1;
          upper_index = IndexW'(i);
        end
      end
    end
  end

  assign valid_o = lower_found;
  assign index   = upper_found ? upper_index : lower_index;

  always_comb begin
    choice_o = '0;
    choice_o[index] = valid_o;
  end

  // The pointer moves past the winner only when the owner uses the choice, so a request that had
  // to wait keeps its turn.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && valid_o) begin
      pointer_q <= (int'(index) == N - 1) ? '0 : index + 1'b1;
    end
  end

  // checks
  `LRS_ASSERT(ChoiceIsRequested, (choice_o & ~req_i) == '0, clk_i, rst_ni)
  `LRS_ASSERT(ChoiceOneHot, $onehot0(choice_o), clk_i, rst_ni)
  `LRS_ASSERT(PointerInRange, int'(pointer_q) < N, clk_i, rst_ni)

endmodule
