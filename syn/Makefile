SHELL := /bin/bash
REPO := $(abspath ..)
BUILD ?= $(REPO)/build
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= 4
UNIT ?= gct_seed_engine
UNIT_F ?= rtl/gct_prompt.f

# timing runs, one a unit of the prompt build, the admission lane, the candidate buffer, and
# the arbiter at 2, 8 and 11 seed types. The reduced match unit has one engine, so its
# candidate buffer loses the queue and is timed alone at full size.
TIMING_RUNS := gct_ctrl gct_monitor gct_unpack gct_router gct_stubmem gct_seed gct_match \
               gct_dupr gct_admit_lane gct_cand_buf gct_kf gct_format gct_match_arb \
               gct_match_arb_t8 gct_match_arb_t11

# reduced sizes, where the whole unit takes too long to synthesize
PARAMS_gct_stubmem := -G NumMems=1
PARAMS_gct_seed := -G NumRegions=1 -G NumTypes=8
PARAMS_gct_match := -G NumMatchEngines=1
PARAMS_gct_kf := -G NumLanes=1
PARAMS_gct_match_arb := -G NumTypes=2
UNIT_gct_match_arb_t8 := gct_match_arb
PARAMS_gct_match_arb_t8 := -G NumTypes=8
UNIT_gct_match_arb_t11 := gct_match_arb
PARAMS_gct_match_arb_t11 := -G NumTypes=11

.PHONY: synth timing timing-all pnr pnr-all reset-x macros boundary

# full design, one distinct module at a time
synth:
	./synth_top.sh $(BUILD)/synth

# one run of TIMING_RUNS, or any module with UNIT and PARAMS
timing:
	./timing.sh $(or $(UNIT_$(UNIT)),$(UNIT)) $(BUILD)/timing/$(UNIT) \
	  $(or $(PARAMS),$(PARAMS_$(UNIT)))

timing-%:
	./timing.sh $(or $(UNIT_$*),$*) $(BUILD)/timing/$* $(PARAMS_$*)

# input bits of one module as Yosys reads it, with PARAMS_<module> where it has them
ports-%:
	@mkdir -p $(BUILD)/ports
	cd $(REPO) && yosys -q -p "read_slang -Irtl -f $(UNIT_F) --top $* -D SYNTHESIS $(PARAMS_$*); \
	  hierarchy -top $*; tee -q -o $(BUILD)/ports/$*.txt portlist $*" > /dev/null
	@awk '$$1 == "input" { split(substr($$2, 2), r, ":"); bits += r[1] - r[2] + 1 } \
	  END { print "$* input bits", bits }' $(BUILD)/ports/$*.txt

timing-all: $(addprefix timing-,$(TIMING_RUNS))
	cat $(foreach run,$(TIMING_RUNS),$(BUILD)/timing/$(run)/summary.txt) \
	  > $(BUILD)/timing/summary.txt

# Every unit output checked by OpenSTA on the unit's own netlist, mapped as for timing: no
# path from a data input, and every path launched on clk by a register or register file.
# The large units are built with at least two of each copied part.
BOUNDARY_UNITS := gct_ctrl gct_unpack gct_router gct_stubmem gct_seed gct_match gct_kf gct_dupr \
  gct_format gct_monitor
BOUNDARY_PARAMS_gct_router := -G NumLinks=4 -G NumRegions=2
BOUNDARY_PARAMS_gct_stubmem := -G NumMems=2
BOUNDARY_PARAMS_gct_seed := -G NumRegions=2
BOUNDARY_PARAMS_gct_match := -G NumMatchEngines=2 -G NumRegions=2
BOUNDARY_PARAMS_gct_kf := -G NumLanes=2

boundary:
	@mkdir -p $(BUILD)/boundary
	@status=0; $(foreach unit,$(BOUNDARY_UNITS),./boundary_unit.sh $(unit) \
	  $(BUILD)/boundary/$(unit) $(BOUNDARY_PARAMS_$(unit)) || status=1;) \
	  cat $(foreach unit,$(BOUNDARY_UNITS),$(BUILD)/boundary/$(unit)/boundary.txt) \
	  > $(BUILD)/boundary/summary.txt || status=1; exit $$status

# units in layout order, with the sizes of the reduced builds. The match engine, the
# Kalman lane and control are too large to route whole, so only their sub-modules that
# fit are laid out.
PNR_UNITS := gct_seed_engine gct_router gct_match_lane gct_kf_predict gct_kf_recip gct_unpack \
  gct_admit_lane gct_format gct_dup gct_seq gct_monitor gct_stubmem gct_seed_calc
PNR_PARAMS_gct_unpack := NumLinks 2
PNR_PARAMS_gct_router := NumLinks 2 NumRegions 1
# The formatter, the monitor and the stub memories are built at their smallest
# size. With two lanes, or two links and two regions, the first two synthesize to
# 57,778 and 52,253 cells, and one stub memory alone gives 57,139. Near 60,000
# cells a layout needs about 18 GB and well over an hour on four cores.
PNR_PARAMS_gct_format := NumLanes 1
PNR_PARAMS_gct_dup := NumRegions 2
PNR_PARAMS_gct_monitor := NumLinks 1 NumRegions 1
PNR_PARAMS_gct_stubmem := NumMems 1
# The 16 register files of one stub memory with their halos fill more than the die
# that the default utilization gives the few cells around them, and macro placement
# finds no tiling.
PNR_UTIL_gct_stubmem := 20
UNIT_PARAMS ?= $(PNR_PARAMS_$(UNIT))

# Sub-modules of the units too large to lay out whole. Their inputs come straight
# from registers of the parent, so the input budget is a clock-to-output time, a
# buffered route and a multiplexer (10 % of the period) rather than the 30 % of a
# unit port.
PNR_SUBMODULES := gct_kf_predict gct_kf_recip gct_kf_gain gct_kf_commit gct_match_lane
$(foreach module,$(PNR_SUBMODULES),$(eval PNR_INPUT_SHARE_$(module) := 0.10))
INPUT_MAX_SHARE ?= $(PNR_INPUT_SHARE_$(UNIT))
PNR_DIR = $(BUILD)/pnr/$(UNIT)

# one unit through the stock OpenROAD flow, ending with its table row
pnr:
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_DIR)/row.txt
	cd $(REPO) && git describe --always --dirty --abbrev=12 > $(PNR_DIR)/commit.txt
	cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(REPO)/syn/config.mk REPO=$(REPO) UNIT=$(UNIT) UNIT_F=$(UNIT_F) \
	  UNIT_PARAMS="$(UNIT_PARAMS)" INPUT_MAX_SHARE=$(INPUT_MAX_SHARE) \
	  NUM_CORES=$(NUM_CORES) WORK_HOME=$(PNR_DIR) \
	  $(if $(PNR_UTIL_$(UNIT)),CORE_UTILIZATION=$(PNR_UTIL_$(UNIT)))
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

# One netlist from X through reset with the PDK's cell models, a routed unit by default and
# the unit's netlist from make synth with SOURCE=synth. Inputs named in neither list read
# as X, and a check names an output or one bit of it. Configuration inputs are held low,
# as the control unit resets its registers, and so is the APB address, because pready
# depends on it combinationally through the counter window.
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
RESET_X_UNIT := $(if $(filter command line,$(origin UNIT)),$(UNIT),gct_seed_calc)
SOURCE ?= pnr
RESET_X_DIR = $(BUILD)/reset_x/$(SOURCE)/$(RESET_X_UNIT)
ifeq ($(SOURCE),synth)
RESET_X_NETLIST = $(RESET_X_DIR)/netlist.v
else
RESET_X_NETLIST ?= $(BUILD)/pnr/$(RESET_X_UNIT)/results/asap7/$(RESET_X_UNIT)/base/6_final.v
endif

RESET_X_LOW_gct_seed_calc := valid_i
RESET_X_CHECK_gct_seed_calc := valid_o
RESET_X_LOW_gct_top := link_stub_valid_i link_frame_valid_i psel_i penable_i paddr_i
RESET_X_HIGH_gct_top := trk_tready_i ro_tready_i
RESET_X_CHECK_gct_top := trk_tvalid_o trk_tlast_o ro_tvalid_o ro_tlast_o pready_o pslverr_o irq_o
RESET_X_LOW_gct_seq := vote_i lnk_rpt_valid_i run_i loss_i
RESET_X_CHECK_gct_seq := aligned_o slot_start_o event_start_o align_lost_o win_o
RESET_X_LOW_gct_ctrl := psel_i penable_i paddr_i vote_i lnk_rpt_valid_i mon_irq_i mon_rsp_i
RESET_X_CHECK_gct_ctrl := pready_o pslverr_o irq_o mon_req_o[49] link_enable_o win_o
RESET_X_LOW_gct_unpack := link_stub_valid_i link_frame_valid_i link_enable_i win_unpack_i \
  win_route_i align_threshold_i
RESET_X_CHECK_gct_unpack := vote_o rpt_valid_o replay_valid_o
RESET_X_LOW_gct_router := win_route_i replay_valid_i const_wr_i
RESET_X_CHECK_gct_router := mem_cnt_valid_o rpt_valid_o
RESET_X_LOW_gct_format := win_format_i win_emit_i keep_valid_i const_wr_i
RESET_X_HIGH_gct_format := trk_tready_i
RESET_X_CHECK_gct_format := trk_tvalid_o trk_tlast_o rpt_valid_o
RESET_X_LOW_gct_dupr := win_admit_i win_dup_i const_wr_i
RESET_X_CHECK_gct_dupr := keep_valid_o adm_rpt_valid_o dup_rpt_valid_o
RESET_X_LOW_gct_monitor := win_unpack_i reg_req_i lnk_rpt_valid_i rtr_rpt_valid_i \
  seed_rpt_valid_i match_rpt_valid_i adm_rpt_valid_i dup_rpt_valid_i fmt_rpt_valid_i
RESET_X_HIGH_gct_monitor := ro_tready_i
RESET_X_CHECK_gct_monitor := reg_rsp_o[33] reg_rsp_o[0] irq_o ro_tvalid_o ro_tlast_o

reset-x:
	@mkdir -p $(RESET_X_DIR)
	$(if $(filter synth,$(SOURCE)),cat $$(./subtree.sh $(RESET_X_UNIT) $(BUILD)/synth) \
	  > $(RESET_X_NETLIST))
	python3 reset_x.py $(RESET_X_NETLIST) $(RESET_X_UNIT) --low $(RESET_X_LOW_$(RESET_X_UNIT)) \
	  --high $(RESET_X_HIGH_$(RESET_X_UNIT)) --check $(RESET_X_CHECK_$(RESET_X_UNIT)) \
	  > $(RESET_X_DIR)/reset_x_tb.v
	iverilog -g2012 -o $(RESET_X_DIR)/sim $(RESET_X_DIR)/reset_x_tb.v $(RESET_X_NETLIST) \
	  $(REPO)/dv/gate/fakeregfile.v $(CELL_MODELS)
	vvp -n $(RESET_X_DIR)/sim | tee $(RESET_X_DIR)/sim.log
	grep -q '^PASS' $(RESET_X_DIR)/sim.log

# register files of the ASAP7 build, counted per shape over every unit of the prompt build
MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39
MACRO_LIBS := $(foreach macro,$(MACROS),read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib;)
MACRO_COUNT := $(foreach macro,$(MACROS),select -count t:$(macro);)

macros:
	@mkdir -p $(BUILD)/macros
	cd $(REPO) && yosys -q -l $(BUILD)/macros/yosys.log -p "$(MACRO_LIBS) read_slang -Irtl \
	  -f rtl/gct_prompt.f --top gct_top -D SYNTHESIS -D GCT_ASAP7_MACROS --keep-hierarchy \
	  --unroll-limit=1000000; \
	  hierarchy -top gct_top; $(MACRO_COUNT)" > /dev/null
	@counts=($$(grep -o '^[0-9]* objects\.$$' $(BUILD)/macros/yosys.log | grep -o '^[0-9]*')); \
	  macros=($(MACROS)); \
	  [ $${#counts[@]} -eq $${#macros[@]} ] || { echo "FAIL expected $${#macros[@]} counts in the log"; exit 1; }; \
	  total=0; for index in $${!macros[@]}; do \
	    echo "$${macros[$$index]} $${counts[$$index]}"; total=$$((total + counts[$$index])); \
	  done; echo "total $$total"
