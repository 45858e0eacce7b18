# Slow-corner timing of a netlist linked from separately synthesized parts

foreach lib $::env(QAE_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(QAE_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(QAE_TOP)
read_sdc $::env(QAE_SDC)

source $::env(QAE_ROOT)/syn/synth_timing.tcl
