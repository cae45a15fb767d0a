# ============================================================================
# pnr_report.tcl : routed design figures at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_dir $::env(NK_REPORT_DIR)
file mkdir $report_dir

# Extracted parasitics from the last flow step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "pnr_report: no extracted parasitics $spef"
  exit 1
}
set_propagated_clock [all_clocks]
read_spef $spef

# ============================================================================
# Cells and routing
# ============================================================================

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}

# A signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ============================================================================
# Worst slack per corner
# ============================================================================

proc worst_slack {corner path_delay} {
  set paths [find_timing_paths -path_delay $path_delay -scenes $corner -group_path_count 1 \
    -sort_by_slack]
  if {[llength $paths] == 0} {
    puts "pnr_report: no $path_delay paths at corner $corner"
    exit 1
  }
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return $worst
}

set summary [open $report_dir/pnr_summary.txt w]
puts $summary [format "%-22s %s" design $::env(DESIGN_NICKNAME)]
puts $summary [format "%-22s %d" cells $cells]
puts $summary [format "%-22s %d" macros $macros]
puts $summary [format "%-22s %d" signal_nets $nets]
puts $summary [format "%-22s %d" unrouted_nets $unrouted]
foreach corner $::env(CORNERS) {
  puts $summary [format "%-22s %.1f" "setup_slack_$corner" [worst_slack $corner max]]
  puts $summary [format "%-22s %.1f" "hold_slack_$corner" [worst_slack $corner min]]
}
close $summary

# Worst paths for reading
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -group_path_count 5 -fields {slew cap fanout} \
    > $report_dir/setup_paths_$corner.txt
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    > $report_dir/hold_paths_$corner.txt
}
check_setup -verbose > $report_dir/check_setup.txt
