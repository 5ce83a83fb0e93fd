# Lepel-RSW constraints (times in ns)

set core_period 15.625
set rmii_period 20.0
set rmii_ports 4

# clocks
create_clock -name clk_core -period $core_period [get_ports clk_i]
for {set port 0} {$port < $rmii_ports} {incr port} {
  create_clock -name clk_rmii$port -period $rmii_period [get_ports "rmii_ref_clk_i\[$port\]"]
}

# clock crossings
# The clocks are unrelated, so we bound every crossing by one core period, the shorter of the
# two, instead of cutting it. A Gray count (time base, FIFO pointers, start tokens, receive
# drops) then samples within one step, the FIFO reset handshake lands no later than the pointers
# it clears, and the FIFO read mux settles long before its entry is read. Clock latency is left
# out because the two trees have no phase relation to keep.
set crossing_max $core_period

# Each query must match something, because an empty list would constrain nothing.
proc crossing_cells {pattern} {
  set cells [get_cells $pattern]
  if {[llength $cells] == 0} {
    error "no cells match $pattern"
  }
  return $cells
}

for {set port 0} {$port < $rmii_ports} {incr port} {
  set mac "g_mac\\\[$port\\\].u_mac"
  set core [get_clocks clk_core]
  set rmii [get_clocks clk_rmii$port]

  # synchronizers of both directions, whose first stages take the crossing
  set syncs [concat \
    [crossing_cells "$mac.u_time_sync.stage_q*"] \
    [crossing_cells "$mac.u_token_sync.stage_q*"] \
    [crossing_cells "$mac.u_drop_sync.stage_q*"] \
    [crossing_cells "$mac.u_*_fifo.u_sync_*.stage_q*"]]
  set_max_delay $crossing_max -ignore_clock_latency -from $core -to $syncs
  set_max_delay $crossing_max -ignore_clock_latency -from $rmii -to $syncs

  # FIFO storage read from the other clock
  set_max_delay $crossing_max -ignore_clock_latency \
    -from [crossing_cells "$mac.u_tx_fifo.mem_q*"] -to $rmii
  set_max_delay $crossing_max -ignore_clock_latency \
    -from [crossing_cells "$mac.u_rx_fifo.mem_q*"] -to $core
  set_max_delay $crossing_max -ignore_clock_latency \
    -from [crossing_cells "$mac.u_result_fifo.mem_q*"] -to $core

  # The core reset enters the RMII domain through a reset synchronizer, a plain two-flop
  # synchronizer of one bit, so this is the one crossing that is not timed.
  set_false_path -from $core -to [crossing_cells "$mac.u_core_rst_sync.stage_q*"]
}

# RMII ports
# The PHY drives receive data 2 ns to 14 ns after the reference clock edge and needs 4 ns setup
# and 2 ns hold on transmit data (RMII 1.2), with board delay taken inside these figures.
# The packed ports are flat in the netlist, so dibit n of rmii_rxd_i is bits 2n+1 and 2n.
for {set port 0} {$port < $rmii_ports} {incr port} {
  set clock [get_clocks clk_rmii$port]
  set low [expr {2 * $port}]
  set high [expr {2 * $port + 1}]
  set rmii_in [get_ports [list "rmii_crs_dv_i\[$port\]" "rmii_rx_er_i\[$port\]" \
    "rmii_rxd_i\[$low\]" "rmii_rxd_i\[$high\]"]]
  set rmii_out [get_ports [list "rmii_tx_en_o\[$port\]" "rmii_txd_o\[$low\]" "rmii_txd_o\[$high\]"]]
  set_input_delay -clock $clock -max 14.0 $rmii_in
  set_input_delay -clock $clock -min 2.0 $rmii_in
  set_output_delay -clock $clock -max 4.0 $rmii_out
  set_output_delay -clock $clock -min -2.0 $rmii_out
}

# APB and AXI4-Stream ports
# As a block-level budget the logic outside takes 30% of the core period on each side.
set core_in [get_ports {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
  s_axis_tvalid_i s_axis_tdata_i s_axis_tkeep_i s_axis_tlast_i s_axis_tuser_i m_axis_tready_i}]
set core_out [get_ports {prdata_o pready_o pslverr_o s_axis_tready_o
  m_axis_tvalid_o m_axis_tdata_o m_axis_tkeep_o m_axis_tlast_o irq_o}]
set_input_delay -clock [get_clocks clk_core] -max [expr {0.3 * $core_period}] $core_in
set_input_delay -clock [get_clocks clk_core] -min 0.0 $core_in
set_output_delay -clock [get_clocks clk_core] -max [expr {0.3 * $core_period}] $core_out
set_output_delay -clock [get_clocks clk_core] -min 0.0 $core_out

# Asynchronous inputs
# Each reset is asserted asynchronously and released through the reset synchronizer of its own
# domain, and phy_link_i passes a two-flop synchronizer into the core, so paths from these ports
# are not timed. The delays below only give every port a figure.
set core_async [get_ports {rst_ni phy_link_i}]
set_input_delay -clock [get_clocks clk_core] -max 0.0 $core_async
set_input_delay -clock [get_clocks clk_core] -min 0.0 $core_async
for {set port 0} {$port < $rmii_ports} {incr port} {
  set reset [get_ports "rmii_rst_ni\[$port\]"]
  set_input_delay -clock [get_clocks clk_rmii$port] -max 0.0 $reset
  set_input_delay -clock [get_clocks clk_rmii$port] -min 0.0 $reset
}
set_false_path -from [get_ports {rst_ni rmii_rst_ni phy_link_i}]

# port drive and load
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]
