// Model, scoreboard and register helpers shared by the harnesses

// Hands every frame a station or the CPU logs to the scoreboard, with its arrival time
class lrs_sb_tap extends lrs_frame_sink;
  lrs_model_pkg::lrs_scoreboard sb;
  string sink;
  longint ids[$];
  realtime times[$];

  function new(lrs_model_pkg::lrs_scoreboard sb, string sink);
    this.sb = sb;
    this.sink = sink;
  endfunction

  virtual function void put(lrs_frame frame);
    ids.push_back(lrs_model_pkg::frame_id(frame.data));
    times.push_back(frame.sfd_time);
    sb.observe(sink, frame.data);
  endfunction
endclass

// The CPU tap takes the ring header off each m_axis frame and checks it against the ring model
// before the frame goes to the scoreboard. The header is predicted from the expected bytes, so a
// wrong length shows in the header as well as in the byte comparison.
class lrs_cpu_tap extends lrs_sb_tap;
  lrs_model_pkg::lrs_cpu_rx_model rx;
  int headers_checked;

  function new(lrs_model_pkg::lrs_scoreboard sb, string sink, lrs_model_pkg::lrs_cpu_rx_model rx);
    super.new(sb, sink);
    this.rx = rx;
  endfunction

  virtual function void put(lrs_frame frame);
    lrs_model_pkg::bytes_t body, reference;
    lrs_model_pkg::lrs_rx_slot slot;
    logic [31:0] header, predicted;
    if (frame.data.size() < 4) begin
      sb.error($sformatf("%s: %0d-byte frame on m_axis, shorter than the ring header", sink,
                         frame.data.size()));
      return;
    end
    header = {frame.data[3], frame.data[2], frame.data[1], frame.data[0]};
    body = frame.data[4:$];
    if (!sb.expected_data(sink, body, reference)) reference = body;
    ids.push_back(lrs_model_pkg::frame_id(body));
    times.push_back(frame.sfd_time);

    slot = rx.stream(reference);
    if (slot == null) begin
      sb.error($sformatf("%s: frame %0d of %0d bytes left the ring, which the model holds too full (%0d of %0d pages used)",
                         sink, lrs_model_pkg::frame_id(body), reference.size(), rx.used, rx.capacity()));
    end else begin
      predicted = lrs_model_pkg::lrs_cpu_rx_model::header(slot);
      if (header !== predicted)
        sb.error($sformatf("%s: frame %0d header 0x%08h, expected 0x%08h (from page %0d)", sink,
                           lrs_model_pkg::frame_id(body), header, predicted, slot.first));
      else headers_checked++;
    end
    sb.observe(sink, body);
  endfunction
endclass

// One switch as the tests drive it: APB with the model kept in step, stations, CPU streams
class lrs_switch_env;
  string name;
  lrs_model_pkg::lrs_switch_model model;
  lrs_model_pkg::lrs_scoreboard sb;
  lrs_apb_master apb;
  lrs_station station[4];
  lrs_station cpu;
  lrs_rmii_phy phy[4];
  lrs_axis_master axis_tx;
  lrs_axis_collector axis_rx;
  lrs_sb_tap tap[5];
  string sink_name[5];

  // counters a test accounts for itself
  bit skip_counter[int];

  // Lock shared with every other user of this APB master. It stays null where the harness has
  // only one process on the bus.
  semaphore bus;

  function new(string name, lrs_model_pkg::lrs_switch_model model,
               lrs_model_pkg::lrs_scoreboard sb, lrs_apb_master apb, lrs_station station[4],
               lrs_station cpu, lrs_rmii_phy phy[4], lrs_axis_master axis_tx,
               lrs_axis_collector axis_rx);
    this.name = name;
    this.model = model;
    this.sb = sb;
    this.apb = apb;
    this.station = station;
    this.cpu = cpu;
    this.phy = phy;
    this.axis_tx = axis_tx;
    this.axis_rx = axis_rx;
    for (int p = 0; p < 5; p++) begin
      sink_name[p] = (p == 4) ? {name, "cpu"} : $sformatf("%sport%0d", name, p);
      if (p == 4) begin
        lrs_cpu_tap cpu_tap = new(sb, sink_name[p], model.cpu_rx);
        tap[p] = cpu_tap;
      end else begin
        tap[p] = new(sb, sink_name[p]);
      end
    end
    // the scoreboard decides on strays and losses
    for (int p = 0; p < 4; p++) begin
      if (station[p] == null) continue;
      station[p].strict = 0;
      station[p].monitors.push_back(tap[p]);
    end
    if (cpu != null) begin
      cpu.strict = 0;
      cpu.monitors.push_back(tap[4]);
    end
  endfunction

  // registers

  task bus_get();
    if (bus != null) bus.get(1);
  endtask

  task bus_put();
    if (bus != null) bus.put(1);
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    bus_get();
    apb.write_ok(addr, data);
    bus_put();
    model.write_reg(addr, data);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    bus_get();
    apb.read_ok(addr, data);
    bus_put();
  endtask

  task read_expect(logic [11:0] addr, logic [31:0] expected, string what,
                   logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error($sformatf("%s%s at 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, what,
                         addr, data, expected, mask));
  endtask

  task set_port_states(bit [1:0] state[5]);
    logic [31:0] value = '0;
    for (int p = 0; p < 5; p++) value[2*p+:2] = state[p];
    write(RegPortState, value);
  endtask

  // all five ports Forwarding
  task open_all();
    write(RegPortState, 32'h0000_02AA);
  endtask

  // expectations

  function string key(int src, int queue);
    return $sformatf("%sin%0d.q%0d", name, src, queue);
  endfunction

  function void expect_decision(int src, lrs_model_pkg::lrs_decision dec, bit optional = 0);
    for (int p = 0; p < 5; p++) begin
      if (!dec.mask[p]) continue;
      if (p == 4) sb.expect_frame(sink_name[p], dec.data, key(src, dec.queue), optional);
      else sb.expect_frame(sink_name[p], lrs_model_pkg::wire_image(dec.data), key(src, dec.queue),
                           optional);
    end
  endfunction

  // faults carried by a frame as the PHY will play it
  function lrs_model_pkg::rx_fault_t fault_of(lrs_frame frame);
    lrs_model_pkg::rx_fault_t fault = lrs_model_pkg::NoFault;
    int dibits = 4 * frame.data.size() + frame.tail_dibits.size();
    fault.rx_er = frame.rx_er_dibit >= 0 && frame.rx_er_dibit < dibits;
    fault.bad_fcs = !frame.fcs_ok();
    fault.abort_fcs = frame.aborted();
    fault.trailing_bits = 2 * frame.tail_dibits.size();
    return fault;
  endfunction

  function lrs_model_pkg::bytes_t body(lrs_frame frame);
    lrs_model_pkg::bytes_t data = frame.data;
    repeat (4) if (data.size() > 0) void'(data.pop_back());
    return data;
  endfunction

  // A station sends a frame; the model predicts every copy
  function lrs_model_pkg::lrs_decision send(int port, lrs_frame frame, bit optional = 0);
    lrs_model_pkg::lrs_decision dec;
    dec = model.receive(port, body(frame), fault_of(frame), frame.data.size());
    expect_decision(port, dec, optional);
    station[port].send(frame);
    return dec;
  endfunction

  // The CPU sends a frame without FCS
  task cpu_send(lrs_model_pkg::bytes_t data, bit [7:0] tuser = '0, bit optional = 0);
    lrs_model_pkg::lrs_decision dec = model.cpu_send(data, tuser);
    expect_decision(4, dec, optional);
    axis_tx.send(data, tuser);
  endtask

  // FDB commands

  task fdb_command(lrs_pkg::fdb_cmd_e cmd, lrs_pkg::mac_addr_t mac, int port, bit is_static,
                   output logic [31:0] result, output logic [31:0] entry);
    int polls = 0;
    bus_get();
    apb.write_ok(RegFdbMacLo, mac[31:0]);
    apb.write_ok(RegFdbMacHi, {16'd0, mac[47:32]});
    apb.write_ok(RegFdbEntry, {28'd0, is_static, 3'(port)});
    apb.write_ok(RegFdbCmd, {30'd0, cmd});
    do begin
      apb.read_ok(RegFdbCmd, result);
      polls++;
    end while (result[31] === 1'b1 && polls < 200);
    if (result[31] !== 1'b0) tb_error($sformatf("%sFDB command still busy after %0d polls", name, polls));
    apb.read_ok(RegFdbEntry, entry);
    bus_put();
  endtask

  // Runs a command on the design and the model and compares the result and entry
  task fdb_expect(lrs_pkg::fdb_cmd_e cmd, lrs_pkg::mac_addr_t mac, int port = 0, bit is_static = 0);
    logic [31:0] result, entry;
    lrs_pkg::fdb_res_e expected;
    lrs_model_pkg::model_entry_t model_entry;
    case (cmd)
      lrs_pkg::FDB_CMD_ADD: expected = model.fdb_add(mac, port, is_static);
      lrs_pkg::FDB_CMD_DELETE: expected = model.fdb_delete(mac);
      default: expected = model.fdb_read(mac, model_entry);
    endcase
    fdb_command(cmd, mac, port, is_static, result, entry);
    if (result[1:0] !== expected)
      tb_error($sformatf("%sFDB %s %s: result %0d, expected %0d", name, cmd.name(),
                         lrs_model_pkg::mac_str(mac), result[1:0], expected));
    if (cmd != lrs_pkg::FDB_CMD_READ) return;
    if (expected == lrs_pkg::FDB_RES_OK &&
        ({entry[9], entry[3:0]} !== {1'b1, model_entry.is_static, 3'(model_entry.port)}))
      tb_error($sformatf("%sFDB read %s: entry 0x%08h, expected valid, port %0d, static %0d", name,
                         lrs_model_pkg::mac_str(mac), entry, model_entry.port,
                         model_entry.is_static));
    if (expected != lrs_pkg::FDB_RES_OK && entry[9:0] !== '0)
      tb_error($sformatf("%sFDB read %s: entry 0x%08h after NOT_FOUND, expected zero", name,
                         lrs_model_pkg::mac_str(mac), entry));
  endtask

  // end of test

  task check_counter(logic [11:0] addr, longint unsigned expected, string what);
    logic [31:0] data;
    if (skip_counter.exists(addr)) return;
    if (expected > 64'hFFFF_FFFF) expected = 64'hFFFF_FFFF;
    read(addr, data);
    if (data !== expected[31:0])
      tb_error($sformatf("%scounter %s (0x%03h) is %0d, model says %0d", name, what, addr, data,
                         expected));
  endtask

  task check_counters();
    string kinds[3] = '{"blocked", "tail drop", "discard"};
    string mac_names[lrs_pkg::NumMacCnt] = '{"rx frames", "rx bytes", "tx frames", "tx bytes",
                                            "FCS", "alignment", "runt", "oversize", "RX_ER",
                                            "aborted", "FIFO overflow", "underrun"};
    check_counter(RegCntLearnFull, model.learn_full, "learn full");
    check_counter(RegCntNoCell, model.no_cell, "no cell");
    check_counter(RegCntCpuTxErr, model.cpu_tx_err, "CPU transmit errors");
    check_counter(lrs_model_pkg::AddrCntCpuRxOverflow, model.cpu_rx.overflow, "CPU ring overflow");
    check_counter(lrs_model_pkg::AddrCntCpuRxDrop, model.cpu_rx.dropped, "CPU ring stopped drops");
    for (int p = 0; p < 5; p++)
      for (int k = 0; k < 3; k++)
        check_counter(lrs_model_pkg::port_cnt_addr(p, 4 * k), model.port_cnt[p][k],
                      $sformatf("port %0d %s", p, kinds[k]));
    for (int p = 0; p < 4; p++)
      for (int k = 0; k < lrs_pkg::NumMacCnt; k++)
        check_counter(lrs_model_pkg::mac_cnt_addr(p, k), model.mac_cnt[p][k],
                      $sformatf("MAC %0d %s", p, mac_names[k]));
  endtask

  task check_free_cells(int expected = lrs_pkg::NumCells);
    read_expect(RegFreeCells, expected, "free cells");
  endtask

  // Write-clears every counter on the design and in the model
  task clear_counters();
    bus_get();
    apb.write_ok(RegCntLearnFull, 0);
    apb.write_ok(RegCntNoCell, 0);
    apb.write_ok(RegCntCpuTxErr, 0);
    apb.write_ok(lrs_model_pkg::AddrCntCpuRxOverflow, 0);
    apb.write_ok(lrs_model_pkg::AddrCntCpuRxDrop, 0);
    for (int p = 0; p < 5; p++)
      for (int k = 0; k < 3; k++) apb.write_ok(lrs_model_pkg::port_cnt_addr(p, 4 * k), 0);
    for (int p = 0; p < 4; p++)
      for (int k = 0; k < lrs_pkg::NumMacCnt; k++) apb.write_ok(lrs_model_pkg::mac_cnt_addr(p, k), 0);
    bus_put();
    model.clear_counters();
  endtask

  // Ring pointers, and the interrupt causes the model follows. The link cause (bit 7) is left
  // to the tests that change links, because the harness raises every link at reset.
  task check_cpu_rx(logic [7:0] irq_bits = 8'h07);
    lrs_model_pkg::lrs_cpu_rx_model rx = model.cpu_rx;
    read_expect(lrs_model_pkg::AddrRxCtrl, rx.running, "RegRxCtrl");
    read_expect(lrs_model_pkg::AddrRxStart, rx.start_page, "RegRxStart");
    read_expect(lrs_model_pkg::AddrRxStop, rx.stop_page, "RegRxStop");
    read_expect(lrs_model_pkg::AddrRxCurrent, rx.current, "RegRxCurrent");
    read_expect(lrs_model_pkg::AddrRxBoundary, rx.boundary, "RegRxBoundary");
    read_expect(lrs_model_pkg::AddrRxUsed, rx.used, "RegRxUsed");
    read_expect(lrs_model_pkg::AddrIrqStatus, rx.irq_status, "RegIrqStatus", irq_bits);
    read_expect(lrs_model_pkg::AddrIrqMask, rx.irq_mask, "RegIrqMask");
  endtask

  task finish_switch();
    lrs_cpu_tap cpu_tap;
    check_counters();
    check_free_cells();
    check_cpu_rx();
    if ($cast(cpu_tap, tap[4]))
      $display("%sCPU ring headers: %0d matched the model", name, cpu_tap.headers_checked);
  endtask

  task finish();
    if (sb.finish() != 0) tb_error($sformatf("%sscoreboard reported %0d errors", name, sb.errors));
    finish_switch();
  endtask
endclass
