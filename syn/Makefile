SHELL := /bin/bash
REPO := $(abspath ..)
BUILD ?= $(REPO)/build
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
UNIT ?= gct_seed_engine
UNIT_F ?= syn/units/$(UNIT).f

.PHONY: synth pnr

# full design, generic cells, to count area and find structural problems
synth:
	@mkdir -p $(BUILD)/synth
	cd $(REPO) && yosys -q -l $(BUILD)/synth/yosys.log -s syn/synth.ys

# one unit through the stock OpenROAD flow
pnr:
	@mkdir -p $(BUILD)/pnr/$(UNIT)
	cd $(BUILD)/pnr/$(UNIT) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) UNIT=$(UNIT) UNIT_F=$(UNIT_F) \
	  NUM_CORES=$(NUM_CORES) WORK_HOME=$(BUILD)/pnr/$(UNIT)
