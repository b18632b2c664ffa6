# commands of the simulator, synthesis, layout and equivalence tools

SIM             ?= poppy sim
SIM_VERILATE    ?= poppy verilate
SIM_ELAB        ?= poppy elab
# the suites' tool-neutral words (seed=N, random-state=N:MODULE) become the simulator's options here
SIM_ARGS        ?= $(CURDIR)/tools/sim_args
# the damage campaign's simulations, with the build's threads capped: a build took 3.4 GB without the cap and 1.3 GB
# with it, so three can run beside other work
DAMAGE_SIM      ?= $(SIM) --build-threads 2
sim_seed         = --seed $(1)

ELAB            ?= gatesyn lint
ELAB_RULES      ?= --rules chip --no-latches

SYNTH           ?= gatesyn
PNR             ?= laypnr
EQUIV           ?= eqcheck

# synthesis and slow-corner timing of one build, with the words that syn/synth.mk gives
SYNTH_RUN       ?= $(SYNTH) tools/synth.tcl
