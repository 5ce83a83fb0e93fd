// Testbench frames, checkers and scoreboards
package lrs_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function int unsigned lrs_crc32_byte(
    input int unsigned crc,
    input byte unsigned value
  );

  typedef byte unsigned byte_q_t[$];
  typedef logic [47:0] mac_t;

  localparam mac_t BroadcastMac = 48'hFF_FF_FF_FF_FF_FF;
  localparam logic [15:0] TestEtype = 16'h88B6;
  localparam logic [15:0] VlanEtype = 16'h8100;
  localparam logic [15:0] PayloadMagic = 16'h4C54;
  localparam int unsigned PayloadHeaderBytes = 8;  // magic, id, length
  localparam int unsigned PayloadMinBytes = 12;    // header and checksum
  localparam int NoDibit = 32'h7FFF_FFFF;

  typedef enum int {
    PAYLOAD_OK,
    PAYLOAD_NONE,
    PAYLOAD_BAD
  } payload_status_e;

  // error count

  int unsigned tb_errors;

  function automatic void tb_error(string msg);
    tb_errors++;
    $error("%s", msg);
  endfunction

  // unique ids, below the range kept for the case files

  localparam int unsigned CaseUidBase = 32'hC000_0000;
  int unsigned uid_counter;

  function automatic int unsigned new_uid();
    uid_counter++;
    return uid_counter;
  endfunction

  // CRC-32 and FCS

  function automatic int unsigned crc32(const ref byte_q_t data, input int first, input int count);
    int unsigned crc = 0;
    for (int i = first; i < first + count; i++) crc = lrs_crc32_byte(crc, data[i]);
    return crc;
  endfunction

  function automatic int unsigned fcs_of(const ref byte_q_t data);
    return {data[data.size()-1], data[data.size()-2], data[data.size()-3], data[data.size()-4]};
  endfunction

  function automatic void append_fcs(ref byte_q_t data);
    int unsigned crc = crc32(data, 0, data.size());
    for (int i = 0; i < 4; i++) data.push_back(8'(crc >> (8 * i)));
  endfunction

  function automatic bit fcs_good(const ref byte_q_t data);
    if (data.size() < 5) return 0;
    return fcs_of(data) == crc32(data, 0, data.size() - 4);
  endfunction

  // Complemented FCS, the mark of a frame aborted by its sender
  function automatic bit fcs_inverted(const ref byte_q_t data);
    if (data.size() < 5) return 0;
    return fcs_of(data) == ~crc32(data, 0, data.size() - 4);
  endfunction

  // field helpers

  function automatic void put_mac(ref byte_q_t data, input mac_t mac);
    for (int i = 5; i >= 0; i--) data.push_back(mac[8*i+:8]);
  endfunction

  function automatic mac_t get_mac(const ref byte_q_t data, input int offset);
    mac_t mac;
    for (int i = 0; i < 6; i++) mac[8*(5-i)+:8] = data[offset+i];
    return mac;
  endfunction

  function automatic void put_be(ref byte_q_t data, input longint unsigned value, input int bytes);
    for (int i = bytes - 1; i >= 0; i--) data.push_back(8'(value >> (8 * i)));
  endfunction

  function automatic longint unsigned get_be(const ref byte_q_t data, input int offset,
                                             input int bytes);
    longint unsigned value = 0;
    for (int i = 0; i < bytes; i++) value = (value << 8) | 64'(data[offset+i]);
    return value;
  endfunction

  // Test payload: magic 0x4C54, 32-bit id, 16-bit length of the whole payload,
  // filler drawn from the id, then the CRC-32 of everything before it.
  function automatic byte_q_t make_payload(int unsigned uid, int unsigned length);
    byte_q_t payload;
    int unsigned lfsr = uid ^ 32'h5A5A_1234;
    int unsigned sum;
    put_be(payload, 64'(PayloadMagic), 2);
    put_be(payload, 64'(uid), 4);
    put_be(payload, 64'(length), 2);
    while (payload.size() < length - 4) begin
      lfsr = lfsr * 32'd1664525 + 32'd1013904223;
      payload.push_back(8'(lfsr >> 24));
    end
    sum = crc32(payload, 0, payload.size());
    put_be(payload, 64'(sum), 4);
    return payload;
  endfunction

  // Check a test payload at one offset
  function automatic payload_status_e check_payload_at(const ref byte_q_t data, input int offset,
                                                       input int limit, output int unsigned uid);
    int unsigned length;
    uid = 0;
    if (offset + PayloadMinBytes > limit) return PAYLOAD_NONE;
    if (get_be(data, offset, 2) != 64'(PayloadMagic)) return PAYLOAD_NONE;
    uid = 32'(get_be(data, offset + 2, 4));
    length = 32'(get_be(data, offset + 6, 2));
    if (length < PayloadMinBytes || offset + length > limit) return PAYLOAD_BAD;
    if (32'(get_be(data, offset + length - 4, 4)) != crc32(data, offset, length - 4))
      return PAYLOAD_BAD;
    return PAYLOAD_OK;
  endfunction

  // Find the test payload of a frame. With fcs set the last four bytes are not
  // searched. With scan set every offset is tried, for streams that carry
  // a header in front of the frame.
  function automatic payload_status_e find_payload(const ref byte_q_t data, input bit fcs,
                                                   input bit scan, output int unsigned uid);
    int limit = data.size() - (fcs ? 4 : 0);
    int offset;
    payload_status_e status;
    uid = 0;
    if (!scan) begin
      if (limit < 14) return PAYLOAD_NONE;
      offset = (get_be(data, 12, 2) == 64'(VlanEtype)) ? 18 : 14;
      return check_payload_at(data, offset, limit, uid);
    end
    for (offset = 0; offset + int'(PayloadMinBytes) <= limit; offset++) begin
      status = check_payload_at(data, offset, limit, uid);
      if (status != PAYLOAD_NONE) return status;
    end
    return PAYLOAD_NONE;
  endfunction

  // frame

  class lrs_frame;
    byte_q_t     data;          // after the SFD, FCS included when on the wire
    byte_q_t     tail_dibits;   // dibits after the last whole byte, values 0 to 3
    int unsigned uid;
    bit          has_uid;

    // receive options, applied by the PHY that plays the frame
    int          gap_clocks;         // minimum idle before the frame, 0 for the PHY default
    int          crs_toggle_nibbles; // last nibbles sent with CRS_DV toggling
    int          rx_er_dibit = NoDibit;  // dibit index from the first one after the SFD

    // filled in by PHYs, cables and collectors
    realtime     sfd_time;
    bit          preamble_ok = 1;
    bit          complete = 1;   // clear while a PHY is still decoding it
    string       source;

    // relay through a cable: bytes come from feed as it grows, with flips applied
    lrs_frame    feed;
    realtime     not_before;
    byte unsigned flips[int];
    bit          corrupted;
    bit          abort_on_cable;
    bit          cut;

    function lrs_frame copy();
      lrs_frame twin = new();
      twin.data = data;
      twin.tail_dibits = tail_dibits;
      twin.uid = uid;
      twin.has_uid = has_uid;
      twin.gap_clocks = gap_clocks;
      twin.crs_toggle_nibbles = crs_toggle_nibbles;
      twin.rx_er_dibit = rx_er_dibit;
      twin.sfd_time = sfd_time;
      twin.preamble_ok = preamble_ok;
      twin.corrupted = corrupted;
      twin.source = source;
      return twin;
    endfunction

    function int size();
      return data.size();
    endfunction

    function mac_t da();
      return (data.size() >= 6) ? get_mac(data, 0) : '0;
    endfunction

    function mac_t sa();
      return (data.size() >= 12) ? get_mac(data, 6) : '0;
    endfunction

    function bit fcs_ok();
      return fcs_good(data);
    endfunction

    function bit aborted();
      return fcs_inverted(data);
    endfunction

    function bit is_tagged();
      return data.size() >= 14 && get_be(data, 12, 2) == 64'(VlanEtype);
    endfunction

    function string describe();
      return $sformatf("%0d bytes da %012h sa %012h uid %0d%s", data.size(), da(), sa(), uid,
                       has_uid ? "" : " (none)");
    endfunction

    // Build a frame of wire_len bytes including the FCS. Frames too short for
    // a test payload are filled with the id's low byte and carry no id.
    static function lrs_frame build(mac_t da, mac_t sa, int wire_len, int unsigned uid = 0,
                                    bit vlan = 0, logic [2:0] pcp = 0, logic [11:0] vid = 1,
                                    logic [15:0] etype = TestEtype);
      lrs_frame frame = new();
      int header = vlan ? 18 : 14;
      int payload_len = wire_len - header - 4;
      byte_q_t payload;
      if (uid == 0) uid = new_uid();
      put_mac(frame.data, da);
      put_mac(frame.data, sa);
      if (vlan) begin
        put_be(frame.data, 64'(VlanEtype), 2);
        put_be(frame.data, 64'({pcp, 1'b0, vid}), 2);
      end
      put_be(frame.data, 64'(etype), 2);
      if (payload_len >= int'(PayloadMinBytes)) begin
        payload = make_payload(uid, payload_len);
        frame.data = {frame.data, payload};
        frame.uid = uid;
        frame.has_uid = 1;
      end else begin
        for (int i = 0; i < payload_len; i++) frame.data.push_back(8'(uid));
      end
      append_fcs(frame.data);
      return frame;
    endfunction

    // Wrap bytes as they are, FCS included
    static function lrs_frame from_bytes(byte_q_t bytes, bit fcs = 1);
      lrs_frame frame = new();
      frame.data = bytes;
      void'(frame.identify(fcs, 0));
      return frame;
    endfunction

    // Read the test id, if the frame carries one
    function payload_status_e identify(bit fcs, bit scan);
      payload_status_e status = find_payload(data, fcs, scan, uid);
      has_uid = (status == PAYLOAD_OK);
      return status;
    endfunction
  endclass

  // Anything that takes frames: stations, cables, model hooks
  virtual class lrs_frame_sink;
    pure virtual function void put(lrs_frame frame);
  endclass

  // Collects frames for a process that waits on them
  class lrs_frame_queue extends lrs_frame_sink;
    lrs_frame frames[$];
    event     arrived;

    virtual function void put(lrs_frame frame);
      frames.push_back(frame);
      ->arrived;
    endfunction

    task get(output lrs_frame frame);
      while (frames.size() == 0) @arrived;
      frame = frames.pop_front();
    endtask
  endclass

  // case files: one frame a line in hex, '#' starts a comment line

  function automatic int hex_digit(byte c);
    int code = int'(c);
    if (code >= "0" && code <= "9") return code - "0";
    if (code >= "a" && code <= "f") return code - "a" + 10;
    if (code >= "A" && code <= "F") return code - "A" + 10;
    return -1;
  endfunction

  function automatic void read_hex_frames(string path, ref lrs_frame frames[$],
                                          ref string names[$]);
    int fd = $fopen(path, "r");
    string line;
    string name = "";
    int count;
    if (fd == 0) begin
      tb_error($sformatf("cannot open case file %s", path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      byte_q_t bytes = {};
      int high = -1;
      if (line.len() > 0 && line[0] == "#") begin
        name = line.substr(1, line.len() - 1);
        while (name.len() > 0 && (name[0] == " ")) name = name.substr(1, name.len() - 1);
        while (name.len() > 0 && (name[name.len()-1] inside {8'd10, 8'd13, 8'd32}))
          name = name.substr(0, name.len() - 2);
        continue;
      end
      for (int i = 0; i < line.len(); i++) begin
        int digit = hex_digit(line[i]);
        if (line[i] inside {8'd10, 8'd13, 8'd32}) continue;
        if (digit < 0) begin
          tb_error($sformatf("%s: bad character in line %0d", path, frames.size() + 1));
          break;
        end
        if (high < 0) high = digit;
        else begin
          bytes.push_back(8'(high * 16 + digit));
          high = -1;
        end
      end
      if (bytes.size() == 0) continue;
      frames.push_back(lrs_frame::from_bytes(bytes));
      names.push_back(name);
      count++;
    end
    $fclose(fd);
    if (count == 0) tb_error($sformatf("case file %s holds no frame", path));
  endfunction

  // pcap writer, nanosecond timestamps, Ethernet with the FCS kept

  class lrs_pcap;
    string path;
    int    fd;
    int    frames;
    int    bad_fcs_allowed;

    function new(string path);
      this.path = path;
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return;
      end
      put32(32'hA1B2_3C4D);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      // LINKTYPE_ETHERNET, whose readers must be told that the FCS is kept
      put32(32'd1);
    endfunction

    function void put16(int unsigned value);
      $fwrite(fd, "%c%c", 8'(value), 8'(value >> 8));
    endfunction

    function void put32(int unsigned value);
      $fwrite(fd, "%c%c%c%c", 8'(value), 8'(value >> 8), 8'(value >> 16), 8'(value >> 24));
    endfunction

    function void write(lrs_frame frame);
      longint unsigned ns;
      if (fd == 0) return;
      ns = longint'(frame.sfd_time);
      put32(32'(ns / 1_000_000_000));
      put32(32'(ns % 1_000_000_000));
      put32(frame.data.size());
      put32(frame.data.size());
      foreach (frame.data[i]) $fwrite(fd, "%c", frame.data[i]);
      frames++;
    endfunction

    // The side file tells the pcap check how many frames to expect and how
    // many of them may carry a bad FCS.
    function void close();
      int side;
      if (fd == 0) return;
      $fclose(fd);
      fd = 0;
      side = $fopen({path, ".expect"}, "w");
      $fwrite(side, "frames %0d\nbad_fcs_allowed %0d\n", frames, bad_fcs_allowed);
      $fclose(side);
    endfunction
  endclass

  // RMII PHY engine. The PHY's interface calls clock_edge() at every rising
  // edge of its reference clock, so no class process waits on a signal.
  // Frames given to put() are played toward the switch. Frames the switch
  // sends are decoded and handed to the stream taps at their SFD, while
  // still growing, and to the pcap and the sinks at their end.

  localparam int unsigned PreambleDibits = 32;  // seven 0x55 and the SFD
  localparam int unsigned MinGapClocks = 48;

  class lrs_phy_core extends lrs_frame_sink;
    string         name;
    real           ppm;
    realtime       phase;
    bit            link = 1;
    int            gap_clocks = MinGapClocks;
    bit            strict_tx = 1;  // preamble, whole bytes, gap and size on transmit
    lrs_pcap       pcap;
    lrs_frame_sink sinks[$];
    lrs_frame_sink stream_taps[$];

    lrs_frame      pending[$];
    lrs_frame      current;
    bit            playing;
    bit            abort_request;
    int            frames_played;
    int            frames_dropped;
    int            frames_decoded;

    // receive engine
    lrs_frame      source;
    int            index;
    int            toggle_from;
    realtime       idle_since = -1.0e9;

    // transmit engine
    lrs_frame      tx_frame;
    bit            tx_active;
    bit            sfd_seen;
    bit            seen_frame;
    int            preamble;
    int            dibit_count;
    logic [7:0]    shift;
    realtime       last_edge;
    realtime       end_time = -1.0e9;

    function new(string name, real ppm = 0.0);
      this.name = name;
      this.ppm = ppm;
      phase = real'($urandom_range(19_999)) / 1000.0;
    endfunction

    function real period();
      return 20.0 / (1.0 + ppm * 1.0e-6);
    endfunction

    function void open_pcap(string path);
      pcap = new(path);
    endfunction

    // The link pin follows at the next reference clock edge
    function void set_link(bit up);
      link = up;
    endfunction

    function bit link_up();
      return link;
    endfunction

    // Queue a frame toward the switch
    virtual function void put(lrs_frame frame);
      pending.push_back(frame);
    endfunction

    // Drop queued frames and, if asked, end the one on the wire at once
    function void flush(bit abort_current = 1);
      frames_dropped += pending.size();
      pending.delete();
      if (abort_current && playing) abort_request = 1;
    endfunction

    function bit idle();
      return pending.size() == 0 && !playing;
    endfunction

    function void clock_edge(realtime now, logic tx_en, logic [1:0] txd, output logic crs_dv,
                             output logic [1:0] rxd, output logic rx_er);
      transmit_edge(now, tx_en, txd);
      receive_edge(now, crs_dv, rxd, rx_er);
      last_edge = now;
    endfunction

    // receive side, toward the switch

    function void receive_edge(realtime now, output logic crs_dv, output logic [1:0] rxd,
                               output logic rx_er);
      logic [1:0] dibit;
      int data_index;
      crs_dv = 1'b0;
      rxd = 2'b00;
      rx_er = 1'b0;
      if (!playing) begin
        lrs_frame frame;
        int gap;
        if (pending.size() == 0) return;
        frame = pending[0];
        if (frame.not_before > now) return;
        gap = (frame.gap_clocks > gap_clocks) ? frame.gap_clocks : gap_clocks;
        if ((now - idle_since) / period() < real'(gap) - 0.5) return;
        void'(pending.pop_front());
        if (frame.cut || !link) begin
          frames_dropped++;
          return;
        end
        current = frame;
        source = (frame.feed != null) ? frame.feed : frame;
        index = 0;
        toggle_from = -1;
        abort_request = 0;
        playing = 1;
      end

      data_index = index - PreambleDibits;
      if (abort_request || current.cut) begin
        end_play(now);
        return;
      end
      if (index < PreambleDibits) dibit = (index == PreambleDibits - 1) ? 2'b11 : 2'b01;
      else if (data_index / 4 < source.data.size()) begin
        byte unsigned value = source.data[data_index/4];
        if (current.flips.exists(data_index / 4)) value ^= current.flips[data_index/4];
        dibit = 2'(value >> (2 * (data_index % 4)));
      end else if (!source.complete) begin
        tb_error($sformatf("%s: relayed frame ran dry at byte %0d", name, data_index / 4));
        end_play(now);
        return;
      end else if (data_index - 4 * source.data.size() < source.tail_dibits.size())
        dibit = 2'(source.tail_dibits[data_index-4*source.data.size()]);
      else begin
        end_play(now);
        return;
      end
      if (source.complete && toggle_from < 0)
        toggle_from = PreambleDibits + 4 * source.data.size() + source.tail_dibits.size()
                      - 2 * current.crs_toggle_nibbles;
      rxd = dibit;
      crs_dv = (toggle_from >= 0 && index >= toggle_from) ? 1'((index - toggle_from) % 2) : 1'b1;
      rx_er = (data_index == current.rx_er_dibit);
      // the switch samples the last SFD dibit at this edge
      if (index == PreambleDibits) current.sfd_time = now;
      index++;
    endfunction

    function void end_play(realtime now);
      if (current.feed != null) begin
        current.data = current.feed.data;
        foreach (current.flips[i]) if (i < current.data.size()) current.data[i] ^= current.flips[i];
        current.tail_dibits = current.feed.tail_dibits;
      end
      frames_played++;
      current = null;
      playing = 0;
      idle_since = now;
    endfunction

    // transmit side, from the switch

    function void transmit_edge(realtime now, logic tx_en, logic [1:0] txd);
      if (tx_en === 1'b1) begin
        if (!tx_active) begin
          int gap = int'((now - end_time) / period());
          if (strict_tx && seen_frame && gap < int'(MinGapClocks))
            tb_error($sformatf("%s: transmit gap of %0d clocks", name, gap));
          tx_active = 1;
          sfd_seen = 0;
          preamble = 0;
          dibit_count = 0;
        end
        if (!sfd_seen) begin
          if (txd == 2'b11 && preamble > 0) begin
            sfd_seen = 1;
            tx_frame = new();
            tx_frame.complete = 0;
            tx_frame.source = name;
            tx_frame.preamble_ok = (preamble == PreambleDibits - 1);
            // the switch drove the last SFD dibit one edge before we saw it
            tx_frame.sfd_time = last_edge;
            foreach (stream_taps[i]) stream_taps[i].put(tx_frame);
          end else if (txd == 2'b01) preamble++;
          else preamble = -1000;
        end else begin
          shift = {txd, shift[7:2]};
          dibit_count++;
          if (dibit_count % 4 == 0) tx_frame.data.push_back(shift);
        end
      end else if (tx_active) begin
        tx_active = 0;
        end_time = now;
        seen_frame = 1;
        if (!sfd_seen) begin
          if (strict_tx) tb_error($sformatf("%s: transmission without SFD", name));
        end else finish_frame();
      end
    endfunction

    function void finish_frame();
      lrs_frame frame = tx_frame;
      for (int i = 0; i < dibit_count % 4; i++)
        frame.tail_dibits.push_back(8'(shift >> (8 - 2 * (dibit_count % 4) + 2 * i)) & 8'h3);
      frame.complete = 1;
      void'(frame.identify(1, 0));
      frames_decoded++;
      if (strict_tx) begin
        if (!frame.preamble_ok)
          tb_error($sformatf("%s: bad preamble before %s", name, frame.describe()));
        if (frame.tail_dibits.size() > 0)
          tb_error($sformatf("%s: transmission ended mid-byte", name));
        if (frame.size() < 64 && frame.fcs_ok())
          tb_error($sformatf("%s: short frame %s", name, frame.describe()));
      end
      if (pcap != null) pcap.write(frame);
      foreach (sinks[i]) sinks[i].put(frame);
    endfunction
  endclass

  // AXI4-Stream collector. The harness calls clock_edge() at every rising edge
  // of the core clock with the sampled signals and drives TREADY from its result.
  class lrs_axis_collector;
    string         name;
    int            ready_percent = 70;
    bit            check_keep = 1;
    lrs_frame      frames[$];
    lrs_frame_sink sinks[$];
    byte_q_t       bytes;

    function new(string name);
      this.name = name;
    endfunction

    function logic clock_edge(logic rst_n, logic tvalid, logic tready, logic [31:0] tdata,
                              logic [3:0] tkeep, logic tlast);
      if (rst_n !== 1'b1) bytes.delete();
      else if (tvalid === 1'b1 && tready === 1'b1) begin
        if (check_keep && !(tlast ? tkeep inside {4'h1, 4'h3, 4'h7, 4'hF} : tkeep == 4'hF))
          tb_error($sformatf("%s: TKEEP %b on a beat with TLAST %b", name, tkeep, tlast));
        for (int k = 0; k < 4; k++) if (tkeep[k]) bytes.push_back(tdata[8*k+:8]);
        if (tlast) begin
          lrs_frame frame = lrs_frame::from_bytes(bytes, 0);
          frame.source = name;
          frame.sfd_time = $realtime;
          frames.push_back(frame);
          foreach (sinks[i]) sinks[i].put(frame);
          bytes.delete();
        end
      end
      return $urandom_range(99) < ready_percent;
    endfunction
  endclass


  // End-station scoreboard. Frames come in through put(), from a PHY or an
  // AXI4-Stream collector. Duplicates and damaged payloads are reported at
  // once, losses and strays at check_end().
  class lrs_station extends lrs_frame_sink;
    string          name;
    mac_t           mac;
    lrs_frame_sink  port;             // where sent frames go, usually a PHY
    lrs_frame       sent[$];
    bit             fcs_present = 1;  // frames arrive with their FCS
    bit             scan_payload;     // search the whole frame for the payload
    bit             strict = 1;       // every received frame must be expected
    int             bad_fcs_allowed;
    lrs_frame       received[$];
    lrs_frame_sink  monitors[$];
    int unsigned    seen[int unsigned];
    bit             expected[int unsigned];
    int             foreign;          // frames without a test payload
    int             aborted;
    int             bad_fcs;

    function new(string name, mac_t mac = '0);
      this.name = name;
      this.mac = mac;
    endfunction

    virtual function void put(lrs_frame frame);
      payload_status_e status;
      if (fcs_present && !frame.fcs_ok()) begin
        if (frame.aborted()) aborted++;
        else begin
          bad_fcs++;
          if (bad_fcs > bad_fcs_allowed)
            tb_error($sformatf("%s: bad FCS on %s", name, frame.describe()));
        end
        return;
      end
      status = frame.identify(fcs_present, scan_payload);
      if (status == PAYLOAD_BAD)
        tb_error($sformatf("%s: damaged payload in %s", name, frame.describe()));
      else if (status == PAYLOAD_NONE) foreign++;
      else begin
        if (seen.exists(frame.uid)) begin
          seen[frame.uid]++;
          tb_error($sformatf("%s: frame %0d received %0d times", name, frame.uid,
                             seen[frame.uid]));
        end else seen[frame.uid] = 1;
      end
      received.push_back(frame);
      foreach (monitors[i]) monitors[i].put(frame);
    endfunction

    function void send(lrs_frame frame);
      if (port == null) begin
        tb_error($sformatf("%s: no port to send on", name));
        return;
      end
      sent.push_back(frame);
      port.put(frame);
    endfunction

    // Broadcast of wire_len bytes from this station
    function lrs_frame send_broadcast(int wire_len = 64);
      lrs_frame frame = lrs_frame::build(BroadcastMac, mac, wire_len);
      send(frame);
      return frame;
    endfunction

    function void expect_uid(int unsigned uid);
      expected[uid] = 1;
    endfunction

    function void expect_frame(lrs_frame frame);
      if (!frame.has_uid) tb_error($sformatf("%s: expected frame has no test id", name));
      expected[frame.uid] = 1;
    endfunction

    function int count(int unsigned uid);
      return seen.exists(uid) ? int'(seen[uid]) : 0;
    endfunction

    function int check_end();
      int errors_before = tb_errors;
      foreach (expected[uid])
        if (!seen.exists(uid)) tb_error($sformatf("%s: frame %0d lost", name, uid));
      if (strict) begin
        foreach (seen[uid])
          if (!expected.exists(uid)) tb_error($sformatf("%s: unexpected frame %0d", name, uid));
        if (foreign > 0)
          tb_error($sformatf("%s: %0d frames without a test id", name, foreign));
      end
      $display("%s: %0d received, %0d expected, %0d without id, %0d aborted", name,
               received.size(), expected.size(), foreign, aborted);
      return tb_errors - errors_before;
    endfunction

    function void clear();
      received.delete();
      seen.delete();
      expected.delete();
      foreign = 0;
      aborted = 0;
      bad_fcs = 0;
    endfunction
  endclass

endpackage
