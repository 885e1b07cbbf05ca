include tools/flow.mk

DESIGNS    ?= cmb_top_small cmb_collar_hist cmb_lbist_top cmb_hub_top
BUILD      ?= build/pnr
NUM_CORES  ?= 3
PYTHON     ?= python3

PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
LIB_DIR      = $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS    = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
LEFS         = $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
               $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# gatesyn with the flow's cell choice, then the stock flow on laypnr
SYNTH_FLAGS  = --same-polarity --threads $(NUM_CORES) \
               $(foreach lib,$(SLOW_LIBS),--lib $(lib)) $(foreach lef,$(LEFS),--lef $(lef)) \
               --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
               --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H

# the hub's repair store is the macro fakeram7_256x34, whose Liberty goes last
HUB_MACRO_LIB = $(LIB_DIR)/fakeram7_256x34.lib
HUB_MACRO_LEF = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef
hub_top       = $(filter cmb_hub_top%,$(1))
design_defines = $(if $(call hub_top,$(1)),-D CMB_HUB_FAKERAM)
design_libs   = $(if $(call hub_top,$(1)),--lib $(HUB_MACRO_LIB) --lef $(HUB_MACRO_LEF))

# Without the synthesis stages as hints eqcheck found no relation between the
# hub's routed registers and gave no answer, so the hub keeps them.
stages        = $(call work,$(1))/synth/stages
design_stages = $(if $(call hub_top,$(1)),--stages $(call stages,$(1)))
design_hints  = $(if $(call hub_top,$(1)),ROUTED_HINTS=$(call stages,$(1)))

work    = $(abspath $(BUILD))/$(1)
netlist = $(call work,$(1))/synth/$(1).v

.PHONY: pnr $(addprefix pnr-,$(DESIGNS))

pnr: $(addprefix pnr-,$(DESIGNS))
	$(PYTHON) syn/layout_report.py --build $(BUILD) $(DESIGNS)

$(addprefix pnr-,$(DESIGNS)): pnr-%:
	@test -n "$(FLOW_HOME)" || (echo "pnr: FLOW_HOME is not set, the stock flow cannot be found"; exit 1)
	@command -v $(LAYOUT) > /dev/null || (echo "pnr: $(LAYOUT) is not on PATH"; exit 1)
	rm -rf $(call work,$*)
	mkdir -p $(call work,$*)/synth
	$(SYNTH) --top $* $(call design_defines,$*) -F rtl/$*.f --sdc syn/cmb.sdc \
	  $(SYNTH_FLAGS) $(call design_libs,$*) $(call design_stages,$*) -o $(call netlist,$*) \
	  > $(call work,$*)/synth/synth.log 2>&1 || (tail -40 $(call work,$*)/synth/synth.log; exit 1)
	@! grep -E "SDC-00[0-9]" $(call work,$*)/synth/synth.log || (echo "pnr: a line of syn/cmb.sdc was not applied"; exit 1)
	@grep -E "FLOW-04[06]" $(call work,$*)/synth/synth.log
	$(MAKE) -f $(FLOW_HOME)/Makefile finish \
	  DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN=$* WORK_HOME=$(call work,$*) \
	  SYNTH_NETLIST_FILES=$(call netlist,$*) OPENROAD_EXE=$(shell command -v $(LAYOUT)) NUM_CORES=$(NUM_CORES) \
	  > $(call work,$*)/flow.log 2>&1 || (tail -40 $(call work,$*)/flow.log; exit 1)
	$(MAKE) -f tools/netlist.mk equiv_routed DESIGN_TOP=$* \
	  ROUTED=$(call work,$*)/results/asap7/$*/base/6_final.v EQUIV_BUILD=$(call work,$*)/equiv \
	  $(call design_hints,$*)
