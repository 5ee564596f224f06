# OpenROAD flow configuration for Flufftail-AMO on ASAP7

FL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FL_SYN_DIR := $(FL_ROOT)/syn

export PLATFORM = asap7
export DESIGN_NAME ?= fl_amo

# Layout runs
# make pnr names one run at a time in FL_RUN, as
# run:top:sizes:utilization[:variant]. A reduced run builds its top with
# FL_REDUCED_SIZES. Each run keeps its own results folder through
# FLOW_VARIANT.
ifneq ($(FL_RUN),)
FL_RUN_FIELDS := $(subst :, ,$(FL_RUN))
export DESIGN_NAME = $(word 2,$(FL_RUN_FIELDS))
export FLOW_VARIANT = $(word 1,$(FL_RUN_FIELDS))
export CORE_UTILIZATION = $(word 4,$(FL_RUN_FIELDS))
SYN_VARIANT = $(or $(word 5,$(FL_RUN_FIELDS)),F)
export FL_SIZES = $(word 3,$(FL_RUN_FIELDS))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 20

export MACRO_PLACEMENT_TCL = $(FL_SYN_DIR)/pnr_macros.tcl

# The write-back stage has 7,901 ports, far more than fit two tracks apart
# around a core sized for its cells. Its pins go one track apart, and its run
# asks for a low utilization to give them room.
ifeq ($(DESIGN_NAME),fl_lb_wb)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# In the first FP datapath run a control input reached all eight lane
# blocks from one input buffer and ended 11.6 ps over the slew limit after
# routing, so the repairs of this run aim 20% below the limit. Each lane now
# has its own copy of the control.
ifeq ($(DESIGN_NAME),fl_fp_datapath)
export SLEW_MARGIN = 20
export PRE_CTS_TCL = $(FL_SYN_DIR)/pnr_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(FL_SYN_DIR)/pnr_hold_buffers.tcl
endif
# The line buffer places blocks and RAM macros together. CTS would put both
# kinds in one macro tree and match only its mean latency to the flop tree,
# so the blocks' own clock latency stays nearly unoffset and the RAM clocks,
# on the long wires of that tree, come late at the fast corner. That matches
# the accumulate manager's one run with its RAMs beside the slot block, which
# missed setup from that block and hold at the partial RAMs after global
# routing. pnr_cts.tcl puts the RAMs among the flops while CTS runs. The
# manager now has its RAMs inside the datapath block.
# The accumulate datapath's 32 RAM macros have their 208 pins on the M4 of
# one edge and block M1 to M4. Its first run, at 25% with four rows 10 um
# apart, was still removing overflow in global routing after two hours, most
# of it horizontal and in the lower rows, where cells sat in the channels
# between macros. It now runs at 20% with three rows 45 um apart, and the
# rows of cells stop 5.5 um short of each macro's sides, so that the 10 um
# channels between macros keep no cells and carry only the pins' nets up and
# down to the gaps between the rows.
ifeq ($(DESIGN_NAME),fl_acc_datapath)
export FL_MACRO_ROW_GAP = 45
export MACRO_ROWS_HALO_X = 5.5
export PRE_GLOBAL_ROUTE_TCL = $(FL_SYN_DIR)/pnr_fastroute.tcl
endif
ifeq ($(DESIGN_NAME),fl_line_buffer)
export PRE_CTS_TCL = $(FL_SYN_DIR)/pnr_cts.tcl
endif

# Blocks
# A run may place the abstracts of other runs as macros. It names them in a
# sixth field joined by "+", and make pnr passes their full descriptions in
# FL_BLOCK_RUNS. A run that serves as a block gets FL_AS_BLOCK from make pnr
# and routes no higher than M5, with its power grid brought out on M5, so
# that the M6 straps of the parent can cross it and connect. Its RAM macros
# meet those M5 straps.
fl_block_top = $(word 2,$(subst :, ,$(1)))
fl_block_dir = $(WORK_HOME)/results/$(PLATFORM)/$(call fl_block_top,$(1))/$(word 1,$(subst :, ,$(1)))
FL_BLOCK_CELLS = $(foreach run,$(FL_BLOCK_RUNS),$(call fl_block_top,$(run)))
FL_BLOCK_LEFS = $(foreach run,$(FL_BLOCK_RUNS),$(call fl_block_dir,$(run))/$(call fl_block_top,$(run)).lef)
FL_BLOCK_WC_LIBS = $(foreach run,$(FL_BLOCK_RUNS),$(call fl_block_dir,$(run))/$(call fl_block_top,$(run))_WC.lib)
FL_BLOCK_BC_LIBS = $(foreach run,$(FL_BLOCK_RUNS),$(call fl_block_dir,$(run))/$(call fl_block_top,$(run))_BC.lib)
ifneq ($(FL_BLOCK_RUNS),)
export FL_BLOCK_CELLS
export SYNTH_BLACKBOXES = $(FL_BLOCK_CELLS)
export SYNTH_CANONICALIZE_TCL = $(FL_SYN_DIR)/synth_blocks.tcl
export ADDITIONAL_GDS = $(foreach run,$(FL_BLOCK_RUNS),$(call fl_block_dir,$(run))/6_final.gds)
export PDN_TCL = $(FL_SYN_DIR)/pnr_pdn.tcl
endif
ifeq ($(FL_AS_BLOCK),1)
export PDN_TCL = $(FL_SYN_DIR)/pnr_block_pdn.tcl
export MAX_ROUTING_LAYER = M5
endif
endif

# Sizes
# A layout run takes the sizes of its third field, and make synth takes
# SYN_SIZES. The constraints take the port budgets of these sizes.
ifeq ($(FL_RUN),)
export FL_SIZES = $(or $(SYN_SIZES),full)
endif
FL_SIZE_DEFINES = $(if $(filter reduced,$(FL_SIZES)),-D FL_REDUCED_SIZES)

# Variant
# Variant I is the same source with HAS_FP cleared, which drops the FP lanes
# and the accumulate-line manager.
SYN_VARIANT ?= F
ifeq ($(SYN_VARIANT),I)
FL_FILE_LIST = $(FL_ROOT)/rtl/fl_amo_i.f
export VERILOG_TOP_PARAMS = HAS_FP 0
else
FL_FILE_LIST = $(FL_ROOT)/rtl/fl_amo_f.f
endif

# Sources
# Only the source files of the list are taken, so the list may also carry
# simulator options. The file of a block is left out, so that slang takes the
# block's liberty model. A blackbox that slang makes of the RTL module carries
# every localparam and genvar as a parameter, which the model does not have,
# and synthesis then stops.
export VERILOG_FILES = $(addprefix $(FL_ROOT)/,$(filter %.sv %.v,$(shell cat $(FL_FILE_LIST))))
export VERILOG_DEFINES = -D FL_ASAP7_MACROS $(FL_SIZE_DEFINES)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SDC_FILE = $(FL_SYN_DIR)/constraint.sdc
export FL_PORT_BUDGETS = $(FL_SYN_DIR)/port_budgets_$(FL_SIZES).txt

# Unit boundaries
# The units under the top keep their boundaries, so the size of each can be
# read from the netlist. The tracker parts and the 32 FP slices are kept as
# well, because ABC takes far longer on one large module than on its pieces.
# The tops of the layout runs inside units are kept too, so that the port
# budgets (syn/port_budgets.tcl) find their ports.
# slang names every module after its instance path, and make needs the dollar
# doubled. Constants still cross the boundaries (SYNTH_OPT_HIER), which
# matters for variant I.
FL_FP_SLICES = $(foreach lane,0 1 2 3 4 5 6 7,$(foreach slice,0 1 2 3,g_lane[$(lane)].u_lane.g_slice[$(slice)]))
FL_KEEP = fl_fabric_ingress$$fl_amo.u_ingress \
          fl_tracker$$fl_amo.u_tracker \
          fl_trk_search$$fl_amo.u_tracker.u_search \
          fl_trk_pick$$fl_amo.u_tracker.u_pick \
          fl_trk_acquire$$fl_amo.u_tracker.u_acquire \
          fl_home_if$$fl_amo.u_home_if \
          fl_line_buffer$$fl_amo.u_line_buffer \
          fl_int_alu$$fl_amo.u_line_buffer.u_int_alu \
          fl_barrier$$fl_amo.u_barrier \
          fl_monitor$$fl_amo.u_monitor \
          fl_egress$$fl_amo.u_egress \
          fl_csr$$fl_amo.u_csr \
          fl_ingress_retry$$fl_amo.u_ingress.u_retry \
          fl_ingress_decode$$fl_amo.u_ingress.u_decode \
          fl_ingress_beat_buffer$$fl_amo.u_ingress.u_beat_buffer \
          fl_lb_wb$$fl_amo.u_line_buffer.u_wb \
          fl_lb_slot_state$$fl_amo.u_line_buffer.u_slot_state \
          fl_lb_response$$fl_amo.u_line_buffer.u_response
ifneq ($(SYN_VARIANT),I)
FL_KEEP += fl_fp_datapath$$fl_amo.u_line_buffer.u_long_pipe.g_fp.u_fp_datapath \
           $(foreach slice,$(FL_FP_SLICES),fl_fp_unit$$fl_amo.u_line_buffer.u_long_pipe.g_fp.u_fp_datapath.$(slice).u_slice) \
           fl_acc_manager$$fl_amo.g_acc.u_acc_manager \
           fl_acc_slots$$fl_amo.g_acc.u_acc_manager.u_slots \
           fl_acc_datapath$$fl_amo.g_acc.u_acc_manager.u_datapath \
           $(foreach lane,0 1 2 3 4 5 6 7,fl_fp_lane$$fl_amo.u_line_buffer.u_long_pipe.g_fp.u_fp_datapath.g_lane[$(lane)].u_lane)
endif
ifeq ($(DESIGN_NAME)$(FL_RUN),fl_amo)
export SYNTH_KEEP_MODULES = $(FL_KEEP)
export SYNTH_OPT_HIER = 1
endif

# Macros
# This is every macro the RAM wrappers can pick. A listed macro that the
# design does not instantiate costs nothing.
FL_MACROS = fakeregfile_64x64 \
            fakeram7_64x256 \
            fakeram7_128x64 \
            fakeram7_256x32 \
            fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(FL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(FL_BLOCK_LEFS)
FL_MACRO_LIBS = $(foreach macro,$(FL_MACROS),$(LIB_DIR)/$(macro).lib)
export ADDITIONAL_LIBS = $(FL_MACRO_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The RAM macro libraries have a single corner, so both corners read the same
# ones. A block has a timing model for each corner. Synthesis leaves blocks
# as black boxes and reads neither model.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(FL_MACRO_LIBS) $(FL_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(FL_MACRO_LIBS) $(FL_BLOCK_BC_LIBS)

# Adders are mapped by the flow's own Kogge-Stone carry logic rather than the
# platform's full-adder cells.
export ADDER_MAP_FILE :=
