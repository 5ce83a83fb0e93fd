// Transaction-level forwarding model and scoreboard
package lrs_model_pkg;

  import lrs_pkg::*;
  import lrs_regs_pkg::*;
  import lrs_ring_pkg::*;

  typedef byte unsigned bytes_t[$];

  // aging period register, milliseconds
  localparam reg_addr_t FdbAgePeriodAddr = 12'h054;
  localparam int unsigned FdbAgePeriodReset = 300_000;

  // CPU receive ring and interrupts
  localparam reg_addr_t AddrCntCpuRxOverflow = 12'h070;
  localparam reg_addr_t AddrCntCpuRxDrop = 12'h074;
  localparam reg_addr_t AddrRxCtrl = 12'h0D0;
  localparam reg_addr_t AddrRxStart = 12'h0D4;
  localparam reg_addr_t AddrRxStop = 12'h0D8;
  localparam reg_addr_t AddrRxCurrent = 12'h0DC;
  localparam reg_addr_t AddrRxBoundary = 12'h0E0;
  localparam reg_addr_t AddrRxUsed = 12'h0E4;
  localparam reg_addr_t AddrIrqStatus = 12'h0E8;
  localparam reg_addr_t AddrIrqMask = 12'h0EC;
  localparam int RxRingPages = 64;
  localparam int RxPageBytes = 256;
  localparam int RxHeaderBytes = 4;

  localparam int IrqCpuRxStored = 0;
  localparam int IrqCpuTxError = 1;
  localparam int IrqCpuRxOverflow = 2;
  localparam int IrqCounterFull = 3;
  localparam int IrqLinkChange = 7;

  // receive outcome at a MAC, in the order of precedence
  typedef enum int {
    RX_GOOD,
    RX_OVERFLOW,
    RX_RXER,
    RX_RUNT,
    RX_OVERSIZE,
    RX_ABORTED,
    RX_ALIGN,
    RX_FCS
  } rx_class_e;

  // faults a PHY model can put on one received frame
  typedef struct {
    bit rx_er;
    bit bad_fcs;
    bit abort_fcs;
    int trailing_bits;
  } rx_fault_t;

  localparam rx_fault_t NoFault = '{rx_er: 0, bad_fcs: 0, abort_fcs: 0, trailing_bits: 0};

  // byte and address helpers
  function automatic mac_addr_t mac_at(const ref bytes_t data, input int offset);
    mac_addr_t mac = '0;
    for (int i = 0; i < 6; i++) begin
      if (offset + i < data.size()) mac = {mac[39:0], data[offset+i]};
    end
    return mac;
  endfunction

  function automatic void set_mac(ref bytes_t data, input int offset, input mac_addr_t mac);
    for (int i = 0; i < 6; i++) data[offset+i] = mac[47-8*i-:8];
  endfunction

  function automatic bit is_group(mac_addr_t mac);
    return mac[40];
  endfunction

  function automatic bit is_broadcast(mac_addr_t mac);
    return mac == 48'hFFFF_FFFF_FFFF;
  endfunction

  function automatic bit is_tagged(const ref bytes_t data);
    return data.size() >= 14 && data[12] == 8'h81 && data[13] == 8'h00;
  endfunction

  function automatic logic [15:0] get_etype(const ref bytes_t data);
    if (data.size() < 14) return '0;
    return {data[12], data[13]};
  endfunction

  function automatic string mac_str(mac_addr_t mac);
    return $sformatf("%02x:%02x:%02x:%02x:%02x:%02x", mac[47:40], mac[39:32], mac[31:24],
                     mac[23:16], mac[15:8], mac[7:0]);
  endfunction

  // CRC-32 as zlib.crc32 computes it, kept apart from the design's package on purpose
  function automatic logic [31:0] ref_crc32(const ref bytes_t data, input int count = -1);
    logic [31:0] crc = 32'hFFFF_FFFF;
    int n = (count < 0) ? data.size() : count;
    for (int i = 0; i < n; i++) begin
      crc ^= {24'd0, data[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  // FCS bytes in wire order
  function automatic void add_fcs(ref bytes_t data);
    logic [31:0] fcs = ref_crc32(data);
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
  endfunction

  // multicast bin: top six bits of the MSB-first register, no final inversion
  function automatic int unsigned mcast_bin(mac_addr_t da);
    bytes_t addr;
    logic [31:0] reflected;
    int unsigned bin = 0;
    for (int i = 0; i < 6; i++) addr.push_back(da[47-8*i-:8]);
    reflected = ~ref_crc32(addr);
    for (int i = 0; i < 6; i++) bin = (bin << 1) | reflected[i];
    return bin;
  endfunction

  // MAC address with a given FDB set, for full-set tests
  function automatic mac_addr_t mac_in_set(fdb_set_t set, logic [38:0] upper);
    mac_addr_t mac;
    mac = {upper, 9'd0};
    mac[40] = 1'b0;
    mac[8:0] = set ^ fdb_hash(mac);
    return mac;
  endfunction

  // Test id of a frame, or -1. The testbench payload starts after the header with the marker
  // 0x4C54 and the 32-bit id. Integrity is left to the byte comparison.
  function automatic longint frame_id(const ref bytes_t data);
    int start = is_tagged(data) ? 18 : 14;
    if (data.size() < start + 6) return -1;
    if ({data[start], data[start+1]} != 16'h4C54) return -1;
    return longint'({data[start+2], data[start+3], data[start+4], data[start+5]});
  endfunction

  // Ring-control frame as software or the ring engine would send it, without FCS
  function automatic bytes_t build_ring_frame(mac_addr_t group, mac_addr_t origin,
                                              logic [15:0] etype, ring_type_e kind,
                                              logic [15:0] seq);
    bytes_t data;
    for (int i = 0; i < RingFrameBytes; i++) data.push_back(8'h00);
    set_mac(data, 0, group);
    set_mac(data, 6, origin);
    data[OffsetEtype] = etype[15:8];
    data[OffsetEtype+1] = etype[7:0];
    data[OffsetType] = {4'h0, kind};
    data[OffsetSeq] = seq[15:8];
    data[OffsetSeq+1] = seq[7:0];
    return data;
  endfunction

  // what leaves an RMII transmitter: padding to 60 bytes and a fresh FCS
  function automatic bytes_t wire_image(bytes_t data);
    bytes_t image = data;
    while (image.size() < MinTxBytes) image.push_back(8'h00);
    add_fcs(image);
    return image;
  endfunction

  function automatic int unsigned frame_cells(int unsigned stored_bytes);
    return (stored_bytes + CellBytes - 1) / CellBytes;
  endfunction

  // error class of a frame of wire_len bytes (FCS included) with the given faults
  function automatic rx_class_e rx_classify(int unsigned wire_len, bit vlan, rx_fault_t fault);
    if (fault.rx_er) return RX_RXER;
    if (wire_len < MinWireBytes) return RX_RUNT;
    if (wire_len > (vlan ? MaxTaggedWireBytes : MaxWireBytes)) return RX_OVERSIZE;
    if (fault.abort_fcs) return RX_ABORTED;
    // A lone dibit that does not complete a nibble is not an alignment error.
    if (fault.bad_fcs && fault.trailing_bits >= 4) return RX_ALIGN;
    if (fault.bad_fcs) return RX_FCS;
    return RX_GOOD;
  endfunction

  function automatic int rx_class_counter(rx_class_e cls);
    case (cls)
      RX_FCS: return MAC_CNT_FCS;
      RX_ALIGN: return MAC_CNT_ALIGN;
      RX_RUNT: return MAC_CNT_RUNT;
      RX_OVERSIZE: return MAC_CNT_OVERSIZE;
      RX_RXER: return MAC_CNT_RX_ER;
      RX_ABORTED: return MAC_CNT_ABORTED;
      RX_OVERFLOW: return MAC_CNT_OVERFLOW;
      default: return -1;
    endcase
  endfunction

  // register addresses
  function automatic reg_addr_t port_cnt_addr(int port, int kind);
    return reg_addr_t'(RegPortCntBase + PortCntStride * port + kind);
  endfunction

  function automatic reg_addr_t thresh_addr(int port, int queue);
    return reg_addr_t'(RegThreshBase + ThreshPortStride * port + 4 * queue);
  endfunction

  function automatic reg_addr_t mac_cnt_addr(int port, int counter);
    return reg_addr_t'(RegMacCntBase + MacCntStride * port + 4 * counter);
  endfunction

  `include "lrs_cpu_rx_model.svh"
  `include "lrs_switch_model.svh"
  `include "lrs_ring_model.svh"
  `include "lrs_scoreboard.svh"

endpackage
