SHELL := /bin/bash
REPO := $(abspath ..)
BUILD ?= $(REPO)/build
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
UNIT ?= gct_seed_engine
UNIT_F ?= syn/units/$(UNIT).f

# timing runs, one a unit of the prompt build, and the arbiter at 8 and 11 seed types
TIMING_RUNS := gct_ctrl gct_monitor gct_unpack gct_router gct_stubmem gct_seed gct_match \
               gct_dupr gct_kf gct_format gct_match_arb gct_match_arb_t8 gct_match_arb_t11

# reduced sizes, where the whole unit takes too long to synthesize
PARAMS_gct_stubmem := -G NumMems=1
PARAMS_gct_seed := -G NumRegions=1 -G NumTypes=1
PARAMS_gct_match := -G NumMatchEngines=1
PARAMS_gct_kf := -G NumLanes=1
UNIT_gct_match_arb_t8 := gct_match_arb
PARAMS_gct_match_arb_t8 := -G NumTypes=8
UNIT_gct_match_arb_t11 := gct_match_arb
PARAMS_gct_match_arb_t11 := -G NumTypes=11

.PHONY: synth timing timing-all pnr macros

# full design
synth:
	./timing.sh gct_top $(BUILD)/synth

# one run of TIMING_RUNS, or any module with UNIT and PARAMS
timing:
	./timing.sh $(or $(UNIT_$(UNIT)),$(UNIT)) $(BUILD)/timing/$(UNIT) \
	  $(or $(PARAMS),$(PARAMS_$(UNIT)))

timing-%:
	./timing.sh $(or $(UNIT_$*),$*) $(BUILD)/timing/$* $(PARAMS_$*)

timing-all: $(addprefix timing-,$(TIMING_RUNS))
	cat $(foreach run,$(TIMING_RUNS),$(BUILD)/timing/$(run)/summary.txt) \
	  > $(BUILD)/timing/summary.txt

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
