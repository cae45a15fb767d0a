# ============================================================================
# gate_check_map.tcl : map the check top as the gate-level netlist is mapped
# ============================================================================

yosys -import

set lib_args {}
foreach lib $::env(GATE_LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell $::env(GATE_DONT_USE) {
  lappend dont_use -dont_use $cell
}

read_slang -D SYNTHESIS --ignore-assertions {*}$::env(GATE_CHECK_RTL) --top nk_gate_check_top
foreach lib $::env(GATE_LIB_FILES) {
  read_liberty -lib $lib
}
hierarchy -check -top nk_gate_check_top

# Generic passes, flops and logic
synth -flatten -top nk_gate_check_top -noabc
techmap -map $::env(FLOW_HOME)/platforms/asap7/yoSys/cells_latch_R.v
dfflibmap {*}$lib_args {*}$dont_use
opt
abc -script "+strash;dretime;map,{D}" {*}$lib_args {*}$dont_use -D 1667

# Clean-up and tie cells
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

write_verilog -nohex -nodec $::env(GATE_CHECK_NETLIST)
