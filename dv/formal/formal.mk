FORMAL_MK := $(lastword $(MAKEFILE_LIST))
FORMAL_DIR := $(patsubst %/,%,$(dir $(FORMAL_MK)))
BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900
FORMAL_BUILD = $(abspath $(BUILD))/formal

# sby file and task of every proof and cover run
FORMAL_RUNS := router_cover router_prove arb_prove arb_cover arb_provecarry arb_covercarry \
  arb_prove2 arb_cover2 arb_provecarry2 arb_covercarry2
formal_sby = $(FORMAL_DIR)/$(word 1,$(subst _, ,$(1))).sby
formal_task = $(word 2,$(subst _, ,$(1)))

.PHONY: formal formal-runs $(addprefix formal-,$(FORMAL_RUNS))

formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@$(MAKE) --no-print-directory -f $(FORMAL_MK) -j $(FORMAL_JOBS) BUILD=$(BUILD) formal-runs
	@pass=0; fail=0; \
	for run in $(FORMAL_RUNS); do \
	  if grep -q '^PASS' $(FORMAL_BUILD)/$$run.result 2>/dev/null; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

formal-runs: $(addprefix formal-,$(FORMAL_RUNS))

# A run that times out, stays undecided or fails to build is written down as failed, so the
# summary line counts it.
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* \
	  $(notdir $(call formal_sby,$*)) $(call formal_task,$*) > $(FORMAL_BUILD)/$*.log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$*.log; then \
	  result=PASS; \
	else \
	  result=FAIL; \
	  tail -5 $(FORMAL_BUILD)/$*.log; \
	fi; \
	echo "$$result $* $$seconds s" | tee $(FORMAL_BUILD)/$*.result
