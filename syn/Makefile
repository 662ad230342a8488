SHELL := /bin/bash
REPO := $(abspath ..)
BUILD ?= $(REPO)/build
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 4
UNIT ?= gct_seed_engine
UNIT_F ?= rtl/gct_prompt.f

.PHONY: synth pnr pnr-all reset-x

# full design, generic cells, to count area and find structural problems
synth:
	@mkdir -p $(BUILD)/synth
	cd $(REPO) && yosys -q -l $(BUILD)/synth/yosys.log -s syn/synth.ys

# units in layout order, with the sizes of the reduced builds
PNR_UNITS := gct_seed_engine gct_router gct_match_engine gct_kf_lane gct_unpack \
  gct_admit_lane gct_format gct_dup gct_ctrl gct_monitor gct_stubmem gct_seed_calc
PARAMS_gct_unpack := NumLinks 2
PARAMS_gct_router := NumLinks 2 NumRegions 1
PARAMS_gct_format := NumLanes 2
PARAMS_gct_dup := NumRegions 2
PARAMS_gct_monitor := NumLinks 2 NumRegions 2
PARAMS_gct_stubmem := NumMems 2
UNIT_PARAMS ?= $(PARAMS_$(UNIT))
PNR_DIR = $(BUILD)/pnr/$(UNIT)

# one unit through the stock OpenROAD flow, ending with its table row
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/row.txt
	cd $(REPO) && git describe --always --dirty --abbrev=12 > $(PNR_DIR)/commit.txt
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) UNIT=$(UNIT) UNIT_F=$(UNIT_F) \
	  UNIT_PARAMS="$(UNIT_PARAMS)" NUM_CORES=$(NUM_CORES) WORK_HOME=$(PNR_DIR)
	set -o pipefail; python3 $(REPO)/syn/pnr_row.py $(PNR_DIR) $(UNIT) --params "$(UNIT_PARAMS)" \
	  | tee $(PNR_DIR)/row.txt

# every unit in turn, with the failures listed at the end
pnr-all:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	cat $(foreach unit,$(PNR_UNITS),$(BUILD)/pnr/$(unit)/row.txt) 2>/dev/null; \
	if [ -n "$$failed" ]; then echo "layout failed:$$failed"; exit 1; fi

# routed tracklet pipeline from X through reset, with the PDK's cell models
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
RESET_X_NETLIST = $(BUILD)/pnr/gct_seed_calc/results/asap7/gct_seed_calc/base/6_final.v

reset-x:
	@mkdir -p $(BUILD)/reset_x
	iverilog -g2012 -o $(BUILD)/reset_x/sim reset_x_tb.v $(RESET_X_NETLIST) $(CELL_MODELS)
	vvp -n $(BUILD)/reset_x/sim | tee $(BUILD)/reset_x/sim.log
	grep -q '^PASS' $(BUILD)/reset_x/sim.log
