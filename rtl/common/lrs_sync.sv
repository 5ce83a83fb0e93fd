// Multi-flop synchronizer
module lrs_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] stage_q;

`ifdef LRS_SYNC_JITTER
  // Simulation only: each bit that changed in the second half of the last cycle settles to its
  // value before or after that change at random, as a metastable first stage can. A Gray step then
  // lands a cycle late, and a bus that jumps arrives as a mix of old and new bits.
  logic [Width-1:0] d_before, d_last;
  realtime changed_at, sampled_at;

  initial begin
    d_before = ResetValue;
    d_last = ResetValue;
    changed_at = 0;
    sampled_at = 0;
  end

  always @(d_i) begin
    d_before = d_last;
    d_last = d_i;
    changed_at = $realtime;
  end

  always @(posedge clk_i) begin
    sampled_at <= $realtime;
  end

  function automatic logic [Width-1:0] settle(logic [Width-1:0] d);
    logic [Width-1:0] value;
    value = d;
    if (changed_at > sampled_at + ($realtime - sampled_at) / 2) begin
      for (int unsigned i = 0; i < Width; i++) begin
        if ($urandom_range(1) == 0) value[i] = d_before[i];
      end
    end
    return value;
  endfunction
`else
  function automatic logic [Width-1:0] settle(logic [Width-1:0] d);
    return d;
  endfunction
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q[0] <= settle(d_i);
      for (int unsigned i = 1; i < Stages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

  if (Stages < 2) begin : gen_stages_check
    $error("lrs_sync needs at least two stages");
  end

endmodule
