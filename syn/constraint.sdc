# ============================================================================
# constraint.sdc : clocks, port delays and crossings
# ============================================================================

# ASAP7 time unit is the picosecond. The flow reads the first period below.
set clk_period   1666.7
set core_period  $clk_period
set xgmii_period 6400.0
set gmii_period  8000.0

# Ports 6 and 7 are GMII in the default build
set gmii_ports {6 7}
set num_ports  8

# Port delays as fractions of the clock period. Pins of the chip leave 40
# percent to the device outside.
set input_max_pct  0.40
set input_min_pct  0.05
set output_max_pct 0.40
set output_min_pct 0.05

# A pin between two units is split at half the period, so that the output
# delay of one side and the input delay of the other add up to the period
set unit_max_pct  0.50
set reset_max_pct 0.25

# A reference pin, when given, times the ports from the clock at that pin
proc constrain_inputs {ports clock period {reference {}} {max_pct {}}} {
  global input_max_pct input_min_pct
  if {$max_pct eq {}} {
    set max_pct $input_max_pct
  }
  set options [list -clock $clock]
  if {$reference ne {}} {
    lappend options -reference_pin $reference
  }
  set_input_delay -max [expr {$period * $max_pct}] {*}$options $ports
  set_input_delay -min [expr {$period * $input_min_pct}] {*}$options $ports
}

proc constrain_outputs {ports clock period {reference {}} {max_pct {}}} {
  global output_max_pct output_min_pct
  if {$max_pct eq {}} {
    set max_pct $output_max_pct
  }
  set options [list -clock $clock]
  if {$reference ne {}} {
    lappend options -reference_pin $reference
  }
  set_output_delay -max [expr {$period * $max_pct}] {*}$options $ports
  set_output_delay -min [expr {$period * $output_min_pct}] {*}$options $ports
}

# Packed port arrays are flattened in the netlist, so lanes are picked by bit
proc port_bits {name port width} {
  set bits {}
  for {set bit [expr {$port * $width}]} {$bit < ($port + 1) * $width} {incr bit} {
    lappend bits "$name\[$bit\]"
  }
  return [get_ports $bits]
}

# ============================================================================
# Whole chip
# ============================================================================

if {[llength [get_ports -quiet i_core_clk]] > 0} {
  create_clock -name core_clk -period $core_period [get_ports i_core_clk]

  for {set port 0} {$port < $num_ports} {incr port} {
    if {[lsearch $gmii_ports $port] >= 0} {
      set period $gmii_period
    } else {
      set period $xgmii_period
    }
    create_clock -name rx_clk_$port -period $period [get_ports "i_rx_clk[$port]"]
    create_clock -name tx_clk_$port -period $period [get_ports "i_tx_clk[$port]"]
  }

  # Per-port PHY pins
  for {set port 0} {$port < $num_ports} {incr port} {
    set period [get_property [get_clocks rx_clk_$port] period]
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
  constrain_inputs [get_ports [list i_core_rst_n i_phy_link_up* i_axil_* i_axi_*]] \
    core_clk $core_period
  constrain_outputs [get_ports [list o_axil_* o_axi_* o_irq]] core_clk $core_period

# ============================================================================
# One unit alone
# ============================================================================

} else {
  create_clock -name core_clk -period $core_period [get_ports i_clk]
  set phy_inputs  {}
  set phy_outputs {}

  # nk_mac brings its own port clocks, XGMII or GMII by build
  if {[llength [get_ports -quiet i_rx_clk]] > 0} {
    if {[info exists ::env(NK_PORT_GMII)] && $::env(NK_PORT_GMII)} {
      set period $gmii_period
    } else {
      set period $xgmii_period
    }
    create_clock -name rx_clk -period $period [get_ports i_rx_clk]
    create_clock -name tx_clk -period $period [get_ports i_tx_clk]

    set phy_inputs [get_ports {i_rx_rst_n i_xgmii_rx* i_gmii_rx*}]
    set phy_outputs [get_ports {o_xgmii_tx* o_gmii_tx*}]
    constrain_inputs $phy_inputs rx_clk $period
    constrain_inputs [get_ports i_tx_rst_n] tx_clk $period
    constrain_outputs $phy_outputs tx_clk $period
    set phy_inputs [concat $phy_inputs [get_ports {i_rx_clk i_tx_clk i_tx_rst_n}]]
  }

  # Pins of the chip itself keep the ideal edge of the whole-chip part,
  # because the device outside is timed from the clock at the chip pin
  set chip_inputs {}
  set chip_outputs {}
  if {[info exists ::env(NK_UNIT_CHIP_PINS)] && [string trim $::env(NK_UNIT_CHIP_PINS)] ne {}} {
    foreach port [get_ports -quiet $::env(NK_UNIT_CHIP_PINS)] {
      if {[get_property $port direction] eq "input"} {
        lappend chip_inputs $port
      } else {
        lappend chip_outputs $port
      }
    }
  }
  if {[llength $chip_inputs] > 0} {
    constrain_inputs $chip_inputs core_clk $core_period
  }
  if {[llength $chip_outputs] > 0} {
    constrain_outputs $chip_outputs core_clk $core_period
  }

  # Every other pin of a unit meets core logic of its neighbour
  set core_inputs [delete_from_list [all_inputs] \
    [concat [get_ports i_clk] $phy_inputs $chip_inputs]]
  set core_outputs [delete_from_list [all_outputs] [concat $phy_outputs $chip_outputs]]

  # The neighbour's flops hang on the same core clock tree as this unit's,
  # so its launch and capture are timed from the clock pin of one flop of
  # this unit, chosen by name. From the ideal edge at i_clk, every input that
  # meets a flop or macro directly fails hold by the whole insertion delay
  # once the tree is built (-209 ps on nk_mac), and every input's setup gains
  # it. Before the tree is built the pin sees the ideal edge.
  set core_flops {}
  foreach pin [all_registers -clock core_clk -edge_triggered -clock_pins] {
    if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend core_flops [list [get_full_name $pin] $pin]
    }
  }
  set neighbour_clock {}
  if {[llength $core_flops] > 0} {
    set neighbour_clock [lindex [lsort -index 0 $core_flops] 0 1]
  }
  constrain_inputs $core_inputs core_clk $core_period $neighbour_clock $unit_max_pct
  constrain_outputs $core_outputs core_clk $core_period $neighbour_clock $unit_max_pct

  # The core reset of a unit comes straight from its own stage flop in
  # nk_top, placed beside the unit, so only that flop and a short wire lie
  # before the pin. A quarter of the period covers them.
  set unit_reset [get_ports -quiet i_rst_n]
  if {[llength $unit_reset] > 0} {
    constrain_inputs $unit_reset core_clk $core_period $neighbour_clock $reset_max_pct
  }
}

# ============================================================================
# Clock crossings
# ============================================================================

# The clocks have no phase relation, so a crossing's setup check against the
# nearest pair of edges means nothing, and is replaced by a bound on the
# path's own delay. Every crossing ends in a two-flop synchronizer, or is a
# FIFO word that is read at least two read edges after it was written, so
# the bound needs only to keep the bits of a Gray pointer, a toggle or a word
# within the shorter of the two periods of each other.
set crossing_clocks [all_clocks]
foreach from_clock $crossing_clocks {
  foreach to_clock $crossing_clocks {
    if {[get_name $from_clock] eq [get_name $to_clock]} {
      continue
    }
    set bound [expr {min([get_property $from_clock period], [get_property $to_clock period])}]
    set_max_delay -ignore_clock_latency -from $from_clock -to $to_clock $bound
  }
}

# A hold check between unrelated clocks means nothing either. The first
# synchronizer flop may go metastable, and the second one resolves it.
foreach from_clock $crossing_clocks {
  foreach to_clock $crossing_clocks {
    if {[get_name $from_clock] ne [get_name $to_clock]} {
      set_false_path -hold -from $from_clock -to $to_clock
    }
  }
}

# The FIFO words of 1,024 bits or more are held in register-file macros, so
# no timed path runs from the written word to the reader. The reader may take
# a word once its pointer has passed two read flops. The write pointer must
# therefore reach the first of them within one read period of the write, and
# the bound is made that of the shortest period, which also covers the read
# pointer on its way back. It is set on the synchronizer flops alone, because
# synthesis may merge the top bit of a Gray pointer into the binary one.
set pointer_sync [get_cells -hierarchical -quiet {*wr_gray_meta_r* *rd_gray_meta_r*}]
if {[llength $pointer_sync] > 0} {
  set pointer_bound [expr {min($core_period, $xgmii_period, $gmii_period)}]
  set_max_delay -ignore_clock_latency -to $pointer_sync $pointer_bound
}

# ============================================================================
# Reset synchronizers and core reset stages
# ============================================================================

# The flops of the core reset stages in nk_top. The pin clears each of them
# at once and each releases its unit at the first core edge at which the pin
# is high. The pin is an input of the core clock, so the recovery and
# removal checks of these flops' clear pins are timed from it. The timer
# follows no path through a clear pin (OpenSTA's
# sta_preset_clear_arcs_enabled is 0), so the fall of the pin reaches the
# units and the handshake pins untimed. None of it needs timing, because the
# pin stays low across two core edges and the stage outputs are steady by the
# second.
set stage_clears {}
foreach pin [all_registers -async_pins] {
  if {[string match *u_reset_* [get_full_name [get_cells -of_objects $pin]]]} {
    lappend stage_clears $pin
  }
}

# The other asynchronous clear pins that a reset port reaches belong to the
# flops of nk_reset_sync, in its own and in other clock domains. Their
# release is resampled by two local flops, so the recovery and removal checks
# from the port are cut. The synchronous uses of the same ports keep their
# port delays.
set reset_ports [get_ports -quiet {i_core_rst_n i_rx_rst_n* i_tx_rst_n* i_rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports \
    -to [delete_from_list [all_registers -async_pins] $stage_clears]
}

# A port reset also reaches the core side of each crossing of its port, as
# the D pin of a two-flop synchronizer of the core clock (u_free_rst_sync).
# Its first flop may go metastable, and the core sees the reset at one of
# two core edges, as sections 12.2 and 12.3 of the Interface Specification
# allow. The crossing bound would count the port delay of the PHY reset
# against it.
set port_resets [get_ports -quiet {i_rx_rst_n* i_tx_rst_n*}]
set free_reset_syncs [get_cells -hierarchical -quiet {*u_free_rst_sync*meta_r*}]
if {[llength $port_resets] > 0 && [llength $free_reset_syncs] > 0} {
  set_false_path -from $port_resets -to $free_reset_syncs
}
