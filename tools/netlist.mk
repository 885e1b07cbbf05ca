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

# equivalence of a routed netlist, called by the layout with DESIGN_TOP and ROUTED
CLOCKS_cmb_top_small := clk_i,tck_i
CLOCKS_cmb_lbist_top := clk_i,tck_i
DESIGN_FILES  ?= rtl/$(DESIGN_TOP).f
DESIGN_CLOCKS ?= $(or $(CLOCKS_$(DESIGN_TOP)),clk_i)
EQUIV_BUILD   ?= $(BUILD)/equiv/$(DESIGN_TOP)

.PHONY: netlist netlist_synth netlist_test netlist_reset netlist_equiv equiv_routed
.PHONY: lbist_synth lbist_test lbist_reset lbist_equiv

netlist: netlist_equiv netlist_test netlist_reset lbist_equiv lbist_test lbist_reset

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
	bash tools/equiv_netlist.sh $(DESIGN_TOP) $(DESIGN_FILES) $(ROUTED) $(EQUIV_BUILD) $(DESIGN_CLOCKS)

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
