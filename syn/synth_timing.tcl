# Worst paths of the synthesized netlist, run by the flow after synthesis

set report_dir $::env(QAE_TIMING_DIR)
file mkdir $report_dir

# The reset net is not buffered before placement, so its recovery and
# removal checks are left out and only data pins and outputs are timed.
# Filtering with -to on every register pin instead made the reports run for
# tens of minutes on the larger units.
set ::sta_recovery_removal_checks_enabled 0

# The mapped netlist has no buffering beyond ABC's, and the RAM macro pins
# load their nets heavily. OpenROAD repairs slew, load and fanout here by
# sizing and buffering, as the layout flow does before placement, and the
# repaired netlist is the one that is linked into its parent.
set mapped_slack ""
if { [info commands repair_design] != "" } {
  set mapped_slack [sta::worst_slack -max]
  repair_design
  write_verilog $report_dir/repaired.v
}

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report_dir/worst_paths.txt
report_checks -path_delay min -group_path_count 5 -digits 1 > $report_dir/hold_paths.txt

# One line per endpoint, with its start point, logic depth and slowest
# stage. A slow stage with a large load is a net that placement buffers.
proc qae_path_info { path_end } {
  set cells 0
  set slowest 0.0
  set slowest_pin ""
  set last ""
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr cells
      if { $last != "" && $arrival - $last > $slowest } {
        set slowest [expr { $arrival - $last }]
        set slowest_pin [get_full_name $pin]
      }
    }
    set last $arrival
  }
  return [list $cells $slowest $slowest_pin]
}

set limit [expr { [info exists ::env(QAE_TIMING_PATHS)] ? $::env(QAE_TIMING_PATHS) : 5000 }]
set ends [open $report_dir/worst_endpoints.tsv w]
puts $ends "slack\tstart\tend\tcells\tslowest stage\tat"
set worst_flop ""
foreach path_end [find_timing_paths -path_delay max -group_path_count $limit \
                    -endpoint_path_count 1 -sort_by_slack] {
  set slack [get_property $path_end slack]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  lassign [qae_path_info $path_end] cells slowest slowest_pin
  puts $ends [format "%.1f\t%s\t%s\t%d\t%.1f\t%s" $slack $start $end $cells $slowest $slowest_pin]
  if { $worst_flop == "" && ![get_property [get_property $path_end endpoint] is_port] } {
    set worst_flop $slack
  }
}
close $ends

# The summary is written last and renamed into place, so it is there only
# when every report above it belongs to this run
set summary [open $report_dir/summary.txt.part w]
if { $mapped_slack != "" } {
  puts $summary [format "worst slack as mapped %.1f" $mapped_slack]
}
puts $summary [format "worst slack %.1f" [sta::worst_slack -max]]
puts $summary [format "worst slack at a flop %.1f" $worst_flop]
puts $summary [format "tns %.1f" [sta::total_negative_slack -max]]
if { [info commands rsz::design_area] != "" } {
  puts $summary [format "area %.1f um2, %d instances" [expr { [rsz::design_area] * 1e12 }] \
    [llength [get_cells -hierarchical *]]]
}
close $summary
file rename -force $report_dir/summary.txt.part $report_dir/summary.txt
puts "timing reports in $report_dir"
