// Compares every constant of sw/lrs_regs.h, read through DPI-C, with the RTL register package
`timescale 1ns / 1ps
module tb_header;
  import lrs_regs_pkg::*;

  import "DPI-C" function int lrs_header_count();
  import "DPI-C" function int unsigned lrs_header_value(input int index);

  function automatic longint unsigned mask(int unsigned position, int unsigned width);
    return ((64'd1 << width) - 1) << position;
  endfunction

  typedef struct {
    string name;
    longint unsigned value;
  } entry_t;

  entry_t expected[$];

  function automatic void add(string name, longint unsigned value);
    expected.push_back('{name, value});
  endfunction

  initial begin
    automatic int errors = 0;

    add("LRS_REG_ID", RegId);
    add("LRS_REG_VERSION", RegVersion);
    add("LRS_ID_VALUE", IdValue);
    add("LRS_VERSION_VALUE", VersionValue);
    add("LRS_REG_CTRL", RegCtrl);
    add("LRS_CTRL_CPU_BCAST_POS", CtrlCpuBcast);
    add("LRS_CTRL_CPU_BCAST_MASK", mask(CtrlCpuBcast, 1));
    add("LRS_CTRL_CPU_PROMISC_POS", CtrlCpuPromisc);
    add("LRS_CTRL_CPU_PROMISC_MASK", mask(CtrlCpuPromisc, 1));
    add("LRS_CTRL_RING_MANAGER_POS", CtrlRingManager);
    add("LRS_CTRL_RING_MANAGER_MASK", mask(CtrlRingManager, 1));
    add("LRS_CTRL_W", CtrlW);
    add("LRS_CTRL_RESET", CtrlReset);
    add("LRS_REG_STATION_LO", RegStationLo);
    add("LRS_REG_STATION_HI", RegStationHi);
    add("LRS_REG_MCAST_LO", RegMcastLo);
    add("LRS_REG_MCAST_HI", RegMcastHi);
    add("LRS_REG_PCP_MAP", RegPcpMap);
    add("LRS_PCP_MAP_RESET", PcpMapReset);
    add("LRS_REG_RING_ETYPE", RegRingEtype);
    add("LRS_REG_RING_GROUP_LO", RegRingGroupLo);
    add("LRS_REG_RING_GROUP_HI", RegRingGroupHi);
    add("LRS_REG_PORT_STATE", RegPortState);
    add("LRS_PORT_STATE_RESET", PortStateReset);
    add("LRS_REG_PORT_STATUS", RegPortStatus);
    add("LRS_PORT_STATUS_LINK_POS", PortStatusLink);
    add("LRS_PORT_STATUS_LINK_MASK", mask(PortStatusLink, PortStatusLinkW));
    add("LRS_PORT_STATUS_DOWN_POS", PortStatusDown);
    add("LRS_PORT_STATUS_DOWN_MASK", mask(PortStatusDown, PortStatusDownW));
    add("LRS_REG_DEFAULT_PRIO", RegDefaultPrio);
    add("LRS_REG_FDB_MAC_LO", RegFdbMacLo);
    add("LRS_REG_FDB_MAC_HI", RegFdbMacHi);
    add("LRS_REG_FDB_ENTRY", RegFdbEntry);
    add("LRS_FDB_ENTRY_PORT_POS", FdbEntryPort);
    add("LRS_FDB_ENTRY_PORT_MASK", mask(FdbEntryPort, FdbEntryPortW));
    add("LRS_FDB_ENTRY_STATIC_POS", FdbEntryStatic);
    add("LRS_FDB_ENTRY_STATIC_MASK", mask(FdbEntryStatic, 1));
    add("LRS_FDB_ENTRY_EPOCH_POS", FdbEntryEpoch);
    add("LRS_FDB_ENTRY_EPOCH_MASK", mask(FdbEntryEpoch, FdbEntryEpochW));
    add("LRS_FDB_ENTRY_AGE_POS", FdbEntryAge);
    add("LRS_FDB_ENTRY_AGE_MASK", mask(FdbEntryAge, 1));
    add("LRS_FDB_ENTRY_VALID_POS", FdbEntryValid);
    add("LRS_FDB_ENTRY_VALID_MASK", mask(FdbEntryValid, 1));
    add("LRS_REG_FDB_CMD", RegFdbCmd);
    add("LRS_FDB_CMD_BUSY_POS", FdbCmdBusy);
    add("LRS_FDB_CMD_BUSY_MASK", mask(FdbCmdBusy, 1));
    add("LRS_FDB_CMD_CODE_POS", FdbCmdCode);
    add("LRS_FDB_CMD_CODE_MASK", mask(FdbCmdCode, FdbCmdCodeW));
    add("LRS_REG_FDB_FLUSH", RegFdbFlush);
    add("LRS_REG_FDB_AGE_PERIOD", RegFdbAgePeriod);
    add("LRS_AGE_PERIOD_W", AgePeriodW);
    add("LRS_AGE_PERIOD_RESET", AgePeriodReset);
    add("LRS_REG_CNT_LEARN_FULL", RegCntLearnFull);
    add("LRS_REG_CNT_NO_CELL", RegCntNoCell);
    add("LRS_REG_FREE_CELLS", RegFreeCells);
    add("LRS_REG_CNT_CPU_TX_ERR", RegCntCpuTxErr);
    add("LRS_REG_CNT_CPU_RX_OVERFLOW", RegCntCpuRxOverflow);
    add("LRS_REG_CNT_CPU_RX_DROP", RegCntCpuRxDrop);
    add("LRS_REG_PORT_CNT_BASE", RegPortCntBase);
    add("LRS_PORT_CNT_STRIDE", PortCntStride);
    add("LRS_PORT_CNT_BLOCKED", PortCntBlocked);
    add("LRS_PORT_CNT_TAIL_DROP", PortCntTailDrop);
    add("LRS_PORT_CNT_DISCARD", PortCntDiscard);
    add("LRS_NUM_PORT_CNT", NumPortCnt);
    add("LRS_REG_THRESH_BASE", RegThreshBase);
    add("LRS_THRESH_PORT_STRIDE", ThreshPortStride);
    add("LRS_THRESH_RESET", ThreshReset);
    add("LRS_REG_MAC_CNT_BASE", RegMacCntBase);
    add("LRS_MAC_CNT_STRIDE", MacCntStride);
    add("LRS_RX_PAGES", RxPages);
    add("LRS_RX_PAGE_BYTES", RxPageBytes);
    add("LRS_REG_RX_CTRL", RegRxCtrl);
    add("LRS_RX_CTRL_RUN_POS", RxCtrlRun);
    add("LRS_RX_CTRL_RUN_MASK", mask(RxCtrlRun, 1));
    add("LRS_RX_CTRL_RESET", RxCtrlReset);
    add("LRS_REG_RX_START", RegRxStart);
    add("LRS_RX_START_RESET", RxStartReset);
    add("LRS_REG_RX_STOP", RegRxStop);
    add("LRS_RX_STOP_RESET", RxStopReset);
    add("LRS_REG_RX_CURRENT", RegRxCurrent);
    add("LRS_RX_CURRENT_RESET", RxCurrentReset);
    add("LRS_REG_RX_BOUNDARY", RegRxBoundary);
    add("LRS_RX_BOUNDARY_RESET", RxBoundaryReset);
    add("LRS_REG_RX_USED", RegRxUsed);
    add("LRS_RX_USED_RESET", RxUsedReset);
    add("LRS_RX_PAGE_POS", RxPage);
    add("LRS_RX_PAGE_MASK", mask(RxPage, RxPageW));
    add("LRS_RX_COUNT_POS", RxCount);
    add("LRS_RX_COUNT_MASK", mask(RxCount, RxCountW));
    add("LRS_RX_HDR_VALID_POS", RxHdrValid);
    add("LRS_RX_HDR_VALID_MASK", mask(RxHdrValid, 1));
    add("LRS_RX_HDR_GROUP_POS", RxHdrGroup);
    add("LRS_RX_HDR_GROUP_MASK", mask(RxHdrGroup, 1));
    add("LRS_RX_HDR_NEXT_POS", RxHdrNext);
    add("LRS_RX_HDR_NEXT_MASK", mask(RxHdrNext, RxHdrNextW));
    add("LRS_RX_HDR_LEN_POS", RxHdrLen);
    add("LRS_RX_HDR_LEN_MASK", mask(RxHdrLen, RxHdrLenW));
    add("LRS_REG_IRQ_STATUS", RegIrqStatus);
    add("LRS_IRQ_STATUS_RESET", IrqStatusReset);
    add("LRS_REG_IRQ_MASK", RegIrqMask);
    add("LRS_IRQ_MASK_RESET", IrqMaskReset);
    add("LRS_NUM_IRQ", NumIrq);
    add("LRS_IRQ_RX_FRAME_POS", IrqRxFrame);
    add("LRS_IRQ_RX_FRAME_MASK", mask(IrqRxFrame, 1));
    add("LRS_IRQ_CPU_TX_ERR_POS", IrqCpuTxErr);
    add("LRS_IRQ_CPU_TX_ERR_MASK", mask(IrqCpuTxErr, 1));
    add("LRS_IRQ_RX_OVERFLOW_POS", IrqRxOverflow);
    add("LRS_IRQ_RX_OVERFLOW_MASK", mask(IrqRxOverflow, 1));
    add("LRS_IRQ_CNT_MAX_POS", IrqCntMax);
    add("LRS_IRQ_CNT_MAX_MASK", mask(IrqCntMax, 1));
    add("LRS_IRQ_RING_STATE_POS", IrqRingState);
    add("LRS_IRQ_RING_STATE_MASK", mask(IrqRingState, 1));
    add("LRS_IRQ_TEST_LOSS_POS", IrqTestLoss);
    add("LRS_IRQ_TEST_LOSS_MASK", mask(IrqTestLoss, 1));
    add("LRS_IRQ_OTHER_MANAGER_POS", IrqOtherManager);
    add("LRS_IRQ_OTHER_MANAGER_MASK", mask(IrqOtherManager, 1));
    add("LRS_IRQ_LINK_CHANGE_POS", IrqLinkChange);
    add("LRS_IRQ_LINK_CHANGE_MASK", mask(IrqLinkChange, 1));
    add("LRS_APB_ADDR_W", ApbAddrW);
    add("LRS_PORT_STATUS_LINK_W", PortStatusLinkW);
    add("LRS_PORT_STATUS_DOWN_W", PortStatusDownW);
    add("LRS_FDB_ENTRY_PORT_W", FdbEntryPortW);
    add("LRS_FDB_ENTRY_EPOCH_W", FdbEntryEpochW);
    add("LRS_FDB_CMD_CODE_W", FdbCmdCodeW);
    add("LRS_RX_PAGE_W", RxPageW);
    add("LRS_RX_COUNT_W", RxCountW);
    add("LRS_RX_HDR_NEXT_W", RxHdrNextW);
    add("LRS_RX_HDR_LEN_W", RxHdrLenW);

    if (lrs_header_count() != expected.size()) begin
      $display("ERROR: the header table has %0d values, the testbench %0d", lrs_header_count(),
               expected.size());
      errors++;
    end
    foreach (expected[i]) begin
      automatic longint unsigned got = 64'(lrs_header_value(i));
      if (got != expected[i].value) begin
        $display("ERROR: %s is 0x%0h in the header and 0x%0h in the package", expected[i].name,
                 got, expected[i].value);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "FAIL: %0d header values differ", errors);
    $display("PASSED: tb_header, %0d values", expected.size());
    $finish;
  end

endmodule
