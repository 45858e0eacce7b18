# Settings shared by the full and reduced layout configs
QAE_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SYNTH_TOP ?= qae_top
SYNTH_FLIST ?= rtl/qae.f

export PLATFORM = asap7
export DESIGN_NAME = $(SYNTH_TOP)
export VERILOG_FILES := $(shell cd $(QAE_ROOT) && python3 scripts/flist.py $(SYNTH_FLIST))
export VERILOG_INCLUDE_DIRS = $(QAE_ROOT)/rtl/include
export SDC_FILE = $(QAE_ROOT)/syn/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Slow corner for timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro shape the RAM wrappers can pick
QAE_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
             fakeram_64x22 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(QAE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(QAE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
