# Garganey-MIMO build and test targets. Tool commands live in tools/tools.mk.

PYTHON ?= python3
TOP := gmd_top
BUILDS := large small
JOBS ?= auto

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang test test-event coverage coverage-report elab formal synth \
	synth-unit pnr pnr-report gate-reset gate-top mutants mutants-draw clean

all: lint test elab

# CI runs the test suite once, built with coverage, and the coverage target judges that run.
# Each step prints its wall time.
CI_STEP = start=$$(date +%s); $(1) || exit 1; echo "ci: $(2) took $$(( $$(date +%s) - start )) s"

ci:
	@$(call CI_STEP,$(MAKE) lint,lint)
	@rm -f $(COVERAGE_DIR)/*/coverage.*.dat
	@$(call CI_STEP,GMD_COVERAGE=1 $(MAKE) test,test)
	@$(call CI_STEP,$(MAKE) elab,elab)
	@$(call CI_STEP,$(MAKE) coverage-report,coverage)
	@$(call CI_STEP,$(MAKE) formal,formal)
	@$(call CI_STEP,$(MAKE) mutants,mutants)

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall --top-module $(TOP) -f rtl/gmd_$$build.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang, $$build build"; \
	  slang --quiet --top $(TOP) -f rtl/gmd_$$build.f || exit 1; \
	done

# TEST
# The two top-level models are built side by side first, then shared by the parallel tests.
test:
	$(PYTHON) dv/top/build_models.py
	$(PYTHON) -m pytest -q -n $(JOBS) dv

# TOP-LEVEL TESTBENCH IN THE EVENT-DRIVEN SIMULATOR
test-event:
	@$(EVENT_SIM_CMD)

# FORMAL
# Each task must end in PASS: a failed, undecided or timed-out proof fails the target.
FORMAL_TASKS := seq_kind seq_cover assembler_kind assembler_cover banks_kind banks_cover chains_cover
FORMAL_TIMEOUT ?= 1200

formal:
	@mkdir -p build/formal
	@for task in $(FORMAL_TASKS); do \
	  echo "formal: $$task"; \
	  rm -rf build/formal/$$task; \
	  (cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d ../../build/formal/$$task gmd_formal.sby $$task \
	    > ../../build/formal/$$task.log 2>&1) || { tail -n 20 build/formal/$$task.log; exit 1; }; \
	  grep "DONE" build/formal/$$task.log; \
	done

# COVERAGE
COVERAGE_DIR := build/cov

coverage:
	rm -f $(COVERAGE_DIR)/*/coverage.*.dat
	GMD_COVERAGE=1 $(PYTHON) dv/top/build_models.py
	GMD_COVERAGE=1 $(PYTHON) -m pytest -q -n $(JOBS) dv; status=$$?; \
	  $(PYTHON) dv/coverage/report.py $(COVERAGE_DIR) && exit $$status

coverage-report:
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)

# ELABORATION CHECK
elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(ELAB_CMD) rtl/gmd_$$build.f || exit 1; \
	done

# SYNTHESIS
synth-unit:
	$(SYNTH_UNIT_CMD)

synth:
	$(SYNTH_CMD) large

# LAYOUT
# Blocks are laid out one at a time, each whole or at the small build's size (UNIT.small). The
# SIC lane array is laid out as its coefficient tables and one of its identical lanes. The
# inverter is laid out unit by unit, because its small build alone is past the machine's memory.
PNR_BLOCKS ?= gmd_det_seq gmd_job_ctrl gmd_llr_assembler gmd_state_mem gmd_chan_ingest \
  gmd_min_tracker gmd_cand_gen gmd_gram_array gmd_linear_det gmd_drsd_front gmd_perm_chol \
  gmd_sic_coef gmd_sic_lane gmd_demapper gmd_ldl_core gmd_inv_cpl gmd_inv_post gmd_inv_pack \
  gmd_inv_gnorm gmd_inv_gnoise gmd_inv_single.small

pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  echo "pnr: $$block"; \
	  $(PNR_BLOCK_CMD) $$block || status=1; \
	done; \
	$(PYTHON) pnr/report.py build/pnr $(PNR_BLOCKS) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) pnr/report.py build/pnr $(PNR_BLOCKS)

# GATE-LEVEL RESET
# The netlist is made again after any change to the sources or the synthesis setup, so the check
# never runs on an older design.
$(GATE_DIR)/synth/$(TOP).v: $(shell find rtl -type f) syn/gmd.sdc tools/synth.tcl
	mkdir -p $(GATE_DIR)
	rm -f $@
	$(GATE_SYNTH_CMD)

gate-reset: $(GATE_DIR)/synth/$(TOP).v
	$(GATE_RESET_CMD)

# GATE-LEVEL TOP-LEVEL TESTS
# The build and the tests run under a cap on resident memory, because the simulator reserves
# far more address space than it uses and a limit on virtual memory stops it early.
GATE_TOP_DIR = $(GATE_DIR)/top
GATE_TOP_MEMORY ?= 18
GATE_TOP_JOBS ?= 2
COCOTB_SHARE = $(shell cocotb-config --share)
COCOTB_LIBS = $(shell cocotb-config --lib-dir)

$(GATE_TOP_DIR)/$(TOP): $(GATE_DIR)/synth/$(TOP).v dv/gate/gmd_top_ports.vlt
	rm -rf $(GATE_TOP_DIR)
	$(PYTHON) dv/common/memcap.py $(GATE_TOP_MEMORY) $(GATE_TOP_VERILATE)
	$(MAKE) -j $(GATE_TOP_JOBS) -C $(GATE_TOP_DIR) -f Vtop.mk

gate-top: $(GATE_TOP_DIR)/$(TOP)
	$(PYTHON) dv/common/memcap.py $(GATE_TOP_MEMORY) $(PYTHON) dv/gate/run_top.py $(GATE_TOP_DIR)

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run.py

mutants-draw:
	$(PYTHON) dv/mutants/draw.py

clean:
	rm -rf build
