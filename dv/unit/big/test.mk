# Top-level runs of the full build in 4K and 8K

# $(1) test, $(2) case, $(3) plusargs
define big_test
TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_full/stamp $(BUILD)/gen/$(2)/stamp $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) full $(2) $(1) '$(VL_RUN_FLAGS)' $(3)
endef

# Cold start to equalized output
$(eval $(call big_test,big_cold_4k,big_cold_4k,+CHECK_CFO=1 +MAX_KCYCLES=3500))
$(eval $(call big_test,big_cold_8k,big_cold_8k,+CHECK_CFO=1 +MAX_KCYCLES=6500))

# Timing acquisition target, 4K, run with the resampler origin of the 1x count.
# TIMING_EST counts from the 1x output whose half-band centre tap holds front-end
# sample -22, so the count starts 11 samples before the first input.
BIG_ACQ := $(BUILD)/big/acq
BIG_RSMP_ORIGIN := -11
BIG_ACQ_GUARDS := 0 1 2
BIG_ACQ_BLOCKS := 0 10 20 30 40 50 60 70 80 90

$(BIG_ACQ)/top/acq/g%.txt: $(BUILD)/top/sim_full/stamp dv/tests/cases/acq_4k.json $(GEN_SOURCES) dv/top/acq_trials.sh
	@mkdir -p $(BIG_ACQ)/top
	@ln -sfn $(abspath $(BUILD)/top/sim_full) $(BIG_ACQ)/top/sim_full
	@PYTHON=$(PYTHON) dv/top/acq_trials.sh $(BIG_ACQ) $(word 1,$(subst _, ,$*)) $(word 2,$(subst _, ,$*)) 10 \
	  '$(VL_RUN_FLAGS) $(VL_COV_RUN) +RSMP_LATENCY=$(BIG_RSMP_ORIGIN)'

define big_acq_target
TESTS += big_acq_4k_guard$(1)
$(BUILD)/results/big_acq_4k_guard$(1).result: $(foreach block,$(BIG_ACQ_BLOCKS),$(BIG_ACQ)/top/acq/g$(1)_$(block).txt)
	@mkdir -p $$(@D)
	@cat $$^ > $$(@D)/big_acq_4k_guard$(1).log
	@awk '/^error/ || / error / {err++} / TRIAL success/ {ok++} END {n = NR; \
	  if (err > 0 || n < 100) printf "FAIL %d of %d trials did not run\n%d trials, %d errors\n", err + 100 - n, 100, n, err; \
	  else if (ok >= 90) printf "PASS %d of %d trials acquired\n%d%% success\n", ok, n, ok; \
	  else printf "FAIL %d of %d trials acquired, 90 needed\n%d%% success\n", ok, n, ok}' \
	  $$(@D)/big_acq_4k_guard$(1).log > $$@
endef
$(foreach guard,$(BIG_ACQ_GUARDS),$(eval $(call big_acq_target,$(guard))))
