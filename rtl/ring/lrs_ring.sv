// Ring engine
//
// The engine runs as manager or client, as the role bit selects, and the other role is held in
// its reset state. The outputs of the active role are passed on unchanged. An enabled manager
// starts only once the ring has been quiet for the restart hold since the last disable or core
// reset, and until then the engine shows the disabled status with the hold bit and blocks both
// ring ports. Every flush also asks both ring ports for a continuity frame that shows our
// sequence, and each port's drop window waits for its neighbour to show the sequences it was
// opened for.
module lrs_ring
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ring_cfg_t                       cfg_i,
    input  logic                            tick_us_i,
    input  logic         [            31:0] time_i,
    input  logic         [NumRingPorts-1:0] link_i,
    // A frame is arriving on the port, or its link returns in this cycle.
    input  logic         [NumRingPorts-1:0] rx_busy_i,
    input  logic                            rx_valid_i,
    input  port_id_t                        rx_port_i,
    input  ring_fields_t                    rx_i,
    input  logic         [            31:0] rx_tstamp_i,
    output logic                            tx_valid_o,
    input  logic                            tx_ready_i,
    output ring_tx_req_t                    tx_o,
    output port_state_e  [NumRingPorts-1:0] state_o,
    output logic                            flush_o,
    output logic         [NumRingPorts-1:0] window_open_o,
    output logic         [NumRingPorts-1:0] window_wait_o,
    output ring_seq_t                       topo_seq_o,
    output logic         [NumRingPorts-1:0] echo_o,
    input  logic         [NumRingPorts-1:0] nbr_valid_i,
    input  ring_seq_t    [NumRingPorts-1:0] nbr_seq_i,
    output ring_status_t                    status_o,
    output ring_events_t                    events_o,
    output ring_irq_t                       irq_o,
    output logic                            run_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  typedef logic [NumRingPorts-1:0] ports_t;

  // The engine times everything in ticks and takes times only from the frames.
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] unused_time;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_time = time_i;

  // Each role registers the frames it receives, so only the origin check is shared here.
  logic rx_own;
  assign rx_own = (rx_i.origin == cfg_i.station);

  // quiet time since the last disable or core reset
  // The compare with the hold is registered, because the enable it gates fans out over the whole
  // manager. The hold is compared in every cycle, and once the engine runs it no longer matters.
  logic                 enable_q;
  logic                 disable_edge;
  logic [RingHoldW-1:0] quiet_q;
  logic                 quiet_done_q;
  logic                 running_q;

  assign disable_edge = enable_q && !cfg_i.enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      quiet_q      <= '0;
      quiet_done_q <= 1'b0;
    end else begin
      enable_q     <= cfg_i.enable;
      quiet_done_q <= !disable_edge && (quiet_q >= cfg_i.hold_us);
      if (disable_edge) begin
        quiet_q <= '0;
      end else if (tick_us_i && quiet_q != '1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // roles
  logic manager_enable;
  logic client_enable;
  logic holding;

  assign manager_enable = cfg_i.enable && cfg_i.manager && (running_q || quiet_done_q);
  assign client_enable = cfg_i.enable && !cfg_i.manager;
  assign holding = cfg_i.enable && cfg_i.manager && !manager_enable;

  assign run_o = manager_enable || client_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= manager_enable || client_enable;
    end
  end

  logic                            mgr_tx_valid;
  ring_tx_req_t                    mgr_tx;
  port_state_e  [NumRingPorts-1:0] mgr_state;
  logic                            mgr_flush;
  ports_t                          mgr_window;
  ports_t                          mgr_wait_start;
  ring_seq_t    [NumRingPorts-1:0] mgr_wait_seq;
  ring_status_t                    mgr_status;
  ring_events_t                    mgr_events;
  ring_irq_t                       mgr_irq;

  logic                            client_tx_valid;
  ring_tx_req_t                    client_tx;
  port_state_e  [NumRingPorts-1:0] client_state;
  logic                            client_flush;
  ports_t                          client_window;
  ports_t                          client_wait_start;
  ring_seq_t    [NumRingPorts-1:0] client_wait_seq;
  logic                            client_wait_clear;
  ring_status_t                    client_status;
  ring_events_t                    client_events;
  ring_irq_t                       client_irq;

  lrs_ring_mgr u_mgr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (manager_enable),
      .cfg_i        (cfg_i),
      .tick_us_i    (tick_us_i),
      .link_i       (link_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i[0]),
      .rx_own_i     (rx_own),
      .rx_i         (rx_i),
      .rx_tstamp_i  (rx_tstamp_i),
      .tx_valid_o   (mgr_tx_valid),
      .tx_ready_i   (tx_ready_i),
      .tx_o         (mgr_tx),
      .state_o      (mgr_state),
      .flush_o      (mgr_flush),
      .window_open_o(mgr_window),
      .wait_start_o (mgr_wait_start),
      .wait_seq_o   (mgr_wait_seq),
      .status_o     (mgr_status),
      .events_o     (mgr_events),
      .irq_o        (mgr_irq)
  );

  lrs_ring_client u_client (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (client_enable),
      .cfg_i        (cfg_i),
      .tick_us_i    (tick_us_i),
      .link_i       (link_i),
      .rx_busy_i    (rx_busy_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i[0]),
      .rx_own_i     (rx_own),
      .rx_i         (rx_i),
      .tx_valid_o   (client_tx_valid),
      .tx_ready_i   (tx_ready_i),
      .tx_o         (client_tx),
      .state_o      (client_state),
      .flush_o      (client_flush),
      .window_open_o(client_window),
      .wait_start_o (client_wait_start),
      .wait_seq_o   (client_wait_seq),
      .wait_clear_o (client_wait_clear),
      .status_o     (client_status),
      .events_o     (client_events),
      .irq_o        (client_irq)
  );

  // The idle role holds its reset state, so its pulses and requests are all low. A request still
  // waiting when the engine is disabled is withdrawn in that cycle, so it is never taken uncounted.
  assign tx_valid_o = cfg_i.manager ? (manager_enable && mgr_tx_valid)
      : (client_enable && client_tx_valid);

  // Only the manager sends a closing round, so it passes the role select, whose bit starts the
  // worst path through the generator's take. An idle manager's request is zero.
  always_comb begin
    tx_o = cfg_i.manager ? mgr_tx : client_tx;
    tx_o.close_seq = mgr_tx.close_seq;
  end

  assign flush_o = mgr_flush || client_flush;
  assign window_open_o = cfg_i.enable ? (mgr_window | client_window) : '0;

  // The register file follows these states from the enable on, so both ring ports are blocked
  // here until the cycle after the engine starts.
  always_comb begin
    state_o = cfg_i.manager ? mgr_state : client_state;
    if (cfg_i.enable && !running_q) begin
      state_o = {NumRingPorts{PORT_BLOCKING}};
    end
  end

  // A role clears its status one cycle after the enable falls, so the reset values are shown here
  // from the write itself.
  assign status_o = !cfg_i.enable ? RingStatusOff : holding ? RingStatusHolding
      : cfg_i.manager ? mgr_status : client_status;
  assign events_o = mgr_events | client_events;
  assign irq_o = mgr_irq | client_irq;

  // neighbour sequences and window waits
  // The role bit and the enables start the worst path through the generator's take, so the waits
  // take neither. A role's wait sequences count only with its start pulses, and the unit follows
  // the registered run, which ends a wait one cycle after a disable while the disable closes the
  // windows at once.
  ports_t                       wait_start;
  ring_seq_t [NumRingPorts-1:0] wait_seq;
  ring_seq_t                    own_seq;

  assign wait_start = mgr_wait_start | client_wait_start;
  for (genvar p = 0; p < NumRingPorts; p++) begin : g_wait_seq
    assign wait_seq[p] = mgr_wait_start[p] ? mgr_wait_seq[p] : client_wait_seq[p];
  end

  // The idle role holds its reset sequence of 0, so our own sequence needs no role select either.
  assign own_seq = mgr_status.topo_seq | client_status.topo_seq;

  lrs_ring_neighbour u_neighbour (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (running_q),
      .own_seq_i    (own_seq),
      .link_i       (link_i),
      .nbr_valid_i  (nbr_valid_i),
      .nbr_seq_i    (nbr_seq_i),
      .rx_valid_i   (rx_valid_i),
      .rx_port_i    (rx_port_i[0]),
      .rx_i         (rx_i),
      .wait_clear_i (client_wait_clear),
      .wait_start_i (wait_start),
      .wait_seq_i   (wait_seq),
      .window_wait_o(window_wait_o)
  );

  // echo and the sequence shown
  // The flush register drives the epoch step of the forwarding database, and the egress dequeue
  // checks compare with those epoch registers from the next cycle. We raise the echo one cycle
  // after the flush, in the first cycle in which every egress sees it, so a frame taken with an
  // old epoch has been taken by then. The margin is zero cycles here, and a register between us
  // and the link only adds to it. The sequence shown in continuity frames moves in that same
  // cycle, because it only moves together with a flush. It follows the status, which reads 0
  // while the engine is disabled or a manager is held.
  logic      echo_q;
  ring_seq_t topo_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      echo_q     <= 1'b0;
      topo_seq_q <= '0;
    end else begin
      echo_q     <= flush_o;
      topo_seq_q <= status_o.topo_seq;
    end
  end

  assign echo_o     = {NumRingPorts{echo_q}};
  assign topo_seq_o = topo_seq_q;

  // checks
  // Each role checks its own request handshake. A role that stops, because the engine is
  // disabled or the role bit changes, may drop its request.
  logic outputs_quiet;
  logic roles_apart;

  assign outputs_quiet = !tx_valid_o && !flush_o && window_open_o == '0 && events_o == '0
      && irq_o == '0;
  assign roles_apart = !(mgr_tx_valid && client_tx_valid) && !(mgr_flush && client_flush)
      && (mgr_events & client_events) == '0;

  `LRS_ASSERT(RxRingPort, rx_valid_i |-> rx_port_i < port_id_t'(NumRingPorts), clk_i, rst_ni)
  `LRS_ASSERT(QuietWhileDisabled, !cfg_i.enable && !$past(cfg_i.enable) |-> outputs_quiet, clk_i,
              rst_ni)
  `LRS_ASSERT(IdleRoleQuiet, roles_apart, clk_i, rst_ni)
  `LRS_ASSERT(StatusZeroWhileDisabled, !cfg_i.enable |-> status_o == RingStatusOff, clk_i, rst_ni)
  `LRS_ASSERT(HoldQuiet, holding && $past(holding)
                         |-> outputs_quiet && status_o == RingStatusHolding, clk_i, rst_ni)
  `LRS_ASSERT(HoldBlocks, holding |-> state_o == {NumRingPorts{PORT_BLOCKING}}, clk_i, rst_ni)
  `LRS_ASSERT(HoldOnlyManager, holding |-> cfg_i.manager, clk_i, rst_ni)
  `LRS_ASSERT(StartAfterQuiet, manager_enable && !running_q |-> quiet_done_q, clk_i, rst_ni)
  `LRS_ASSERT(RunningStays, running_q && cfg_i.enable |-> manager_enable || client_enable, clk_i,
              rst_ni)
  `LRS_ASSERT(QuietRestarts, disable_edge |=> quiet_q == '0 && !quiet_done_q, clk_i, rst_ni)
  `LRS_ASSERT(QuietDoneFollows, quiet_done_q |-> $past(quiet_q >= cfg_i.hold_us), clk_i, rst_ni)
  `LRS_ASSERT(EchoAfterFlush, echo_o != '0 |-> $past(flush_o), clk_i, rst_ni)
  `LRS_ASSERT(FlushEchoes, flush_o |=> echo_o == '1, clk_i, rst_ni)
  `LRS_ASSERT(TopoSeqZeroWhileStopped, !running_q |-> topo_seq_o == '0, clk_i, rst_ni)
  `LRS_ASSERT(TopoSeqMovesWithEcho, $changed(topo_seq_o) && $past(run_o, 2) && $past(run_o)
                                    |-> echo_o == '1, clk_i, rst_ni)
  `LRS_ASSERT(WaitNotWhileStopped, !running_q |-> window_wait_o == '0, clk_i, rst_ni)
  `LRS_ASSERT(OwnSeqOfRole, running_q && run_o |-> own_seq == status_o.topo_seq, clk_i, rst_ni)
  `LRS_ASSERT(WaitRolesApart, !(mgr_wait_start != '0 && client_wait_start != '0), clk_i, rst_ni)
  `LRS_ASSERT(ClientSendsNoCloseSeq, client_tx.close_seq == '0, clk_i, rst_ni)
  `LRS_ASSERT(IdleManagerNoCloseSeq, !cfg_i.manager |-> mgr_tx.close_seq == '0, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(InputsKnown, {cfg_i.enable, cfg_i.manager, tick_us_i, link_i, rx_busy_i,
                                  rx_valid_i, tx_ready_i}, clk_i, rst_ni)

endmodule
