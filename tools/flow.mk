# tool bindings for the make targets; the rest of the build names only these variables

SIM        ?= poppy
SIM_RUN    ?= $(SIM) sim
SIM_RANDOM  = --two-state=random:$(1) --two-state-module $(2)

SYNTH      ?= gatesyn
ELAB_RUN    = $(SYNTH) lint --rules chip --no-latches --top $(1) -F $(2)

LAYOUT     ?= laypnr
EQUIV      ?= eqcheck

# one testbench run and one elaboration, as the mutation runner calls them
SIM_TB     = $(SIM) sim -f {filelist} --top {top} --seed {seed}
SIM_ELAB   = $(SIM) elab -f {filelist} --top {top}
EQUIV_RTL  = bash tools/equiv_rtl.sh {top} {workdir} {gold} {mutant} {clocks} {resets}
SIM_TB_RANDOM = --two-state=random:{seed} --two-state-module {module}
