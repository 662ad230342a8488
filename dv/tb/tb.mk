# TB_STANDIN=1 builds the bench against its own stand-in for gct_top
TB_STANDIN ?= 0
TB_DIR := $(BUILD)/tb
TB_FILES := -f dv/tb/files.f dv/model/gct_model_pkg.sv -f dv/tb/tb_files.f
ifeq ($(TB_STANDIN),1)
TB_DIR := $(BUILD)/tb_standin
TB_FILES := -f dv/tb/tb_standin.f
endif

TB_SIM := $(TB_DIR)/sim
TB_TESTS := $(shell grep -v '^\#' dv/tb/tests.txt)
# included from the Makefile, whose simulation and run flags it shares
TB_FLAGS := $(SIM_FLAGS) --timescale 1ns/1ps
TB_RUN_FLAGS := $(RUN_FLAGS) +SEED=$(SEED)
TB_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f dv/model/*.sv dv/tb/*.sv dv/tb/*.f)

.PHONY: tb-build tb-tests

tb-build: $(TB_SIM)

$(TB_SIM): $(TB_DEPS)
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_FLAGS) $(TB_FILES) --top-module tb_top --Mdir $(TB_DIR) -o sim \
	  > $(TB_DIR)/build.log 2>&1 || { tail -30 $(TB_DIR)/build.log; exit 1; }

# one test on the bench built by tb-build, CASE=<file> feeds a stub file to the test named case
tb-%: | $(TB_SIM)
	$(TB_SIM) $(TB_RUN_FLAGS) +TEST=$* $(if $(CASE),+CASE=$(CASE)) > $(TB_DIR)/$*.log 2>&1; rc=$$?; \
	  tail -5 $(TB_DIR)/$*.log; [ $$rc -eq 0 ] && grep -q '^PASS' $(TB_DIR)/$*.log

tb-tests: $(addprefix tb-,$(TB_TESTS))
