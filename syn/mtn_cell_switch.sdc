# Clocks and port delays of the cell switch. Times in picoseconds.

set core_period 2778
set gmii_period 8000
set xgmii_period 6400

create_clock -name core -period $core_period [get_ports clk_i]
create_clock -name gmii_tx -period $gmii_period [get_ports gmii_tx_clk_i]
create_clock -name xgmii_tx -period $xgmii_period [get_ports xgmii_tx_clk_i]

set rx_groups {}
for {set p 0} {$p < 8} {incr p} {
  create_clock -name gmii_rx$p -period $gmii_period [get_ports "gmii_rx_clk_i[$p]"]
  lappend rx_groups -group gmii_rx$p
}
for {set x 0} {$x < 2} {incr x} {
  create_clock -name xgmii_rx$x -period $xgmii_period [get_ports "xgmii_rx_clk_i[$x]"]
  lappend rx_groups -group xgmii_rx$x
}

# Every domain crossing goes through a synchronizer or a Gray-coded FIFO.
set_clock_groups -asynchronous -group core -group gmii_tx -group xgmii_tx {*}$rx_groups

# Core-domain ports: AXI4-Lite, AXI4-Stream and the interrupt
set core_inputs [get_ports {s_axis_*_i* m_axis_tready_i s_axil_*_i*}]
set core_outputs [get_ports {s_axis_tready_o m_axis_*_o* s_axil_*_o* irq_o pps_o}]
set_input_delay -clock core -max [expr {0.4 * $core_period}] $core_inputs
set_input_delay -clock core -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock core -max [expr {0.4 * $core_period}] $core_outputs
set_output_delay -clock core -min [expr {-0.05 * $core_period}] $core_outputs

# GMII: receive data against each port's rx clock, transmit against the reference
# The netlist flattens packed 2-D ports, so port p owns bits 8p to 8p+7 of
# gmii_rxd_i and 64x to 64x+63 of xgmii_rxd_i.
for {set p 0} {$p < 8} {incr p} {
  set rx_names [list "gmii_rx_dv_i[$p]" "gmii_rx_er_i[$p]"]
  for {set b [expr {8 * $p}]} {$b < 8 * $p + 8} {incr b} {
    lappend rx_names "gmii_rxd_i[$b]"
  }
  set rx_pins [get_ports $rx_names]
  set_input_delay -clock gmii_rx$p -max [expr {0.5 * $gmii_period}] $rx_pins
  set_input_delay -clock gmii_rx$p -min [expr {0.05 * $gmii_period}] $rx_pins
}
set gmii_tx_pins [get_ports {gmii_txd_o* gmii_tx_en_o* gmii_tx_er_o*}]
set_output_delay -clock gmii_tx -max [expr {0.5 * $gmii_period}] $gmii_tx_pins
set_output_delay -clock gmii_tx -min [expr {-0.05 * $gmii_period}] $gmii_tx_pins

# XGMII
for {set x 0} {$x < 2} {incr x} {
  set rx_names {}
  for {set b [expr {64 * $x}]} {$b < 64 * $x + 64} {incr b} {
    lappend rx_names "xgmii_rxd_i[$b]"
  }
  for {set b [expr {8 * $x}]} {$b < 8 * $x + 8} {incr b} {
    lappend rx_names "xgmii_rxc_i[$b]"
  }
  set rx_pins [get_ports $rx_names]
  set_input_delay -clock xgmii_rx$x -max [expr {0.5 * $xgmii_period}] $rx_pins
  set_input_delay -clock xgmii_rx$x -min [expr {0.05 * $xgmii_period}] $rx_pins
}
set xgmii_tx_pins [get_ports {xgmii_txd_o* xgmii_txc_o*}]
set_output_delay -clock xgmii_tx -max [expr {0.5 * $xgmii_period}] $xgmii_tx_pins
set_output_delay -clock xgmii_tx -min [expr {-0.05 * $xgmii_period}] $xgmii_tx_pins

# Resets and the capture inputs are asynchronous and synchronized inside.
set_false_path -from [get_ports {rst_ni gmii_rx_rst_ni* gmii_tx_rst_ni* xgmii_rx_rst_ni* xgmii_tx_rst_ni* capture_i*}]

# Wide nets are buffered in synthesis as they will be in layout.
set_max_fanout 24 [current_design]
