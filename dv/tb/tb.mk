TB_DIR := $(BUILD)/tb
TB_FILES := -f dv/tb/files.f dv/model/gct_model_pkg.sv -f dv/tb/tb_files.f
TB_SIM := $(TB_DIR)/sim
TB_TESTS := $(shell grep -v '^\#' dv/tb/tests.txt)
# included from the Makefile, whose simulation and run flags it shares
TB_FLAGS := $(SIM_FLAGS) --timescale 1ns/1ps
TB_RUN_FLAGS := $(RUN_FLAGS)
TB_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/model/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)

.PHONY: tb-build tb-tests

tb-build: $(TB_SIM)

$(TB_SIM): $(TB_DEPS)
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_FLAGS) $(TB_FILES) --top-module tb_top --Mdir $(TB_DIR) -o sim \
	  > $(TB_DIR)/build.log 2>&1 || { tail -30 $(TB_DIR)/build.log; exit 1; }

# one test on the bench built by tb-build, CASE=<file> feeds a stub file to the test named case
tb-%: | $(TB_SIM)
	timeout -k 10 $(RUN_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=$* $(if $(CASE),+CASE=$(CASE)) \
	  > $(TB_DIR)/$*.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -5 $(TB_DIR)/$*.seed$(SEED).log; $(call run_result,$(TB_DIR)/$*.seed$(SEED).log)

tb-tests: $(addprefix tb-,$(TB_TESTS))

# bad-link tests on events of the event generator, which gives each link a fixed pair of layers,
# each test with its own copy of the same events, so parallel runs never share a file
BAD_LINK_EVENTS ?= 20
BAD_LINK_JOBS ?= 2
BAD_LINK_DIR = $(TB_DIR)/bad_link/events$(BAD_LINK_EVENTS)
BAD_LINK_GEN := python3 dv/gen/gen_events.py --tracks 8 --pt-min 2 --fill 0.3
BAD_LINK_TESTS := $(patsubst bad_link_%,%,$(filter bad_link_%,$(TB_TESTS)))

tb-bad_link_%: | $(TB_SIM)
	@mkdir -p $(BAD_LINK_DIR) && rm -f $(BAD_LINK_DIR)/$*.seed$(SEED).*
	$(BAD_LINK_GEN) $(BAD_LINK_DIR)/$*.seed$(SEED).stubs --events $(BAD_LINK_EVENTS) --seed $(SEED)
	timeout -k 10 $(RUN_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=bad_link_$* \
	  +CASE=$(BAD_LINK_DIR)/$*.seed$(SEED).stubs $(if $(BAD_LINK_REGION),+REGION=$(BAD_LINK_REGION)) \
	  > $(BAD_LINK_DIR)/$*.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -5 $(BAD_LINK_DIR)/$*.seed$(SEED).log; $(call run_result,$(BAD_LINK_DIR)/$*.seed$(SEED).log)

# every bad-link test with 200 events on SEED, outside make test, on the links of region 0 unless
# BAD_LINK_REGION is given, because link 0 decides the tag vote whenever it passes
.PHONY: bad-link-long
bad-link-long: | $(TB_SIM)
	@mkdir -p $(TB_DIR)/bad_link
	@$(MAKE) -s -k -j $(BAD_LINK_JOBS) $(addprefix tb-bad_link_,$(BAD_LINK_TESTS)) BAD_LINK_EVENTS=200 \
	  BAD_LINK_REGION=$(or $(BAD_LINK_REGION),0) \
	  > $(TB_DIR)/bad_link/long.seed$(SEED).log 2>&1; \
	  failed=0; for test in $(BAD_LINK_TESTS); do \
	    log=$(TB_DIR)/bad_link/events200/$$test.seed$(SEED).log; \
	    if grep -q '^PASS' $$log 2> /dev/null; then echo "PASS  bad_link_$$test seed $(SEED)"; \
	    else echo "FAIL  bad_link_$$test seed $(SEED) (log: $$log)"; failed=$$((failed + 1)); fi; \
	  done; echo "$$(($(words $(BAD_LINK_TESTS)) - failed)) passed, $$failed failed"; [ $$failed -eq 0 ]

# efficiency, fit accuracy and isolation from the logged track words of generated events
MEAS_SIZE ?= quick
ifeq ($(MEAS_SIZE),full)
MEAS_DIR = $(BUILD)/meas/full
MEAS_EFF_EVENTS := 1000
MEAS_FIT_EVENTS := 500
MEAS_ISO_EVENTS := 200
MEAS_TIMEOUT := 14400
else
MEAS_DIR = $(BUILD)/meas/quick/seed$(SEED)
MEAS_EFF_EVENTS := 4
MEAS_FIT_EVENTS := 4
MEAS_ISO_EVENTS := 4
MEAS_TIMEOUT := $(RUN_TIMEOUT)
endif
MEAS_GEN := python3 dv/gen/gen_events.py --tracks 8 --pt-min 2
MEAS_PY := python3 dv/gen/measure.py
MEAS_FLOOD_REGION := 2
MEAS_FLOOD_TYPE_REGION := 5

# one stub file of MEAS_DIR through the bench, logging its track words
define meas_run
nice timeout -k 10 $(MEAS_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=case +CASE=$(MEAS_DIR)/$(1).stubs \
  +TRACKS=$(MEAS_DIR)/$(1).trk > $(MEAS_DIR)/$(1).log 2>&1 && grep -q '^PASS' $(MEAS_DIR)/$(1).log \
  || { tail -3 $(MEAS_DIR)/$(1).log; echo "FAIL bench run $(1)"; exit 1; }
endef

.PHONY: measure meas-efficiency meas-fit meas-isolation

meas-efficiency: | $(TB_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/eff.*
	$(MEAS_GEN) $(MEAS_DIR)/eff.stubs --truth $(MEAS_DIR)/eff.json --events $(MEAS_EFF_EVENTS) \
	  --fill 0.6 --seed 21
	$(call meas_run,eff)
	$(MEAS_PY) efficiency $(MEAS_DIR)/eff.json $(MEAS_DIR)/eff.trk | tee $(MEAS_DIR)/eff.rows; \
	  exit $${PIPESTATUS[0]}

meas-fit: | $(TB_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/fit.*
	$(MEAS_GEN) $(MEAS_DIR)/fit.stubs --truth $(MEAS_DIR)/fit.json --events $(MEAS_FIT_EVENTS) \
	  --seed 22
	$(call meas_run,fit)
	$(MEAS_PY) fit $(MEAS_DIR)/fit.json $(MEAS_DIR)/fit.trk | tee $(MEAS_DIR)/fit.rows; \
	  exit $${PIPESTATUS[0]}

# the fit accuracy of meas-fit's full-size events split by cause from the model alone,
# CHIP=<track log> of the same events also checks the bit-true fit against the chip
FIT_SPLIT_DIR = $(BUILD)/split

.PHONY: fit-split

fit-split:
	@mkdir -p $(FIT_SPLIT_DIR)
	$(MEAS_GEN) $(FIT_SPLIT_DIR)/fit.stubs --truth $(FIT_SPLIT_DIR)/fit.json --events 500 --seed 22
	python3 dv/gen/fit_split.py $(FIT_SPLIT_DIR)/fit.json $(if $(CHIP),--chip $(CHIP)) \
	  | tee $(FIT_SPLIT_DIR)/split.rows; exit $${PIPESTATUS[0]}

# the region flood takes 1,024 stubs, so the events are filled to 30 % to leave room on the links
meas-isolation: | $(TB_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/{base,region,type,iso}.*
	$(MEAS_GEN) $(MEAS_DIR)/base.stubs --events $(MEAS_ISO_EVENTS) --fill 0.3 --seed 23
	$(MEAS_GEN) $(MEAS_DIR)/region.stubs --truth $(MEAS_DIR)/region.json \
	  --events $(MEAS_ISO_EVENTS) --fill 0.3 --seed 23 --flood $(MEAS_FLOOD_REGION)
	$(MEAS_GEN) $(MEAS_DIR)/type.stubs --truth $(MEAS_DIR)/type.json \
	  --events $(MEAS_ISO_EVENTS) --fill 0.3 --seed 23 --flood $(MEAS_FLOOD_TYPE_REGION) --flood-type 0
	$(call meas_run,base)
	$(call meas_run,region)
	$(call meas_run,type)
	{ $(MEAS_PY) isolation $(MEAS_DIR)/region.json $(MEAS_DIR)/base.trk $(MEAS_DIR)/region.trk \
	    --region $(MEAS_FLOOD_REGION); first=$$?; \
	  $(MEAS_PY) isolation $(MEAS_DIR)/type.json $(MEAS_DIR)/base.trk $(MEAS_DIR)/type.trk \
	    --region $(MEAS_FLOOD_TYPE_REGION) --type 0; second=$$?; \
	  exit $$((first | second)); } | tee $(MEAS_DIR)/iso.rows; exit $${PIPESTATUS[0]}

# all three at full size, about 50 minutes, then one table
measure: | $(TB_SIM)
	@mkdir -p $(BUILD)/meas/full
	@$(MAKE) -s -k -j 3 meas-efficiency meas-fit meas-isolation MEAS_SIZE=full \
	  > $(BUILD)/meas/full/make.log 2>&1; status=$$?; \
	  printf '%-34s %-30s %-22s %s\n' Item Value Target Result; \
	  cat $(BUILD)/meas/full/{eff,fit,iso}.rows 2>/dev/null; \
	  [ $$status -eq 0 ] || echo "FAIL missed target or failed run, log $(BUILD)/meas/full/make.log"; \
	  exit $$status
