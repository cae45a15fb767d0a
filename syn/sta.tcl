# ============================================================================
# sta.tcl : post-synthesis timing report for nk_top
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(NK_REPORT_DIR)
file mkdir $report_dir

# ============================================================================
# Detailed paths
# ============================================================================

report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} \
  -format full_clock_expanded > $report_dir/worst_setup_paths.txt
report_checks -path_delay min -group_path_count 10 > $report_dir/worst_hold_paths.txt

# Worst slack of each path group, one group per capture clock
report_checks -path_delay max -group_path_count 1 -format slack_only \
  > $report_dir/clock_setup.txt
report_checks -path_delay min -group_path_count 1 -format slack_only \
  > $report_dir/clock_hold.txt

# ============================================================================
# Time base adder
# ============================================================================

# Both halves of the two-stage adder, with the registered carry between them
set time_cells [get_cells -quiet -hierarchical {*time_low_r* *time_carry_r* *time_high_r*}]
if {[llength $time_cells] == 0 && $::env(DESIGN_NAME) eq "nk_top"} {
  puts "sta: no time base adder registers found"
  exit 1
}
if {[llength $time_cells] > 0} {
  report_checks -path_delay max -from $time_cells -to $time_cells -fields {slew cap fanout} \
    > $report_dir/time_adder_path.txt
}

# ============================================================================
# Core reset
# ============================================================================

# The chip pin clears one stage flop per unit in nk_top, and each stage flop
# feeds the synchronous reset of its unit. The path into a stage flop is its
# recovery and removal check. A unit alone takes its reset at i_rst_n, a pin
# between units.
set reset_stages {}
foreach cell [get_cells -quiet -hierarchical {*u_reset_*}] {
  if {[string match DFF* [get_property $cell ref_name]]} {
    lappend reset_stages $cell
  }
}
if {[llength $reset_stages] == 0 && $::env(DESIGN_NAME) eq "nk_top"} {
  puts "sta: no core reset stage flops found"
  exit 1
}
set reset_reports {}
if {[llength $reset_stages] > 0} {
  lappend reset_reports [list "From i_core_rst_n to the stage flops" \
    [list -from [get_ports i_core_rst_n] -to $reset_stages]]
  lappend reset_reports [list "From the stage flops into units and pins" \
    [list -from $reset_stages]]
  set pin_stage {}
  foreach cell $reset_stages {
    if {[string match *u_reset_pins* [get_full_name $cell]]} {
      lappend pin_stage $cell
    }
  }
  lappend reset_reports [list "From the handshake stage to the pins" \
    [list -from $pin_stage -to [all_outputs]]]
} elseif {[llength [get_ports -quiet i_rst_n]] > 0} {
  lappend reset_reports [list "From i_rst_n into the unit" [list -from [get_ports i_rst_n]]]
}
set reset_file [open $report_dir/reset_paths.txt w]
close $reset_file
foreach report $reset_reports {
  lassign $report title selection
  set reset_file [open $report_dir/reset_paths.txt a]
  puts $reset_file "\n$title"
  close $reset_file
  report_checks -path_delay max {*}$selection -fields {slew cap fanout} \
    >> $report_dir/reset_paths.txt
  report_checks -path_delay min {*}$selection >> $report_dir/reset_paths.txt
}

# ============================================================================
# Host descriptor rings
# ============================================================================

# Paths from the read pointers of the descriptor FIFOs, which feed the host
# port's pick and pop logic, and paths into the FIFO and in-flight counts
set ring_pointers [get_cells -quiet -hierarchical {*g_ring*u_fifo.g_flop.rd_ptr_r*}]
set ring_counts   [get_cells -quiet -hierarchical {*g_ring*u_fifo.o_count* *inflight_r*}]
set black_boxes [expr {[info exists ::env(SYNTH_BLACKBOXES)] ? $::env(SYNTH_BLACKBOXES) : {}}]
set ring_owners {nk_top nk_hostport nk_host_desc}
if {([llength $ring_pointers] == 0 || [llength $ring_counts] == 0)
    && $::env(DESIGN_NAME) in $ring_owners && "nk_host_desc" ni $black_boxes} {
  puts "sta: no descriptor ring FIFO registers found"
  exit 1
}
if {[llength $ring_pointers] > 0} {
  report_checks -path_delay max -from $ring_pointers -fields {slew cap fanout} \
    > $report_dir/ring_pointer_path.txt
  report_checks -path_delay max -to $ring_counts -fields {slew cap fanout} \
    > $report_dir/ring_count_path.txt
}

# ============================================================================
# Summary
# ============================================================================

set cells 0
set flops 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isSequential]} {
    incr flops
  }
}

set summary [open $report_dir/summary.txt w]
puts $summary "Cells                 $cells"
puts $summary "Sequential cells      $flops"
puts $summary "Memory macros         $macros"
close $summary

report_design_area >> $report_dir/summary.txt

set summary [open $report_dir/summary.txt a]
puts $summary "\nWorst setup slack per clock (ps)"
close $summary
report_checks -path_delay max -group_path_count 1 -format slack_only >> $report_dir/summary.txt

set summary [open $report_dir/summary.txt a]
puts $summary "\nWorst hold slack per clock (ps)"
close $summary
report_checks -path_delay min -group_path_count 1 -format slack_only >> $report_dir/summary.txt

set summary [open $report_dir/summary.txt a]
puts $summary "\nWorst ten core_clk setup endpoints"
close $summary
report_checks -path_delay max -path_group core_clk -group_path_count 10 -format summary \
  >> $report_dir/summary.txt

if {[llength $time_cells] > 0} {
  set summary [open $report_dir/summary.txt a]
  puts $summary "\nTime base adder, worst setup path"
  close $summary
  report_checks -path_delay max -from $time_cells -to $time_cells -format summary \
    >> $report_dir/summary.txt

  set adder_path [lindex [find_timing_paths -path_delay max -from $time_cells -to $time_cells] 0]
  set summary [open $report_dir/summary.txt a]
  puts $summary [format "Time base adder setup slack (ps) %.1f" [get_property $adder_path slack]]
  close $summary
}

if {[llength $ring_pointers] > 0} {
  # Each search frees the paths of the one before, so the slack is read at once
  set pointer_path  [lindex [find_timing_paths -path_delay max -from $ring_pointers] 0]
  set pointer_slack [get_property $pointer_path slack]
  set count_path    [lindex [find_timing_paths -path_delay max -to $ring_counts] 0]
  set count_slack   [get_property $count_path slack]
  set summary [open $report_dir/summary.txt a]
  puts $summary "\nHost descriptor rings, worst setup slack (ps)"
  puts $summary [format "From the FIFO read pointers          %8.2f" $pointer_slack]
  puts $summary [format "Into the FIFO and in-flight counts   %8.2f" $count_slack]
  close $summary
}

if {[llength $reset_reports] > 0} {
  set summary [open $report_dir/summary.txt a]
  puts $summary "\nCore reset, worst slack (ps)                    max      min"
  close $summary
  # One path comes back per path group, so the worst is taken over them
  foreach report $reset_reports {
    lassign $report title selection
    set setup_paths [find_timing_paths -path_delay max {*}$selection]
    if {[llength $setup_paths] == 0} {
      puts "sta: no timed path [string tolower $title]"
      exit 1
    }
    set setup_slack [tcl::mathfunc::min {*}[lmap path $setup_paths {get_property $path slack}]]
    set hold_paths [find_timing_paths -path_delay min {*}$selection]
    set hold_slack [tcl::mathfunc::min {*}[lmap path $hold_paths {get_property $path slack}]]
    set summary [open $report_dir/summary.txt a]
    puts $summary [format "%-42s %8.2f %8.2f" $title $setup_slack $hold_slack]
    close $summary
  }
}

# Timed paths from the core reset pin to a chip output
set core_reset_pin [get_ports -quiet i_core_rst_n]
if {[llength $core_reset_pin] > 0} {
  set pin_outputs [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -from $core_reset_pin -to [all_outputs]]
  set summary [open $report_dir/summary.txt a]
  puts $summary [format "Timed paths from i_core_rst_n to chip outputs %d" [llength $pin_outputs]]
  close $summary
  report_checks -path_delay max -group_path_count 20 -from $core_reset_pin -to [all_outputs] \
    >> $report_dir/reset_paths.txt
}

report_tns -digits 1 >> $report_dir/summary.txt

# ============================================================================
# Failing endpoints by clock and unit
# ============================================================================

# A unit is the instance path up to its first u_ level, with the port or
# ring index kept, for example g_port[2].u_egress
proc unit_of {pin_name} {
  set path [lindex [split $pin_name "/"] 0]
  set unit {}
  foreach level [split $path "."] {
    lappend unit $level
    if {[string match "u_*" $level]} {
      break
    }
  }
  return [join $unit "."]
}

set failing [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0]
set clock_count [dict create]
set unit_count [dict create]
set unit_worst [dict create]
foreach path $failing {
  set slack [get_property $path slack]
  set clock [get_name [get_property $path endpoint_clock]]
  set unit "$clock [unit_of [get_full_name [get_property $path endpoint]]]"
  dict incr clock_count $clock
  dict incr unit_count $unit
  if {![dict exists $unit_worst $unit] || $slack < [dict get $unit_worst $unit]} {
    dict set unit_worst $unit $slack
  }
}

set summary [open $report_dir/summary.txt a]
puts $summary "\nFailing setup endpoints per clock"
puts $summary [format "%-24s %10s" Clock Endpoints]
puts $summary [string repeat "-" 35]
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach clock [lsort $clock_names] {
  set count [expr {[dict exists $clock_count $clock] ? [dict get $clock_count $clock] : 0}]
  puts $summary [format "%-24s %10d" $clock $count]
}
puts $summary "\nFailing setup endpoints per unit"
puts $summary [format "%-12s %-40s %10s %12s" Clock Unit Endpoints "Worst (ps)"]
puts $summary [string repeat "-" 77]
foreach unit [lsort [dict keys $unit_count]] {
  puts $summary [format "%-12s %-40s %10d %12.2f" [lindex $unit 0] [lindex $unit 1] \
    [dict get $unit_count $unit] [dict get $unit_worst $unit]]
}
puts $summary "Failing setup endpoints in all [llength $failing]"
close $summary
