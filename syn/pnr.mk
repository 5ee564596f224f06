# Layout runs and the gate-level reset check, included by the top Makefile

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PNR_WORK ?= $(abspath $(or $(BUILD),build))/pnr
PNR_CORES ?= 4

# Runs as name:top:sizes:utilization[:variant], the utilization in percent
# of the core and counting macros. A unit past about 25,000 cells runs at
# the reduced sizes of fl_pkg. The line buffer runs as in variant I, because
# its FP lanes alone are 128,000 cells, and one FP slice runs on its own.
PNR_RUNS ?= barrier:fl_barrier:full:30 \
            egress:fl_egress:full:40 \
            csr:fl_csr:full:40 \
            int_alu:fl_int_alu:full:50 \
            ingress:fl_fabric_ingress:reduced:40 \
            fp_unit:fl_fp_unit:full:50 \
            tracker:fl_tracker:reduced:40 \
            home_if:fl_home_if:reduced:40 \
            line_buffer:fl_line_buffer:reduced:40:I \
            acc_manager:fl_acc_manager:reduced:40 \
            monitor:fl_monitor:reduced:40

pnr_name = $(word 1,$(subst :, ,$(1)))
pnr_top = $(word 2,$(subst :, ,$(1)))
PNR_NAMES := $(foreach run,$(PNR_RUNS),$(call pnr_name,$(run)))

PNR_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
           DESIGN_CONFIG=$(PNR_DIR)/config.mk \
           WORK_HOME=$(PNR_WORK) \
           NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check gls $(addprefix pnr-,$(PNR_NAMES))

# One run to the routed design and its sign-off report. The old report is
# removed first so that a failed run cannot pass on stale figures.
define pnr_rule
pnr-$(call pnr_name,$(1)):
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }
	rm -f $(PNR_WORK)/reports/asap7/$(call pnr_top,$(1))/$(call pnr_name,$(1))/pnr_signoff.rpt
	$(PNR_FLOW) FL_RUN=$(1) finish
	$(PNR_FLOW) FL_RUN=$(1) run RUN_SCRIPT=$(PNR_DIR)/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report
endef
$(foreach run,$(PNR_RUNS),$(eval $(call pnr_rule,$(run))))

# The runs go one after another, because each takes several GB. A failed
# run does not stop the rest, and the check then fails on its missing report.
pnr:
	@for name in $(PNR_NAMES); do \
	  $(MAKE) --no-print-directory pnr-$$name || echo "pnr: run $$name failed"; \
	done
	$(MAKE) --no-print-directory pnr-check gls

pnr-check:
	python3 $(PNR_DIR)/check_pnr.py --work $(PNR_WORK) $(PNR_RUNS)

# Gate-level reset check
# The routed netlists of two runs start from unknown state in Icarus with the
# platform's cell models and our own models of the RAM macros.
GLS_UNITS ?= barrier egress
GLS_DIR := $(abspath dv/gls)
GLS_WORK := $(abspath $(or $(BUILD),build))/gls
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
            $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gls:
	@mkdir -p $(GLS_WORK)
	@for unit in $(GLS_UNITS); do \
	  netlist=$(PNR_WORK)/results/asap7/fl_$$unit/$$unit/6_final.v; \
	  test -s $$netlist || { echo "gls: $$netlist is missing"; exit 1; }; \
	  iverilog -g2012 -o $(GLS_WORK)/$$unit.vvp -I $(GLS_DIR) $(GLS_DIR)/fl_gls_$${unit}_tb.sv \
	    $$netlist $(GLS_CELLS) $(GLS_DIR)/macros/*.v 2> $(GLS_WORK)/$$unit.build.log || exit 1; \
	  vvp -n $(GLS_WORK)/$$unit.vvp > $(GLS_WORK)/$$unit.log || exit 1; \
	  grep '^GLS' $(GLS_WORK)/$$unit.log; \
	  grep -q '^GLS PASS' $(GLS_WORK)/$$unit.log || exit 1; \
	done
