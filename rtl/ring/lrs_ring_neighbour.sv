// Neighbour sequences and drop-window waits of the two ring ports
//
// Each ring port keeps the topology-change sequence that its neighbour showed last, from the
// continuity frames, topology changes and test frames received on it. A role asks a port to wait
// when it opens the port's window for a sequence k, and the port then holds its window open until
// the value shown lies between k and our own sequence. A wait ends early when the port is
// Disabled or the engine stops, and a client's restart frame ends every wait.
module lrs_ring_neighbour
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            run_i,
    // our own topology-change sequence, a manager's own or a client's latest seen
    input  ring_seq_t                       own_seq_i,
    // The port is not Disabled.
    input  logic         [NumRingPorts-1:0] link_i,
    input  logic         [NumRingPorts-1:0] nbr_valid_i,
    input  ring_seq_t    [NumRingPorts-1:0] nbr_seq_i,
    input  logic                            rx_valid_i,
    input  logic                            rx_port_i,
    // Only the type and the two sequences of a received frame count here.
    // verilator lint_off UNUSEDSIGNAL
    input  ring_fields_t                    rx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            wait_clear_i,
    input  logic         [NumRingPorts-1:0] wait_start_i,
    input  ring_seq_t    [NumRingPorts-1:0] wait_seq_i,
    output logic         [NumRingPorts-1:0] window_wait_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef logic [NumRingPorts-1:0] ports_t;

  // sequences shown, registered as they arrive
  // A topology change shows its own sequence in bytes 16 and 17, a test frame the sender's in
  // bytes 18 and 19. The register stage only delays the end of a wait by a cycle.
  ports_t                       cont_valid_q;
  ring_seq_t [NumRingPorts-1:0] cont_seq_q;
  ports_t                       frame_valid_q;
  ring_seq_t                    frame_seq_q;
  logic                         frame_shows;

  assign frame_shows = rx_valid_i && (rx_i.kind == RING_TEST || rx_i.kind == RING_TOPO);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cont_valid_q  <= '0;
      cont_seq_q    <= '0;
      frame_valid_q <= '0;
      frame_seq_q   <= '0;
    end else begin
      cont_valid_q  <= nbr_valid_i;
      frame_valid_q <= frame_shows ? ports_t'(1 << rx_port_i) : '0;
      for (int p = 0; p < NumRingPorts; p++) begin
        if (nbr_valid_i[p]) begin
          cont_seq_q[p] <= nbr_seq_i[p];
        end
      end
      if (frame_shows) begin
        frame_seq_q <= (rx_i.kind == RING_TOPO) ? rx_i.seq : rx_i.topo_seq;
      end
    end
  end

  // last sequence shown per port
  // Every showing frame replaces the value, older or not, because a neighbour that took a
  // restarted manager's sequences shows older ones from then on. Two frames on one port end at
  // least a minimum frame apart, so the two sources never meet in one cycle in practice, and the
  // continuity frame is taken last if they do. Only the valid bits and the waits follow the run,
  // which keeps its load small because it lies on the worst path through the generator's take.
  ports_t                       shown_valid_q;
  ring_seq_t [NumRingPorts-1:0] shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_valid_q <= '0;
      shown_q       <= '0;
    end else begin
      for (int p = 0; p < NumRingPorts; p++) begin
        shown_valid_q[p] <= run_i && (shown_valid_q[p] || cont_valid_q[p] || frame_valid_q[p]);
        if (cont_valid_q[p]) begin
          shown_q[p] <= cont_seq_q[p];
        end else if (frame_valid_q[p]) begin
          shown_q[p] <= frame_seq_q;
        end
      end
    end
  end

  // waits
  // A wait ends once the value shown lies between its sequence and ours, both included. No
  // neighbour can rightly show one newer than ours, so a value left from before a manager's
  // restart keeps the wait. Two waits on one port merge into a wait for the newer sequence,
  // which covers both. A restart frame ends the waits before a new one starts from it.
  ports_t                       wait_q;
  ring_seq_t [NumRingPorts-1:0] wait_seq_q;
  ports_t                       shown_enough;
  ports_t                       wait_kept;

  for (genvar p = 0; p < NumRingPorts; p++) begin : g_port
    assign shown_enough[p] = shown_valid_q[p] && !seq_newer(wait_seq_q[p], shown_q[p])
        && !seq_newer(shown_q[p], own_seq_i);
    assign wait_kept[p] = wait_q[p] && !shown_enough[p] && !wait_clear_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[p]     <= 1'b0;
        wait_seq_q[p] <= '0;
      end else if (!run_i || !link_i[p]) begin
        wait_q[p] <= 1'b0;
      end else if (wait_start_i[p]) begin
        wait_q[p] <= 1'b1;
        if (!wait_kept[p] || seq_newer(wait_seq_i[p], wait_seq_q[p])) begin
          wait_seq_q[p] <= wait_seq_i[p];
        end
      end else begin
        wait_q[p] <= wait_kept[p];
      end
    end

    // checks
    `LRS_ASSERT(WaitOnlyWhileUp, window_wait_o[p] |-> link_i[p] && run_i, clk_i, rst_ni)
    `LRS_ASSERT(WaitEndsWhenDisabled, !link_i[p] || !run_i |=> !wait_q[p], clk_i, rst_ni)
    `LRS_ASSERT(WaitStarts,
                run_i && link_i[p] && wait_start_i[p] |=> wait_q[p] && !seq_newer(
                    $past(wait_seq_i[p]), wait_seq_q[p]
                ),
                clk_i, rst_ni)
    `LRS_ASSERT(WaitHeldUntilShown,
                run_i && link_i[p] && wait_q[p] && !shown_enough[p] && !wait_clear_i
                |=> wait_q[p] && !seq_newer(
                    $past(wait_seq_q[p]), wait_seq_q[p]
                ),
                clk_i, rst_ni)
    `LRS_ASSERT(WaitEndsWhenShown, wait_q[p] && shown_enough[p] && !wait_start_i[p] |=> !wait_q[p],
                clk_i, rst_ni)
    `LRS_ASSERT(ShownTakesLast,
                run_i && cont_valid_q[p] |=> !run_i || (shown_valid_q[p]
                && shown_q[p] == $past(cont_seq_q[p])),
                clk_i, rst_ni)
    `LRS_ASSERT(ShownTakesFrame,
                run_i && frame_valid_q[p] && !cont_valid_q[p] |=> !run_i || (shown_valid_q[p]
                && shown_q[p] == $past(frame_seq_q)),
                clk_i, rst_ni)
    `LRS_ASSERT(ShownKept,
                !cont_valid_q[p] && !frame_valid_q[p] |=> $stable(shown_q[p]),
                clk_i, rst_ni)
    `LRS_ASSERT(WaitEndsOnlyInRange,
                run_i && link_i[p] && wait_q[p] && !wait_clear_i && !wait_start_i[p]
                |=> wait_q[p] || $past(
                    shown_valid_q[p] && !seq_newer(wait_seq_q[p], shown_q[p])
                    && !seq_newer(shown_q[p], own_seq_i)
                ),
                clk_i, rst_ni)
    `LRS_ASSERT(ShownClearedWhileStopped, !run_i |=> !shown_valid_q[p], clk_i, rst_ni)
  end

  assign window_wait_o = run_i ? (wait_q & link_i) : '0;

  `LRS_ASSERT_KNOWN(WaitKnown, window_wait_o, clk_i, rst_ni)

endmodule
