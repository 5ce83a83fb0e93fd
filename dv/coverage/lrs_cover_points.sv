// Cover points of the test plan, bound into the RTL and the ring harness for the Verilator builds

// ring manager
module lrs_cover_ring_mgr (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        enable_i,
    input logic        single_loss_i,
    input logic        loss_i,
    input logic        one_way_i,
    input logic        open_on_report_i,
    input logic        open_on_link_i,
    input logic        loss_open_i,
    input logic        one_way_open_i,
    input logic        one_way_widen_i,
    input logic        kept_open_i,
    input logic        loss_end_i,
    input logic        closed_i,
    input logic        probe_close_i,
    input logic        release_i,
    input logic        failed_unfound_i,
    input logic        restart_report_i,
    input logic        unknown_report_i,
    input logic        up_report_in_change_i,
    input logic        other_manager_i,
    input logic        late_test_i,
    input logic        stale_report_i,
    input logic        close_held_i,
    input logic        loss_at_threshold_i,
    input logic [ 3:0] threshold_i,
    input logic        next_round_i,
    input logic [14:0] interval_i
);

  // The decisions are also formed while the engine is disabled, so a point counts only while it
  // is enabled.
  logic off;
  assign off = !rst_ni || !enable_i;

  SingleLossBelowThreshold : cover property (@(posedge clk_i) disable iff (off) single_loss_i);
  LossEntered : cover property (@(posedge clk_i) disable iff (off) loss_i);
  OneWayLossEntered : cover property (@(posedge clk_i) disable iff (off) one_way_i);
  OpenedOnLinkReport : cover property (@(posedge clk_i) disable iff (off) open_on_report_i);
  OpenedOnOwnLink : cover property (@(posedge clk_i) disable iff (off) open_on_link_i);
  LossOpenedOnIndication : cover property (@(posedge clk_i) disable iff (off) loss_open_i);
  OneWayOpenedOnTwoEnds : cover property (@(posedge clk_i) disable iff (off) one_way_open_i);
  OneWayWidened : cover property (@(posedge clk_i) disable iff (off) one_way_widen_i);
  LossOpenedOnKeptEnds : cover property (@(posedge clk_i) disable iff (off) kept_open_i);
  LossEnded : cover property (@(posedge clk_i) disable iff (off) loss_end_i);
  ClosedAfterOpen : cover property (@(posedge clk_i) disable iff (off) closed_i);
  ClosedByLinkUpRound : cover property (@(posedge clk_i) disable iff (off) probe_close_i);
  ReleaseAfterFailedRound : cover property (@(posedge clk_i) disable iff (off) release_i);
  FailedRoundWithoutIndication : cover property (@(posedge clk_i) disable iff (off)
      failed_unfound_i);
  RestartReportCounted : cover property (@(posedge clk_i) disable iff (off) restart_report_i);
  UnknownReportCounted : cover property (@(posedge clk_i) disable iff (off) unknown_report_i);
  UpReportDuringChange : cover property (@(posedge clk_i) disable iff (off) up_report_in_change_i);
  OtherManagerSeen : cover property (@(posedge clk_i) disable iff (off) other_manager_i);
  LateTestFrame : cover property (@(posedge clk_i) disable iff (off) late_test_i);
  StaleReportIgnored : cover property (@(posedge clk_i) disable iff (off) stale_report_i);
  CloseHeldByPortDown : cover property (@(posedge clk_i) disable iff (off) close_held_i);

  // loss threshold and test interval at the ends of their ranges
  LossAtThresholdTwo : cover property (@(posedge clk_i) disable iff (off)
      loss_at_threshold_i && (threshold_i == 4'd2));
  LossAtThresholdEight : cover property (@(posedge clk_i) disable iff (off)
      loss_at_threshold_i && (threshold_i == 4'd8));
  RoundAtInterval50us : cover property (@(posedge clk_i) disable iff (off)
      next_round_i && (interval_i == 15'd50));
  RoundAtInterval20ms : cover property (@(posedge clk_i) disable iff (off)
      next_round_i && (interval_i == 15'd20000));

endmodule

// ring client
module lrs_cover_ring_client (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic hold_i,
    input logic hold_lost_i,
    input logic closed_release_i,
    input logic flag_release_i,
    input logic test_release_i,
    input logic reports_stopped_i
);

  logic off;
  assign off = !rst_ni || !enable_i;

  PortHeldOnReturn : cover property (@(posedge clk_i) disable iff (off) hold_i);
  HeldPortFails : cover property (@(posedge clk_i) disable iff (off) hold_lost_i);
  ClosedChangeReleasesPort : cover property (@(posedge clk_i) disable iff (off) closed_release_i);
  ReleaseFlagReleasesPort : cover property (@(posedge clk_i) disable iff (off) flag_release_i);
  TestFrameReleasesPort : cover property (@(posedge clk_i) disable iff (off) test_release_i);
  OpenChangeStopsReports : cover property (@(posedge clk_i) disable iff (off) reports_stopped_i);

endmodule

// ring engine at its ports, where a manager's topology change waits for the generator
module lrs_cover_ring_engine
  import lrs_ring_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input ring_cfg_t    cfg_i,
    input logic         tick_us_i,
    input logic         tx_valid_i,
    input logic         tx_ready_i,
    input ring_tx_req_t tx_i
);

  logic change_waits;
  logic [15:0] wait_us_q;

  assign change_waits = cfg_i.enable && cfg_i.manager && tx_valid_i && !tx_ready_i
      && (tx_i.kind == RING_TOPO);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_us_q <= '0;
    end else if (!change_waits) begin
      wait_us_q <= '0;
    end else if (tick_us_i && (wait_us_q != '1)) begin
      wait_us_q <= wait_us_q + 16'd1;
    end
  end

  ChangeWaitsPastWindow : cover property (@(posedge clk_i) disable iff (!rst_ni)
      change_waits && (wait_us_q > cfg_i.window_us));

endmodule

// round-trip measurement
module lrs_cover_ring_rtt (
    input logic clk_i,
    input logic rst_ni,
    input logic measured_i
);

  RoundTripMeasured : cover property (@(posedge clk_i) disable iff (!rst_ni) measured_i);

endmodule

// forwarding database
module lrs_cover_fdb (
    input logic clk_i,
    input logic rst_ni,
    input logic learn_full_i
);

  LearnTableFull : cover property (@(posedge clk_i) disable iff (!rst_ni) learn_full_i);

endmodule

// queue manager
module lrs_cover_qm (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_grant_i,
    input logic data_refused_i
);

  RingCellFromReserve : cover property (@(posedge clk_i) disable iff (!rst_ni) reserve_grant_i);
  DataCellRefused : cover property (@(posedge clk_i) disable iff (!rst_ni) data_refused_i);

endmodule

// egress scheduler and reader
module lrs_cover_egress (
    input logic clk_i,
    input logic rst_ni,
    input logic held_resent_i,
    input logic held_discarded_i,
    input logic flush_discard_i,
    input logic tail_drop_i
);

  HeldFrameResent : cover property (@(posedge clk_i) disable iff (!rst_ni) held_resent_i);
  HeldFrameDiscarded : cover property (@(posedge clk_i) disable iff (!rst_ni) held_discarded_i);
  QueuedFrameFlushed : cover property (@(posedge clk_i) disable iff (!rst_ni) flush_discard_i);
  TailDrop : cover property (@(posedge clk_i) disable iff (!rst_ni) tail_drop_i);

endmodule

module lrs_cover_egress_reader (
    input logic clk_i,
    input logic rst_ni,
    input logic cut_abort_i
);

  UrgentCutAborts : cover property (@(posedge clk_i) disable iff (!rst_ni) cut_abort_i);

endmodule

module lrs_cover_egress_queues (
    input logic clk_i,
    input logic rst_ni,
    input logic test_replaced_i
);

  RingTestReplaced : cover property (@(posedge clk_i) disable iff (!rst_ni) test_replaced_i);

endmodule

// CPU receive ring
module lrs_cover_cpu_rx (
    input logic clk_i,
    input logic rst_ni,
    input logic overflow_i
);

  CpuRingOverflow : cover property (@(posedge clk_i) disable iff (!rst_ni) overflow_i);

endmodule

// ring link changes against the flush cleanup of one switch
module lrs_cover_switch
  import lrs_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [NumRingPorts-1:0] ring_link_i,
    input logic                    flush_pending_i
);

  logic [NumRingPorts-1:0] link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '1;
    end else begin
      link_q <= ring_link_i;
    end
  end

  RingLinkUpInFlush : cover property (@(posedge clk_i) disable iff (!rst_ni)
      flush_pending_i && ((ring_link_i & ~link_q) != '0));

endmodule

// Ring ports 0 and 1 of every switch. Two cut cables take four of them down at once.
module lrs_cover_ring_harness (
    input logic       clk_i,
    input logic [7:0] ring_link_i
);

  TwoSegmentsDown : cover property (@(posedge clk_i) $countones(~ring_link_i) >= 4);

endmodule

// A bind whose target is not in a build is skipped, so every point declared here must also be
// found in the merged data, which the report checks.

bind lrs_ring_mgr lrs_cover_ring_mgr u_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .enable_i             (enable_i),
    .single_loss_i        (test_return && (mgr_q.miss_shared != '0)
                           && (mgr_q.miss_shared < cfg_i.threshold)),
    .loss_i               (loss_now && shared_hit),
    .one_way_i            (loss_now && !shared_hit),
    .open_on_report_i     ((mgr_q.ring == RING_CLOSED) && open_now && report_live),
    .open_on_link_i       ((mgr_q.ring == RING_CLOSED) && open_now && !report_live),
    .loss_open_i          ((mgr_q.ring == RING_LOSS) && !mgr_q.one_way && open_now),
    .one_way_open_i       ((mgr_q.ring == RING_LOSS) && mgr_q.one_way && open_now),
    .one_way_widen_i      (loss_widen),
    .kept_open_i          ((mgr_q.ring == RING_LOSS) && open_now && !indication),
    .loss_end_i           (loss_end),
    .closed_i             (close_now),
    .probe_close_i        (probe_close),
    .release_i            (release_now),
    .failed_unfound_i     ((mgr_q.ring == RING_OPEN) && round_end && mgr_q.probe && none_back
                           && !known_disabled),
    .restart_report_i     (mgr_q.restart && report_live),
    .unknown_report_i     (!mgr_q.restart && report_live && in_unknown),
    .up_report_in_change_i(rx_up && (mgr_q.ring == RING_OPEN) && (mgr_q.topo_left != '0)),
    .other_manager_i      (test_foreign),
    .late_test_i          (test_late),
    .stale_report_i       (report_stale),
    .close_held_i         ((mgr_q.ring == RING_OPEN) && both_back && (link_i != '1)),
    .loss_at_threshold_i  (mgr_q.end_count && ((shared_next >= cfg_i.threshold)
                           || (dir_next[0] >= cfg_i.threshold)
                           || (dir_next[1] >= cfg_i.threshold))),
    .threshold_i          (cfg_i.threshold),
    .next_round_i         (round_start && (mgr_q.test_seq != '0)),
    .interval_i           (cfg_i.interval_us)
);

bind lrs_ring_client lrs_cover_ring_client u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .hold_i           (up_edge != '0),
    .hold_lost_i      ((down_edge & client_q.held) != '0),
    .closed_release_i (rx_topo && !change_open && (release_port != '0)),
    .flag_release_i   (rx_topo && change_open && (release_port != '0)),
    .test_release_i   (rx_test && (release_port != '0)),
    .reports_stopped_i(stop_down != '0)
);

bind lrs_ring lrs_cover_ring_engine u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg_i     (cfg_i),
    .tick_us_i (tick_us_i),
    .tx_valid_i(tx_valid_o),
    .tx_ready_i(tx_ready_i),
    .tx_i      (tx_o)
);

bind lrs_ring_rtt lrs_cover_ring_rtt u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .measured_i(enable_i && valid_i)
);

bind lrs_fdb lrs_cover_fdb u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .learn_full_i(learn_full_o)
);

bind lrs_qm lrs_cover_qm u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reserve_grant_i(((alloc_gnt_o & alloc_ring_i) != '0)
                     && (free_cells_o <= cell_count_t'(ReserveCells))),
    .data_refused_i (alloc_fail_o != '0)
);

bind lrs_egress lrs_cover_egress u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .held_resent_i   (take && pick_send && (pick_source == PICK_HELD)),
    .held_discarded_i(sched_discard && (pick_source == PICK_HELD)
                      && ((pick.epoch != epoch_i) || pick_stale)),
    .flush_discard_i (sched_discard && (pick_source == PICK_DATA)
                      && ((pick.epoch != epoch_i) || pick_stale)),
    .tail_drop_i     (tail_drop_o)
);

bind lrs_egress_reader lrs_cover_egress_reader u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cut_abort_i(cut_take && (pushed_q || tx_fire))
);

bind lrs_egress_queues lrs_cover_egress_queues u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .test_replaced_i(replace_test)
);

bind lrs_cpu_rx lrs_cover_cpu_rx u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .overflow_i(overflow_o)
);

bind lrs_switch lrs_cover_switch u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ring_link_i    (ring_link),
    .flush_pending_i(u_fdb.scrub_needed)
);

bind tb_ring lrs_cover_ring_harness u_cover (
    .clk_i      (clk[0]),
    .ring_link_i({g_switch[3].phy_link[1:0], g_switch[2].phy_link[1:0],
                  g_switch[1].phy_link[1:0], g_switch[0].phy_link[1:0]})
);
