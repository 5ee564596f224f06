# Lines, branches and cover points over the runs of make test, both variants merged
COV_RUNS := $(BUILD)/cov
COV_OUT := $(BUILD)/coverage
VERILATOR_COVERAGE ?= verilator_coverage

.PHONY: coverage

coverage:
	@ls $(COV_RUNS)/*.dat >/dev/null 2>&1 || $(MAKE) --no-print-directory BUILD=$(BUILD) test
	rm -rf $(COV_OUT)
	mkdir -p $(COV_OUT)
	$(VERILATOR_COVERAGE) --write $(COV_OUT)/merged.dat $(COV_RUNS)/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_OUT)/annotated --annotate-min 1 $(COV_OUT)/merged.dat \
	  > $(COV_OUT)/annotate.log
	python3 dv/coverage/report.py $(COV_OUT)/merged.dat --build $(BUILD) | tee $(COV_OUT)/report.txt; \
	  exit $${PIPESTATUS[0]}
