# Reduced-size layout of one engine instance
include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

export DESIGN_NICKNAME = qae_reduced
export VERILOG_DEFINES = -D QAE_SYNTH_MACROS -D QAE_REDUCED

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# Mapped with the area script like the full size, so a unit is placed from
# the same kind of netlist that make synth times
export ABC_AREA ?= 1

# Per-corner slack, cell counts and unrouted nets for syn/check_pnr.py
export POST_FINAL_REPORT_TCL = $(QAE_ROOT)/syn/pnr_report.tcl
