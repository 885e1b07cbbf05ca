include tools/flow.mk

TOP       := cmb_top
RTL_F     := rtl/cmb_top.f
SMALL_F   := rtl/cmb_top_small.f
LBIST_TOP := cmb_lbist_top
LBIST_F   := rtl/cmb_lbist_top.f
HUB_TOP   := cmb_hub_top
HUB_F     := rtl/cmb_hub_top.f
HUB_SMALL_F := rtl/cmb_hub_top_small.f
BUILD     := build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
JOBS      ?= $(shell nproc)
TEST_SKIP ?=
FORMAL_SKIP ?=
CI_JOBS   ?= $(shell nproc)

.PHONY: all lint test elab synth pnr formal model mutants coverage ci clean

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -F $(RTL_F) lint/waivers.vlt
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module cmb_top_small -F $(SMALL_F) lint/waivers.vlt
	$(SLANG) --top $(TOP) -F $(RTL_F) --error-limit 50
	$(SLANG) --top cmb_top_small -F $(SMALL_F) --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module cmb_collar_hist -F rtl/cmb_collar_hist.f lint/waivers.vlt
	$(SLANG) --top cmb_collar_hist -F rtl/cmb_collar_hist.f --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(LBIST_TOP) -F $(LBIST_F) lint/waivers.vlt
	$(SLANG) --top $(LBIST_TOP) -F $(LBIST_F) --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(HUB_TOP) -F $(HUB_F) lint/waivers.vlt
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module cmb_hub_top_small -F $(HUB_SMALL_F) lint/waivers.vlt
	$(SLANG) --top $(HUB_TOP) -F $(HUB_F) --error-limit 50
	$(SLANG) --top cmb_hub_top_small -F $(HUB_SMALL_F) --error-limit 50

test:
	$(PYTHON) dv/run_all.py --sim-tb '$(SIM_TB)' --sim-random '$(SIM_TB_RANDOM)' --verilator $(VERILATOR) --build $(BUILD)/test --jobs $(JOBS) --skip $(TEST_SKIP)

elab:
	mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP),$(RTL_F)) > $(BUILD)/elab/$(TOP).log 2>&1 || (cat $(BUILD)/elab/$(TOP).log; exit 1)
	$(call ELAB_RUN,cmb_top_small,$(SMALL_F)) > $(BUILD)/elab/cmb_top_small.log 2>&1 || (cat $(BUILD)/elab/cmb_top_small.log; exit 1)
	$(call ELAB_RUN,$(LBIST_TOP),$(LBIST_F)) > $(BUILD)/elab/$(LBIST_TOP).log 2>&1 || (cat $(BUILD)/elab/$(LBIST_TOP).log; exit 1)
	$(call ELAB_RUN,$(HUB_TOP),$(HUB_F)) > $(BUILD)/elab/$(HUB_TOP).log 2>&1 || (cat $(BUILD)/elab/$(HUB_TOP).log; exit 1)
	$(call ELAB_RUN,cmb_hub_top_small,$(HUB_SMALL_F)) > $(BUILD)/elab/cmb_hub_top_small.log 2>&1 || (cat $(BUILD)/elab/cmb_hub_top_small.log; exit 1)
	@echo "elab: $(TOP), cmb_top_small, $(LBIST_TOP), $(HUB_TOP) and cmb_hub_top_small clean"

synth:
	$(MAKE) -f tools/synth.mk BUILD=$(BUILD)/synth

pnr:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD)/pnr

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS) --skip $(FORMAL_SKIP)

model:
	dv/murphi/run.sh $(BUILD)/murphi

mutants:
	$(PYTHON) dv/mutants/run.py --all --sim '$(SIM_TB)' --elab '$(SIM_ELAB)' --equiv '$(EQUIV_RTL)' --build $(BUILD)/mutants --jobs $(JOBS)

# each block is measured even when an earlier one misses, and any miss fails the step
coverage:
	status=0; \
	$(PYTHON) dv/run_coverage.py --block mbist --strict --verilator $(VERILATOR) --build $(BUILD)/coverage --jobs $(JOBS) || status=1; \
	$(PYTHON) dv/run_coverage.py --block lbist --strict --verilator $(VERILATOR) --build $(BUILD)/coverage_lbist --jobs $(JOBS) || status=1; \
	$(PYTHON) dv/run_coverage.py --block hub --strict --verilator $(VERILATOR) --build $(BUILD)/coverage_hub --jobs $(JOBS) || status=1; \
	exit $$status

# synthesized small top: equivalence, the small top-level tests and the reset from X (outside CI)
.PHONY: netlist
netlist:
	$(MAKE) -f tools/netlist.mk netlist BUILD=$(BUILD)/netlist

# the top-level Verilator runs are made once, by coverage
ci:
	$(PYTHON) dv/run_ci.py --make "$(MAKE)" --out $(BUILD) --jobs $(CI_JOBS)

clean:
	rm -rf $(BUILD)
