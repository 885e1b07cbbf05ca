# tool bindings for the make targets; the rest of the build names only these variables

SIM        ?= poppy
SIM_RUN    ?= $(SIM) sim
SIM_RANDOM  = --two-state=random:$(1) --two-state-module $(2)

SYNTH      ?= gatesyn
ELAB_RUN    = $(SYNTH) lint --rules chip --no-latches --top $(1) -F $(2)

LAYOUT     ?= laypnr
EQUIV      ?= eqcheck
