# every build and every run of make test, each leaving a status file in RESULTS
SHELL := /bin/bash
BUILD ?= build
SEEDS ?= 1 2
TB_SEEDS ?= $(SEEDS)
COVERAGE ?= 0
TB_JOBS ?= 2
RESULTS := $(BUILD)/results

UNITS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))))
ifneq ($(wildcard dv/tb/tb.mk),)
TB_TESTS := $(shell grep -v '^\#' dv/tb/tests.txt)
MEAS := meas-efficiency.bench meas-efficiency.measure meas-fit.bench meas-fit.measure meas-isolation
endif
UNIT_RUNS := $(addprefix unit-,$(UNITS))
TB_RUNS := $(addprefix tb-,$(TB_TESTS)) $(MEAS)

# the displaced build's bench and quick measurements, named dtb- and dmeas-, with DISPLACED=1
DISPLACED ?= 0
ifeq ($(DISPLACED),1)
DTB_TESTS := $(shell grep -v '^\#' dv/tb/tests_displaced.txt)
DMEAS := dmeas-efficiency.bench dmeas-efficiency.measure dmeas-fit.bench dmeas-fit.measure \
         dmeas-isolation
endif
DTB_RUNS := $(addprefix dtb-,$(DTB_TESTS)) $(DMEAS)
TESTS := $(UNIT_RUNS) $(TB_RUNS) $(DTB_RUNS)

# the longest top-level runs start first, so the last run to finish is a short one
LONG_RUNS := tb-fairness_quick meas-isolation tb-flood_boundary tb-isolation tb-full_links \
             tb-random tb-backpressure tb-readout_backpressure meas-efficiency.bench meas-fit.bench
TB_ORDER := $(filter $(TB_RUNS),$(LONG_RUNS)) $(filter-out $(LONG_RUNS),$(TB_RUNS))
DTB_LONG_RUNS := dtb-fairness_quick dmeas-isolation dtb-swap_tables dtb-readout_isolation
DTB_ORDER := $(filter $(DTB_RUNS),$(DTB_LONG_RUNS)) $(filter-out $(DTB_LONG_RUNS),$(DTB_RUNS))

# top-level runs go ahead of unit runs, whose builds and runs fill the other cores while
# the top-level bench builds
RUNS := $(foreach test,$(TB_ORDER) $(DTB_ORDER),$(foreach seed,$(TB_SEEDS),$(test).seed$(seed))) \
        $(foreach test,$(UNIT_RUNS),$(foreach seed,$(SEEDS),$(test).seed$(seed)))

# ONLY=<tests> runs those tests alone, with the builds that they need, and the name of a
# measurement selects both of its steps
ONLY ?=
ifneq ($(ONLY),)
TESTS := $(filter $(ONLY) $(addsuffix .%,$(ONLY)),$(TESTS))
RUNS := $(filter $(addsuffix .seed%,$(TESTS)),$(RUNS))
endif

SUB := $(MAKE) --no-print-directory -s BUILD=$(BUILD) COVERAGE=$(COVERAGE)
run_seed = $(patsubst .seed%,%,$(suffix $(1)))
run_test = $(basename $(1))

.PHONY: all list
.SECONDEXPANSION:

# the top-level bench goes first, because its build is the longest and most runs wait for it
all: $(if $(filter tb-% meas-%,$(RUNS)),$(RESULTS)/build-tb.status) \
     $(if $(filter dtb-% dmeas-%,$(RUNS)),$(RESULTS)/build-dtb.status) \
     $(patsubst %,$(RESULTS)/%.status,$(RUNS))

list:
	@printf '%s\n' $(TESTS)

# a status file holds pass or fail, the wall seconds and the CPU seconds of every process
define record
TIMEFORMAT='%0R %0U %0S'; { time { $(1); } > $(2) 2>&1; } 2> $@.time && result=pass || result=fail; \
  read -r wall user system < $@.time; rm -f $@.time; \
  echo "$$result $$wall $$((user + system))" > $@
endef

$(RESULTS)/build-tb.status:
	@$(call record,$(SUB) tb-build JOBS=$(TB_JOBS),$(RESULTS)/build-tb.log)

$(RESULTS)/build-dtb.status:
	@$(call record,$(SUB) tb-build TB_BUILD=displaced JOBS=$(TB_JOBS),$(RESULTS)/build-dtb.log)

$(RESULTS)/build-unit-%.status:
	@$(call record,$(SUB) $(BUILD)/unit/$*/sim JOBS=1,$(RESULTS)/build-unit-$*.log)

# a run whose build failed fails too, with the build log named in its own
$(RESULTS)/unit-%.status: $(RESULTS)/build-unit-$$(call run_test,$$*).status
	@$(call record,if [[ $$(cat $<) == pass* ]]; then \
	  $(SUB) -o $(BUILD)/unit/$(call run_test,$*)/sim unit-$(call run_test,$*) \
	    SEED=$(call run_seed,$*); else echo "build failed: see $(<:.status=.log)"; false; fi, \
	  $(RESULTS)/unit-$*.log)

define tb_run
@$(call record,if [[ $$(cat $<) == pass* ]]; then \
  $(SUB) -o $(BUILD)/tb/sim $(call run_test,$(notdir $(@:.status=))) SEED=$(call run_seed,$*); \
  else echo "build failed: see $(<:.status=.log)"; false; fi,$(@:.status=.log))
endef

$(RESULTS)/tb-%.status: $(RESULTS)/build-tb.status
	$(tb_run)

$(RESULTS)/meas-%.status: $(RESULTS)/build-tb.status
	$(tb_run)

define dtb_run
@$(call record,if [[ $$(cat $<) == pass* ]]; then \
  $(SUB) -o $(BUILD)/tb_displaced/sim TB_BUILD=displaced MEAS_BUILD=displaced \
    $(patsubst d%,%,$(call run_test,$(notdir $(@:.status=)))) SEED=$(call run_seed,$*); \
  else echo "build failed: see $(<:.status=.log)"; false; fi,$(@:.status=.log))
endef

$(RESULTS)/dtb-%.status: $(RESULTS)/build-dtb.status
	$(dtb_run)

$(RESULTS)/dmeas-%.status: $(RESULTS)/build-dtb.status
	$(dtb_run)

# the measure step of efficiency and fit accuracy takes the track log of its bench step, and runs
# only when that step passed
MEAS_STEPS := $(foreach test,$(filter %.measure,$(TB_RUNS) $(DTB_RUNS)), \
                $(foreach seed,$(TB_SEEDS),$(RESULTS)/$(test).seed$(seed).status))
meas_target = $(patsubst d%,%,$(basename $(call run_test,$(1))))

$(MEAS_STEPS): $(RESULTS)/%.status: $(RESULTS)/$$(subst .measure.,.bench.,$$*).status
	@$(call record,if [[ $$(cat $<) == pass* ]]; then \
	  $(SUB) $(if $(filter d%,$*),TB_BUILD=displaced MEAS_BUILD=displaced) \
	    -o $(call meas_target,$*).bench $(call meas_target,$*) SEED=$(call run_seed,$*); \
	  else echo "bench step failed: see $(<:.status=.log)"; false; fi,$(@:.status=.log))
