# ============================================================================
# sta.tcl : post-synthesis timing report for nk_top
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(NK_REPORT_DIR)
file mkdir $report_dir

# Resets are buffered by the flow at placement. Until then their fan-out
# delay means nothing, so reset ports are left out of this report only.
set_false_path -from [get_ports {i_core_rst_n i_rx_rst_n* i_tx_rst_n*}]

report_checks -path_delay max -group_path_count 20 -fields {slew cap fanout} \
  -format full_clock_expanded > $report_dir/worst_setup_paths.txt
report_checks -path_delay min -group_path_count 10 > $report_dir/worst_hold_paths.txt

# Worst slack of each path group, one group per capture clock
report_checks -path_delay max -group_path_count 1 -format slack_only \
  > $report_dir/clock_setup.txt
report_checks -path_delay min -group_path_count 1 -format slack_only \
  > $report_dir/clock_hold.txt

report_worst_slack -max -digits 1 > $report_dir/summary.txt
report_worst_slack -min -digits 1 >> $report_dir/summary.txt
report_tns -digits 1 >> $report_dir/summary.txt
report_design_area >> $report_dir/summary.txt
report_checks -path_delay max -group_path_count 1 -format slack_only >> $report_dir/summary.txt

