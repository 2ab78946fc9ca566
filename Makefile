BUILDS := small large
BUILD_DIR := build
PYTHON ?= python3

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gl.mk

VERILATOR_LINT = verilator --lint-only -Wall --top-module fg_doa_$(1) \
	rtl/lint/waivers.vlt -F rtl/fg_doa_$(1).f
SLANG_LINT = slang --quiet --top fg_doa_$(1) -F rtl/fg_doa_$(1).f

.PHONY: all lint elab test test-long mutants coverage formal ci clean

all: lint elab test

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint $$b: verilator"; $(call VERILATOR_LINT,$$b); \
	  echo "lint $$b: slang"; $(call SLANG_LINT,$$b); \
	done

elab:
	@set -e; mkdir -p $(BUILD_DIR)/elab; for b in $(BUILDS); do \
	  echo "elab $$b"; \
	  (cd rtl && $(call elab_run,fg_doa_$$b,fg_doa_$$b.f)) > $(BUILD_DIR)/elab/$$b.log 2>&1 \
	    || { cat $(BUILD_DIR)/elab/$$b.log; exit 1; }; \
	  if grep -Eiq '^(error|warning)' $(BUILD_DIR)/elab/$$b.log; then cat $(BUILD_DIR)/elab/$$b.log; exit 1; fi; \
	done

test:
	SIM='$(SIM)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' $(PYTHON) dv/run_tests.py \
	  --manifests 'dv/**/tests*.txt' --build $(BUILD_DIR)/test

test-long:
	SIM='$(SIM)' $(PYTHON) dv/run_tests.py --manifests 'dv/**/tests_long.txt' --build $(BUILD_DIR)/test-long

mutants:
	SIM='$(SIM)' $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD_DIR)/mutants --timeout 600

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD_DIR)/coverage

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD_DIR)/formal

# Each step reports its own run time.
ci:
	@for step in lint elab formal mutants test coverage; do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || exit 1; \
	  echo "make $$step took $$(( $$(date +%s) - start )) s"; \
	done

clean:
	rm -rf $(BUILD_DIR)
