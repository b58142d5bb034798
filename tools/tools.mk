# Commands of the team's synthesis tool, included by the Makefile.

# The platform macros are black boxes here as in synthesis. Their simulation models write an
# unknown word after an idle cycle or a write, which the check would trace through the design.
MACRO_MODELS = $(basename $(notdir $(wildcard rtl/lib/macros/*.sv)))
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches $(addprefix --blackbox ,$(MACRO_MODELS)) -f

# make synth-unit UNIT=gmd_gram_array [PARAMS="NUM_RX=8 NUM_STREAMS=8"] [SYNTH_AIM=0.95]
# SYNTH_AIM below 1 keeps that share of the period as the aim of area recovery (see README.rst).
# SYNTH_AIM= (empty) leaves the aim at gatesyn's own default.
UNIT ?= $(TOP)
PARAMS ?=
SYNTH_THREADS ?= $(shell nproc)
SYNTH_AIM ?= 0.92
SYNTH_ENV = SYNTH_THREADS=$(SYNTH_THREADS) $(if $(SYNTH_AIM),SYNTH_AIM=$(SYNTH_AIM))
SYNTH_UNIT_CMD = $(SYNTH_ENV) gatesyn tools/synth.tcl $(UNIT) build/synth/$(UNIT) large $(PARAMS)

# The Makefile appends the build name (large or small).
SYNTH_CMD = $(SYNTH_ENV) gatesyn tools/synth.tcl $(TOP) build/synth/$(TOP)
