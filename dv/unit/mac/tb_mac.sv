// Port MAC unit testbench
`timescale 1ns / 1fs

module tb_mac;

  import lrs_pkg::*;

  localparam realtime CorePeriod = 15.625;
  localparam realtime RmiiPeriod = 20.0;
  localparam longint unsigned WatchdogCycles = 8_000_000;
  localparam int unsigned MinGap = 48;
  localparam int unsigned TxStartWords = 4;  // start threshold of the transmit FIFO
  localparam logic [31:0] GoodResidue = 32'hDEBB_20E3;
  localparam logic [31:0] AbortResidue = 32'h0000_0000;

  typedef byte unsigned bytes_t[$];

  // clocks, resets and time base
  logic clk = 1'b0, rmii_clk = 1'b0;
  logic rst_n = 1'b0, rmii_rst_n = 1'b0;
  logic [31:0] tb_time = '0, time_gray = '0;
  int ppm;
  realtime rmii_half;
  longint unsigned cycles = 0;

  always #(CorePeriod / 2) clk = !clk;

  initial begin
    wait (rmii_half > 0.0);
    #(rmii_half * $urandom_range(0, 99) / 100.0);
    forever #(rmii_half) rmii_clk = !rmii_clk;
  end

  always @(posedge clk) begin
    tb_time   <= tb_time + 1'b1;
    time_gray <= (tb_time + 1'b1) ^ ((tb_time + 1'b1) >> 1);
  end

  // DUT
  logic crs_dv = 1'b0, rx_er = 1'b0;
  logic [1:0] rxd = '0;
  logic tx_en;
  logic [1:0] txd;
  logic phy_link = 1'b0;
  logic rx_valid, rx_ready = 1'b0;
  word_t rx_word;
  rx_status_t rx_status;
  logic tx_valid = 1'b0, tx_ready;
  tx_word_t tx_word = '0;
  logic link_up, rmii_down;
  mac_cnt_t cnt;
  logic [NumMacCnt-1:0] cnt_clr, cnt_clr_manual = '0;

  lrs_mac dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rmii_clk_i   (rmii_clk),
      .rmii_rst_ni  (rmii_rst_n),
      .rmii_crs_dv_i(crs_dv),
      .rmii_rxd_i   (rxd),
      .rmii_rx_er_i (rx_er),
      .rmii_tx_en_o (tx_en),
      .rmii_txd_o   (txd),
      .phy_link_i   (phy_link),
      .time_gray_i  (time_gray),
      .rx_valid_o   (rx_valid),
      .rx_ready_i   (rx_ready),
      .rx_word_o    (rx_word),
      .rx_status_o  (rx_status),
      .tx_valid_i   (tx_valid),
      .tx_ready_o   (tx_ready),
      .tx_word_i    (tx_word),
      .link_up_o    (link_up),
      .rmii_down_o  (rmii_down),
      .cnt_o        (cnt),
      .cnt_clr_i    (cnt_clr)
  );

  // reference CRC, byte-wise over the reflected register
  function automatic logic [31:0] crc_run(bytes_t data, logic [31:0] init);
    logic [31:0] c;
    c = init;
    foreach (data[i]) begin
      c = c ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return c;
  endfunction

  function automatic logic [31:0] fcs_of(bytes_t data);
    return ~crc_run(data, 32'hFFFF_FFFF);
  endfunction

  function automatic void append_le(ref bytes_t data, input logic [31:0] value);
    for (int i = 0; i < 4; i++) data.push_back(value[8*i+:8]);
  endfunction

  // error bookkeeping
  int unsigned errors = 0;
  longint unsigned tb_cnt[NumMacCnt];

  function automatic void fail(string msg);
    errors++;
    $display("ERROR at %0.1f ns: %s", $realtime, msg);
  endfunction

  function automatic void count_rx(rx_err_t err, frame_len_t len);
    if (err == '0) begin
      tb_cnt[MAC_CNT_RX_FRAMES]++;
      tb_cnt[MAC_CNT_RX_BYTES] += len;
    end else if (err.overflow) tb_cnt[MAC_CNT_OVERFLOW]++;
    else if (err.rx_er) tb_cnt[MAC_CNT_RX_ER]++;
    else if (err.runt) tb_cnt[MAC_CNT_RUNT]++;
    else if (err.oversize) tb_cnt[MAC_CNT_OVERSIZE]++;
    else if (err.aborted) tb_cnt[MAC_CNT_ABORTED]++;
    else if (err.align) tb_cnt[MAC_CNT_ALIGN]++;
    else tb_cnt[MAC_CNT_FCS]++;
  endfunction

  // receive side: PHY model
  typedef enum int {
    FCS_GOOD,
    FCS_BAD,
    FCS_ABORT
  } fcs_mode_e;

  class rx_frame;
    int unsigned id;
    bytes_t octets;  // frame bytes, FCS included
    bit trailing;
    logic [3:0] trailing_nibble;
    int rx_er_dibit = -1;
    bit rx_er_sfd;  // RX_ER on the last SFD dibit
    bit rx_er_preamble;  // RX_ER on the dibit before it
    int toggle_nibbles = 0;
    int toggle_at[$];  // nibbles after the SFD with CRS_DV low on their first dibit
    int pre_zero = 0;
    int pre_bytes = 7;
    int gap = MinGap;
    bit overflow;
    // filled in while it is sent
    logic [31:0] tstamp;
    bit sfd_seen;
    bit must_drop;
    bit cut_ok;
    realtime end_time;
    rx_err_t err;
    frame_len_t len;
  endclass

  rx_frame rx_send_q[$];
  rx_frame rx_exp_q[$];
  rx_frame rx_on_wire;
  int rx_dibit = -1;
  int unsigned rx_ids = 0;
  bit rx_reset_in_carrier = 1'b0;

  function automatic rx_frame make_rx(int unsigned wire_len, fcs_mode_e mode, bit vlan);
    rx_frame f;
    bytes_t payload;
    logic [31:0] fcs;
    f = new();
    f.id = ++rx_ids;
    for (int i = 0; i < int'(wire_len) - 4; i++) payload.push_back(8'($urandom));
    for (int i = 0; i < 4 && i + 6 < payload.size(); i++) payload[6+i] = f.id[8*i+:8];
    if (payload.size() > 12)
      payload[12] = vlan ? 8'h81 : (payload[12] == 8'h81 ? 8'h08 : payload[12]);
    if (payload.size() > 13 && vlan) payload[13] = 8'h00;
    fcs = fcs_of(payload);
    if (mode == FCS_BAD) fcs ^= 32'(1) << $urandom_range(0, 31);
    if (mode == FCS_ABORT) fcs = ~fcs;
    f.octets = payload;
    append_le(f.octets, fcs);
    f.trailing_nibble = 4'($urandom);
    return f;
  endfunction

  // expected status, from the bytes as sent
  function automatic void expect_rx(rx_frame f);
    bytes_t payload;
    logic [31:0] fcs_rx, good;
    int n;
    bit vlan;
    n = f.octets.size();
    payload = f.octets[0:n-5];
    fcs_rx = {f.octets[n-1], f.octets[n-2], f.octets[n-3], f.octets[n-4]};
    good = fcs_of(payload);
    vlan = (n >= 14) && f.octets[12] == 8'h81 && f.octets[13] == 8'h00;
    f.err = '0;
    f.err.aborted = (fcs_rx == ~good);
    f.err.align = (fcs_rx != good) && !f.err.aborted && f.trailing;
    f.err.fcs = (fcs_rx != good) && !f.err.aborted && !f.trailing;
    f.err.runt = n < MinWireBytes;
    f.err.oversize = n > (vlan ? MaxTaggedWireBytes : MaxWireBytes);
    f.err.rx_er = f.rx_er_dibit >= 0 || f.rx_er_sfd;
    f.err.overflow = f.overflow;
    f.len = frame_len_t'((n - 4 > 2047) ? 2047 : n - 4);
  endfunction

  // PHY driver, one dibit per reference clock
  initial begin : rx_phy
    rx_frame f;
    logic crs_s[$], er_s[$];
    logic [1:0] rxd_s[$];
    int sfd_index, data_start, nibbles, toggle_from;
    forever begin
      wait (rx_send_q.size() > 0);
      f = rx_send_q.pop_front();
      expect_rx(f);
      crs_s.delete();
      er_s.delete();
      rxd_s.delete();
      repeat (f.pre_zero) begin
        crs_s.push_back(1'b1);
        rxd_s.push_back(2'b00);
        er_s.push_back(1'b0);
      end
      repeat (4 * f.pre_bytes + 3) begin
        crs_s.push_back(1'b1);
        rxd_s.push_back(2'b01);
        er_s.push_back(1'b0);
      end
      crs_s.push_back(1'b1);
      rxd_s.push_back(2'b11);
      er_s.push_back(1'b0);
      sfd_index  = crs_s.size() - 1;
      data_start = crs_s.size();
      foreach (f.octets[i]) begin
        for (int d = 0; d < 4; d++) begin
          crs_s.push_back(1'b1);
          rxd_s.push_back(f.octets[i][2*d+:2]);
          er_s.push_back(1'b0);
        end
      end
      if (f.trailing) begin
        for (int d = 0; d < 2; d++) begin
          crs_s.push_back(1'b1);
          rxd_s.push_back(f.trailing_nibble[2*d+:2]);
          er_s.push_back(1'b0);
        end
      end
      nibbles = (crs_s.size() - data_start) / 2;
      toggle_from = nibbles - f.toggle_nibbles;
      for (int j = toggle_from; j < nibbles; j++) crs_s[data_start+2*j] = 1'b0;
      foreach (f.toggle_at[j]) crs_s[data_start+2*f.toggle_at[j]] = 1'b0;
      if (f.rx_er_dibit >= 0) er_s[data_start+f.rx_er_dibit] = 1'b1;
      if (f.rx_er_sfd) er_s[sfd_index] = 1'b1;
      if (f.rx_er_preamble) er_s[sfd_index-1] = 1'b1;
      repeat (f.gap) begin
        crs_s.push_back(1'b0);
        rxd_s.push_back(2'($urandom));
        er_s.push_back(1'b0);
      end

      rx_exp_q.push_back(f);
      rx_reset_in_carrier = 1'b0;
      rx_dibit = -1;
      rx_on_wire = f;
      foreach (crs_s[i]) begin
        @(posedge rmii_clk);
        rx_dibit = i;
        if (!rmii_rst_n && i < data_start + 2 * nibbles) rx_reset_in_carrier = 1'b1;
        // The MAC samples the final SFD dibit at this edge.
        if (i == sfd_index + 1) begin
          f.tstamp   = tb_time;
          f.sfd_seen = 1'b1;
          if (dut.rx_in_held || !dut.rmii_rst_n || rx_reset_in_carrier) f.must_drop = 1'b1;
        end
        if (i == data_start + 2 * nibbles) begin
          f.end_time = $realtime;
          if (rx_reset_in_carrier) f.must_drop = 1'b1;
        end
        crs_dv <= crs_s[i];
        rxd <= rxd_s[i];
        rx_er <= er_s[i];
      end
    end
  end

  // receive side: core monitor
  bytes_t rx_bytes;
  int unsigned rx_ready_pct = 80;
  bit rx_stall = 1'b0;
  bit clear_on_rx = 1'b0;
  int unsigned rx_checked = 0, rx_dropped = 0, rx_cut = 0;
  int tstamp_err_min = 99, tstamp_err_max = -99;
  realtime rx_lat_min = 1e9, rx_lat_max = 0.0;
  bit measure_latency = 1'b0;

  assign cnt_clr = cnt_clr_manual
      | ((clear_on_rx && rx_valid && rx_ready && rx_word.last && rx_status.err == '0)
         ? NumMacCnt'((1 << MAC_CNT_RX_FRAMES) | (1 << MAC_CNT_RX_BYTES)) : '0);

  function automatic void note_tstamp(int diff, string what);
    if (diff < tstamp_err_min) tstamp_err_min = diff;
    if (diff > tstamp_err_max) tstamp_err_max = diff;
    if (diff < -1 || diff > 1) fail($sformatf("%s timestamp off by %0d", what, diff));
  endfunction

  function automatic void check_rx(bytes_t got, rx_status_t status);
    rx_frame f;
    int unsigned id;
    bit synthetic;
    id = (got.size() >= 10) ? {got[9], got[8], got[7], got[6]} : 0;
    synthetic = (status.err == rx_err_t'(7'b0000010)) && status.len == '0;
    forever begin
      if (rx_exp_q.size() == 0) begin
        fail($sformatf("unexpected receive frame, %0d bytes, status %p", got.size(), status));
        return;
      end
      f = rx_exp_q[0];
      if (synthetic && f.cut_ok) break;
      if (f.must_drop || f.cut_ok) begin
        if (f.id == id && f.must_drop) begin
          fail($sformatf("frame %0d should have been dropped", f.id));
          void'(rx_exp_q.pop_front());
          return;
        end
        if (f.id != id) begin
          void'(rx_exp_q.pop_front());
          rx_dropped++;
          continue;
        end
      end
      break;
    end
    void'(rx_exp_q.pop_front());

    if (synthetic) begin
      for (int i = 0; i + 1 < got.size(); i++) begin
        if (got[i] != f.octets[i]) begin
          fail($sformatf("frame %0d byte %0d before the cut differs", f.id, i));
          break;
        end
      end
      rx_cut++;
      count_rx(status.err, status.len);
      return;
    end

    rx_checked++;
    // an overflowed frame may stop before the bytes that carry its id
    if (f.id != id && !(f.overflow && got.size() < 10)) begin
      fail($sformatf("frame id %0d received, %0d expected", id, f.id));
    end
    if (status.err != f.err)
      fail($sformatf("frame %0d status %b, expected %b", f.id, status.err, f.err));
    if (status.len != f.len)
      fail($sformatf("frame %0d len %0d, expected %0d", f.id, status.len, f.len));
    note_tstamp(int'(status.tstamp - f.tstamp), "receive");
    if (f.err.overflow) begin
      if (got.size() > f.len) fail($sformatf("overflow frame %0d too long", f.id));
    end else if (got.size() != ((f.len > 1518) ? 1518 : f.len)) begin
      fail($sformatf("frame %0d delivered %0d bytes, expected %0d", f.id, got.size(), f.len));
    end
    for (int i = 0; i < got.size() && i < f.len; i++) begin
      if (got[i] != f.octets[i]) begin
        fail($sformatf("frame %0d byte %0d is %h, expected %h", f.id, i, got[i], f.octets[i]));
        break;
      end
    end
    if (measure_latency && $realtime - f.end_time < rx_lat_min) rx_lat_min = $realtime - f.end_time;
    if (measure_latency && $realtime - f.end_time > rx_lat_max) rx_lat_max = $realtime - f.end_time;
    count_rx(f.err, f.len);
    if (clear_on_rx && f.err == '0) begin
      tb_cnt[MAC_CNT_RX_FRAMES] = 1;
      tb_cnt[MAC_CNT_RX_BYTES] = f.len;
      clear_on_rx = 1'b0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_bytes.delete();
      rx_ready <= 1'b0;
    end else begin
      if (rx_valid && rx_ready) begin
        for (int b = 0; b <= (rx_word.last ? int'(rx_word.bytes) : 3); b++) begin
          rx_bytes.push_back(rx_word.data[8*b+:8]);
        end
        if (rx_word.last) begin
          check_rx(rx_bytes, rx_status);
          rx_bytes.delete();
        end
      end
      rx_ready <= !rx_stall && ($urandom_range(1, 100) <= rx_ready_pct);
    end
  end

  // transmit side: core driver
  class tx_frame;
    int unsigned id;
    bytes_t data;
    bit tstamp;
    int abort_word = -1;
    int starve_word = -1;
    int starve_cycles = 0;
    int word_gap = -1;  // core cycles before every later word, random when negative
  endclass

  tx_frame tx_send_q[$];
  realtime tx_token_time = 0.0, tx_lat_min = 1e9, tx_lat_max = 0.0;
  int unsigned tx_last_id = 0;
  tx_frame tx_exp_q[$];
  int unsigned tx_ids = 0;
  int unsigned tx_max_gap = 8;
  bit tx_busy = 1'b0;
  int unsigned tx_handed_id = 0, tx_dropped = 0;
  bit tx_dropped_ids[int unsigned];

  function automatic tx_frame make_tx(int unsigned len);
    tx_frame f;
    f = new();
    f.id = ++tx_ids;
    for (int i = 0; i < int'(len); i++) f.data.push_back(8'($urandom));
    return f;
  endfunction

  // Driven on the falling edge, so the DUT samples stable inputs and ready, which only changes
  // on rising edges, is read where it holds for the next rising edge. A frame whose first word is
  // taken while rmii_down_o is high belongs to an RMII reset. It must be taken whole without a
  // wait, is not counted and is never expected at the pins.
  initial begin : tx_driver
    tx_frame f;
    int nwords, gap;
    bit abandon, ready, stop, down, dropped, waited;
    forever begin
      wait (tx_send_q.size() > 0 && rst_n);
      @(negedge clk);
      f = tx_send_q[0];
      tx_busy = 1'b1;
      nwords = (f.abort_word >= 0) ? f.abort_word + 1 : (f.data.size() + 3) / 4;
      abandon = 1'b0;
      dropped = 1'b0;
      for (int w = 0; w < nwords && !abandon; w++) begin
        tx_word_t word;
        word = '0;
        for (int b = 0; b < 4; b++) begin
          if (4 * w + b < f.data.size()) word.data[8*b+:8] = f.data[4*w+b];
        end
        word.abort = (w == f.abort_word);
        word.last = (f.abort_word < 0) && (w == nwords - 1);
        word.bytes = word.last ? 2'((f.data.size() - 1) % 4) : 2'd3;
        word.tstamp = (w == 0) && f.tstamp;
        gap = (w == 0) ? 0 : (f.word_gap >= 0) ? f.word_gap : $urandom_range(0, tx_max_gap);
        if (w == f.starve_word) gap += f.starve_cycles;
        repeat (gap) begin
          tx_valid = 1'b0;
          @(negedge clk);
        end
        tx_valid = 1'b1;
        tx_word  = word;
        waited   = 1'b0;
        forever begin
          ready = tx_ready && rst_n;
          down  = rmii_down;
          stop  = !rst_n || (rmii_down && w > 0);
          @(negedge clk);
          if (ready || stop) break;
          waited = 1'b1;
        end
        if (dropped && (waited || !ready) && rst_n) begin
          fail($sformatf("word %0d of tx frame %0d, taken during an RMII reset, waited", w, f.id));
        end
        if (!ready) abandon = 1'b1;
        else if (w == 0 && down) dropped = 1'b1;
        else if (w == 0) tx_exp_q.push_back(f);
        // the word that completes the start threshold, accepted half a cycle ago
        if (ready && !dropped && w == ((nwords < TxStartWords) ? nwords - 1 : TxStartWords - 1))
        begin
          tx_token_time = $realtime - CorePeriod / 2.0;
        end
      end
      if (!abandon) tx_handed_id = f.id;
      if (!abandon && dropped) begin
        tx_dropped++;
        tx_dropped_ids[f.id] = 1'b1;
      end
      tx_valid = 1'b0;
      void'(tx_send_q.pop_front());
      tx_busy = 1'b0;
    end
  end

  // transmit side: PHY monitor
  logic [1:0] tx_dibits[$];
  logic [31:0] edge_time_now = '0, edge_time_prev = '0, tx_sfd_time;
  int unsigned tx_idle = 1000, tx_gap_min = 1000, tx_load_gap_min = 1000;
  int unsigned tx_checked = 0, tx_aborted = 0, tx_underruns = 0, tx_cut = 0;
  bit tx_cut_window = 1'b0;

  function automatic void check_tx(bytes_t got);
    tx_frame f;
    bytes_t body, expected;
    logic [31:0] fcs, crc_body;
    int n;
    n = got.size();
    for (int i = 0; i < 8 && i < n; i++) begin
      if (got[i] != ((i == 7) ? 8'hD5 : 8'h55)) begin
        fail($sformatf("transmit preamble byte %0d is %h", i, got[i]));
        return;
      end
    end
    if (tx_kill_check) begin
      tx_kill_check = 1'b0;
      tx_killed++;
      if (n < 12 || crc_run(got[8:n-1], 32'hFFFF_FFFF) != AbortResidue) begin
        fail("frame in transmission at a core reset not ended with the complemented FCS");
      end else if (n - 4 > tx_kill_limit) begin
        fail($sformatf("frame in transmission at a core reset ran on to %0d bytes, limit %0d",
                       n - 4, tx_kill_limit));
      end
      return;
    end
    if (n < 12) begin
      if (!tx_cut_window) fail($sformatf("transmit frame of %0d bytes", n));
      tx_cut++;
      return;
    end
    body = got[8:n-5];
    fcs = {got[n-1], got[n-2], got[n-3], got[n-4]};
    crc_body = crc_run(body, 32'hFFFF_FFFF);
    if (tx_cut_window) begin
      // frames cut by a reset end early or with the complemented FCS
      tx_cut++;
      return;
    end
    if (tx_exp_q.size() == 0) begin
      fail("unexpected transmit frame");
      return;
    end
    f = tx_exp_q.pop_front();

    if (f.abort_word >= 0 || f.starve_word >= 0) begin
      if (fcs != crc_body)
        fail($sformatf("tx frame %0d not ended with the complemented FCS", f.id));
      if (f.abort_word >= 0 && body.size() != 4 * f.abort_word) begin
        fail(
            $sformatf(
            "aborted tx frame %0d sent %0d bytes, expected %0d", f.id, body.size(), 4 * f.abort_word
            ));
      end
      for (int i = 0; i < body.size(); i++) begin
        if (i >= f.data.size() || body[i] != f.data[i]) begin
          fail($sformatf("cut tx frame %0d byte %0d differs", f.id, i));
          break;
        end
      end
      if (f.starve_word >= 0) begin
        tb_cnt[MAC_CNT_UNDERRUN]++;
        tx_underruns++;
      end else begin
        tx_aborted++;
      end
      return;
    end

    expected = f.data;
    while (expected.size() < MinTxBytes) expected.push_back(8'h00);
    if (f.tstamp) begin
      logic [31:0] stamp;
      stamp = {body[24], body[25], body[26], body[27]};
      note_tstamp(int'(stamp - tx_sfd_time), "transmit");
      for (int i = 0; i < 4; i++) expected[lrs_ring_pkg::OffsetTstamp+i] = body[24+i];
    end
    if (body.size() != expected.size()) begin
      fail($sformatf("tx frame %0d has %0d bytes, expected %0d", f.id, body.size(), expected.size()
           ));
    end else begin
      foreach (body[i]) begin
        if (body[i] != expected[i]) begin
          fail($sformatf("tx frame %0d byte %0d is %h, expected %h", f.id, i, body[i], expected[i]
               ));
          break;
        end
      end
    end
    if (fcs != ~crc_body) fail($sformatf("tx frame %0d FCS %h, expected %h", f.id, fcs, ~crc_body));
    tx_checked++;
    tx_last_id = f.id;
    tb_cnt[MAC_CNT_TX_FRAMES]++;
    tb_cnt[MAC_CNT_TX_BYTES] += body.size();
  endfunction

  always @(posedge rmii_clk) begin
    edge_time_prev = edge_time_now;
    edge_time_now  = tb_time;
    if (tx_en) begin
      if (tx_dibits.size() == 0 && tx_idle < MinGap) begin
        fail($sformatf("inter-frame gap of %0d reference clocks", tx_idle));
      end
      if (tx_dibits.size() == 0 && tx_idle < tx_gap_min) tx_gap_min = tx_idle;
      if (tx_dibits.size() == 0 && tx_idle < tx_load_gap_min) tx_load_gap_min = tx_idle;
      tx_dibits.push_back(txd);
      // start latency, where the MAC had been idle well before the frame was offered
      if (tx_dibits.size() == 1 && tx_idle > MinGap + 100 && tx_token_time > 0.0) begin
        realtime latency;
        latency = $realtime - rmii_half * 2.0 - tx_token_time;
        if (latency < tx_lat_min) tx_lat_min = latency;
        if (latency > tx_lat_max) tx_lat_max = latency;
      end
      // The last SFD dibit was driven at the previous edge.
      if (tx_dibits.size() == 32) tx_sfd_time = edge_time_prev;
      tx_idle = 0;
    end else begin
      if (tx_dibits.size() > 0) begin
        bytes_t got;
        got.delete();
        if (tx_dibits.size() % 4 != 0 && !tx_cut_window) begin
          fail($sformatf("transmit frame of %0d dibits", tx_dibits.size()));
        end
        for (int i = 0; i + 3 < tx_dibits.size(); i += 4) begin
          got.push_back({tx_dibits[i+3], tx_dibits[i+2], tx_dibits[i+1], tx_dibits[i]});
        end
        check_tx(got);
        tx_dibits.delete();
      end
      tx_idle++;
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WatchdogCycles) begin
      $display("tb_mac: to send rx %0d tx %0d, expected rx %0d tx %0d, tx busy %b",
               rx_send_q.size(), tx_send_q.size(), rx_exp_q.size(), tx_exp_q.size(), tx_busy);
      $fatal(1, "watchdog: %0d core cycles", cycles);
    end
  end

  // link and reset checks
  logic [3:0] link_history = '0, reset_history = '0;
  always @(posedge clk) begin
    link_history  <= {link_history[2:0], phy_link};
    reset_history <= {reset_history[2:0], rst_n};
    if (rst_n && reset_history == '1 && link_history == {4{phy_link}} && link_up !== phy_link) begin
      fail("link_up_o does not follow the PHY");
    end
    if (!rmii_rst_n && tx_en) fail("TX_EN high while the RMII side is in reset");
  end

  // sequences
  task automatic wait_core(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic phase(string name);
    $display("tb_mac: %0.1f us: %s", $realtime / 1000.0, name);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (rx_send_q.size() > 0 || tx_send_q.size() > 0 || tx_busy) begin
      @(posedge clk);
    end
    // time on the wire of the frame in flight, then the crossings
    wait_core(12000);
    while (rx_exp_q.size() > 0 && guard < 200000) begin
      if (rx_exp_q[0].must_drop || rx_exp_q[0].cut_ok) begin
        void'(rx_exp_q.pop_front());
        rx_dropped++;
        continue;
      end
      @(posedge clk);
      guard++;
    end
    while (tx_exp_q.size() > 0 && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    wait_core(100);
  endtask

  task automatic check_counters(string where);
    mac_cnt_e k;
    k = k.first();
    forever begin
      if (64'(cnt[k]) != tb_cnt[k]) begin
        fail($sformatf("%s: counter %s is %0d, expected %0d", where, k.name(), cnt[k], tb_cnt[k]));
      end
      if (k == k.last()) break;
      k = k.next();
    end
  endtask

  function automatic void clear_tb_counters();
    foreach (tb_cnt[k]) tb_cnt[k] = 0;
  endfunction

  function automatic rx_frame random_rx();
    rx_frame f;
    bit vlan;
    int unsigned len;
    vlan = ($urandom_range(0, 4) == 0);
    len  = $urandom_range(64, vlan ? MaxTaggedWireBytes : MaxWireBytes);
    if ($urandom_range(0, 3) == 0) len = $urandom_range(64, 200);
    f = make_rx(len, FCS_GOOD, vlan);
    f.pre_zero = $urandom_range(0, 3);
    f.pre_bytes = $urandom_range(1, 7);
    f.toggle_nibbles = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4) : 0;
    f.gap = MinGap + $urandom_range(0, 40);
    return f;
  endfunction

  function automatic tx_frame random_tx();
    tx_frame f;
    int unsigned len;
    len = ($urandom_range(0, 4) == 0) ? $urandom_range(1, 59) : $urandom_range(60, 1522);
    f = make_tx(len);
    f.tstamp = ($urandom_range(0, 4) == 0);
    return f;
  endfunction

  task automatic send_error_classes();
    rx_frame f;
    // FCS error
    f = make_rx(100, FCS_BAD, 0);
    rx_send_q.push_back(f);
    // alignment: trailing nibble and bad FCS, then trailing nibble with a good FCS
    f = make_rx(100, FCS_BAD, 0);
    f.trailing = 1'b1;
    rx_send_q.push_back(f);
    f = make_rx(120, FCS_GOOD, 0);
    f.trailing = 1'b1;
    f.toggle_nibbles = 3;
    rx_send_q.push_back(f);
    // runt boundary
    rx_send_q.push_back(make_rx(63, FCS_GOOD, 0));
    rx_send_q.push_back(make_rx(64, FCS_GOOD, 0));
    rx_send_q.push_back(make_rx(20, FCS_GOOD, 0));
    // oversize boundaries, untagged and VLAN-tagged
    rx_send_q.push_back(make_rx(1518, FCS_GOOD, 0));
    rx_send_q.push_back(make_rx(1519, FCS_GOOD, 0));
    rx_send_q.push_back(make_rx(1522, FCS_GOOD, 1));
    rx_send_q.push_back(make_rx(1523, FCS_GOOD, 1));
    rx_send_q.push_back(make_rx(1522, FCS_GOOD, 0));
    rx_send_q.push_back(make_rx(1600, FCS_BAD, 0));
    // RX_ER
    f = make_rx(200, FCS_GOOD, 0);
    f.rx_er_dibit = $urandom_range(0, 200 * 4 - 1);
    rx_send_q.push_back(f);
    // sender abort, also with a trailing nibble and as a runt
    rx_send_q.push_back(make_rx(300, FCS_ABORT, 0));
    f = make_rx(80, FCS_ABORT, 0);
    f.trailing = 1'b1;
    rx_send_q.push_back(f);
    rx_send_q.push_back(make_rx(40, FCS_ABORT, 0));
    // RX_ER on a runt with a bad FCS: counted once, as RX_ER
    f = make_rx(30, FCS_BAD, 0);
    f.rx_er_dibit = 5;
    rx_send_q.push_back(f);
    // RX_ER on the SFD marks the frame, on the preamble before it does not
    f = make_rx(100, FCS_GOOD, 0);
    f.rx_er_sfd = 1'b1;
    rx_send_q.push_back(f);
    f = make_rx(100, FCS_GOOD, 0);
    f.rx_er_preamble = 1'b1;
    rx_send_q.push_back(f);
  endtask

  // overflow: stall the core across whole frames
  task automatic send_overflow();
    rx_frame f;
    int unsigned lens[5] = '{300, 68, 64, 60, 30};
    foreach (lens[i]) begin
      wait_idle();
      rx_stall = 1'b1;
      f = make_rx(lens[i], FCS_GOOD, 0);
      // The output register and 16 FIFO entries, less 3 kept for the end of the frame, hold 14
      // data words, and the last word is written at the end, so up to 60 bytes fit.
      f.overflow = (lens[i] - 4) > 60;
      rx_send_q.push_back(f);
      wait (rx_send_q.size() == 0);
      wait_core(lens[i] * 7 + 400);
      rx_stall = 1'b0;
    end
  endtask

  // A frame that finds fewer than four free entries at its SFD (one data word and the three end
  // entries) is dropped whole and counted as an overflow. The core stalls while frame A fills the
  // FIFO to 0 to 3 free entries, then resumes somewhere in or after frame B, often right at B's
  // end where the end entries used to land in a full FIFO. With 4 free, B is taken and overflows.
  task automatic overflow_at_sfd();
    rx_frame a, b;
    int unsigned a_lens[5] = '{64, 60, 56, 52, 48};
    int unsigned b_len, b_end, resume;
    for (int i = 0; i < 10; i++) begin
      wait_idle();
      rx_stall = 1'b1;
      a = make_rx(a_lens[i%5], FCS_GOOD, 0);
      a.gap = MinGap;
      b_len = $urandom_range(64, 200);
      b = make_rx(b_len, FCS_GOOD, 0);
      if (a_lens[i%5] == 48) b.overflow = 1'b1;
      else b.must_drop = 1'b1;
      // last data dibit of B, counted from its first preamble dibit
      b_end = 4 * (b.pre_bytes + 1) + 4 * b_len - 1;
      if (i < 5 || b.overflow) resume = b_end - $urandom_range(0, 2);
      else resume = $urandom_range(4 * b.pre_bytes + 6, b_end + MinGap);
      rx_send_q.push_back(a);
      rx_send_q.push_back(b);
      rx_send_q.push_back(make_rx($urandom_range(64, 200), FCS_GOOD, 0));
      if (b.must_drop) tb_cnt[MAC_CNT_OVERFLOW]++;
      wait (rx_on_wire == b && rx_dibit >= int'(resume));
      rx_stall = 1'b0;
    end
    wait_idle();
  endtask

  // Core reset while a frame is in its last bytes, its padding or its last data word, after the
  // core handed over its last word. The frame must end within a few bytes with the complemented
  // FCS.
  bit tx_kill_check = 1'b0;
  int unsigned tx_kill_limit = 0, tx_killed = 0;

  task automatic core_reset_in_tail();
    tx_frame t;
    int unsigned len, at;
    for (int i = 0; i < 6; i++) begin
      wait_idle();
      len = (i < 4) ? $urandom_range(1, 44) : $urandom_range(61, 100);
      t = make_tx(len);
      t.word_gap = 0;
      tx_send_q.push_back(t);
      wait (tx_en);
      // dibits from the first preamble dibit, into the padding or the last data word
      at = (len < 60) ? 4 * (8 + len) + $urandom_range(0, 4 * (60 - len) - 12)
                      : 4 * (8 + len) - $urandom_range(4, 12);
      wait (tx_dibits.size() >= at);
      if (tx_busy) fail("transmit frame not yet handed over before the core reset");
      tx_kill_limit = tx_dibits.size() / 4 + 3;
      tx_kill_check = 1'b1;
      @(posedge clk);
      rst_n <= 1'b0;
      tx_exp_q.delete();
      wait_core(20);
      clear_tb_counters();
      rst_n <= 1'b1;
      wait (!tx_kill_check);
    end
    wait_idle();
    check_counters("after core resets in a frame tail");
  endtask

  // transmit: padding, timestamps, aborts and an underrun
  task automatic send_tx_cases();
    tx_frame f;
    int unsigned lens[6] = '{1, 14, 27, 59, 60, 61};
    foreach (lens[i]) tx_send_q.push_back(make_tx(lens[i]));
    foreach (lens[i]) begin
      f = make_tx(lens[i] + 10);
      f.tstamp = 1'b1;
      tx_send_q.push_back(f);
    end
    f = make_tx(20);
    f.tstamp = 1'b1;
    tx_send_q.push_back(f);
    f = make_tx(400);
    f.abort_word = 30;
    tx_send_q.push_back(f);
    f = make_tx(400);
    f.abort_word = 2;
    tx_send_q.push_back(f);
    f = make_tx(400);
    f.starve_word = 6;
    f.starve_cycles = 2000;
    tx_send_q.push_back(f);
    tx_send_q.push_back(make_tx(100));
  endtask

  // RMII reset in mid-frame, then traffic offered from the first cycle after it
  task automatic rmii_reset_test();
    rx_frame f;
    tx_frame t;
    wait_idle();
    f = make_rx(1000, FCS_GOOD, 0);
    rx_send_q.push_back(f);
    rx_send_q.push_back(random_rx());
    t = make_tx(1400);
    tx_send_q.push_back(t);
    tx_send_q.push_back(random_tx());
    wait (rx_bytes.size() >= 200);
    foreach (rx_exp_q[i]) if (rx_exp_q[i].sfd_seen) rx_exp_q[i].cut_ok = 1'b1;
    tx_cut_window = 1'b1;
    @(posedge rmii_clk);
    rmii_rst_n <= 1'b0;
    wait_core(10);
    if (!rmii_down) fail("rmii_down_o not raised by an RMII reset");
    tx_exp_q.delete();
    repeat (40) @(posedge rmii_clk);
    rmii_rst_n <= 1'b1;
    wait (!rmii_down);
    tx_cut_window = 1'b0;
    // Offered in the first cycle with the port up, the transfer is taken once tx_ready_o rises.
    t = make_tx(200);
    t.tstamp = 1'b1;
    tx_send_q.push_back(t);
    f = random_rx();
    f.pre_zero = 0;
    rx_send_q.push_back(f);
    wait_idle();
    if (tx_last_id != t.id) fail("frame offered at the end of an RMII reset not sent intact");
    check_counters("after RMII reset");
  endtask

  // RMII resets at a frame boundary. Frame B is offered as soon as the last word of A has been
  // taken, and the reset comes 0 to 40 core cycles later, so the first word of B is taken before
  // or during the reset. More frames are offered during the reset and around its release. Every
  // frame taken during the reset must be dropped without a count, and one offered once
  // rmii_down_o is low must be sent whole.
  task automatic rmii_reset_offered();
    tx_frame a, b, t;
    int unsigned dropped_before, hold, release_wait, boundary_drops, guard, a_id;
    boundary_drops = 0;
    for (int i = 0; i < 8; i++) begin
      wait_idle();
      dropped_before = tx_dropped;
      a = make_tx($urandom_range(60, 300));
      b = random_tx();
      tx_send_q.push_back(a);
      tx_send_q.push_back(b);
      a_id = a.id;
      wait (tx_handed_id == a_id);
      wait_core($urandom_range(0, 40));
      tx_cut_window = 1'b1;
      @(posedge rmii_clk);
      rmii_rst_n <= 1'b0;
      wait_core(10);
      tx_exp_q.delete();
      repeat ($urandom_range(1, 2)) tx_send_q.push_back(make_tx($urandom_range(1, 200)));
      hold = $urandom_range(10, 60);
      repeat (hold) @(posedge rmii_clk);
      guard = 0;
      while ((tx_send_q.size() > 0 || tx_busy) && guard < 8000) begin
        @(posedge clk);
        guard++;
      end
      if (guard == 8000) fail("frames offered during an RMII reset are not taken");
      @(posedge rmii_clk);
      rmii_rst_n <= 1'b1;
      // offered between the release and the end of the FIFO handshake, or after it
      release_wait = $urandom_range(0, 12);
      if (i % 2 == 0) begin
        repeat (release_wait) @(posedge clk);
        tx_send_q.push_back(make_tx($urandom_range(1, 200)));
      end
      wait (!rmii_down);
      tx_cut_window = 1'b0;
      t = make_tx($urandom_range(1, 300));
      t.tstamp = ($urandom_range(0, 1) == 1);
      tx_send_q.push_back(t);
      wait_idle();
      if (tx_dropped == dropped_before) fail("no frame was taken during an RMII reset");
      if (tx_last_id != t.id)
        fail("frame offered after an RMII reset at a frame boundary not sent");
      check_counters("after an RMII reset at a frame boundary");
      if (tx_dropped_ids.exists(b.id)) boundary_drops++;
    end
    if (boundary_drops == 0)
      fail("no frame offered at a frame boundary was taken during the reset");
  endtask

  // A frame dropped at its SFD for lack of FIFO room is counted even when an RMII reset follows 0 to
  // 3 core cycles after the drop, before the count has crossed to the core. Frame A fills the FIFO
  // while the core stalls, and frame B is dropped. The core resumes during the reset, so A is cut.
  task automatic drop_then_rmii_reset();
    rx_frame a, b;
    int drop_dibit;
    for (int k = 0; k < 4; k++) begin
      wait_idle();
      rx_stall = 1'b1;
      a = make_rx(64, FCS_GOOD, 0);
      a.gap = MinGap;
      b = make_rx($urandom_range(64, 200), FCS_GOOD, 0);
      b.must_drop = 1'b1;
      tb_cnt[MAC_CNT_OVERFLOW]++;
      rx_send_q.push_back(a);
      rx_send_q.push_back(b);
      // the drop count steps at the edge after the one that samples the last SFD dibit
      drop_dibit = b.pre_zero + 4 * b.pre_bytes + 3 + 2;
      wait (rx_on_wire == b && rx_dibit >= drop_dibit);
      wait_core(k);
      foreach (rx_exp_q[i]) if (rx_exp_q[i] != b && rx_exp_q[i].sfd_seen) rx_exp_q[i].cut_ok = 1'b1;
      rmii_rst_n <= 1'b0;
      wait_core(10);
      rx_stall = 1'b0;
      repeat (20) @(posedge rmii_clk);
      rmii_rst_n <= 1'b1;
      wait (!rmii_down);
    end
    wait_idle();
    check_counters("after drops followed by RMII resets");
  endtask

  // core reset in mid-frame, with a transmit word offered in the first cycle after it
  task automatic core_reset_test();
    rx_frame f;
    tx_frame t;
    wait_idle();
    f = make_rx(1200, FCS_GOOD, 0);
    rx_send_q.push_back(f);
    rx_send_q.push_back(random_rx());
    tx_send_q.push_back(make_tx(1400));
    wait (rx_bytes.size() >= 100);
    @(posedge clk);
    tx_cut_window = 1'b1;
    rst_n <= 1'b0;
    foreach (rx_exp_q[i]) if (rx_exp_q[i].sfd_seen) rx_exp_q[i].must_drop = 1'b1;
    tx_exp_q.delete();
    wait_core(20);
    if (tx_busy || tx_send_q.size() > 0) begin
      wait (!tx_busy);
    end
    clear_tb_counters();
    rst_n <= 1'b1;
    t = make_tx(300);
    tx_send_q.push_back(t);
    @(posedge clk);
    check_counters("in the first cycle after a core reset");
    wait_core(400);
    tx_cut_window = 1'b0;
    rx_send_q.push_back(random_rx());
    wait_idle();
    if (tx_last_id != t.id) fail("frame offered in the first cycle after a core reset not sent");
    check_counters("after core reset");
  endtask

  // The first transmit frame after a reset trickles in at one word per 150 cycles, so it must not
  // start before all its words are in the FIFO.
  task automatic slow_frame_after(string what);
    tx_frame t;
    t = make_tx($urandom_range(13, 16));
    t.word_gap = 150;
    tx_send_q.push_back(t);
    wait_idle();
    if (tx_last_id != t.id) fail($sformatf("slow frame after %s not sent intact", what));
    check_counters($sformatf("after a slow frame following %s", what));
  endtask

  // A frame whose preamble meets an RMII reset is discarded up to the end of its carrier. Its tail
  // toggles CRS_DV and then carries a good frame with preamble and SFD, which must not be received.
  task automatic discard_test();
    rx_frame outer, inner;
    int unsigned head;
    wait_idle();
    inner = make_rx($urandom_range(64, 200), FCS_GOOD, 0);
    outer = make_rx($urandom_range(24, 60), FCS_GOOD, 0);
    outer.pre_bytes = 7;
    head = outer.octets.size();
    repeat (7) outer.octets.push_back(8'h55);
    outer.octets.push_back(8'hD5);
    outer.octets = {outer.octets, inner.octets};
    for (int j = 0; j < 3; j++) outer.toggle_at.push_back(2 * head + j);
    outer.toggle_nibbles = 4;
    rx_send_q.push_back(outer);
    rx_send_q.push_back(random_rx());

    wait (rx_on_wire == outer && rx_dibit >= 4);
    @(posedge rmii_clk);
    rmii_rst_n <= 1'b0;
    repeat (12) @(posedge rmii_clk);
    rmii_rst_n <= 1'b1;
    wait (!rmii_down);
    if (rx_on_wire != outer || rx_dibit >= 4 * (outer.pre_bytes + 1) + 4 * int'(head)) begin
      fail("RMII reset did not end ahead of the toggling tail");
    end
    slow_frame_after("an RMII reset");

    @(posedge clk);
    rst_n <= 1'b0;
    wait_core(20);
    clear_tb_counters();
    rst_n <= 1'b1;
    slow_frame_after("a core reset");
  endtask

  initial begin : main
    int unsigned seed, n_random;
    rx_frame f;
    bytes_t  probe;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("frames=%d", n_random)) n_random = 150;
    ppm = $urandom_range(0, 200) - 100;
    rmii_half = RmiiPeriod / 2.0 * (1.0 + ppm * 1.0e-6);
    $display("tb_mac: seed %0d, RMII clock %0d ppm, %0d random frames each way", seed, ppm,
             n_random);

    // reference CRC and residues
    probe = '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39};
    if (fcs_of(probe) != 32'hCBF4_3926) fail("reference CRC wrong");
    for (int i = 0; i < 3; i++) begin
      bytes_t data, with_fcs, with_abort;
      repeat ($urandom_range(1, 100)) data.push_back(8'($urandom));
      with_fcs = data;
      append_le(with_fcs, fcs_of(data));
      with_abort = data;
      append_le(with_abort, ~fcs_of(data));
      if (crc_run(with_fcs, '1) != GoodResidue) fail("good residue");
      if (crc_run(with_abort, '1) != AbortResidue) fail("abort residue");
    end

    // reset, then link
    wait_core(5);
    if (!rmii_down) fail("rmii_down_o low in reset");
    rst_n <= 1'b1;
    repeat (3) @(posedge rmii_clk);
    rmii_rst_n <= 1'b1;
    wait_core(60);
    if (rmii_down) fail("rmii_down_o still high after reset");
    phy_link <= 1'b1;
    wait_core(10);

    phase("random traffic");
    for (int i = 0; i < n_random; i++) begin
      rx_send_q.push_back(random_rx());
      tx_send_q.push_back(random_tx());
    end
    wait_idle();
    check_counters("after random traffic");

    phase("receive latency, core always ready");
    measure_latency = 1'b1;
    rx_ready_pct = 100;
    for (int i = 0; i < 8; i++) rx_send_q.push_back(random_rx());
    wait_idle();
    rx_ready_pct = 80;

    measure_latency = 1'b0;
    phase("back-to-back frames");
    rx_ready_pct = 40;
    for (int i = 0; i < 20; i++) begin
      f = random_rx();
      f.gap = MinGap;
      rx_send_q.push_back(f);
    end
    tx_load_gap_min = 1000;
    for (int i = 0; i < 20; i++) tx_send_q.push_back(make_tx($urandom_range(60, 200)));
    wait_idle();
    rx_ready_pct = 80;
    if (tx_load_gap_min != MinGap) begin
      fail($sformatf("shortest transmit gap under back-to-back load is %0d reference clocks",
                     tx_load_gap_min));
    end

    phase("error classes and transmit cases");
    send_error_classes();
    send_tx_cases();
    wait_idle();
    check_counters("after error classes");

    phase("overflow");
    send_overflow();
    wait_idle();
    check_counters("after overflow");

    phase("overflow at the SFD");
    overflow_at_sfd();
    check_counters("after overflow at the SFD");

    phase("counter clear");
    @(posedge clk);
    cnt_clr_manual <= '1;
    @(posedge clk);
    cnt_clr_manual <= '0;
    clear_tb_counters();
    @(posedge clk);
    check_counters("after clear");
    clear_on_rx = 1'b1;
    for (int i = 0; i < 3; i++) rx_send_q.push_back(make_rx(100, FCS_GOOD, 0));
    wait_idle();
    if (clear_on_rx) fail("clear with increment not exercised");
    check_counters("after clear with increment");

    phy_link <= 1'b0;
    wait_core(10);
    phy_link <= 1'b1;

    phase("RMII reset");
    rmii_reset_test();
    phase("RMII reset at a transmit frame boundary");
    rmii_reset_offered();
    phase("RMII reset just after a drop at the SFD");
    drop_then_rmii_reset();
    phase("core reset");
    core_reset_test();
    phase("core reset in a transmit frame tail");
    core_reset_in_tail();
    phase("discard after an RMII reset, slow transmit starts");
    discard_test();

    for (int i = 0; i < 10; i++) begin
      rx_send_q.push_back(random_rx());
      tx_send_q.push_back(random_tx());
    end
    wait_idle();
    check_counters("at the end");

    if (rx_exp_q.size() != 0) fail($sformatf("%0d receive frames never arrived", rx_exp_q.size()));
    if (tx_exp_q.size() != 0) fail($sformatf("%0d transmit frames never sent", tx_exp_q.size()));
    if (tx_underruns == 0 || tx_aborted == 0 || rx_cut == 0 || tx_killed != 6 || tx_dropped == 0)
    begin
      fail("a directed case did not run");
    end
    $display(
        "tb_mac: rx %0d checked, %0d dropped by resets or at the SFD, %0d cut; tx %0d checked, %0d aborted, %0d underrun, %0d cut, %0d taken during RMII resets",
        rx_checked, rx_dropped, rx_cut, tx_checked, tx_aborted, tx_underruns, tx_cut, tx_dropped);
    $display(
        "tb_mac: timestamp error %0d to %0d core cycles; rx end-of-frame to last word %0.1f to %0.1f ns",
        tstamp_err_min, tstamp_err_max, rx_lat_min, rx_lat_max);
    $display("tb_mac: threshold word accepted to first preamble dibit %0.1f to %0.1f ns",
             tx_lat_min, tx_lat_max);
    $display("tb_mac: shortest transmit gap %0d reference clocks", tx_gap_min);
    for (int k = 0; k < NumMacCnt; k++) $display("tb_mac: counter %0d = %0d", k, cnt[k]);
    if (errors == 0) $display("tb_mac: PASSED");
    else $error("tb_mac: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
