# Mutation run over the deliberate faults in dv/mutants/mutants.tsv, outside TESTS

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.txt
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 1200

# A mutant's test runs for seconds after a build of minutes, so the copies compile
# without optimization.
MUTANT_MAKE_FLAGS ?= VL_OPT_FAST=-O0 VL_OPT_GLOBAL=-O0 VL_BUILD_JOBS=2

# A row can name a cheaper CI test than the bench of its unit once that test has been seen
# to kill the mutant. fft_stream_2k_n2k kills m12 and m28 in about 30 CPU-seconds, where
# fft_mixed took about 107, because the mutant fails every window and the test runs them all.

# Rows as id:test, the slowest tests first
MUTANT_ORDER := fft_mixed trk_track acq_2k_g16_breaks cfg_unit sbm_unit plt_pass1
MUTANT_ROWS := $(shell awk -F'\t' '/^m[0-9]/ {print $$1 ":" $$7}' $(MUTANT_TABLE))
MUTANT_ROWS := $(foreach t,$(MUTANT_ORDER),$(filter %:$(t),$(MUTANT_ROWS))) \
	$(filter-out $(foreach t,$(MUTANT_ORDER),%:$(t)),$(MUTANT_ROWS))

# The test's own result is the unchanged run, so a change to the test or its unit
# runs its mutants again. MUTANT_IDS runs the listed rows again in any case.
MUTANT_IDS ?=

define mutant_rule
$(MUTANT_DIR)/$(1).status: $(BUILD)/results/$(2).result $(MUTANT_TABLE) dv/mutants/run.sh \
	$(if $(filter $(1),$(MUTANT_IDS)),FORCE)
	@MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) VERILATOR=$(VERILATOR) PYTHON=$(PYTHON) \
		dv/mutants/run.sh mutant $(MUTANT_TABLE) $(1) $(MUTANT_DIR) $(MUTANT_MAKE_FLAGS)
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(word 1,$(subst :, ,$(row))),$(word 2,$(subst :, ,$(row))))))

.PHONY: mutants FORCE
FORCE:

mutants: $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/$(word 1,$(subst :, ,$(row))).status)
	@dv/mutants/run.sh summary $(MUTANT_TABLE) $(MUTANT_WAIVERS) $(BUILD)/results $(MUTANT_DIR)
