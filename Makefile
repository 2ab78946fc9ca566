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

.PHONY: all lint elab test test-long mutants coverage formal regress ci clean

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

# With STIMULUS set to a folder, each test's generator runs once there for
# test, coverage and mutants together. RECORD=1 writes the CPU seconds of the
# run into dv/test_costs.txt, which orders later runs.
SHARE_STIMULUS = $(if $(STIMULUS),--stimulus $(STIMULUS))
RECORD_COSTS = $(if $(RECORD),--record)

test:
	SIM='$(SIM)' SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' SIM_SHARED='$(SIM_SHARED)' \
	  $(PYTHON) dv/run_tests.py --manifests 'dv/**/tests*.txt' --build $(BUILD_DIR)/test \
	  $(SHARE_STIMULUS) $(RECORD_COSTS)

test-long:
	SIM='$(SIM)' $(PYTHON) dv/run_tests.py --manifests 'dv/**/tests_long.txt' --build $(BUILD_DIR)/test-long

mutants:
	SIM='$(SIM)' $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD_DIR)/mutants --timeout 600 \
	  $(SHARE_STIMULUS)

coverage:
	$(PYTHON) dv/coverage/run_coverage.py --build $(BUILD_DIR)/coverage $(SHARE_STIMULUS) \
	  $(RECORD_COSTS)

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD_DIR)/formal $(RECORD_COSTS)

# The random top-level traffic of both builds on further seeds, outside CI
REGRESS_SEEDS ?= 11-48
REGRESS_JOBS ?= $(shell nproc 2>/dev/null || echo 2)

regress:
	SIM='$(SIM)' SIM_SHARED='$(SIM_SHARED)' $(PYTHON) dv/regress.py --seeds '$(REGRESS_SEEDS)' \
	  --jobs $(REGRESS_JOBS) --build $(BUILD_DIR)/regress

# CI STEPS
# Lint and elab run first. The other steps then run side by side and share
# CI_JOBS job slots, so the machine is never loaded past its core count. Each
# step writes its own log, and the logs are printed in CI_STEPS order.
CI_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
CI_STEPS := formal mutants test coverage
CI_START := test coverage formal mutants

.PHONY: $(addprefix ci-,$(CI_STEPS))

ci:
	@for step in lint elab; do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || exit 1; \
	  echo "make $$step took $$(( $$(date +%s) - start )) s"; \
	done
	@rm -rf $(BUILD_DIR)/ci; mkdir -p $(BUILD_DIR)/ci; start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-,$(CI_START)); status=$$?; \
	for step in $(CI_STEPS); do \
	  cat $(BUILD_DIR)/ci/$$step.log 2>/dev/null; \
	  cat $(BUILD_DIR)/ci/$$step.time 2>/dev/null || echo "make $$step did not finish"; \
	done; \
	echo "make $(CI_STEPS) took $$(( $$(date +%s) - start )) s on $(CI_JOBS) job slots"; \
	exit $$status

$(addprefix ci-,$(CI_STEPS)): ci-%:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* STIMULUS=$(BUILD_DIR)/ci/stimulus \
	  > $(BUILD_DIR)/ci/$*.log 2>&1; status=$$?; \
	echo "make $* took $$(( $$(date +%s) - start )) s" | tee $(BUILD_DIR)/ci/$*.time; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
