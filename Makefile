# Garganey-MIMO build and test targets. Tool commands live in tools/tools.mk.

PYTHON ?= python3
TOP := gmd_top
BUILDS := large small
JOBS ?= auto

include tools/tools.mk

.PHONY: all ci lint lint-verilator lint-slang test coverage coverage-report elab synth synth-unit mutants \
	mutants-draw clean

all: lint test elab

# The coverage target runs the whole test suite once, built with coverage.
ci: lint coverage elab mutants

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

# MUTANTS
mutants:
	$(PYTHON) dv/mutants/run.py

mutants-draw:
	$(PYTHON) dv/mutants/draw.py

clean:
	rm -rf build
