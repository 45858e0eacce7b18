# Full-size synthesis and timing of one engine instance
include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

export DESIGN_NICKNAME = qae_full
export VERILOG_DEFINES = -D QAE_SYNTH_MACROS
export POST_SYNTH_TCL = $(QAE_ROOT)/syn/synth_timing.tcl
export QAE_TIMING_DIR = $(QAE_ROOT)/build/synth
