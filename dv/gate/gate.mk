# one top-level test with the synthesized netlist of make synth in place of the RTL of
# GATE_UNIT and everything below it, gct_top for the whole design
GATE_UNIT ?= gct_top
GATE_TEST ?= smoke
GATE_SYNTH := $(BUILD)/synth
GATE_DIR = $(BUILD)/gate/$(GATE_UNIT)
GATE_NETLIST = $(GATE_DIR)/netlist.v
GATE_WRAPPER = $(if $(filter gct_top,$(GATE_UNIT)),,$(GATE_DIR)/wrapper.sv)

# RTL files whose module the netlist defines are left out
GATE_RTL = $(filter-out $(shell grep -o '^module [a-z0-9_]*' $(GATE_NETLIST) 2> /dev/null \
  | sed 's|module |rtl/|; s|$$|.sv|') rtl/$(GATE_UNIT).sv,$(shell cat $(PROMPT_F)))

.PHONY: gate-build gate-test

$(GATE_DIR)/netlist.v: $(GATE_SYNTH)/modules.txt dv/gate/gate_netlist.sh
	@mkdir -p $(@D)
	dv/gate/gate_netlist.sh $(GATE_UNIT) $(GATE_SYNTH) $@

$(GATE_DIR)/wrapper.sv: rtl/$(GATE_UNIT).sv dv/gate/gate_wrap.py
	@mkdir -p $(@D)
	python3 dv/gate/gate_wrap.py $< $(GATE_UNIT) $(GATE_UNIT)_gate > $@

# the bench sets the Build parameter, which the netlist of the whole design no longer has
$(GATE_DIR)/sim: $(GATE_NETLIST) $(GATE_WRAPPER) $(TB_DEPS) dv/gate/fakeregfile.v
	$(VERILATOR) $(TB_FLAGS) -Wno-PINNOTFOUND $(GATE_RTL) $(GATE_NETLIST) $(GATE_WRAPPER) \
	  dv/gate/fakeregfile.v dv/model/gct_model_pkg.sv -f dv/tb/tb_files.f \
	  --top-module tb_top --Mdir $(GATE_DIR) -o sim > $(GATE_DIR)/build.log 2>&1 \
	  || { tail -30 $(GATE_DIR)/build.log; exit 1; }

gate-build: $(GATE_DIR)/sim

gate-test: $(GATE_DIR)/sim
	timeout -k 10 $(RUN_TIMEOUT) $(GATE_DIR)/sim $(TB_RUN_FLAGS) +TEST=$(GATE_TEST) \
	  > $(GATE_DIR)/$(GATE_TEST).seed$(SEED).log 2>&1; rc=$$?; \
	  tail -5 $(GATE_DIR)/$(GATE_TEST).seed$(SEED).log; \
	  $(call run_result,$(GATE_DIR)/$(GATE_TEST).seed$(SEED).log)
