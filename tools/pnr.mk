# LAYOUT
# The targets below must not become the default goal of the Makefile.
PNR_SAVED_GOAL := $(.DEFAULT_GOAL)

UNIT       ?= rvt
# A unit past 40,000 cells is laid out as a reduced wrapper; PNR_SOURCE_<unit>
# names the folder of its RTL where that differs from the unit's name.
PNR_UNITS  := rvt csr dma ingest dwell valley cov rank steer jacobi_n6 spec_n6 \
	jacobi_rot16 spec_wcol16 polar couple_n6 couple_ch16
PNR_SOURCE_jacobi_n6    := jacobi
PNR_SOURCE_spec_n6      := spec
PNR_SOURCE_jacobi_rot16 := jacobi
PNR_SOURCE_spec_wcol16  := spec
PNR_SOURCE_couple_n6    := couple
PNR_SOURCE_couple_ch16  := couple
PNR_SRC     = $(or $(PNR_SOURCE_$(UNIT)),$(UNIT))
# Units synthesized for layout with every register paired to one of the RTL,
# because the equivalence proof gave no answer on registers that synthesis
# had merged by an invariant of the design.
PNR_KEEP_REGISTERS := dwell
# Units synthesized with write_hints, whose first proof is split at the netlist
# without register copies (copies/single.v of the hints). The RTL is proved
# against that netlist, and it against the synthesized one under mode: reset
# with the copies folder as hints. With copies in the first proof eqcheck
# related none of them on the record writer and gave no answer. The split
# holds only while synthesis copies no register without a reset, so
# set_register_policy must not take -unreset for these units.
PNR_COPY_HINTS := dma dwell
PNR_DIR    := $(BUILD_DIR)/pnr/$(UNIT)
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES  ?= 4
PNR_EXE    ?= $(shell command -v laypnr)
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	UNIT=$(UNIT) PNR_BUILD=$(CURDIR)/$(PNR_DIR) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-unit pnr-summary pnr-synth pnr-report pnr-equiv

# Synthesis for layout reads the unit's files of synth.mk without the
# register-file simulation models, so the macros stay Liberty cells.
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr not found"; exit 1; }
	@case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; *) echo "pnr: unknown unit $(UNIT)"; exit 1;; esac
	@mkdir -p $(PNR_DIR)/synth
	@{ grep -E '^(pkg|if|common)/' rtl/fg_doa_common.f | grep -v '/fakeregfile_' | sed 's|^|$(CURDIR)/rtl/|'; \
	  for d in $(PNR_SRC) $(SYNTH_USES_$(PNR_SRC)); do ls $(CURDIR)/rtl/$$d/*_pkg.sv 2>/dev/null; done; \
	  for d in $(PNR_SRC) $(SYNTH_USES_$(PNR_SRC)); do ls $(CURDIR)/rtl/$$d/*.sv | grep -v -e '_chk\.sv$$' -e '_pkg\.sv$$'; done; \
	  echo $(CURDIR)/syn/wrap/fg_$(UNIT)_wrap.sv; } > $(PNR_DIR)/synth/files.f
	SYNTH_STAGES=$(CURDIR)/$(PNR_DIR)/synth/stages \
	$(if $(filter $(UNIT),$(PNR_KEEP_REGISTERS)),SYNTH_REGISTER_POLICY=keep) \
	$(if $(filter $(UNIT),$(PNR_COPY_HINTS)),SYNTH_HINTS=$(CURDIR)/$(PNR_DIR)/synth/hints) gatesyn $(SYNTH_SCRIPT) fg_$(UNIT)_wrap $(PNR_DIR)/synth/files.f $(SYNTH_SDC) $(PNR_DIR)/synth \
	  $(SYNTH_THREADS) $(SYNTH_EFFORT) $(SYNTH_LIBS) > $(PNR_DIR)/synth/synth.log 2>&1 \
	  || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }
	@! grep -q '^module fakeregfile_' $(PNR_DIR)/synth/netlist.v \
	  || { echo "pnr: netlist holds a register-file model"; exit 1; }

# make pnr lays out and checks every unit, or the units given as UNIT on the
# command line, and fails if one of them fails. Each unit's outcome goes to
# its own file, so that calls on different units can run side by side.
ifeq ($(origin UNIT),command line)
PNR_LIST := $(UNIT)
else
PNR_LIST := $(PNR_UNITS)
endif

pnr:
	@mkdir -p $(BUILD_DIR)/pnr; \
	for u in $(PNR_LIST); do \
	  rm -f $(BUILD_DIR)/pnr/$$u.outcome; layout=pass; equiv=pass; \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$u || layout=fail; \
	  if [ $$layout = pass ]; then $(MAKE) --no-print-directory pnr-equiv UNIT=$$u || equiv=fail; else equiv=not-run; fi; \
	  echo "$$u layout $$layout equivalence $$equiv" > $(BUILD_DIR)/pnr/$$u.outcome; \
	done; \
	$(MAKE) --no-print-directory pnr-summary UNIT="$(PNR_LIST)"

# Outcome of every unit of the list; a unit without one has not run.
pnr-summary:
	@for u in $(PNR_LIST); do \
	  cat $(BUILD_DIR)/pnr/$$u.outcome 2>/dev/null || echo "$$u layout not-run equivalence not-run"; \
	done | tee $(BUILD_DIR)/pnr/summary.txt; \
	! grep -Eq 'fail|not-run' $(BUILD_DIR)/pnr/summary.txt

# A unit whose flow stops still gets its report, which then fails.
pnr-unit: pnr-synth
	@rm -rf $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/results $(PNR_DIR)/objects
	@start=$$(date +%s); \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/run_time_s; \
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) fg_$(UNIT) || exit 1; \
	test $$status -eq 0 || { tail -n 30 $(PNR_DIR)/flow.log; exit 1; }

pnr-report:
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) fg_$(UNIT)

# EQUIVALENCE
# Two proofs: the RTL against the synthesized netlist with the stages of
# synthesis as hints, then that netlist against the routed one register by
# register. For the units of PNR_COPY_HINTS the first proof stops at the
# netlist without register copies, and a third proves that netlist against
# the synthesized one. eqcheck refuses inputs in its own folder, so they lie
# in in/.
# An x of the reference is allowed, because the jobs keep golden_x: free, under
# which the netlist must agree with every value of the x. gatesyn ref writes
# one as the unused arm of an if chain whose registers hold otherwise.
# The first proof starts from one tick of the synchronous reset. Synthesis
# copies registers with a reset and merges equal ones, and without the reset
# eqcheck finds no relation for them and gives no answer.
PNR_EQ_DIR  := $(PNR_DIR)/eqcheck
# The register files are compared at their pins, so their Liberty cells stay.
PNR_EQ_LIBS := $(SYNTH_LIBS)
PNR_EQ_TOP  := fg_$(UNIT)_wrap
PNR_EQ_SPLIT = $(filter $(UNIT),$(PNR_COPY_HINTS))
PNR_EQ_FIRST = $(if $(PNR_EQ_SPLIT),single.v,synth.v)

define pnr_eq_job
{ echo "input_paths:"; \
  echo "  - ['in/$(1)', 'in/ref.v.boxes']"; \
  echo "  - ['in/$(2)', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(PNR_EQ_TOP)'"; \
  echo "verilog_design2_top: '$(PNR_EQ_TOP)'"; \
  echo "liberty_files: [$(foreach lib,$(PNR_EQ_LIBS),'$(lib)',)]" | sed 's/,]$$/]/'; \
  echo "clock: ['clk_i']"; \
  echo "log_file: '$(3).log'"; \
  echo "report_json: '$(3).json'"; \
  echo "budget_wall_s: 900"; \
  printf '%b' "$(4)"; } > $(PNR_EQ_DIR)/$(3).yaml
endef

pnr-equiv:
	@test -s $(PNR_DIR)/results/asap7/fg_$(UNIT)/base/6_final.v || { echo "pnr-equiv: no routed netlist of $(UNIT)"; exit 1; }
	@test -s $(PNR_DIR)/synth/stages/hints.lec || { echo "pnr-equiv: no synthesis stages of $(UNIT)"; exit 1; }
	@test -z "$(PNR_EQ_SPLIT)" || test -s $(PNR_DIR)/synth/hints/copies/single.v \
	  || { echo "pnr-equiv: no netlist without register copies of $(UNIT)"; exit 1; }
	@rm -rf $(PNR_EQ_DIR) && mkdir -p $(PNR_EQ_DIR)/in
	@cp $(PNR_DIR)/synth/netlist.v $(PNR_EQ_DIR)/in/synth.v
	@cp $(PNR_DIR)/results/asap7/fg_$(UNIT)/base/6_final.v $(PNR_EQ_DIR)/in/route.v
	@cp -r $(PNR_DIR)/synth/stages $(PNR_EQ_DIR)/in/stages
	@test -z "$(PNR_EQ_SPLIT)" || { cp $(PNR_DIR)/synth/hints/copies/single.v $(PNR_EQ_DIR)/in/single.v \
	  && cp -r $(PNR_DIR)/synth/hints/copies $(PNR_EQ_DIR)/in/copies; }
	gatesyn ref --top $(PNR_EQ_TOP) $(addprefix --lib ,$(PNR_EQ_LIBS)) -o $(PNR_EQ_DIR)/in/ref.v \
	  --findings $(PNR_EQ_DIR)/findings.txt $$(cat $(PNR_DIR)/synth/files.f) > $(PNR_EQ_DIR)/ref.log 2>&1
	@! grep -Eq '^(z|undriven|full_case|parallel_case|stop) ' $(PNR_EQ_DIR)/findings.txt \
	  || { echo "pnr-equiv: the reference holds z or undriven nets, see findings.txt"; exit 1; }
	@$(call pnr_eq_job,ref.v,$(PNR_EQ_FIRST),synth,mode: replace\ngolden_x: free\ncoarse_cells: true\nhints: ['in/stages']\nreset: {rst_ni: 0}\nreset_cycles: 1\n)
	@test -z "$(PNR_EQ_SPLIT)" || $(call pnr_eq_job,single.v,synth.v,copies,mode: reset\nhints: ['in/copies']\nreset: {rst_ni: 0}\nreset_cycles: 1\n)
	@$(call pnr_eq_job,synth.v,route.v,route,registers: paired\n)
	cd $(PNR_EQ_DIR) && eqcheck --config synth.yaml > synth.out 2>&1 || { tail -n 3 synth.out; exit 1; }
	$(if $(PNR_EQ_SPLIT),cd $(PNR_EQ_DIR) && eqcheck --config copies.yaml > copies.out 2>&1 || { tail -n 3 copies.out; exit 1; })
	cd $(PNR_EQ_DIR) && eqcheck --config route.yaml > route.out 2>&1 || { tail -n 3 route.out; exit 1; }
	@grep -h 'Verdict' $(addprefix $(PNR_EQ_DIR)/,synth.out $(if $(PNR_EQ_SPLIT),copies.out) route.out) | sed 's/.*Verdict: //'

.DEFAULT_GOAL := $(PNR_SAVED_GOAL)
