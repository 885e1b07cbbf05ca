include tools/flow.mk

BUILD        ?= build/netlist
PYTHON       ?= python3
NETLIST_TOP  := cmb_top_small
NETLIST_TESTS ?= netlist_repair reset_small tt_small
NETLIST_SDC  ?= syn/cmb.sdc
LIB_DIR      ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
CELL_DIR     ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
SLOW_LIBS     = $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# the sequential cells are the kit's tables, which start unknown
CELL_MODELS   = $(CELL_DIR)/asap7sc7p5t_AO_RVT_TT_201020.v \
                $(CELL_DIR)/asap7sc7p5t_INVBUF_RVT_TT_201020.v \
                $(CELL_DIR)/asap7sc7p5t_OA_RVT_TT_201020.v \
                $(CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v \
                $(CELL_DIR)/asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
                $(CELL_DIR)/empty.v
NETLIST      ?= $(BUILD)/$(NETLIST_TOP).v
SYNTH_FLAGS   = $(addprefix --lib ,$(SLOW_LIBS)) \
                --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
                --sdc $(NETLIST_SDC) --same-polarity --threads 2

# logic BIST at its default configuration
LBIST_TOP     := cmb_lbist_top
LBIST_TESTS   ?= lbist_post_full lbist_fixed_cost lbist_dump_long_chain
LBIST_NETLIST ?= $(BUILD)/$(LBIST_TOP).v

# hub at its default configuration, with the repair store on its macro
HUB_TOP        := cmb_hub_top
HUB_TESTS      ?= hub_load_full_array
HUB_JTAG_TESTS ?= hub_jtag_link_subsets
HUB_RESET_TESTS ?= hub_reset_rst_mid_traffic hub_reset_trst_mid_traffic
HUB_NETLIST    ?= $(BUILD)/$(HUB_TOP).v
HUB_MACRO_LIB  ?= $(LIB_DIR)/fakeram7_256x34.lib

# equivalence of a routed netlist, called by the layout with DESIGN_TOP, ROUTED and
# for some designs ROUTED_HINTS, the stages of the synthesis before layout
CLOCKS_cmb_top_small := clk_i,tck_i
CLOCKS_cmb_lbist_top := clk_i,tck_i
CLOCKS_cmb_hub_top   := clk_i,tck_i
DEFINES_cmb_hub_top  := CMB_HUB_FAKERAM
MACRO_LIBS_cmb_hub_top = $(HUB_MACRO_LIB)
DESIGN_FILES  ?= rtl/$(DESIGN_TOP).f
DESIGN_CLOCKS ?= $(or $(CLOCKS_$(DESIGN_TOP)),clk_i)
EQUIV_BUILD   ?= $(BUILD)/equiv/$(DESIGN_TOP)

.PHONY: netlist netlist_synth netlist_test netlist_reset netlist_equiv equiv_routed
.PHONY: lbist_synth lbist_test lbist_reset lbist_equiv
.PHONY: hub_synth hub_test hub_reset hub_equiv

netlist: netlist_equiv netlist_test netlist_reset lbist_equiv lbist_test lbist_reset \
  hub_equiv hub_test hub_reset

netlist_synth: $(BUILD)/$(NETLIST_TOP).v

$(BUILD)/$(NETLIST_TOP).v: $(wildcard rtl/*.sv rtl/*.f)
	@test -n "$(FLOW_HOME)" || (echo "netlist: FLOW_HOME is not set, the ASAP7 libraries cannot be found"; exit 1)
	@test -f "$(NETLIST_SDC)" || (echo "netlist: no block SDC in syn/"; exit 1)
	mkdir -p $(BUILD)
	$(SYNTH) --top $(NETLIST_TOP) $(SYNTH_FLAGS) --stages $(BUILD)/stages \
	  -o $@.tmp -F rtl/$(NETLIST_TOP).f > $(BUILD)/synth.log 2>&1 || (tail -20 $(BUILD)/synth.log; exit 1)
	mv $@.tmp $@
	@grep -E '\[FLOW-040\]' $(BUILD)/synth.log

$(BUILD)/cells.f: $(NETLIST)
	@for file in $(NETLIST) $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: $$file is missing"; exit 1; }; done
	mkdir -p $(BUILD)
	printf '%s\n' $(abspath $(NETLIST)) $(CELL_MODELS) > $@

netlist_test: $(BUILD)/cells.f
	$(PYTHON) dv/run_tests.py $(NETLIST_TESTS) --sim sim --filelist dv/tb/tb_top_netlist.f \
	  --sim-cmd '$(SIM) sim -f {filelist} -f $(BUILD)/cells.f -nospecify --top {top} --seed {seed}' \
	  --build $(BUILD)/test --jobs 2

# reset from X: once with every input held, once with blank fuse words answered so that POST runs
RESET_RUN = $(SIM) sim -f dv/tb/tb_reset_x.f -f $(BUILD)/cells.f -nospecify --top tb_reset_x \
  --seed 1 $(2) > $(BUILD)/reset_x_$(1).log 2>&1; code=$$?; \
  echo "reset from X, fuses $(1): exit $$code"; \
  grep -E '^(ERROR|TEST|[0-9]+ samples)' $(BUILD)/reset_x_$(1).log | head -30; \
  test $$code -eq 0 && grep -q '^TEST reset_x PASS$$' $(BUILD)/reset_x_$(1).log

netlist_reset: $(BUILD)/cells.f
	@$(call RESET_RUN,held,); held=$$?; \
	$(call RESET_RUN,answered,+fuse_answer); test $$held -eq 0 -a $$? -eq 0

# the synthesized netlist against the RTL, with the stages of the run here as hints
netlist_equiv: $(NETLIST)
	bash tools/equiv_netlist.sh $(NETLIST_TOP) rtl/$(NETLIST_TOP).f $(NETLIST) $(BUILD)/equiv_synth \
	  clk_i,tck_i $(if $(filter $(BUILD)/$(NETLIST_TOP).v,$(NETLIST)),$(BUILD)/stages)

equiv_routed:
	@test -n "$(DESIGN_TOP)" -a -n "$(ROUTED)" || (echo "equiv_routed: set DESIGN_TOP and ROUTED"; exit 1)
	EQUIV_DEFINES="$(DEFINES_$(DESIGN_TOP))" EQUIV_EXTRA_LIBS="$(MACRO_LIBS_$(DESIGN_TOP))" \
	  bash tools/equiv_netlist.sh $(DESIGN_TOP) $(DESIGN_FILES) $(ROUTED) $(EQUIV_BUILD) $(DESIGN_CLOCKS) \
	  $(ROUTED_HINTS)

# logic BIST: synthesis, proof, top-level cases on the netlist and the reset from X
lbist_synth: $(BUILD)/$(LBIST_TOP).v

$(BUILD)/$(LBIST_TOP).v: $(wildcard rtl/*.sv rtl/*.f)
	@test -n "$(FLOW_HOME)" || (echo "netlist: FLOW_HOME is not set, the ASAP7 libraries cannot be found"; exit 1)
	mkdir -p $(BUILD)
	$(SYNTH) --top $(LBIST_TOP) $(SYNTH_FLAGS) --stages $(BUILD)/lbist_stages \
	  -o $@.tmp -F rtl/$(LBIST_TOP).f > $(BUILD)/lbist_synth.log 2>&1 || (tail -20 $(BUILD)/lbist_synth.log; exit 1)
	mv $@.tmp $@
	@grep -E '\[FLOW-040\]' $(BUILD)/lbist_synth.log

$(BUILD)/lbist_cells.f: $(LBIST_NETLIST)
	@for file in $(LBIST_NETLIST) $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: $$file is missing"; exit 1; }; done
	printf '%s\n' $(abspath $(LBIST_NETLIST)) $(CELL_MODELS) > $@

lbist_equiv: $(LBIST_NETLIST)
	bash tools/equiv_netlist.sh $(LBIST_TOP) rtl/$(LBIST_TOP).f $(LBIST_NETLIST) $(BUILD)/lbist_equiv_synth \
	  clk_i,tck_i $(if $(filter $(BUILD)/$(LBIST_TOP).v,$(LBIST_NETLIST)),$(BUILD)/lbist_stages)

lbist_test: $(BUILD)/lbist_cells.f
	$(PYTHON) dv/run_lbist_tests.py $(LBIST_TESTS) --sim sim --filelist dv/tb/tb_lbist_top_netlist.f \
	  --sim-cmd '$(SIM) sim -f {filelist} -f $(BUILD)/lbist_cells.f -nospecify --top {top} --seed {seed} {plusargs}' \
	  --build $(BUILD)/lbist_test --jobs 2

# reset from X: strap low, POST with the ROM silent, and POST with every segment given one entry
LBIST_RESET_RUN = $(SIM) sim -f dv/tb/tb_lbist_reset_x.f -f $(BUILD)/lbist_cells.f -nospecify \
  --top tb_lbist_reset_x --seed 1 $(2) > $(BUILD)/lbist_reset_x_$(1).log 2>&1; code=$$?; \
  echo "reset from X, $(1): exit $$code"; \
  grep -E '^(ERROR|TEST|[0-9]+ samples)' $(BUILD)/lbist_reset_x_$(1).log | head -30; \
  test $$code -eq 0 && grep -q '^TEST lbist_reset_x PASS$$' $(BUILD)/lbist_reset_x_$(1).log

lbist_reset: $(BUILD)/lbist_cells.f
	@$(call LBIST_RESET_RUN,no_post,); off=$$?; \
	$(call LBIST_RESET_RUN,rom_silent,+post); silent=$$?; \
	$(call LBIST_RESET_RUN,rom_answered,+post +rom_answer); \
	test $$off -eq 0 -a $$silent -eq 0 -a $$? -eq 0

# hub: synthesis with the store macro, proof, top-level and JTAG cases on the netlist, reset from X
hub_synth: $(BUILD)/$(HUB_TOP).v

$(BUILD)/$(HUB_TOP).v: $(wildcard rtl/*.sv rtl/*.f)
	@test -n "$(FLOW_HOME)" || (echo "netlist: FLOW_HOME is not set, the ASAP7 libraries cannot be found"; exit 1)
	mkdir -p $(BUILD)
	$(SYNTH) --top $(HUB_TOP) -D $(DEFINES_cmb_hub_top) $(SYNTH_FLAGS) --lib $(HUB_MACRO_LIB) \
	  --stages $(BUILD)/hub_stages -o $@.tmp -F rtl/$(HUB_TOP).f \
	  > $(BUILD)/hub_synth.log 2>&1 || (tail -20 $(BUILD)/hub_synth.log; exit 1)
	mv $@.tmp $@
	@! grep -E "SDC-00[0-9]" $(BUILD)/hub_synth.log || (echo "netlist: a line of $(NETLIST_SDC) was not applied"; exit 1)
	@grep -E '\[FLOW-040\]' $(BUILD)/hub_synth.log

# The testbenches set CFG on the hub, which its netlist no longer has, so the
# simulated copy declares it. It is left unused, and the netlist keeps the
# configuration that it was built with.
HUB_CFG_PARAM = parameter cmb_hub_pkg::cmb_hub_cfg_t CFG = cmb_hub_pkg::HUB_CFG_DEFAULT

$(BUILD)/hub_sim.v: $(HUB_NETLIST)
	@test -f $(HUB_NETLIST) || { echo "netlist: $(HUB_NETLIST) is missing"; exit 1; }
	sed 's/^module $(HUB_TOP)(/module $(HUB_TOP) #($(HUB_CFG_PARAM)) (/' $(HUB_NETLIST) > $@
	@grep -q '^module $(HUB_TOP) #(parameter' $@ || { echo "netlist: no header of $(HUB_TOP) in $(HUB_NETLIST)"; rm -f $@; exit 1; }

$(BUILD)/hub_cells.f: $(BUILD)/hub_sim.v
	@for file in $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: $$file is missing"; exit 1; }; done
	printf '%s\n' $(abspath $(BUILD)/hub_sim.v) $(CELL_MODELS) > $@

hub_equiv: $(HUB_NETLIST)
	EQUIV_DEFINES="$(DEFINES_cmb_hub_top)" EQUIV_EXTRA_LIBS="$(HUB_MACRO_LIB)" \
	  bash tools/equiv_netlist.sh $(HUB_TOP) rtl/$(HUB_TOP).f $(HUB_NETLIST) $(BUILD)/hub_equiv_synth \
	  clk_i,tck_i $(if $(filter $(BUILD)/$(HUB_TOP).v,$(HUB_NETLIST)),$(BUILD)/hub_stages)

# the store macro runs on its own model, listed in the netlist file lists
HUB_SIM_CMD = $(SIM) sim -f $(1) -f $(BUILD)/hub_cells.f -nospecify --top {top} --seed {seed} {plusargs}

hub_test: $(BUILD)/hub_cells.f
	$(PYTHON) dv/run_hub_tests.py $(HUB_TESTS) --sim sim \
	  --sim-cmd '$(call HUB_SIM_CMD,dv/tb/tb_hub_top_netlist.f)' --build $(BUILD)/hub_test --jobs 2
	$(PYTHON) dv/run_hub_jtag_tests.py $(HUB_JTAG_TESTS) --sim sim \
	  --sim-cmd '$(call HUB_SIM_CMD,dv/tb/tb_hub_jtag_netlist.f)' --build $(BUILD)/hub_jtag_test --jobs 2

# four-state start: every output is checked known from the first fall of rst_ni and trst_ni on
hub_reset: $(BUILD)/hub_cells.f
	$(PYTHON) dv/run_hub_tests.py $(HUB_RESET_TESTS) --sim sim \
	  --sim-cmd '$(call HUB_SIM_CMD,dv/tb/tb_hub_top_netlist.f)' --build $(BUILD)/hub_reset --jobs 2
