# The flow's synthesis script with the ABC script of QAE_ABC_SCRIPT

# The flow picks its ABC script in its preamble, so the choice is replaced as
# soon as the argument list is written.
proc qae_abc_script { name1 name2 op } {
  upvar #0 abc_args args
  set index [lsearch -exact $args -script]
  if { $index >= 0 } {
    lset args [expr { $index + 1 }] $::env(QAE_ABC_SCRIPT)
  }
}
trace add variable ::abc_args write qae_abc_script

source $::env(SCRIPTS_DIR)/synth.tcl
