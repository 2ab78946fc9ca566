# GATE-LEVEL SIMULATION
# The targets below must not become the default goal of the Makefile.
GL_SAVED_GOAL := $(.DEFAULT_GOAL)

GL_DIR       := $(BUILD_DIR)/gl
GL_NETLIST   := $(SYNTH_DIR)/top/netlist.v
GL_CELL_DIR  ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS      = $(sort $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)) $(GL_CELL_DIR)/empty.v
GL_THREADS   ?= 3
GL_RESET_CLOCKS ?= 1 2
GL_RUN_CLOCKS   ?= 1000
GL_RESET_LIMIT  ?= 1800  # seconds of one reset run

# Sources of the large build, so that a changed RTL file brings a new netlist
GL_RTL := $(addprefix rtl/,$(filter %.sv,$(shell cat rtl/fg_doa_common.f rtl/fg_doa_large.f)))

# The cell models run without their specify blocks, so every cell has zero
# delay and no timing check. Registers and the register-file models start
# unknown, because no -initreg or two-state option is given.
GL_POPPY = poppy sim --seed $(SIM_SEED) --stop-after-errors 20 -nospecify --threads $(GL_THREADS) \
	$(GL_CELLS) $(CURDIR)/$(GL_NETLIST)

.PHONY: gl gl-test gl-reset gl-inputs

gl:
	@status=0; \
	$(MAKE) --no-print-directory gl-test || status=1; \
	$(MAKE) --no-print-directory gl-reset || status=1; \
	exit $$status

$(GL_NETLIST): $(GL_RTL) $(SYNTH_SDC) $(SYNTH_SCRIPT)
	$(MAKE) --no-print-directory synth-top
	@! grep -q ' failed ' $(SYNTH_DIR)/top/summary.txt

gl-inputs: $(GL_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@for f in $(GL_CELLS); do test -s $$f || { echo "gl: no cell models at $$f"; exit 1; }; done
	@test -n "$$(command -v poppy)" || { echo "gl: the simulator is not installed"; exit 1; }
	@echo "gl: $$(grep -c '_ASAP7_75t_R ' $(GL_NETLIST)) standard cells and \
	$$(grep -c '^ *fakeregfile_' $(GL_NETLIST)) register files in $(GL_NETLIST)"

gl-test: gl-inputs
	@mkdir -p $(GL_DIR)
	@start=$$(date +%s); \
	SIM='$(GL_POPPY) -F {filelist} --top {top}' $(PYTHON) dv/run_tests.py \
	  --manifests 'dv/gl/netlist.txt' --build $(GL_DIR)/test --jobs 1; status=$$?; \
	took=$$(( $$(date +%s) - start )); \
	clocks=$$(sed -n 's/^TB_INFO .* strobes, \([0-9]*\) clocks$$/\1/p' $(GL_DIR)/test/*/sim.log | head -n 1); \
	if [ -n "$$clocks" ] && [ $$took -gt 0 ]; then \
	  echo "make gl-test took $$took s for $$clocks clocks, $$(( clocks / took )) clocks per second"; \
	else echo "make gl-test took $$took s"; fi; \
	exit $$status

# One run for each reset length in GL_RESET_CLOCKS
gl-reset: gl-inputs
	@start=$$(date +%s); status=0; \
	for clocks in $(GL_RESET_CLOCKS); do \
	  work=$(GL_DIR)/reset_$$clocks; mkdir -p $$work; \
	  (cd $$work && timeout $(GL_RESET_LIMIT) $(GL_POPPY) -F $(CURDIR)/dv/gl/fg_gl_reset.f --top fg_gl_reset_tb \
	    +reset_clocks=$$clocks +run_clocks=$(GL_RUN_CLOCKS)) > $$work/sim.log 2>&1; code=$$?; \
	  grep -E '^(GL_INFO|GL_ERROR)' $$work/sim.log; \
	  if [ $$code -eq 0 ] && grep -q '^TEST PASSED' $$work/sim.log && ! grep -q '^TEST FAILED' $$work/sim.log; then \
	    echo "PASS  reset of $$clocks clocks"; \
	  else \
	    echo "FAIL  reset of $$clocks clocks (exit $$code, $$work/sim.log)"; tail -n 5 $$work/sim.log; status=1; \
	  fi; \
	done; \
	echo "make gl-reset took $$(( $$(date +%s) - start )) s"; \
	exit $$status

.DEFAULT_GOAL := $(GL_SAVED_GOAL)
