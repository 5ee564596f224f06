# Synthesis and pre-placement timing with the OpenROAD flow, included by the top Makefile

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_DESIGN ?= fl_amo
SYN_VARIANT ?= F
SYN_SIZES ?= full
SYN_WORK ?= $(abspath $(or $(BUILD),build))/syn_$(SYN_VARIANT)$(if $(filter reduced,$(SYN_SIZES)),_reduced)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_DESIGN)/base
SYN_CORES ?= 2

# yosys-abc can hang when TMPDIR is a long path, so the flow gets /tmp.
# We map with the ABC area script, because the speed script did not finish
# the full design within an hour. The placer resizes the netlist anyway.
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(SYN_DIR)/config.mk \
           DESIGN_NAME=$(SYN_DESIGN) \
           WORK_HOME=$(SYN_WORK) \
           NUM_CORES=$(SYN_CORES) \
           SYN_VARIANT=$(SYN_VARIANT) \
           SYN_SIZES=$(SYN_SIZES) \
           ABC_AREA=1

.PHONY: synth synth-budgets synth-budget-check

# A stale report must not survive a failed run, so it is removed first.
synth:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "synth: FLOW_HOME does not hold the flow"; exit 1; }
	rm -f $(SYN_REPORTS)/synth_timing.rpt
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing
	@test -s $(SYN_REPORTS)/synth_timing.rpt || { echo "synth: timing report missing"; exit 1; }
	@sed '/^Startpoint/,$$d' $(SYN_REPORTS)/synth_timing.rpt
	$(if $(filter fl_amoF,$(SYN_DESIGN)$(SYN_VARIANT)),$(MAKE) --no-print-directory synth-budgets)

# Port budgets of the layout runs from the whole-block netlist of variant F,
# which has every unit. make synth writes syn/port_budgets_full.txt for the
# full-size runs, and make synth SYN_SIZES=reduced writes
# syn/port_budgets_reduced.txt for the reduced runs from a netlist made at
# FL_REDUCED_SIZES. The first script maps the port bits of the
# run instances to leaf pins on the hierarchical link, and the second times
# the flat netlist.
SYN_RUN_TOPS = $(sort $(foreach run,$(PNR_RUNS),$(word 2,$(subst :, ,$(run)))))
SYN_BUDGET_TOPS = $(sort $(foreach run,$(PNR_RUNS),$(if $(filter $(SYN_SIZES),$(word 3,$(subst :, ,$(run)))),$(word 2,$(subst :, ,$(run))))))
SYN_BUDGET_BITS = $(SYN_WORK)/port_budget_bits.txt

# Synthesis flattens the credit return into ingress, so its run has no rows
# and no module to check.
SYN_BUDGET_UNKEPT = fl_ingress_credit_return

synth-budgets:
	@test -s $(SYN_WORK)/results/asap7/fl_amo/base/1_2_yosys.v || { echo "synth-budgets: no netlist of fl_amo"; exit 1; }
	rm -f $(SYN_BUDGET_BITS)
	$(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/port_budget_bits.tcl RUN_LOG_NAME_STEM=port_budget_bits \
	  FL_RUN_TOPS="$(SYN_RUN_TOPS)" FL_BUDGET_BITS=$(SYN_BUDGET_BITS)
	@test -s $(SYN_BUDGET_BITS) || { echo "synth-budgets: no port bits written"; exit 1; }
	$(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/port_budgets.tcl RUN_LOG_NAME_STEM=port_budgets \
	  FL_BUDGET_TOPS="$(SYN_BUDGET_TOPS)" FL_BUDGET_BITS=$(SYN_BUDGET_BITS)

# Each run top's synthesized module timed alone against the table, one
# OpenROAD process per top because a second link of the netlist crashes it.
# The summary goes to budget_check.txt in the work folder.
SYN_BUDGET_CHECK = $(SYN_WORK)/budget_check

synth-budget-check:
	@test -s $(SYN_WORK)/results/asap7/fl_amo/base/1_2_yosys.v || { echo "synth-budget-check: no netlist of fl_amo"; exit 1; }
	rm -rf $(SYN_BUDGET_CHECK) $(SYN_WORK)/budget_check.txt
	mkdir -p $(SYN_BUDGET_CHECK)
	status=0; for top in $(filter-out $(SYN_BUDGET_UNKEPT),$(SYN_BUDGET_TOPS)); do \
	  $(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/port_budget_check.tcl RUN_LOG_NAME_STEM=budget_check_$$top \
	    FL_CHECK_TOP=$$top FL_CHECK_OUT=$(SYN_BUDGET_CHECK)/$$top.txt > /dev/null && \
	  test -s $(SYN_BUDGET_CHECK)/$$top.txt || \
	  { echo "synth-budget-check: $$top did not run, see $(SYN_WORK)/logs/asap7/fl_amo/base/budget_check_$$top.log"; status=1; }; \
	done; \
	cat $(SYN_BUDGET_CHECK)/*.txt > $(SYN_WORK)/budget_check.txt; exit $$status
	@grep '^budget check' $(SYN_WORK)/budget_check.txt
	@! grep -q '^budget check: .* -[0-9.]* ps ' $(SYN_WORK)/budget_check.txt || \
	  { echo "synth-budget-check: runs with negative slack, see $(SYN_WORK)/budget_check.txt"; exit 1; }
