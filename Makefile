SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

PROMPT_F := rtl/gct_prompt.f
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-lint -Wno-style -Wno-fatal \
             --x-assign unique --x-initial unique -Irtl -Idv
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: lint test elab unit-tests clean

# one unit testbench, dv/unit/NAME/files.f with top module tb_NAME
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; exit 1; }
	cd $(BUILD)/unit/$* && ./sim $(RUN_FLAGS) > run.log 2>&1; rc=$$?; \
	  tail -5 run.log; [ $$rc -eq 0 ] && grep -q '^PASS' run.log

unit-tests: $(addprefix unit-,$(UNIT_TESTS))

clean:
	rm -rf $(BUILD)
