# One clock of 2,780 ps at the slow corner, times in ps
set clock_period 2780
set clock_port [get_ports clk_i]

create_clock -name core_clock -period $clock_period $clock_port

# Ports see a registered neighbour on the same clock
set inputs [delete_from_list [all_inputs] $clock_port]
set outputs [all_outputs]

# The neighbour's flops hang on the same clock tree as ours, so port delays are
# taken from the clock at one of our own flops. After clock tree synthesis that
# adds its insertion delay to both ends of a port path, and before it the clock
# is ideal and nothing changes. Delays from the clock port alone would ask the
# flow to buffer every input for hold by the whole insertion delay.
# A block without flops (the clock gates of qae_top_gates) has no such pin
# and takes its delays from the clock port, which is the same before clock
# tree synthesis.
set reference [lindex [all_registers -clock_pins] 0]
set reference_args [expr {$reference eq "" ? {} : [list -reference_pin $reference]}]

set_input_delay -clock core_clock {*}$reference_args -max [expr {0.30 * $clock_period}] $inputs
set_input_delay -clock core_clock {*}$reference_args -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock core_clock {*}$reference_args -max [expr {0.30 * $clock_period}] $outputs
set_output_delay -clock core_clock {*}$reference_args -min [expr {0.05 * $clock_period}] $outputs
