# Worst paths of the synthesized netlist, run by the flow after synthesis

set report_dir $::env(QAE_TIMING_DIR)
file mkdir $report_dir

# The reset net is not buffered before placement, so only data pins and
# outputs are timed here.
set endpoints [concat [all_registers -data_pins] [all_outputs]]

report_checks -path_delay max -to $endpoints -group_path_count 20 -fields {slew cap fanout} \
  -digits 1 > $report_dir/worst_paths.txt
report_checks -path_delay min -to $endpoints -group_path_count 5 -digits 1 \
  > $report_dir/hold_paths.txt

# One line per endpoint, enough to list the worst paths of every module
report_checks -path_delay max -to $endpoints -group_path_count 2000 -endpoint_path_count 1 \
  -format end -digits 1 > $report_dir/worst_endpoints.txt
report_worst_slack -max -digits 1 > $report_dir/summary.txt
report_tns -digits 1 >> $report_dir/summary.txt
report_design_area >> $report_dir/summary.txt
puts "timing reports in $report_dir"
