include tools/flow.mk

TOP       := cmb_top
RTL_F     := rtl/cmb_top.f
SMALL_F   := rtl/cmb_top_small.f
BUILD     := build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
JOBS      ?= $(shell nproc)
TEST_SKIP ?=
FORMAL_SKIP ?=

.PHONY: all lint test elab synth pnr formal model mutants coverage ci clean

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module $(TOP) -F $(RTL_F) lint/waivers.vlt
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module cmb_top_small -F $(SMALL_F) lint/waivers.vlt
	$(SLANG) --top $(TOP) -F $(RTL_F) --error-limit 50
	$(SLANG) --top cmb_top_small -F $(SMALL_F) --error-limit 50
	$(VERILATOR) --lint-only -Wall -Wno-DECLFILENAME --top-module cmb_collar_hist -F rtl/cmb_collar_hist.f lint/waivers.vlt
	$(SLANG) --top cmb_collar_hist -F rtl/cmb_collar_hist.f --error-limit 50

test:
	$(PYTHON) dv/run_all.py --sim-tb '$(SIM_TB)' --sim-random '$(SIM_TB_RANDOM)' --verilator $(VERILATOR) --build $(BUILD)/test --jobs $(JOBS) --skip $(TEST_SKIP)

elab:
	mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP),$(RTL_F)) > $(BUILD)/elab/$(TOP).log 2>&1 || (cat $(BUILD)/elab/$(TOP).log; exit 1)
	$(call ELAB_RUN,cmb_top_small,$(SMALL_F)) > $(BUILD)/elab/cmb_top_small.log 2>&1 || (cat $(BUILD)/elab/cmb_top_small.log; exit 1)
	@echo "elab: $(TOP) and cmb_top_small clean"

synth:
	$(MAKE) -f tools/synth.mk BUILD=$(BUILD)/synth

pnr:
	$(MAKE) -f tools/pnr.mk BUILD=$(BUILD)/pnr

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --skip $(FORMAL_SKIP)

model:
	dv/murphi/run.sh $(BUILD)/murphi

mutants:
	$(PYTHON) dv/mutants/run.py --sim '$(SIM_TB)' --elab '$(SIM_ELAB)' --equiv '$(EQUIV_RTL)' --build $(BUILD)/mutants --jobs $(JOBS)

coverage:
	$(PYTHON) dv/run_coverage.py --verilator $(VERILATOR) --build $(BUILD)/coverage --jobs $(JOBS)

# synthesized small top: equivalence, the small top-level tests and the reset from X (outside CI)
.PHONY: netlist
netlist:
	$(MAKE) -f tools/netlist.mk netlist BUILD=$(BUILD)/netlist

# The top-level Verilator runs are made once, by coverage, and the bridge
# liveness proof (about 14 minutes) is left to make formal, to keep CI near
# half an hour.
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test TEST_SKIP=top_verilator
	$(MAKE) coverage
	$(MAKE) formal FORMAL_SKIP=bridge/bridge:live
	$(MAKE) mutants

clean:
	rm -rf $(BUILD)
