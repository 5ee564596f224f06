# Random top-level tests over many seeds, with their FP results against softfloatpy (outside CI)
REGRESS_FIRST_SEED ?= 1001
REGRESS_SEEDS ?= 10
REGRESS_JOBS ?= 3
REGRESS_LIST ?= dv/regress/random_tests.txt
# The long list is integer only, and check_log.py fails on a run with no FP result
REGRESS_FP_CHECK ?= 1

.PHONY: regress

regress: $(BUILD)/top_f/Vfl_tb $(BUILD)/top_i/Vfl_tb
	rm -rf $(BUILD)/regress
	status=0; \
	python3 dv/regress/regress.py --build $(BUILD) --jobs $(REGRESS_JOBS) \
	  --first-seed $(REGRESS_FIRST_SEED) --seeds $(REGRESS_SEEDS) --list $(REGRESS_LIST) || status=1; \
	if [ "$(REGRESS_FP_CHECK)" = 1 ]; then \
	  $(FPREF_PYTHON) dv/fpref/check_log.py --processes $(REGRESS_JOBS) $(BUILD)/regress/fplog \
	    || status=1; \
	else \
	  echo "regress: FP results not checked"; \
	fi; \
	exit $$status
