// Every control output must be known once reset ends after a power-up from X
module tb_reset_x;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime CorePeriod = 15.625;
  localparam realtime RmiiPeriod = 20.0;
  localparam realtime RmiiPhase[4] = '{1.3, 6.7, 11.1, 17.9};
  localparam int ResetCycles = 20;
  localparam int SettleCycles = 8;
  localparam int CheckCycles = 64;
  localparam int WatchdogCycles = 1000;
  localparam int ReportLimit = 20;

  // clocks
  logic       clk;
  logic [3:0] rmii_ref_clk;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2.0) clk = ~clk;
  end

  for (genvar port = 0; port < 4; port++) begin : g_rmii_clock
    initial begin
      rmii_ref_clk[port] = 1'b0;
      #(RmiiPhase[port]);
      forever #(RmiiPeriod / 2.0) rmii_ref_clk[port] = ~rmii_ref_clk[port];
    end
  end

  // switch with idle inputs
  // Every link is up unless +LINK_DOWN is given.
  logic [3:0]      phy_link;
  logic            rst_n;
  logic [3:0]      rmii_rst_n;
  logic [3:0]      rmii_tx_en;
  logic [3:0][1:0] rmii_txd;
  logic [31:0]     prdata;
  logic            pready;
  logic            pslverr;
  logic            s_axis_tready;
  logic            m_axis_tvalid;
  logic [31:0]     m_axis_tdata;
  logic [3:0]      m_axis_tkeep;
  logic            m_axis_tlast;
  logic            irq;

  lrs_switch u_switch (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .rmii_ref_clk_i (rmii_ref_clk),
    .rmii_rst_ni    (rmii_rst_n),
    .rmii_crs_dv_i  (4'b0000),
    .rmii_rxd_i     (8'h00),
    .rmii_rx_er_i   (4'b0000),
    .rmii_tx_en_o   (rmii_tx_en),
    .rmii_txd_o     (rmii_txd),
    .phy_link_i     (phy_link),
    .psel_i         (1'b0),
    .penable_i      (1'b0),
    .pwrite_i       (1'b0),
    .paddr_i        (12'h000),
    .pwdata_i       (32'h0000_0000),
    .pstrb_i        (4'b0000),
    .pprot_i        (3'b000),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr),
    .s_axis_tvalid_i(1'b0),
    .s_axis_tready_o(s_axis_tready),
    .s_axis_tdata_i (32'h0000_0000),
    .s_axis_tkeep_i (4'b0000),
    .s_axis_tlast_i (1'b0),
    .s_axis_tuser_i (8'h00),
    .m_axis_tvalid_o(m_axis_tvalid),
    .m_axis_tready_i(1'b1),
    .m_axis_tdata_o (m_axis_tdata),
    .m_axis_tkeep_o (m_axis_tkeep),
    .m_axis_tlast_o (m_axis_tlast),
    .irq_o          (irq)
  );

  // watchdog
  // The run must reach the end of the check window. The limit counts time rather than core
  // edges, so a stopped clock also ends the run, and a run that ends early for any other reason
  // fails in the final block.
  int cycles;
  bit checked;
  int errors;

  initial cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;

  initial begin
    #(WatchdogCycles * CorePeriod);
    if (!checked) $fatal(1, "watchdog: check window not reached after %0d core periods",
                         WatchdogCycles);
  end

  final if (!checked) $error("TEST reset_x FAILED: the run ended before the check window");

  // known control outputs
  task automatic expect_known(string name, logic [3:0] value, int width);
    for (int bit_index = 0; bit_index < width; bit_index++)
      if ($isunknown(value[bit_index])) begin
        errors++;
        if (errors <= ReportLimit)
          $error("%s[%0d] is %b at %0t, %0d core cycles after reset release", name, bit_index,
                 value[bit_index], $realtime, cycles - ResetCycles);
      end
  endtask

  task automatic check_outputs();
    expect_known("pready_o", {3'b000, pready}, 1);
    expect_known("pslverr_o", {3'b000, pslverr}, 1);
    expect_known("s_axis_tready_o", {3'b000, s_axis_tready}, 1);
    expect_known("m_axis_tvalid_o", {3'b000, m_axis_tvalid}, 1);
    expect_known("rmii_tx_en_o", rmii_tx_en, 4);
    expect_known("irq_o", {3'b000, irq}, 1);
  endtask

  // reset sequence
  // The core and RMII resets fall at time zero, so registers with a reset leave X through it and those
  // without one stay X. The release lands between clock edges of every domain.
  initial begin
    phy_link = $test$plusargs("LINK_DOWN") ? 4'b0000 : 4'b1111;
    rst_n = 1'b0;
    rmii_rst_n = 4'b0000;
    errors = 0;
    checked = 1'b0;

    repeat (ResetCycles) @(posedge clk);
    #(CorePeriod / 4.0);
    rst_n = 1'b1;
    rmii_rst_n = 4'b1111;
    $display("reset released at %0t", $realtime);

    repeat (SettleCycles) @(posedge clk);
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs();
    end
    checked = 1'b1;

    if (errors > 0) $fatal(1, "TEST reset_x FAILED: %0d unknown output bits", errors);
    $display("TEST reset_x PASSED at %0t: control outputs known for %0d core cycles, links %b",
             $realtime, CheckCycles, phy_link);
    $finish;
  end

endmodule
