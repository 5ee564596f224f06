# SymbiYosys proofs, one line of result per proof
SBY ?= sby

# A file with a [tasks] section gives one run per task, named file.task
formal_tasks = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(1))
formal_runs = $(if $(call formal_tasks,$(1)),$(addprefix $(basename $(notdir $(1))).,$(call formal_tasks,$(1))),$(basename $(notdir $(1))))
FORMAL_PROOFS := $(sort $(foreach file,$(wildcard formal/*.sby),$(call formal_runs,$(file))))
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 600

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || true
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(BUILD)/formal/$$proof.result ]; then \
	    cat $(BUILD)/formal/$$proof.result; \
	  else \
	    echo "formal: ERROR $$proof (no result)"; \
	  fi; \
	  grep -q '^formal: PASS ' $(BUILD)/formal/$$proof.result 2>/dev/null || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: clean"; else echo "formal: failed"; fi; \
	exit $$status

# The result line names the engine, and the depth for a bounded run, read
# from the configuration sby wrote for the task. A cover run passes only
# when every cover statement is reached within its depth. A run killed at
# the time-out leaves no status file and reads as TIMEOUT.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*.result
	@file=$(firstword $(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$* formal/$$file.sby $$task \
	  > $(BUILD)/formal/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(cut -d' ' -f1 $(BUILD)/formal/$*/status 2>/dev/null || echo TIMEOUT); \
	config=$(BUILD)/formal/$*/config.sby; \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' $$config 2>/dev/null); \
	mode=$$(sed -n 's/^mode *//p' $$config 2>/dev/null); \
	depth=$$(sed -n 's/^depth *//p' $$config 2>/dev/null); \
	case "$$mode:$$engine" in \
	  prove:abc*) reach="unbounded" ;; \
	  prove:*) reach="unbounded (k-induction, k = $$depth)" ;; \
	  cover:*) reach="cover, depth $$depth" ;; \
	  *) reach="bounded, depth $$depth" ;; \
	esac; \
	echo "formal: $$result $* ($$engine, $$reach, $$seconds s)" > $(BUILD)/formal/$*.result; \
	[ "$$result" = PASS ]
