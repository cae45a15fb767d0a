# ============================================================================
# constraint.sdc : clocks and port delays for nk_top
# ============================================================================

# ASAP7 time unit is the picosecond
set core_period  1666.7
set xgmii_period 6400.0
set gmii_period  8000.0

# Ports 6 and 7 are GMII in the default build
set gmii_ports {6 7}
set num_ports  8

# Port delays as fractions of the clock period
set input_max_pct  0.40
set input_min_pct  0.05
set output_max_pct 0.40
set output_min_pct 0.05

# ============================================================================
# Clocks
# ============================================================================

create_clock -name core_clk -period $core_period [get_ports i_core_clk]

set clock_groups [list -group core_clk]
for {set port 0} {$port < $num_ports} {incr port} {
  if {[lsearch $gmii_ports $port] >= 0} {
    set period $gmii_period
  } else {
    set period $xgmii_period
  }
  set port_period($port) $period
  create_clock -name rx_clk_$port -period $period [get_ports "i_rx_clk[$port]"]
  create_clock -name tx_clk_$port -period $period [get_ports "i_tx_clk[$port]"]
  lappend clock_groups -group rx_clk_$port -group tx_clk_$port
}

# Every domain is asynchronous to every other one. Crossings go through the
# synchronizer and FIFO wrappers.
set_clock_groups -asynchronous {*}$clock_groups

# ============================================================================
# Port delays
# ============================================================================

proc constrain_inputs {ports clock period} {
  global input_max_pct input_min_pct
  set_input_delay -max [expr {$period * $input_max_pct}] -clock $clock $ports
  set_input_delay -min [expr {$period * $input_min_pct}] -clock $clock $ports
}

proc constrain_outputs {ports clock period} {
  global output_max_pct output_min_pct
  set_output_delay -max [expr {$period * $output_max_pct}] -clock $clock $ports
  set_output_delay -min [expr {$period * $output_min_pct}] -clock $clock $ports
}

# Packed port arrays are flattened in the netlist, so lanes are picked by bit
proc port_bits {name port width} {
  set bits {}
  for {set bit [expr {$port * $width}]} {$bit < ($port + 1) * $width} {incr bit} {
    lappend bits "$name\[$bit\]"
  }
  return [get_ports $bits]
}

# Per-port PHY pins
for {set port 0} {$port < $num_ports} {incr port} {
  set period $port_period($port)
  set rx_inputs [concat [port_bits i_rx_rst_n $port 1] [port_bits i_xgmii_rxd $port 64] \
    [port_bits i_xgmii_rxc $port 8] [port_bits i_gmii_rxd $port 8] \
    [port_bits i_gmii_rx_dv $port 1] [port_bits i_gmii_rx_er $port 1]]
  constrain_inputs $rx_inputs rx_clk_$port $period
  constrain_inputs [port_bits i_tx_rst_n $port 1] tx_clk_$port $period
  set tx_outputs [concat [port_bits o_xgmii_txd $port 64] [port_bits o_xgmii_txc $port 8] \
    [port_bits o_gmii_txd $port 8] [port_bits o_gmii_tx_en $port 1] \
    [port_bits o_gmii_tx_er $port 1]]
  constrain_outputs $tx_outputs tx_clk_$port $period
}

# Core pins: registers, DMA, interrupt, reset and PHY link status
set core_inputs [get_ports [list i_core_rst_n i_phy_link_up* i_axil_* i_axi_*]]
constrain_inputs $core_inputs core_clk $core_period
constrain_outputs [get_ports [list o_axil_* o_axi_* o_irq]] core_clk $core_period
