// Ring engine registers, 0x300 to 0x380
//
// The protocol settings are stored clamped to the ring engine's limits, so the engine never sees
// a value it cannot run, and they are frozen while the engine is enabled. Status comes straight
// from the engine, and the ring counters count its event pulses. The parent register file
// samples the read data and decides the access error from the flags given here.
module lrs_regs_ring
  import lrs_pkg::*;
  import lrs_regs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  reg_addr_t                       addr_i,
    input  logic                            write_i,
    input  logic         [            31:0] wdata_i,
    output logic         [            31:0] rdata_o,
    output logic                            mapped_o,
    output logic                            read_only_o,
    output logic                            locked_o,
    input  logic                            manager_i,
    input  mac_addr_t                       station_i,
    output ring_cfg_t                       cfg_o,
    input  ring_status_t                    status_i,
    input  ring_events_t                    events_i,
    input  logic         [NumRingPorts-1:0] window_drop_i,
    output logic                            cnt_max_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned SelW = 6;
  localparam int unsigned ThresholdW = 4;
  localparam int unsigned WindowW = 16;
  localparam int unsigned RttShift = $clog2(RingRttStride);

  typedef logic [SelW-1:0] sel_t;
  typedef logic [1:0] cnt_step_t;

  localparam sel_t SelCtrl = sel_t'((RegRingCtrl - RegRingCtrl) >> 2);
  localparam sel_t SelInterval = sel_t'((RegRingInterval - RegRingCtrl) >> 2);
  localparam sel_t SelThreshold = sel_t'((RegRingThreshold - RegRingCtrl) >> 2);
  localparam sel_t SelRepeat = sel_t'((RegRingRepeat - RegRingCtrl) >> 2);
  localparam sel_t SelWindow = sel_t'((RegRingWindow - RegRingCtrl) >> 2);
  localparam sel_t SelStatus = sel_t'((RegRingStatus - RegRingCtrl) >> 2);
  localparam sel_t SelSeq = sel_t'((RegRingSeq - RegRingCtrl) >> 2);
  localparam sel_t SelMiss = sel_t'((RegRingMiss - RegRingCtrl) >> 2);
  localparam sel_t SelRtt = sel_t'((RegRingRttBase - RegRingCtrl) >> 2);
  localparam sel_t SelCnt = sel_t'((RegRingCntBase - RegRingCtrl) >> 2);
  localparam sel_t SelHold = sel_t'((RegRingHold - RegRingCtrl) >> 2);

  // Only the word address below the region base is decoded here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_addr;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_addr = ^{addr_i[ApbAddrW-1:SelW+2], addr_i[1:0]};

  sel_t sel;
  logic rtt_hit, cnt_hit;
  logic [$clog2(NumRingCnt)-1:0] cnt_sel;

  assign sel = addr_i[2+:SelW];
  assign rtt_hit = sel >= SelRtt && sel < SelCnt;
  assign cnt_hit = sel >= SelCnt && 32'(sel) < 32'(SelCnt) + NumRingCnt;
  assign cnt_sel = addr_i[2+:$clog2(NumRingCnt)];

  // register state
  logic enable_q, swap_q;
  logic [IntervalW-1:0] interval_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [RingRepeatCountW-1:0] repeats_q;
  logic [RingRepeatSpacingW-1:0] spacing_q;
  logic [WindowW-1:0] window_q;
  logic [RingHoldW-1:0] hold_q;
  logic [NumRingCnt-1:0][31:0] cnt_q;

  // read multiplexer
  // Every word of the region is a slot of one array indexed by the word address, so the read is a
  // balanced tree on the address bits. Only the first slot above the counters is used.
  localparam int unsigned NumWords = 2 ** SelW;
  localparam int unsigned RttOffsetW = RttShift - 2;

  logic [NumWords-1:0][31:0] word;
  logic [NumWords-1:0] word_mapped, word_read_only, word_locked;

  always_comb begin
    word = '0;
    word_mapped = '0;
    word_read_only = '0;
    word_locked = '0;

    word[SelCtrl][RingCtrlEnable] = enable_q;
    word[SelCtrl][RingCtrlSwap] = swap_q;
    word[SelInterval] = 32'(interval_q);
    word[SelThreshold] = 32'(threshold_q);
    word[SelRepeat][RingRepeatCount+:RingRepeatCountW] = repeats_q;
    word[SelRepeat][RingRepeatSpacing+:RingRepeatSpacingW] = spacing_q;
    word[SelWindow] = 32'(window_q);
    word[SelStatus][RingStatusState+:RingStatusStateW] = status_i.state;
    word[SelStatus][RingStatusOtherManager] = status_i.other_manager;
    word[SelStatus][RingStatusOneWay] = status_i.one_way;
    word[SelStatus][RingStatusHeld+:RingStatusHeldW] = status_i.held;
    word[SelStatus][RingStatusHold] = status_i.hold;
    word[SelStatus][RingStatusSilent+:RingStatusSilentW] = status_i.silent;
    word[SelSeq][RingSeqTest+:RingSeqTestW] = status_i.test_seq;
    word[SelSeq][RingSeqTopo+:RingSeqTopoW] = status_i.topo_seq;
    word[SelMiss][RingMissShared+:RingMissSharedW] = status_i.miss_shared;
    word[SelMiss][RingMissDir0+:RingMissDir0W] = status_i.miss_dir[0];
    word[SelMiss][RingMissDir1+:RingMissDir1W] = status_i.miss_dir[1];

    for (int unsigned k = 0; k <= 32'(SelMiss); k++) begin
      word_mapped[k] = 1'b1;
    end
    word_read_only[SelStatus] = 1'b1;
    word_read_only[SelSeq] = 1'b1;
    word_read_only[SelMiss] = 1'b1;
    word_locked[SelInterval] = enable_q;
    word_locked[SelThreshold] = enable_q;
    word_locked[SelRepeat] = enable_q;
    word_locked[SelWindow] = enable_q;

    // round-trip times, one block per direction, with an unmapped last slot
    for (int unsigned d = 0; d < NumDirections; d++) begin
      for (int unsigned o = 0; o < 2 ** RttOffsetW; o++) begin
        word_read_only[32'(SelRtt)+(d<<RttOffsetW)+o] = 1'b1;
      end
      word[32'(SelRtt)+(d<<RttOffsetW)+(RingRttLast>>2)] = status_i.rtt_last[d];
      word[32'(SelRtt)+(d<<RttOffsetW)+(RingRttMin>>2)] = status_i.rtt_min[d];
      word[32'(SelRtt)+(d<<RttOffsetW)+(RingRttMax>>2)] = status_i.rtt_max[d];
      word_mapped[32'(SelRtt)+(d<<RttOffsetW)+(RingRttLast>>2)] = 1'b1;
      word_mapped[32'(SelRtt)+(d<<RttOffsetW)+(RingRttMin>>2)] = 1'b1;
      word_mapped[32'(SelRtt)+(d<<RttOffsetW)+(RingRttMax>>2)] = 1'b1;
    end

    for (int unsigned k = 0; k < NumRingCnt; k++) begin
      word[32'(SelCnt)+k] = cnt_q[k];
      word_mapped[32'(SelCnt)+k] = 1'b1;
    end

    word[SelHold] = 32'(hold_q);
    word_mapped[SelHold] = 1'b1;
  end

  assign rdata_o = word[sel];
  assign mapped_o = word_mapped[sel];
  assign read_only_o = word_read_only[sel];
  assign locked_o = word_locked[sel];

  // clamped write values
  logic [IntervalW-1:0] interval_d;
  logic [ThresholdW-1:0] threshold_d;
  logic [RingRepeatCountW-1:0] repeats_d;
  logic [RingRepeatSpacingW-1:0] spacing_d;

  always_comb begin
    interval_d = wdata_i[IntervalW-1:0];
    if (32'(interval_d) < IntervalMinUs) begin
      interval_d = IntervalW'(IntervalMinUs);
    end else if (32'(interval_d) > IntervalMaxUs) begin
      interval_d = IntervalW'(IntervalMaxUs);
    end

    threshold_d = wdata_i[ThresholdW-1:0];
    if (32'(threshold_d) < ThresholdMin) begin
      threshold_d = ThresholdW'(ThresholdMin);
    end else if (32'(threshold_d) > ThresholdMax) begin
      threshold_d = ThresholdW'(ThresholdMax);
    end

    repeats_d = wdata_i[RingRepeatCount+:RingRepeatCountW];
    if (32'(repeats_d) < RepeatsMin) begin
      repeats_d = RingRepeatCountW'(RepeatsMin);
    end else if (32'(repeats_d) > RepeatsMax) begin
      repeats_d = RingRepeatCountW'(RepeatsMax);
    end

    spacing_d = wdata_i[RingRepeatSpacing+:RingRepeatSpacingW];
    if (32'(spacing_d) < SpacingMinUs) begin
      spacing_d = RingRepeatSpacingW'(SpacingMinUs);
    end
  end

  // configuration registers
  // The swap bit and the protocol settings hold while the engine runs. The restart hold does not.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= RingCtrlReset[RingCtrlEnable];
      swap_q <= RingCtrlReset[RingCtrlSwap];
      interval_q <= RingIntervalReset[IntervalW-1:0];
      threshold_q <= RingThresholdReset[ThresholdW-1:0];
      repeats_q <= RingRepeatReset[RingRepeatCount+:RingRepeatCountW];
      spacing_q <= RingRepeatReset[RingRepeatSpacing+:RingRepeatSpacingW];
      window_q <= RingWindowReset[WindowW-1:0];
      hold_q <= RingHoldReset[RingHoldW-1:0];
    end else if (write_i && !cnt_hit && !rtt_hit) begin
      unique case (sel)
        SelCtrl: begin
          enable_q <= wdata_i[RingCtrlEnable];
          if (!enable_q) begin
            swap_q <= wdata_i[RingCtrlSwap];
          end
        end
        SelInterval: if (!enable_q) interval_q <= interval_d;
        SelThreshold: if (!enable_q) threshold_q <= threshold_d;
        SelRepeat: begin
          if (!enable_q) begin
            repeats_q <= repeats_d;
            spacing_q <= spacing_d;
          end
        end
        SelWindow: if (!enable_q) window_q <= wdata_i[WindowW-1:0];
        SelHold: hold_q <= wdata_i[RingHoldW-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    cfg_o.enable = enable_q;
    cfg_o.manager = manager_i;
    cfg_o.swap = swap_q;
    cfg_o.interval_us = interval_q;
    cfg_o.threshold = threshold_q;
    cfg_o.repeats = repeats_q;
    cfg_o.spacing_us = spacing_q;
    cfg_o.window_us = window_q;
    cfg_o.hold_us = hold_q;
    cfg_o.station = station_i;
  end

  // ring counters
  // Events are registered before they are counted, as for the switch counters.
  ring_events_t events_q;
  logic [NumRingPorts-1:0] window_drop_q;
  cnt_step_t [NumRingCnt-1:0] step;
  logic [NumRingCnt-1:0] clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      window_drop_q <= '0;
    end else begin
      events_q <= events_i;
      window_drop_q <= window_drop_i;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumRingCnt; k++) begin
      step[k]  = cnt_step_t'(events_q[k]);
      clear[k] = write_i && cnt_hit && 32'(cnt_sel) == k;
    end
    step[RCNT_WINDOW_DROP] = cnt_step_t'(window_drop_q[0]) + cnt_step_t'(window_drop_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumRingCnt; k++) begin
        cnt_q[k] <= clear[k] ? 32'(step[k]) : sat_inc(cnt_q[k], 32'(step[k]));
      end
    end
  end

  // counters at their limit, staged like the parent's so the cause comes in the same cycle
  logic [NumRingCnt-1:0] at_max_q, was_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_max_q  <= '0;
      was_max_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NumRingCnt; k++) begin
        at_max_q[k] <= &cnt_q[k];
      end
      was_max_q <= at_max_q;
    end
  end

  assign cnt_max_o = |(at_max_q & ~was_max_q);

  // checks
  `LRS_ASSERT(ProtocolHeldWhileEnabled, enable_q |=> $stable({swap_q, interval_q, threshold_q,
                                                              repeats_q, spacing_q, window_q}),
              clk_i, rst_ni)
  `LRS_ASSERT(IntervalInRange,
              32'(interval_q) >= IntervalMinUs && 32'(interval_q) <= IntervalMaxUs, clk_i, rst_ni)
  `LRS_ASSERT(ThresholdInRange,
              32'(threshold_q) >= ThresholdMin && 32'(threshold_q) <= ThresholdMax, clk_i, rst_ni)
  `LRS_ASSERT(RepeatsInRange, 32'(repeats_q) >= RepeatsMin, clk_i, rst_ni)
  `LRS_ASSERT(SpacingInRange, 32'(spacing_q) >= SpacingMinUs, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(EventsKnown, {events_i, window_drop_i}, clk_i, rst_ni)
  `LRS_ASSERT(NoEngineWindowDrop, !events_i[RCNT_WINDOW_DROP], clk_i, rst_ni)
  `LRS_COVER(WindowDropCounted, |window_drop_q, clk_i, rst_ni)

endmodule
