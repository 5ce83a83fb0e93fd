// Switch counters and interrupts of the register file
//
// The event inputs are registered, then counted into saturating counters that an APB write
// clears. The port and MAC counter regions are decoded and read here, and the MAC counter clears
// go out in the access phase. Interrupt causes collect into the status register, which the mask
// gates onto irq_o.
module lrs_regs_cnt
  import lrs_pkg::*;
  import lrs_regs_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  reg_addr_t                                                addr_i,
    input  logic                                                     write_i,
    input  logic                                                     byte0_en_i,
    input  logic                    [     NumIrq-1:0]                irq_clear_i,
    output logic                                                     port_cnt_hit_o,
    output logic                    [           31:0]                port_cnt_rdata_o,
    output logic                                                     mac_cnt_hit_o,
    output logic                    [           31:0]                mac_cnt_rdata_o,
    output logic                    [           31:0]                cnt_learn_full_o,
    output logic                    [           31:0]                cnt_no_cell_o,
    output logic                    [           31:0]                cnt_cpu_tx_err_o,
    output logic                    [           31:0]                cnt_cpu_rx_overflow_o,
    output logic                    [           31:0]                cnt_cpu_rx_drop_o,
    input  mac_cnt_t                [NumMacPorts-1:0]                mac_cnt_i,
    output logic                    [NumMacPorts-1:0][NumMacCnt-1:0] mac_cnt_clr_o,
    input  logic                                                     learn_full_i,
    input  logic                    [ NumSources-1:0]                no_cell_i,
    input  logic                                                     cpu_tx_err_i,
    input  logic                    [   NumPorts-1:0]                blocked_i,
    input  logic                    [   NumPorts-1:0]                tail_drop_i,
    input  logic                    [   NumPorts-1:0]                discard_i,
    input  logic                    [   NumPorts-1:0]                purge_discard_i,
    input  logic                                                     rx_frame_stored_i,
    input  logic                                                     rx_overflow_i,
    input  logic                                                     rx_dropped_i,
    input  logic                                                     engine_cnt_max_i,
    input  logic                    [NumMacPorts-1:0]                link_up_i,
    input  lrs_ring_pkg::ring_irq_t                                  ring_irq_i,
    input  logic                    [     NumIrq-1:0]                irq_mask_i,
    output logic                    [     NumIrq-1:0]                irq_status_o,
    output logic                                                     irq_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned NumGlobalCnt = 5;
  localparam int unsigned CntLearnFull = 0;
  localparam int unsigned CntNoCell = 1;
  localparam int unsigned CntCpuTxErr = 2;
  localparam int unsigned CntCpuRxOverflow = 3;
  localparam int unsigned CntCpuRxDrop = 4;

  typedef logic [2:0] cnt_step_t;

  // region decode
  localparam int unsigned PortCntShift = $clog2(PortCntStride);
  localparam int unsigned MacCntShift = $clog2(MacCntStride);
  localparam reg_addr_t PortCntEnd = reg_addr_t'(32'(RegPortCntBase) + NumPorts * PortCntStride);
  localparam reg_addr_t MacCntEnd = reg_addr_t'(32'(RegMacCntBase) + NumMacPorts * MacCntStride);
  localparam int unsigned PortSlots = 8;
  localparam int unsigned PortCntSlots = 4;
  localparam int unsigned MacCntSlots = 16;

  logic port_cnt_hit, mac_cnt_hit;
  logic [2:0] cnt_port;
  logic [1:0] cnt_sel, mac_port;
  logic [3:0] mac_sel;

  assign cnt_port = addr_i[PortCntShift+:3];
  assign cnt_sel = addr_i[2+:2];
  assign port_cnt_hit = addr_i >= RegPortCntBase && addr_i < PortCntEnd &&
      32'(cnt_sel) < NumPortCnt;

  assign mac_port = addr_i[MacCntShift+:2];
  assign mac_sel = addr_i[2+:4];
  assign mac_cnt_hit = addr_i >= RegMacCntBase && addr_i < MacCntEnd && 32'(mac_sel) < NumMacCnt;

  // switch counters
  // Events are registered before they are counted, because tail drops come straight from the
  // egress accept adders and would otherwise share a cycle with the counter carry chain.
  logic learn_full_q, cpu_tx_err_q, rx_overflow_q, rx_dropped_q;
  logic [NumSources-1:0] no_cell_q;
  logic [NumPorts-1:0] blocked_q, tail_drop_q, discard_q, purge_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_full_q <= 1'b0;
      cpu_tx_err_q <= 1'b0;
      rx_overflow_q <= 1'b0;
      rx_dropped_q <= 1'b0;
      no_cell_q    <= '0;
      blocked_q    <= '0;
      tail_drop_q  <= '0;
      discard_q    <= '0;
      purge_discard_q <= '0;
    end else begin
      learn_full_q <= learn_full_i;
      cpu_tx_err_q <= cpu_tx_err_i;
      rx_overflow_q <= rx_overflow_i;
      rx_dropped_q <= rx_dropped_i;
      no_cell_q    <= no_cell_i;
      blocked_q    <= blocked_i;
      tail_drop_q  <= tail_drop_i;
      discard_q    <= discard_i;
      purge_discard_q <= purge_discard_i;
    end
  end

  logic [NumGlobalCnt-1:0][31:0] global_cnt_q;
  logic [NumPorts-1:0][NumPortCnt-1:0][31:0] port_cnt_q;
  logic [NumGlobalCnt-1:0] global_clr;
  cnt_step_t [NumGlobalCnt-1:0] global_step;
  logic [NumPorts-1:0][NumPortCnt-1:0] port_clr;
  cnt_step_t [NumPorts-1:0][NumPortCnt-1:0] port_step;

  always_comb begin
    global_clr = '0;
    if (write_i) begin
      global_clr[CntLearnFull] = (addr_i == RegCntLearnFull);
      global_clr[CntNoCell] = (addr_i == RegCntNoCell);
      global_clr[CntCpuTxErr] = (addr_i == RegCntCpuTxErr);
      global_clr[CntCpuRxOverflow] = (addr_i == RegCntCpuRxOverflow);
      global_clr[CntCpuRxDrop] = (addr_i == RegCntCpuRxDrop);
    end
    global_step[CntLearnFull] = cnt_step_t'(learn_full_q);
    global_step[CntNoCell] = cnt_step_t'($countones(no_cell_q));
    global_step[CntCpuTxErr] = cnt_step_t'(cpu_tx_err_q);
    global_step[CntCpuRxOverflow] = cnt_step_t'(rx_overflow_q);
    global_step[CntCpuRxDrop] = cnt_step_t'(rx_dropped_q);

    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned c = 0; c < NumPortCnt; c++) begin
        port_clr[p][c] = write_i && port_cnt_hit && 32'(cnt_port) == p && 32'(cnt_sel) == c;
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_step[p][PortCntBlocked/4]  = cnt_step_t'(blocked_q[p]);
      port_step[p][PortCntTailDrop/4] = cnt_step_t'(tail_drop_q[p]);
      port_step[p][PortCntDiscard/4]  = cnt_step_t'(discard_q[p]) + cnt_step_t'(purge_discard_q[p]);
    end
  end

  // A clearing write and an event in the same cycle leave the counter at the event's count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_cnt_q <= '0;
      port_cnt_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < NumGlobalCnt; i++) begin
        global_cnt_q[i] <= global_clr[i] ? 32'(global_step[i]) :
            sat_inc(global_cnt_q[i], 32'(global_step[i]));
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned c = 0; c < NumPortCnt; c++) begin
          port_cnt_q[p][c] <= port_clr[p][c] ? 32'(port_step[p][c]) :
              sat_inc(port_cnt_q[p][c], 32'(port_step[p][c]));
        end
      end
    end
  end

  assign cnt_learn_full_o = global_cnt_q[CntLearnFull];
  assign cnt_no_cell_o = global_cnt_q[CntNoCell];
  assign cnt_cpu_tx_err_o = global_cnt_q[CntCpuTxErr];
  assign cnt_cpu_rx_overflow_o = global_cnt_q[CntCpuRxOverflow];
  assign cnt_cpu_rx_drop_o = global_cnt_q[CntCpuRxDrop];

  // MAC counter clears, in the access phase so the MAC sees the same-cycle rule
  always_comb begin
    for (int unsigned p = 0; p < NumMacPorts; p++) begin
      for (int unsigned c = 0; c < NumMacCnt; c++) begin
        mac_cnt_clr_o[p][c] = write_i && mac_cnt_hit && 32'(mac_port) == p && 32'(mac_sel) == c;
      end
    end
  end

  // counter read trees, padded to whole address fields
  logic [  PortSlots-1:0][PortCntSlots-1:0][31:0] port_word;
  logic [NumMacPorts-1:0][ MacCntSlots-1:0][31:0] mac_word;

  always_comb begin
    port_word = '0;
    mac_word  = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned c = 0; c < NumPortCnt; c++) begin
        port_word[p][c] = port_cnt_q[p][c];
      end
    end
    for (int unsigned p = 0; p < NumMacPorts; p++) begin
      for (int unsigned c = 0; c < NumMacCnt; c++) begin
        mac_word[p][c] = mac_cnt_i[p][c];
      end
    end
  end

  assign port_cnt_hit_o = port_cnt_hit;
  assign port_cnt_rdata_o = port_word[cnt_port][cnt_sel];
  assign mac_cnt_hit_o = mac_cnt_hit;
  assign mac_cnt_rdata_o = mac_word[mac_port][mac_sel];

  // counters at their limit
  // The compares are split over two stages, so neither the counter adders nor the MAC count
  // outputs see a 32-bit AND in the same cycle. A limit counts once, when it is reached. The ring
  // counters are staged the same way in lrs_regs_ring.
  localparam int unsigned NumSwitchCnt = NumGlobalCnt + NumPorts * NumPortCnt;
  localparam int unsigned NumAllCnt = NumSwitchCnt + NumMacPorts * NumMacCnt;

  logic [NumAllCnt-1:0] at_max_q, was_max_q;
  logic cnt_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_max_q  <= '0;
      was_max_q <= '0;
      cnt_max_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < NumGlobalCnt; i++) begin
        at_max_q[i] <= &global_cnt_q[i];
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        for (int unsigned c = 0; c < NumPortCnt; c++) begin
          at_max_q[NumGlobalCnt+p*NumPortCnt+c] <= &port_cnt_q[p][c];
        end
      end
      for (int unsigned p = 0; p < NumMacPorts; p++) begin
        for (int unsigned c = 0; c < NumMacCnt; c++) begin
          at_max_q[NumSwitchCnt+p*NumMacCnt+c] <= &mac_cnt_i[p][c];
        end
      end
      was_max_q <= at_max_q;
      cnt_max_q <= |(at_max_q & ~was_max_q) || engine_cnt_max_i;
    end
  end

  // interrupts
  logic [NumMacPorts-1:0] link_q;
  logic [NumIrq-1:0] irq_cause, irq_clear, irq_status_q;
  logic irq_q;

  always_comb begin
    irq_cause = '0;
    irq_cause[IrqRxFrame] = rx_frame_stored_i;
    irq_cause[IrqCpuTxErr] = cpu_tx_err_q;
    irq_cause[IrqRxOverflow] = rx_overflow_q;
    irq_cause[IrqCntMax] = cnt_max_q;
    irq_cause[IrqRingState] = ring_irq_i.state_change;
    irq_cause[IrqTestLoss] = ring_irq_i.test_loss;
    irq_cause[IrqOtherManager] = ring_irq_i.other_manager;
    irq_cause[IrqLinkChange] = link_q != link_up_i;
    irq_clear = (write_i && addr_i == RegIrqStatus && byte0_en_i) ? irq_clear_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= '0;
      irq_status_q <= IrqStatusReset[NumIrq-1:0];
      irq_q <= 1'b0;
    end else begin
      link_q <= link_up_i;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_cause;
      irq_q <= |(irq_status_q & irq_mask_i);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_o = irq_q;

  // checks
  `LRS_ASSERT(OneMacClear, $onehot0(mac_cnt_clr_o), clk_i, rst_ni)
  `LRS_ASSERT(OnePortClear, $onehot0(port_clr), clk_i, rst_ni)
  `LRS_ASSERT(MaskedCauseRaisesIrq, |(irq_cause & irq_mask_i) ##1 $stable(irq_mask_i) |=> irq_o,
              clk_i, rst_ni)

endmodule
