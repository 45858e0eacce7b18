# Full-size synthesis and timing of one engine instance
include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

export DESIGN_NICKNAME = qae_full
export VERILOG_DEFINES = -D QAE_SYNTH_MACROS

# Every module above the platform's keep size is mapped on its own. ABC's
# speed script ran for hours on the page decode lane and on the flattened
# engine, so the full size is mapped with the area script, which is a single
# delay-driven mapping with buffering and sizing.
export SYNTH_HIERARCHICAL = 1
export ABC_AREA ?= 1
export POST_SYNTH_TCL = $(QAE_ROOT)/syn/synth_timing.tcl
export QAE_TIMING_DIR ?= $(QAE_ROOT)/build/synth/$(SYNTH_TOP)
