// Ring-control frame generator, source 5 of the buffer
//
// We take one request from the ring engine, build its 60-byte ring-control frame and stream it as
// 15 words into the ring engine's ingress writer as a directed frame for the ring-control queues.
// The header words are loaded into a shift register when the request is taken, and the zero tail
// shifts in behind them. Only one frame is in flight, so the next request waits until the
// classifier reports the decision for this one. A request for another frame than a test frame
// also waits until the ring-control queues of its ports would take it, while a test frame goes at
// once, because it replaces or cuts the test frame there. A relayed frame can still take the place
// while our frame is on its way to the queues, so we check the room again in the cycle of our
// enqueue and send the frame again on the ports that refused it, once they have room.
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
    GEN_IDLE  = 2'd0,
    GEN_SEND  = 2'd1,
    GEN_WAIT  = 2'd2,
    GEN_RETRY = 2'd3
  } gen_state_e;

  gen_state_e                          state_q;
  logic       [ HeaderWords-1:0][31:0] words_q;
  logic       [  WordCountW-1:0]       count_q;
  src_ctrl_t                           ctrl_q;
  ring_room_t [NumRingPorts-1:0]       room_q;

  logic       [NumRingPorts-1:0]       mask_up;
  logic                                is_test;
  logic                                room_ok;
  logic       [NumRingPorts-1:0]       port_blocked;
  logic       [NumRingPorts-1:0]       notify_q;
  logic                                nothing_up;
  logic                                start;
  logic       [NumRingPorts-1:0]       sent_mask;
  logic       [NumRingPorts-1:0]       refused;
  logic       [NumRingPorts-1:0]       retry_up;
  logic       [NumRingPorts-1:0]       retry_blocked;
  logic                                retry_start;
  logic                                src_fire;
  logic       [ HeaderWords-1:0][31:0] header;
  src_ctrl_t                           ctrl_new;

  // request admission
  assign mask_up = req_i.mask & port_up_i;
  assign is_test = (req_i.kind == RING_TEST);
  assign nothing_up = (mask_up == '0);

  // A test frame replaces a waiting one or cuts one being sent, and an urgent frame replaces a
  // waiting one that is not urgent.
  function automatic logic blocked(ring_room_t room, logic test, logic urgent);
    if (test) begin
      return 1'b0;
    end else if (urgent) begin
      return room.other_busy && !room.other_replaceable;
    end else begin
      return room.other_busy;
    end
  endfunction

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      port_blocked[p] = blocked(ring_room_i[p], is_test, req_i.urgent);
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

  // ports that refused our frame
  // The queues decide on our frame in the cycle before done_i, from the places as ring_room_i
  // showed them in that cycle, so room_q repeats their decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= ring_room_i;
    end
  end

  // Only a test frame carries the time stamp flag, and it is never refused.
  assign sent_mask = ctrl_q.mask[NumRingPorts-1:0];

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      refused[p] = sent_mask[p] && blocked(room_q[p], ctrl_q.tstamp, ctrl_q.urgent);
      retry_blocked[p] = blocked(ring_room_i[p], 1'b0, ctrl_q.urgent);
    end
  end

  // A port that went down meanwhile is left out of the retry, as at the take.
  assign retry_up = sent_mask & port_up_i;
  assign retry_start = (state_q == GEN_RETRY) && (retry_up != '0)
      && ((retry_up & retry_blocked) == '0);

  // frame stream
  assign src_fire = src_valid_o && src_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= GEN_IDLE;
      words_q  <= '0;
      count_q  <= '0;
      ctrl_q   <= '0;
      notify_q <= '0;
    end else begin
      unique case (state_q)
        GEN_IDLE: begin
          if (start) begin
            state_q  <= GEN_SEND;
            words_q  <= header;
            count_q  <= '0;
            ctrl_q   <= ctrl_new;
            notify_q <= req_i.notify ? mask_up : '0;
          end
        end

        // The header rotates back into place, so a retry sends it again.
        GEN_SEND: begin
          if (src_fire) begin
            if (count_q < WordCountW'(HeaderWords)) begin
              words_q <= {words_q[0], words_q[HeaderWords-1:1]};
            end
            count_q <= count_q + 1'b1;
            if (count_q == LastWord) begin
              state_q <= GEN_WAIT;
            end
          end
        end

        GEN_WAIT: begin
          if (done_i) begin
            state_q <= (refused != '0) ? GEN_RETRY : GEN_IDLE;
            ctrl_q.mask <= port_mask_t'(refused);
            notify_q <= ctrl_q.notify ? refused : '0;
          end
        end

        GEN_RETRY: begin
          if (retry_up == '0) begin
            state_q  <= GEN_IDLE;
            notify_q <= '0;
          end else if (retry_start) begin
            state_q <= GEN_SEND;
            count_q <= '0;
            ctrl_q.mask <= port_mask_t'(retry_up);
            notify_q <= ctrl_q.notify ? retry_up : '0;
          end
        end

        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  // A notify frame holds its ports from its take until the decision, and a refused one until
  // its retry is decided.
  assign notify_busy_o = notify_q | ((start && req_i.notify) ? mask_up : '0);

  assign src_valid_o = (state_q == GEN_SEND);
  assign src_word_o = '{
          data: (count_q < WordCountW'(HeaderWords)) ? words_q[0] : '0,
          bytes: 2'd3,
          last: (count_q == LastWord)
      };
  assign src_ctrl_o = ctrl_q;
  assign src_status_o = '{err: '0, len: frame_len_t'(RingFrameBytes), tstamp: '0};

  // checks
`ifndef SYNTHESIS
  logic [1:0] inflight_q;
  logic [WordCountW-1:0] seen_q;
  logic [NumRingPorts-1:0] ring_room_other_busy;

  always_comb begin
    for (int p = 0; p < NumRingPorts; p++) begin
      ring_room_other_busy[p] = ring_room_i[p].other_busy;
    end
  end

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
  `LRS_ASSERT(TakenIntoFreePlace,
              start && !is_test && !req_i.urgent
              |-> (mask_up & ring_room_other_busy) == '0, clk_i, rst_ni)
  `LRS_ASSERT(RetryIntoFreePlace,
              retry_start && !ctrl_q.urgent |-> (retry_up & ring_room_other_busy) == '0, clk_i,
              rst_ni)
  `LRS_ASSERT(RetryOnlyOther, state_q == GEN_RETRY |-> !ctrl_q.tstamp, clk_i, rst_ni)
  `LRS_ASSERT(OneFrameInFlight, inflight_q <= 2'd1, clk_i, rst_ni)
  `LRS_ASSERT(NewFrameAfterDone, src_fire && seen_q == '0 |-> inflight_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(DoneForFrameInFlight, done_i |-> inflight_q == 2'd1 && !src_valid_o, clk_i, rst_ni)
  `LRS_ASSERT(LastOnFifteenth, src_fire |-> src_word_o.last == (seen_q == LastWord), clk_i, rst_ni)
  `LRS_ASSERT(SrcStable, src_valid_o && !src_ready_i |=> src_valid_o && $stable(src_word_o)
                         && $stable(src_ctrl_o), clk_i, rst_ni)
`endif
  `LRS_ASSERT_KNOWN(InputsKnown, {enable_i, req_valid_i, src_ready_i, done_i}, clk_i, rst_ni)

endmodule
