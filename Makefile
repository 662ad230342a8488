SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# ccache, where installed, keeps the Verilator runtime and unchanged classes between builds. Its
# cache sits in the build folder, because CI starts with an empty HOME.
ifndef OBJCACHE
OBJCACHE := $(if $(shell command -v ccache 2> /dev/null),ccache)
endif
export OBJCACHE
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR

# KEEP_OBJECTS=0 leaves only the binary and the logs in a bench folder once it is linked, as in
# CI, where the generated code and objects of every bench would fill the disk
KEEP_OBJECTS ?= 1
trim_objects = $(if $(filter 0,$(KEEP_OBJECTS)),find $(1) -maxdepth 1 -type f ! -name sim ! -name '*.log' -delete)

PROMPT_F := rtl/gct_prompt.f
DISPLACED_F := rtl/gct_displaced.f
LINT_FLAGS := --lint-only -Wall -Irtl rtl/lint_waivers.vlt
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
             --x-assign unique --x-initial unique -Irtl -Idv \
             -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +SEED=$(SEED)
SEEDS ?= 1 2
TB_SEEDS ?= 1
LONG_SEEDS ?= 1 2 3 4 5 6 7 8 9 10
RUN_TIMEOUT ?= 1800

# a run passes on exit code 0 with a PASS line in its log, with rc set by the recipe
define run_result
if [ $$rc -eq 124 ] || [ $$rc -eq 137 ] || [ $$rc -eq 152 ]; then \
  echo "FAIL timeout after $(RUN_TIMEOUT) s or at the CPU limit"; exit 1; fi; \
  [ $$rc -eq 0 ] && grep -q '^PASS' $(1)
endef

# COVERAGE=1 instruments every build and keeps one data file a test in $(BUILD)/coverage
COVERAGE ?= 0
COV_DIR := $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
$(shell mkdir -p $(COV_DIR))
endif

# every bench is rebuilt when COVERAGE changes
COV_STAMP := $(BUILD)/coverage_flag.txt
ifneq ($(shell cat $(COV_STAMP) 2> /dev/null),$(COVERAGE))
$(shell mkdir -p $(BUILD) && echo $(COVERAGE) > $(COV_STAMP))
endif

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: ci lint elab lint-prompt lint-displaced elab-prompt elab-displaced test seeds coverage unit-tests mutants eqy-tables synth pnr clean cases

ci:
	dv/ci.sh

# both builds, the displaced one by the top-level parameter, which Verilator takes as a number and
# slang as the enum name
lint: lint-prompt lint-displaced

lint-prompt:
	$(VERILATOR) $(LINT_FLAGS) -f $(PROMPT_F) --top-module gct_top
	$(SLANG) -Irtl -f $(PROMPT_F) --top gct_top --error-limit=20

lint-displaced:
	$(VERILATOR) $(LINT_FLAGS) -f $(DISPLACED_F) --top-module gct_top -GBuild=1
	$(SLANG) -Irtl -f $(DISPLACED_F) --top gct_top -G Build=gct_pkg::BUILD_DISPLACED --error-limit=20

elab: elab-prompt elab-displaced

elab-prompt:
	$(MAKE) -j $(JOBS) -f syn/elab.mk BUILD=$(BUILD) elab-units elab-top

elab-displaced:
	$(MAKE) -j $(JOBS) -f syn/elab.mk BUILD=$(BUILD) elab-displaced

# one unit testbench, dv/unit/NAME/files.f with top module tb_NAME, run on SEED
UNIT_DEPS := $(wildcard rtl/*.sv rtl/*.svh dv/unit/*/*.sv dv/unit/*/*.svh dv/unit/*/files.f dv/tb/tb_const_bus.sv \
             dv/formal/*.sv dv/formal/*.svh dv/model/*.sv dv/coverage/coverage.vlt) $(COV_STAMP)

# kept after a run, because make would delete it as an intermediate of unit-%
.PRECIOUS: $(BUILD)/unit/%/sim

# a unit bench compiles as one file, which takes about two thirds of the time of the precompiled
# header and split files. A bench that the mutant table runs compiles as split files when ccache
# is there, because a mutant then recompiles only the few files its change touches. Output groups
# are turned off for it, because -j would otherwise join the split files again.
MUTANT_TESTS := $(shell awk -F'\t' '!/^\#/ && NF >= 8 { print $$8 }' dv/mutants/mutants.tsv 2> /dev/null)
unit_split = $(if $(OBJCACHE),$(if $(filter $(1),$(MUTANT_TESTS)),1,0),0)
unit_groups = $(if $(filter 1,$(call unit_split,$(1))),--output-groups 0)

# the benches with the longest runs compile their fast code at -Og
FAST_OPT ?= -Og
UNIT_OPT_FAST ?= match arb_sat match_t11
unit_opt = $(if $(filter $(1),$(UNIT_OPT_FAST)),-MAKEFLAGS "OPT_FAST=$(FAST_OPT)")

$(BUILD)/unit/%/sim: $(UNIT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -MAKEFLAGS "VM_PARALLEL_BUILDS=$(call unit_split,$*)" $(call unit_opt,$*) \
	  $(call unit_groups,$*) \
	  -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(@D) -o sim > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }
	@$(call trim_objects,$(@D))

unit-%: $(BUILD)/unit/%/sim
	cd $(BUILD)/unit/$* && timeout -k 10 $(RUN_TIMEOUT) ./sim $(RUN_FLAGS) > seed$(SEED).log 2>&1; \
	  rc=$$?; tail -5 seed$(SEED).log; $(call run_result,seed$(SEED).log)

unit-tests: $(addprefix unit-,$(UNIT_TESTS))

-include dv/tb/tb.mk
-include dv/gate/gate.mk
-include dv/formal/formal.mk

# seed 1 keeps the plain name that the coverage report reads, and runs of the displaced bench
# keep their own files
COV_NAME = $(1)$(if $(filter-out 1,$(SEED)),.seed$(SEED)).dat
TB_COV_PREFIX = $(if $(filter displaced,$(TB_BUILD)),displaced-)
ifeq ($(COVERAGE),1)
unit-%: private RUN_FLAGS += +verilator+coverage+file+$(COV_DIR)/$(call COV_NAME,$@)
tb-%: private TB_RUN_FLAGS += +verilator+coverage+file+$(COV_DIR)/$(TB_COV_PREFIX)$(call COV_NAME,$@)
meas-%: private TB_RUN_FLAGS += +verilator+coverage+file+$(COV_DIR)/$(TB_COV_PREFIX)$(call COV_NAME,$@)
endif

ifdef TB_SIM
$(TB_SIM): $(COV_STAMP) $(wildcard dv/coverage/coverage.vlt)
endif

test:
	BUILD=$(BUILD) COVERAGE=$(COVERAGE) SEEDS="$(SEEDS)" TB_SEEDS="$(TB_SEEDS)" dv/run_tests.sh

seeds:
	BUILD=$(BUILD) COVERAGE=$(COVERAGE) SEEDS="$(LONG_SEEDS)" TB_SEEDS="$(LONG_SEEDS)" dv/run_tests.sh

coverage:
	BUILD=$(BUILD) dv/coverage/report.sh

# a fault planted in the reference model of a copy of the tree, which dmeas-efficiency must report
# as failed and not as a known failure, not run in ci
PLANT_DIR = $(abspath $(BUILD))/planted
PLANT_FILE := dv/model/gct_model_pkg.sv
PLANT_LINE := word.z0 = track.par.z0;
PLANT_FAULT := word.z0 = track.par.z0 ^ 1;

.PHONY: meas-fault-check
meas-fault-check:
	rm -rf $(PLANT_DIR) && mkdir -p $(PLANT_DIR)
	cp -r Makefile dv rtl $(PLANT_DIR)
	sed -i 's/$(PLANT_LINE)/$(PLANT_FAULT)/' $(PLANT_DIR)/$(PLANT_FILE)
	grep -qF '$(PLANT_FAULT)' $(PLANT_DIR)/$(PLANT_FILE) || { echo "FAIL no fault planted"; exit 1; }
	cd $(PLANT_DIR) && ONLY=dmeas-efficiency DISPLACED=1 KEEP_OBJECTS=0 TB_SEEDS=1 PARALLEL=$${PARALLEL:-2} \
	  dv/run_tests.sh > run.log 2>&1; grep dmeas-efficiency $(PLANT_DIR)/run.log; \
	  grep -q '^FAIL  dmeas-efficiency' $(PLANT_DIR)/run.log \
	  && ! grep -q '^KNOWN dmeas-efficiency' $(PLANT_DIR)/run.log \
	  || { echo "FAIL a model fault in dmeas-efficiency is not reported as failed"; exit 1; }
	@echo "PASS a model fault in dmeas-efficiency is reported as failed"

# instrumented run of every test, then the report, which runs even when a test failed
.PHONY: coverage-run
coverage-run:
	@status=0; \
	BUILD=$(BUILD) COVERAGE=1 PARALLEL=$${PARALLEL:-2} dv/run_tests.sh || status=1; \
	BUILD=$(BUILD) dv/coverage/report.sh || status=1; \
	exit $$status

mutants:
	dv/mutants/run.sh

# units with table copies against the RTL of commit GOLD
eqy-tables:
	BUILD=$(BUILD) dv/eqy/tables/run.sh $(GOLD)

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr-all

clean:
	rm -rf $(BUILD)

# a simulator fault kept in dv/tests/cases, run as written and with WORKAROUND defined, passes when
# the workaround gives the right result and says whether the fault is still there
repro-%:
	@mkdir -p $(BUILD)/repro/$*/fault $(BUILD)/repro/$*/workaround
	@$(VERILATOR) $(SIM_FLAGS) dv/tests/cases/$*.sv --top-module $* --Mdir $(BUILD)/repro/$*/fault \
	  -o sim > $(BUILD)/repro/$*/fault/build.log 2>&1 || { tail -30 $(BUILD)/repro/$*/fault/build.log; exit 1; }
	@$(VERILATOR) $(SIM_FLAGS) +define+WORKAROUND dv/tests/cases/$*.sv --top-module $* \
	  --Mdir $(BUILD)/repro/$*/workaround -o sim > $(BUILD)/repro/$*/workaround/build.log 2>&1 \
	  || { tail -30 $(BUILD)/repro/$*/workaround/build.log; exit 1; }
	@cd $(BUILD)/repro/$*/fault && if ./sim > run.log 2>&1 && grep -q '^PASS' run.log; then \
	  echo "fault gone, the workaround can be removed"; else echo "fault present"; fi
	@cd $(BUILD)/repro/$*/workaround && ./sim > run.log 2>&1; rc=$$?; \
	  [ $$rc -eq 0 ] && grep -q '^PASS' run.log && echo "workaround passes" \
	  || { echo "FAIL workaround"; exit 1; }

# pulls of the double-precision five-parameter fit on generated displaced tracks, not run in ci
.PHONY: fit5-check
fit5-check:
	cd dv/gen && python3 fit5.py --tracks 2000 --d0-max 20 --seed 1

# committed directed inputs, regenerated from fixed seeds
CASES := dv/tests/cases
cases:
	cd dv/gen && python3 gen_events.py ../tests/cases/smoke.stubs --events 4 --tracks 2 --seed 1
	cd dv/gen && python3 gen_events.py ../tests/cases/tracks.stubs --events 8 --tracks 12 --seed 2
	cd dv/gen && python3 gen_events.py ../tests/cases/pileup.stubs --events 6 --tracks 8 \
	  --occupancy 0.3 --empty-every 3 --seed 3
	cd dv/gen && python3 gen_events.py ../tests/cases/boundary.stubs --events 4 --tracks 1 \
	  --edge --pt-min 10 --seed 4
