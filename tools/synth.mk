# SYNTHESIS
# The targets below must not become the default goal of the Makefile.
SYNTH_SAVED_GOAL := $(.DEFAULT_GOAL)

BUILD_DIR     ?= build
SYNTH_DIR     := $(BUILD_DIR)/syn
SYNTH_UNITS   := ingest couple dwell rvt cov jacobi rank steer spec polar valley dma csr
SYNTH_SDC     := syn/fg_doa.sdc
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_THREADS ?= 4
SYNTH_EFFORT  ?= high
# FLOW_HOME names the OpenROAD flow scripts' flow folder and comes from the
# environment.
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
# The RAM wrapper's register-file macros come last, so that the first library
# sets the time unit. Their Liberty cells replace the simulation models.
SYNTH_LIBS    += $(addprefix $(SYNTH_LIB_DIR)/, \
	fakeregfile_32x46.lib \
	fakeregfile_64x64.lib \
	fakeregfile_128x64.lib)

# synth_run TOP FOLDER: synthesize the file list FOLDER/files.f; a build
# that fails leaves a summary line saying so and the end of its log
define synth_run
start=$$(date +%s); \
if gatesyn $(SYNTH_SCRIPT) $(1) $(2)/files.f $(SYNTH_SDC) $(2) $(SYNTH_THREADS) $(SYNTH_EFFORT) $(SYNTH_LIBS) \
     > $(2)/synth.log 2>&1; then \
  estimate=$$(sed -n -e 's/.*\[FLOW-040\].* met with \([0-9.]*\) ps to spare.*/\1/p' \
                    -e 's/.*\[FLOW-040\].* missed by \([0-9.]*\) ps.*/-\1/p' $(2)/synth.log); \
  echo "$$(cat $(2)/summary.txt) $${estimate:--} $$(( $$(date +%s) - start ))" > $(2)/summary.txt; \
else \
  echo "$(1) failed - - - $$(( $$(date +%s) - start ))" > $(2)/summary.txt; \
  grep -m 5 'ERROR' $(2)/synth.log > $(2)/failure.txt || tail -n 5 $(2)/synth.log > $(2)/failure.txt; \
fi
endef

.PHONY: synth synth-top $(addprefix synth-,$(SYNTH_UNITS))

synth: $(addprefix synth-,$(SYNTH_UNITS))
	@{ printf '%-16s %9s %12s %10s %10s %8s\n' top cells area_um2 sta_ps estimate_ps time_s; \
	  for u in $(SYNTH_UNITS); do \
	    printf '%-16s %9s %12s %10s %10s %8s\n' $$(cat $(SYNTH_DIR)/$$u/summary.txt); \
	  done; } | tee $(SYNTH_DIR)/summary.txt
	@for u in $(SYNTH_UNITS); do \
	  if [ -s $(SYNTH_DIR)/$$u/failure.txt ]; then echo "$$u:"; cat $(SYNTH_DIR)/$$u/failure.txt; fi; \
	done
	@! grep -q ' failed ' $(SYNTH_DIR)/summary.txt

# Folders of other units whose modules a unit instantiates
SYNTH_USES_steer := spec
SYNTH_USES_polar := spec

# Each unit reads the shared package, the interfaces and the RAM wrapper of
# the common list, its own folder (packages first, checkers left out) and its
# synthesis wrapper.
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@rm -f $(SYNTH_DIR)/$*/failure.txt
	@{ grep -E '^(pkg|if|common)/' rtl/fg_doa_common.f | sed 's|^|$(CURDIR)/rtl/|'; \
	  for d in $* $(SYNTH_USES_$*); do ls $(CURDIR)/rtl/$$d/*_pkg.sv 2>/dev/null; done; \
	  for d in $* $(SYNTH_USES_$*); do ls $(CURDIR)/rtl/$$d/*.sv | grep -v -e '_chk\.sv$$' -e '_pkg\.sv$$'; done; \
	  echo $(CURDIR)/syn/wrap/fg_$*_wrap.sv; } > $(SYNTH_DIR)/$*/files.f
	@$(call synth_run,fg_$*_wrap,$(SYNTH_DIR)/$*)
	@cat $(SYNTH_DIR)/$*/summary.txt

synth-top:
	@mkdir -p $(SYNTH_DIR)/top
	@rm -f $(SYNTH_DIR)/top/failure.txt
	@{ sed 's|^|$(CURDIR)/rtl/|' rtl/fg_doa_common.f; \
	  grep -v '^-F' rtl/fg_doa_large.f | sed 's|^|$(CURDIR)/rtl/|'; } > $(SYNTH_DIR)/top/files.f
	@$(call synth_run,fg_doa_large,$(SYNTH_DIR)/top)
	@cat $(SYNTH_DIR)/top/summary.txt

.DEFAULT_GOAL := $(SYNTH_SAVED_GOAL)
