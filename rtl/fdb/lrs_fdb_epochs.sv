// Per-port flush epochs and the all-dead state
//
// Every flush steps the epochs of the ports in its mask. For each port we count the retired
// epoch values that may still sit in the table: those retired before the scrub pass in
// progress started go when that pass ends, and the rest wait for the next pass. A flush that
// would step onto a value that can still be present puts the port in the all-dead state
// instead, which lasts until a complete pass that started after the port's latest flush.
module lrs_fdb_epochs
  import lrs_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         flush_valid_i,
    input  port_mask_t   flush_mask_i,
    input  logic         pass_start_i,
    input  logic         pass_end_i,
    output port_epochs_t epochs_o,
    output port_mask_t   dead_o,
    output logic         scrub_needed_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned OldW = EpochW + 1;

  // A port may have at most this many retired values in the table, which keeps the next
  // value free.
  localparam logic [OldW-1:0] MaxOld = OldW'((1 << EpochW) - 1);

  port_epochs_t epoch_q;
  port_mask_t dead_q, armed_q;
  logic [NumPorts-1:0][OldW-1:0] old_now_q, old_next_q;
  port_mask_t flush;
  port_mask_t outstanding;

  assign flush = flush_valid_i ? flush_mask_i : '0;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [OldW-1:0] old_total;

    assign old_total = old_now_q[p] + old_next_q[p];
    assign outstanding[p] = dead_q[p] || (old_total != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q[p] <= '0;
        dead_q[p] <= 1'b0;
        armed_q[p] <= 1'b0;
        old_now_q[p] <= '0;
        old_next_q[p] <= '0;
      end else begin
        // pass boundaries
        if (pass_start_i) begin
          old_now_q[p] <= old_next_q[p];
          old_next_q[p] <= '0;
          armed_q[p] <= dead_q[p];
        end
        if (pass_end_i) begin
          old_now_q[p] <= '0;
          if (dead_q[p] && armed_q[p]) begin
            dead_q[p] <= 1'b0;
            armed_q[p] <= 1'b0;
            old_next_q[p] <= '0;
          end
        end

        // flush
        // A flush in the cycle a pass starts is counted for the next pass, and one in the
        // cycle a pass ends keeps the port dead. Both are on the safe side.
        if (flush[p]) begin
          epoch_q[p] <= epoch_q[p] + 1'b1;
          armed_q[p] <= 1'b0;
          if (dead_q[p]) begin
            dead_q[p] <= 1'b1;
          end else if (old_total >= MaxOld) begin
            dead_q[p] <= 1'b1;
            old_next_q[p] <= '0;
          end else begin
            old_next_q[p] <= (pass_start_i ? '0 : old_next_q[p]) + 1'b1;
          end
        end
      end
    end

    `LRS_ASSERT(a_old_bounded, old_total <= MaxOld, clk_i, rst_ni)
  end

  assign epochs_o = epoch_q;
  assign dead_o = dead_q;
  assign scrub_needed_o = |outstanding;

  `LRS_ASSERT(a_pass_edges_apart, !(pass_start_i && pass_end_i), clk_i, rst_ni)

endmodule
