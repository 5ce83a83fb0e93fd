// One switch with four PHYs and end stations, APB and both CPU streams
module tb_single;

  // Delays computed from clock offsets are never zero
  /* verilator lint_off ZERODLY */
  timeunit 1ns; timeprecision 1ps;

  import lrs_regs_pkg::*;
  import lrs_ring_pkg::*;
  import lrs_tb_pkg::*;
  import lrs_bfm_pkg::*;

  localparam real CorePeriod = 15.625;
  localparam real DefaultPpm[4] = '{100.0, -100.0, 50.0, -50.0};

  // clocks and resets

  logic            clk;
  logic            rst_n;
  logic [3:0]      rmii_rst_n;
  real             core_ppm;
  longint unsigned cycles;
  longint unsigned max_cycles;

  initial begin
    realtime next;
    if (!$value$plusargs("CORE_PPM=%f", core_ppm)) core_ppm = 0.0;
    clk = 1'b0;
    next = 0.0;
    forever begin
      next += CorePeriod / 2.0 / (1.0 + core_ppm * 1.0e-6);
      #(next - $realtime);
      clk = ~clk;
    end
  end

  // Power-on reset falls just after time zero, so the asynchronous resets see an edge and clear
  // the registers at once, also when they start from random values.
  initial begin
    rst_n = 1'b1;
    rmii_rst_n = '1;
    #0.1;
    rst_n = 1'b0;
    rmii_rst_n = '0;
  end

  // watchdog
  initial if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2_000_000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= max_cycles) $fatal(1, "watchdog: test still running after %0d core cycles",
                                      cycles);
  end

  // switch

  logic [3:0]      rmii_ref_clk;
  logic [3:0]      rmii_crs_dv;
  logic [3:0][1:0] rmii_rxd;
  logic [3:0]      rmii_rx_er;
  logic [3:0]      rmii_tx_en;
  logic [3:0][1:0] rmii_txd;
  logic [3:0]      phy_link;
  logic            irq;

  lrs_apb_if apb_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  lrs_axis_if s_axis_if (
    .clk       (clk),
    .rst_n     (rst_n),
    .dut_source(1'b0)
  );

  lrs_axis_if m_axis_if (
    .clk       (clk),
    .rst_n     (rst_n),
    .dut_source(1'b1)
  );

  lrs_switch u_switch (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rmii_ref_clk_i (rmii_ref_clk),
    .rmii_rst_ni    (rmii_rst_n),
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

  assign m_axis_if.tuser = '0;

  // PHYs

  lrs_rmii_phy phy[4];

  for (genvar p = 0; p < 4; p++) begin : g_port
    lrs_rmii_if rmii_if ();

    assign rmii_ref_clk[p] = rmii_if.ref_clk;
    assign rmii_crs_dv[p] = rmii_if.crs_dv;
    assign rmii_rxd[p] = rmii_if.rxd;
    assign rmii_rx_er[p] = rmii_if.rx_er;
    assign phy_link[p] = rmii_if.link;
    assign rmii_if.tx_en = rmii_tx_en[p];
    assign rmii_if.txd = rmii_txd[p];
    assign rmii_if.rst_n = rmii_rst_n[p];

    initial begin
      real ppm;
      if (!$value$plusargs($sformatf("PHY_PPM%0d=%%f", p), ppm)) ppm = DefaultPpm[p];
      phy[p] = new($sformatf("port%0d", p), rmii_if, ppm);
    end
  end

  // stations and bus models

  lrs_station     station[4];
  lrs_station     cpu;
  lrs_apb_master  apb;
  lrs_axis_master axis_tx;
  lrs_axis_collector axis_rx;
  string          run_dir;
  string          cases_dir;
  realtime        last_activity;

  function automatic mac_t station_mac(int port);
    return 48'h02_00_00_00_00_10 + 48'(port);
  endfunction

  always @(posedge clk)
    if (axis_rx != null)
      m_axis_if.tready <= axis_rx.clock_edge(m_axis_if.rst_n, m_axis_if.tvalid, m_axis_if.tready,
                                             m_axis_if.tdata, m_axis_if.tkeep, m_axis_if.tlast);
    else m_axis_if.tready <= 1'b0;

  always @(posedge clk)
    if (|rmii_tx_en || |rmii_crs_dv || m_axis_if.tvalid === 1'b1 || s_axis_if.tvalid === 1'b1)
      last_activity = $realtime;

  task automatic build();
    if (!$value$plusargs("RUN_DIR=%s", run_dir)) run_dir = ".";
    if (!$value$plusargs("CASES_DIR=%s", cases_dir)) cases_dir = "dv/tests/cases";
    for (int p = 0; p < 4; p++) begin
      station[p] = new($sformatf("station%0d", p), station_mac(p));
      station[p].port = phy[p];
      phy[p].sinks.push_back(station[p]);
      phy[p].open_pcap($sformatf("%s/port%0d.pcap", run_dir, p));
      phy[p].start();
    end
    apb = new("apb", apb_if);
    axis_tx = new("s_axis", s_axis_if);
    axis_rx = new("m_axis");
    cpu = new("cpu");
    cpu.fcs_present = 0;
    cpu.scan_payload = 1;
    axis_rx.sinks.push_back(cpu);
  endtask

  // resets

  task automatic reset_all(int core_cycles = 20);
    rst_n = 1'b0;
    rmii_rst_n = '0;
    repeat (core_cycles) @(posedge clk);
    rmii_rst_n = '1;
    rst_n = 1'b1;
    repeat (core_cycles) @(posedge clk);
  endtask

  task automatic reset_core(int core_cycles = 20);
    rst_n = 1'b0;
    repeat (core_cycles) @(posedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_rmii(int port, int ref_cycles = 20);
    rmii_rst_n[port] = 1'b0;
    repeat (ref_cycles) @(posedge rmii_ref_clk[port]);
    rmii_rst_n[port] = 1'b1;
  endtask

  // waiting

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Returns once no PHY has a frame to play and no port or stream has moved
  // for quiet_ns
  task automatic wait_quiet(realtime quiet_ns = 20_000.0);
    bit busy;
    do begin
      #(1_000.0);
      busy = 0;
      foreach (phy[p]) busy |= !phy[p].idle();
    end while (busy || $realtime - last_activity < quiet_ns);
  endtask

  // end of test

  task automatic finish_test(string name);
    foreach (station[p]) void'(station[p].check_end());
    void'(cpu.check_end());
    foreach (phy[p]) phy[p].pcap.close();
    if (tb_errors > 0) $fatal(1, "TEST %s FAILED: %0d errors", name, tb_errors);
    $display("TEST %s PASSED at %0t", name, $realtime);
    $finish;
  endtask

  `include "tests_single.svh"
  `include "tests_cover_single.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    // PHYs are built by the port blocks at time 0
    #1;
    build();
    reset_all();
    $display("TEST %s started", name);
    if (cover_test(name)) run_cover_test(name);
    else run_test(name);
    finish_test(name);
  end

endmodule
