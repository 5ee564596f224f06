# Flufftail-AMO build and test targets
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/fl_amo_f.f
RTL_I := rtl/fl_amo_i.f
CHK_F := rtl/chk/fl_chk.f
VARIANT_I := -GHAS_FP=0

# Every simulation build counts lines, branches and cover points, so the runs of make test
# also feed make coverage. VCOVER= gives a plain build.
VCOVER ?= --coverage-line --coverage-user dv/coverage/coverage.vlt
COVER_F := dv/coverage/cover.f
# Only the model's hot code is optimized. The cold code holds the coverage
# tables, thousands of calls in one function, which take gcc many minutes at -O1
# and seconds without optimization.
# Functions are cut at 2,000 statements. Whole, the combinational logic of a top
# is one function of about 36,000 lines that takes gcc over two minutes at -O1,
# and a planted row that touches it recompiles all of it.
VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 --output-split 20000 --output-split-cfuncs 2000 -CFLAGS -std=c++17 \
          -MAKEFLAGS OPT_FAST=-O1 $(VCOVER)
LINT_WAIVERS := rtl/lint_waivers.vlt

# Verilator hands its C++ to a make of its own. Under make -j that make joins
# our job server, and otherwise it runs JOBS jobs. The files stay ungrouped
# so that ccache rebuilds only the few that a one-line RTL change touches.
VBUILD = --output-groups 0 $(if $(filter -j%,$(MAKEFLAGS)),,-j $(JOBS))
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all lint bins test elab mutants model clean fpref accuracy

all: lint test elab

# Verilator and slang on each shipped build
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_F) --top-module fl_amo
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(RTL_I) --top-module fl_amo $(VARIANT_I)
	$(SLANG) -q -f $(RTL_F) --top fl_amo
	$(SLANG) -q -f $(RTL_I) --top fl_amo $(VARIANT_I)
	@echo "lint: clean"

# Simulation builds
# A file list may also carry include folders (+incdir+), whose headers the
# builds depend on as well.
sim_sources = $(filter-out +%,$(shell cat $(1) 2>/dev/null)) \
              $(foreach dir,$(patsubst +incdir+%,%,$(filter +incdir+%,$(shell cat $(1) 2>/dev/null))),$(wildcard $(dir)/*.svh))
$(BUILD)/top_f/Vfl_tb: $(call sim_sources,$(RTL_F) $(CHK_F) dv/tb/files.f $(COVER_F)) $(wildcard dv/tb/* dv/model/*)
	mkdir -p $(@D)
	+$(VERILATOR) $(VFLAGS) $(VBUILD) -f $(RTL_F) -f $(CHK_F) -f dv/tb/files.f -f $(COVER_F) \
	  --top-module fl_tb --Mdir $(BUILD)/top_f -o Vfl_tb

$(BUILD)/top_i/Vfl_tb: $(call sim_sources,$(RTL_I) $(CHK_F) dv/tb/files.f $(COVER_F)) $(wildcard dv/tb/* dv/model/*)
	mkdir -p $(@D)
	+$(VERILATOR) $(VFLAGS) $(VBUILD) -f $(RTL_I) -f $(CHK_F) -f dv/tb/files.f -f $(COVER_F) $(VARIANT_I) \
	  --top-module fl_tb --Mdir $(BUILD)/top_i -o Vfl_tb

UNITS := $(filter-out common,$(notdir $(wildcard dv/unit/*)))
UNIT_BINS := $(foreach u,$(UNITS),$(BUILD)/unit_$(u)/Vfl_$(u)_tb)
UNIT_COMMON := $(wildcard dv/unit/common/*)

define unit_rule
$(BUILD)/unit_$(1)/Vfl_$(1)_tb: $$(call sim_sources,dv/unit/$(1)/files.f) dv/unit/$(1)/files.f $(UNIT_COMMON)
	mkdir -p $$(@D)
	+$(VERILATOR) $(VFLAGS) $$(VBUILD) -f dv/unit/$(1)/files.f --top-module fl_$(1)_tb \
	  --Mdir $(BUILD)/unit_$(1) -o Vfl_$(1)_tb
endef
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))

# FP reference as a shared library for the Python checks and vector generators
FPREF_LIB := $(BUILD)/fpref/libfl_fp_ref.so
FPREF_PYTHON ?= $(firstword $(wildcard $(BUILD)/fpref_venv/bin/python build/fpref_venv/bin/python) python3)

$(FPREF_LIB): dv/model/fl_fp_ref.c dv/model/fl_fp_ref.h
	mkdir -p $(@D)
	$(CC) -O2 -std=c11 -Wall -Wextra -Werror -fPIC -shared -o $@ $<

# Vectors of the FP datapath unit, one file per seed
FP_UNIT_SEEDS := $(shell sed 's/\#.*//' dv/unit/fp_datapath/seeds.txt 2>/dev/null)
FP_UNIT_VECTORS := $(foreach s,$(FP_UNIT_SEEDS),$(BUILD)/unit_fp_datapath/vectors_s$(s).txt)

$(BUILD)/unit_fp_datapath/vectors_s%.txt: dv/unit/fp_datapath/gen_vectors.py $(FPREF_LIB) \
    dv/fpref/reference.py dv/fpref/stimulus.py dv/fpref/exact_model.py
	mkdir -p $(@D)
	python3 dv/unit/fp_datapath/gen_vectors.py --lib $(FPREF_LIB) --seed $* --out $@

# FP reference against softfloatpy, exact rationals and the written cases
fpref: $(FPREF_LIB)
	@$(FPREF_PYTHON) -c "import softfloatpy" || { echo "fpref: softfloatpy missing"; exit 1; }
	$(FPREF_PYTHON) dv/fpref/check_cases.py --lib $(abspath $(FPREF_LIB))
	$(FPREF_PYTHON) dv/fpref/check_softfloat.py --lib $(abspath $(FPREF_LIB)) --processes $(JOBS)
	$(FPREF_PYTHON) dv/fpref/check_exact.py --lib $(abspath $(FPREF_LIB)) --processes $(JOBS)
	@echo "fpref: clean"

# Unit and top-level tests, their FP results against softfloatpy, measured targets, and a
# short draw of the BF16 accuracy target
bins: $(UNIT_BINS) $(FP_UNIT_VECTORS) $(BUILD)/top_f/Vfl_tb $(BUILD)/top_i/Vfl_tb

# The accuracy draw is one serial run of about two CPU-minutes, so it starts
# first and runs beside the test pool. Its output is printed at the end.
test: bins
	status=0; \
	rm -rf $(BUILD)/fplog; \
	mkdir -p $(BUILD)/accuracy; \
	$(MAKE) --no-print-directory BUILD=$(BUILD) ACCURACY_REDUCTIONS=512 accuracy \
	  > $(BUILD)/accuracy/test_draw.log 2>&1 & draw=$$!; \
	python3 dv/run_tests.py --build $(BUILD) --jobs $(JOBS) || status=1; \
	$(FPREF_PYTHON) dv/fpref/check_log.py --processes $(JOBS) $(BUILD)/fplog || status=1; \
	wait $$draw || status=1; \
	cat $(BUILD)/accuracy/test_draw.log; \
	exit $$status

# BF16 accuracy of accumulate mode against direct adds, 10,000 reductions by default
ACCURACY_REDUCTIONS ?= 10000
ACCURACY_SEED ?= 1
ACCURACY_DUMP = $(BUILD)/accuracy/bf16_n$(ACCURACY_REDUCTIONS)_s$(ACCURACY_SEED)

accuracy: $(BUILD)/top_f/Vfl_tb
	mkdir -p $(BUILD)/accuracy $(BUILD)/cov
	$(BUILD)/top_f/Vfl_tb +verilator+rand+reset+2 +verilator+seed+1 +test=acc_bf16_accuracy \
	  +verilator+coverage+file+$(BUILD)/cov/acc_bf16_accuracy.F.dat \
	  +seed=$(ACCURACY_SEED) +reductions=$(ACCURACY_REDUCTIONS) \
	  +max_cycles=$$(( $(ACCURACY_REDUCTIONS) * 2000 + 400000 )) \
	  +accuracy_out=$(ACCURACY_DUMP).txt > $(ACCURACY_DUMP).log 2>&1; \
	  status=$$?; grep -E '^(TEST|fl_tb: [0-9]+ of)' $(ACCURACY_DUMP).log; exit $$status
	python3 dv/accuracy/bf16_accuracy.py $(ACCURACY_DUMP).txt --expect $(ACCURACY_REDUCTIONS)

# Yosys elaboration: no latch, loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab_f.log -p "read_slang -f $(RTL_F) --top fl_amo; \
	  hierarchy -top fl_amo; proc; flatten; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	$(YOSYS) -q -l $(BUILD)/elab_i.log -p "read_slang -f $(RTL_I) --top fl_amo -G HAS_FP=0; \
	  hierarchy -top fl_amo; proc; flatten; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: clean"

# Planted faults of the units whose tests pass, each run against its test on a
# copy. The tests first pass on the binaries of make bins.
MUTANT_JOBS ?= $(JOBS)
mutants: bins
	python3 dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS)

# Murphi models of the home protocol and the execute pipeline (outside CI)
model:
	mkdir -p $(BUILD)/model
	command -v rumur >/dev/null || { echo "rumur missing: apt-get install rumur"; exit 1; }
	for m in messages pipeline; do \
	  rumur --threads 2 --deadlock-detection stuck model/$$m.m --output $(BUILD)/model/$$m.c && \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread && \
	  timeout 300 $(BUILD)/model/$$m || exit 1; \
	done

clean:
	rm -rf $(BUILD)

# ASAP7 synthesis and timing (outside CI)
include syn/synth.mk

# Coverage, formal proofs, layout and the long regression live beside their own files
-include dv/coverage/coverage.mk formal/formal.mk syn/pnr.mk dv/regress/regress.mk
