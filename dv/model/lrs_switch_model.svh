// One switch: registers, port states, FDB and the forwarding decision

typedef struct {
  bit        valid;
  bit        is_static;
  int        port;
  int        epoch;
  mac_addr_t mac;
} model_entry_t;

class lrs_decision;
  bit         dropped;
  string      reason;
  bit         ring_ctrl;
  bit [4:0]   mask;       // destinations after tail drop
  bit [4:0]   tail_drop;  // destinations refused at enqueue
  int         queue;
  int unsigned cells;
  bytes_t     data;

  function string describe();
    if (dropped) return $sformatf("dropped (%s)", reason);
    return $sformatf("mask %05b queue %0d%s%s", mask, queue, ring_ctrl ? " ring" : "",
                     tail_drop != 0 ? $sformatf(" tail drop %05b", tail_drop) : "");
  endfunction
endclass

class lrs_switch_model;
  string name;

  // software registers
  bit [31:0] ctrl;
  mac_addr_t station;
  bit [63:0] mcast;
  bit [15:0] pcp_map;
  bit [9:0] default_prio;
  bit [15:0] ring_etype;
  mac_addr_t ring_group;
  bit [9:0] port_state_reg;
  int unsigned thresh[NumPorts][NumQueues];
  int unsigned age_period;

  // ring engine registers
  bit [1:0] ring_ctrl;
  int unsigned ring_interval;
  int unsigned ring_threshold;
  int unsigned ring_repeats;
  int unsigned ring_spacing;
  int unsigned ring_window;
  int unsigned ring_hold;

  // Ports 0 and 1 as the ring engine sets them while it is enabled. The model keeps no protocol
  // state, so a test that moves the ring sets them with ring_ports() once it knows the outcome.
  port_state_e ring_port_state[NumRingPorts];
  // ring ports the engine finds silent, set by the test like the states above
  bit ring_silent[NumRingPorts];

  // pins
  bit link_up[NumMacPorts];
  bit rmii_in_reset[NumMacPorts];

  // forwarding database
  model_entry_t fdb[FdbSets][FdbWays];
  int epoch[NumPorts];

  // expected counters
  longint unsigned learn_full;
  longint unsigned no_cell;
  longint unsigned cpu_tx_err;
  longint unsigned port_cnt[NumPorts][3];
  longint unsigned mac_cnt[NumMacPorts][NumMacCnt];

  // CPU receive ring, its counters and the interrupt causes
  lrs_cpu_rx_model cpu_rx;

  // set by the last register write that the design must refuse
  bit write_refused;

  function new(string name = "sw");
    this.name = name;
    cpu_rx = new();
    reset();
    for (int p = 0; p < NumMacPorts; p++) begin
      link_up[p] = 1;
      rmii_in_reset[p] = 0;
    end
  endfunction

  // core reset
  function void reset();
    ctrl = CtrlReset;
    station = '0;
    mcast = '0;
    pcp_map = PcpMapReset[15:0];
    default_prio = '0;
    ring_etype = DefaultEtype;
    ring_group = DefaultGroup;
    port_state_reg = PortStateReset[9:0];
    foreach (thresh[p, q]) thresh[p][q] = ThreshReset;
    age_period = FdbAgePeriodReset;
    ring_ctrl = RingCtrlReset[1:0];
    ring_interval = RingIntervalReset;
    ring_threshold = RingThresholdReset;
    ring_repeats = RingRepeatReset[RingRepeatCount+:RingRepeatCountW];
    ring_spacing = RingRepeatReset[RingRepeatSpacing+:RingRepeatSpacingW];
    ring_window = RingWindowReset;
    ring_hold = RingHoldReset;
    ring_port_state = '{PORT_FORWARDING, PORT_FORWARDING};
    ring_silent = '{0, 0};
    foreach (fdb[s, w]) fdb[s][w] = '{valid: 0, is_static: 0, port: 0, epoch: 0, mac: '0};
    foreach (epoch[p]) epoch[p] = 0;
    cpu_rx.reset();
    clear_counters();
  endfunction

  function void clear_counters();
    learn_full = 0;
    no_cell = 0;
    cpu_tx_err = 0;
    cpu_rx.overflow = 0;
    cpu_rx.dropped = 0;
    foreach (port_cnt[p, k]) port_cnt[p][k] = 0;
    foreach (mac_cnt[p, k]) mac_cnt[p][k] = 0;
  endfunction

  // register writes as software makes them
  function void write_reg(reg_addr_t addr, logic [31:0] data);
    write_refused = 0;
    case (addr)
      RegCtrl: ctrl = data & 32'h7;
      RegStationLo: station[31:0] = data;
      RegStationHi: station[47:32] = data[15:0];
      RegMcastLo: mcast[31:0] = data;
      RegMcastHi: mcast[63:32] = data;
      RegPcpMap: pcp_map = data[15:0];
      RegRingEtype: ring_etype = data[15:0];
      RegRingGroupLo: ring_group[31:0] = data;
      RegRingGroupHi: ring_group[47:32] = data[15:0];
      RegPortState: port_state_reg = data[9:0];
      RegDefaultPrio: default_prio = data[9:0];
      RegFdbFlush: flush(data[4:0]);
      FdbAgePeriodAddr: age_period = data[19:0];
      AddrCntCpuRxOverflow, AddrCntCpuRxDrop, AddrRxCtrl, AddrRxStart, AddrRxStop, AddrRxCurrent,
      AddrIrqStatus, AddrIrqMask:
        write_refused = cpu_rx.write(addr, data);
      RegRingCtrl: begin
        if (ring_ctrl[RingCtrlEnable]) begin
          ring_ctrl[RingCtrlEnable] = data[RingCtrlEnable];
          if (!ring_ctrl[RingCtrlEnable]) ring_silent = '{0, 0};
        end else begin
          ring_ctrl = data[1:0];
          if (ring_ctrl[RingCtrlEnable]) ring_engine_start();
        end
      end
      RegRingHold: ring_hold = data[RingHoldW-1:0];
      RegRingInterval, RegRingThreshold, RegRingRepeat, RegRingWindow: begin
        if (ring_ctrl[RingCtrlEnable]) write_refused = 1;
        else write_ring_protocol(addr, data);
      end
      default: begin
        // status, sequence, miss and round-trip registers are read only, the counters clear
        if (addr >= RegRingStatus && addr < RegRingCntBase) write_refused = 1;
        if (addr >= RegThreshBase && addr < RegThreshBase + ThreshPortStride * NumPorts) begin
          int port = (addr - RegThreshBase) / ThreshPortStride;
          int queue = ((addr - RegThreshBase) % ThreshPortStride) / 4;
          if (queue < NumDataQueues) thresh[port][queue] = data[9:0];
        end
      end
    endcase
  endfunction

  // stored clamped, as the register file keeps them
  function void write_ring_protocol(reg_addr_t addr, logic [31:0] data);
    int unsigned value;
    case (addr)
      RegRingInterval: begin
        value = data[IntervalW-1:0];
        ring_interval = (value < IntervalMinUs) ? IntervalMinUs :
                        (value > IntervalMaxUs) ? IntervalMaxUs : value;
      end
      RegRingThreshold: begin
        value = data[3:0];
        ring_threshold = (value < ThresholdMin) ? ThresholdMin :
                         (value > ThresholdMax) ? ThresholdMax : value;
      end
      RegRingRepeat: begin
        value = data[RingRepeatCount+:RingRepeatCountW];
        ring_repeats = (value < RepeatsMin) ? RepeatsMin : value;
        value = data[RingRepeatSpacing+:RingRepeatSpacingW];
        ring_spacing = (value < SpacingMinUs) ? SpacingMinUs : value;
      end
      default: ring_window = data[15:0];
    endcase
  endfunction

  // register values as a read returns them
  function logic [31:0] ring_reg(reg_addr_t addr);
    case (addr)
      RegRingCtrl: return 32'(ring_ctrl);
      RegRingInterval: return ring_interval;
      RegRingThreshold: return ring_threshold;
      RegRingRepeat: return {16'(ring_spacing), 16'(ring_repeats)};
      RegRingWindow: return ring_window;
      RegRingHold: return ring_hold;
      default: return '0;
    endcase
  endfunction

  function bit ring_engine_on();
    return ring_ctrl[RingCtrlEnable];
  endfunction

  function int primary_port();
    return ring_ctrl[RingCtrlSwap] ? 1 : 0;
  endfunction

  // A started engine has a closed ring: the manager blocks its secondary, a client holds nothing
  function void ring_engine_start();
    ring_port_state = '{PORT_FORWARDING, PORT_FORWARDING};
    ring_silent = '{0, 0};
    if (ctrl[CtrlRingManager]) ring_port_state[1-primary_port()] = PORT_BLOCKING;
  endfunction

  function void ring_ports(port_state_e port0, port_state_e port1);
    ring_port_state[0] = port0;
    ring_port_state[1] = port1;
  endfunction

  function port_state_e state(int port);
    if (port < NumMacPorts && (!link_up[port] || rmii_in_reset[port])) return PORT_DISABLED;
    if (port < NumRingPorts && ring_engine_on())
      return ring_silent[port] ? PORT_DISABLED : ring_port_state[port];
    case (port_state_reg[2*port+:2])
      2'd1: return PORT_BLOCKING;
      2'd2: return PORT_FORWARDING;
      default: return PORT_DISABLED;
    endcase
  endfunction

  function bit forwarding(int port);
    return state(port) == PORT_FORWARDING;
  endfunction

  // FDB
  function bit live(model_entry_t entry);
    return entry.valid && (entry.is_static || entry.epoch == epoch[entry.port]);
  endfunction

  function int find_way(mac_addr_t mac);
    fdb_set_t set = fdb_hash(mac);
    for (int w = 0; w < FdbWays; w++) begin
      if (fdb[set][w].valid && fdb[set][w].mac == mac) return w;
    end
    return -1;
  endfunction

  function int free_way(fdb_set_t set);
    for (int w = 0; w < FdbWays; w++) begin
      if (!fdb[set][w].valid || (!fdb[set][w].is_static && !live(fdb[set][w]))) return w;
    end
    return -1;
  endfunction

  // port of a live entry, or -1
  function int lookup(mac_addr_t mac);
    int way = find_way(mac);
    if (way < 0) return -1;
    if (!live(fdb[fdb_hash(mac)][way])) return -1;
    return fdb[fdb_hash(mac)][way].port;
  endfunction

  function void learn(mac_addr_t mac, int port);
    fdb_set_t set = fdb_hash(mac);
    int way = find_way(mac);
    if (way >= 0 && fdb[set][way].is_static) return;
    if (way < 0) way = free_way(set);
    if (way < 0) begin
      learn_full++;
      return;
    end
    fdb[set][way] = '{valid: 1, is_static: 0, port: port, epoch: epoch[port], mac: mac};
  endfunction

  // Software commands, returning the result code. READ and DELETE report OK only for a live
  // entry. DELETE removes the address whatever its state.
  function fdb_res_e fdb_add(mac_addr_t mac, int port, bit is_static);
    fdb_set_t set = fdb_hash(mac);
    int way = find_way(mac);
    if (way < 0) way = free_way(set);
    if (way < 0) return FDB_RES_FULL;
    fdb[set][way] = '{valid: 1, is_static: is_static, port: port, epoch: epoch[port], mac: mac};
    return FDB_RES_OK;
  endfunction

  function fdb_res_e fdb_delete(mac_addr_t mac);
    int way = find_way(mac);
    bit was_live;
    if (way < 0) return FDB_RES_NOT_FOUND;
    was_live = live(fdb[fdb_hash(mac)][way]);
    fdb[fdb_hash(mac)][way].valid = 0;
    return was_live ? FDB_RES_OK : FDB_RES_NOT_FOUND;
  endfunction

  function fdb_res_e fdb_read(mac_addr_t mac, output model_entry_t entry);
    int way = find_way(mac);
    entry = '{valid: 0, is_static: 0, port: 0, epoch: 0, mac: '0};
    if (way < 0 || !live(fdb[fdb_hash(mac)][way])) return FDB_RES_NOT_FOUND;
    entry = fdb[fdb_hash(mac)][way];
    return FDB_RES_OK;
  endfunction

  // Flushed dynamic entries are dead at once and free for learning. The scrub only removes what
  // is already dead, so the model leaves them in place. A port's all-dead state after 15 retired
  // epochs is not modelled, and no test flushes one port that often.
  function void flush(bit [4:0] ports);
    for (int p = 0; p < NumPorts; p++) if (ports[p]) epoch[p]++;
  endfunction

  function int live_entries();
    int count = 0;
    foreach (fdb[s, w]) if (live(fdb[s][w])) count++;
    return count;
  endfunction

  // Aging removes an idle dynamic entry between one and two periods after its last learn. The
  // model keeps no clock, so a test that has waited past two periods removes the entry here.
  function bit expire(mac_addr_t mac);
    int way = find_way(mac);
    if (way < 0) return 0;
    if (fdb[fdb_hash(mac)][way].is_static) return 0;
    fdb[fdb_hash(mac)][way].valid = 0;
    return 1;
  endfunction

  function bit is_ring_ctrl(const ref bytes_t data);
    return !is_tagged(data) && mac_at(data, 0) == ring_group && get_etype(data) == ring_etype;
  endfunction

  function int data_queue(const ref bytes_t data, int src);
    if (is_tagged(data)) return pcp_map[2*data[14][7:5]+:2];
    return default_prio[2*src+:2];
  endfunction

  // MAC receive side: counts the frame and tells whether it goes on to the switch
  function bit mac_receive(int port, int unsigned wire_len, bit vlan, rx_fault_t fault);
    rx_class_e cls = rx_classify(wire_len, vlan, fault);
    if (cls != RX_GOOD) begin
      mac_cnt[port][rx_class_counter(cls)]++;
      return 0;
    end
    mac_cnt[port][MAC_CNT_RX_FRAMES]++;
    mac_cnt[port][MAC_CNT_RX_BYTES] += wire_len - FcsBytes;
    return 1;
  endfunction

  // MAC transmit side
  function void mac_send(int port, int unsigned stored_len);
    mac_cnt[port][MAC_CNT_TX_FRAMES]++;
    mac_cnt[port][MAC_CNT_TX_BYTES] += (stored_len < MinTxBytes) ? MinTxBytes : stored_len;
  endfunction

  // Forwarding decision for a good frame (FCS stripped) from port src. Directed CPU frames take
  // their mask and queue from tuser. Queue depths are taken as empty, so a test that congests a
  // port must account for tail drops itself.
  function lrs_decision forward(int src, bytes_t data, bit [7:0] tuser = '0);
    lrs_decision dec = new();
    mac_addr_t da = mac_at(data, 0);
    mac_addr_t sa = mac_at(data, 6);
    bit [4:0] mask = '0;
    dec.data = data;
    dec.cells = frame_cells(data.size());

    // directed CPU frames, blocked like any CPU data frame
    if (src == CpuPort && tuser[0]) begin
      if (!forwarding(CpuPort)) begin
        port_cnt[CpuPort][PortCntBlocked/4]++;
        dec.dropped = 1;
        dec.reason = "CPU port not forwarding";
        return dec;
      end
      for (int p = 0; p < NumMacPorts; p++) if (tuser[1+p]) mask[p] = 1;
      dec.queue = tuser[7:6];
      apply_thresholds(dec, mask);
      return dec;
    end

    // ring control
    if (is_ring_ctrl(data)) begin
      dec.ring_ctrl = 1;
      dec.queue = QUEUE_RING;
      if (src >= NumRingPorts) begin
        dec.dropped = 1;
        dec.reason = "ring control on a local port";
      end else if (ctrl[CtrlRingManager]) begin
        dec.dropped = 1;
        dec.reason = "consumed by the manager";
      end else if (sa == station) begin
        dec.dropped = 1;
        dec.reason = "own ring frame";
      end else if (state(1 - src) == PORT_DISABLED) begin
        dec.dropped = 1;
        dec.reason = "other ring port disabled";
      end else begin
        dec.mask[1-src] = 1;
      end
      return dec;
    end

    // data frames
    if (!forwarding(src)) begin
      if (src < NumPorts) port_cnt[src][PortCntBlocked/4]++;
      dec.dropped = 1;
      dec.reason = "source port not forwarding";
      return dec;
    end
    dec.queue = data_queue(data, src);
    if (!is_group(sa)) learn(sa, src);

    if (!is_group(da)) begin
      int hit = lookup(da);
      bit promisc = ctrl[CtrlCpuPromisc];
      if (da == station) mask[CpuPort] = 1;
      else if (hit == CpuPort) mask[CpuPort] = 1;
      else if (hit >= 0) begin
        if (hit != src && forwarding(hit)) mask[hit] = 1;
        mask[CpuPort] = promisc;
      end else begin
        for (int p = 0; p < NumMacPorts; p++) if (p != src && forwarding(p)) mask[p] = 1;
        mask[CpuPort] = promisc;
      end
    end else begin
      for (int p = 0; p < NumMacPorts; p++) if (p != src && forwarding(p)) mask[p] = 1;
      if (is_broadcast(da)) mask[CpuPort] = ctrl[CtrlCpuBcast] || ctrl[CtrlCpuPromisc];
      else mask[CpuPort] = mcast[mcast_bin(da)] || ctrl[CtrlCpuPromisc];
      if (da == station) mask[CpuPort] = 1;
    end
    if (src == CpuPort || !forwarding(CpuPort)) mask[CpuPort] = 0;
    apply_thresholds(dec, mask);
    if (dec.mask == 0 && dec.tail_drop == 0) begin
      dec.dropped = 1;
      dec.reason = "no destination";
    end
    return dec;
  endfunction

  function void apply_thresholds(lrs_decision dec, bit [4:0] mask);
    for (int p = 0; p < NumPorts; p++) begin
      if (!mask[p]) continue;
      if (dec.cells > thresh[p][dec.queue]) begin
        dec.tail_drop[p] = 1;
        port_cnt[p][PortCntTailDrop/4]++;
      end else begin
        dec.mask[p] = 1;
      end
    end
  endfunction

  // Dequeue right after enqueue: a data frame for a port that is not forwarding is discarded.
  // A frame for the CPU is dropped while the receive ring is stopped, and is placed in the ring
  // here only when the test asks for it. Returns the ports that send the frame.
  function bit [4:0] dequeue(lrs_decision dec);
    bit [4:0] sent = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (!dec.mask[p]) continue;
      if (dec.ring_ctrl ? state(p) == PORT_DISABLED : !forwarding(p)) begin
        port_cnt[p][PortCntDiscard/4]++;
        continue;
      end
      if (p == CpuPort && !cpu_rx.running) begin
        cpu_rx.dropped++;
        continue;
      end
      if (p == CpuPort && cpu_rx.place_at_dequeue && cpu_rx.store(dec.data) == null) continue;
      sent[p] = 1;
      if (p < NumMacPorts) mac_send(p, dec.data.size());
    end
    return sent;
  endfunction

  // good RMII frame end to end through the switch: MAC counters, decision, dequeue
  function lrs_decision receive(int port, bytes_t data, rx_fault_t fault = NoFault,
                                int unsigned wire_len = 0);
    lrs_decision dec;
    if (wire_len == 0) wire_len = data.size() + FcsBytes;
    if (!mac_receive(port, wire_len, is_tagged(data), fault)) begin
      dec = new();
      dec.dropped = 1;
      dec.reason = "bad frame";
      dec.data = data;
      return dec;
    end
    dec = forward(port, data);
    dec.mask = dequeue(dec);
    return dec;
  endfunction

  // CPU frame from s_axis
  function lrs_decision cpu_send(bytes_t data, bit [7:0] tuser = '0);
    lrs_decision dec;
    int unsigned limit = (is_tagged(data) ? MaxTaggedWireBytes : MaxWireBytes) - FcsBytes;
    if (data.size() < 14 || data.size() > limit) begin
      cpu_tx_err++;
      cpu_rx.irq_status[IrqCpuTxError] = 1;
      dec = new();
      dec.dropped = 1;
      dec.reason = "CPU frame length";
      dec.data = data;
      return dec;
    end
    dec = forward(CpuPort, data, tuser);
    dec.mask = dequeue(dec);
    return dec;
  endfunction

endclass
