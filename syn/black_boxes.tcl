# ============================================================================
# black_boxes.tcl : turn sub-unit black boxes into pins of the rest
# ============================================================================

source [file join [file dirname [info script]] keep_copies.tcl]

# Each black box instance is removed, and the nets at its pins become pins
# of the top, named <instance>_<pin> with the instance name made a plain
# identifier
set top $::env(DESIGN_NAME)
foreach module $::env(SYNTH_BLACKBOXES) {
  if {[tee -q -s result.string select -count $top/t:$module] == 0} {
    error "black_boxes: no instance of $module in $top"
  }
  yosys rename -unescape $top/t:$module
  expose -evert -sep _ $top/t:$module
}

# ============================================================================
# Feed-through pins
# ============================================================================

# A pin of the rest that meets no logic of the rest, only other pins or a
# constant, is a wire between the chip's other units and the sub-units
# (for example the time and clock that reach every port of nk_sched). Such
# pins are dropped, so the rest is not sized by a pin count that is not its
# own.
yosys proc
opt_clean
set netlist [file join $::env(OBJECTS_DIR) black_boxes.il]
select $top
write_rtlil -selected $netlist
select -clear

# The first signal of a connect statement, then the names in a signal
proc split_signal {tokens} {
  set depth 0
  set index 0
  foreach token $tokens {
    incr index
    if {$token eq "\{"} {
      incr depth
    } elseif {$token eq "\}"} {
      incr depth -1
    }
    if {$depth == 0 && [string index [lindex $tokens $index] 0] ne "\["} {
      break
    }
  }
  return [list [lrange $tokens 0 [expr {$index - 1}]] [lrange $tokens $index end]]
}

proc signal_names {tokens} {
  set names {}
  foreach token $tokens {
    if {[string index $token 0] in {\\ $}} {
      lappend names $token
    }
  }
  return $names
}

set inputs {}
set outputs {}
set in_logic {}
set connects {}
set block ""
set file [open $netlist r]
while {[gets $file line] >= 0} {
  if {[regexp {^  (cell|process|memory) } $line -> kind]} {
    set block $kind
  } elseif {$block ne "" && [regexp {^  end} $line]} {
    set block ""
  } elseif {$block ne ""} {
    foreach name [regexp -all -inline {[\\$]\S+} $line] {
      dict set in_logic $name 1
    }
  } elseif {[regexp {^  wire .*\m(input|output) \d+ (\S+)$} $line -> direction name]} {
    lappend ${direction}s $name
  } elseif {[regexp {^  connect (.*)$} $line -> text]} {
    set tokens [regexp -all -inline {\{|\}|\[[0-9:]+\]|[^\s\{\}\[\]]+} $text]
    lassign [split_signal $tokens] left right
    lappend connects [list [signal_names $left] [signal_names $right]]
  }
}
close $file

set ports [concat $inputs $outputs]
set driven_by {}
set drives {}
foreach connect $connects {
  lassign $connect left right
  foreach name $left {
    dict lappend driven_by $name {*}$right
  }
  foreach name $right {
    dict lappend drives $name {*}$left
  }
}

# An output is dropped when only pins and constants drive it, and an input
# when nothing but dropped outputs take it
set dropped {}
foreach name $outputs {
  if {[dict exists $in_logic $name] || [dict exists $drives $name]} {
    continue
  }
  set sources [expr {[dict exists $driven_by $name] ? [dict get $driven_by $name] : {}}]
  if {[llength [lmap source $sources {expr {$source in $inputs ? [continue] : $source}}]] == 0} {
    lappend dropped $name
  }
}
foreach name $inputs {
  if {[dict exists $in_logic $name] || $name eq "\\i_clk"} {
    continue
  }
  set sinks [expr {[dict exists $drives $name] ? [dict get $drives $name] : {}}]
  if {[llength [lmap sink $sinks {expr {$sink in $dropped ? [continue] : $sink}}]] == 0} {
    lappend dropped $name
  }
}

foreach name $dropped {
  delete -port $top/w:[string range $name 1 end]
}
opt_clean
puts "black_boxes: [llength $dropped] of [llength $ports] pins of $top dropped as feed-throughs"
