// Register map, byte addresses on APB
package lrs_regs_pkg;

  localparam int unsigned ApbAddrW = 12;

  typedef logic [ApbAddrW-1:0] reg_addr_t;
  // Bit positions of fields. A field is one bit wide unless a width named after it follows.
  typedef int unsigned bit_pos_t;

  // identification
  localparam reg_addr_t RegId = 12'h000;
  localparam reg_addr_t RegVersion = 12'h004;
  localparam logic [31:0] IdValue = 32'h4C52_5357;
  localparam logic [31:0] VersionValue = 32'h0001_0000;  // release 1.0

  // switch control
  localparam reg_addr_t RegCtrl = 12'h008;
  localparam bit_pos_t CtrlCpuBcast = 0;
  localparam bit_pos_t CtrlCpuPromisc = 1;
  localparam bit_pos_t CtrlRingManager = 2;
  localparam int unsigned CtrlW = 3;
  localparam logic [31:0] CtrlReset = 32'h0000_0001;

  localparam reg_addr_t RegStationLo = 12'h00C;  // address bits [31:0]
  localparam reg_addr_t RegStationHi = 12'h010;  // address bits [47:32]
  localparam reg_addr_t RegMcastLo = 12'h014;  // bins 31..0
  localparam reg_addr_t RegMcastHi = 12'h018;  // bins 63..32
  localparam reg_addr_t RegPcpMap = 12'h01C;  // two bits per PCP value
  localparam logic [31:0] PcpMapReset = 32'h0000_FA50;
  localparam reg_addr_t RegRingEtype = 12'h020;
  localparam reg_addr_t RegRingGroupLo = 12'h024;
  localparam reg_addr_t RegRingGroupHi = 12'h028;

  // ports
  localparam reg_addr_t RegPortState = 12'h030;  // two bits per port, software control
  localparam logic [31:0] PortStateReset = 32'h0000_02A5;
  localparam reg_addr_t RegPortStatus = 12'h034;  // read only
  localparam bit_pos_t PortStatusLink = 16;  // link up, one bit per MAC port
  localparam bit_pos_t PortStatusDown = 20;  // RMII domain in reset, one bit per MAC port
  localparam int unsigned PortStatusLinkW = 4;
  localparam int unsigned PortStatusDownW = 4;
  localparam reg_addr_t RegDefaultPrio = 12'h038;  // two bits per port

  // forwarding database commands
  localparam reg_addr_t RegFdbMacLo = 12'h040;
  localparam reg_addr_t RegFdbMacHi = 12'h044;
  localparam reg_addr_t RegFdbEntry = 12'h048;  // port, static, epoch, age, valid
  localparam bit_pos_t FdbEntryPort = 0;
  localparam int unsigned FdbEntryPortW = 3;
  localparam bit_pos_t FdbEntryStatic = 3;
  localparam bit_pos_t FdbEntryEpoch = 4;
  localparam int unsigned FdbEntryEpochW = 4;
  localparam bit_pos_t FdbEntryAge = 8;
  localparam bit_pos_t FdbEntryValid = 9;
  localparam reg_addr_t RegFdbCmd = 12'h04C;  // write starts, read gives busy and result
  localparam bit_pos_t FdbCmdBusy = 31;
  localparam bit_pos_t FdbCmdCode = 0;  // command on write, result on read
  localparam int unsigned FdbCmdCodeW = 2;
  localparam reg_addr_t RegFdbFlush = 12'h050;  // port mask, write only
  localparam reg_addr_t RegFdbAgePeriod = 12'h054;  // milliseconds, 0 turns aging off
  localparam int unsigned AgePeriodW = 20;
  localparam logic [31:0] AgePeriodReset = 32'd300_000;

  // global counters
  localparam reg_addr_t RegCntLearnFull = 12'h060;
  localparam reg_addr_t RegCntNoCell = 12'h064;
  localparam reg_addr_t RegFreeCells = 12'h068;  // read only
  localparam reg_addr_t RegCntCpuTxErr = 12'h06C;
  localparam reg_addr_t RegCntCpuRxOverflow = 12'h070;
  localparam reg_addr_t RegCntCpuRxDrop = 12'h074;

  // per-port counters, 0x080 + 0x10 * port
  localparam reg_addr_t RegPortCntBase = 12'h080;
  localparam int unsigned PortCntStride = 16;
  localparam int unsigned PortCntBlocked = 0;
  localparam int unsigned PortCntTailDrop = 4;
  localparam int unsigned PortCntDiscard = 8;
  localparam int unsigned NumPortCnt = 3;

  // tail-drop thresholds in cells, 0x100 + 0x20 * port + 4 * queue
  localparam reg_addr_t RegThreshBase = 12'h100;
  localparam int unsigned ThreshPortStride = 32;
  localparam logic [31:0] ThreshReset = 32'd96;

  // MAC counters, 0x200 + 0x40 * port + 4 * counter
  localparam reg_addr_t RegMacCntBase = 12'h200;
  localparam int unsigned MacCntStride = 64;

  // CPU receive ring, in pages of 256 bytes
  localparam int unsigned RxPages = 64;
  localparam int unsigned RxPageBytes = 256;
  localparam reg_addr_t RegRxCtrl = 12'h0D0;
  localparam bit_pos_t RxCtrlRun = 0;
  localparam logic [31:0] RxCtrlReset = 32'h0000_0001;
  localparam reg_addr_t RegRxStart = 12'h0D4;
  localparam logic [31:0] RxStartReset = 32'h0000_0000;
  localparam reg_addr_t RegRxStop = 12'h0D8;
  localparam logic [31:0] RxStopReset = 32'h0000_0040;
  localparam reg_addr_t RegRxCurrent = 12'h0DC;
  localparam logic [31:0] RxCurrentReset = 32'h0000_0000;
  localparam reg_addr_t RegRxBoundary = 12'h0E0;  // read only
  localparam logic [31:0] RxBoundaryReset = 32'h0000_0000;
  localparam reg_addr_t RegRxUsed = 12'h0E4;  // read only
  localparam logic [31:0] RxUsedReset = 32'h0000_0000;
  localparam bit_pos_t RxPage = 0;  // start, current and boundary
  localparam int unsigned RxPageW = 6;
  localparam bit_pos_t RxCount = 0;  // stop and used
  localparam int unsigned RxCountW = 7;

  // first word of a frame in the ring
  localparam bit_pos_t RxHdrValid = 0;
  localparam bit_pos_t RxHdrGroup = 5;
  localparam bit_pos_t RxHdrNext = 8;
  localparam int unsigned RxHdrNextW = 8;
  localparam bit_pos_t RxHdrLen = 16;
  localparam int unsigned RxHdrLenW = 16;

  // interrupts
  localparam reg_addr_t RegIrqStatus = 12'h0E8;  // write one to clear
  localparam logic [31:0] IrqStatusReset = 32'h0000_0000;
  localparam reg_addr_t RegIrqMask = 12'h0EC;
  localparam logic [31:0] IrqMaskReset = 32'h0000_0000;
  localparam int unsigned NumIrq = 8;
  localparam bit_pos_t IrqRxFrame = 0;
  localparam bit_pos_t IrqCpuTxErr = 1;
  localparam bit_pos_t IrqRxOverflow = 2;
  localparam bit_pos_t IrqCntMax = 3;
  localparam bit_pos_t IrqRingState = 4;
  localparam bit_pos_t IrqTestLoss = 5;
  localparam bit_pos_t IrqOtherManager = 6;
  localparam bit_pos_t IrqLinkChange = 7;

  // ring engine, 0x300 to 0x380
  localparam reg_addr_t RegRingCtrl = 12'h300;
  localparam bit_pos_t RingCtrlEnable = 0;
  localparam bit_pos_t RingCtrlSwap = 1;  // primary port 1, secondary port 0
  localparam logic [31:0] RingCtrlReset = 32'h0000_0000;
  localparam reg_addr_t RegRingInterval = 12'h304;  // test interval in microseconds
  localparam logic [31:0] RingIntervalReset = 32'd100;
  localparam reg_addr_t RegRingThreshold = 12'h308;  // misses that open the ring
  localparam logic [31:0] RingThresholdReset = 32'd3;
  localparam reg_addr_t RegRingRepeat = 12'h30C;  // repeat count and spacing
  localparam bit_pos_t RingRepeatCount = 0;
  localparam int unsigned RingRepeatCountW = 4;
  localparam bit_pos_t RingRepeatSpacing = 16;  // microseconds
  localparam int unsigned RingRepeatSpacingW = 16;
  localparam logic [31:0] RingRepeatReset = 32'h007C_0003;
  localparam reg_addr_t RegRingWindow = 12'h310;  // drop window margin in microseconds
  localparam logic [31:0] RingWindowReset = 32'd16;
  localparam reg_addr_t RegRingStatus = 12'h314;  // read only
  localparam bit_pos_t RingStatusState = 0;
  localparam int unsigned RingStatusStateW = 2;
  localparam bit_pos_t RingStatusOtherManager = 2;
  localparam bit_pos_t RingStatusOneWay = 3;
  localparam bit_pos_t RingStatusHeld = 4;  // one bit per ring port
  localparam int unsigned RingStatusHeldW = 2;
  localparam bit_pos_t RingStatusHold = 6;  // enable written, quiet time still running
  localparam bit_pos_t RingStatusSilent = 7;  // one bit per ring port
  localparam int unsigned RingStatusSilentW = 2;
  localparam reg_addr_t RegRingSeq = 12'h318;  // read only
  localparam bit_pos_t RingSeqTest = 0;
  localparam int unsigned RingSeqTestW = 16;
  localparam bit_pos_t RingSeqTopo = 16;
  localparam int unsigned RingSeqTopoW = 16;
  localparam reg_addr_t RegRingMiss = 12'h31C;  // read only, four bits per count
  localparam bit_pos_t RingMissShared = 0;
  localparam int unsigned RingMissSharedW = 4;
  localparam bit_pos_t RingMissDir0 = 4;
  localparam int unsigned RingMissDir0W = 4;
  localparam bit_pos_t RingMissDir1 = 8;
  localparam int unsigned RingMissDir1W = 4;
  // round trip of direction d, sent on port d: last, minimum, maximum, read only
  localparam reg_addr_t RegRingRttBase = 12'h320;
  localparam int unsigned RingRttStride = 16;
  localparam int unsigned RingRttLast = 0;
  localparam int unsigned RingRttMin = 4;
  localparam int unsigned RingRttMax = 8;
  // ring counters, 0x340 + 4 * k in the order of lrs_ring_pkg::ring_cnt_e
  localparam reg_addr_t RegRingCntBase = 12'h340;
  // restart hold in microseconds, enough for the largest ring by default
  localparam reg_addr_t RegRingHold = 12'h380;
  localparam logic [31:0] RingHoldReset = 32'(lrs_ring_pkg::RingSwitchesMax * lrs_ring_pkg::HoldPerSwitchUs);

endpackage
