# ============================================================================
# gate_map.tcl : ASAP7 cell mapping of the reduced top
# ============================================================================

yosys -import

set lib_args  {}
foreach lib $::env(GATE_LIB_FILES) {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach cell $::env(GATE_DONT_USE) {
  lappend dont_use -dont_use $cell
}

read_rtlil $::env(GATE_GENERIC)
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(GATE_LIB_FILES)
hierarchy -check -top nk_top

# The flow's area script ran out of memory on the flat top (ABC alone took
# 9.8 GB), so one mapping pass without choices is used instead.
set constraint [open $::env(GATE_DIR)/abc.constr w]
puts $constraint "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraint "set_load 3.898"
close $constraint
abc -script "+strash;dretime;map,{D}" {*}$lib_args {*}$dont_use -constr $::env(GATE_DIR)/abc.constr -D $::env(GATE_CLOCK_PS)

# Clean-up and tie cells of the flow
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

tee -o $::env(GATE_DIR)/synth_check.txt check
tee -o $::env(GATE_DIR)/synth_stat.txt stat {*}$lib_args
check -assert -mapped

write_verilog -nohex -nodec $::env(GATE_NETLIST)
