# Layout runs and the gate-level reset check, included by the top Makefile

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_WORK ?= $(abspath $(or $(BUILD),build))/pnr
PNR_CORES ?= 4

# Runs as name:top:sizes:utilization[:variant[:blocks]], the utilization in
# percent of the core and counting macros. A unit past about 25,000 cells
# runs at the reduced sizes of fl_pkg. The line buffer runs as in variant I,
# because its FP lanes alone are 128,000 cells, and one FP slice runs on its
# own. The FP datapath places eight copies of the fp_lane layout. Ingress is
# 46,000 cells even at reduced sizes, so its parts run one by one, and the
# ingress run places the beat buffer (27,600 cells) as a block. The line
# buffer and the accumulate manager keep their full sizes, because at
# reduced sizes their RAMs fall under 4,096 bits and turn into flops. The
# manager places its slot logic and its datapath as blocks, so that the
# partial RAMs get their clocks inside the datapath's own run, and the line
# buffer places its ALU, WB, slot state and response logic. The datapath's
# 32 RAM macros are 7,340 of its 10,361 um2. At 20% they fill three rows of
# eleven, 45 um apart, with the logic between and above the rows.
PNR_RUNS ?= barrier:fl_barrier:full:30 \
            csr:fl_csr:full:40 \
            egress:fl_egress:full:40 \
            int_alu:fl_int_alu:full:40 \
            fp_unit:fl_fp_unit:full:50 \
            fp_lane:fl_fp_lane:full:50 \
            fp_datapath:fl_fp_datapath:full:45:F:fp_lane \
            ingress_retry:fl_ingress_retry:reduced:40 \
            ingress_decode:fl_ingress_decode:reduced:50 \
            ingress_beats:fl_ingress_beat_buffer:full:50 \
            ingress_credit:fl_ingress_credit_return:full:50 \
            ingress:fl_fabric_ingress:reduced:40:F:ingress_beats \
            tracker:fl_tracker:reduced:25 \
            home_if:fl_home_if:reduced:40 \
            lb_wb:fl_lb_wb:full:15 \
            lb_slot_state:fl_lb_slot_state:full:40 \
            lb_response:fl_lb_response:full:40 \
            line_buffer:fl_line_buffer:full:40:I:int_alu+lb_wb+lb_slot_state+lb_response \
            acc_slots:fl_acc_slots:full:40 \
            acc_datapath:fl_acc_datapath:full:20 \
            acc_manager:fl_acc_manager:full:40:F:acc_slots+acc_datapath \
            monitor:fl_monitor:reduced:40

pnr_name = $(word 1,$(subst :, ,$(1)))
pnr_top = $(word 2,$(subst :, ,$(1)))
PNR_NAMES := $(foreach run,$(PNR_RUNS),$(call pnr_name,$(run)))

# Blocks
# A run that another run places as a block writes its abstract (LEF and a
# timing model per corner) after the routed design. The parent finds the
# blocks in its sixth field, so they must come earlier in PNR_RUNS.
pnr_blocks = $(subst +, ,$(word 6,$(subst :, ,$(1))))
PNR_BLOCK_NAMES := $(sort $(foreach run,$(PNR_RUNS),$(call pnr_blocks,$(run))))
pnr_block_runs = $(foreach name,$(call pnr_blocks,$(1)),$(filter $(name):%,$(PNR_RUNS)))
pnr_is_block = $(filter $(call pnr_name,$(1)),$(PNR_BLOCK_NAMES))
pnr_run_flow = $(PNR_FLOW) FL_RUN=$(1) FL_BLOCK_RUNS="$(call pnr_block_runs,$(1))" \
               FL_AS_BLOCK=$(if $(call pnr_is_block,$(1)),1,0)

# The flow always runs its own steps one at a time (-j1). Some of them write
# files as side effects (2_1_floorplan.sdc, 5_1_grt.sdc), and under make -j2
# the flow looked for those before the step that writes them and stopped.
PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(PNR_DIR)/config.mk \
           WORK_HOME=$(PNR_WORK) \
           NUM_CORES=$(PNR_CORES)

# Stamps
# A run that finishes writes NAME.done after its report. The stamp depends on
# the run's file list and its sources, on every file of syn/ and on the
# stamps of the run's blocks, so a parent waits for its blocks and a finished
# run is made again only after one of these changes. The flow itself then
# redoes only the steps whose own inputs are newer. Remove a stamp to make
# its run again.
PNR_ROOT := $(abspath $(PNR_DIR)/..)
PNR_STAMP_DIR = $(PNR_WORK)/stamps
PNR_SYN_FILES := $(wildcard $(PNR_DIR)/*)
pnr_list = $(PNR_ROOT)/rtl/fl_amo_$(if $(filter I,$(word 5,$(subst :, ,$(1)))),i,f).f
pnr_sources = $(call pnr_list,$(1)) \
              $(addprefix $(PNR_ROOT)/,$(filter %.sv %.v,$(shell cat $(call pnr_list,$(1)))))
pnr_stamp = $(PNR_STAMP_DIR)/$(call pnr_name,$(1)).done

.PHONY: pnr pnr-check gls $(addprefix pnr-,$(PNR_NAMES))

# One run to the routed design and its sign-off report. The old report is
# removed first so that a failed run cannot pass on stale figures. The flow
# does not know that the SDC reads the port budget table, so a newer table
# touches the run's copy of the SDC, and the flow then reads the constraints
# again from its synth step on.
pnr_sdc = $(PNR_WORK)/results/asap7/$(call pnr_top,$(1))/$(call pnr_name,$(1))/1_2_yosys.sdc

define pnr_rule
pnr-$(call pnr_name,$(1)): $(call pnr_stamp,$(1))

$(call pnr_stamp,$(1)): $(call pnr_sources,$(1)) $(PNR_SYN_FILES) \
    $(foreach block,$(call pnr_block_runs,$(1)),$(call pnr_stamp,$(block)))
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }
	@test "$(words $(call pnr_blocks,$(1)))" = "$(words $(call pnr_block_runs,$(1)))" || \
	  { echo "pnr: a block of $(call pnr_name,$(1)) is not in PNR_RUNS"; exit 1; }
	rm -f $$@ $(PNR_WORK)/reports/asap7/$(call pnr_top,$(1))/$(call pnr_name,$(1))/pnr_signoff.rpt
	@if test -f $(call pnr_sdc,$(1)) && test $(PNR_DIR)/port_budgets_$(word 3,$(subst :, ,$(1))).txt -nt $(call pnr_sdc,$(1)); then \
	  touch $(call pnr_sdc,$(1)); fi
	$(call pnr_run_flow,$(1)) finish
	$(if $(call pnr_is_block,$(1)),$(call pnr_run_flow,$(1)) generate_abstract)
	$(call pnr_run_flow,$(1)) run RUN_SCRIPT=$(PNR_DIR)/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
	@mkdir -p $(PNR_STAMP_DIR)
	touch $$@
endef
$(foreach run,$(PNR_RUNS),$(eval $(call pnr_rule,$(run))))

# Each run takes several GB, so make pnr makes them one after another in the
# order of PNR_RUNS, or two at once under make -j2. A failed run does not stop
# the others, only the parents that place it, and the check then fails on
# every missing report.
pnr:
	-$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_NAMES))
	@for name in $(PNR_NAMES); do \
	  test -f $(PNR_STAMP_DIR)/$$name.done || echo "pnr: run $$name did not finish"; \
	done
	$(MAKE) --no-print-directory -k pnr-check gls gls-routed

pnr-check:
	python3 $(PNR_DIR)/check_pnr.py --work $(PNR_WORK) $(PNR_RUNS)

# Gate-level reset check
# The synthesized netlists of three unit runs and of the reduced top (187,000
# cells in variant I and 363,000 in F, too large to lay out here) start from
# unknown state in Icarus, with the platform's cell models and our own models
# of the RAM macros. After the layout runs the routed netlists of the units
# get the same check. GLS_VARIANT picks the variant of the reduced top, and
# make gls checks both.
GLS_UNITS ?= barrier egress tracker
GLS_VARIANT ?= I
ifeq ($(filter F I,$(GLS_VARIANT)),)
$(error GLS_VARIANT must be F or I)
endif
GLS_TOP_NAME = $(if $(filter F,$(GLS_VARIANT)),top_f,top_i)
GLS_TOP_RUN = $(GLS_TOP_NAME):fl_amo:reduced:40:$(GLS_VARIANT)
GLS_DIR := $(abspath dv/gls)
GLS_WORK := $(abspath $(or $(BUILD),build))/gls
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
            $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# Icarus prints a "sorry" for each timing check it skips in the cell models,
# which is why its messages go to a log.
define gls_run
	@mkdir -p $(GLS_WORK)
	@test -s $(3) || { echo "gls: $(3) is missing"; exit 1; }
	iverilog -g2012 -o $(GLS_WORK)/$(2).vvp -I $(GLS_DIR) $(GLS_DIR)/fl_gls_$(1)_tb.sv \
	  $(3) $(GLS_CELLS) $(GLS_DIR)/macros/*.v 2> $(GLS_WORK)/$(2).build.log
	vvp -n $(GLS_WORK)/$(2).vvp > $(GLS_WORK)/$(2).log
	@grep '^GLS' $(GLS_WORK)/$(2).log
	@grep -q '^GLS PASS' $(GLS_WORK)/$(2).log
endef

.PHONY: gls-top gls-top-test gls-top-test-all gls-top-test-run gls-routed \
        $(addprefix gls-,$(GLS_UNITS)) $(addprefix gls-routed-,$(GLS_UNITS))

gls: $(addprefix gls-,$(GLS_UNITS))
	@status=0; \
	for variant in I F; do \
	  $(MAKE) --no-print-directory gls-top gls-top-test GLS_VARIANT=$$variant || status=1; \
	done; \
	exit $$status

gls-routed: $(addprefix gls-routed-,$(GLS_UNITS))

$(addprefix gls-,$(GLS_UNITS)): gls-%:
	$(PNR_FLOW) FL_RUN=$(filter $*:%,$(PNR_RUNS)) synth
	$(call gls_run,$*,$*_synth,$(PNR_WORK)/results/asap7/fl_$*/$*/1_2_yosys.v)

# GLS_NETLIST= checks the routed netlist of another work folder, such as
# that of a layout run still in progress.
$(addprefix gls-routed-,$(GLS_UNITS)): gls-routed-%:
	$(call gls_run,$*,$*_routed,$(or $(GLS_NETLIST),$(PNR_WORK)/results/asap7/fl_$*/$*/6_final.v))

# At the top GLS_NETLIST= takes a netlist synthesized elsewhere as it is, and
# the flow is not called. Through the flow, the synthesis of another checkout
# runs again whenever the sources here are newer than its results.
GLS_TOP_NETLIST = $(or $(GLS_NETLIST),$(PNR_WORK)/results/asap7/fl_amo/$(GLS_TOP_NAME)/1_2_yosys.v)
GLS_TOP_SYNTH = $(if $(GLS_NETLIST),,$(PNR_FLOW) FL_RUN=$(GLS_TOP_RUN) synth)

gls-top:
	$(GLS_TOP_SYNTH)
	$(call gls_run,top,$(GLS_TOP_NAME)_synth,$(GLS_TOP_NETLIST))

# Top-level tests of the synthesized reduced top
# Verilator cannot read the UDP tables of the platform's cell models, so
# Yosys first rebuilds the netlist from the cell functions of the Liberty
# files and flattens it into plain gates and flops. The testbench is built at
# the reduced sizes to match. The netlist has lost the HAS_FP parameter that
# the testbench sets, so it is put back into the module header.
# GLS_TEST takes test names, each with an optional seed and plusargs
# (rand_traffic:2 or rand_traffic:7002:+rsp_credit_pct=3).
# gls-top-test-all runs every top-level and register test row of the
# variant, and in variant F the FP and accumulate rows as well.
ifeq ($(GLS_VARIANT),F)
GLS_TEST ?= int_scalar fp_ops_sweep acc_recall_sweep
GLS_HAS_FP = 1
GLS_VARIANT_FLAGS =
GLS_TEST_LISTS = dv/tests/top_tests.txt dv/tests/reg_tests.txt dv/tests/fp_tests.txt
else
GLS_TEST ?= int_scalar apb_regs
GLS_HAS_FP = 0
GLS_VARIANT_FLAGS = $(VARIANT_I)
GLS_TEST_LISTS = dv/tests/top_tests.txt dv/tests/reg_tests.txt
endif
GLS_TEST_ALL = $(shell awk '!/^\#/ && NF >= 3 && $$3 ~ /$(GLS_VARIANT)/ \
                 {item = $$1 ":" $$2; for (i = 4; i <= NF; i++) item = item ":" $$i; print item}' \
                 $(GLS_TEST_LISTS))
GLS_LIBERTY = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
                AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz)
GLS_TEST_DIR = $(GLS_WORK)/$(GLS_TOP_NAME)_test
GLS_TEST_GATES = $(GLS_TEST_DIR)/fl_amo_gates.v
GLS_TEST_BIN = $(GLS_TEST_DIR)/obj/Vfl_tb
GLS_TEST_JOBS ?= 2
GLS_VFLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
             --x-initial unique --output-split 20000 -CFLAGS -std=c++17 -MAKEFLAGS OPT_FAST=-O0 \
             -DFL_REDUCED_SIZES $(GLS_VARIANT_FLAGS)

# The flow decides whether synthesis is stale, and a second make then
# reads the netlist dates, so the Verilator build (3.8 GB in variant I and
# 7.8 GB in F) runs only when the netlist or the testbench has changed.
gls-top-test:
	$(GLS_TOP_SYNTH)
	@test -s $(GLS_TOP_NETLIST) || { echo "gls: $(GLS_TOP_NETLIST) is missing"; exit 1; }
	$(MAKE) --no-print-directory gls-top-test-run

gls-top-test-all:
	$(MAKE) --no-print-directory gls-top-test GLS_TEST="$(GLS_TEST_ALL)"

$(GLS_TEST_GATES): $(GLS_TOP_NETLIST) $(wildcard $(GLS_DIR)/macros/fake*.v)
	mkdir -p $(GLS_TEST_DIR)
	$(YOSYS) -q -l $(GLS_TEST_DIR)/flatten.log -p "read_liberty -ignore_miss_func $(GLS_LIBERTY); \
	  read_verilog -lib $(GLS_DIR)/macros/fake*.v; read_verilog $(GLS_TOP_NETLIST); \
	  hierarchy -top fl_amo; flatten -noscopeinfo; opt_clean; write_verilog -noattr $@.tmp"
	sed -i 's/^module fl_amo(/module fl_amo #(parameter bit HAS_FP = 1'"'"'b$(GLS_HAS_FP)) (/' $@.tmp
	@grep -q '^module fl_amo #(parameter bit HAS_FP' $@.tmp
	mv $@.tmp $@

$(GLS_TEST_BIN): $(GLS_TEST_GATES) rtl/fl_pkg.sv dv/tb/files.f \
                 $(wildcard dv/tb/* dv/tests/*.sv dv/model/* $(GLS_DIR)/macros/*.v)
	$(VERILATOR) $(GLS_VFLAGS) -j $(GLS_TEST_JOBS) rtl/fl_pkg.sv -f dv/tb/files.f \
	  $(GLS_TEST_GATES) $(GLS_DIR)/macros/*.v --top-module fl_tb \
	  --Mdir $(GLS_TEST_DIR)/obj -o Vfl_tb > $(GLS_TEST_DIR)/build.log 2>&1

# Every test runs, and the target fails if any of them did not pass.
gls-top-test-run: $(GLS_TEST_BIN)
	@test -n "$(strip $(GLS_TEST))" || { echo "gls-top-test: no test named"; exit 1; }
	@failed=""; \
	for item in $(GLS_TEST); do \
	  test=$${item%%:*}; rest=$${item#*:}; test "$$rest" = "$$item" && rest=1; \
	  seed=$${rest%%:*}; args=$${rest#*:}; test "$$args" = "$$rest" && args=""; \
	  log=$(GLS_TEST_DIR)/$$test.s$$seed.log; \
	  $(GLS_TEST_BIN) +verilator+rand+reset+2 +verilator+seed+1 +test=$$test +seed=$$seed \
	    $$(echo "$$args" | tr ':' ' ') > $$log 2>&1; status=$$?; \
	  grep -E '^TEST' $$log || echo "TEST $$test FAIL no result line (exit $$status, seed $$seed)"; \
	  if test $$status -ne 0 || ! grep -q "^TEST $$test PASS" $$log; then failed="$$failed $$item"; fi; \
	done; \
	test -z "$$failed" || { echo "gls-top-test: failed:$$failed"; exit 1; }
