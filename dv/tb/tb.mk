# TB_BUILD=displaced builds the bench on the displaced build of gct_top in a folder of its own,
# with the reference model of that build and its own test list
TB_BUILD ?= $(if $(filter displaced,$(MEAS_BUILD)),displaced,prompt)
ifeq ($(TB_BUILD),displaced)
TB_DIR := $(BUILD)/tb_displaced
TB_RTL_F := rtl/gct_displaced.f
TB_LIST := dv/tb/tests_displaced.txt
TB_DEFINES := +define+GCT_TB_DISPLACED
else ifeq ($(TB_BUILD),prompt)
TB_DIR := $(BUILD)/tb
TB_RTL_F := rtl/gct_prompt.f
TB_LIST := dv/tb/tests.txt
TB_DEFINES :=
else
$(error TB_BUILD is prompt or displaced)
endif
TB_FILES := -f $(TB_RTL_F) dv/model/gct_model_pkg.sv -f dv/tb/tb_files.f
TB_SIM := $(TB_DIR)/sim
TB_TESTS := $(shell grep -v '^\#' $(TB_LIST))
# included from the Makefile, whose simulation and run flags it shares
TB_FLAGS := $(SIM_FLAGS) --timescale 1ns/1ps $(TB_DEFINES)
# the fast code compiles at FAST_OPT except the file of the initial blocks of tb_top, which holds
# every test as one coroutine and takes minutes above -O0. That file is compiled without the
# precompiled header, which gcc rejects at another level, and its settings are private so that the
# header is still built at FAST_OPT. Four output groups keep the file apart for every job count.
TB_SELECTOR := Vtb_top_tb_top__0.o
TB_OPT_FLAGS := --output-groups 4 -MAKEFLAGS "OPT_FAST=$(FAST_OPT) \
  '--eval=$(TB_SELECTOR): private override OPT_FAST := -O0' \
  '--eval=$(TB_SELECTOR): private override VK_PCH_I_FAST :='"
TB_RUN_FLAGS := $(RUN_FLAGS)
TB_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/model/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f)

.PHONY: tb-build tb-tests

tb-build: $(TB_SIM)

# the displaced build elaborates at the top level, which switches its tests on in make test
.PHONY: tb-displaced-elab
tb-displaced-elab:
	@test -f rtl/gct_displaced.f || { echo "rtl/gct_displaced.f does not exist"; exit 1; }
	$(SLANG) -Irtl -f rtl/gct_displaced.f --top gct_top -G Build=gct_pkg::BUILD_DISPLACED \
	  --error-limit=20

$(TB_SIM): $(TB_DEPS)
	@test -f $(TB_RTL_F) || { echo "FAIL $(TB_RTL_F) does not exist"; exit 1; }
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_FLAGS) $(TB_OPT_FLAGS) $(TB_FILES) --top-module tb_top --Mdir $(TB_DIR) -o sim \
	  > $(TB_DIR)/build.log 2>&1 || { tail -30 $(TB_DIR)/build.log; exit 1; }
	@$(call trim_objects,$(TB_DIR))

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

# readout isolation on 200 events on SEED, outside make test
READOUT_LONG_DIR = $(TB_DIR)/readout
READOUT_LONG_TIMEOUT ?= 7200

.PHONY: readout-long
readout-long: | $(TB_SIM)
	@mkdir -p $(READOUT_LONG_DIR)
	timeout -k 10 $(READOUT_LONG_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=readout_isolation +EVENTS=200 \
	  > $(READOUT_LONG_DIR)/long.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -3 $(READOUT_LONG_DIR)/long.seed$(SEED).log; $(call run_result,$(READOUT_LONG_DIR)/long.seed$(SEED).log)

# displaced tracks of the event generator, new events on every seed
D0_TRACKS_DIR = $(TB_DIR)/d0_tracks
D0_TRACKS_GEN := python3 dv/gen/gen_events.py --events 6 --tracks 6 --pt-min 2 --d0-max 20

tb-d0_tracks: | $(TB_SIM)
	@mkdir -p $(D0_TRACKS_DIR)
	$(D0_TRACKS_GEN) $(D0_TRACKS_DIR)/seed$(SEED).stubs --seed $(SEED)
	timeout -k 10 $(RUN_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=d0_tracks \
	  +CASE=$(D0_TRACKS_DIR)/seed$(SEED).stubs > $(TB_DIR)/d0_tracks.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -5 $(TB_DIR)/d0_tracks.seed$(SEED).log; $(call run_result,$(TB_DIR)/d0_tracks.seed$(SEED).log)

# swaps requested at every one of the 72 slot positions on SEED, outside make test
.PHONY: swap-tables-long
swap-tables-long: | $(TB_SIM)
	@mkdir -p $(TB_DIR)/swap
	timeout -k 10 $(READOUT_LONG_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=swap_tables +POSITIONS=72 \
	  > $(TB_DIR)/swap/long.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -3 $(TB_DIR)/swap/long.seed$(SEED).log; $(call run_result,$(TB_DIR)/swap/long.seed$(SEED).log)

# spy isolation on 200 events on SEED, outside make test
.PHONY: spy-long
spy-long: | $(TB_SIM)
	@mkdir -p $(READOUT_LONG_DIR)
	timeout -k 10 $(READOUT_LONG_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=spy_isolation +EVENTS=200 \
	  > $(READOUT_LONG_DIR)/spy.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -3 $(READOUT_LONG_DIR)/spy.seed$(SEED).log; $(call run_result,$(READOUT_LONG_DIR)/spy.seed$(SEED).log)

# spy capture of every third event by every rule, on 120 events of up to 1,500 pile-up stubs on
# SEED with both streams always ready, outside make test
.PHONY: spy-full-long
spy-full-long: | $(TB_SIM)
	@mkdir -p $(READOUT_LONG_DIR)
	timeout -k 10 $(READOUT_LONG_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=spy_every_full +EVENTS=120 \
	  > $(READOUT_LONG_DIR)/spy_full.seed$(SEED).log 2>&1; rc=$$?; \
	  tail -3 $(READOUT_LONG_DIR)/spy_full.seed$(SEED).log; \
	  $(call run_result,$(READOUT_LONG_DIR)/spy_full.seed$(SEED).log)

# grant shares of the arbiter over saturated events, one run per weight set given as one digit per
# seed type, outside make test. 44111111 is the most unequal set of eight types that the constants
# check accepts, because a weight above 2 passes it only when one round of the weights takes 13 or
# 14 of the 14 grants of a region, and 41111111111 is that of the eleven types of the displaced
# build.
FAIR_EVENTS ?= 1000
FAIR_JOBS ?= 2
ifeq ($(TB_BUILD),displaced)
FAIR_SETS := 11111111111 21111111111 22211111111 41111111111 32111111111
FAIR_DIR = $(BUILD)/fairness_displaced
else
FAIR_SETS := 11111111 22221111 44111111 43211111
FAIR_DIR = $(BUILD)/fairness
endif
FAIR_TIMEOUT ?= 14400

.PHONY: fairness

fair-%: | $(TB_SIM)
	@mkdir -p $(FAIR_DIR)
	timeout -k 10 $(FAIR_TIMEOUT) $(TB_SIM) $(TB_RUN_FLAGS) +TEST=fairness +WEIGHTS=$* \
	  +EVENTS=$(FAIR_EVENTS) > $(FAIR_DIR)/$*.log 2>&1; rc=$$?; \
	  tail -3 $(FAIR_DIR)/$*.log; $(call run_result,$(FAIR_DIR)/$*.log)

# a weight set without its row, or whose run failed, fails the whole measurement
fairness: | $(TB_SIM)
	@mkdir -p $(FAIR_DIR)
	@$(MAKE) -s -k -j $(FAIR_JOBS) $(addprefix fair-,$(FAIR_SETS)) > $(FAIR_DIR)/make.log 2>&1; \
	  status=$$?; \
	  for set in $(FAIR_SETS); do \
	    grep -h '^fairness ' $(FAIR_DIR)/$$set.log 2> /dev/null \
	      || { echo "fairness $$set: no result, log $(FAIR_DIR)/$$set.log"; status=1; }; \
	  done; \
	  [ $$status -eq 0 ] || echo "FAIL a share missed its weight or a run failed, log $(FAIR_DIR)/make.log"; \
	  exit $$status

# efficiency, fit accuracy and isolation from the logged track words of generated events
MEAS_SIZE ?= quick
ifeq ($(MEAS_SIZE),full)
MEAS_DIR = $(MEAS_FULL_DIR)
MEAS_EFF_EVENTS := 1000
MEAS_FIT_EVENTS := 500
MEAS_ISO_EVENTS := 200
MEAS_FLOOD_REGIONS := 0 1 2 3 4 5 6 7
MEAS_FLOOD_TYPES = 0 1 2 3 4 5 6 7 $(if $(MEAS_BUILD_DIR),8 9 10)
MEAS_TIMEOUT := 14400
else
MEAS_DIR = $(BUILD)/meas$(MEAS_MODEL_DIR)$(MEAS_BUILD_DIR)/quick/seed$(SEED)
MEAS_EFF_EVENTS := 4
MEAS_FIT_EVENTS := 4
MEAS_ISO_EVENTS := 4
MEAS_FLOOD_REGIONS := 2
MEAS_FLOOD_TYPES = $(if $(MEAS_BUILD_DIR),8,0)
MEAS_TIMEOUT := $(RUN_TIMEOUT)
endif
MEAS_GEN := python3 dv/gen/gen_events.py --tracks 8 --pt-min 2
MEAS_PY := python3 dv/gen/measure.py
MEAS_EFF_SEED ?= 21
MEAS_FLOOD_TYPE_REGION := 5

# MEAS_ON=model runs the events through the reference model alone instead of the chip, with the
# quotas, weights and caps of MODEL_ARGS (+MATCH_QUOTA=12,12,... +FIT_QUOTA=... +WEIGHT=...
# +REGION_CAP=n) in place of the defaults, and MEAS_EFF_SEED selects other efficiency events
MEAS_ON ?= chip
MODEL_DIR = $(BUILD)/model_run
ifeq ($(MEAS_ON),model)
MEAS_SIM = $(MODEL_DIR)/sim
MEAS_MODEL_HASH = $(if $(MODEL_ARGS),/$(shell echo '$(MODEL_ARGS)' | md5sum | cut -c1-8))
MEAS_MODEL_DIR = /model$(MEAS_MODEL_HASH)
else
MEAS_SIM = $(TB_SIM)
endif

# MEAS_BUILD=displaced measures the displaced build, on the bench of TB_BUILD=displaced or on the
# model, with signal tracks whose d0 is drawn evenly over the configured range of 20 mm and the
# three triplet types flooded as well
MEAS_BUILD ?= prompt
MEAS_RUNS := meas-efficiency meas-fit meas-isolation
ifeq ($(MEAS_BUILD),displaced)
MEAS_BUILD_DIR := /displaced
MEAS_SIGNAL := --d0-max 20
MEAS_BUILD_ARGS := +BUILD=displaced
MEAS_PY_BUILD := --build displaced
endif

$(MODEL_DIR)/sim: rtl/gct_pkg.sv rtl/gct_const_pkg.sv dv/model/gct_model_pkg.sv dv/gen/model_run.sv
	@mkdir -p $(MODEL_DIR)
	$(VERILATOR) $(SIM_FLAGS) rtl/gct_pkg.sv rtl/gct_const_pkg.sv dv/model/gct_model_pkg.sv \
	  dv/gen/model_run.sv --top-module model_run --Mdir $(MODEL_DIR) -o sim \
	  > $(MODEL_DIR)/build.log 2>&1 || { tail -30 $(MODEL_DIR)/build.log; exit 1; }

# one stub file of MEAS_DIR through the bench, logging its track words, as a recipe line or as a
# shell condition inside a loop, at low priority unless MEAS_NICE is cleared
MEAS_NICE ?= nice
define meas_run_shell
{ $(MEAS_NICE) timeout -k 10 $(MEAS_TIMEOUT) $(MEAS_SIM) $(TB_RUN_FLAGS) +TEST=case \
  +CASE=$(MEAS_DIR)/$(1).stubs +TRACKS=$(MEAS_DIR)/$(1).trk \
  $(if $(MEAS_MODEL_DIR),$(MODEL_ARGS) $(MEAS_BUILD_ARGS)) \
  > $(MEAS_DIR)/$(1).log 2>&1 && grep -q '^PASS' $(MEAS_DIR)/$(1).log \
  || { tail -3 $(MEAS_DIR)/$(1).log; echo "FAIL $(MEAS_ON) run $(1)"; false; }; }
endef
meas_run = $(call meas_run_shell,$(1)) || exit 1

.PHONY: measure meas-efficiency meas-fit meas-isolation meas-efficiency.bench meas-fit.bench

# the bench step of efficiency and fit accuracy has a target of its own, which make test runs and
# reports apart from the verdict of measure.py
meas-efficiency.bench: | $(MEAS_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/eff.*
	$(MEAS_GEN) $(MEAS_DIR)/eff.stubs --truth $(MEAS_DIR)/eff.json --events $(MEAS_EFF_EVENTS) \
	  --fill 0.6 --seed $(MEAS_EFF_SEED) $(MEAS_SIGNAL)
	$(call meas_run,eff)

meas-efficiency: meas-efficiency.bench
	$(MEAS_PY) efficiency $(MEAS_DIR)/eff.json $(MEAS_DIR)/eff.trk $(MEAS_PY_BUILD) \
	  | tee $(MEAS_DIR)/eff.rows; \
	  exit $${PIPESTATUS[0]}

meas-fit.bench: | $(MEAS_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/fit.*
	$(MEAS_GEN) $(MEAS_DIR)/fit.stubs --truth $(MEAS_DIR)/fit.json --events $(MEAS_FIT_EVENTS) \
	  --seed 22 $(MEAS_SIGNAL)
	$(call meas_run,fit)

meas-fit: meas-fit.bench
	$(MEAS_PY) fit $(MEAS_DIR)/fit.json $(MEAS_DIR)/fit.trk $(MEAS_PY_BUILD) \
	  | tee $(MEAS_DIR)/fit.rows; \
	  exit $${PIPESTATUS[0]}

# the fit accuracy of meas-fit's full-size events split by cause from the model alone,
# CHIP=<track log> of the same events also checks the bit-true fit against the chip, and
# MEAS_BUILD=displaced splits the five-parameter fit of tracks seeded by triplet type 8
FIT_SPLIT_DIR = $(BUILD)/split$(MEAS_BUILD_DIR)

.PHONY: fit-split

fit-split:
	@mkdir -p $(FIT_SPLIT_DIR)
	$(MEAS_GEN) $(FIT_SPLIT_DIR)/fit.stubs --truth $(FIT_SPLIT_DIR)/fit.json --events 500 --seed 22 \
	  $(MEAS_SIGNAL)
	python3 dv/gen/fit_split.py $(FIT_SPLIT_DIR)/fit.json $(if $(CHIP),--chip $(CHIP)) \
	  $(MEAS_PY_BUILD) \
	  | tee $(FIT_SPLIT_DIR)/split.rows; exit $${PIPESTATUS[0]}

# each region and each seed type of one region flooded in turn, in events that carry a track at
# every region edge, and the region flood takes 1,024 stubs, so the events are filled to 30 %
MEAS_ISO_GEN = $(MEAS_GEN) --events $(MEAS_ISO_EVENTS) --fill 0.3 --seed 23 --edge-tracks 1 \
  $(MEAS_SIGNAL)
MEAS_ISO_RUNS = base $(addprefix region,$(MEAS_FLOOD_REGIONS)) $(addprefix type,$(MEAS_FLOOD_TYPES))

.PHONY: meas-iso-base

meas-iso-base: | $(MEAS_SIM)
	$(MEAS_ISO_GEN) $(MEAS_DIR)/base.stubs --truth $(MEAS_DIR)/base.json
	$(call meas_run,base)

meas-iso-region%: | $(MEAS_SIM)
	$(MEAS_ISO_GEN) $(MEAS_DIR)/region$*.stubs --truth $(MEAS_DIR)/region$*.json --flood $*
	$(call meas_run,region$*)

meas-iso-type%: | $(MEAS_SIM)
	$(MEAS_ISO_GEN) $(MEAS_DIR)/type$*.stubs --truth $(MEAS_DIR)/type$*.json \
	  --flood $(MEAS_FLOOD_TYPE_REGION) --flood-type $*
	$(call meas_run,type$*)

# the runs share the job slots of the calling make, which has built the bench already, and a run
# without its PASS line has no row
meas-isolation: | $(MEAS_SIM)
	@mkdir -p $(MEAS_DIR) && rm -f $(MEAS_DIR)/{base,region*,type*,iso}.*
	@$(MAKE) -s -k -o $(MEAS_SIM) $(addprefix meas-iso-,$(MEAS_ISO_RUNS)); status=$$?; \
	  passed() { grep -q '^PASS' $(MEAS_DIR)/$$1.log 2> /dev/null \
	    || { echo "FAIL no isolation row for $$1, log $(MEAS_DIR)/$$1.log"; false; }; }; \
	  for region in $(MEAS_FLOOD_REGIONS); do \
	    passed base && passed region$$region && $(MEAS_PY) isolation $(MEAS_DIR)/region$$region.json \
	      $(MEAS_DIR)/base.trk $(MEAS_DIR)/region$$region.trk --region $$region $(MEAS_PY_BUILD) \
	      >> $(MEAS_DIR)/iso.rows || status=1; \
	  done; \
	  for type in $(MEAS_FLOOD_TYPES); do \
	    passed base && passed type$$type && $(MEAS_PY) isolation $(MEAS_DIR)/type$$type.json \
	      $(MEAS_DIR)/base.trk $(MEAS_DIR)/type$$type.trk --region $(MEAS_FLOOD_TYPE_REGION) \
	      --type $$type $(MEAS_PY_BUILD) >> $(MEAS_DIR)/iso.rows || status=1; \
	  done; \
	  passed base && $(MEAS_PY) duplicates $(MEAS_DIR)/base.json $(MEAS_DIR)/base.trk $(MEAS_PY_BUILD) \
	    >> $(MEAS_DIR)/iso.rows || status=1; \
	  cat $(MEAS_DIR)/iso.rows; exit $$status

# all three at full size, MEAS_JOBS simulations at a time, then one table
MEAS_FULL_DIR = $(BUILD)/meas$(MEAS_MODEL_DIR)$(MEAS_BUILD_DIR)/full
MEAS_JOBS ?= 3

measure: | $(MEAS_SIM)
	@mkdir -p $(MEAS_FULL_DIR)
	@$(MAKE) -s -k -j $(MEAS_JOBS) $(MEAS_RUNS) MEAS_SIZE=full \
	  > $(MEAS_FULL_DIR)/make.log 2>&1; status=$$?; \
	  printf '%-34s %-30s %-22s %s\n' Item Value Target Result; \
	  cat $(MEAS_FULL_DIR)/{eff,fit,iso}.rows 2>/dev/null; \
	  [ $$status -eq 0 ] || echo "FAIL missed target or failed run, log $(MEAS_FULL_DIR)/make.log"; \
	  exit $$status
