# Top-level tests of erd_top on both builds

TOP_TB_SOURCES := dv/top/erd_tb_if.sv dv/top/erd_tb_pkg.sv dv/top/erd_tb_top.sv
TOP_TB_FLAGS := --coverage-user --timescale 1ps/1ps --top-module erd_tb_top
TOP_RUN := dv/top/run_top.sh

# One simulator per build. A failed build leaves "failed" in its stamp, so every
# test that needs it reports FAIL instead of stopping make.
$(BUILD)/top/sim_%/stamp: $(shell cat $(TOP_F)) $(TOP_F) $(TOP_TB_SOURCES)
	@mkdir -p $(@D)
	@if $(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) $(TOP_TB_FLAGS) -GNMAX=$(NMAX_$*) -f $(TOP_F) \
	    $(TOP_TB_SOURCES) -Mdir $(@D)/obj -o erd_tb > $(@D)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

# $(1) test, $(2) simulator build, $(3) case or -, $(4) plusargs
define top_test
TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_$(2)/stamp $(if $(filter -,$(3)),,$(BUILD)/gen/$(3)/stamp) $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) $(2) $(3) $(1) '$(VL_RUN_FLAGS)' $(4)
endef

# Register map and reset values
$(eval $(call top_test,top_regs,2k,-,+TEST=regs +MAX_KCYCLES=200))
$(eval $(call top_test,top_regs_full,full,-,+TEST=regs +MAX_KCYCLES=200))

# Cold start to equalized output
$(eval $(call top_test,top_cold_2k,2k,cold_2k_16qam,+CHECK_CFO=1 +MAX_KCYCLES=2500))
$(eval $(call top_test,top_cold_2k_full,full,cold_2k_16qam,+CHECK_CFO=1 +MAX_KCYCLES=2500))
$(eval $(call top_test,top_first_symbols_2k,2k,cold_2k_16qam,+FIRST_SYMBOLS=4 +MAX_KCYCLES=2500))
$(eval $(call top_test,top_spacing_random,2k,cold_2k_16qam,+SPACING_EXTRA=6 +SEED=7 +MAX_KCYCLES=3600))

# Integer CFO and scattered-pilot phase
$(foreach offset,m32 m1 0 p1 p32,$(eval $(call top_test,top_int_offset_$(offset),2k,int_offset_$(offset),+CHECK_CFO=1 +MIN_SYMBOLS=6 +MAX_KCYCLES=2000)))
$(foreach phase,0 1 2 3,$(eval $(call top_test,top_sp_phase_$(phase),2k,sp_phase_$(phase),+MIN_SYMBOLS=6 +MAX_KCYCLES=2000)))

# Frequency tracking target
$(eval $(call top_test,top_track_2k,2k,track_2k_100hz,+TEST=track +TRACK_SYMBOLS=100 +MAX_KCYCLES=6500))

# Output backpressure, stall and drop
$(eval $(call top_test,top_backpressure,2k,traffic_2k_64qam,+READY_PCT=55 +SEED=3 +MAX_KCYCLES=3500))
$(eval $(call top_test,top_stall_drop,2k,traffic_2k_64qam,+STALL_AT_SYMBOL=3 +STALL_SYMBOLS=4 +MAX_KCYCLES=3500))

# Reset, commits and mode change under traffic
$(eval $(call top_test,top_reset_traffic,2k,traffic_2k_64qam,+TEST=reset_traffic +SEED=5 +MAX_KCYCLES=3500))
$(eval $(call top_test,top_commit_sweep,2k,traffic_2k_64qam,+TEST=commit_sweep +SEED=11 +MAX_KCYCLES=3500))
$(eval $(call top_test,top_mode_change,2k,mode_change_2k,+TEST=mode_change +SWITCH_MODE=0 +SWITCH_GUARD=2 +MAX_KCYCLES=3500))
$(eval $(call top_test,top_commit_no_timing,2k,no_signal_2k,+TEST=commit_no_timing +SEED=13 +MAX_KCYCLES=2500))
$(eval $(call top_test,top_commit_pending,2k,traffic_2k_64qam,+TEST=commit_pending +SEED=17 +MAX_KCYCLES=3500))

# Dropout and window slips
$(eval $(call top_test,top_dropout,2k,dropout_2k,+MIN_SYMBOLS=30 +MAX_KCYCLES=3000))
$(eval $(call top_test,top_slip_200ppm_slow,2k,slip_2k_200ppm_slow,+MIN_SYMBOLS=60 +MAX_KCYCLES=6000))
$(eval $(call top_test,top_slip_200ppm_fast,2k,slip_2k_200ppm_fast,+MIN_SYMBOLS=60 +MAX_KCYCLES=6000))

# Timing acquisition target: 100 seeded trials per guard in blocks of ten, 90% needed
ACQ_GUARDS := 0 1 2
ACQ_BLOCKS := 0 10 20 30 40 50 60 70 80 90

# The 1x count starts at resampler output 0, whose half-band centre is
# front-end sample -22, so its origin lies 11 1x samples before the first input.
ACQ_RSMP_ORIGIN := -11

$(BUILD)/top/acq/g%.txt: $(BUILD)/top/sim_full/stamp dv/tests/cases/acq_4k.json $(GEN_SOURCES) dv/top/acq_trials.sh
	@PYTHON=$(PYTHON) dv/top/acq_trials.sh $(BUILD) $(word 1,$(subst _, ,$*)) $(word 2,$(subst _, ,$*)) 10 \
	  '$(VL_RUN_FLAGS) $(VL_COV_RUN) +RSMP_LATENCY=$(ACQ_RSMP_ORIGIN)'

define acq_target
TESTS += top_acq_4k_guard$(1)
$(BUILD)/results/top_acq_4k_guard$(1).result: $(foreach block,$(ACQ_BLOCKS),$(BUILD)/top/acq/g$(1)_$(block).txt)
	@mkdir -p $$(@D)
	@cat $$^ > $$(@D)/top_acq_4k_guard$(1).log
	@awk '$$$$1 == "error" || $$$$2 == "error" {err++} / TRIAL success/ {ok++} END {n = NR; \
	  if (err > 0 || n < 100) printf "FAIL %d of %d trials did not run\n%d trials, %d errors\n", err + 100 - n, 100, n, err; \
	  else if (ok >= 90) printf "PASS %d of %d trials acquired\n%d%% success\n", ok, n, ok; \
	  else printf "FAIL %d of %d trials acquired, 90 needed\n%d%% success\n", ok, n, ok}' \
	  $$(@D)/top_acq_4k_guard$(1).log > $$@
endef
$(foreach guard,$(ACQ_GUARDS),$(eval $(call acq_target,$(guard))))
