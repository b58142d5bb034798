# Commands of the team's synthesis tool, included by the Makefile.

# The platform macros are black boxes here as in synthesis. Their simulation models write an
# unknown word after an idle cycle or a write, which the check would trace through the design.
MACRO_MODELS = $(basename $(notdir $(wildcard rtl/lib/macros/*.sv)))
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches $(addprefix --blackbox ,$(MACRO_MODELS)) -f

# make synth-unit UNIT=gmd_gram_array [PARAMS="NUM_RX=8 NUM_STREAMS=8"]
UNIT ?= $(TOP)
PARAMS ?=
SYNTH_UNIT_CMD = SYNTH_THREADS=$(shell nproc) gatesyn tools/synth.tcl $(UNIT) build/synth/$(UNIT) large $(PARAMS)

# The Makefile appends the build name (large or small).
SYNTH_CMD = SYNTH_THREADS=$(shell nproc) gatesyn tools/synth.tcl $(TOP) build/synth/$(TOP)

# Layout of one block (UNIT or UNIT.BUILD): synthesis with stages for the proof, the OpenROAD
# flow on laypnr with pnr/config.mk, then eqcheck of the routed netlist.
PNR_BLOCK_CMD = bash tools/pnr_block.sh
