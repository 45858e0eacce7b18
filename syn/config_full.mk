# Full-size synthesis and timing of one engine instance
include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

export DESIGN_NICKNAME = qae_full
export VERILOG_DEFINES = -D QAE_SYNTH_MACROS

# ABC did not finish mapping the flattened full size, so every module is
# mapped on its own. The largest modules (qae_hash_commit, qae_hash_rob) still
# take longest, and per-unit runs (SYNTH_TOP) give timing for the others.
export SYNTH_HIERARCHICAL = 1
export POST_SYNTH_TCL = $(QAE_ROOT)/syn/synth_timing.tcl
export QAE_TIMING_DIR ?= $(QAE_ROOT)/build/synth/$(SYNTH_TOP)
