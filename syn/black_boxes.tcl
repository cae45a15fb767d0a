# ============================================================================
# black_boxes.tcl : turn sub-unit black boxes into pins of the rest
# ============================================================================

source [file join [file dirname [info script]] keep_copies.tcl]

# Each black box instance is removed, and the nets at its pins become pins
# of the top, named <instance>_<pin> with the instance name made a plain
# identifier. The laid-out sub-unit takes its own clock and reset from the
# chip's trees, so those two pins are dropped.
set top $::env(DESIGN_NAME)
foreach module $::env(SYNTH_BLACKBOXES) {
  if {[tee -q -s result.string select -count $top/t:$module] == 0} {
    error "black_boxes: no instance of $module in $top"
  }
  yosys rename -unescape $top/t:$module
  set boxes [tee -q -s result.string select -list $top/t:$module]
  expose -evert -sep _ $top/t:$module
  foreach box $boxes {
    set name [lindex [split $box /] 1]
    delete -port $top/w:${name}_i_clk $top/w:${name}_i_rst_n
  }
}
