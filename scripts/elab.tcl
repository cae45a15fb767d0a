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

# Unit resets. The reset port of every unit of nk_top must be reached
# through nothing but port connections from the output of a flop, so that
# every path from the chip pin ends at that flop.
set unit_resets {}
set drivers [dict create]
set block_type ""
set block_name ""
set block_ports [dict create]
set rtlil [open $out_dir/proc.il r]
while {[gets $rtlil line] >= 0} {
  set line [string trim $line]
  if {[regexp {^wire (?:width \d+ )?\\((?:g_\w+(?:\[\d+\])?\.)*u_\w+\.i_rst_n)$} $line -> name]
      && ![string match "*u_reset_*" $name]} {
    lappend unit_resets "\\$name"
  } elseif {[regexp {^cell (\S+) (\S+)$} $line -> type name]} {
    set block_type $type
    set block_name $name
    set block_ports [dict create]
  } elseif {$block_type ne "" && [regexp {^connect \\(\S+) (.+)$} $line -> port signal]} {
    dict set block_ports $port $signal
  } elseif {$block_type ne "" && $line eq "end"} {
    if {$block_type eq "\$buf" && [dict exists $block_ports Y]} {
      dict set drivers [dict get $block_ports Y] [list buffer [dict get $block_ports A]]
    } elseif {[regexp {^\$(a|al|s)?dff} $block_type] && [dict exists $block_ports Q]} {
      dict set drivers [dict get $block_ports Q] [list flop $block_name]
    } elseif {$block_type in {$and $logic_and} && [dict exists $block_ports Y]
              && [dict exists $block_ports A] && [dict exists $block_ports B]} {
      dict set drivers [dict get $block_ports Y] \
        [list gate [list [dict get $block_ports A] [dict get $block_ports B]]]
    }
    set block_type ""
  } elseif {$block_type eq "" && [regexp {^connect (\S+) (\S+)$} $line -> target source]} {
    dict set drivers $target [list buffer $source]
  }
}
close $rtlil

# Follows buffers and port connections back from a signal, to a flop or to
# the last signal reached
proc reset_source {drivers signal} {
  for {set step 0} {$step < 16 && [dict exists $drivers $signal]} {incr step} {
    lassign [dict get $drivers $signal] kind from
    if {$kind ne "buffer"} {
      return [list $kind $from]
    }
    set signal $from
  }
  return [list signal $signal]
}

set report [open $out_dir/resets.txt w]
set stages {}
set unstaged {}
foreach unit_reset [lsort $unit_resets] {
  lassign [reset_source $drivers $unit_reset] kind from
  set source "$from"
  if {$kind eq "flop"} {
    set source "flop $from"
  } elseif {$kind eq "gate"} {
    set source "gate of [lsort [lmap input $from {reset_source $drivers $input}]]"
  }
  if {[string match "flop *" $source]} {
    lappend stages [lindex $source 1]
  } else {
    lappend unstaged "$unit_reset from $source"
  }
  puts $report "$unit_reset <- $source"
}
close $report
if {[llength $unit_resets] == 0} {
  error "no unit reset found in nk_top, see $out_dir/resets.txt"
}
if {[llength $unstaged] > 0} {
  error "unit resets not taken from a flop, see $out_dir/resets.txt:\n[join $unstaged "\n"]"
}
set reset_units  [llength $unit_resets]
set reset_stages [llength [lsort -unique $stages]]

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
puts $summary "elab: nk_top $::env(ELAB_PARAMS): no latch, loop, undriven or multiply driven net,\
  $reset_units unit resets from $reset_stages flops"
close $summary
