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

# make test-event: a top-level test module (EVENT_SIM_MODULE) in Poppy, small build, every checker bound.
# cocotb reaches Poppy through its Icarus VPI library. A failed cocotb test still exits 0 under
# Poppy, so the results file is read afterwards, and a failure or an empty run fails the target.
EVENT_SIM_DIR = build/event
EVENT_SIM_FILTER ?= .*
EVENT_SIM_MODULE ?= test_top
EVENT_SIM_PARAMS = NUM_RX=4 NUM_STREAMS=4 MAX_SUBCARRIERS=256
EVENT_SIM_ENV = COCOTB_TEST_MODULES=$(EVENT_SIM_MODULE) COCOTB_TOPLEVEL=gmd_top TOPLEVEL_LANG=verilog \
  COCOTB_RANDOM_SEED=1 COCOTB_TEST_FILTER='$(EVENT_SIM_FILTER)' \
  COCOTB_RESULTS_FILE=$(CURDIR)/$(EVENT_SIM_DIR)/results.xml \
  PYGPI_PYTHON_BIN=$$(command -v $(PYTHON)) \
  GPI_USERS="$$($(PYTHON) -c 'import find_libpython; print(find_libpython.find_libpython())');$$($(PYTHON) -c 'import cocotb_tools.config as c; print(c.pygpi_entry_point())')" \
  PYTHONPATH=$(CURDIR)/dv/top:$(CURDIR)/dv:$(CURDIR)/dv/model
EVENT_SIM_CMD = rm -rf $(EVENT_SIM_DIR) && mkdir -p $(EVENT_SIM_DIR) && \
  { $(EVENT_SIM_ENV) poppy sim --timescale 1ns/1ps -vpi $$(cocotb-config --lib-name-path vpi icarus) \
    --top $(TOP) $(addprefix -G,$(EVENT_SIM_PARAMS)) $(addprefix +,$(EVENT_SIM_PARAMS)) +GMD_LONG=0 \
    $$(grep -v -e '^//' -e '^-' rtl/gmd.f) dv/checkers/*.sv > $(EVENT_SIM_DIR)/sim.log 2>&1; } ; \
  $(PYTHON) -c "from pathlib import Path; from cocotb_tools.runner import get_results; total, failed = get_results(Path('$(EVENT_SIM_DIR)/results.xml')); print(f'event-driven simulation: {total - failed} of {total} tests passed, log in $(EVENT_SIM_DIR)/sim.log'); raise SystemExit(failed != 0 or total == 0)"

# Layout of one block (UNIT or UNIT.BUILD): synthesis with stages for the proof and the same
# SYNTH_AIM as synth-unit, the OpenROAD flow on laypnr with pnr/config.mk, then eqcheck of the
# routed netlist.
PNR_BLOCK_CMD = SYNTH_AIM=$(SYNTH_AIM) bash tools/pnr_block.sh

# make gate-reset: the small build's netlist in Poppy from unknown register values, with the
# platform's cell models and no timing. The RAM macros run on their models in rtl/lib/macros.
FLOW_HOME ?= /opt/orfs/flow
GATE_DIR = build/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_SYNTH_CMD = SYNTH_THREADS=3 gatesyn tools/synth.tcl $(TOP) $(GATE_DIR)/synth small > $(GATE_DIR)/synth.log
GATE_RESET_CMD = poppy sim -nospecify --top tb_reset_x rtl/gmd_pkg.sv $(wildcard rtl/lib/macros/*.sv) \
  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v $(GATE_DIR)/synth/$(TOP).v dv/gate/tb_reset_x.sv

# make gate-top: the same netlist under cocotb in Poppy's compiled mode, which takes Verilator's
# options and cocotb's Verilator harness. Poppy's event-driven mode under cocotb needs several
# times the memory of its plain run (log-excerpts.rst). -O0 and the platform's flop model for
# Verilator (dff.v, the only flops in the netlist) keep the build smaller.
GATE_TOP_CELLS = $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  dff.v empty.v)
GATE_TOP_VERILATE = poppy verilate -cc --exe -Mdir $(GATE_TOP_DIR) --top-module $(TOP) --vpi \
  --prefix Vtop -o $(TOP) -O0 --timing --x-initial unique --x-assign unique -Wno-fatal \
  --timescale-override 1ns/1ps \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIBS) -L$(COCOTB_LIBS) -lcocotbvpi_verilator" \
  dv/gate/gmd_top_ports.vlt $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
  $(wildcard rtl/lib/macros/*.sv) $(GATE_TOP_CELLS) $(GATE_DIR)/synth/$(TOP).v
