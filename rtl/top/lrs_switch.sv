// Lepel-RSW five-port ring switch
//
// Four RMII MACs, the CPU transmit stream and the ring engine's generator feed
// ingress writers that store frames in the shared cell buffer. At the end of
// each frame the classifier asks the FDB for a lookup with learn and enqueues
// the frame to the egress units, which read it back out to the MACs and to the
// CPU receive stream. The ring engine drives the state of ports 0 and 1.
`include "lrs_assert.svh"

module lrs_switch
  import lrs_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [NumMacPorts-1:0]      rmii_ref_clk_i,
    input  logic [NumMacPorts-1:0]      rmii_rst_ni,
    input  logic [NumMacPorts-1:0]      rmii_crs_dv_i,
    input  logic [NumMacPorts-1:0][1:0] rmii_rxd_i,
    input  logic [NumMacPorts-1:0]      rmii_rx_er_i,
    output logic [NumMacPorts-1:0]      rmii_tx_en_o,
    output logic [NumMacPorts-1:0][1:0] rmii_txd_o,
    input  logic [NumMacPorts-1:0]      phy_link_i,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic [           11:0]      paddr_i,
    input  logic [           31:0]      pwdata_i,
    input  logic [            3:0]      pstrb_i,
    input  logic [            2:0]      pprot_i,
    output logic [           31:0]      prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    input  logic                        s_axis_tvalid_i,
    output logic                        s_axis_tready_o,
    input  logic [           31:0]      s_axis_tdata_i,
    input  logic [            3:0]      s_axis_tkeep_i,
    input  logic                        s_axis_tlast_i,
    input  logic [            7:0]      s_axis_tuser_i,
    output logic                        m_axis_tvalid_o,
    input  logic                        m_axis_tready_i,
    output logic [           31:0]      m_axis_tdata_o,
    output logic [            3:0]      m_axis_tkeep_o,
    output logic                        m_axis_tlast_o,
    output logic                        irq_o
);

  // core reset
  logic rst_n;

  lrs_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // time base
  logic [31:0] time_bin;
  logic        tick_us;
  logic [31:0] time_gray;

  lrs_timebase u_timebase (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .time_o     (time_bin),
      .tick_us_o  (tick_us),
      .time_gray_o(time_gray)
  );

  // configuration and state
  cls_cfg_t                                        cfg;
  queue_thresh_t [    NumPorts-1:0]                thresh;
  port_state_e   [    NumPorts-1:0]                state;
  port_epochs_t                                    epochs;
  logic          [ NumMacPorts-1:0]                link_up;
  logic          [ NumMacPorts-1:0]                rmii_down;
  mac_cnt_t      [ NumMacPorts-1:0]                mac_cnt;
  logic          [ NumMacPorts-1:0][NumMacCnt-1:0] mac_cnt_clr;

  // source streams
  logic          [  NumSources-1:0]                src_valid;
  logic          [  NumSources-1:0]                src_ready;
  word_t         [  NumSources-1:0]                src_word;
  rx_status_t    [  NumSources-1:0]                src_status;
  src_ctrl_t     [  NumSources-1:0]                src_ctrl;
  logic          [  NumSources-1:0]                src_fire;

  // egress streams
  logic          [    NumPorts-1:0]                tx_valid;
  logic          [    NumPorts-1:0]                tx_ready;
  logic          [    NumPorts-1:0]                tx_held;
  tx_word_t      [    NumPorts-1:0]                tx_word;

  // MAC transmit streams, with the continuity frames of the ring ports
  logic          [ NumMacPorts-1:0]                mac_tx_valid;
  logic          [ NumMacPorts-1:0]                mac_tx_ready;
  tx_word_t      [ NumMacPorts-1:0]                mac_tx_word;
  logic          [NumRingPorts-1:0]                ring_silent;

  // port MACs
  for (genvar port = 0; port < NumMacPorts; port++) begin : g_mac
    lrs_mac u_mac (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .rmii_clk_i   (rmii_ref_clk_i[port]),
        .rmii_rst_ni  (rmii_rst_ni[port]),
        .rmii_crs_dv_i(rmii_crs_dv_i[port]),
        .rmii_rxd_i   (rmii_rxd_i[port]),
        .rmii_rx_er_i (rmii_rx_er_i[port]),
        .rmii_tx_en_o (rmii_tx_en_o[port]),
        .rmii_txd_o   (rmii_txd_o[port]),
        .phy_link_i   (phy_link_i[port]),
        .time_gray_i  (time_gray),
        .rx_valid_o   (src_valid[port]),
        .rx_ready_i   (src_ready[port]),
        .rx_word_o    (src_word[port]),
        .rx_status_o  (src_status[port]),
        .tx_valid_i   (mac_tx_valid[port]),
        .tx_ready_o   (mac_tx_ready[port]),
        .tx_word_i    (mac_tx_word[port]),
        .link_up_o    (link_up[port]),
        .rmii_down_o  (rmii_down[port]),
        .cnt_o        (mac_cnt[port]),
        .cnt_clr_i    (mac_cnt_clr[port])
    );

    assign src_ctrl[port] = '0;
  end

  // CPU transmit
  logic cpu_tx_err;

  lrs_cpu_tx u_cpu_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .src_valid_o    (src_valid[CpuPort]),
      .src_ready_i    (src_ready[CpuPort]),
      .src_word_o     (src_word[CpuPort]),
      .src_status_o   (src_status[CpuPort]),
      .src_ctrl_o     (src_ctrl[CpuPort]),
      .tx_err_o       (cpu_tx_err)
  );

  assign src_fire = src_valid & src_ready;

  // ingress writers
  logic       [NumSources-1:0] class_valid;
  logic       [NumSources-1:0] class_ring;
  logic       [NumSources-1:0] alloc_req;
  logic       [NumSources-1:0] alloc_ring;
  logic       [NumSources-1:0] alloc_gnt;
  logic       [NumSources-1:0] alloc_fail;
  cell_t                       alloc_cell;
  logic       [NumSources-1:0] link_req;
  cell_t      [NumSources-1:0] link_cell;
  cell_t      [NumSources-1:0] link_next;
  logic       [NumSources-1:0] link_gnt;
  logic       [ NumBufReq-1:0] buf_req;
  buf_req_t   [ NumBufReq-1:0] buf_req_data;
  logic       [ NumBufReq-1:0] buf_gnt;
  logic       [ NumBufReq-1:0] buf_rvalid;
  logic       [          31:0] buf_rdata;
  logic       [NumSources-1:0] rec_valid;
  logic       [NumSources-1:0] rec_ready;
  frame_rec_t [NumSources-1:0] rec;
  logic       [NumSources-1:0] no_cell;

  for (genvar source = 0; source < NumSources; source++) begin : g_ingress
    lrs_ingress u_ingress (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .src_valid_i  (src_valid[source]),
        .src_ready_o  (src_ready[source]),
        .src_word_i   (src_word[source]),
        .src_status_i (src_status[source]),
        .src_ctrl_i   (src_ctrl[source]),
        .class_valid_i(class_valid[source]),
        .class_ring_i (class_ring[source]),
        .alloc_req_o  (alloc_req[source]),
        .alloc_ring_o (alloc_ring[source]),
        .alloc_gnt_i  (alloc_gnt[source]),
        .alloc_fail_i (alloc_fail[source]),
        .alloc_cell_i (alloc_cell),
        .link_req_o   (link_req[source]),
        .link_cell_o  (link_cell[source]),
        .link_next_o  (link_next[source]),
        .link_gnt_i   (link_gnt[source]),
        .buf_req_o    (buf_req[source]),
        .buf_o        (buf_req_data[source]),
        .buf_gnt_i    (buf_gnt[source]),
        .rec_valid_o  (rec_valid[source]),
        .rec_ready_i  (rec_ready[source]),
        .rec_o        (rec[source]),
        .no_cell_o    (no_cell[source])
    );
  end

  // classifier and forwarding decision
  logic                                          ring_rx_valid;
  port_id_t                                      ring_rx_port;
  lrs_ring_pkg::ring_fields_t                    ring_rx;
  logic                       [            31:0] ring_rx_tstamp;
  lrs_ring_pkg::drop_window_t [NumRingPorts-1:0] window;
  logic                       [NumRingPorts-1:0] window_drop;
  logic                                          ring_src_done;
  logic                       [NumRingPorts-1:0] ring_rx_waiting;
  port_mask_t                                    purge_discard;
  logic                                          fdb_req_valid;
  logic                                          fdb_req_ready;
  fdb_req_t                                      fdb_req;
  logic                                          fdb_rsp_valid;
  fdb_rsp_t                                      fdb_rsp;
  logic                                          enq_valid;
  logic                                          enq_ready;
  enq_t                                          enq_request;
  logic                                          enq_engine;
  enq_t                                          enq_final;
  port_mask_t                                    enq_accept;
  port_mask_t                                    enq_offer;
  logic                       [    NumPorts-1:0] blocked;

  lrs_classifier u_classifier (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .state_i         (state),
      .epochs_i        (epochs),
      .src_fire_i      (src_fire),
      .src_word_i      (src_word),
      .class_valid_o   (class_valid),
      .class_ring_o    (class_ring),
      .rec_valid_i     (rec_valid),
      .rec_ready_o     (rec_ready),
      .rec_i           (rec),
      .fdb_req_valid_o (fdb_req_valid),
      .fdb_req_ready_i (fdb_req_ready),
      .fdb_req_o       (fdb_req),
      .fdb_rsp_valid_i (fdb_rsp_valid),
      .fdb_rsp_i       (fdb_rsp),
      .enq_valid_o     (enq_valid),
      .enq_ready_i     (enq_ready),
      .enq_o           (enq_request),
      .enq_engine_o    (enq_engine),
      .enq_accept_i    (enq_accept),
      .ring_rx_valid_o (ring_rx_valid),
      .ring_rx_port_o  (ring_rx_port),
      .ring_rx_o       (ring_rx),
      .ring_rx_tstamp_o(ring_rx_tstamp),
      .window_i        (window),
      .window_drop_o   (window_drop),
      .ring_src_done_o (ring_src_done),
      .ring_busy_o     (ring_rx_waiting),
      .purge_discard_o (purge_discard),
      .blocked_o       (blocked)
  );

  // Each destination accepts or tail-drops on its own. The queue manager sets
  // the reference count from the destinations that accepted.
  always_comb begin
    enq_final      = enq_request;
    enq_final.mask = enq_request.mask & enq_accept;
  end

  assign enq_offer = {NumPorts{enq_valid & enq_ready}} & enq_request.mask;

  // forwarding database
  logic                fdb_cpu_valid;
  logic                fdb_cpu_ready;
  fdb_cpu_req_t        fdb_cpu_req;
  logic                fdb_cpu_done;
  fdb_cpu_rsp_t        fdb_cpu_rsp;
  logic                fdb_flush_valid;
  port_mask_t          fdb_flush_mask;
  logic                reg_flush_valid;
  port_mask_t          reg_flush_mask;
  logic                ring_flush;
  logic                learn_full;
  logic         [19:0] fdb_age_period;

  lrs_fdb u_fdb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (fdb_req_valid),
      .req_ready_o  (fdb_req_ready),
      .req_i        (fdb_req),
      .rsp_valid_o  (fdb_rsp_valid),
      .rsp_o        (fdb_rsp),
      .cpu_valid_i  (fdb_cpu_valid),
      .cpu_ready_o  (fdb_cpu_ready),
      .cpu_req_i    (fdb_cpu_req),
      .cpu_done_o   (fdb_cpu_done),
      .cpu_rsp_o    (fdb_cpu_rsp),
      .flush_valid_i(fdb_flush_valid),
      .flush_mask_i (fdb_flush_mask),
      .tick_us_i    (tick_us),
      .age_period_i (fdb_age_period),
      .epochs_o     (epochs),
      .learn_full_o (learn_full)
  );

  // The register file and the ring engine may flush in one cycle, so the masks merge.
  localparam port_mask_t RingPortsMask = port_mask_t'((1 << NumRingPorts) - 1);

  assign fdb_flush_valid = reg_flush_valid || ring_flush;
  assign fdb_flush_mask  = (reg_flush_valid ? reg_flush_mask : '0)
                         | (ring_flush ? RingPortsMask : '0);

  // queue manager and cell buffer
  logic        [NumPorts-1:0] walk_req;
  cell_t       [NumPorts-1:0] walk_cell;
  logic        [NumPorts-1:0] walk_gnt;
  logic        [NumPorts-1:0] walk_rvalid;
  cell_t                      walk_next;
  logic        [NumPorts-1:0] rel_req;
  cell_t       [NumPorts-1:0] rel_head;
  logic        [NumPorts-1:0] rel_gnt;
  cell_count_t                free_cells;

  lrs_qm u_qm (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .alloc_req_i  (alloc_req),
      .alloc_ring_i (alloc_ring),
      .alloc_gnt_o  (alloc_gnt),
      .alloc_fail_o (alloc_fail),
      .alloc_cell_o (alloc_cell),
      .link_req_i   (link_req),
      .link_cell_i  (link_cell),
      .link_next_i  (link_next),
      .link_gnt_o   (link_gnt),
      .walk_req_i   (walk_req),
      .walk_cell_i  (walk_cell),
      .walk_gnt_o   (walk_gnt),
      .walk_rvalid_o(walk_rvalid),
      .walk_next_o  (walk_next),
      .enq_valid_i  (enq_valid),
      .enq_ready_o  (enq_ready),
      .enq_i        (enq_final),
      .rel_req_i    (rel_req),
      .rel_head_i   (rel_head),
      .rel_gnt_o    (rel_gnt),
      .free_cells_o (free_cells)
  );

  lrs_buf u_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .req_i     (buf_req),
      .req_data_i(buf_req_data),
      .gnt_o     (buf_gnt),
      .rvalid_o  (buf_rvalid),
      .rdata_o   (buf_rdata)
  );

  // egress units
  logic [NumPorts-1:0] tail_drop;
  logic [NumPorts-1:0] discard;
  // Only the ring ports have a ring-control queue and a link unit, so the other ports' flags go
  // unused.
  // verilator lint_off UNUSEDSIGNAL
  lrs_ring_pkg::ring_room_t [NumPorts-1:0] ring_room;
  logic [NumPorts-1:0] notify_busy;
  logic [NumPorts-1:0] tx_pending;
  logic [NumPorts-1:0] tx_urgent;
  // verilator lint_on UNUSEDSIGNAL
  lrs_ring_pkg::ring_hold_t [NumPorts-1:0] ring_hold;

  assign ring_hold[NumPorts-1:NumRingPorts] = '0;

  for (genvar port = 0; port < NumPorts; port++) begin : g_egress
    lrs_egress #(
        .Port(port)
    ) u_egress (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .state_i      (state[port]),
        .epoch_i      (epochs[port]),
        .thresh_i     (thresh[port]),
        .enq_i        (enq_request),
        .enq_accept_o (enq_accept[port]),
        .enq_offer_i  (enq_offer[port]),
        .enq_commit_i (enq_offer[port] & enq_accept[port]),
        .enq_engine_i (enq_engine),
        .ring_hold_i  (ring_hold[port]),
        .buf_req_o    (buf_req[BufReqEgress0+port]),
        .buf_o        (buf_req_data[BufReqEgress0+port]),
        .buf_gnt_i    (buf_gnt[BufReqEgress0+port]),
        .buf_rvalid_i (buf_rvalid[BufReqEgress0+port]),
        .buf_rdata_i  (buf_rdata),
        .walk_req_o   (walk_req[port]),
        .walk_cell_o  (walk_cell[port]),
        .walk_gnt_i   (walk_gnt[port]),
        .walk_rvalid_i(walk_rvalid[port]),
        .walk_next_i  (walk_next),
        .rel_req_o    (rel_req[port]),
        .rel_head_o   (rel_head[port]),
        .rel_gnt_i    (rel_gnt[port]),
        .tx_valid_o   (tx_valid[port]),
        .tx_ready_i   (tx_ready[port]),
        .tx_held_i    (tx_held[port]),
        .tx_word_o    (tx_word[port]),
        .tx_pending_o (tx_pending[port]),
        .tx_urgent_o  (tx_urgent[port]),
        .tail_drop_o  (tail_drop[port]),
        .discard_o    (discard[port]),
        .ring_room_o  (ring_room[port]),
        .notify_busy_o(notify_busy[port])
    );
  end

  // CPU receive ring
  logic                              rx_run;
  logic                              rx_run_start;
  logic [ lrs_regs_pkg::RxPageW-1:0] rx_start_page;
  logic [lrs_regs_pkg::RxCountW-1:0] rx_stop_page;
  logic                              rx_current_we;
  logic [ lrs_regs_pkg::RxPageW-1:0] rx_current_wdata;
  logic [ lrs_regs_pkg::RxPageW-1:0] rx_current_page;
  logic [ lrs_regs_pkg::RxPageW-1:0] rx_boundary_page;
  logic [lrs_regs_pkg::RxCountW-1:0] rx_used_pages;
  logic                              rx_frame_stored;
  logic                              rx_overflow;
  logic                              rx_dropped;

  lrs_cpu_rx u_cpu_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tx_valid_i     (tx_valid[CpuPort]),
      .tx_ready_o     (tx_ready[CpuPort]),
      .tx_word_i      (tx_word[CpuPort]),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .run_i          (rx_run),
      .run_start_i    (rx_run_start),
      .start_page_i   (rx_start_page),
      .stop_page_i    (rx_stop_page),
      .current_we_i   (rx_current_we),
      .current_page_i (rx_current_wdata),
      .current_page_o (rx_current_page),
      .boundary_page_o(rx_boundary_page),
      .used_pages_o   (rx_used_pages),
      .frame_stored_o (rx_frame_stored),
      .overflow_o     (rx_overflow),
      .dropped_o      (rx_dropped)
  );

  // ring engine
  lrs_ring_pkg::ring_cfg_t                       ring_cfg;
  lrs_ring_pkg::ring_status_t                    ring_status;
  lrs_ring_pkg::ring_events_t                    ring_events;
  lrs_ring_pkg::ring_irq_t                       ring_irq;
  lrs_ring_pkg::ring_tx_req_t                    ring_tx;
  logic                                          ring_tx_valid;
  logic                                          ring_tx_ready;
  port_state_e                [NumRingPorts-1:0] ring_state;
  logic                       [NumRingPorts-1:0] ring_window_open;
  logic                       [NumRingPorts-1:0] ring_link_up;
  logic                       [NumRingPorts-1:0] ring_link;
  logic                       [NumRingPorts-1:0] ring_port_up;
  logic                       [NumRingPorts-1:0] ring_tx_notify_busy;
  logic                       [NumRingPorts-1:0] ring_rx_busy;
  logic                       [NumRingPorts-1:0] ring_rx_arriving;
  logic                                          ring_run;
  lrs_ring_pkg::ring_status_t                    ring_status_shown;
  lrs_ring_pkg::ring_seq_t                       ring_topo_seq;
  logic                       [NumRingPorts-1:0] ring_echo;
  logic                       [NumRingPorts-1:0] ring_nbr_valid;
  lrs_ring_pkg::ring_seq_t    [NumRingPorts-1:0] ring_nbr_seq;
  logic                       [NumRingPorts-1:0] ring_window_wait;

  // A silent ring port counts as down for the engine, as it does for the port state.
  assign ring_link_up = link_up[NumRingPorts-1:0] & ~rmii_down[NumRingPorts-1:0];
  assign ring_link = ring_link_up & ~ring_silent;

  for (genvar port = 0; port < NumRingPorts; port++) begin : g_ring_port
    assign ring_port_up[port] = state[port] != PORT_DISABLED;
  end

  // A ring-control frame keeps its port busy while it waits in the classifier after its take.
  assign ring_rx_busy = ring_rx_arriving | ring_rx_waiting;

  lrs_ring u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (ring_cfg),
      .tick_us_i    (tick_us),
      .time_i       (time_bin),
      .link_i       (ring_link),
      .rx_busy_i    (ring_rx_busy),
      .rx_valid_i   (ring_rx_valid),
      .rx_port_i    (ring_rx_port),
      .rx_i         (ring_rx),
      .rx_tstamp_i  (ring_rx_tstamp),
      .tx_valid_o   (ring_tx_valid),
      .tx_ready_i   (ring_tx_ready),
      .tx_o         (ring_tx),
      .state_o      (ring_state),
      .flush_o      (ring_flush),
      .window_open_o(ring_window_open),
      .window_wait_o(ring_window_wait),
      .topo_seq_o   (ring_topo_seq),
      .echo_o       (ring_echo),
      .nbr_valid_i  (ring_nbr_valid),
      .nbr_seq_i    (ring_nbr_seq),
      .status_o     (ring_status),
      .events_o     (ring_events),
      .irq_o        (ring_irq),
      .run_o        (ring_run)
  );

  // status with the silent ports
  always_comb begin
    ring_status_shown = ring_status;
    ring_status_shown.silent = ring_silent;
  end

  // link continuity
  for (genvar port = 0; port < NumMacPorts; port++) begin : g_tx_path
    if (port < NumRingPorts) begin : g_ring
      lrs_ring_link #(
          .Port(port)
      ) u_link (
          .clk_i          (clk_i),
          .rst_ni         (rst_n),
          .enable_i       (ring_cfg.enable),
          .run_i          (ring_run),
          .link_i         (ring_link_up[port]),
          .tick_us_i      (tick_us),
          .station_i      (cfg.station),
          .group_i        (cfg.ring_group),
          .etype_i        (cfg.ring_etype),
          .topo_seq_i     (ring_topo_seq),
          .echo_i         (ring_echo[port]),
          .queue_valid_i  (tx_valid[port]),
          .queue_pending_i(tx_pending[port]),
          .queue_urgent_i (tx_urgent[port]),
          .queue_ready_o  (tx_ready[port]),
          .queue_held_o   (tx_held[port]),
          .queue_word_i   (tx_word[port]),
          .mac_valid_o    (mac_tx_valid[port]),
          .mac_ready_i    (mac_tx_ready[port]),
          .mac_word_o     (mac_tx_word[port]),
          .rx_word_i      (src_fire[port]),
          .rx_data_i      (src_word[port].data),
          .rx_end_i       (src_fire[port] && src_word[port].last),
          .rx_err_i       (src_status[port].err),
          .rx_taken_i     (rec_valid[port] && rec_ready[port]),
          .silent_o       (ring_silent[port]),
          .rx_busy_o      (ring_rx_arriving[port]),
          .nbr_valid_o    (ring_nbr_valid[port]),
          .nbr_seq_o      (ring_nbr_seq[port])
      );
    end else begin : g_local
      assign mac_tx_valid[port] = tx_valid[port];
      assign tx_ready[port]     = mac_tx_ready[port];
      assign tx_held[port]      = 1'b0;
      assign mac_tx_word[port]  = tx_word[port];
    end
  end

  assign tx_held[CpuPort] = 1'b0;

  lrs_ring_tx u_ring_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (ring_cfg.enable),
      .station_i    (cfg.station),
      .group_i      (cfg.ring_group),
      .etype_i      (cfg.ring_etype),
      .port_up_i    (ring_port_up),
      .ring_room_i  (ring_room[NumRingPorts-1:0]),
      .req_valid_i  (ring_tx_valid),
      .req_ready_o  (ring_tx_ready),
      .req_i        (ring_tx),
      .done_i       (ring_src_done),
      .notify_busy_o(ring_tx_notify_busy),
      .hold_o       (ring_hold[NumRingPorts-1:0]),
      .src_valid_o  (src_valid[SrcRing]),
      .src_ready_i  (src_ready[SrcRing]),
      .src_word_o   (src_word[SrcRing]),
      .src_status_o (src_status[SrcRing]),
      .src_ctrl_o   (src_ctrl[SrcRing])
  );

  lrs_ring_window u_ring_window (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (ring_cfg.enable),
      .tick_us_i  (tick_us),
      .time_i     (time_bin),
      .margin_us_i(ring_cfg.window_us),
      .open_i     (ring_window_open),
      .busy_i     (notify_busy[NumRingPorts-1:0] | ring_tx_notify_busy | ring_window_wait),
      .window_o   (window)
  );

  // registers
  lrs_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .cfg_o             (cfg),
      .thresh_o          (thresh),
      .link_up_i         (link_up),
      .rmii_down_i       (rmii_down),
      .silent_i          (ring_silent),
      .state_o           (state),
      .fdb_cpu_valid_o   (fdb_cpu_valid),
      .fdb_cpu_ready_i   (fdb_cpu_ready),
      .fdb_cpu_req_o     (fdb_cpu_req),
      .fdb_cpu_done_i    (fdb_cpu_done),
      .fdb_cpu_rsp_i     (fdb_cpu_rsp),
      .fdb_flush_valid_o (reg_flush_valid),
      .fdb_flush_mask_o  (reg_flush_mask),
      .fdb_age_period_o  (fdb_age_period),
      .mac_cnt_i         (mac_cnt),
      .mac_cnt_clr_o     (mac_cnt_clr),
      .learn_full_i      (learn_full),
      .no_cell_i         (no_cell),
      .cpu_tx_err_i      (cpu_tx_err),
      .blocked_i         (blocked),
      .tail_drop_i       (tail_drop),
      .discard_i         (discard),
      .free_cells_i      (free_cells),
      .rx_run_o          (rx_run),
      .rx_run_start_o    (rx_run_start),
      .rx_start_page_o   (rx_start_page),
      .rx_stop_page_o    (rx_stop_page),
      .rx_current_we_o   (rx_current_we),
      .rx_current_page_o (rx_current_wdata),
      .rx_current_page_i (rx_current_page),
      .rx_boundary_page_i(rx_boundary_page),
      .rx_used_pages_i   (rx_used_pages),
      .rx_frame_stored_i (rx_frame_stored),
      .rx_overflow_i     (rx_overflow),
      .rx_dropped_i      (rx_dropped),
      .ring_cfg_o        (ring_cfg),
      .ring_state_i      (ring_state),
      .ring_status_i     (ring_status_shown),
      .ring_events_i     (ring_events),
      .window_drop_i     (window_drop),
      .purge_discard_i   (purge_discard),
      .ring_irq_i        (ring_irq),
      .irq_o             (irq_o)
  );

  // checks
  `LRS_ASSERT(enq_mask_accepted, enq_valid |-> ((enq_final.mask & ~enq_request.mask) == '0), clk_i,
              rst_n)
  `LRS_ASSERT(cpu_rx_known, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tlast_o}),
              clk_i, rst_n)
`ifndef SYNTHESIS
  // generator take of a flagged link-down report
  logic     ring_flagged_take;
  port_id_t flagged_port;

  assign ring_flagged_take = ring_tx_valid && ring_tx_ready
      && ring_tx.kind == lrs_ring_pkg::RING_LINK_DOWN && ring_tx.flags[lrs_ring_pkg::FlagUnknown];
  assign flagged_port = port_id_t'(ring_tx.port[0]);
`endif

  `LRS_ASSERT(ring_rx_after_busy, ring_rx_valid |-> |($past(ring_rx_busy)
                                  & (NumRingPorts'(1) << ring_rx_port[0])), clk_i, rst_n)
  `LRS_ASSERT(ring_flagged_take_on_disabled_port,
              ring_flagged_take |-> state[flagged_port] == PORT_DISABLED && !src_fire[flagged_port],
              clk_i, rst_n)
  `LRS_ASSERT(cpu_rx_stable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                             ({m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o}), clk_i, rst_n)

endmodule
