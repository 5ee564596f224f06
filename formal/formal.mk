# SymbiYosys proofs, one line of result per proof
SBY ?= sby
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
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

# The result line names the engine, and the depth for a bounded run. A run
# killed at the time-out leaves no status file and reads as TIMEOUT.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*.result
	@start=$$(date +%s); \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$* formal/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1; \
	seconds=$$(( $$(date +%s) - start )); \
	result=$$(cut -d' ' -f1 $(BUILD)/formal/$*/status 2>/dev/null || echo TIMEOUT); \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' formal/$*.sby); \
	mode=$$(sed -n 's/^mode *//p' formal/$*.sby); \
	depth=$$(sed -n 's/^depth *//p' formal/$*.sby); \
	case "$$mode:$$engine" in \
	  prove:abc*) reach="unbounded" ;; \
	  prove:*) reach="unbounded (k-induction, k = $$depth)" ;; \
	  *) reach="bounded, depth $$depth" ;; \
	esac; \
	echo "formal: $$result $* ($$engine, $$reach, $$seconds s)" > $(BUILD)/formal/$*.result; \
	[ "$$result" = PASS ]
