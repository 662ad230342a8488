SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

# ccache, where installed, keeps the Verilator runtime and unchanged classes between builds
ifndef OBJCACHE
OBJCACHE := $(if $(shell command -v ccache 2> /dev/null),ccache)
endif
export OBJCACHE

PROMPT_F := rtl/gct_prompt.f
LINT_FLAGS := --lint-only -Wall -Irtl rtl/lint_waivers.vlt
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
             --x-assign unique --x-initial unique -Irtl -Idv \
             -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# COVERAGE=1 instruments every build and keeps one data file a test in $(BUILD)/coverage
COVERAGE ?= 0
COV_DIR := $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user dv/coverage/coverage.vlt
$(shell mkdir -p $(COV_DIR))
endif

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: ci lint elab test coverage unit-tests mutants synth pnr clean cases

ci:
	dv/ci.sh

lint:
	$(VERILATOR) $(LINT_FLAGS) -f $(PROMPT_F) --top-module gct_top
	$(SLANG) -Irtl -f $(PROMPT_F) --top gct_top --error-limit=20

elab:
	$(MAKE) -j $(JOBS) -f syn/elab.mk BUILD=$(BUILD) elab-units elab-top

# one unit testbench, dv/unit/NAME/files.f with top module tb_NAME
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	cd $(BUILD)/unit/$* && ./sim $(RUN_FLAGS) > run.log 2>&1; rc=$$?; \
	  tail -5 run.log; [ $$rc -eq 0 ] && grep -q '^PASS' run.log

unit-tests: $(addprefix unit-,$(UNIT_TESTS))

-include dv/tb/tb.mk
-include dv/formal/formal.mk

ifeq ($(COVERAGE),1)
unit-%: private RUN_FLAGS += +verilator+coverage+file+$(COV_DIR)/unit-$*.dat
tb-%: private TB_RUN_FLAGS += +verilator+coverage+file+$(COV_DIR)/tb-$*.dat
endif

# the bench is rebuilt when COVERAGE changes
ifdef TB_SIM
COV_STAMP := $(BUILD)/coverage_flag.txt
ifneq ($(shell cat $(COV_STAMP) 2> /dev/null),$(COVERAGE))
$(shell mkdir -p $(BUILD) && echo $(COVERAGE) > $(COV_STAMP))
endif
$(TB_SIM): $(COV_STAMP) dv/coverage/coverage.vlt
endif

test:
	BUILD=$(BUILD) COVERAGE=$(COVERAGE) dv/run_tests.sh

coverage:
	BUILD=$(BUILD) dv/coverage/report.sh

mutants:
	dv/mutants/run.sh

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr-all

clean:
	rm -rf $(BUILD)

# committed directed inputs, regenerated from fixed seeds
CASES := dv/tests/cases
cases:
	cd dv/gen && python3 gen_events.py ../tests/cases/smoke.stubs --events 4 --tracks 2 --seed 1
	cd dv/gen && python3 gen_events.py ../tests/cases/tracks.stubs --events 8 --tracks 12 --seed 2
	cd dv/gen && python3 gen_events.py ../tests/cases/pileup.stubs --events 6 --tracks 8 \
	  --occupancy 0.3 --empty-every 3 --seed 3
	cd dv/gen && python3 gen_events.py ../tests/cases/boundary.stubs --events 4 --tracks 1 \
	  --edge --pt-min 10 --seed 4
