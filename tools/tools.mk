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

# make gate-reset: the small build's netlist in Poppy from unknown register values, with the
# platform's cell models and no timing. The RAM macros run on their models in rtl/lib/macros.
FLOW_HOME ?= /opt/orfs/flow
GATE_DIR = build/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SYNTH_CMD = SYNTH_THREADS=3 gatesyn tools/synth.tcl $(TOP) $(GATE_DIR)/synth small > $(GATE_DIR)/synth.log
GATE_RESET_CMD = poppy sim -nospecify --top tb_reset_x rtl/gmd_pkg.sv $(wildcard rtl/lib/macros/*.sv) \
  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v $(GATE_DIR)/synth/$(TOP).v dv/gate/tb_reset_x.sv
