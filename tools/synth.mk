include tools/flow.mk

BUILD     ?= build/synth
TOP       ?= cmb_top
TOPS      ?= cmb_top cmb_lbist_top cmb_hub_top
SDC       ?= syn/cmb.sdc
NUM_CORES ?= 4
PYTHON    ?= python3
LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS  = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The hub's repair store is built on fakeram7_256x34, whose Liberty is read after the cells
# because the first library sets the time unit.
MACRO_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
HUB_MACRO_LIBS = $(MACRO_LIB_DIR)/fakeram7_256x34.lib
top_libs    = $(SLOW_LIBS) $(if $(filter cmb_hub_top%,$(1)),$(HUB_MACRO_LIBS))
top_defines = $(if $(filter cmb_hub_top%,$(1)),CMB_HUB_FAKERAM)

# the memory BIST keeps its reports in BUILD, every other top in BUILD/<top>
top_dir = $(if $(filter cmb_top,$(1)),$(BUILD),$(BUILD)/$(1))

.PHONY: synth $(addprefix synth-,$(TOPS))
synth: $(addprefix synth-,$(TOPS))

$(addprefix synth-,$(TOPS)): synth-%:
	@test -n "$(FLOW_HOME)" || (echo "synth: FLOW_HOME is not set, the ASAP7 libraries cannot be found"; exit 1)
	mkdir -p $(call top_dir,$*)
	rm -f $(call top_dir,$*)/clocks.rpt
	SYNTH_DEFINES="$(call top_defines,$*)" $(SYNTH) tools/synth.tcl $* rtl/$*.f $(SDC) $(call top_dir,$*) $(NUM_CORES) $(call top_libs,$*) > $(call top_dir,$*)/synth.log 2>&1 || (tail -40 $(call top_dir,$*)/synth.log; exit 1)
	@! grep -E "SDC-00[0-9]" $(call top_dir,$*)/synth.log || (echo "synth: a line of $(SDC) was not applied to $*"; exit 1)
	@echo "== $*"
	@grep -E "^(cells|registers|area|worst slack|total negative slack|clock|ports|crossing) " $(call top_dir,$*)/synth.log
	@if [ "$*" = cmb_top ]; then cat $(call top_dir,$*)/collar.rpt; fi
	@$(PYTHON) tools/synth_slack.py $(call top_dir,$*)/clocks.rpt $*
