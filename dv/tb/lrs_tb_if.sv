// Testbench interfaces

// RMII pins of one PHY. The clock and the bit engines run here, in static
// processes, and call the PHY object bound to core.
interface lrs_rmii_if;
  timeunit 1ns; timeprecision 1ps;

  // Delays computed from clock offsets are never zero
  /* verilator lint_off ZERODLY */

  import lrs_tb_pkg::*;

  lrs_phy_core core;
  logic        ref_clk = 1'b0;
  logic        rst_n;    // the port's RMII reset, watched only
  logic        crs_dv = 1'b0;
  logic [1:0]  rxd = 2'b00;
  logic        rx_er = 1'b0;
  logic        tx_en;
  logic [1:0]  txd;
  logic        link = 1'b1;

  initial begin
    realtime next;
    wait (core != null);
    #(core.phase);
    next = $realtime;
    forever begin
      next += core.period() / 2.0;
      #(next - $realtime);
      ref_clk = ~ref_clk;
    end
  end

  always @(posedge ref_clk) begin
    logic       crs_dv_next;
    logic [1:0] rxd_next;
    logic       rx_er_next;
    core.clock_edge($realtime, (rst_n === 1'b0) ? 1'b0 : tx_en, txd, crs_dv_next, rxd_next,
                    rx_er_next);
    crs_dv <= crs_dv_next;
    rxd <= rxd_next;
    rx_er <= rx_er_next;
    link <= core.link;
  end

  // With a random start the switch's registers hold any value until a clock edge has passed in
  // reset, so the reset checks start one edge after reset is seen low.
  // A random start could leave the flag set before the first edge in reset, so it starts clear.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge ref_clk) reset_held <= (rst_n === 1'b0);

  tx_known_a :
  assert property (@(posedge ref_clk) rst_n === 1'b1 |-> !$isunknown({tx_en, txd}))
  else $error("TX_EN or TXD unknown");

  tx_reset_a :
  assert property (@(posedge ref_clk) rst_n === 1'b0 && reset_held |-> tx_en === 1'b0)
  else $error("TX_EN high in RMII reset");
endinterface

interface lrs_apb_if (
  input logic clk,
  input logic rst_n
);
  timeunit 1ns; timeprecision 1ps;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  ready_known_a :
  assert property (@(posedge clk) psel && penable |-> !$isunknown({pready, pslverr}))
  else $error("PREADY or PSLVERR unknown in an access phase");

  // With a random start the switch's registers hold any value until a clock edge has passed in
  // reset, so the reset checks start one edge after reset is seen low.
  // A random start could leave the flag set before the first edge in reset, so it starts clear.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= (rst_n === 1'b0);

  read_known_a :
  assert property (@(posedge clk) psel && penable && pready && !pwrite && !pslverr
                   |-> !$isunknown(prdata))
  else $error("PRDATA unknown on a completed read");

  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n && reset_held |-> pready !== 1'b1)
  else $error("PREADY high in core reset");
endinterface

// dut_source is tied high where the switch drives TVALID (m_axis)
interface lrs_axis_if (
  input logic clk,
  input logic rst_n,
  input logic dut_source
);
  timeunit 1ns; timeprecision 1ps;

  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [3:0]  tkeep;
  logic        tlast;
  logic [7:0]  tuser;

  // With a random start the switch's registers hold any value until a clock edge has passed in
  // reset, so the reset checks start one edge after reset is seen low.
  // A random start could leave the flag set before the first edge in reset, so it starts clear.
  logic reset_held;
  initial reset_held = 1'b0;
  always @(posedge clk) reset_held <= (rst_n === 1'b0);

  valid_known_a :
  assert property (@(posedge clk) rst_n |-> !$isunknown({tvalid, tready}))
  else $error("TVALID or TREADY unknown");

  beat_known_a :
  assert property (@(posedge clk) rst_n && tvalid |-> !$isunknown({tdata, tkeep, tlast}))
  else $error("beat with unknown data");

  hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tuser}))
  else $error("beat changed or withdrawn before TREADY");

  quiet_in_reset_a :
  assert property (@(posedge clk) !rst_n && reset_held && dut_source |-> tvalid !== 1'b1)
  else $error("TVALID high in core reset");

  closed_in_reset_a :
  assert property (@(posedge clk) !rst_n && reset_held && !dut_source |-> tready !== 1'b1)
  else $error("TREADY high in core reset");
endinterface
