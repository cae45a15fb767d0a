# ============================================================================
# elab.tcl : Yosys elaboration checks on the synthesis view
# ============================================================================

yosys -import

set out_dir $::env(ELAB_DIR)
set params  {}
foreach assignment $::env(ELAB_PARAMS) {
  lappend params -G $assignment
}

# Memory macros are black boxes taken from the platform libraries
foreach lib [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib] {
  read_liberty -lib $lib
}

set extra {}
if {[info exists ::env(ELAB_SLANG_ARGS)]} {
  set extra $::env(ELAB_SLANG_ARGS)
}

read_slang -D SYNTHESIS -f $::env(RTL_F) --top nk_top {*}$params {*}$extra
hierarchy -check -top nk_top
yosys proc
tee -q -o $out_dir/stat.txt stat

# Undriven variables, which the front end ties to all-x constants
write_rtlil $out_dir/proc.il
set undriven {}
set module ""
set cell_type ""
set source ""
set rtlil [open $out_dir/proc.il r]
while {[gets $rtlil line] >= 0} {
  set line [string trim $line]
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^cell (\S+)} $line -> type]} {
    set cell_type $type
    set source ""
  } elseif {$line eq "end"} {
    set cell_type ""
  } elseif {$cell_type eq "\$buf" && [regexp {^connect \\A .*?([0-9]+'x+)} $line -> value]} {
    set source $value
  } elseif {$source ne "" && [regexp {^connect \\Y (.+)$} $line -> target]} {
    lappend undriven "$module $target"
    set source ""
  }
}
close $rtlil
set report [open $out_dir/undriven.txt w]
puts $report [join $undriven "\n"]
close $report
if {[llength $undriven] > 0} {
  error "undriven nets, see $out_dir/undriven.txt:\n[join [lrange $undriven 0 19] "\n"]"
}

# Latches
select -set latches t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr t:\$_DLATCH* t:\$_SR_*
tee -o $out_dir/latches.txt select -list @latches
select -assert-none @latches

# Whole-design view for the net checks
flatten
opt_clean

# Combinational loops, listed explicitly before the generic check
tee -o $out_dir/loops.txt scc -all_cell_types
scc -select
select -assert-none %
select -clear

# Undriven and multiply driven nets, and loops again
tee -o $out_dir/check.txt check -assert

set summary [open $out_dir/summary.txt w]
puts $summary "elab: nk_top $::env(ELAB_PARAMS): no latch, loop, undriven or multiply driven net"
close $summary
