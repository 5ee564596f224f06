# OpenROAD flow configuration for Flufftail-AMO on ASAP7

FL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FL_SYN_DIR := $(FL_ROOT)/syn

export PLATFORM = asap7
export DESIGN_NAME ?= fl_amo

# Sources
# Only the source files of the list are taken, so the list may also carry
# simulator options.
export VERILOG_FILES = $(addprefix $(FL_ROOT)/,$(filter %.sv %.v,$(shell cat $(FL_ROOT)/rtl/fl_amo_f.f)))
export VERILOG_DEFINES = -D FL_ASAP7_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(FL_SYN_DIR)/constraint.sdc

# Macros
# This is every macro the RAM wrappers can pick. A listed macro that the
# design does not instantiate costs nothing.
FL_MACROS = fakeregfile_64x64 \
            fakeram7_64x256 \
            fakeram7_128x64 \
            fakeram7_256x32 \
            fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(FL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FL_MACROS),$(LIB_DIR)/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macro libraries have a single corner, so both corners read the same ones.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders are mapped by the flow's own Kogge-Stone carry logic rather than the
# platform's full-adder cells.
export ADDER_MAP_FILE :=
