// Ingress classifier and forwarding decision.
// A parser per source watches its stream, and at the end of each frame a round-robin arbiter takes
// the writer's record into a short pipeline: take, FDB request, then decision. Every frame passes
// through one context FIFO in arrival order, and FDB responses, which come back in request order
// without backpressure, wait in a second FIFO beside it until their context reaches the head.
module lrs_classifier
  import lrs_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  cls_cfg_t                                    cfg_i,
    input  port_state_e                [  NumPorts-1:0] state_i,
    input  port_epochs_t                                epochs_i,
    input  logic                       [NumSources-1:0] src_fire_i,
    input  word_t                      [NumSources-1:0] src_word_i,
    output logic                       [NumSources-1:0] class_valid_o,
    output logic                       [NumSources-1:0] class_ring_o,
    input  logic                       [NumSources-1:0] rec_valid_i,
    output logic                       [NumSources-1:0] rec_ready_o,
    input  frame_rec_t                 [NumSources-1:0] rec_i,
    output logic                                        fdb_req_valid_o,
    input  logic                                        fdb_req_ready_i,
    output fdb_req_t                                    fdb_req_o,
    input  logic                                        fdb_rsp_valid_i,
    input  fdb_rsp_t                                    fdb_rsp_i,
    output logic                                        enq_valid_o,
    input  logic                                        enq_ready_i,
    output enq_t                                        enq_o,
    input  port_mask_t                                  enq_accept_i,
    output logic                                        ring_rx_valid_o,
    output port_id_t                                    ring_rx_port_o,
    output lrs_ring_pkg::ring_fields_t                  ring_rx_o,
    output logic                       [          31:0] ring_rx_tstamp_o,
    output logic                       [  NumPorts-1:0] blocked_o
);

  `include "lrs_assert.svh"

  // verilator lint_off SYNCASYNCNET
  // The assertions read the reset in their disable iff, which is not a synchronous use.

  localparam int unsigned CtxDepth = 4;
  localparam int unsigned NumExtPorts = NumMacPorts;
  localparam port_id_t SrcRingId = port_id_t'(SrcRing);
  localparam port_id_t CpuPortId = port_id_t'(CpuPort);

  typedef enum logic [2:0] {
    KIND_DROP     = 3'd0,
    KIND_BLOCKED  = 3'd1,
    KIND_RING     = 3'd2,
    KIND_DIRECTED = 3'd3,
    KIND_LOOKUP   = 3'd4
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
    logic         tstamp;
    port_mask_t   mask;
    logic         group;
    logic         bcast;
    logic         station;
    logic         bin_set;
  } ctx_t;

  localparam int unsigned CtxW = $bits(ctx_t);
  localparam int unsigned RspW = $bits(fdb_rsp_t);
  localparam int unsigned CountW = $clog2(CtxDepth + 1);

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
        .RingFields(s < NumRingPorts)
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
  logic take_any, take_ready, take_fire;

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

  assign take_fire   = take_any && take_ready;
  assign rec_ready_o = take_ready ? take_grant : '0;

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
        take_forwarding = forwarding[p];
      end
    end
  end

  assign take_good = !(|take_rec.status.err) && !take_rec.truncated;

  always_comb begin
    if (!take_good) begin
      take_kind = KIND_DROP;
    end else if (take_src == SrcRingId) begin
      take_kind = take_rec.ctrl.directed ? KIND_DIRECTED : KIND_DROP;
    end else if (take_hdr.ring_ctrl) begin
      take_kind = (take_src < port_id_t'(NumRingPorts)) ? KIND_RING : KIND_DROP;
    end else if (!take_forwarding) begin
      take_kind = KIND_BLOCKED;
    end else if (take_src == CpuPortId && take_rec.ctrl.directed) begin
      take_kind = KIND_DIRECTED;
    end else begin
      take_kind = KIND_LOOKUP;
    end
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
            ring_test: (take_ring.kind == lrs_ring_pkg::RING_TEST)
        };
      end
    end
  end

  // ring-control receive and blocked pulses
  logic ring_rx_valid_q;
  port_id_t ring_rx_port_q;
  lrs_ring_pkg::ring_fields_t ring_rx_q;
  logic [31:0] ring_rx_tstamp_q;
  logic [NumPorts-1:0] blocked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_rx_valid_q <= 1'b0;
      ring_rx_port_q <= '0;
      ring_rx_q <= '0;
      ring_rx_tstamp_q <= '0;
      blocked_q <= '0;
    end else begin
      ring_rx_valid_q <= take_fire && take_kind == KIND_RING;
      blocked_q <= (take_fire && take_kind == KIND_BLOCKED) ? take_grant[NumPorts-1:0] : '0;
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
  assign blocked_o = blocked_q;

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
        tstamp: 1'b0,
        mask: '0,
        group: take_q.da[40],
        bcast: &take_q.da,
        station: take_q.da == cfg_i.station,
        bin_set: cfg_i.mcast_hash[take_q.bin]
    };

    unique case (take_q.kind)
      KIND_RING: begin
        ctx_in.mask = relay_mask;
        ctx_in.egress_queue = QUEUE_RING;
        ctx_in.ring_test = take_q.ring_test;
      end
      KIND_DIRECTED: begin
        ctx_in.mask = directed_mask;
        ctx_in.egress_queue = take_q.ctrl.queue;
        ctx_in.tstamp = take_q.ctrl.tstamp;
      end
      default: ;
    endcase
  end

  // pending frames and FDB responses
  logic ctx_valid, ctx_pop;
  logic [CtxW-1:0] ctx_bits;
  ctx_t ctx;
  logic rsp_in_ready, rsp_valid;
  logic [RspW-1:0] rsp_bits;
  fdb_rsp_t rsp;

  // verilator lint_off UNUSEDSIGNAL
  // Occupancy is not needed because the response FIFO cannot hold more entries than there are
  // lookups waiting in the context FIFO.
  logic [CountW-1:0] ctx_count, rsp_count;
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

  lrs_fifo #(
      .Width(RspW),
      .Depth(CtxDepth)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fdb_rsp_valid_i),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (fdb_rsp_i),
      .out_valid_o(rsp_valid),
      .out_ready_i(ctx_pop && ctx.lookup),
      .out_data_o (rsp_bits),
      .count_o    (rsp_count)
  );

  assign ctx = ctx_t'(ctx_bits);
  assign rsp = fdb_rsp_t'(rsp_bits);

  // destination mask
  port_mask_t flood_mask, lookup_mask;
  logic hit_external, cpu_wanted;

  always_comb begin
    flood_mask = '0;
    for (int unsigned p = 0; p < NumExtPorts; p++) begin
      flood_mask[p] = forwarding[p] && ctx.src != port_id_t'(p);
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
    lookup_mask[CpuPort] = cpu_wanted && forwarding[CpuPort] && ctx.src != CpuPortId;
  end

  // enqueue register
  logic enq_valid_q, enq_load, ctx_ready;
  enq_t enq_q, enq_d;

  assign ctx_ready = ctx_valid && (!ctx.lookup || rsp_valid);
  assign enq_load  = ctx_ready && (!enq_valid_q || enq_ready_i);
  assign ctx_pop   = enq_load;

  always_comb begin
    enq_d = '{
        head: ctx.head,
        tail: ctx.tail,
        ncells: ctx.ncells,
        len: ctx.len,
        queue: ctx.egress_queue,
        ring_test: ctx.ring_test,
        tstamp: ctx.tstamp,
        mask: ctx.mask,
        epochs: epochs_i
    };
    if (ctx.lookup) begin
      enq_d.mask   = lookup_mask;
      enq_d.epochs = rsp.epochs;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q <= 1'b0;
      enq_q <= '0;
    end else begin
      if (!enq_valid_q || enq_ready_i) begin
        enq_valid_q <= enq_load;
      end
      if (enq_load) begin
        enq_q <= enq_d;
      end
    end
  end

  assign enq_valid_o = enq_valid_q;
  assign enq_o = enq_q;

  // checks
`ifndef SYNTHESIS
  logic [CountW-1:0] outstanding_q;
  port_id_t enq_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      enq_src_q <= '0;
    end else begin
      if (enq_load) begin
        enq_src_q <= ctx.src;
      end
      outstanding_q <= outstanding_q + CountW'(fdb_req_valid_o && fdb_req_ready_i) -
          CountW'(fdb_rsp_valid_i);
    end
  end

  `LRS_ASSERT(RspExpected, fdb_rsp_valid_i |-> outstanding_q != '0, clk_i, rst_ni)
  `LRS_ASSERT(NoSelfForward,
              enq_valid_o && enq_src_q < port_id_t'(NumPorts) |-> !enq_o.mask[enq_src_q], clk_i,
              rst_ni)
`endif

  `LRS_ASSERT(RspRoom, fdb_rsp_valid_i |-> rsp_in_ready, clk_i, rst_ni)
  `LRS_ASSERT(OneTakePerCycle, $onehot0(rec_ready_o), clk_i, rst_ni)
  `LRS_ASSERT(TakeOnlyValid, (rec_ready_o & ~rec_valid_i) == '0, clk_i, rst_ni)
  `LRS_ASSERT(FdbReqHeld, fdb_req_valid_o && !fdb_req_ready_i |=> fdb_req_valid_o && $stable
                          (fdb_req_o), clk_i, rst_ni)
  `LRS_ASSERT(EnqHeld, enq_valid_o && !enq_ready_i |=> enq_valid_o && $stable(enq_o), clk_i, rst_ni)
  `LRS_ASSERT(RingRxFromRingPort, ring_rx_valid_o |-> ring_rx_port_o < port_id_t'(NumRingPorts),
              clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(EnqKnown, enq_valid_o ? enq_o : '0, clk_i, rst_ni)
  `LRS_ASSERT_KNOWN(HandshakeKnown, {rec_valid_i, fdb_req_ready_i, fdb_rsp_valid_i, enq_ready_i},
                    clk_i, rst_ni)

endmodule
