# One clock of 2,780 ps at the slow corner, times in ps
set clock_period 2780
set clock_port [get_ports clk_i]

create_clock -name core_clock -period $clock_period $clock_port

# Ports see a registered neighbour on the same clock
set inputs [delete_from_list [all_inputs] $clock_port]
set outputs [all_outputs]

set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $inputs
set_input_delay -clock core_clock -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] $outputs
set_output_delay -clock core_clock -min [expr {0.05 * $clock_period}] $outputs
