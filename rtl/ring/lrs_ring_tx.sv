// Ring-control frame generator, source 5 of the buffer
//
// We take one request from the ring engine, build its 60-byte ring-control frame and stream it as
// 15 words into the ring engine's ingress writer as a directed frame for the ring-control queues.
// The header words are loaded into a shift register when the request is taken, and the zero tail
// shifts in behind them. Only one frame is in flight, so the next request waits until the
// classifier reports the decision for this one. A request for another frame than a test frame
// also waits until the ring-control queues of its ports would take it, while a test frame goes at
// once, because it replaces or cuts the test frame there. From the take until the classifier's
// decision we hold that place on each port of the frame, so a relayed frame cannot take it while
// our frame is written to the buffer and classified.
module lrs_ring_tx
  import lrs_pkg::*;
  import lrs_ring_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  mac_addr_t                       station_i,
    input  mac_addr_t                       group_i,
    input  logic         [            15:0] etype_i,
    input  logic         [NumRingPorts-1:0] port_up_i,
    input  ring_room_t   [NumRingPorts-1:0] ring_room_i,
    input  logic                            req_valid_i,
    output logic                            req_ready_o,
    input  ring_tx_req_t                    req_i,
    input  logic                            done_i,
    output logic         [NumRingPorts-1:0] notify_busy_o,
    output ring_hold_t   [NumRingPorts-1:0] hold_o,
    output logic                            src_valid_o,
    input  logic                            src_ready_i,
    output word_t                           src_word_o,
    output rx_status_t                      src_status_o,
    output src_ctrl_t                       src_ctrl_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned HeaderWords = 6;
  localparam int unsigned HeaderBytes = HeaderWords * 4;
  localparam int unsigned AddrBytes = 6;
  localparam int unsigned OffsetStation = 6;
  localparam int unsigned WordCountW = $clog2(RingFrameWords);
  localparam logic [WordCountW-1:0] LastWord = WordCountW'(RingFrameWords - 1);

  typedef logic [NumRingPorts-1:0] mask_t;

  typedef enum logic [1:0] {
    GEN_IDLE = 2'd0,
    GEN_SEND = 2'd1,
    GEN_WAIT = 2'd2
  } gen_state_e;

  gen_state_e                          state_q;
  logic       [ HeaderWords-1:0][31:0] words_q;
  logic       [  WordCountW-1:0]       count_q;
  src_ctrl_t                           ctrl_q;

  logic       [NumRingPorts-1:0]       mask_up;
  logic                                is_test;
  logic                                room_ok;
  logic       [NumRingPorts-1:0]       port_blocked;
  logic       [NumRingPorts-1:0]       notify_q;
  ring_hold_t [NumRingPorts-1:0]       hold_q;
  ring_hold_t [NumRingPorts-1:0]       hold_new;
  logic                                nothing_up;
  logic                                start;
  logic                                src_fire;
  logic       [ HeaderWords-1:0][31:0] header;
  src_ctrl_t                           ctrl_new;

  // request admission
  assign mask_up = req_i.mask & port_up_i;
  assign is_test = (req_i.kind == RING_TEST);
  assign nothing_up = (mask_up == '0);

  // A test frame replaces a waiting one or cuts one being sent, and an urgent frame replaces a
  // waiting one that is not urgent.
  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      if (is_test) begin
        port_blocked[p] = 1'b0;
      end else if (req_i.urgent) begin
        port_blocked[p] = ring_room_i[p].other_busy && !ring_room_i[p].other_replaceable;
      end else begin
        port_blocked[p] = ring_room_i[p].other_busy;
      end
    end
  end

  assign room_ok = ((mask_up & port_blocked) == '0);

  // A request is also taken when it cannot be sent, so a disabled engine or a ring with no port
  // up never stalls behind it.
  assign req_ready_o = (state_q == GEN_IDLE) && (!enable_i || nothing_up || room_ok);
  assign start = req_valid_i && req_ready_o && enable_i && !nothing_up;

  // header bytes, byte 0 in bits [7:0]
  always_comb begin
    logic [HeaderBytes-1:0][7:0] bytes;
    bytes = '0;
    for (int k = 0; k < AddrBytes; k++) begin
      bytes[k] = group_i[8*(AddrBytes-1-k)+:8];
      bytes[OffsetStation+k] = station_i[8*(AddrBytes-1-k)+:8];
    end
    bytes[OffsetEtype] = etype_i[15:8];
    bytes[OffsetEtype+1] = etype_i[7:0];
    bytes[OffsetType] = {4'd0, req_i.kind};
    bytes[OffsetFlags] = req_i.flags;
    bytes[OffsetSeq] = req_i.seq[15:8];
    bytes[OffsetSeq+1] = req_i.seq[7:0];
    bytes[OffsetTopoSeq] = req_i.topo_seq[15:8];
    bytes[OffsetTopoSeq+1] = req_i.topo_seq[7:0];
    bytes[OffsetPort] = req_i.port;
    bytes[OffsetCloseSeq] = req_i.close_seq[15:8];
    bytes[OffsetCloseSeq+1] = req_i.close_seq[7:0];
    header = bytes;
  end

  always_comb begin
    ctrl_new = '0;
    ctrl_new.directed = 1'b1;
    ctrl_new.mask = port_mask_t'(mask_up);
    ctrl_new.queue = QUEUE_RING;
    ctrl_new.tstamp = is_test;
    ctrl_new.urgent = req_i.urgent;
    ctrl_new.notify = req_i.notify;
  end

  // frame stream
  assign src_fire = src_valid_o && src_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GEN_IDLE;
      words_q <= '0;
      count_q <= '0;
      ctrl_q  <= '0;
    end else begin
      unique case (state_q)
        // The header follows the request in every idle cycle, so the take, which lies on the
        // worst path, does not drive the enables of the header registers.
        GEN_IDLE: begin
          words_q <= header;
          if (start) begin
            state_q <= GEN_SEND;
            count_q <= '0;
            ctrl_q  <= ctrl_new;
          end
        end
        GEN_SEND: begin
          if (src_fire) begin
            words_q <= words_q >> 32;
            count_q <= count_q + 1'b1;
            if (count_q == LastWord) begin
              state_q <= GEN_WAIT;
            end
          end
        end
        GEN_WAIT: begin
          if (done_i) begin
            state_q <= GEN_IDLE;
          end
        end
        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  // ports of a notify frame, from its take until the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notify_q <= '0;
    end else if (start) begin
      notify_q <= req_i.notify ? mask_up : '0;
    end else if (done_i) begin
      notify_q <= '0;
    end
  end

  assign notify_busy_o = notify_q | ((start && req_i.notify) ? mask_up : '0);

  // place hold of a frame other than a test frame
  // The hold is raised in the cycle of the take, because a relayed frame enqueued in that cycle
  // was not seen by the room check. A disable drops it at once, and the frame then meets the
  // places as a relayed frame would.
  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      hold_new[p].held   = start && !is_test && mask_up[p];
      hold_new[p].urgent = start && !is_test && mask_up[p] && req_i.urgent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (!enable_i || done_i) begin
      hold_q <= '0;
    end else if (start) begin
      hold_q <= hold_new;
    end
  end

  assign hold_o = enable_i ? (hold_q | hold_new) : '0;

  assign src_valid_o = (state_q == GEN_SEND);
  assign src_word_o = '{data: words_q[0], bytes: 2'd3, last: (count_q == LastWord)};
  assign src_ctrl_o = ctrl_q;
  assign src_status_o = '{err: '0, len: frame_len_t'(RingFrameBytes), tstamp: '0};

  // checks
`ifndef SYNTHESIS
  logic [1:0] inflight_q;
  logic [WordCountW-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      seen_q <= '0;
    end else begin
      inflight_q <= inflight_q + 2'(src_fire && seen_q == '0) - 2'(done_i);
      if (src_fire) begin
        seen_q <= src_word_o.last ? '0 : seen_q + 1'b1;
      end
    end
  end

  `LRS_ASSERT(NotifyOnlyInFlight, notify_q != '0 |-> state_q != GEN_IDLE, clk_i, rst_ni)
  `LRS_ASSERT(NotifyCoversFrame,
              state_q != GEN_IDLE |-> notify_q == (ctrl_q.notify ? mask_t'(ctrl_q.mask) : '0),
              clk_i, rst_ni)
  `LRS_ASSERT(TakenWithRoom, start |-> room_ok, clk_i, rst_ni)
  `LRS_ASSERT(HoldOnlyInFlight, hold_q != '0 |-> state_q != GEN_IDLE && !ctrl_q.tstamp, clk_i,
              rst_ni)
  `LRS_ASSERT(HoldDroppedAtDisable, !enable_i |=> hold_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(HoldEndsAtDecision, done_i |=> hold_q == '0, clk_i, rst_ni)
  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_hold_checks
    `LRS_ASSERT(HoldOnFramePorts, hold_q[p].held |-> ctrl_q.mask[p], clk_i, rst_ni)
  end
  `LRS_ASSERT(OneFrameInFlight, inflight_q <= 2'd1, clk_i, rst_ni)
  `LRS_ASSERT(NewFrameAfterDone, src_fire && seen_q == '0 |-> inflight_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(DoneForFrameInFlight, done_i |-> inflight_q == 2'd1 && !src_valid_o, clk_i, rst_ni)
  `LRS_ASSERT(LastOnFifteenth, src_fire |-> src_word_o.last == (seen_q == LastWord), clk_i, rst_ni)
  `LRS_ASSERT(SrcStable, src_valid_o && !src_ready_i |=> src_valid_o && $stable(src_word_o)
                         && $stable(src_ctrl_o), clk_i, rst_ni)
`endif
  `LRS_ASSERT_KNOWN(InputsKnown, {enable_i, req_valid_i, src_ready_i, done_i}, clk_i, rst_ni)

endmodule
