// Proof harness for the flush epochs and the all-dead state
//
// The table is cut down to one ghost entry of one port. The entry is written with the epoch that
// port had when the write's compare sampled it, and every scrub pass visits it once and removes
// it if it reads dead then. The visit never falls between the sample and the write of one update,
// because the table stalls a read of a set with an update in flight.
module lrs_fdb_epochs_fv
  import lrs_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input logic       clk_i,
    input logic       flush_valid_i,
    input port_mask_t flush_mask_i,
    input logic       start_i,
    input logic       end_i,
    input logic       visit_i,
    input logic       sample_i,
    input logic       write_i,
    input logic       remove_i
);

  // Every port has its own copy of the epoch logic, so one port stands for all of them.
  localparam port_id_t GhostPort = port_id_t'(Port);

  logic rst_n;
  logic init_q = 1'b1;

  port_epochs_t epochs;
  port_mask_t dead;
  logic scrub_needed;
  logic pass_start, pass_end;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // scrub passes
  // A pass starts, visits the ghost entry's set once and ends. Its length is left free.
  logic active_q, visited_q;
  logic visit;

  assign pass_start = start_i && !active_q;
  assign visit = visit_i && active_q && !visited_q;
  assign pass_end = end_i && active_q && visited_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      visited_q <= 1'b0;
    end else begin
      if (pass_start) begin
        active_q <= 1'b1;
      end
      if (visit) begin
        visited_q <= 1'b1;
      end
      if (pass_end) begin
        active_q  <= 1'b0;
        visited_q <= 1'b0;
      end
    end
  end

  lrs_fdb_epochs u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .flush_valid_i (flush_valid_i),
      .flush_mask_i  (flush_mask_i),
      .pass_start_i  (pass_start),
      .pass_end_i    (pass_end),
      .epochs_o      (epochs),
      .dead_o        (dead),
      .scrub_needed_o(scrub_needed)
  );

  // view of the ghost port
  logic   flushed_now;
  epoch_t epoch_now;
  logic   dead_now;

  assign flushed_now = flush_valid_i && flush_mask_i[GhostPort];
  assign epoch_now = epochs[GhostPort];
  assign dead_now = dead[GhostPort];

  // ghost entry
  // An update samples the epoch at its compare and writes it one or more cycles later. A flush
  // from the sample cycle on leaves the written entry stale.
  logic entry_valid_q, entry_stale_q;
  epoch_t entry_epoch_q;
  logic pending_q, pending_stale_q;
  epoch_t pending_epoch_q;
  logic sample, write, entry_live;

  assign sample = sample_i && !pending_q && !dead_now;
  assign write = write_i && pending_q;
  assign entry_live = entry_valid_q && entry_epoch_q == epoch_now && !dead_now;

  always_comb begin
    if (rst_n) begin
      assume (!(visit && (pending_q || sample)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      pending_stale_q <= 1'b0;
      pending_epoch_q <= '0;
      entry_valid_q <= 1'b0;
      entry_stale_q <= 1'b0;
      entry_epoch_q <= '0;
    end else begin
      if (sample) begin
        pending_q <= 1'b1;
        pending_epoch_q <= epoch_now;
        pending_stale_q <= flushed_now;
      end else if (pending_q && flushed_now) begin
        pending_stale_q <= 1'b1;
      end

      if (entry_valid_q && flushed_now) begin
        entry_stale_q <= 1'b1;
      end
      if (remove_i || (visit && !entry_live)) begin
        entry_valid_q <= 1'b0;
      end

      if (write) begin
        pending_q <= 1'b0;
        entry_valid_q <= 1'b1;
        entry_epoch_q <= pending_epoch_q;
        entry_stale_q <= pending_stale_q || flushed_now;
      end
    end
  end

  // all-dead state
  // A pass counts for the port when it started in a cycle without a flush of the port and none
  // came up to and including its last cycle.
  logic clean_start_q, clean_end_q, dead_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      clean_start_q <= 1'b0;
      clean_end_q <= 1'b0;
      dead_q <= 1'b0;
    end else begin
      if (flushed_now) begin
        clean_start_q <= 1'b0;
      end else if (pass_start) begin
        clean_start_q <= 1'b1;
      end
      clean_end_q <= pass_end && clean_start_q && !flushed_now;
      dead_q <= dead_now;
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      flush_stale_dead : assert (!(entry_valid_q && entry_stale_q && entry_live));
      dead_ends_after_pass : assert (!(dead_q && !dead_now) || clean_end_q);
      dead_wants_scrub : assert (!dead_now || scrub_needed);
    end
  end

  // Strengthening invariants
  //
  // A stale entry, or a stale update still to be written, holds a retired epoch of the port that
  // the retired counts still cover: d = epoch - entry epoch is between 1 and the total, and an
  // entry retired before the pass in progress started has not been visited by it yet.
  localparam int unsigned OldW = EpochW + 1;

  logic [OldW-1:0] old_now, old_next;
  logic [OldW:0] old_total;
  epoch_t entry_age, pending_age;
  logic armed, lemma_bad;

  assign old_now = u_dut.old_now_q[GhostPort];
  assign old_next = u_dut.old_next_q[GhostPort];
  assign old_total = (OldW + 1)'(old_now) + (OldW + 1)'(old_next);
  assign armed = u_dut.armed_q[GhostPort];
  assign entry_age = epoch_now - entry_epoch_q;
  assign pending_age = epoch_now - pending_epoch_q;

  function automatic logic covered(epoch_t age);
    return age != '0 && (OldW + 1)'(age) <= old_total
        && (OldW'(age) <= old_next || (active_q && !visited_q));
  endfunction

  always_comb begin
    lemma_bad = 1'b0;
    lemma_bad |= old_total > (OldW + 1)'((1 << EpochW) - 1);
    lemma_bad |= !active_q && (old_now != '0 || visited_q);
    lemma_bad |= dead_now && old_next != '0;
    lemma_bad |= armed && !(dead_now && active_q && clean_start_q);
    lemma_bad |= entry_valid_q && !entry_stale_q && (entry_age != '0 || dead_now);
    lemma_bad |= pending_q && !pending_stale_q && (pending_age != '0 || dead_now);
    lemma_bad |= entry_valid_q && entry_stale_q && !dead_now && !covered(entry_age);
    lemma_bad |= pending_q && pending_stale_q && !dead_now && !covered(pending_age);
    lemma_bad |= armed && visited_q && (pending_q || (entry_valid_q && entry_stale_q));
  end

  always_comb begin
    if (rst_n) begin
      lemma_epochs : assert (!lemma_bad);
    end
  end

endmodule
