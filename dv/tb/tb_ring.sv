// Four switches in a ring, ports 2 and 3 of each to end stations
module tb_ring;

  // Delays computed from clock offsets are never zero
  /* verilator lint_off ZERODLY */
  timeunit 1ns; timeprecision 1ps;

  import lrs_regs_pkg::*;
  import lrs_ring_pkg::*;
  import lrs_tb_pkg::*;
  import lrs_bfm_pkg::*;

  localparam int NumSwitches = 4;
  localparam real CorePeriod = 15.625;
  localparam real CorePpm[NumSwitches] = '{0.0, 40.0, -40.0, 80.0};
  localparam real PhyPpm[NumSwitches][4] = '{
    '{-100.0, 100.0, 30.0, -30.0},
    '{-60.0, 70.0, 10.0, 90.0},
    '{20.0, -80.0, -50.0, 60.0},
    '{-20.0, 50.0, 100.0, -100.0}
  };

  // clocks and resets

  logic [NumSwitches-1:0]      clk;
  logic [NumSwitches-1:0]      rst_n;
  logic [NumSwitches-1:0][3:0] rmii_rst_n;
  longint unsigned             cycles;
  longint unsigned             max_cycles;
  realtime                     core_reset_end[NumSwitches];  // last rising edge of rst_n

  // Power-on reset falls just after time zero, so the asynchronous resets see an edge and clear
  // the registers at once, also when they start from random values.
  initial begin
    rst_n = '1;
    rmii_rst_n = '1;
    #0.1;
    rst_n = '0;
    rmii_rst_n = '0;
  end

  // watchdog on the core clock of S0
  initial if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;

  always @(posedge clk[0]) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) $fatal(1, "watchdog: test still running after %0d core cycles",
                                      cycles);
  end

  // APB master shared by a test and the ring checkers' polls, one access at a time
  class lrs_shared_apb extends lrs_apb_master;
    semaphore lock;

    function new(string name, virtual lrs_apb_if vif);
      super.new(name, vif);
      lock = new(1);
    endfunction

    task access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                output logic [31:0] rdata, output bit slverr);
      lock.get(1);
      super.access(write, addr, wdata, strb, rdata, slverr);
      lock.put(1);
    endtask

    task write(logic [11:0] addr, logic [31:0] data, output bit slverr,
               input logic [3:0] strb = 4'hF);
      lock.get(1);
      super.write(addr, data, slverr, strb);
      lock.put(1);
    endtask

    task read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
      lock.get(1);
      super.read(addr, data, slverr);
      lock.put(1);
    endtask

    task write_ok(logic [11:0] addr, logic [31:0] data);
      lock.get(1);
      super.write_ok(addr, data);
      lock.put(1);
    endtask

    task read_ok(logic [11:0] addr, output logic [31:0] data);
      lock.get(1);
      super.read_ok(addr, data);
      lock.put(1);
    endtask
  endclass

  // switches

  lrs_rmii_phy    phy[NumSwitches][4];
  lrs_shared_apb  apb[NumSwitches];
  lrs_axis_master axis_tx[NumSwitches];
  lrs_axis_collector axis_rx[NumSwitches];

  for (genvar s = 0; s < NumSwitches; s++) begin : g_switch
    logic [3:0]      rmii_ref_clk;
    logic [3:0]      rmii_crs_dv;
    logic [3:0][1:0] rmii_rxd;
    logic [3:0]      rmii_rx_er;
    logic [3:0]      rmii_tx_en;
    logic [3:0][1:0] rmii_txd;
    logic [3:0]      phy_link;
    logic            irq;

    initial begin
      realtime next;
      clk[s] = 1'b0;
      next = 0.0;
      forever begin
        next += CorePeriod / 2.0 / (1.0 + CorePpm[s] * 1.0e-6);
        #(next - $realtime);
        clk[s] = ~clk[s];
      end
    end

    lrs_apb_if apb_if (
      .clk  (clk[s]),
      .rst_n(rst_n[s])
    );

    lrs_axis_if s_axis_if (
      .clk       (clk[s]),
      .rst_n     (rst_n[s]),
      .dut_source(1'b0)
    );

    lrs_axis_if m_axis_if (
      .clk       (clk[s]),
      .rst_n     (rst_n[s]),
      .dut_source(1'b1)
    );

    assign m_axis_if.tuser = '0;

    always @(posedge clk[s])
      if (axis_rx[s] != null)
        m_axis_if.tready <= axis_rx[s].clock_edge(m_axis_if.rst_n, m_axis_if.tvalid,
                                                  m_axis_if.tready, m_axis_if.tdata,
                                                  m_axis_if.tkeep, m_axis_if.tlast);
      else m_axis_if.tready <= 1'b0;

    lrs_switch u_switch (
      .clk_i          (clk[s]),
      .rst_ni         (rst_n[s]),
      .rmii_ref_clk_i (rmii_ref_clk),
      .rmii_rst_ni    (rmii_rst_n[s]),
      .rmii_crs_dv_i  (rmii_crs_dv),
      .rmii_rxd_i     (rmii_rxd),
      .rmii_rx_er_i   (rmii_rx_er),
      .rmii_tx_en_o   (rmii_tx_en),
      .rmii_txd_o     (rmii_txd),
      .phy_link_i     (phy_link),
      .psel_i         (apb_if.psel),
      .penable_i      (apb_if.penable),
      .pwrite_i       (apb_if.pwrite),
      .paddr_i        (apb_if.paddr),
      .pwdata_i       (apb_if.pwdata),
      .pstrb_i        (apb_if.pstrb),
      .pprot_i        (apb_if.pprot),
      .prdata_o       (apb_if.prdata),
      .pready_o       (apb_if.pready),
      .pslverr_o      (apb_if.pslverr),
      .s_axis_tvalid_i(s_axis_if.tvalid),
      .s_axis_tready_o(s_axis_if.tready),
      .s_axis_tdata_i (s_axis_if.tdata),
      .s_axis_tkeep_i (s_axis_if.tkeep),
      .s_axis_tlast_i (s_axis_if.tlast),
      .s_axis_tuser_i (s_axis_if.tuser),
      .m_axis_tvalid_o(m_axis_if.tvalid),
      .m_axis_tready_i(m_axis_if.tready),
      .m_axis_tdata_o (m_axis_if.tdata),
      .m_axis_tkeep_o (m_axis_if.tkeep),
      .m_axis_tlast_o (m_axis_if.tlast),
      .irq_o          (irq)
    );

    for (genvar p = 0; p < 4; p++) begin : g_port
      lrs_rmii_if rmii_if ();

      assign rmii_ref_clk[p] = rmii_if.ref_clk;
      assign rmii_crs_dv[p] = rmii_if.crs_dv;
      assign rmii_rxd[p] = rmii_if.rxd;
      assign rmii_rx_er[p] = rmii_if.rx_er;
      assign phy_link[p] = rmii_if.link;
      assign rmii_if.tx_en = rmii_tx_en[p];
      assign rmii_if.txd = rmii_txd[p];
      assign rmii_if.rst_n = rmii_rst_n[s][p];

      initial phy[s][p] = new($sformatf("s%0d_port%0d", s, p), rmii_if, PhyPpm[s][p]);
    end

    initial begin
      apb[s] = new($sformatf("s%0d_apb", s), apb_if);
      axis_tx[s] = new($sformatf("s%0d_s_axis", s), s_axis_if);
      axis_rx[s] = new($sformatf("s%0d_m_axis", s));
    end
  end

  // links, stations and CPU scoreboards

  lrs_cable   cable[NumSwitches];  // cable k joins S(k).port1 to S(k+1).port0
  lrs_station station[NumSwitches][2];  // ports 2 and 3
  lrs_station cpu[NumSwitches];
  string      run_dir;
  string      cases_dir;

  function automatic mac_t station_mac(int sw, int port);
    return 48'h02_00_00_00_00_00 + 48'(sw * 16 + port);
  endfunction

  function automatic mac_t switch_mac(int sw);
    return 48'h02_00_00_00_01_00 + 48'(sw);
  endfunction

  task automatic build();
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    if (!$value$plusargs("CASES_DIR=%s", cases_dir)) cases_dir = "dv/tests/cases";
    for (int s = 0; s < NumSwitches; s++) begin
      for (int p = 0; p < 4; p++) begin
        phy[s][p].open_pcap($sformatf("%s/s%0d_port%0d.pcap", run_dir, s, p));
        phy[s][p].start();
      end
      for (int l = 0; l < 2; l++) begin
        station[s][l] = new($sformatf("s%0d_station%0d", s, l + 2), station_mac(s, l + 2));
        station[s][l].port = phy[s][l+2];
        phy[s][l+2].sinks.push_back(station[s][l]);
      end
      cpu[s] = new($sformatf("s%0d_cpu", s));
      cpu[s].fcs_present = 0;
      cpu[s].scan_payload = 1;
      axis_rx[s].sinks.push_back(cpu[s]);
    end
    for (int k = 0; k < NumSwitches; k++) begin
      cable[k] = new($sformatf("cable%0d", k), phy[k][1], phy[(k+1)%NumSwitches][0]);
    end
  endtask

  // resets

  task automatic reset_all(int core_cycles = 20);
    rst_n = '0;
    rmii_rst_n = '0;
    repeat (core_cycles) @(posedge clk[0]);
    rmii_rst_n = '1;
    rst_n = '1;
    foreach (core_reset_end[s]) core_reset_end[s] = $realtime;
    repeat (core_cycles) @(posedge clk[0]);
  endtask

  task automatic reset_core(int sw, int core_cycles = 20);
    rst_n[sw] = 1'b0;
    repeat (core_cycles) @(posedge clk[sw]);
    rst_n[sw] = 1'b1;
    core_reset_end[sw] = $realtime;
  endtask

  // An RMII reset cuts the frame being sent at the pins, so the frame that TX_EN ends during the
  // reset may stop mid-byte, inside its preamble or with a bad FCS. The transmit checks of the
  // port are relaxed for the reset only and apply again to every frame started after it.
  task automatic reset_rmii(int sw, int port, int ref_cycles = 20);
    bit strict = phy[sw][port].strict_tx;
    if (phy[sw][port].tx_active && phy[sw][port].sfd_seen) phy[sw][port].pcap.bad_fcs_allowed++;
    phy[sw][port].strict_tx = 0;
    rmii_rst_n[sw][port] = 1'b0;
    repeat (ref_cycles) @(posedge phy[sw][port].vif.ref_clk);
    rmii_rst_n[sw][port] = 1'b1;
    phy[sw][port].strict_tx = strict;
  endtask

  // waiting

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk[0]);
  endtask

  task automatic wait_us(real us);
    #(us * 1000.0);
  endtask

  // end of test

  task automatic finish_test(string name);
    for (int s = 0; s < NumSwitches; s++) begin
      for (int l = 0; l < 2; l++) void'(station[s][l].check_end());
      void'(cpu[s].check_end());
      for (int p = 0; p < 4; p++) phy[s][p].pcap.close();
    end
    if (tb_errors > 0) $fatal(1, "TEST %s FAILED: %0d errors", name, tb_errors);
    $display("TEST %s PASSED at %0t", name, $realtime);
    $finish;
  endtask

  `include "tests_ring.svh"
  `include "tests_ring_rules.svh"
  `include "tests_ring_model_cases.svh"
  `include "tests_cover.svh"
  `include "tests_ring_reach.svh"
  `include "tests_ring_loss.svh"
  `include "tests_ring_release.svh"
  `include "tests_ring_purge.svh"
  `include "tests_ring_restart.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    // PHYs and bus models are built by the generate blocks at time 0
    #1;
    build();
    reset_all();
    $display("TEST %s started", name);
    if (rule_test(name)) run_rule_test(name);
    else if (model_case_test(name)) run_model_case_test(name);
    else if (cover_ring_test(name)) run_cover_ring_test(name);
    else if (reach_test(name)) run_reach_test(name);
    else if (loss_test(name)) run_loss_test(name);
    else if (release_test(name)) run_release_test(name);
    else if (purge_test(name)) run_purge_test(name);
    else if (restart_test(name)) run_restart_test(name);
    else run_test(name);
    finish_test(name);
  end

endmodule
