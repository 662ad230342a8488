SHELL := /bin/bash
REPO := $(abspath ..)
BUILD ?= $(REPO)/build
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
UNIT ?= gct_seed_engine
UNIT_F ?= syn/units/$(UNIT).f

.PHONY: synth pnr macros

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

# register files of the ASAP7 build, counted per shape over every unit of the prompt build
MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS := $(foreach macro,$(MACROS),read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib;)
MACRO_COUNT := $(foreach macro,$(MACROS),select -count t:$(macro);)

macros:
	@mkdir -p $(BUILD)/macros
	cd $(REPO) && yosys -q -l $(BUILD)/macros/yosys.log -p "$(MACRO_LIBS) read_slang -Irtl \
	  -f rtl/gct_prompt.f --top gct_top -D SYNTHESIS -D GCT_ASAP7_MACROS --keep-hierarchy; \
	  hierarchy -top gct_top; $(MACRO_COUNT)" > /dev/null
	@counts=($$(grep -o '^[0-9]* objects\.$$' $(BUILD)/macros/yosys.log | grep -o '^[0-9]*')); \
	  macros=($(MACROS)); \
	  [ $${#counts[@]} -eq $${#macros[@]} ] || { echo "FAIL expected $${#macros[@]} counts in the log"; exit 1; }; \
	  total=0; for index in $${!macros[@]}; do \
	    echo "$${macros[$$index]} $${counts[$$index]}"; total=$$((total + counts[$$index])); \
	  done; echo "total $$total"
