# yosys elaboration checks: every unit alone, then the top level with the units as black boxes
BUILD ?= build
YOSYS ?= yosys
ELAB_DIR := $(BUILD)/elab
PROMPT_F := rtl/gct_prompt.f
DISPLACED_F := rtl/gct_displaced.f

# generate arrays are checked at two instances, where a unit has a size parameter
ELAB_UNITS := gct_ctrl gct_monitor gct_unpack gct_router gct_stubmem gct_format gct_dupr \
              gct_seed gct_match gct_kf
ELAB_PARAMS_gct_seed := -G NumRegions=2
ELAB_PARAMS_gct_match := -G NumRegions=2
ELAB_PARAMS_gct_kf := -G NumLanes=2

# check -assert takes time in the square of a mux width, so wide muxes are split into bits first.
# the dollar signs are escaped for the shell as well as for make.
ELAB_CHECK := hierarchy -check; proc; opt_clean; \
              select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
              simplemap t:\$$mux; check -assert

.PHONY: elab-units elab-top elab-displaced

$(ELAB_DIR)/%.ok: $(wildcard rtl/*.sv rtl/*.svh) $(PROMPT_F)
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/$*.log -p "read_slang -Irtl -f $(PROMPT_F) --top $* \
	  -D SYNTHESIS --unroll-limit=1000000 $(ELAB_PARAMS_$*); $(ELAB_CHECK)" > /dev/null
	@touch $@

$(ELAB_DIR)/gct_top.ok: $(wildcard rtl/*.sv rtl/*.svh) $(PROMPT_F)
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/gct_top.log -s syn/elab_top.ys > /dev/null
	@touch $@

elab-units: $(addprefix $(ELAB_DIR)/,$(addsuffix .ok,$(ELAB_UNITS)))

elab-top: $(ELAB_DIR)/gct_top.ok

# the displaced build, the top level with its units at the parameters the build gives them
$(ELAB_DIR)/gct_top_displaced.ok: $(wildcard rtl/*.sv rtl/*.svh) $(PROMPT_F) $(DISPLACED_F)
	@mkdir -p $(ELAB_DIR)
	$(YOSYS) -q -l $(ELAB_DIR)/gct_top_displaced.log -s syn/elab_displaced.ys > /dev/null
	@touch $@

elab-displaced: $(ELAB_DIR)/gct_top_displaced.ok
