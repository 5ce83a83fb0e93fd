// Ingress classifier and forwarding decision.
// A parser per source watches its stream, and at the end of each frame a round-robin arbiter takes
// the writer's record into a short pipeline: take, FDB request, then decision. Every frame passes
// through one context FIFO in arrival order, and FDB responses, which come back in request order
// without backpressure, wait in a second buffer beside it until their context reaches the head.
// From its FDB compare to its enqueue, a data frame collects the flushes of every port and loses
// the destinations that were flushed, so the purge is exact however long the enqueue waits.
// The ring engine hears of a ring-control frame only when its context leaves the FIFO, and no
// frame is taken until the engine has acted on it.
module lrs_classifier
  import lrs_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  cls_cfg_t                                      cfg_i,
    input  port_state_e                [    NumPorts-1:0] state_i,
    input  port_epochs_t                                  epochs_i,
    input  logic                       [  NumSources-1:0] src_fire_i,
    input  word_t                      [  NumSources-1:0] src_word_i,
    output logic                       [  NumSources-1:0] class_valid_o,
    output logic                       [  NumSources-1:0] class_ring_o,
    input  logic                       [  NumSources-1:0] rec_valid_i,
    output logic                       [  NumSources-1:0] rec_ready_o,
    input  frame_rec_t                 [  NumSources-1:0] rec_i,
    output logic                                          fdb_req_valid_o,
    input  logic                                          fdb_req_ready_i,
    output fdb_req_t                                      fdb_req_o,
    input  logic                                          fdb_rsp_valid_i,
    input  fdb_rsp_t                                      fdb_rsp_i,
    output logic                                          enq_valid_o,
    input  logic                                          enq_ready_i,
    output enq_t                                          enq_o,
    output logic                                          enq_engine_o,
    input  port_mask_t                                    enq_accept_i,
    output logic                                          ring_rx_valid_o,
    output port_id_t                                      ring_rx_port_o,
    output lrs_ring_pkg::ring_fields_t                    ring_rx_o,
    output logic                       [            31:0] ring_rx_tstamp_o,
    output logic                                          ring_src_done_o,
    output logic                       [NumRingPorts-1:0] ring_busy_o,
    input  lrs_ring_pkg::drop_window_t [NumRingPorts-1:0] window_i,
    output logic                       [NumRingPorts-1:0] window_drop_o,
    output logic                       [    NumPorts-1:0] blocked_o,
    output logic                       [    NumPorts-1:0] purge_discard_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned CtxDepth = 4;
  localparam int unsigned NumExtPorts = NumMacPorts;
  localparam port_id_t SrcRingId = port_id_t'(SrcRing);
  localparam port_id_t CpuPortId = port_id_t'(CpuPort);

  // The engine sets new port states and opens two cycles after it hears of a frame, and a closing
  // flushes one cycle after its Blocking state. The windows and epochs show a flush a cycle later.
  localparam int unsigned EngineLag = 3;

  typedef enum logic [2:0] {
    KIND_DROP     = 3'd0,
    KIND_BLOCKED  = 3'd1,
    KIND_RING     = 3'd2,
    KIND_DIRECTED = 3'd3,
    KIND_LOOKUP   = 3'd4,
    KIND_WINDOW   = 3'd5
  } kind_e;

  // frame taken from a writer
  typedef struct packed {
    port_id_t     src;
    kind_e        kind;
    cell_t        head;
    cell_t        tail;
    frame_cells_t ncells;
    frame_len_t   len;
    src_ctrl_t    ctrl;
    mac_addr_t    da;
    mac_addr_t    sa;
    logic         vlan;
    logic [2:0]   pcp;
    logic [5:0]   bin;
    logic         ring_test;
    logic         ring_urgent;
    logic         ring_notify;
    port_mask_t   forwarding;
  } take_t;

  // frame waiting for its decision
  typedef struct packed {
    port_id_t     src;
    logic         lookup;
    cell_t        head;
    cell_t        tail;
    frame_cells_t ncells;
    frame_len_t   len;
    queue_id_e    egress_queue;
    logic         ring_test;
    logic         urgent;
    logic         notify;
    logic         tstamp;
    port_mask_t   mask;
    logic         group;
    logic         bcast;
    logic         station;
    logic         bin_set;
    port_mask_t   forwarding;
    logic         engine;
  } ctx_t;

  localparam int unsigned CtxW = $bits(ctx_t);
  localparam int unsigned CountW = $clog2(CtxDepth + 1);
  localparam int unsigned RspPtrW = $clog2(CtxDepth);

  // The top applies the accept vector to our mask, so it is not used here.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_accept;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_accept = ^enq_accept_i;

  // parsers
  hdr_t [NumSources-1:0] hdr;
  logic [NumSources-1:0][5:0] mcast_bin;
  lrs_ring_pkg::ring_fields_t [NumSources-1:0] ring_fields;
  logic [NumSources-1:0] parse_done;

  for (genvar s = 0; s < NumSources; s++) begin : gen_parser
    lrs_parser #(
        .RingFields(s < NumRingPorts || s == SrcRing)
    ) u_parser (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ring_group_i (cfg_i.ring_group),
        .ring_etype_i (cfg_i.ring_etype),
        .fire_i       (src_fire_i[s]),
        .data_i       (src_word_i[s].data),
        .last_i       (src_word_i[s].last),
        .taken_i      (rec_valid_i[s] && rec_ready_o[s]),
        .class_valid_o(class_valid_o[s]),
        .done_o       (parse_done[s]),
        .hdr_o        (hdr[s]),
        .mcast_bin_o  (mcast_bin[s]),
        .ring_o       (ring_fields[s])
    );

    // Only the ring ports and the ring engine may draw on the ring-control reserve, so a local
    // station sending ring-control frames cannot use it up.
    assign class_ring_o[s] = hdr[s].ring_ctrl && (s < NumRingPorts || s == SrcRing);
  end

  // round-robin take
  logic [NumSources-1:0] take_req, take_grant;
  port_id_t last_q, take_src;
  logic take_any, take_ready, take_open, take_fire, ring_hold;

  assign take_req = rec_valid_i & parse_done;

  // first requester above the last one served, else the lowest
  always_comb begin
    take_grant = '0;
    take_src   = '0;
    take_any   = 1'b0;
    for (int unsigned k = 0; k < NumSources; k++) begin
      if (!take_any && take_req[k] && port_id_t'(k) > last_q) begin
        take_any = 1'b1;
        take_src = port_id_t'(k);
        take_grant[k] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < NumSources; k++) begin
      if (!take_any && take_req[k]) begin
        take_any = 1'b1;
        take_src = port_id_t'(k);
        take_grant[k] = 1'b1;
      end
    end
  end

  assign take_open   = take_ready && !ring_hold;
  assign take_fire   = take_any && take_open;
  assign rec_ready_o = take_open ? take_grant : '0;

  // frame kind
  port_mask_t forwarding;
  frame_rec_t take_rec;
  hdr_t take_hdr;
  logic [5:0] take_bin;
  lrs_ring_pkg::ring_fields_t take_ring;
  logic take_good, take_forwarding;
  kind_e take_kind;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      forwarding[p] = (state_i[p] == PORT_FORWARDING);
    end
  end

  // A port that stops forwarding at any moment of a frame blocks that frame, so a frame that
  // began while the port was Blocking is not let through when the port forwards before its end.
  logic [NumPorts-1:0] frame_open_q, frame_blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q    <= '0;
      frame_blocked_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (take_fire && take_grant[p]) begin
          frame_open_q[p]    <= 1'b0;
          frame_blocked_q[p] <= 1'b0;
        end else if (frame_open_q[p] || src_fire_i[p]) begin
          frame_open_q[p]    <= 1'b1;
          frame_blocked_q[p] <= frame_blocked_q[p] || !forwarding[p];
        end
      end
    end
  end

  // destinations at the take
  // A frame taken in the cycle in which a port starts to forward ended before that, so the port
  // is left out of its destinations.
  port_mask_t forwarding_last_q, take_destinations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forwarding_last_q <= '0;
    end else begin
      forwarding_last_q <= forwarding;
    end
  end

  assign take_destinations = forwarding & forwarding_last_q;

  always_comb begin
    take_rec = '0;
    take_hdr = '0;
    take_bin = '0;
    take_ring = '0;
    take_forwarding = 1'b0;
    for (int unsigned k = 0; k < NumSources; k++) begin
      if (take_grant[k]) begin
        take_rec  = rec_i[k];
        take_hdr  = hdr[k];
        take_bin  = mcast_bin[k];
        take_ring = ring_fields[k];
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (take_grant[p]) begin
        take_forwarding = forwarding[p] && !frame_blocked_q[p];
      end
    end
  end

  assign take_good = !(|take_rec.status.err) && !take_rec.truncated;

  // drop windows
  // Each ring port's test runs on its own record, beside the arbiter, and the grant picks the result.
  // A frame taken now ended after any window that is open or has closed, so only its SFD against
  // the closing time decides whether its reception overlapped the window.
  logic [NumRingPorts-1:0] in_window;
  logic take_window;

  for (genvar p = 0; p < NumRingPorts; p++) begin : gen_window
    // verilator lint_off UNUSEDSIGNAL
    // Serial comparison reads the sign of the difference only, and the start is not needed.
    logic [31:0] until_stop;
    lrs_ring_pkg::drop_window_t window_unused;
    // verilator lint_on UNUSEDSIGNAL

    assign window_unused = window_i[p];
    assign until_stop = window_i[p].stop - rec_i[p].status.tstamp;
    assign in_window[p] = window_i[p].valid && (window_i[p].active || !until_stop[31]);
  end

  assign take_window = |(in_window & take_grant[NumRingPorts-1:0]);

  logic take_continuity;
  assign take_continuity = (take_ring.kind == lrs_ring_pkg::RING_CONTINUITY);

  always_comb begin
    if (!take_good) begin
      take_kind = KIND_DROP;
    end else if (take_src == SrcRingId) begin
      take_kind = take_rec.ctrl.directed ? KIND_DIRECTED : KIND_DROP;
    end else if (take_hdr.ring_ctrl) begin
      // Continuity frames end at the neighbour, so they are neither relayed nor seen by the engine.
      take_kind = (take_src < port_id_t'(NumRingPorts) && !take_continuity) ? KIND_RING : KIND_DROP;
    end else if (!take_forwarding) begin
      take_kind = KIND_BLOCKED;
    end else if (take_window) begin
      take_kind = KIND_WINDOW;
    end else if (take_src == CpuPortId && take_rec.ctrl.directed) begin
      take_kind = KIND_DIRECTED;
    end else begin
      take_kind = KIND_LOOKUP;
    end
  end

  // urgency of a relayed ring-control frame
  logic take_ring_urgent, take_ring_notify;

  always_comb begin
    unique case (take_ring.kind)
      lrs_ring_pkg::RING_LINK_DOWN: begin
        take_ring_urgent = 1'b1;
        take_ring_notify = 1'b0;
      end
      lrs_ring_pkg::RING_TOPO: begin
        take_ring_urgent = take_ring.flags[lrs_ring_pkg::FlagOpen];
        take_ring_notify = 1'b1;
      end
      lrs_ring_pkg::RING_TEST: begin
        take_ring_urgent = take_ring.flags[lrs_ring_pkg::FlagUrgent];
        take_ring_notify = 1'b1;
      end
      default: begin
        take_ring_urgent = 1'b0;
        take_ring_notify = 1'b0;
      end
    endcase
  end

  // take stage
  take_t take_q;
  logic  take_valid_q;
  logic ctx_in_ready, ctx_push;

  assign ctx_push = take_valid_q && ctx_in_ready && (take_q.kind != KIND_LOOKUP || fdb_req_ready_i);
  assign take_ready = !take_valid_q || ctx_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
      take_q <= '0;
      last_q <= port_id_t'(NumSources - 1);
    end else begin
      if (take_ready) begin
        take_valid_q <= take_fire;
      end
      if (take_fire) begin
        last_q <= take_src;
        take_q <= '{
            src: take_src,
            kind: take_kind,
            head: take_rec.head,
            tail: take_rec.tail,
            ncells: take_rec.ncells,
            len: take_rec.len,
            ctrl: take_rec.ctrl,
            da: take_hdr.da,
            sa: take_hdr.sa,
            vlan: take_hdr.vlan,
            pcp: take_hdr.pcp,
            bin: take_bin,
            ring_test: (take_ring.kind == lrs_ring_pkg::RING_TEST),
            ring_urgent: take_ring_urgent,
            ring_notify: take_ring_notify,
            forwarding: take_destinations
        };
      end
    end
  end

  // ring-control receive and blocked pulses
  // A ring-control frame waits here until its context leaves the FIFO, so every frame taken before
  // it has its destinations and its learn before the engine can open or close the ring. Takes stop
  // from then until the engine's flush, windows and port states are seen, which keeps a frame taken
  // after it from learning across that flush. With the takes stopped, one frame waits at most.
  logic ring_rx_valid_q, ring_wait_q, ring_pop;
  logic [EngineLag-1:0] ring_settle_q;
  port_id_t ring_rx_port_q;
  lrs_ring_pkg::ring_fields_t ring_rx_q;
  logic [31:0] ring_rx_tstamp_q;
  logic [NumPorts-1:0] blocked_q;
  logic [NumRingPorts-1:0] window_drop_q;

  assign ring_hold = ring_wait_q || ring_rx_valid_q || (ring_settle_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_rx_valid_q <= 1'b0;
      ring_wait_q <= 1'b0;
      ring_settle_q <= '0;
      ring_rx_port_q <= '0;
      ring_rx_q <= '0;
      ring_rx_tstamp_q <= '0;
      blocked_q <= '0;
      window_drop_q <= '0;
    end else begin
      ring_rx_valid_q <= ring_pop;
      ring_settle_q   <= {ring_settle_q[EngineLag-2:0], ring_rx_valid_q};
      if (take_fire && take_kind == KIND_RING) begin
        ring_wait_q <= 1'b1;
      end else if (ring_pop) begin
        ring_wait_q <= 1'b0;
      end
      blocked_q <= (take_fire && take_kind == KIND_BLOCKED) ? take_grant[NumPorts-1:0] : '0;
      window_drop_q <= (take_fire && take_kind == KIND_WINDOW) ? take_grant[NumRingPorts-1:0] : '0;
      if (take_fire && take_kind == KIND_RING) begin
        ring_rx_port_q <= take_src;
        ring_rx_q <= take_ring;
        ring_rx_tstamp_q <= take_rec.status.tstamp;
      end
    end
  end

  assign ring_rx_valid_o = ring_rx_valid_q;
  assign ring_rx_port_o = ring_rx_port_q;
  assign ring_rx_o = ring_rx_q;
  assign ring_rx_tstamp_o = ring_rx_tstamp_q;

  // The port stays busy for the engine until it has the frame.
  always_comb begin
    ring_busy_o = '0;
    if (ring_wait_q) begin
      ring_busy_o[ring_rx_port_q[0]] = 1'b1;
    end
  end

  assign blocked_o = blocked_q;
  assign window_drop_o = window_drop_q;

  // FDB request
  assign fdb_req_valid_o = take_valid_q && take_q.kind == KIND_LOOKUP && ctx_in_ready;
  assign fdb_req_o = '{
          da: take_q.da,
          sa: take_q.sa,
          src: take_q.src,
          lookup: 1'b1,
          learn: !take_q.sa[40]
      };

  // context for the decision
  ctx_t ctx_in;
  port_mask_t relay_mask, directed_mask;
  prio_t data_prio;

  always_comb begin
    relay_mask = '0;
    if (!cfg_i.ring_manager && take_q.sa != cfg_i.station) begin
      relay_mask[take_q.src=='0?1 : 0] = 1'b1;
    end

    directed_mask = take_q.ctrl.mask;
    if (take_q.src == CpuPortId) begin
      directed_mask[CpuPort] = 1'b0;
    end

    if (take_q.vlan) begin
      data_prio = cfg_i.pcp_map[take_q.pcp];
    end else if (take_q.src < port_id_t'(NumPorts)) begin
      data_prio = cfg_i.default_prio[take_q.src];
    end else begin
      data_prio = '0;
    end

    ctx_in = '{
        src: take_q.src,
        lookup: take_q.kind == KIND_LOOKUP,
        head: take_q.head,
        tail: take_q.tail,
        ncells: take_q.ncells,
        len: take_q.len,
        egress_queue: queue_id_e'({1'b0, data_prio}),
        ring_test: 1'b0,
        urgent: 1'b0,
        notify: 1'b0,
        tstamp: 1'b0,
        mask: '0,
        group: take_q.da[40],
        bcast: &take_q.da,
        station: take_q.da == cfg_i.station,
        bin_set: cfg_i.mcast_hash[take_q.bin],
        forwarding: take_q.forwarding,
        engine: 1'b0
    };

    unique case (take_q.kind)
      KIND_RING: begin
        ctx_in.mask = relay_mask;
        ctx_in.egress_queue = QUEUE_RING;
        ctx_in.ring_test = take_q.ring_test;
        ctx_in.urgent = take_q.ring_urgent;
        ctx_in.notify = take_q.ring_notify;
        ctx_in.engine = 1'b1;
      end
      KIND_DIRECTED: begin
        ctx_in.mask = directed_mask;
        ctx_in.egress_queue = take_q.ctrl.queue;
        ctx_in.tstamp = take_q.ctrl.tstamp;
        ctx_in.urgent = take_q.ctrl.urgent && take_q.src == SrcRingId;
        ctx_in.notify = take_q.ctrl.notify && take_q.src == SrcRingId;
        ctx_in.ring_test = take_q.ring_test && take_q.src == SrcRingId;
      end
      default: ;
    endcase
  end

  // flush steps
  // A flush of a port steps its epoch by one, so any change from the last cycle is a flush. We
  // skip the first cycle out of reset, as the egress units do.
  port_epochs_t epochs_last_q;
  logic epochs_seen_q;
  port_mask_t flush_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epochs_last_q <= '0;
      epochs_seen_q <= 1'b0;
    end else begin
      epochs_last_q <= epochs_i;
      epochs_seen_q <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      flush_step[p] = epochs_seen_q && (epochs_i[p] != epochs_last_q[p]);
    end
  end

  // pending frames
  logic ctx_valid, ctx_pop;
  logic [CtxW-1:0] ctx_bits;
  ctx_t ctx;

  // verilator lint_off UNUSEDSIGNAL
  // The response buffer keeps its own count, which never exceeds the lookups in this FIFO.
  logic [CountW-1:0] ctx_count;
  // verilator lint_on UNUSEDSIGNAL

  lrs_fifo #(
      .Width(CtxW),
      .Depth(CtxDepth)
  ) u_ctx_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_push),
      .in_ready_o (ctx_in_ready),
      .in_data_i  (ctx_in),
      .out_valid_o(ctx_valid),
      .out_ready_i(ctx_pop),
      .out_data_o (ctx_bits),
      .count_o    (ctx_count)
  );

  assign ctx = ctx_t'(ctx_bits);

  // FDB responses
  // The response reports the epochs of its compare, which came a cycle or so before it, so a flush
  // in between shows as an epoch that has moved on. From then on every entry gathers the flushes
  // as they come. A few cycles hold a few flushes at most, far from the 16 that would wrap.
  fdb_rsp_t   [CtxDepth-1:0] rsp_mem_q;
  port_mask_t [CtxDepth-1:0] rsp_flushed_q;
  logic [RspPtrW-1:0] rsp_wr_q, rsp_rd_q;
  logic [CountW-1:0] rsp_count_q;
  logic rsp_in_ready, rsp_valid, rsp_pop;
  fdb_rsp_t rsp;
  port_mask_t rsp_flushed, rsp_moved;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      rsp_moved[p] = (epochs_i[p] != fdb_rsp_i.epochs[p]);
    end
  end

  assign rsp_in_ready = (rsp_count_q != CountW'(CtxDepth));
  assign rsp_valid = (rsp_count_q != '0);
  assign rsp_pop = ctx_pop && ctx.lookup;
  assign rsp = rsp_mem_q[rsp_rd_q];
  assign rsp_flushed = rsp_flushed_q[rsp_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_mem_q <= '0;
      rsp_flushed_q <= '0;
      rsp_wr_q <= '0;
      rsp_rd_q <= '0;
      rsp_count_q <= '0;
    end else begin
      for (int unsigned k = 0; k < CtxDepth; k++) begin
        rsp_flushed_q[k] <= rsp_flushed_q[k] | flush_step;
      end
      if (fdb_rsp_valid_i) begin
        rsp_mem_q[rsp_wr_q] <= fdb_rsp_i;
        rsp_flushed_q[rsp_wr_q] <= rsp_moved;
        rsp_wr_q <= rsp_wr_q + 1'b1;
      end
      if (rsp_pop) begin
        rsp_rd_q <= rsp_rd_q + 1'b1;
      end
      rsp_count_q <= rsp_count_q + CountW'(fdb_rsp_valid_i) - CountW'(rsp_pop);
    end
  end

  // destination mask
  // A port must have been Forwarding both when the frame was taken and now, so a frame that ended
  // before a port opened is not sent through it.
  port_mask_t flood_mask, lookup_mask;
  logic hit_external, cpu_wanted;

  always_comb begin
    flood_mask = '0;
    for (int unsigned p = 0; p < NumExtPorts; p++) begin
      flood_mask[p] = forwarding[p] && ctx.forwarding[p] && ctx.src != port_id_t'(p);
    end

    hit_external = rsp.hit && rsp.port < port_id_t'(NumExtPorts);

    lookup_mask  = '0;
    if (ctx.group) begin
      lookup_mask = flood_mask;
    end else if (ctx.station) begin
      lookup_mask = '0;
    end else if (!rsp.hit) begin
      lookup_mask = flood_mask;
    end else if (hit_external) begin
      for (int unsigned p = 0; p < NumExtPorts; p++) begin
        lookup_mask[p] = flood_mask[p] && rsp.port == port_id_t'(p);
      end
    end

    cpu_wanted = cfg_i.cpu_promisc || ctx.station ||
        (!ctx.group && rsp.hit && rsp.port == CpuPortId) ||
        (ctx.bcast && cfg_i.cpu_bcast) ||
        (ctx.group && !ctx.bcast && ctx.bin_set);
    lookup_mask[CpuPort] = cpu_wanted && forwarding[CpuPort] && ctx.forwarding[CpuPort]
        && ctx.src != CpuPortId;
  end

  // enqueue register
  // A data frame keeps the epochs of its compare, or of its load when it had no lookup, and drops
  // each destination at the first flush of that port after it. A flush in the enqueue cycle itself
  // is left to the egress unit, which sees the entry's epoch one step behind.
  logic enq_valid_q, enq_load, ctx_ready, enq_fire, enq_purge_q;
  enq_t enq_q, enq_d;
  port_id_t enq_src_q;
  port_mask_t enq_flushed_q, enq_flushed_d;

  assign ctx_ready = ctx_valid && (!ctx.lookup || rsp_valid);
  assign enq_load  = ctx_ready && (!enq_valid_q || enq_ready_i);
  assign ctx_pop   = enq_load;
  assign ring_pop  = ctx_pop && ctx.engine;
  assign enq_fire  = enq_valid_q && enq_ready_i;

  always_comb begin
    enq_d = '{
        head: ctx.head,
        tail: ctx.tail,
        ncells: ctx.ncells,
        len: ctx.len,
        queue: ctx.egress_queue,
        ring_test: ctx.ring_test,
        urgent: ctx.urgent,
        notify: ctx.notify,
        tstamp: ctx.tstamp,
        mask: ctx.mask,
        epochs: epochs_i
    };
    enq_flushed_d = '0;
    if (ctx.lookup) begin
      enq_d.mask = lookup_mask;
      enq_d.epochs = rsp.epochs;
      enq_flushed_d = rsp_flushed | flush_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q <= 1'b0;
      enq_q <= '0;
      enq_src_q <= '0;
      enq_purge_q <= 1'b0;
      enq_flushed_q <= '0;
    end else begin
      if (!enq_valid_q || enq_ready_i) begin
        enq_valid_q <= enq_load;
      end
      if (enq_load) begin
        enq_q <= enq_d;
        enq_src_q <= ctx.src;
        enq_purge_q <= (ctx.egress_queue != QUEUE_RING);
        enq_flushed_q <= enq_flushed_d;
      end else begin
        enq_flushed_q <= enq_flushed_q | flush_step;
      end
    end
  end

  // Ring-control frames are never purged.
  port_mask_t enq_lost;

  assign enq_lost = enq_purge_q ? (enq_q.mask & enq_flushed_q) : '0;

  always_comb begin
    enq_o = enq_q;
    enq_o.mask = enq_q.mask & ~enq_lost;
  end

  assign enq_valid_o  = enq_valid_q;

  // The ring-control queues keep a held place for the generator's own frame.
  assign enq_engine_o = (enq_src_q == SrcRingId);

  // purge and ring source pulses
  logic ring_src_done_q;
  port_mask_t purge_discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_src_done_q <= 1'b0;
      purge_discard_q <= '0;
    end else begin
      ring_src_done_q <= enq_fire && (enq_src_q == SrcRingId);
      purge_discard_q <= enq_fire ? enq_lost : '0;
    end
  end

  assign ring_src_done_o = ring_src_done_q;
  assign purge_discard_o = purge_discard_q;

  // checks
`ifndef SYNTHESIS
  localparam int unsigned RspLagMax = 3;
  localparam int unsigned RingPendingW = CountW + 2;

  logic [CountW-1:0] outstanding_q;
  logic [CountW-1:0] ring_ahead_q;
  logic [RingPendingW-1:0] ring_pending_q;
  logic [NumCells-1:0] windowed_q;
  port_mask_t mask_last_q;
  port_mask_t flush_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      ring_ahead_q <= '0;
      ring_pending_q <= '0;
      windowed_q <= '0;
      mask_last_q <= '0;
      flush_last_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(fdb_req_valid_o && fdb_req_ready_i) -
          CountW'(fdb_rsp_valid_i);
      ring_pending_q <= ring_pending_q + RingPendingW'(rec_ready_o[SrcRing] && rec_valid_i[SrcRing])
          - RingPendingW'(ring_src_done_o);
      // contexts ahead of the waiting ring-control frame
      if (ctx_push && ctx_in.engine) begin
        ring_ahead_q <= ctx_count - CountW'(ctx_pop);
      end else if (ctx_pop && ring_ahead_q != '0) begin
        ring_ahead_q <= ring_ahead_q - 1'b1;
      end
      // A data frame from a ring port with its SFD in the window must get no destination, whatever
      // else made it go nowhere.
      if (enq_fire) begin
        windowed_q[enq_q.head] <= 1'b0;
      end
      if (take_fire) begin
        windowed_q[take_rec.head] <= take_window && !take_hdr.ring_ctrl;
      end
      mask_last_q  <= enq_o.mask;
      flush_last_q <= flush_step;
    end
  end

  `LRS_ASSERT(RspExpected, fdb_rsp_valid_i |-> outstanding_q != '0, clk_i, rst_ni)
  `LRS_ASSERT(NoSelfForward,
              enq_valid_o && enq_src_q < port_id_t'(NumPorts) |-> !enq_o.mask[enq_src_q], clk_i,
              rst_ni)
  `LRS_ASSERT(WindowNeverEnqueued, enq_valid_o && windowed_q[enq_o.head] |-> enq_o.mask == '0,
              clk_i, rst_ni)
  `LRS_ASSERT(RingNoticeInOrder, ring_pop |-> ring_ahead_q == '0, clk_i, rst_ni)
  `LRS_ASSERT(LookupOnlyToForwarding,
              enq_load && ctx.lookup |-> (lookup_mask & ~(forwarding & ctx.forwarding)) == '0,
              clk_i, rst_ni)
  `LRS_ASSERT(RingDoneOncePerRecord, ring_src_done_o |-> ring_pending_q != '0, clk_i, rst_ni)
  `LRS_ASSERT(RingPendingBounded, ring_pending_q <= RingPendingW'(CtxDepth + 3), clk_i, rst_ni)
  `LRS_ASSERT(PurgeOnlyOnFlush, enq_valid_o && $past(enq_valid_o && !enq_ready_i)
                                |-> (mask_last_q & ~enq_o.mask & ~flush_last_q) == '0, clk_i,
              rst_ni)

  // A destination that is kept has not been flushed since the compare, so its epoch is still the
  // one the entry carries, up to the cycle before the enqueue.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_epoch_checks
    `LRS_ASSERT(KeptEpochCurrent,
                enq_fire && enq_purge_q && enq_o.mask[p] |-> enq_o.epochs[p] == epochs_last_q[p],
                clk_i, rst_ni)
    `LRS_ASSERT(
        RspEpochRecent,
        fdb_rsp_valid_i |-> epoch_t'(epochs_i[p] - fdb_rsp_i.epochs[p]) <= epoch_t'(RspLagMax),
        clk_i, rst_ni)
  end
`endif

  `LRS_ASSERT(RspRoom, fdb_rsp_valid_i |-> rsp_in_ready, clk_i, rst_ni)
  `LRS_ASSERT(OneTakePerCycle, $onehot0(rec_ready_o), clk_i, rst_ni)
  `LRS_ASSERT(TakeOnlyValid, (rec_ready_o & ~rec_valid_i) == '0, clk_i, rst_ni)
  `LRS_ASSERT(FdbReqHeld, fdb_req_valid_o && !fdb_req_ready_i |=> fdb_req_valid_o && $stable
                          (fdb_req_o), clk_i, rst_ni)
  // While the enqueue waits, only destinations can go, and only to a flush.
  `LRS_ASSERT(EnqHeld, enq_valid_o && !enq_ready_i |=> enq_valid_o && $stable(enq_q), clk_i, rst_ni)
  `LRS_ASSERT(EnqMaskOnlyFalls, enq_valid_o && !enq_ready_i |=> (enq_o.mask & ~$past(enq_o.mask)
                                ) == '0, clk_i, rst_ni)
  `LRS_ASSERT(RingNeverPurged, enq_valid_o && enq_o.queue == QUEUE_RING |-> enq_lost == '0, clk_i,
              rst_ni)
  `LRS_ASSERT(RingPopOnlyWaiting, ring_pop |-> ring_wait_q, clk_i, rst_ni)
  `LRS_ASSERT(RingRxFromRingPort, ring_rx_valid_o |-> ring_rx_port_o < port_id_t'(NumRingPorts),
              clk_i, rst_ni)
  `LRS_ASSERT(WindowOnlyRingPorts,
              take_fire && take_kind == KIND_WINDOW |-> take_src < port_id_t'(NumRingPorts), clk_i,
              rst_ni)
  `LRS_ASSERT(PurgeOnlyAtEnqueue, purge_discard_o != '0 |-> $past(enq_fire), clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(EnqKnown, enq_valid_o ? enq_o : '0, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(HandshakeKnown, {rec_valid_i, fdb_req_ready_i, fdb_rsp_valid_i, enq_ready_i},
                    clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(WindowKnown, {window_i[0].valid, window_i[1].valid}, clk_i, rst_ni)

endmodule
