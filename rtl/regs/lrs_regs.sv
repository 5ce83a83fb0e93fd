// APB register file of the switch
//
// Every access completes in its access phase without wait states, except just after a reset. The
// read multiplexer is sampled at the end of the setup phase, and the access phase is served from
// those flops. A read returns the sampled value, and a write merges its enabled bytes into it, so
// each writable register takes its new value from one place. Decode, configuration registers and
// the receive ring pointers are here, with the counters and interrupts in lrs_regs_cnt, the
// database commands in lrs_regs_fdb and the ring engine registers in lrs_regs_ring.
module lrs_regs
  import lrs_pkg::*;
  import lrs_regs_pkg::*;
(
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         psel_i,
    input  logic                                                         penable_i,
    input  logic                                                         pwrite_i,
    input  logic                       [            11:0]                paddr_i,
    input  logic                       [            31:0]                pwdata_i,
    input  logic                       [             3:0]                pstrb_i,
    input  logic                       [             2:0]                pprot_i,
    output logic                       [            31:0]                prdata_o,
    output logic                                                         pready_o,
    output logic                                                         pslverr_o,
    output cls_cfg_t                                                     cfg_o,
    output queue_thresh_t              [    NumPorts-1:0]                thresh_o,
    input  logic                       [ NumMacPorts-1:0]                link_up_i,
    input  logic                       [ NumMacPorts-1:0]                rmii_down_i,
    input  logic                       [NumRingPorts-1:0]                silent_i,
    output port_state_e                [    NumPorts-1:0]                state_o,
    output logic                                                         fdb_cpu_valid_o,
    input  logic                                                         fdb_cpu_ready_i,
    output fdb_cpu_req_t                                                 fdb_cpu_req_o,
    input  logic                                                         fdb_cpu_done_i,
    input  fdb_cpu_rsp_t                                                 fdb_cpu_rsp_i,
    output logic                                                         fdb_flush_valid_o,
    output port_mask_t                                                   fdb_flush_mask_o,
    output logic                       [            19:0]                fdb_age_period_o,
    input  mac_cnt_t                   [ NumMacPorts-1:0]                mac_cnt_i,
    output logic                       [ NumMacPorts-1:0][NumMacCnt-1:0] mac_cnt_clr_o,
    input  logic                                                         learn_full_i,
    input  logic                       [  NumSources-1:0]                no_cell_i,
    input  logic                                                         cpu_tx_err_i,
    input  logic                       [    NumPorts-1:0]                blocked_i,
    input  logic                       [    NumPorts-1:0]                tail_drop_i,
    input  logic                       [    NumPorts-1:0]                discard_i,
    input  cell_count_t                                                  free_cells_i,
    output logic                                                         rx_run_o,
    output logic                                                         rx_run_start_o,
    output logic                       [     RxPageW-1:0]                rx_start_page_o,
    output logic                       [    RxCountW-1:0]                rx_stop_page_o,
    output logic                                                         rx_current_we_o,
    output logic                       [     RxPageW-1:0]                rx_current_page_o,
    input  logic                       [     RxPageW-1:0]                rx_current_page_i,
    input  logic                       [     RxPageW-1:0]                rx_boundary_page_i,
    input  logic                       [    RxCountW-1:0]                rx_used_pages_i,
    input  logic                                                         rx_frame_stored_i,
    input  logic                                                         rx_overflow_i,
    input  logic                                                         rx_dropped_i,
    input  logic                       [    NumPorts-1:0]                purge_discard_i,
    output lrs_ring_pkg::ring_cfg_t                                      ring_cfg_o,
    input  port_state_e                [NumRingPorts-1:0]                ring_state_i,
    input  lrs_ring_pkg::ring_status_t                                   ring_status_i,
    input  lrs_ring_pkg::ring_events_t                                   ring_events_i,
    input  logic                       [NumRingPorts-1:0]                window_drop_i,
    input  lrs_ring_pkg::ring_irq_t                                      ring_irq_i,
    output logic                                                         irq_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned StateW = 2 * NumPorts;
  localparam int unsigned CellCountW = $bits(cell_count_t);

  // Protection attributes and the byte offset within a word are ignored.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{pprot_i, paddr_i[1:0]};

  // access phase
  // Every selected cycle that does not complete an access samples the read multiplexer. That is
  // the setup phase, and also an access phase held by PREADY low just after reset, because the
  // setup phase may then have fallen into the reset.
  logic active_q, sample, access, write_en;
  logic read_q, error_q;
  logic [31:0] rdata_q;
  reg_addr_t addr;

  assign pready_o = active_q;
  assign sample = psel_i && !(penable_i && active_q);
  assign access = psel_i && penable_i && active_q;
  assign write_en = access && pwrite_i && (pstrb_i != '0) && !error_q;
  assign addr = {paddr_i[11:2], 2'b00};

  // array regions
  localparam int unsigned ThreshShift = $clog2(ThreshPortStride);
  localparam reg_addr_t ThreshEnd = reg_addr_t'(32'(RegThreshBase) + NumPorts * ThreshPortStride);

  logic port_cnt_hit, thresh_hit, mac_cnt_hit;
  logic [31:0] port_cnt_rdata, mac_cnt_rdata;
  logic [2:0] thresh_port, thresh_queue;

  assign thresh_port  = addr[ThreshShift+:3];
  assign thresh_queue = addr[2+:3];
  assign thresh_hit   = addr >= RegThreshBase && addr < ThreshEnd && 32'(thresh_queue) < NumQueues;

  // Receive ring and interrupt registers sit in 0x0C0 to 0x0FF behind the port 4 counters, and
  // get a narrow mux of their own to keep the address-to-read-data path short.
  localparam logic [3:0] RxSelCtrl = 4'(RegRxCtrl >> 2);
  localparam logic [3:0] RxSelStart = 4'(RegRxStart >> 2);
  localparam logic [3:0] RxSelStop = 4'(RegRxStop >> 2);
  localparam logic [3:0] RxSelCurrent = 4'(RegRxCurrent >> 2);
  localparam logic [3:0] RxSelBoundary = 4'(RegRxBoundary >> 2);
  localparam logic [3:0] RxSelUsed = 4'(RegRxUsed >> 2);
  localparam logic [3:0] RxSelIrqStatus = 4'(RegIrqStatus >> 2);
  localparam logic [3:0] RxSelIrqMask = 4'(RegIrqMask >> 2);

  logic rx_hit;
  logic [3:0] rx_sel;

  assign rx_hit = addr[11:6] == 6'(RegRxCtrl >> 6);
  assign rx_sel = addr[5:2];

  // ring engine registers, 0x300 to 0x3FF, of which 0x384 and up are unmapped
  localparam int unsigned EngineShift = 8;

  logic engine_hit, engine_mapped, engine_read_only, engine_locked;
  logic [31:0] engine_rdata;

  assign engine_hit = addr[ApbAddrW-1:EngineShift] == RegRingCtrl[ApbAddrW-1:EngineShift];

  // register state
  logic [CtrlW-1:0] ctrl_q;
  mac_addr_t station_q, ring_group_q, fdb_mac_q;
  logic [63:0] mcast_q;
  logic [15:0] pcp_map_q, ring_etype_q;
  logic [StateW-1:0] port_state_q, default_prio_q;
  queue_thresh_t [NumPorts-1:0] thresh_q;
  logic [AgePeriodW-1:0] age_period_q;

  logic rx_run_q;
  logic [RxPageW-1:0] rx_start_q;
  logic [RxCountW-1:0] rx_stop_q;
  logic [NumIrq-1:0] irq_status, irq_mask_q;
  logic rx_current_we_q;
  logic [RxPageW-1:0] rx_current_page_q;

  logic [31:0] fdb_entry_word, fdb_cmd_word;
  logic [31:0] cnt_learn_full, cnt_no_cell, cnt_cpu_tx_err, cnt_cpu_rx_overflow, cnt_cpu_rx_drop;

  // effective port state
  // With the ring engine enabled, its port states replace the written ones on the ring ports. The
  // engine's states lag an enable that also swaps its ports by one cycle, so both ring ports block
  // in the first cycle of an enable.
  logic [NumPorts-1:0][1:0] sw_state;
  logic ring_follow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_follow_q <= 1'b0;
    end else begin
      ring_follow_q <= ring_cfg_o.enable;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sw_state[p] = port_state_q[2*p+:2];
      state_o[p]  = (sw_state[p] == 2'd3) ? PORT_DISABLED : port_state_e'(sw_state[p]);
      if (p < NumRingPorts && ring_cfg_o.enable) begin
        state_o[p] = ring_follow_q ? ring_state_i[p] : PORT_BLOCKING;
      end
      if (p < NumMacPorts && (!link_up_i[p] || rmii_down_i[p])) begin
        state_o[p] = PORT_DISABLED;
      end
      if (p < NumRingPorts && silent_i[p]) begin
        state_o[p] = PORT_DISABLED;
      end
    end
  end

  // read multiplexer
  // Each region has its own mux tree on the low address bits, and the region is decoded from the
  // high bits beside it. The late address then only passes one narrow tree and an AND-OR, rather
  // than a priority chain over every register.
  localparam int unsigned MiscSelW = 5;
  localparam int unsigned MiscWords = 2 ** MiscSelW;
  localparam int unsigned RxWords = 16;
  localparam int unsigned PortSlots = 8;
  localparam int unsigned ThreshSlots = 8;

  typedef enum logic [2:0] {
    GROUP_MISC,
    GROUP_PORT_CNT,
    GROUP_THRESH,
    GROUP_MAC_CNT,
    GROUP_RX,
    GROUP_ENGINE
  } group_e;
  localparam int unsigned NumGroups = 6;

  logic [31:0] rdata, wdata;
  logic mapped, read_only, write_only, locked;
  logic [NumPorts-1:0][1:0] state_bits;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      state_bits[p] = state_o[p];
    end
  end

  // general registers, 0x000 to 0x07F
  logic misc_hit;
  logic [MiscSelW-1:0] misc_sel;
  logic [MiscWords-1:0][31:0] misc_word;
  logic [MiscWords-1:0] misc_mapped, misc_read_only, misc_write_only;

  assign misc_hit = addr[ApbAddrW-1:MiscSelW+2] == '0;
  assign misc_sel = addr[2+:MiscSelW];

  always_comb begin
    misc_word = '0;
    misc_mapped = '0;
    misc_read_only = '0;
    misc_write_only = '0;

    misc_word[RegId[2+:MiscSelW]] = IdValue;
    misc_word[RegVersion[2+:MiscSelW]] = VersionValue;
    misc_word[RegCtrl[2+:MiscSelW]] = 32'(ctrl_q);
    misc_word[RegStationLo[2+:MiscSelW]] = station_q[31:0];
    misc_word[RegStationHi[2+:MiscSelW]] = 32'(station_q[47:32]);
    misc_word[RegMcastLo[2+:MiscSelW]] = mcast_q[31:0];
    misc_word[RegMcastHi[2+:MiscSelW]] = mcast_q[63:32];
    misc_word[RegPcpMap[2+:MiscSelW]] = 32'(pcp_map_q);
    misc_word[RegRingEtype[2+:MiscSelW]] = 32'(ring_etype_q);
    misc_word[RegRingGroupLo[2+:MiscSelW]] = ring_group_q[31:0];
    misc_word[RegRingGroupHi[2+:MiscSelW]] = 32'(ring_group_q[47:32]);
    misc_word[RegPortState[2+:MiscSelW]] = 32'(port_state_q);
    misc_word[RegPortStatus[2+:MiscSelW]][StateW-1:0] = state_bits;
    misc_word[RegPortStatus[2+:MiscSelW]][PortStatusLink+:NumMacPorts] = link_up_i;
    misc_word[RegPortStatus[2+:MiscSelW]][PortStatusDown+:NumMacPorts] = rmii_down_i;
    misc_word[RegDefaultPrio[2+:MiscSelW]] = 32'(default_prio_q);
    misc_word[RegFdbMacLo[2+:MiscSelW]] = fdb_mac_q[31:0];
    misc_word[RegFdbMacHi[2+:MiscSelW]] = 32'(fdb_mac_q[47:32]);
    misc_word[RegFdbEntry[2+:MiscSelW]] = fdb_entry_word;
    misc_word[RegFdbCmd[2+:MiscSelW]] = fdb_cmd_word;
    misc_word[RegFdbAgePeriod[2+:MiscSelW]] = 32'(age_period_q);
    misc_word[RegCntLearnFull[2+:MiscSelW]] = cnt_learn_full;
    misc_word[RegCntNoCell[2+:MiscSelW]] = cnt_no_cell;
    misc_word[RegCntCpuTxErr[2+:MiscSelW]] = cnt_cpu_tx_err;
    misc_word[RegCntCpuRxOverflow[2+:MiscSelW]] = cnt_cpu_rx_overflow;
    misc_word[RegCntCpuRxDrop[2+:MiscSelW]] = cnt_cpu_rx_drop;
    misc_word[RegFreeCells[2+:MiscSelW]] = 32'(free_cells_i);

    misc_mapped[RegId[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegVersion[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCtrl[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegStationLo[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegStationHi[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegMcastLo[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegMcastHi[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegPcpMap[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegRingEtype[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegRingGroupLo[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegRingGroupHi[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegPortState[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegPortStatus[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegDefaultPrio[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbMacLo[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbMacHi[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbEntry[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbCmd[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbFlush[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFdbAgePeriod[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCntLearnFull[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCntNoCell[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCntCpuTxErr[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCntCpuRxOverflow[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegCntCpuRxDrop[2+:MiscSelW]] = 1'b1;
    misc_mapped[RegFreeCells[2+:MiscSelW]] = 1'b1;

    misc_read_only[RegId[2+:MiscSelW]] = 1'b1;
    misc_read_only[RegVersion[2+:MiscSelW]] = 1'b1;
    misc_read_only[RegPortStatus[2+:MiscSelW]] = 1'b1;
    misc_read_only[RegFreeCells[2+:MiscSelW]] = 1'b1;

    misc_write_only[RegFdbFlush[2+:MiscSelW]] = 1'b1;
  end

  // receive ring and interrupts, behind the port 4 counters
  logic rx_only;
  logic [RxWords-1:0][31:0] rx_word;
  logic [RxWords-1:0] rx_mapped, rx_read_only, rx_locked;

  assign rx_only = rx_hit && !port_cnt_hit;

  always_comb begin
    rx_word = '0;
    rx_mapped = '0;
    rx_read_only = '0;
    rx_locked = '0;

    rx_word[RxSelCtrl][RxCtrlRun] = rx_run_q;
    rx_word[RxSelStart][RxPage+:RxPageW] = rx_start_q;
    rx_word[RxSelStop][RxCount+:RxCountW] = rx_stop_q;
    rx_word[RxSelCurrent][RxPage+:RxPageW] = rx_current_we_q ? rx_current_page_q :
        rx_current_page_i;
    rx_word[RxSelBoundary][RxPage+:RxPageW] = rx_boundary_page_i;
    rx_word[RxSelUsed][RxCount+:RxCountW] = rx_used_pages_i;
    rx_word[RxSelIrqStatus][NumIrq-1:0] = irq_status;
    rx_word[RxSelIrqMask][NumIrq-1:0] = irq_mask_q;

    rx_mapped[RxSelCtrl] = 1'b1;
    rx_mapped[RxSelStart] = 1'b1;
    rx_mapped[RxSelStop] = 1'b1;
    rx_mapped[RxSelCurrent] = 1'b1;
    rx_mapped[RxSelBoundary] = 1'b1;
    rx_mapped[RxSelUsed] = 1'b1;
    rx_mapped[RxSelIrqStatus] = 1'b1;
    rx_mapped[RxSelIrqMask] = 1'b1;

    rx_read_only[RxSelBoundary] = 1'b1;
    rx_read_only[RxSelUsed] = 1'b1;

    rx_locked[RxSelStart] = rx_run_q;
    rx_locked[RxSelStop] = rx_run_q;
    rx_locked[RxSelCurrent] = rx_run_q;
  end

  // threshold array, padded to whole address fields
  logic [PortSlots-1:0][ThreshSlots-1:0][31:0] thresh_word;

  always_comb begin
    thresh_word = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        thresh_word[p][q] = 32'(thresh_q[p][q]);
      end
    end
  end

  // region select
  logic [NumGroups-1:0] group_hit;
  logic [NumGroups-1:0][31:0] group_rdata;
  logic [NumGroups-1:0] group_mapped, group_read_only, group_write_only, group_locked;

  always_comb begin
    group_hit = '0;
    group_rdata = '0;
    group_mapped = '1;
    group_read_only = '0;
    group_write_only = '0;
    group_locked = '0;

    group_hit[GROUP_MISC] = misc_hit;
    group_rdata[GROUP_MISC] = misc_word[misc_sel];
    group_mapped[GROUP_MISC] = misc_mapped[misc_sel];
    group_read_only[GROUP_MISC] = misc_read_only[misc_sel];
    group_write_only[GROUP_MISC] = misc_write_only[misc_sel];

    group_hit[GROUP_PORT_CNT] = port_cnt_hit;
    group_rdata[GROUP_PORT_CNT] = port_cnt_rdata;

    // The ring-control queue is bounded by frames, so its threshold is fixed.
    group_hit[GROUP_THRESH] = thresh_hit;
    group_rdata[GROUP_THRESH] = thresh_word[thresh_port][thresh_queue];
    group_read_only[GROUP_THRESH] = (32'(thresh_queue) == 32'(QUEUE_RING));

    group_hit[GROUP_MAC_CNT] = mac_cnt_hit;
    group_rdata[GROUP_MAC_CNT] = mac_cnt_rdata;

    group_hit[GROUP_RX] = rx_only;
    group_rdata[GROUP_RX] = rx_word[rx_sel];
    group_mapped[GROUP_RX] = rx_mapped[rx_sel];
    group_read_only[GROUP_RX] = rx_read_only[rx_sel];
    group_locked[GROUP_RX] = rx_locked[rx_sel];

    group_hit[GROUP_ENGINE] = engine_hit;
    group_rdata[GROUP_ENGINE] = engine_rdata;
    group_mapped[GROUP_ENGINE] = engine_mapped;
    group_read_only[GROUP_ENGINE] = engine_read_only;
    group_locked[GROUP_ENGINE] = engine_locked;
  end

  // An address outside every region reads zero and is not mapped.
  always_comb begin
    rdata = '0;
    mapped = 1'b0;
    read_only = 1'b0;
    write_only = 1'b0;
    locked = 1'b0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      rdata = rdata | ({32{group_hit[g]}} & group_rdata[g]);
      mapped = mapped | (group_hit[g] & group_mapped[g]);
      read_only = read_only | (group_hit[g] & group_read_only[g]);
      write_only = write_only | (group_hit[g] & group_write_only[g]);
      locked = locked | (group_hit[g] & group_locked[g]);
    end
  end

  // sampled read data and error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      read_q  <= sample && !pwrite_i;
      error_q <= sample && (!mapped || (pwrite_i ? read_only || locked : write_only));
      if (sample) begin
        rdata_q <= rdata;
      end
    end
  end

  assign prdata_o  = read_q ? rdata_q : '0;
  assign pslverr_o = error_q;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      wdata[8*b+:8] = pstrb_i[b] ? pwdata_i[8*b+:8] : rdata_q[8*b+:8];
    end
  end

  // configuration registers
  logic [NumPorts-1:0][NumQueues-1:0] thresh_we;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        thresh_we[p][q] = write_en && thresh_hit && 32'(thresh_port) == p && 32'(thresh_queue) == q
                           && q != 32'(QUEUE_RING);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ctrl_q <= CtrlReset[CtrlW-1:0];
      station_q <= '0;
      mcast_q <= '0;
      pcp_map_q <= PcpMapReset[15:0];
      ring_etype_q <= lrs_ring_pkg::DefaultEtype;
      ring_group_q <= lrs_ring_pkg::DefaultGroup;
      port_state_q <= PortStateReset[StateW-1:0];
      default_prio_q <= '0;
      fdb_mac_q <= '0;
      age_period_q <= AgePeriodReset[AgePeriodW-1:0];
      rx_run_q <= RxCtrlReset[RxCtrlRun];
      rx_start_q <= RxStartReset[RxPageW-1:0];
      rx_stop_q <= RxStopReset[RxCountW-1:0];
      irq_mask_q <= IrqMaskReset[NumIrq-1:0];
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned q = 0; q < NumQueues; q++) begin
          thresh_q[p][q] <= ThreshReset[CellCountW-1:0];
        end
      end
    end else begin
      active_q <= 1'b1;
      if (write_en && !thresh_hit && !port_cnt_hit && !mac_cnt_hit) begin
        unique case (addr)
          RegCtrl: begin
            ctrl_q[CtrlCpuBcast]   <= wdata[CtrlCpuBcast];
            ctrl_q[CtrlCpuPromisc] <= wdata[CtrlCpuPromisc];
            if (!ring_cfg_o.enable) begin
              ctrl_q[CtrlRingManager] <= wdata[CtrlRingManager];
            end
          end
          RegStationLo: station_q[31:0] <= wdata;
          RegStationHi: station_q[47:32] <= wdata[15:0];
          RegMcastLo: mcast_q[31:0] <= wdata;
          RegMcastHi: mcast_q[63:32] <= wdata;
          RegPcpMap: pcp_map_q <= wdata[15:0];
          RegRingEtype: ring_etype_q <= wdata[15:0];
          RegRingGroupLo: ring_group_q[31:0] <= wdata;
          RegRingGroupHi: ring_group_q[47:32] <= wdata[15:0];
          RegPortState: port_state_q <= wdata[StateW-1:0];
          RegDefaultPrio: default_prio_q <= wdata[StateW-1:0];
          RegFdbMacLo: fdb_mac_q[31:0] <= wdata;
          RegFdbMacHi: fdb_mac_q[47:32] <= wdata[15:0];
          RegFdbAgePeriod: age_period_q <= wdata[AgePeriodW-1:0];
          RegRxCtrl: rx_run_q <= wdata[RxCtrlRun];
          RegRxStart: if (!rx_run_q) rx_start_q <= wdata[RxPage+:RxPageW];
          RegRxStop: if (!rx_run_q) rx_stop_q <= wdata[RxCount+:RxCountW];
          RegIrqMask: irq_mask_q <= wdata[NumIrq-1:0];
          default: ;
        endcase
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned q = 0; q < NumQueues; q++) begin
          if (thresh_we[p][q]) begin
            thresh_q[p][q] <= wdata[CellCountW-1:0];
          end
        end
      end
    end
  end

  always_comb begin
    cfg_o.station = station_q;
    cfg_o.cpu_bcast = ctrl_q[CtrlCpuBcast];
    cfg_o.cpu_promisc = ctrl_q[CtrlCpuPromisc];
    cfg_o.mcast_hash = mcast_q;
    for (int unsigned k = 0; k < 8; k++) begin
      cfg_o.pcp_map[k] = pcp_map_q[2*k+:2];
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      cfg_o.default_prio[p] = default_prio_q[2*p+:2];
    end
    cfg_o.ring_etype   = ring_etype_q;
    cfg_o.ring_group   = ring_group_q;
    cfg_o.ring_manager = ctrl_q[CtrlRingManager];
  end

  assign thresh_o = thresh_q;

  // ring engine registers
  logic engine_cnt_max;

  lrs_regs_ring u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (addr),
      .write_i      (write_en && engine_hit),
      .wdata_i      (wdata),
      .rdata_o      (engine_rdata),
      .mapped_o     (engine_mapped),
      .read_only_o  (engine_read_only),
      .locked_o     (engine_locked),
      .manager_i    (ctrl_q[CtrlRingManager]),
      .station_i    (station_q),
      .cfg_o        (ring_cfg_o),
      .status_i     (ring_status_i),
      .events_i     (ring_events_i),
      .window_drop_i(window_drop_i),
      .cnt_max_o    (engine_cnt_max)
  );

  // receive ring control
  assign rx_run_o = rx_run_q;
  assign rx_run_start_o = write_en && addr == RegRxCtrl && wdata[RxCtrlRun] && !rx_run_q;
  assign rx_start_page_o = rx_start_q;
  assign rx_stop_page_o = rx_stop_q;

  // The current page goes out a cycle late, so the APB decode does not reach the ring pointers.
  // A read sampled in that cycle takes the page from here, because the receive ring has not
  // loaded it yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_current_we_q   <= 1'b0;
      rx_current_page_q <= '0;
    end else begin
      rx_current_we_q <= write_en && addr == RegRxCurrent && pstrb_i[0] && !rx_run_q;
      if (write_en && addr == RegRxCurrent) begin
        rx_current_page_q <= pwdata_i[RxPage+:RxPageW];
      end
    end
  end

  assign rx_current_we_o   = rx_current_we_q;
  assign rx_current_page_o = rx_current_page_q;

  // database commands and flushes
  lrs_regs_fdb u_fdb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .addr_i           (addr),
      .write_i          (write_en),
      .byte0_en_i       (pstrb_i[0]),
      .pwdata_i         (pwdata_i[NumPorts-1:0]),
      .wdata_i          (wdata),
      .fdb_mac_i        (fdb_mac_q),
      .entry_word_o     (fdb_entry_word),
      .cmd_word_o       (fdb_cmd_word),
      .fdb_cpu_valid_o  (fdb_cpu_valid_o),
      .fdb_cpu_ready_i  (fdb_cpu_ready_i),
      .fdb_cpu_req_o    (fdb_cpu_req_o),
      .fdb_cpu_done_i   (fdb_cpu_done_i),
      .fdb_cpu_rsp_i    (fdb_cpu_rsp_i),
      .fdb_flush_valid_o(fdb_flush_valid_o),
      .fdb_flush_mask_o (fdb_flush_mask_o)
  );

  assign fdb_age_period_o = age_period_q;

  // counters and interrupts
  lrs_regs_cnt u_cnt (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .addr_i               (addr),
      .write_i              (write_en),
      .byte0_en_i           (pstrb_i[0]),
      .irq_clear_i          (pwdata_i[NumIrq-1:0]),
      .port_cnt_hit_o       (port_cnt_hit),
      .port_cnt_rdata_o     (port_cnt_rdata),
      .mac_cnt_hit_o        (mac_cnt_hit),
      .mac_cnt_rdata_o      (mac_cnt_rdata),
      .cnt_learn_full_o     (cnt_learn_full),
      .cnt_no_cell_o        (cnt_no_cell),
      .cnt_cpu_tx_err_o     (cnt_cpu_tx_err),
      .cnt_cpu_rx_overflow_o(cnt_cpu_rx_overflow),
      .cnt_cpu_rx_drop_o    (cnt_cpu_rx_drop),
      .mac_cnt_i            (mac_cnt_i),
      .mac_cnt_clr_o        (mac_cnt_clr_o),
      .learn_full_i         (learn_full_i),
      .no_cell_i            (no_cell_i),
      .cpu_tx_err_i         (cpu_tx_err_i),
      .blocked_i            (blocked_i),
      .tail_drop_i          (tail_drop_i),
      .discard_i            (discard_i),
      .purge_discard_i      (purge_discard_i),
      .rx_frame_stored_i    (rx_frame_stored_i),
      .rx_overflow_i        (rx_overflow_i),
      .rx_dropped_i         (rx_dropped_i),
      .engine_cnt_max_i     (engine_cnt_max),
      .link_up_i            (link_up_i),
      .ring_irq_i           (ring_irq_i),
      .irq_mask_i           (irq_mask_q),
      .irq_status_o         (irq_status),
      .irq_o                (irq_o)
  );

  // checks
  `LRS_ASSERT(EnableNeedsSelect, penable_i |-> psel_i, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(ApbKnown, {psel_i, penable_i}, clk_i, rst_ni)
  `LRS_ASSERT(RingPointersLocked, rx_run_q |-> !rx_current_we_o && $stable({rx_start_q, rx_stop_q})
                                  || $past(!rx_run_q), clk_i, rst_ni)
  `LRS_ASSERT(ApbRequestHeld, psel_i && penable_i |-> $stable
                              ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)
  `LRS_ASSERT(ResponseOnlyInAccess, !(psel_i && penable_i) |-> prdata_o == '0 && !pslverr_o, clk_i,
              rst_ni)
  `LRS_ASSERT(ManagerHeldWhileEnabled, ring_cfg_o.enable |=> $stable(ctrl_q[CtrlRingManager]),
              clk_i, rst_ni)
  `LRS_ASSERT(RingStateLegal,
              ring_cfg_o.enable |-> ring_state_i[0] != 2'd3 && ring_state_i[1] != 2'd3, clk_i,
              rst_ni)
  `LRS_ASSERT(
      RingPort0State,
      ring_cfg_o.enable && ring_follow_q && link_up_i[0] && !rmii_down_i[0] && !silent_i[0] |-> state_o[0] == ring_state_i[0],
      clk_i, rst_ni)
  `LRS_ASSERT(
      RingPort1State,
      ring_cfg_o.enable && ring_follow_q && link_up_i[1] && !rmii_down_i[1] && !silent_i[1] |-> state_o[1] == ring_state_i[1],
      clk_i, rst_ni)
  `LRS_ASSERT(SilentPort0Disabled, silent_i[0] |-> state_o[0] == PORT_DISABLED, clk_i, rst_ni)
  `LRS_ASSERT(SilentPort1Disabled, silent_i[1] |-> state_o[1] == PORT_DISABLED, clk_i, rst_ni)

endmodule
