# Garganey-MIMO build and test targets. Tool commands live in tools/tools.mk.

PYTHON ?= python3
TOP := gmd_top
BUILDS := large small
JOBS ?= auto

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang test test-event coverage coverage-report elab formal synth \
	synth-unit pnr pnr-report gate-reset gate-top mutants mutants-draw clean

all: lint test elab

# CI runs the test suite once, built with coverage, and the coverage target judges that run. The
# proofs and mutants start in the tail of the test run, with their output in build/ci. Each step
# prints its wall time.
ci:
	@$(PYTHON) .ci/steps.py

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
# The two top-level models are built side by side, and the model-only tests of dv/model run on the
# cores that the builds leave free. The simulations follow and share the models.
MODEL_JOBS ?= $(shell n=$(if $(filter auto,$(JOBS)),$$(nproc),$(JOBS)); echo $$(( n > 5 ? n - 4 : 1 )))

test:
	@mkdir -p build
	@$(PYTHON) dv/top/build_models.py > build/top_models.log 2>&1 & builds=$$!; \
	GMD_IDLE_FILE= $(PYTHON) -m pytest -q -n $(MODEL_JOBS) dv/model; status=$$?; \
	wait $$builds; built=$$?; \
	cat build/top_models.log; \
	[ $$built -eq 0 ] || { echo "test: the top-level models did not build"; exit 1; }; \
	$(PYTHON) -m pytest -q -n $(JOBS) dv --ignore=dv/model || status=1; \
	exit $$status

# TOP-LEVEL TESTBENCH IN THE EVENT-DRIVEN SIMULATOR
test-event:
	@$(EVENT_SIM_CMD)

# FORMAL
# Every task of the .sby file runs, the long ones first and FORMAL_JOBS tasks at a time. A task
# passes only on its DONE (PASS) line, so a failed, undecided or timed-out proof fails the target.
FORMAL_DIR := build/formal
FORMAL_TASKS = $(shell cd dv/formal && sby --dumptasks gmd_formal.sby)
FORMAL_LONG := banks_kind banks_cover chains_cover
FORMAL_ORDER = $(filter $(FORMAL_LONG),$(FORMAL_TASKS)) $(filter-out $(FORMAL_LONG),$(FORMAL_TASKS))
FORMAL_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 2 ? n / 2 : 1 )))
FORMAL_TIMEOUT ?= 1200

formal:
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@test -n "$(strip $(FORMAL_TASKS))" || { echo "formal: no task listed by dv/formal/gmd_formal.sby"; exit 1; }
	@echo "formal: $(words $(FORMAL_TASKS)) tasks, $(FORMAL_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -O -j $(FORMAL_JOBS) $(addprefix formal-task-,$(FORMAL_ORDER)) \
	  || { echo "formal: failed"; exit 1; }

# sby is kept off the job slots of this make, because a k-induction task whose induction step
# waited there for a slot held up the whole target. Each such task runs its base case and
# induction step side by side, so it takes two cores.
formal-task-%:
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	(cd dv/formal && MAKEFLAGS= timeout -k 30 $(FORMAL_TIMEOUT) sby -f -d ../../$(FORMAL_DIR)/$* gmd_formal.sby $*) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$?; \
	took=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "DONE (PASS, rc=0)" $(FORMAL_DIR)/$*.log; then \
	  echo "formal: $* passed in $$took s"; \
	  grep -E "summary: (engine_|successful|reached cover)" $(FORMAL_DIR)/$*.log | sed 's/.*\] summary: /  /'; \
	else \
	  if [ $$status -eq 124 ]; then why="timed out"; else why="exit $$status"; fi; \
	  echo "formal: $* failed ($$why) after $$took s, end of $(FORMAL_DIR)/$*.log:"; \
	  tail -n 30 $(FORMAL_DIR)/$*.log; \
	  exit 1; \
	fi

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
# The list holds the blocks whose layouts the physical design notes give as current, each whole or
# at the small build's size (UNIT.small). The large build's linear detector with its soft-symbol
# unit is not laid out, and gmd_linear_det.small and gmd_soft_sym stand for it. The
# SIC lane array is laid out as its coefficient tables and one of its identical lanes. The inverter
# is laid out unit by unit, because its small build alone is past the machine's memory, and its
# large schedule gmd_inv_block is not laid out.
PNR_BLOCKS ?= gmd_det_seq gmd_job_ctrl gmd_llr_assembler gmd_state_mem gmd_chan_ingest \
  gmd_min_tracker gmd_cand_gen gmd_gram_array gmd_soft_sym gmd_linear_det.small gmd_drsd_front \
  gmd_perm_chol gmd_sic_coef gmd_sic_lane gmd_demapper gmd_ldl_core gmd_inv_cpl gmd_inv_post \
  gmd_inv_pack gmd_inv_gnorm gmd_inv_gnoise gmd_inv_single.small gmd_inv_hline gmd_cmat_mul \
  gmd_inv_front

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
GATE_TOP_MEMORY ?= 21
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
# Each row compiles its unit test on two cores, so half as many rows as cores run at a time.
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 1 ? n / 2 : 1 )))

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

mutants-draw:
	$(PYTHON) dv/mutants/draw.py

clean:
	rm -rf build
