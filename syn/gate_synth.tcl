# ============================================================================
# gate_synth.tcl : flat generic synthesis of the reduced top
# ============================================================================

yosys -import

set flow_home $::env(FLOW_HOME)
set lib_args  {}
foreach lib $::env(GATE_LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell $::env(GATE_DONT_USE) {
  lappend dont_use -dont_use $cell
}

# Front end of the flow, with its register copies kept
read_rtlil $::env(GATE_CANONICAL)
hierarchy -check -top nk_top

# Coarse and fine passes of the flow's flat synthesis
set synth_args [list -noabc -extra-map $flow_home/platforms/common/lcu_kogge_stone.v]
synth -flatten -run :fine {*}$synth_args
synth -top nk_top -run fine: {*}$synth_args

chformal -remove
delete t:\$print
opt -purge

# Flops and latches of the platform
techmap -map $flow_home/platforms/asap7/yoSys/cells_latch_R.v
dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero

# Checkpoint before ABC, which gate_map.tcl starts from
write_rtlil $::env(GATE_GENERIC)
