// Smoke testbench for the classifier with a behavioral FDB
`timescale 1ns / 1ps

module tb_cls;
  import lrs_pkg::*;
  import lrs_ring_pkg::*;

  localparam longint unsigned WatchdogCycles = 200_000;
  localparam int unsigned CaseTimeout = 2_000;
  localparam mac_addr_t Station = 48'h02_00_00_00_00_AA;
  localparam mac_addr_t Peer = 48'h02_00_00_00_00_BB;
  localparam mac_addr_t HostA = 48'h02_00_00_00_01_0A;  // learned on port 2
  localparam mac_addr_t HostB = 48'h02_00_00_00_01_0B;  // learned on port 0
  localparam mac_addr_t HostC = 48'h02_00_00_00_01_0C;  // learned on port 4
  localparam mac_addr_t Unknown = 48'h02_00_00_00_01_FF;
  localparam mac_addr_t Bcast = 48'hFF_FF_FF_FF_FF_FF;
  localparam mac_addr_t Mcast = 48'h01_00_5E_00_00_01;
  // bitrev32(~zlib.crc32(DA)) >> 26 for Mcast, from Python's zlib
  localparam logic [5:0] McastBinZlib = 6'd31;
  localparam port_epochs_t CurrentEpochs = {5{4'hF}};

  typedef byte unsigned frame_bytes_t[$];

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #7.8125 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DUT ports
  cls_cfg_t cfg;
  port_state_e [NumPorts-1:0] state;
  logic [NumSources-1:0] src_fire, class_valid, class_ring, rec_valid, rec_ready;
  word_t [NumSources-1:0] src_word;
  frame_rec_t [NumSources-1:0] rec;
  logic fdb_req_valid, fdb_req_ready, fdb_rsp_valid;
  fdb_req_t fdb_req;
  fdb_rsp_t fdb_rsp;
  logic enq_valid, enq_ready;
  enq_t enq;
  logic ring_rx_valid;
  port_id_t ring_rx_port;
  ring_fields_t ring_rx;
  logic [31:0] ring_rx_tstamp;
  logic [NumPorts-1:0] blocked;
  port_epochs_t epochs = CurrentEpochs;
  drop_window_t [NumRingPorts-1:0] window;
  logic [NumRingPorts-1:0] window_drop;
  logic ring_src_done;
  logic [NumPorts-1:0] purge_discard;

  // per-source drive, one process each
  logic fire_tb[NumSources];
  word_t word_tb[NumSources];
  logic rec_valid_tb[NumSources];
  frame_rec_t rec_tb[NumSources];

  for (genvar s = 0; s < NumSources; s++) begin : gen_drive
    assign src_fire[s] = fire_tb[s];
    assign src_word[s] = word_tb[s];
    assign rec_valid[s] = rec_valid_tb[s];
    assign rec[s] = rec_tb[s];
  end

  lrs_classifier dut (
      .clk_i           (clk),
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
      .enq_o           (enq),
      .enq_accept_i    ('1),
      .ring_rx_valid_o (ring_rx_valid),
      .ring_rx_port_o  (ring_rx_port),
      .ring_rx_o       (ring_rx),
      .ring_rx_tstamp_o(ring_rx_tstamp),
      .ring_src_done_o (ring_src_done),
      .window_i        (window),
      .window_drop_o   (window_drop),
      .blocked_o       (blocked),
      .purge_discard_o (purge_discard)
  );

  // multicast bin, MSB-first CRC register over the address in wire order
  function automatic logic [5:0] crc_bin(mac_addr_t da);
    logic [31:0] crc;
    logic [7:0] octet;
    logic feedback;
    crc = '1;
    for (int i = 0; i < 6; i++) begin
      octet = da[47-8*i-:8];
      for (int j = 0; j < 8; j++) begin
        feedback = crc[31] ^ octet[j];
        crc = {crc[30:0], 1'b0} ^ (feedback ? 32'h04C1_1DB7 : 32'h0);
      end
    end
    return crc[31:26];
  endfunction

  // behavioral FDB: in-order responses after 2 to 6 cycles, each compared with the epochs of 1 to
  // 3 cycles before it is seen
  typedef logic [$bits(port_id_t)+95:0] lookup_key_t;

  typedef struct {
    longint unsigned due;
    lookup_key_t key;
    fdb_rsp_t rsp;
  } pending_t;

  pending_t fdb_pending[$];
  int fdb_port[mac_addr_t];
  int unsigned fdb_requests = 0;
  int unsigned learns = 0;
  int unsigned max_pending = 0;
  longint unsigned last_due = 0;
  port_epochs_t epochs_history[$];
  port_epochs_t compare_epochs[lookup_key_t];
  port_mask_t flush_at_response = '0;

  function automatic port_epochs_t step_epochs(port_epochs_t now, port_mask_t mask);
    for (int p = 0; p < NumPorts; p++) begin
      if (mask[p]) now[p] = now[p] + 1'b1;
    end
    return now;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdb_req_ready <= 1'b0;
      fdb_rsp_valid <= 1'b0;
      fdb_rsp <= '0;
    end else begin
      pending_t item;
      if (fdb_req_valid && fdb_req_ready) begin
        fdb_requests++;
        if (!fdb_req.lookup) $error("request without lookup");
        if (fdb_req.learn) learns++;
        if (fdb_req.learn == fdb_req.sa[40]) $error("learn flag wrong for SA %h", fdb_req.sa);
        item.rsp.hit = fdb_port.exists(fdb_req.da);
        item.rsp.port = item.rsp.hit ? port_id_t'(fdb_port[fdb_req.da]) : '0;
        item.rsp.epochs = '0;
        item.key = {fdb_req.src, fdb_req.da, fdb_req.sa};
        item.due = cycle + 2 + longint'($urandom_range(0, 4));
        if (item.due <= last_due) item.due = last_due + 1;
        last_due = item.due;
        fdb_pending.push_back(item);
        if (fdb_pending.size() > max_pending) max_pending = fdb_pending.size();
      end
      epochs_history.push_front(epochs);
      if (epochs_history.size() > 3) void'(epochs_history.pop_back());
      fdb_rsp_valid <= 1'b0;
      if (fdb_pending.size() != 0 && fdb_pending[0].due <= cycle) begin
        item = fdb_pending.pop_front();
        item.rsp.epochs = epochs_history[$urandom_range(0, epochs_history.size()-1)];
        compare_epochs[item.key] = item.rsp.epochs;
        fdb_rsp_valid <= 1'b1;
        fdb_rsp <= item.rsp;
        // a flush after the compare, seen by the DUT with the response
        if (flush_at_response != '0) begin
          epochs <= step_epochs(epochs, flush_at_response);
          flush_at_response = '0;
        end
      end
      fdb_req_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // enqueue sink and pulse monitors
  enq_t enq_seen[cell_t];
  bit ring_class[cell_t];
  int unsigned ring_rx_count = 0;
  port_id_t ring_rx_last_port;
  ring_fields_t ring_rx_last;
  logic [31:0] ring_rx_last_tstamp;
  int unsigned blocked_count[NumPorts];
  int unsigned purge_count[NumPorts];
  int unsigned window_drop_count[NumRingPorts];
  int unsigned ring_done_count = 0;
  int unsigned ring_records = 0;
  bit hold_enq = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ready <= 1'b0;
    end else begin
      if (enq_valid && enq_ready) begin
        if (enq_seen.exists(enq.head)) $error("head %0d enqueued twice", enq.head);
        enq_seen[enq.head] = enq;
      end
      if (ring_rx_valid) begin
        ring_rx_count++;
        ring_rx_last_port = ring_rx_port;
        ring_rx_last = ring_rx;
        ring_rx_last_tstamp = ring_rx_tstamp;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (blocked[p]) blocked_count[p]++;
        if (purge_discard[p]) purge_count[p]++;
      end
      for (int p = 0; p < NumRingPorts; p++) begin
        if (window_drop[p]) window_drop_count[p]++;
      end
      if (ring_src_done) ring_done_count++;
      if (rec_valid[SrcRing] && rec_ready[SrcRing]) ring_records++;
      for (int s = 0; s < NumSources; s++) begin
        if (rec_valid[s] && rec_ready[s]) begin
          if (!class_valid[s]) $error("record taken before the class of source %0d", s);
          ring_class[rec[s].head] = class_ring[s];
        end
      end
      enq_ready <= !hold_enq && ($urandom_range(0, 2) != 0);
    end
  end

  // frame building
  function automatic frame_bytes_t make_frame(mac_addr_t da, mac_addr_t sa, bit vlan,
                                              logic [2:0] pcp, logic [15:0] etype,
                                              int unsigned len);
    frame_bytes_t bytes;
    for (int i = 0; i < 6; i++) bytes.push_back(da[47-8*i-:8]);
    for (int i = 0; i < 6; i++) bytes.push_back(sa[47-8*i-:8]);
    if (vlan) begin
      bytes.push_back(8'h81);
      bytes.push_back(8'h00);
      bytes.push_back({pcp, 5'd0});
      bytes.push_back(8'h07);
    end
    bytes.push_back(etype[15:8]);
    bytes.push_back(etype[7:0]);
    while (bytes.size() < len) bytes.push_back(8'(bytes.size()));
    return bytes;
  endfunction

  function automatic frame_bytes_t make_ring(mac_addr_t sa, ring_type_e kind, logic [15:0] seq,
                                             logic [31:0] tstamp, logic [7:0] flags = 8'h01);
    frame_bytes_t bytes;
    bytes = make_frame(DefaultGroup, sa, 1'b0, '0, DefaultEtype, RingFrameBytes);
    bytes[OffsetType] = {4'h0, kind};
    bytes[OffsetFlags] = flags;
    bytes[OffsetSeq] = seq[15:8];
    bytes[OffsetSeq+1] = seq[7:0];
    bytes[OffsetTopoSeq] = 8'h12;
    bytes[OffsetTopoSeq+1] = 8'h34;
    bytes[OffsetPort] = 8'h01;
    for (int i = 0; i < 4; i++) bytes[OffsetTstamp+i] = tstamp[31-8*i-:8];
    return bytes;
  endfunction

  lookup_key_t head_key[cell_t];

  // the record's SFD time is 0x1000 + head unless sfd is given
  task automatic send(int s, frame_bytes_t bytes, cell_t head, logic bad = 1'b0,
                      src_ctrl_t ctrl = '0, longint sfd = -1);
    int unsigned words;
    mac_addr_t da, sa;
    for (int i = 0; i < 6; i++) begin
      da[47-8*i-:8] = bytes[i];
      sa[47-8*i-:8] = bytes[6+i];
    end
    head_key[head] = {port_id_t'(s), da, sa};
    words = (bytes.size() + 3) / 4;
    for (int w = 0; w < words; w++) begin
      word_t word;
      word.data = '0;
      for (int b = 0; b < 4; b++) begin
        if (4 * w + b < bytes.size()) word.data[8*b+:8] = bytes[4*w+b];
      end
      word.last  = (w == words - 1);
      word.bytes = word.last ? 2'(bytes.size() - 4 * w - 1) : 2'd3;
      @(posedge clk);
      fire_tb[s] <= 1'b1;
      word_tb[s] <= word;
      // gaps between words, as a MAC has them
      if ($urandom_range(0, 3) == 0) begin
        @(posedge clk);
        fire_tb[s] <= 1'b0;
      end
    end
    @(posedge clk);
    fire_tb[s] <= 1'b0;
    rec_tb[s] <= '{
        head: head,
        tail: head,
        ncells: 4'd1,
        len: frame_len_t'(bytes.size()),
        truncated: 1'b0,
        status: '{
            err: '{fcs: bad, default: 1'b0},
            len: frame_len_t'(bytes.size()),
            tstamp: (sfd < 0) ? 32'h1000 + 32'(head) : 32'(sfd)
        },
        ctrl: ctrl
    };
    rec_valid_tb[s] <= 1'b1;
    do @(posedge clk); while (!rec_ready[s]);
    rec_valid_tb[s] <= 1'b0;
  endtask

  // checking
  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic expect_enq(string name, cell_t head, port_mask_t mask, queue_id_e queue,
                            logic ring_test = 1'b0, logic lookup = 1'b1, logic check_epochs = 1'b1);
    int unsigned waited = 0;
    while (!enq_seen.exists(
        head
    )) begin
      @(posedge clk);
      if (++waited > CaseTimeout) begin
        $error("%s: no enqueue for head %0d", name, head);
        errors++;
        return;
      end
    end
    checks++;
    // the queue of a frame that goes nowhere does not matter
    if (enq_seen[head].mask !== mask || (mask != '0 && enq_seen[head].queue !== queue) ||
        enq_seen[head].ring_test !== ring_test) begin
      $error("%s: mask %b queue %0d test %b, expected %b %0d %b", name, enq_seen[head].mask,
             enq_seen[head].queue, enq_seen[head].ring_test, mask, queue, ring_test);
      errors++;
    end
    if (check_epochs && lookup && (!compare_epochs.exists(
            head_key[head]
        ) || enq_seen[head].epochs !== compare_epochs[head_key[head]])) begin
      $error("%s: epochs %h not taken from the lookup", name, enq_seen[head].epochs);
      errors++;
    end
    if (check_epochs && !lookup && enq_seen[head].epochs !== epochs) begin
      $error("%s: epochs %h, expected the current ones %h", name, enq_seen[head].epochs, epochs);
      errors++;
    end
  endtask

  task automatic expect_flags(string name, cell_t head, logic urgent, logic notify);
    checks++;
    if (!enq_seen.exists(head)) begin
      $error("%s: head %0d never enqueued", name, head);
      errors++;
    end else if (enq_seen[head].urgent !== urgent || enq_seen[head].notify !== notify) begin
      $error("%s: urgent %b notify %b, expected %b %b", name, enq_seen[head].urgent,
             enq_seen[head].notify, urgent, notify);
      errors++;
    end
  endtask

  task automatic flush(port_mask_t mask, int unsigned times);
    repeat (times) begin
      @(posedge clk);
      epochs <= step_epochs(epochs, mask);
    end
    @(posedge clk);
  endtask

  // wait until head is held in the enqueue register
  task automatic wait_held(string name, cell_t head);
    int unsigned waited = 0;
    while (!(enq_valid && enq.head == head)) begin
      @(posedge clk);
      if (++waited > CaseTimeout) begin
        $error("%s: head %0d never reached the enqueue", name, head);
        errors++;
        return;
      end
    end
  endtask

  task automatic expect_equal(string name, longint actual, longint expected);
    checks++;
    if (actual != expected) begin
      $error("%s: %0d, expected %0d", name, actual, expected);
      errors++;
    end
  endtask

  function automatic void all_forwarding();
    for (int p = 0; p < NumPorts; p++) state[p] = PORT_FORWARDING;
  endfunction

  // one data frame from a ring port to HostA against its window
  task automatic window_case(string name, int port, cell_t head, bit drop, longint sfd = -1);
    int unsigned requests_before = fdb_requests;
    int unsigned drops_before = window_drop_count[port];
    int unsigned blocked_before = blocked_count[port];
    mac_addr_t source = (port == 0) ? HostB : Peer;
    queue_id_e queue = (port == 0) ? QUEUE_DATA1 : QUEUE_DATA3;
    send(port, make_frame(HostA, source, 0, 0, 16'h0800, 64), head, 1'b0, '0, sfd);
    if (drop) begin
      expect_enq(name, head, 5'b00000, queue, 0, 0);
      expect_equal({name, ": lookups"}, fdb_requests, requests_before);
    end else begin
      expect_enq(name, head, 5'b00100, queue);
    end
    repeat (3) @(posedge clk);
    expect_equal({name, ": window drops"}, window_drop_count[port], drops_before + drop);
    expect_equal({name, ": blocked"}, blocked_count[port], blocked_before);
  endtask

  // A frame from port 2 to HostB. Port 2 is in first_state until delay cycles after the first
  // word, then Blocking for blocked_cycles, then Forwarding. NBAs keep each state for exactly the
  // edges intended.
  task automatic port_changes(string name, cell_t head, port_state_e first_state,
                              int unsigned delay, int unsigned blocked_cycles, bit drop,
                              bit block_after_end = 1'b0);
    int unsigned requests_before = fdb_requests;
    int unsigned learns_before = learns;
    int unsigned blocked_before = blocked_count[2];
    state[2] = first_state;
    @(posedge clk);
    fork
      send(2, make_frame(HostB, HostA, 0, 0, 16'h0800, 64), head);
      begin
        wait (fire_tb[2] === 1'b1);
        repeat (delay) @(posedge clk);
        if (blocked_cycles != 0) begin
          state[2] <= PORT_BLOCKING;
          repeat (blocked_cycles) @(posedge clk);
        end
        state[2] <= PORT_FORWARDING;
      end
    join
    if (block_after_end) state[2] <= PORT_BLOCKING;
    if (drop) begin
      expect_enq(name, head, 5'b00000, QUEUE_DATA0, 0, 0);
    end else begin
      expect_enq(name, head, 5'b00001, QUEUE_DATA0);
    end
    repeat (3) @(posedge clk);
    expect_equal({name, ": blocked"}, blocked_count[2], blocked_before + drop);
    expect_equal({name, ": lookups"}, fdb_requests, requests_before + !drop);
    expect_equal({name, ": learns"}, learns, learns_before + !drop);
  endtask

  // stimulus
  initial begin
    int unsigned requests_before, rx_before;
    logic [5:0] bin;
    int unsigned purge_expected[NumPorts];
    bit ring_class_extra[cell_t];

    for (int s = 0; s < NumSources; s++) begin
      fire_tb[s] = 1'b0;
      word_tb[s] = '0;
      rec_valid_tb[s] = 1'b0;
      rec_tb[s] = '0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      blocked_count[p] = 0;
      purge_count[p] = 0;
      purge_expected[p] = 0;
    end
    for (int p = 0; p < NumRingPorts; p++) window_drop_count[p] = 0;
    window = '0;
    fdb_port[HostA] = 2;
    fdb_port[HostB] = 0;
    fdb_port[HostC] = 4;

    cfg = '0;
    cfg.station = Station;
    cfg.cpu_bcast = 1'b1;
    cfg.pcp_map = {2'd3, 2'd3, 2'd2, 2'd2, 2'd1, 2'd1, 2'd0, 2'd0};
    cfg.default_prio = {2'd0, 2'd2, 2'd0, 2'd3, 2'd1};
    cfg.ring_etype = DefaultEtype;
    cfg.ring_group = DefaultGroup;
    all_forwarding();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // the testbench's CRC against zlib
    bin = crc_bin(Mcast);
    expect_equal("multicast bin", bin, McastBinZlib);

    // unicast hit, untagged from port 0: default priority of port 0
    send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 64), 1);
    expect_enq("unicast hit", 1, 5'b00100, QUEUE_DATA1);

    // hit on the source port is filtered
    send(2, make_frame(HostA, Unknown, 0, 0, 16'h0800, 64), 2);
    expect_enq("hit on source", 2, 5'b00000, QUEUE_DATA0);

    // hit on the CPU port, tagged
    send(3, make_frame(HostC, HostA, 1, 3'd6, 16'h0800, 64), 3);
    expect_enq("hit on CPU", 3, 5'b10000, QUEUE_DATA3);

    // miss floods the forwarding ports but the source
    send(1, make_frame(Unknown, HostA, 0, 0, 16'h0800, 64), 4);
    expect_enq("unicast miss", 4, 5'b01101, QUEUE_DATA3);

    // station address goes to the CPU only
    send(2, make_frame(Station, HostA, 0, 0, 16'h0800, 64), 5);
    expect_enq("station", 5, 5'b10000, QUEUE_DATA0);

    // broadcast with and without the CPU
    send(3, make_frame(Bcast, HostA, 1, 3'd5, 16'h0800, 64), 6);
    expect_enq("broadcast to CPU", 6, 5'b10111, QUEUE_DATA2);
    cfg.cpu_bcast = 1'b0;
    @(posedge clk);
    send(3, make_frame(Bcast, HostA, 0, 0, 16'h0800, 64), 7);
    expect_enq("broadcast not to CPU", 7, 5'b00111, QUEUE_DATA2);

    // multicast bin set, then every bin but this one
    cfg.mcast_hash = 64'd1 << bin;
    @(posedge clk);
    send(0, make_frame(Mcast, HostB, 0, 0, 16'h0800, 64), 8);
    expect_enq("multicast bin set", 8, 5'b11110, QUEUE_DATA1);
    cfg.mcast_hash = ~(64'd1 << bin);
    @(posedge clk);
    send(0, make_frame(Mcast, HostB, 0, 0, 16'h0800, 64), 9);
    expect_enq("multicast bin clear", 9, 5'b01110, QUEUE_DATA1);

    // blocked source: dropped, counted, no lookup
    state[2] = PORT_BLOCKING;
    requests_before = fdb_requests;
    send(2, make_frame(HostB, HostA, 0, 0, 16'h0800, 64), 10);
    expect_enq("blocked source", 10, 5'b00000, QUEUE_DATA0, 0, 0);
    expect_equal("blocked pulse", blocked_count[2], 1);
    expect_equal("blocked lookup", fdb_requests, requests_before);

    // flood skips the blocked port
    send(1, make_frame(Unknown, HostA, 0, 0, 16'h0800, 64), 11);
    expect_enq("flood with port 2 blocked", 11, 5'b01001, QUEUE_DATA3);

    // bad frame: freed, no lookup
    requests_before = fdb_requests;
    send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 64), 12, 1'b1);
    expect_enq("bad frame", 12, 5'b00000, QUEUE_DATA0, 0, 0);
    expect_equal("bad frame lookup", fdb_requests, requests_before);

    // ring-control relay on a client, through blocking ring ports
    state[0] = PORT_BLOCKING;
    state[1] = PORT_BLOCKING;
    requests_before = fdb_requests;
    rx_before = ring_rx_count;
    send(0, make_ring(Peer, RING_TEST, 16'hBEEF, 32'hCAFE_0001), 13);
    expect_enq("ring relay", 13, 5'b00010, QUEUE_RING, 1, 0);
    expect_equal("ring relay lookup", fdb_requests, requests_before);
    expect_equal("ring rx pulse", ring_rx_count, rx_before + 1);
    expect_equal("ring rx port", ring_rx_last_port, 0);
    expect_equal("ring rx kind", ring_rx_last.kind, RING_TEST);
    expect_equal("ring rx seq", ring_rx_last.seq, 16'hBEEF);
    expect_equal("ring rx topo seq", ring_rx_last.topo_seq, 16'h1234);
    expect_equal("ring rx flags", ring_rx_last.flags, 8'h01);
    expect_equal("ring rx field port", ring_rx_last.port, 8'h01);
    expect_equal("ring rx tstamp field", ring_rx_last.tstamp, 32'hCAFE_0001);
    expect_equal("ring rx sfd tstamp", ring_rx_last_tstamp, 32'h1000 + 13);
    expect_equal("ring rx origin", ring_rx_last.origin, Peer);
    expect_flags("ring relay", 13, 1'b0, 1'b1);

    send(1, make_ring(Peer, RING_TOPO, 16'h0002, 32'h0), 14);
    expect_enq("ring relay topo", 14, 5'b00001, QUEUE_RING, 0, 0);
    expect_flags("ring relay topo", 14, 1'b1, 1'b1);

    // own frame back on a client is not relayed
    send(1, make_ring(Station, RING_LINK_DOWN, 16'h0003, 32'h0), 15);
    expect_enq("ring own frame", 15, 5'b00000, QUEUE_RING, 0, 0);

    // manager consumes
    cfg.ring_manager = 1'b1;
    @(posedge clk);
    rx_before = ring_rx_count;
    send(1, make_ring(Peer, RING_TEST, 16'h0004, 32'h0), 16);
    expect_enq("ring consume on manager", 16, 5'b00000, QUEUE_RING, 1, 0);
    expect_equal("manager ring rx pulse", ring_rx_count, rx_before + 1);
    expect_equal("manager ring rx port", ring_rx_last_port, 1);

    // ring-control frame on a local port
    rx_before = ring_rx_count;
    send(3, make_ring(Peer, RING_TEST, 16'h0005, 32'h0), 17);
    expect_enq("ring on local port", 17, 5'b00000, QUEUE_DATA0, 0, 0);
    expect_equal("no ring rx from a local port", ring_rx_count, rx_before);

    // directed CPU frame, whose urgent and notify bits are ignored
    send(4, make_frame(HostA, Station, 0, 0, 16'h0800, 64), 18, 0,
         '{
             directed: 1'b1,
             mask: 5'b10110,
             queue: QUEUE_DATA2,
             tstamp: 1'b1,
             urgent: 1'b1,
             notify: 1'b1
         });
    expect_enq("directed", 18, 5'b00110, QUEUE_DATA2, 0, 0);
    expect_flags("directed", 18, 1'b0, 1'b0);

    // several sources end together, lookups overlap
    all_forwarding();
    cfg.cpu_bcast = 1'b1;
    @(posedge clk);
    fork
      send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 60), 20);
      send(1, make_frame(Bcast, Peer, 0, 0, 16'h0800, 60), 21);
      send(2, make_frame(HostB, HostA, 0, 0, 16'h0800, 60), 22);
      send(3, make_frame(HostC, Unknown, 0, 0, 16'h0800, 60), 23);
      send(4, make_frame(HostA, HostC, 0, 0, 16'h0800, 60), 24);
    join
    expect_enq("burst 0", 20, 5'b00100, QUEUE_DATA1);
    expect_enq("burst 1", 21, 5'b11101, QUEUE_DATA3);
    expect_enq("burst 2", 22, 5'b00001, QUEUE_DATA0);
    expect_enq("burst 3", 23, 5'b10000, QUEUE_DATA2);
    expect_enq("burst 4", 24, 5'b00100, QUEUE_DATA0);


    // relayed ring-control frames on a client: urgency by type and flags
    cfg.ring_manager = 1'b0;
    @(posedge clk);
    send(0, make_ring(Peer, RING_LINK_DOWN, 16'h0010, 32'h0, 8'h00), 30);
    expect_enq("relay link down", 30, 5'b00010, QUEUE_RING, 0, 0);
    expect_flags("relay link down", 30, 1'b1, 1'b0);
    send(1, make_ring(Peer, RING_TOPO, 16'h0011, 32'h0, 8'h00), 31);
    expect_enq("relay topo closed", 31, 5'b00001, QUEUE_RING, 0, 0);
    expect_flags("relay topo closed", 31, 1'b0, 1'b1);
    send(1, make_ring(HostA, RING_TOPO, 16'h0012, 32'h0, 8'h05), 32);
    expect_enq("relay topo open", 32, 5'b00001, QUEUE_RING, 0, 0);
    expect_flags("relay topo open", 32, 1'b1, 1'b1);
    expect_equal("relay topo origin", ring_rx_last.origin, HostA);
    send(0, make_ring(Peer, RING_TEST, 16'h0013, 32'h0, 8'h02), 33);
    expect_enq("relay urgent test", 33, 5'b00010, QUEUE_RING, 1, 0);
    expect_flags("relay urgent test", 33, 1'b1, 1'b1);
    send(0, make_ring(Peer, RING_TEST, 16'h0014, 32'h0, 8'h05), 34);
    expect_enq("relay plain test", 34, 5'b00010, QUEUE_RING, 1, 0);
    expect_flags("relay plain test", 34, 1'b0, 1'b1);
    send(1, make_ring(Peer, RING_LINK_UP, 16'h0015, 32'h0, 8'h03), 35);
    expect_enq("relay link up", 35, 5'b00001, QUEUE_RING, 0, 0);
    expect_flags("relay link up", 35, 1'b0, 1'b0);
    for (int h = 30; h <= 35; h++) ring_class_extra[cell_t'(h)] = 1'b1;

    // ring engine source: urgency from its control, one done pulse per record
    expect_equal("no done pulse yet", ring_done_count, 0);
    send(5, make_ring(Station, RING_TEST, 16'h0020, 32'h0, 8'h02), 40, 0,
         '{
             directed: 1'b1,
             mask: 5'b00011,
             queue: QUEUE_RING,
             tstamp: 1'b1,
             urgent: 1'b1,
             notify: 1'b1
         });
    expect_enq("generator urgent", 40, 5'b00011, QUEUE_RING, 1, 0);
    expect_flags("generator urgent", 40, 1'b1, 1'b1);
    send(5, make_ring(Station, RING_TOPO, 16'h0021, 32'h0, 8'h00), 41, 0,
         '{
             directed: 1'b1,
             mask: 5'b00001,
             queue: QUEUE_RING,
             tstamp: 1'b0,
             urgent: 1'b0,
             notify: 1'b1
         });
    expect_enq("generator notify", 41, 5'b00001, QUEUE_RING, 0, 0);
    expect_flags("generator notify", 41, 1'b0, 1'b1);
    send(5, make_ring(Station, RING_TEST, 16'h0022, 32'h0, 8'h00), 42, 1,
         '{directed: 1'b1, mask: 5'b00011, queue: QUEUE_RING, default: 1'b0});
    expect_enq("generator bad frame", 42, 5'b00000, QUEUE_RING, 0, 0);
    send(5, make_ring(Station, RING_TEST, 16'h0023, 32'h0, 8'h00), 43, 0,
         '{mask: 5'b00011, queue: QUEUE_RING, default: 1'b0});
    expect_enq("generator not directed", 43, 5'b00000, QUEUE_RING, 0, 0);
    repeat (3) @(posedge clk);
    expect_equal("generator records", ring_records, 4);
    expect_equal("generator done pulses", ring_done_count, 4);
    for (int h = 40; h <= 43; h++) ring_class_extra[cell_t'(h)] = 1'b1;

    // drop windows on the ring ports, with the SFD time 0x1000 + head unless given
    all_forwarding();
    window[0] = '{valid: 1'b1, active: 1'b1, start: 32'h1000 + 50 - 5, stop: 32'h0};
    window_case("window open", 0, 50, 1'b1);
    window[0].start = 32'h1000 + 51 + 1;
    window_case("SFD before the start of an open window", 0, 51, 1'b1);
    window[0] = '{valid: 1'b1, active: 1'b0, start: 32'h1000 + 40, stop: 32'h1000 + 52 + 3};
    window_case("SFD before the stop", 0, 52, 1'b1);
    window[0].stop = 32'h1000 + 53 - 1;
    window_case("SFD after the stop", 0, 53, 1'b0);
    window[0] = '{valid: 1'b1, active: 1'b0, start: 32'h1000 + 54 + 6, stop: 32'h1000 + 54 + 20};
    window_case("SFD before a closed window", 0, 54, 1'b1);
    window[1] = '{valid: 1'b1, active: 1'b1, start: 32'hFFFF_FF00, stop: 32'h0};
    window_case("open window across the wrap", 1, 55, 1'b1);
    window[1] = '{valid: 1'b1, active: 1'b0, start: 32'hFFFF_FF00, stop: 32'h0000_0040};
    window_case("SFD before a stop across the wrap", 1, 56, 1'b1, 32'hFFFF_FFF0);
    window_case("SFD after a stop across the wrap", 1, 57, 1'b0, 32'h0000_0050);
    window[1] = '{valid: 1'b1, active: 1'b1, start: 32'h1000 + 58 + 32'h100, stop: 32'h0};
    window_case("window starting later", 1, 58, 1'b1);
    window[1].valid = 1'b0;
    window_case("open window not valid", 1, 59, 1'b0);
    window[1] = '{valid: 1'b0, active: 1'b0, start: 32'h1000, stop: 32'h1000 + 70 + 10};
    window_case("closed window not valid", 1, 70, 1'b0);
    window[0] = '{valid: 1'b1, active: 1'b1, start: 32'h1000, stop: 32'h0};
    window_case("window of the other ring port", 1, 71, 1'b0);

    // the window opens after the SFD and before the end
    window = '0;
    fork
      window_case("window opening during the frame", 0, 72, 1'b1);
      begin
        wait (fire_tb[0] === 1'b1);
        repeat (4) @(posedge clk);
        window[0] = '{valid: 1'b1, active: 1'b1, start: 32'h1000 + 72 + 100, stop: 32'h0};
      end
    join

    // ring-control frames pass every window
    rx_before = window_drop_count[1];
    window[1] = '{valid: 1'b1, active: 1'b1, start: 32'h1000, stop: 32'h0};
    send(1, make_ring(Peer, RING_TEST, 16'h0030, 32'h0), 73);
    expect_enq("ring-control frame in an open window", 73, 5'b00001, QUEUE_RING, 1, 0);
    window[1] = '{valid: 1'b1, active: 1'b0, start: 32'h1000, stop: 32'h1000 + 74 + 10};
    send(1, make_ring(Peer, RING_TOPO, 16'h0032, 32'h0), 74);
    expect_enq("ring-control frame in a closed window", 74, 5'b00001, QUEUE_RING, 0, 0);
    repeat (3) @(posedge clk);
    expect_equal("ring-control frames not counted as window drops", window_drop_count[1],
                 rx_before);
    ring_class_extra[73] = 1'b1;
    ring_class_extra[74] = 1'b1;

    // a frame on a blocked port counts only as blocked
    window[0] = '{valid: 1'b1, active: 1'b1, start: 32'h1000, stop: 32'h0};
    state[0]  = PORT_BLOCKING;
    rx_before = blocked_count[0];
    send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 64), 75);
    expect_enq("blocked in a window", 75, 5'b00000, QUEUE_DATA1, 0, 0);
    repeat (3) @(posedge clk);
    expect_equal("blocked in a window counted blocked", blocked_count[0], rx_before + 1);
    expect_equal("window drops port 0", window_drop_count[0], 5);
    expect_equal("window drops port 1", window_drop_count[1], 3);
    window = '0;
    all_forwarding();
    @(posedge clk);

    // the source port's state changes while the frame arrives
    port_changes("Blocking to Forwarding", 80, PORT_BLOCKING, 4, 0, 1'b1);
    port_changes("Blocking for four cycles", 81, PORT_FORWARDING, 6, 4, 1'b1);
    port_changes("Blocking for one cycle", 82, PORT_FORWARDING, 6, 1, 1'b1);
    state[2] = PORT_BLOCKING;
    repeat (4) @(posedge clk);
    port_changes("Forwarding from before the first word", 83, PORT_FORWARDING, 0, 0, 1'b0);
    port_changes("Blocking after the end", 84, PORT_FORWARDING, 0, 0, 1'b0, 1'b1);
    all_forwarding();
    @(posedge clk);

    // a flush between the compare and the response
    flush_at_response = 5'b00100;
    send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 64), 60);
    expect_enq("flush at the response", 60, 5'b00000, QUEUE_DATA1);
    purge_expected[2]++;

    // enqueue held across 20 flushes of a destination, a second frame waiting behind it
    hold_enq = 1'b1;
    send(0, make_frame(Unknown, HostB, 0, 0, 16'h0800, 64), 61);
    wait_held("held flood", 61);
    send(3, make_frame(HostA, Unknown, 0, 0, 16'h0800, 64), 62);
    repeat (20) @(posedge clk);
    expect_equal("response waiting", fdb_pending.size(), 0);
    flush(5'b00100, 20);
    expect_equal("held mask", enq.mask, 5'b01010);
    hold_enq = 1'b0;
    expect_enq("held flood after 20 flushes", 61, 5'b01010, QUEUE_DATA1);
    expect_enq("waiting frame after 20 flushes", 62, 5'b00000, QUEUE_DATA2);
    purge_expected[2] += 2;

    // exactly 16 flushes bring the epoch back to its old value
    hold_enq = 1'b1;
    send(1, make_frame(Unknown, Peer, 0, 0, 16'h0800, 64), 63);
    wait_held("held for 16 flushes", 63);
    flush(5'b01000, 16);
    hold_enq = 1'b0;
    expect_enq("held flood after 16 flushes", 63, 5'b00101, QUEUE_DATA3);
    purge_expected[3]++;

    // flushes of ports that are not destinations keep the frame and its epochs
    hold_enq = 1'b1;
    send(0, make_frame(HostA, HostB, 0, 0, 16'h0800, 64), 64);
    wait_held("held across other flushes", 64);
    flush(5'b01001, 20);
    hold_enq = 1'b0;
    expect_enq("flushes of other ports", 64, 5'b00100, QUEUE_DATA1);
    checks++;
    if (enq_seen[64].epochs[3] == epochs[3]) begin
      $error("flushes of other ports: epoch of port 3 is the current one");
      errors++;
    end

    // a directed data frame loses a destination flushed while it waits, a ring-queue frame does not
    hold_enq = 1'b1;
    send(4, make_frame(HostA, Station, 0, 0, 16'h0800, 64), 65, 0,
         '{directed: 1'b1, mask: 5'b00110, queue: QUEUE_DATA2, default: 1'b0});
    wait_held("held directed", 65);
    flush(5'b00010, 3);
    hold_enq = 1'b0;
    expect_enq("directed after a flush", 65, 5'b00100, QUEUE_DATA2, 0, 0, 0);
    purge_expected[1]++;
    hold_enq = 1'b1;
    send(5, make_ring(Station, RING_TOPO, 16'h0031, 32'h0, 8'h01), 66, 0,
         '{directed: 1'b1, mask: 5'b00011, queue: QUEUE_RING, default: 1'b0});
    wait_held("held ring frame", 66);
    flush(5'b00011, 20);
    hold_enq = 1'b0;
    expect_enq("ring frame across flushes", 66, 5'b00011, QUEUE_RING, 0, 0, 0);
    ring_class_extra[66] = 1'b1;

    repeat (3) @(posedge clk);
    for (int p = 0; p < NumPorts; p++) begin
      expect_equal($sformatf("purge discards of port %0d", p), purge_count[p], purge_expected[p]);
    end
    expect_equal("done pulse per generator record", ring_done_count, ring_records);

    repeat (20) @(posedge clk);
    expect_equal("FDB idle", fdb_pending.size(), 0);
    checks++;
    if (max_pending < 2) begin
      $error("lookups never overlapped");
      errors++;
    end
    foreach (ring_class[head]) begin
      // head 17 is a ring-control frame from local port 3, which may not use the reserve
      expect_equal($sformatf("ring class of head %0d", head), ring_class[head],
                   (head >= 13 && head <= 16) || ring_class_extra.exists(head));
    end

    if (errors == 0) begin
      $display("tb_cls: PASSED, %0d checks", checks);
    end else begin
      $error("tb_cls: FAIL, %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
