# LAYOUT
# The targets below must not become the default goal of the Makefile.
PNR_SAVED_GOAL := $(.DEFAULT_GOAL)

UNIT       ?= rvt
PNR_UNITS  := rvt csr dma
PNR_DIR    := $(BUILD_DIR)/pnr/$(UNIT)
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES  ?= 4
PNR_EXE    ?= $(shell command -v laypnr)
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	UNIT=$(UNIT) PNR_BUILD=$(CURDIR)/$(PNR_DIR) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-synth pnr-report

# Synthesis for layout reads the unit's files of synth.mk without the
# register-file simulation models, so the macros stay Liberty cells.
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; *) echo "pnr: unknown unit $(UNIT)"; exit 1;; esac
	@mkdir -p $(PNR_DIR)/synth
	@{ grep -E '^(pkg|if|common)/' rtl/fg_doa_common.f | grep -v '/fakeregfile_' | sed 's|^|$(CURDIR)/rtl/|'; \
	  for d in $(UNIT) $(SYNTH_USES_$(UNIT)); do ls $(CURDIR)/rtl/$$d/*_pkg.sv 2>/dev/null; done; \
	  for d in $(UNIT) $(SYNTH_USES_$(UNIT)); do ls $(CURDIR)/rtl/$$d/*.sv | grep -v -e '_chk\.sv$$' -e '_pkg\.sv$$'; done; \
	  echo $(CURDIR)/syn/wrap/fg_$(UNIT)_wrap.sv; } > $(PNR_DIR)/synth/files.f
	gatesyn $(SYNTH_SCRIPT) fg_$(UNIT)_wrap $(PNR_DIR)/synth/files.f $(SYNTH_SDC) $(PNR_DIR)/synth \
	  $(SYNTH_THREADS) $(SYNTH_EFFORT) $(SYNTH_LIBS) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@! grep -q '^module fakeregfile_' $(PNR_DIR)/synth/netlist.v \
	  || { echo "pnr: netlist holds a register-file model"; exit 1; }

# A unit whose flow stops still gets its report, which then fails.
pnr: pnr-synth
	@rm -rf $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/results $(PNR_DIR)/objects
	@start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/run_time_s; \
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) fg_$(UNIT) || exit 1; \
	test $$status -eq 0 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }

pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) fg_$(UNIT)

.DEFAULT_GOAL := $(PNR_SAVED_GOAL)
