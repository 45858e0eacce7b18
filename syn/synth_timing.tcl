# Worst paths of the synthesized netlist, run by the flow after synthesis

set report_dir $::env(QAE_TIMING_DIR)
file mkdir $report_dir

# The reset net is not buffered before placement, so its recovery and
# removal checks are left out and only data pins and outputs are timed.
# Filtering with -to on every register pin instead made the reports run for
# tens of minutes on the larger units.
set ::sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report_dir/worst_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $report_dir/hold_paths.txt

# One line per endpoint, with its start point and the logic depth
proc qae_cell_count { path_end } {
  set cells 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr cells
    }
  }
  return $cells
}

set limit [expr { [info exists ::env(QAE_TIMING_PATHS)] ? $::env(QAE_TIMING_PATHS) : 5000 }]
set ends [open $report_dir/worst_endpoints.tsv w]
puts $ends "slack\tstart\tend\tcells"
set worst_flop ""
foreach path_end [find_timing_paths -path_delay max -group_path_count $limit \
                    -endpoint_path_count 1 -sort_by_slack] {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $ends [format "%.1f\t%s\t%s\t%d" $slack $start $end [qae_cell_count $path_end]]
  if { $worst_flop == "" && ![get_property [get_property $path_end endpoint] is_port] } {
    set worst_flop $slack
  }
}
close $ends

set summary [open $report_dir/summary.txt w]
puts $summary [format "worst slack %.1f" [sta::worst_slack -max]]
puts $summary [format "worst slack at a flop %.1f" $worst_flop]
puts $summary [format "tns %.1f" [sta::total_negative_slack -max]]
if { [info commands rsz::design_area] != "" } {
  puts $summary [format "area %.1f um2, %d instances" [expr { [rsz::design_area] * 1e12 }] \
    [llength [get_cells -hierarchical *]]]
}
close $summary
puts "timing reports in $report_dir"
