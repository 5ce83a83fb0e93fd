// Flush properties of the forwarding database for simulation, bound into lrs_fdb
//
// A shadow of the table follows every write back. An entry goes stale at a flush of its port, or
// when it is written with an epoch sampled before a flush of its port. A lookup compared 16 or
// more cycles after that flush must read the entry dead. The all-dead state of a port must end
// only at the end of a scrub pass that started after the port's latest flush, and it must keep
// the scrub running.
`ifndef SYNTHESIS
module lrs_fdb_flush_props
  import lrs_pkg::*;
#(
    parameter int unsigned Bound = 16
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     flush_valid_i,
    input port_mask_t               flush_mask_i,
    input logic                     init_busy,
    input logic                     s2_valid_q,
    input logic                     s2_lookup,
    input logic                     s2_uses_snapshot,
    input logic                     s2_takes_snapshot,
    input fdb_set_t                 s2_set,
    input logic       [FdbWays-1:0] live,
    input logic       [FdbWays-1:0] s3_we_q,
    input fdb_set_t                 s3_set_q,
    input fdb_entry_t [FdbWays-1:0] s3_wdata_q,
    input port_mask_t               dead,
    input logic                     pass_start,
    input logic                     pass_end,
    input logic                     scrub_needed
);

  // verilator lint_off SYNCASYNCNET

  longint cycle_q;
  longint last_flush_q[NumPorts];
  longint snap_cycle_q, write_sample_q;
  fdb_entry_t shadow_q[FdbSets][FdbWays];
  logic stale_q[FdbSets][FdbWays];
  longint stale_cycle_q[FdbSets][FdbWays];
  logic stale_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      snap_cycle_q <= 0;
      write_sample_q <= 0;
      foreach (last_flush_q[p]) last_flush_q[p] <= -1;
      foreach (shadow_q[s, w]) begin
        shadow_q[s][w] <= '0;
        stale_q[s][w]  <= 1'b0;
      end
    end else begin
      cycle_q <= cycle_q + 1;

      // the cycle whose epochs the write back in the next cycle carries
      if (s2_valid_q && s2_takes_snapshot) begin
        snap_cycle_q <= cycle_q;
      end
      write_sample_q <= s2_uses_snapshot ? snap_cycle_q : cycle_q;

      if (flush_valid_i) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (flush_mask_i[p]) begin
            last_flush_q[p] <= cycle_q;
          end
        end
        foreach (shadow_q[s, w]) begin
          if (shadow_q[s][w].valid && !shadow_q[s][w].is_static && !stale_q[s][w]
              && flush_mask_i[shadow_q[s][w].port]) begin
            stale_q[s][w] <= 1'b1;
            stale_cycle_q[s][w] <= cycle_q;
          end
        end
      end

      // A flush in the write cycle itself also leaves the new entry stale.
      for (int w = 0; w < FdbWays; w++) begin
        if (!init_busy && s3_we_q[w]) begin
          automatic fdb_entry_t entry = s3_wdata_q[w];
          automatic longint flushed = last_flush_q[entry.port];
          if (flush_valid_i && flush_mask_i[entry.port]) begin
            flushed = cycle_q;
          end
          shadow_q[s3_set_q][w] <= entry;
          stale_q[s3_set_q][w] <= entry.valid && !entry.is_static && flushed >= write_sample_q;
          stale_cycle_q[s3_set_q][w] <= flushed;
        end
      end
    end
  end

  always_comb begin
    stale_read = 1'b0;
    if (s2_valid_q && s2_lookup && !s2_uses_snapshot) begin
      for (int w = 0; w < FdbWays; w++) begin
        if (live[w] && stale_q[s2_set][w] && cycle_q - stale_cycle_q[s2_set][w] >= Bound) begin
          stale_read = 1'b1;
        end
      end
    end
  end

  a_flush_stale_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_read)
  else $error("%m: lookup reads an entry live %0d cycles after a flush of its port", Bound);

  // all-dead state
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic clean_start_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        clean_start_q <= 1'b0;
      end else if (flush_valid_i && flush_mask_i[p]) begin
        clean_start_q <= 1'b0;
      end else if (pass_start) begin
        clean_start_q <= 1'b1;
      end
    end

    a_dead_ends_after_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        dead[p]
    ) |-> $past(
        pass_end && clean_start_q && !(flush_valid_i && flush_mask_i[p])
    ))
    else $error("%m: port %0d left the all-dead state without a clean scrub pass", p);

    a_dead_wants_scrub :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dead[p] |-> scrub_needed)
    else $error("%m: port %0d is all-dead with no scrub wanted", p);
  end

endmodule
`endif
