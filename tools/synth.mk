include tools/flow.mk

BUILD     ?= build/synth
TOP       ?= cmb_top
SDC       ?= syn/cmb.sdc
NUM_CORES ?= 4
LIB_DIR   ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS  = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
             $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
             $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || (echo "synth: FLOW_HOME is not set, the ASAP7 libraries cannot be found"; exit 1)
	mkdir -p $(BUILD)
	$(SYNTH) tools/synth.tcl $(TOP) rtl/$(TOP).f $(SDC) $(BUILD) $(NUM_CORES) $(SLOW_LIBS) > $(BUILD)/synth.log 2>&1 || (tail -40 $(BUILD)/synth.log; exit 1)
	@! grep -E "SDC-00[0-9]" $(BUILD)/synth.log || (echo "synth: a line of $(SDC) was not applied"; exit 1)
	@grep -E "^(cells|registers|area|worst slack|total negative slack|clock) " $(BUILD)/synth.log
	@cat $(BUILD)/collar.rpt
