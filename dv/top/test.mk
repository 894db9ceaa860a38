# Top-level tests of erd_top on both builds

TOP_TB_SOURCES := dv/top/erd_tb_if.sv dv/top/erd_tb_pkg.sv dv/top/erd_tb_slip_cover.sv dv/top/erd_tb_top.sv
# Bound into erd_trk, so only the full-top builds take it
TOP_TRACE_SOURCES := dv/top/erd_tb_sco_trace.sv
TOP_TB_INCLUDES := $(wildcard dv/top/*.svh)
# Every delay of the testbench is 100 ps or more at run time, so no #0 scheduling is compiled in
TOP_TB_FLAGS := --coverage-user --timescale 1ps/1ps --top-module erd_tb_top --no-sched-zero-delay
TOP_RUN := dv/top/run_top.sh

# One simulator per build. A failed build leaves "failed" in its stamp, so every
# test that needs it reports FAIL instead of stopping make.
$(BUILD)/top/sim_%/stamp: $(shell cat $(TOP_F)) $(TOP_F) $(TOP_TB_SOURCES) $(TOP_TRACE_SOURCES) $(TOP_TB_INCLUDES)
	@mkdir -p $(@D)
	@if $(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) $(VL_LTO_$*) $(TOP_TB_FLAGS) -GNMAX=$(NMAX_$*) -f $(TOP_F) \
	    $(TOP_TB_SOURCES) $(TOP_TRACE_SOURCES) -Mdir $(@D)/obj -o erd_tb > $(@D)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

$(BUILD)/top/%/stamp: VL_OPT_FAST = $(VL_OPT_TOP)
$(BUILD)/top/%/stamp: VL_OPT_GLOBAL = $(VL_OPT_TOP)
$(BUILD)/top/%/stamp: VL_ONE_FILE = 0

# The model asks the runtime's VerilatedContext::assertCtlGet about every assertion on every
# clock, which took a fifth of the run time of top_cold_2k. Link-time optimization inlines the
# query, and the 2K build then ran top_cold_2k in 29 % less CPU time. The 2K build took 872
# CPU-seconds with it and 926 without, so both builds take it.
VL_LTO_FLAGS = -CFLAGS -flto -LDFLAGS -flto=$(VL_BUILD_JOBS) -LDFLAGS $(VL_OPT_TOP)
VL_LTO_2k = $(VL_LTO_FLAGS)
VL_LTO_full = $(VL_LTO_FLAGS)

# $(1) test, $(2) simulator build, $(3) case or -, $(4) plusargs
define top_test
TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_$(2)/stamp $(if $(filter -,$(3)),,$(BUILD)/gen/$(3)/stamp) $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) $(2) $(3) $(1) '$(VL_RUN_FLAGS)' $(4)
endef

# The same for a test that make accept runs instead of CI. CI keeps one case per function
# and error path, so further placements and draws of a function run here.
ACCEPT_TESTS ?=
define accept_test
ACCEPT_TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_$(2)/stamp $(if $(filter -,$(3)),,$(BUILD)/gen/$(3)/stamp) $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) $(2) $(3) $(1) '$(VL_RUN_FLAGS)' $(4)
endef

# A case drawn from a base case with field overrides: $(1) case, $(2) base, $(3) overrides
define gen_variant
$(BUILD)/gen/$(1)/stamp: $(GEN_CASES)/$(2).json $(GEN_SOURCES)
	@mkdir -p $$(@D)
	@if $(PYTHON) dv/gen/erd_gen.py $$< -o $$(@D) $(3) --set seed=$(1) > $$(@D)/gen.log 2>&1; \
	then echo ok > $$@; else echo failed > $$@; fi
endef

# Register map and reset values
$(eval $(call top_test,top_regs,2k,-,+TEST=regs +MAX_KCYCLES=200))
$(eval $(call top_test,top_regs_full,full,-,+TEST=regs +MAX_KCYCLES=200))

# Cold start to equalized output
$(eval $(call top_test,top_cold_2k,2k,cold_2k_16qam,+CHECK_CFO=1 +FIRST_SYMBOLS=4 +MAX_KCYCLES=5500))
$(eval $(call accept_test,top_cold_2k_full,full,cold_2k_16qam,+CHECK_CFO=1 +MAX_KCYCLES=5500))
$(eval $(call accept_test,top_first_symbols_2k,2k,cold_2k_16qam,+FIRST_SYMBOLS=4 +MAX_KCYCLES=5500))
$(eval $(call accept_test,top_spacing_random,2k,cold_2k_16qam,+SPACING_EXTRA=6 +SEED=7 +MAX_KCYCLES=3600))

# Integer CFO and scattered-pilot phase
$(foreach offset,m32 m1 0 p1 p32,$(eval $(call accept_test,top_int_offset_$(offset),2k,int_offset_$(offset),+CHECK_CFO=1 +MIN_SYMBOLS=6 +MAX_KCYCLES=2000)))
$(foreach phase,0 1 2 3,$(eval $(call accept_test,top_sp_phase_$(phase),2k,sp_phase_$(phase),+MIN_SYMBOLS=6 +MAX_KCYCLES=2000)))

# Frequency tracking target
$(eval $(call accept_test,top_track_2k,2k,track_2k_100hz,+TEST=track +TRACK_SYMBOLS=100 +MAX_KCYCLES=6500))
$(eval $(call accept_test,top_track_4k,full,track_4k_100hz,+TEST=track +TRACK_SYMBOLS=50 +MAX_KCYCLES=6000))

# Sampling-clock tracking with the reset SCO gains, at F/M = 1/30 (the reset TRK) in AWGN and
# F/M = 63/2 in the fading channels. SCO_EST is read twice per symbol period from the start of
# tracking. Every read is held to the pull-in bound, the residual is the RMS against the true
# ratio over the residual window of the specification, and the window must hold a batch
# update. Every output symbol is judged against the genie from the first one.
SCO_PULL_IN := +PULL_IN_PPM=10 +PULL_IN_FROM=60
# In Jakes fading the block and the genie differ by up to about 2.3 dB on single symbols in
# either direction, where the pilots of one of them sit in a fade, so there every symbol is
# judged against 3 dB, as in the delay-step tests, while the MER over the run keeps its
# 1 dB. A loop error that spoils the data costs far more than that.
SCO_JAKES_MARGIN := +SYMBOL_MARGIN=3
SCO_WINDOW_2K_1_30 := +WINDOW_START=306 +WINDOW_SYMBOLS=1230
SCO_WINDOW_2K_63_2 := +WINDOW_START=206 +WINDOW_SYMBOLS=730
SCO_WINDOW_8K_63_2 := +WINDOW_START=206 +WINDOW_SYMBOLS=730
SCO_AWGN_RUN := +TEST=sco $(SCO_WINDOW_2K_1_30) $(SCO_PULL_IN)
SCO_FADING_RUN := +TEST=sco +TRK_F=63 +TRK_M=2 $(SCO_WINDOW_2K_63_2) $(SCO_PULL_IN)
SCO_8K_RUN := +TEST=sco +TRK_F=63 +TRK_M=2 $(SCO_WINDOW_8K_63_2) $(SCO_PULL_IN)
# Each case runs to the end of its window. Tracking starts within about 25 symbols of the
# stream, and the case carries 30 more symbols than the window end.
SCO_SYMBOLS_AWGN := 1580
SCO_SYMBOLS_FADING := 980
SCO_SYMBOLS_8K := 980
SCO_KCYCLES_AWGN := 56000
SCO_KCYCLES_FADING := 42000
SCO_KCYCLES_8K := 168000
SCO_PPM_NAMES := p10 m10 p50 m50 p200 m200
sco_ppm = $(subst m,-,$(subst p,,$(1)))
$(foreach ppm,$(SCO_PPM_NAMES),\
  $(eval $(call gen_variant,sco_2k_awgn_$(ppm),sco_2k_awgn,--set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=$(SCO_SYMBOLS_AWGN))))
$(foreach profile,static jakes,$(foreach ppm,$(SCO_PPM_NAMES),\
  $(eval $(call gen_variant,sco_2k_$(profile)_$(ppm),sco_2k_$(profile),--set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=$(SCO_SYMBOLS_FADING)))))
$(eval $(call accept_test,top_sco_2k_awgn_p200,2k,sco_2k_awgn_p200,$(SCO_AWGN_RUN) +MAX_KCYCLES=$(SCO_KCYCLES_AWGN)))
$(eval $(call accept_test,top_sco_2k_awgn_m200,2k,sco_2k_awgn_m200,$(SCO_AWGN_RUN) +MAX_KCYCLES=$(SCO_KCYCLES_AWGN)))
$(eval $(call accept_test,top_sco_2k_static_m200,2k,sco_2k_static_m200,$(SCO_FADING_RUN) +MAX_KCYCLES=$(SCO_KCYCLES_FADING)))
$(eval $(call accept_test,top_sco_2k_jakes_p200,2k,sco_2k_jakes_p200,$(SCO_FADING_RUN) $(SCO_JAKES_MARGIN) +MAX_KCYCLES=$(SCO_KCYCLES_FADING)))
$(eval $(call accept_test,top_sco_2k_jakes_m200,2k,sco_2k_jakes_m200,$(SCO_FADING_RUN) $(SCO_JAKES_MARGIN) +MAX_KCYCLES=$(SCO_KCYCLES_FADING)))

# CI: a short Jakes pull-in at -200 ppm, the bound on every read up to the first batch update.
# Six pull-in batches and one full batch of 71 symbols place that update about 130 symbols
# into tracking, and the test allows 140.
$(eval $(call gen_variant,sco_jakes_ci,sco_2k_jakes,--set sco_ppm=-200 --set symbols=175))
$(eval $(call top_test,top_sco_jakes_ci,2k,sco_jakes_ci,+TEST=sco_pull_in +TRK_F=63 +TRK_M=2 \
  +FIRST_BATCH_BY=140 $(SCO_PULL_IN) $(SCO_JAKES_MARGIN) +MAX_KCYCLES=7500))

# Cold start at 200 ppm with the reset loop settings: every output symbol matched and within
# 1 dB of the genie from the first one, each of the first eight on its own
$(foreach ppm,p200 m200,$(eval $(call gen_variant,sco_start_2k_$(ppm),sco_2k_awgn,\
  --set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=84)))
$(foreach ppm,p200 m200,$(eval $(call accept_test,top_sco_start_2k_$(ppm),2k,sco_start_2k_$(ppm),\
  +TEST=sco_start +FIRST_SYMBOLS=8 +MAX_KCYCLES=3600)))

# The same cold start in the quasi-static 5.2 us exponential channel at GI 1/4. The seed
# follows the power-weighted centres of the sub-bands there, so it starts further off.
$(foreach ppm,p200 m200,$(eval $(call gen_variant,sco_start_static_2k_$(ppm),sco_2k_static,\
  --set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=84)))
$(foreach ppm,p200 m200,$(eval $(call accept_test,top_sco_start_static_2k_$(ppm),2k,sco_start_static_2k_$(ppm),\
  +TEST=sco_start +FIRST_SYMBOLS=8 +MAX_KCYCLES=4200)))
$(eval $(call gen_variant,sco_start_static_2k_ci,sco_2k_static,--set sco_ppm=-200 --set symbols=52))
$(eval $(call top_test,top_sco_start_static_2k_ci,2k,sco_start_static_2k_ci,+TEST=sco_start +FIRST_SYMBOLS=8 +MAX_KCYCLES=2800))

# Output backpressure, stall and drop
$(eval $(call accept_test,top_backpressure,2k,traffic_2k_64qam,+READY_PCT=55 +SEED=3 +MAX_KCYCLES=3500))
# In CI the stream ends 16 symbols earlier, which still leaves about 15 symbols after the stall
$(eval $(call gen_variant,traffic_2k_ci,traffic_2k_64qam,--set symbols=48))
$(eval $(call top_test,top_stall_drop,2k,traffic_2k_ci,+STALL_AT_SYMBOL=3 +STALL_SYMBOLS=4 +MAX_KCYCLES=3500))

# Reset, commits and mode change under traffic
# The cold start after the reset takes about 36 symbol periods to its first output, so the
# reset case runs 88 symbols
$(eval $(call gen_variant,traffic_2k_reset,traffic_2k_64qam,--set symbols=88))
$(eval $(call top_test,top_reset_traffic,2k,traffic_2k_reset,+TEST=reset_traffic +SEED=5 +MAX_KCYCLES=3900))
# A reset of one clock with every power group on, released with an input sample
$(eval $(call accept_test,top_reset_pulse,2k,traffic_2k_reset,+TEST=reset_traffic +RESET_CLOCKS=1 +SEED=5 +MAX_KCYCLES=3900))
$(eval $(call accept_test,top_commit_sweep,2k,traffic_2k_64qam,+TEST=commit_sweep +SEED=11 +MAX_KCYCLES=3500))
$(eval $(call accept_test,top_mode_change,2k,mode_change_2k,+TEST=mode_change +SWITCH_MODE=0 +SWITCH_GUARD=2 +MAX_KCYCLES=3500))
$(eval $(call top_test,top_commit_no_timing,2k,no_signal_2k,+TEST=commit_no_timing +SEED=13 +MAX_KCYCLES=2500))
$(eval $(call top_test,top_commit_pending,2k,traffic_2k_64qam,+TEST=commit_pending +SEED=17 +MAX_KCYCLES=3500))

# Dropouts. A dropout in tracking flushes the three held symbols and abandons the captured one.
$(eval $(call top_test,top_dropout,2k,dropout_2k,+MIN_SYMBOLS=24 +EXPECT_DROPOUTS=1 +WARM_FIGURE=1 +MAX_KCYCLES=3400))
$(eval $(call top_test,top_dropout_acq,2k,dropout_acq_2k,+MIN_SYMBOLS=8 +MAX_KCYCLES=2500))

# MER at 200 ppm once the SCO loop settled, and around every slip
SCO_MER_LOOP := +TEST=sco_mer +TRK_F=8 +TRK_M=2 +SCO_KP=49152 +SCO_KI=4096
SCO_MER_RUN := $(SCO_MER_LOOP) +SETTLE_SYMBOLS=80
# The slip tests turn the acquisition seed off, because a seeded loop starts within a few ppm
# and the window would not drift far enough to slip. The output then waits for the loop, and
# every symbol is judged from the first, the first eight each against the genie. The unseeded
# loop now pulls in before the first output symbol, so every slip under the drift comes while
# the output is held and none can have output on both sides. These tests therefore count at
# least two slips instead, and top_delay_step_2k keeps a slip with output flowing in CI.
SLIP_LOOP := $(SCO_MER_LOOP) +SCO_SEED=0 +FIRST_SYMBOLS=8 +SLIP_OUTPUT_AROUND=0 +MIN_SLIPS=2
SLIP_RUN := $(SLIP_LOOP) +SETTLE_SYMBOLS=80
$(eval $(call accept_test,top_slip_200ppm_slow,2k,slip_2k_200ppm_slow,$(SLIP_RUN) +MIN_SYMBOLS=12 +MAX_KCYCLES=6000))
$(eval $(call accept_test,top_slip_200ppm_fast,2k,slip_2k_200ppm_fast,$(SLIP_RUN) +MIN_SYMBOLS=12 +MAX_KCYCLES=6000))
$(eval $(call accept_test,top_slip_pilot_8_2_2k,2k,slip_pilot_8_2_2k,$(SLIP_RUN) +MIN_SYMBOLS=12 +MAX_KCYCLES=6000))
$(eval $(call accept_test,top_slip_pilot_16_4_2k,2k,slip_pilot_16_4_2k,$(SLIP_RUN) +MIN_SYMBOLS=12 +MAX_KCYCLES=6000))
# CI: the same slips at -200 ppm, after a shorter settling time
$(eval $(call gen_variant,slip_2k_200ppm_short,slip_2k_200ppm_slow,--set symbols=76))
$(eval $(call top_test,top_slip_200ppm_ci,2k,slip_2k_200ppm_short,$(SLIP_LOOP) +SETTLE_SYMBOLS=14 +MIN_SYMBOLS=8 +MAX_KCYCLES=3600))

# Front-end DC offset: MER from five time constants of the DC-removal pole (5 x 2^15 inputs)
$(eval $(call accept_test,top_dc_offset,2k,dc_offset_2k,+MEASURE_FROM_SAMPLE=163840 +MIN_SYMBOLS=20 +MAX_KCYCLES=2500))

# Sleep and wake, drain, power handshake. The CI sleep cases end 12 symbols earlier, which
# leaves six output symbols after the wake.
$(eval $(call gen_variant,sleep_2k_ci,sleep_2k,--set symbols=66))
$(eval $(call top_test,top_sleep_ret_2k,2k,sleep_2k_ci,+TEST=sleep +PWR_MAX_DELAY_NS=1000 +MAX_KCYCLES=3500))
$(eval $(call accept_test,top_sleep_off_2k,2k,sleep_2k,+TEST=sleep +PWR_OFF=1 +SEED=3 +MAX_KCYCLES=3500))
# The receiver clock runs 768 samples (3 Ng) off during the gap, so both verifications fail
$(eval $(call accept_test,top_wake_drift_2k,2k,wake_drift_2k,+TEST=sleep +GAP_SKEW=1536 +EXPECT_WARM_FAIL=1 +MAX_KCYCLES=4200))
$(eval $(call top_test,top_drain_stall_2k,2k,traffic_2k_64qam,+TEST=sleep +STALL_DRAIN=1 +SLEEP_AT_SYMBOLS=4 +SLEEP_SYMBOLS=2 +MAX_KCYCLES=3500))
$(eval $(call accept_test,top_drain_slow_8k,full,big_cold_8k,+TEST=sleep_out +PWR_OFF=1 +READY_EVERY=8 +SLEEP_AT_SYMBOLS=3 +WAKE=0 +MAX_KCYCLES=5000))
$(foreach sim,2k full,$(eval $(BUILD)/top/sim_$(sim)/stamp: dv/top/erd_tb_race.svh))

# CTRL.SLEEP written at clocks around a boundary and the window start planned at it, on a
# continuous 2K GI 1/32 stream
$(eval $(call gen_variant,race_2k,traffic_2k_64qam,--set guard=0 --set symbols=260))
$(eval $(call accept_test,top_sleep_race_2k,2k,race_2k,+TEST=sleep_race +RACE_WRITES=12 +RACE_EDGE=4 +MAX_KCYCLES=6000))
$(eval $(call top_test,top_power_handshake,2k,-,+TEST=power +PWR_MAX_DELAY_NS=2000 +SEED=9 +MAX_KCYCLES=400))

# Blind detection on the 2K build and a guard change in automatic mode
# On the full build detection alone takes L_DET periods of 8K GI 1/4 (16 2K symbols)
BLIND_SYMBOLS_0 := 60
BLIND_SYMBOLS_1 := 48
BLIND_SYMBOLS_2 := 40
$(foreach mode,0 1 2,$(foreach guard,0 1 2 3,\
  $(eval $(call gen_variant,blind_m$(mode)_g$(guard),blind,--set mode=$(mode) --set guard=$(guard) --set symbols=$(BLIND_SYMBOLS_$(mode))))))
$(foreach guard,0 1 2 3,$(eval $(call accept_test,top_blind_2k_g$(guard),2k,blind_m0_g$(guard),+TEST=blind +MIN_SYMBOLS=4 +MAX_KCYCLES=2000)))
$(eval $(call accept_test,top_auto_guard_2k,2k,auto_guard_2k,+TEST=auto_change +MAX_KCYCLES=5000))
# The cold start after the change is held for the SCO loop as well, because the first start
# never reached a batch-driven word, so CI sends 66 symbols at GI 1/8
AUTO_GUARD_EARLY_CI := [{"mode": 0, "guard": 0, "symbols": 30}, {"mode": 0, "guard": 2, "symbols": 66}]
$(eval $(call gen_variant,auto_guard_early_2k_ci,auto_guard_early_2k,--set 'segments=$(AUTO_GUARD_EARLY_CI)'))
$(eval $(call top_test,top_auto_guard_early_2k,2k,auto_guard_early_2k_ci,+TEST=auto_change +MAX_KCYCLES=4500))

# Live reconfiguration: bandwidth under traffic, commits in and next to the boundary clock,
# restart commits of the map and of the pilots, and commits that must not break the sequence
$(eval $(call accept_test,top_bandwidth_2k,2k,bandwidth_2k,+TEST=bandwidth +MAX_KCYCLES=4800))
$(eval $(call top_test,top_commit_boundary_2k,2k,traffic_2k_64qam,+TEST=commit_boundary +MAX_KCYCLES=3000))
$(eval $(call accept_test,top_restart_map_2k,2k,restart_map_2k,+TEST=restart_map +MAX_KCYCLES=3200))
$(eval $(call accept_test,top_restart_pilot_2k,2k,restart_pilot_2k,+TEST=restart_pilot +MAX_KCYCLES=3200))
$(eval $(call accept_test,top_restart_boost_2k,2k,restart_boost_2k,+TEST=restart_pilot +MAX_KCYCLES=3200))
# Cold starts with the densest, a middle and the sparsest scattered-pilot pattern
$(eval $(call accept_test,top_pilot_dense_2k,2k,pilot_dense_2k,+MIN_SYMBOLS=8 +MAX_KCYCLES=2000))
$(eval $(call accept_test,top_pilot_8_2_2k,2k,pilot_8_2_2k,+MIN_SYMBOLS=8 +MAX_KCYCLES=1800))
$(eval $(call accept_test,top_pilot_16_4_2k,2k,pilot_16_4_2k,+MIN_SYMBOLS=8 +MAX_KCYCLES=1800))
$(eval $(call accept_test,top_commit_nogap_2k,2k,traffic_2k_64qam,+TEST=commit_nogap +SEED=19 +MAX_KCYCLES=3000))

# Timing acquisition target: 100 seeded trials per guard in blocks of ten, 90% needed, in
# make accept. The trials run on erd_acq_path, which ends each one at the timing decision
# for a fraction of the full top's cost. The same trials on the full top are accept cases too.
ACQ_GUARDS := 0 1 2
ACQ_BLOCKS := 0 10 20 30 40 50 60 70 80 90
ACQ_PATH_SOURCES := dv/top/erd_acq_path.sv

# The 1x count starts at resampler output 0, whose half-band centre is
# front-end sample -22, so its origin lies 11 1x samples before the first input.
ACQ_RSMP_ORIGIN := -11

# Full build, no line coverage, because the trials add no line the other tests miss
$(BUILD)/top/sim_acq/stamp: $(shell cat $(TOP_F)) $(TOP_F) $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) $(ACQ_PATH_SOURCES)
	@mkdir -p $(@D)
	@if $(VERILATOR) $(VL_SIM_FLAGS) $(VL_LTO_FLAGS) $(TOP_TB_FLAGS) -GNMAX=$(NMAX_full) +define+ERD_TB_DUT=erd_acq_path \
	    -f $(TOP_F) $(ACQ_PATH_SOURCES) $(TOP_TB_SOURCES) -Mdir $(@D)/obj -o erd_tb > $(@D)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

# Blocks of ten trials as <sim>/g<guard>_<first>.txt, on the assembly (acq) or the full top
define acq_block
$(BUILD)/top/acq/$(1)/g%.txt: $(BUILD)/top/sim_$(1)/stamp dv/tests/cases/acq_4k.json $(GEN_SOURCES) dv/top/acq_trials.sh
	@PYTHON=$(PYTHON) dv/top/acq_trials.sh $(BUILD) $(1) $$(subst _, ,$$*) 10 \
	  '$(VL_RUN_FLAGS) +RSMP_LATENCY=$(ACQ_RSMP_ORIGIN)'
endef
$(foreach sim,acq full,$(eval $(call acq_block,$(sim))))

# $(1) test, $(2) simulator, $(3) guard, $(4) list to join, $(5) blocks. A target passes
# when 90 % of its trials acquire.
define acq_target
$(4) += $(1)
$(BUILD)/results/$(1).result: $(foreach block,$(5),$(BUILD)/top/acq/$(2)/g$(3)_$(block).txt)
	@mkdir -p $$(@D)
	@cat $$^ > $$(@D)/$(1).log
	@awk -v want=$(words $(5))0 '$$$$1 == "error" || $$$$2 == "error" {err++} / TRIAL success/ {ok++} END {n = NR; \
	  need = want * 9 / 10; \
	  if (err > 0 || n < want) printf "FAIL %d of %d trials did not run\n%d trials, %d errors\n", err + want - n, want, n, err; \
	  else if (ok >= need) printf "PASS %d of %d trials acquired\n%d%% success\n", ok, n, 100 * ok / n; \
	  else printf "FAIL %d of %d trials acquired, %d needed\n%d%% success\n", ok, n, need, 100 * ok / n}' \
	  $$(@D)/$(1).log > $$@
endef
$(foreach guard,$(ACQ_GUARDS),$(eval $(call acq_target,top_acq_4k_guard$(guard),acq,$(guard),ACCEPT_TESTS,$(ACQ_BLOCKS))))
$(foreach guard,$(ACQ_GUARDS),$(eval $(call acq_target,acc_acq_4k_guard$(guard),full,$(guard),ACCEPT_TESTS,$(ACQ_BLOCKS))))


# The assembly against the full top on the first ten seeds of GI 1/32 and 1/16. A full-top
# trial costs about four times an assembly trial.
ACQ_AGREE_GUARDS := 0 1
ACQ_AGREE_BLOCKS := 0
.PHONY: acq-agree
acq-agree: $(foreach sim,acq full,$(foreach guard,$(ACQ_AGREE_GUARDS),$(foreach block,$(ACQ_AGREE_BLOCKS),\
    $(BUILD)/top/acq/$(sim)/g$(guard)_$(block).txt)))
	@$(PYTHON) dv/top/acq_agree.py $(BUILD)/top/acq $(ACQ_AGREE_GUARDS) --blocks $(ACQ_AGREE_BLOCKS)

# Acceptance runs outside CI: the long 8K cases, the full SCO sweep and every test that
# left CI for its length. Run with "make accept"; ACCEPT_JOBS sets the parallel runs.

ACCEPT_JOBS ?= 3

# Frequency tracking in 8K, and a cold start at 200 ppm in 8K GI 1/4 that slips while the
# CFO loop converges
$(eval $(call accept_test,top_track_8k,full,track_8k_100hz,+TEST=track +TRACK_SYMBOLS=25 +MAX_KCYCLES=8000))
$(eval $(call accept_test,top_track_8k_g4_200ppm,full,track_8k_g4_200ppm,+TEST=track +TRACK_SYMBOLS=25 +EXPECT_SLIPS=1 +MAX_KCYCLES=9000))

# SCO sweep over the residual window: 10, 50 and 200 ppm of both signs, AWGN, quasi-static
# and Jakes in 2K, and Jakes at -200 ppm in 8K GI 1/4
$(foreach ppm,$(SCO_PPM_NAMES),\
  $(eval $(call accept_test,acc_sco_2k_awgn_$(ppm),2k,sco_2k_awgn_$(ppm),$(SCO_AWGN_RUN) +MAX_KCYCLES=$(SCO_KCYCLES_AWGN))))
$(foreach profile,static jakes,$(foreach ppm,$(SCO_PPM_NAMES),\
  $(eval $(call accept_test,acc_sco_2k_$(profile)_$(ppm),2k,sco_2k_$(profile)_$(ppm),$(SCO_FADING_RUN) $(if $(filter jakes,$(profile)),$(SCO_JAKES_MARGIN)) +MAX_KCYCLES=$(SCO_KCYCLES_FADING)))))
$(eval $(call gen_variant,sco_8k_jakes_m200,sco_8k_jakes,--set symbols=$(SCO_SYMBOLS_8K)))
$(eval $(call accept_test,acc_sco_8k_jakes_m200,full,sco_8k_jakes_m200,$(SCO_8K_RUN) $(SCO_JAKES_MARGIN) +MAX_KCYCLES=$(SCO_KCYCLES_8K)))

# Cold starts in Jakes with the seed on and off, on the same draw: every output symbol judged
# against the genie and every SCO_EST read held to the pull-in bound, to the window start,
# with at least one batch update in the run
$(foreach ppm,$(SCO_PPM_NAMES),$(eval $(call gen_variant,sco_start_jakes_2k_$(ppm),sco_2k_jakes,\
  --set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=240)))
SCO_START_JAKES_RUN := +TEST=sco_start +TRK_F=63 +TRK_M=2 +EVERY_SYMBOL +FIRST_SYMBOLS=8 $(SCO_PULL_IN) $(SCO_JAKES_MARGIN) \
  +EXPECT_BATCH +MAX_KCYCLES=10500
$(foreach ppm,$(SCO_PPM_NAMES),$(eval $(call accept_test,acc_sco_start_jakes_2k_$(ppm),2k,sco_start_jakes_2k_$(ppm),\
  $(SCO_START_JAKES_RUN))))
$(foreach ppm,$(SCO_PPM_NAMES),$(eval $(call accept_test,acc_sco_start_jakes_noseed_2k_$(ppm),2k,sco_start_jakes_2k_$(ppm),\
  $(SCO_START_JAKES_RUN) +SCO_SEED=0)))

# A converged loop word across loss of lock in a 40 dB fade of six symbol periods, and across
# a transmitter guard change from 1/4 to 1/8 in automatic mode, both at +200 ppm in Jakes. The
# event comes after stream symbol 290, in the steady gear, and about 140 symbols follow it,
# enough for the cold acquisition (about 33 symbols in the guard change on the earlier loop) and
# one steady batch. SCO_EST must not move through the acquisition
# (the limit is below one LSB), SCO_BATCH must stay set, and every read from the event on must
# hold the pull-in bound.
SCO_KEEP_RUN := +TEST=sco_keep +TRK_F=63 +TRK_M=2 $(SCO_PULL_IN) $(SCO_JAKES_MARGIN) +KEEP_PPM=0.0005 +EVENT_AFTER=240 \
  +MAX_KCYCLES=19500
$(eval $(call accept_test,acc_sco_keep_lock_lost_2k,2k,sco_keep_lock_lost_2k,$(SCO_KEEP_RUN)))
$(eval $(call accept_test,acc_sco_keep_guard_2k,2k,sco_keep_guard_2k,$(SCO_KEEP_RUN)))

# MER at 200 ppm in 8K, both signs
$(foreach ppm,p200 m200,$(eval $(call gen_variant,mer_8k_$(ppm),mer_8k_200ppm,--set sco_ppm=$(call sco_ppm,$(ppm)))))
$(foreach ppm,p200 m200,$(eval $(call accept_test,acc_mer_8k_$(ppm),full,mer_8k_$(ppm),$(SCO_MER_RUN) +MIN_SYMBOLS=8 +MAX_KCYCLES=17000)))

# Blind cold start for the twelve mode and guard pairs on the full build
$(foreach mode,0 1 2,$(foreach guard,0 1 2 3,\
  $(eval $(call accept_test,acc_blind_m$(mode)_g$(guard),full,blind_m$(mode)_g$(guard),+TEST=blind +MIN_SYMBOLS=4 +MAX_KCYCLES=8000))))

# Transmitter mode changes in automatic mode on the full build. A blind 8K cold start takes
# about 32 symbol periods, so each segment is long enough for an acquisition and output.
$(eval $(call accept_test,acc_auto_mode_2k8k,full,auto_mode_2k8k,+TEST=auto_change +MAX_KCYCLES=11000))
$(eval $(call accept_test,acc_auto_guard_8k,full,auto_guard_8k,+TEST=auto_change +MAX_KCYCLES=16500))

# 8K sleep and wake, and an 8K dropout
$(eval $(call accept_test,acc_sleep_ret_8k,full,sleep_8k,+TEST=sleep +MAX_KCYCLES=10000))
$(eval $(call accept_test,acc_drain_slow_ret_8k,full,big_cold_8k,+TEST=sleep_out +READY_EVERY=8 +SLEEP_AT_SYMBOLS=3 +WAKE=0 +MAX_KCYCLES=5000))

# The same placement for SCAN.PARK, SCAN.RESTORE and a restart commit
$(eval $(call accept_test,acc_park_race_2k,2k,race_2k,+TEST=park_race +RACE_WRITES=8 +RACE_EDGE=2 +MAX_KCYCLES=8000))
$(eval $(call gen_variant,race_long_2k,traffic_2k_64qam,--set guard=0 --set symbols=640))
$(eval $(call accept_test,acc_restore_race_2k,2k,race_long_2k,+TEST=restore_race +RACE_WRITES=8 +RACE_EDGE=2 +MAX_KCYCLES=12000))
$(eval $(call accept_test,acc_commit_race_2k,2k,race_long_2k,+TEST=commit_race +RACE_WRITES=8 +RACE_EDGE=2 +MAX_KCYCLES=12000))
$(eval $(call accept_test,acc_dropout_8k,full,dropout_8k,+MIN_SYMBOLS=12 +EXPECT_DROPOUTS=1 +WARM_FIGURE=1 +MAX_KCYCLES=10000))
$(eval $(call accept_test,acc_pilot_dense_8k,full,pilot_dense_8k,+MIN_SYMBOLS=8 +MAX_KCYCLES=10000))

# Background scan: a tuner model switches the input between the live case and the scanned
# case, and the live transmitter keeps running while the scanned channel is delivered
SCAN_TESTS := top_scan_2k top_scan_late_ack_2k top_scan_timeout_2k top_scan_refuse_2k top_scan_park_early_2k \
	top_scan_park_stop_2k top_scan_park_stop_late_2k top_scan_park_disable_2k top_scan_sleep_2k top_scan_sleep_restore_2k acc_scan_park_stop_8k
$(foreach test,$(SCAN_TESTS),$(eval $(BUILD)/results/$(test).result: $(BUILD)/gen/scan_other_2k/stamp))
SCAN_RUN := +SCAN_CASE=$(BUILD)/gen/scan_other_2k +TRK_F=8 +TRK_M=2 +SCO_KP=49152 +SCO_KI=4096
$(eval $(call top_test,top_scan_2k,2k,scan_live_2k,+TEST=scan $(SCAN_RUN) +MAX_KCYCLES=9000))
# The restore is acknowledged four symbol periods late, well inside the 2^18-clock timeout
$(eval $(call accept_test,top_scan_late_ack_2k,2k,scan_live_2k,+TEST=scan +LATE_ACK=1 +RESTORE_ACK_CYCLES=147456 $(SCAN_RUN) +MAX_KCYCLES=4000))
$(eval $(call top_test,top_scan_timeout_2k,2k,scan_live_2k,+TEST=scan_timeout +PARK_ACK_CYCLES=-1 $(SCAN_RUN) +MAX_KCYCLES=2500))
$(eval $(call top_test,top_scan_refuse_2k,2k,scan_live_2k,+TEST=scan_refuse $(SCAN_RUN) +MAX_KCYCLES=3000))
# In automatic mode the scanned channel runs at GI 1/4, so the slot must keep GI 1/8
$(eval $(call gen_variant,scan_other_g4_2k,scan_other_2k,--set guard=3 --set symbols=56))
$(BUILD)/results/top_scan_auto_2k.result: $(BUILD)/gen/scan_other_g4_2k/stamp
$(eval $(call accept_test,top_scan_auto_2k,2k,scan_live_2k,+TEST=scan +AUTO=1 +SCAN_SYMBOLS=8 $(subst scan_other_2k,scan_other_g4_2k,$(SCAN_RUN)) +MAX_KCYCLES=4500))
$(eval $(call accept_test,top_scan_park_early_2k,2k,scan_live_2k,+TEST=scan_park_early $(SCAN_RUN) +MAX_KCYCLES=1500))
# A park written as the front end stops, and one whose input stops between the two boundaries
# of its wait, each halfway through a window. The wait ends on the dropout time and the held
# symbols drain. The request limit is the dropout time (1,024), the FFT of a window captured
# whole just before the stop (3,155) and three drain passes with their read-out at one carrier
# per clock (3 x 3,411), 14,412 clocks, with room for pipeline latency.
$(eval $(call top_test,top_scan_park_stop_2k,2k,scan_live_2k,+TEST=scan +STOP_AT_PARK=1 +REQUEST_LIMIT=15000 $(SCAN_RUN) +MAX_KCYCLES=4500))
$(eval $(call accept_test,top_scan_park_stop_late_2k,2k,scan_live_2k,+TEST=scan +STOP_LATE=1 +REQUEST_LIMIT=15000 $(SCAN_RUN) +MAX_KCYCLES=4500))
# The same late stop in 8K GI 1/32, restored as soon as the park's handshake has ended. The
# limit is 1,024, the 8K FFT (14,432) and 3 x 13,635, 56,361 clocks, with the same room.
$(eval $(call gen_variant,scan_live_8k,scan_live_2k,--set mode=2 --set guard=0 --set symbols=56))
$(eval $(call accept_test,acc_scan_park_stop_8k,full,scan_live_8k,+TEST=scan +STOP_LATE=1 +SCAN_SYMBOLS=0 +REQUEST_LIMIT=58000 $(SCAN_RUN) +MAX_KCYCLES=8500))
# CTRL.ENABLE cleared half a symbol period after a park, in its boundary wait, and 6,000 clocks
# after a park written as the input stops, in its FFT or drain wait, each enabled again. The
# two cold starts take about 37 symbol periods each to the first output, so the live case
# runs 150 symbols.
$(eval $(call gen_variant,scan_live_long_2k,scan_live_2k,--set symbols=150))
$(eval $(call accept_test,top_scan_park_disable_2k,2k,scan_live_long_2k,+TEST=scan_park_disable $(SCAN_RUN) +MAX_KCYCLES=5900))
# A sleep written behind a park whose tuner never acknowledges
$(eval $(call top_test,top_scan_sleep_2k,2k,scan_live_2k,+TEST=scan_sleep +PARK_ACK_CYCLES=-1 +PWR_MAX_DELAY_NS=1000 $(SCAN_RUN) +MAX_KCYCLES=3800))
# The restore's acknowledge comes about 0.6 symbol periods after the request, once asleep
$(eval $(call accept_test,top_scan_sleep_restore_2k,2k,scan_live_2k,+TEST=scan_sleep_restore +RESTORE_ACK_CYCLES=20000 $(SCAN_RUN) +MAX_KCYCLES=3000))

# Recovery events: a timing step past half the guard, a channel delay step that the window
# follows, and integer searches against a carrier map the transmitter does not use
$(eval $(call top_test,top_drift_2k,2k,drift_2k,+TEST=drift +MAX_KCYCLES=4500))
$(eval $(call top_test,top_delay_step_2k,2k,delay_step_2k,+TEST=delay_step +MAX_KCYCLES=5500))
# A 4-sample delay step, under the hold limit, about 47 symbol periods into tracking, with
# SCO_EST read from symbol 40 of tracking, once the pull-in has released the output
DELAY_STEP_SCO_RUN := +TEST=delay_step_sco +SETTLE_SYMBOLS=40 +SCO_TRACE +MAX_KCYCLES=5500
$(eval $(call accept_test,top_delay_step_small_2k,2k,delay_step_small_2k,$(DELAY_STEP_SCO_RUN)))
$(eval $(call accept_test,top_delay_step_small_late_2k,2k,delay_step_small_late_2k,$(DELAY_STEP_SCO_RUN)))
# A 171-sample step in GI 1/4, which turns every neighbour product of the pairs by a whole turn
# and leaves the fits 0.3 samples, so only the channel delay can see it
$(eval $(call accept_test,top_delay_step_alias_2k,2k,delay_step_alias_2k,+TEST=delay_step_sco +SETTLE_SYMBOLS=0 +SCO_TRACE +MAX_KCYCLES=7500))
# The cold start after the map commit is held for the SCO loop, so the recovery may take 50
# symbol periods
$(eval $(call top_test,top_int_fail_2k,2k,int_fail_2k,+TEST=int_fail +INT_FAILS=4 +RECOVER_PERIODS=50 +MAX_KCYCLES=3000))
# The retry spacing in the longer symbols, GI 1/32 for the shortest period against the
# transform and search, without the recovery that the 2K case covers
INT_FAIL_BIG_RUN := +TEST=int_fail +INT_FAILS=4 +FAIL_PERIODS=30 +INT_RECOVER=0
$(eval $(call top_test,top_int_fail_4k,full,int_fail_4k,$(INT_FAIL_BIG_RUN) +MAX_KCYCLES=2400))
$(eval $(call accept_test,top_int_fail_8k,full,int_fail_8k,$(INT_FAIL_BIG_RUN) +MAX_KCYCLES=4500))

# A sink that stops during the drain, at the header of the last drained symbol or inside the
# one before it, holds the output group on through the sleep until it takes again. Then a wake.
$(eval $(call top_test,top_sleep_stop_2k,2k,sleep_2k_ci,+TEST=sleep +PWR_OFF=1 +STOP_SINK=1 +SEED=3 +MAX_KCYCLES=3900))
# The same with the wake while the output group is still held, and the sink taking again after it
$(eval $(call accept_test,top_sleep_stop_wake_2k,2k,sleep_2k_ci,+TEST=sleep +PWR_OFF=1 +STOP_SINK=1 +WAKE_HELD=1 +SEED=3 +MAX_KCYCLES=3900))
# The stop inside a symbol holds the drain for 2^17 clocks more, so this case has no burst gap
# for the drain to run into
$(eval $(call accept_test,top_sleep_stop_mid_2k,2k,traffic_2k_64qam,+TEST=sleep +PWR_OFF=1 +STOP_SINK=1 +STOP_INSIDE=700 +SLEEP_AT_SYMBOLS=4 +SLEEP_SYMBOLS=2 +SEED=3 +MAX_KCYCLES=3800))

# Short placement cases: a restart commit in the boundary clock two symbol periods into
# tracking after a relock, and a park in the boundary clock
$(eval $(call accept_test,top_commit_race_boundary_2k,2k,race_2k,+TEST=commit_race +RACE_WRITES=2 +RACE_EDGE=2 +RACE_LANDED=0 +MAX_KCYCLES=4500))
$(eval $(call top_test,top_park_race_boundary_2k,2k,race_2k,+TEST=park_race +RACE_WRITES=1 +RACE_FIRST=1 +RACE_EDGE=2 +RACE_LANDED=0 +MAX_KCYCLES=3000))
# A restore one clock before a window start of the scanned channel
$(eval $(call accept_test,top_restore_race_start_2k,2k,race_2k,+TEST=restore_race +RACE_WRITES=1 +RACE_FIRST=5 +RACE_EDGE=2 +RACE_LANDED_START=-1 +MAX_KCYCLES=4000))
# CTRL.ENABLE cleared while tracking, and CTRL.SLEEP during cold acquisition, each seen by the
# synchronizer in the clock of a window sample
$(eval $(call accept_test,top_restart_race_sample_2k,2k,race_2k,+TEST=restart_race_sample +RACE_WRITES=1 +MAX_KCYCLES=3000))
$(eval $(call top_test,top_sleep_race_sample_2k,2k,race_2k,+TEST=sleep_race_sample +RACE_WRITES=1 +MAX_KCYCLES=2500))

# Cold start at 200 ppm in 8K GI 1/4 (2.05 samples of drift per symbol), every output symbol
# matched and within 1 dB of the genie from the first one
$(foreach ppm,p200 m200,$(eval $(call gen_variant,sco_start_8k_$(ppm),mer_8k_200ppm,\
  --set sco_ppm=$(call sco_ppm,$(ppm)) --set guard=3 --set symbols=36)))
$(foreach ppm,p200 m200,$(eval $(call accept_test,acc_sco_start_8k_$(ppm),full,sco_start_8k_$(ppm),\
  +TEST=sco_start +FIRST_SYMBOLS=8 +MAX_KCYCLES=8000)))

# Warm sleep written as the burst ends and the input stops. The dropout verdict ends the wait
# for boundaries and the three held symbols still drain, so every window captured whole before
# the gap leaves the block. The asleep limit is the dropout time (1,024), three drain passes
# and read-outs at one carrier per clock (3 x 3,411) and five acknowledges of up to 320 clocks,
# 12,857 clocks, with room for pipeline latency and the status polling. The wake is still warm.
$(eval $(call top_test,top_sleep_burst_end_2k,2k,sleep_2k_ci,+TEST=sleep +SLEEP_AT_GAP=1 +PWR_MAX_DELAY_NS=1000 +ASLEEP_LIMIT=13500 +MAX_KCYCLES=3500))
$(eval $(call accept_test,top_sleep_burst_end_off_2k,2k,sleep_2k,+TEST=sleep +SLEEP_AT_GAP=1 +SLEEP_DELAY=3 +PWR_OFF=1 +SEED=3 +PWR_MAX_DELAY_NS=1000 +ASLEEP_LIMIT=13500 +MAX_KCYCLES=3500))

# Reset value of every register right after the first reset, under four draws of the
# randomized initial state
RESET_SEEDS := 1 2 3 4
$(foreach seed,$(RESET_SEEDS),$(eval $(call top_test,top_reset_values_seed$(seed),2k,-,\
  +TEST=reset_values +verilator+seed+$(seed) +MAX_KCYCLES=50)))
$(foreach seed,1 2,$(eval $(call top_test,top_reset_values_full_seed$(seed),full,-,\
  +TEST=reset_values +verilator+seed+$(seed) +MAX_KCYCLES=50)))

# Equalized MER at GI 1/4 in 25 dB AWGN with the reset registers, no SCO
$(eval $(call top_test,top_mer_2k_g4,2k,mer_2k_g4,+MIN_SYMBOLS=8 +MAX_KCYCLES=2600))
$(eval $(call gen_variant,mer_8k_g4,mer_2k_g4,--set mode=2 --set symbols=44))
$(eval $(call accept_test,acc_mer_8k_g4,full,mer_8k_g4,+MIN_SYMBOLS=8 +MAX_KCYCLES=8500))

# Noise alone before the transmitter appears, or for four symbol periods after lock with
# N_LOSS 2 (three and a half and six in the accept draws). The 84-period limit on the first
# output after the signal appears is derived in the verification document.
SILENCE_RUN := +TEST=silence +OUTPUT_WITHIN=84 +SYMBOLS_AFTER=8
$(eval $(call top_test,top_lock_lost_noise_2k,2k,lock_lost_noise_2k,$(SILENCE_RUN) +N_LOSS=2 +MAX_KCYCLES=6000))
$(foreach length,short long,$(eval $(call accept_test,top_lock_lost_noise_$(length)_2k,2k,lock_lost_noise_$(length)_2k,\
  $(SILENCE_RUN) +N_LOSS=2 +MAX_KCYCLES=6000)))
$(eval $(call top_test,top_signal_late_2k,2k,signal_late_2k,$(SILENCE_RUN) +MAX_KCYCLES=4200))
SIGNAL_LATE_5 := [[0, 12800]]
$(eval $(call gen_variant,signal_late_5_2k,signal_late_2k,--set 'silences=$(SIGNAL_LATE_5)'))
$(eval $(call accept_test,top_signal_late_5_2k,2k,signal_late_5_2k,$(SILENCE_RUN) +MAX_KCYCLES=4200))

# Blind detection of 2K GI 1/8 with the shortest detection rounds
$(eval $(call top_test,top_blind_ldet1_2k,2k,blind_m0_g2,+TEST=blind_settings +L_DET=1 +MIN_SYMBOLS=4 +MAX_KCYCLES=2400))
$(eval $(call accept_test,top_blind_ldet2_2k,2k,blind_m0_g2,+TEST=blind_settings +L_DET=2 +MIN_SYMBOLS=4 +MAX_KCYCLES=2400))
$(foreach ldet,1 2,$(eval $(call accept_test,acc_blind_ldet$(ldet),full,blind_m0_g2,\
  +TEST=blind_settings +L_DET=$(ldet) +MIN_SYMBOLS=4 +MAX_KCYCLES=2400)))

# Cold start in 8K GI 1/32 at large SCO with the reset TRK and L_FINE 1: every output symbol
# matched and within 1 dB of the genie, the first eight each on its own, and no LOCK_LOST
SCO_START_8K_PPM := m180 m125 p170
$(foreach ppm,$(SCO_START_8K_PPM),$(eval $(call gen_variant,sco_start_8k_g0_$(ppm),mer_8k_200ppm,\
  --set sco_ppm=$(call sco_ppm,$(ppm)) --set symbols=60)))
$(foreach ppm,$(SCO_START_8K_PPM),$(eval $(call accept_test,acc_sco_start_8k_g0_$(ppm),full,sco_start_8k_g0_$(ppm),\
  +TEST=sco_start_no_loss +L_FINE=1 +FIRST_SYMBOLS=8 +MAX_KCYCLES=9000)))

# Retention sleep and wake behind a power controller that synchronizes each request bit on
# its own
$(eval $(call top_test,top_sleep_sync_2k,2k,sleep_2k_ci,+TEST=sleep_sync +PWR_SYNC +MAX_KCYCLES=3500))

# Requests that meet a stopping input, a slow drain, a held scanned output or a warm verify.
# A sleep written in the guard of sent symbol 50 of 2K GI 1/4, 200 input samples before its
# window opens, as the input stops. The window never opens, so symbols 47 to 49 must drain.
# The gap comes late because the cold start at GI 1/4 outputs only after about 45 symbols.
SLEEP_GUARD_GAP := [[128368, 30720]]
$(eval $(call gen_variant,sleep_guard_2k,sleep_2k,--set guard=3 --set 'dropouts=$(SLEEP_GUARD_GAP)' --set symbols=74))
$(eval $(call accept_test,top_sleep_guard_stop_2k,2k,sleep_guard_2k,+TEST=sleep +SLEEP_AT_GAP=1 +PWR_MAX_DELAY_NS=1000 +ASLEEP_LIMIT=13500 +MAX_KCYCLES=3500))
# The same placement for a park
$(BUILD)/results/top_scan_park_guard_2k.result: $(BUILD)/gen/scan_other_2k/stamp
$(eval $(call accept_test,top_scan_park_guard_2k,2k,scan_live_2k,+TEST=scan +STOP_AT_PARK=1 +STOP_BEFORE_WINDOW=200 +REQUEST_LIMIT=17800 $(SCAN_RUN) +MAX_KCYCLES=4500))
# A sleep whose input stops 2.3 symbol periods after the write, in the drain behind a sink
# that takes one beat in 16 clocks (2K GI 1/32) or 8 clocks (8K GI 1/4), then a wake on the
# continuing time line
$(eval $(call gen_variant,sleep_slow_2k,sleep_2k,--set guard=0 --set symbols=72))
$(eval $(call accept_test,top_sleep_slow_drain_2k,2k,sleep_slow_2k,+TEST=sleep +READY_EVERY=16 +SLEEP_LEAD=2.3 +MAX_KCYCLES=3500))
SLEEP_SLOW_8K_GAP := [[496660, 51200]]
$(eval $(call gen_variant,sleep_slow_8k,sleep_8k,--set guard=3 --set 'dropouts=$(SLEEP_SLOW_8K_GAP)' --set symbols=66))
$(eval $(call accept_test,acc_sleep_slow_drain_8k,full,sleep_slow_8k,+TEST=sleep +READY_EVERY=24 +SLEEP_LEAD=2.3 +MAX_KCYCLES=13000))
# A restore two symbol periods after the scanned channel locks, while its output is held, and
# the same from a live word that is already batch-driven (F/M 1/2)
SCAN_RESTORE_HELD := +TEST=scan +RESTORE_AFTER_LOCK=2 +RESTORE_LIMIT=4 +SCAN_CASE=$(BUILD)/gen/scan_other_2k +SCO_KP=49152 +SCO_KI=4096
$(foreach test,top_scan_restore_held_2k top_scan_restore_batch_2k,$(eval $(BUILD)/results/$(test).result: $(BUILD)/gen/scan_other_2k/stamp))
$(eval $(call accept_test,top_scan_restore_held_2k,2k,scan_live_2k,$(SCAN_RESTORE_HELD) +TRK_F=8 +TRK_M=2 +MAX_KCYCLES=5000))
$(eval $(call accept_test,top_scan_restore_batch_2k,2k,scan_live_2k,$(SCAN_RESTORE_HELD) +TRK_F=1 +TRK_M=2 +PARK_AFTER_BATCH=1 +MAX_KCYCLES=6000))
# Restore of a channel 3.2777 carriers off after a scanned channel at -3.3 carriers and
# 12 ppm (SCO_EST -12 ppm), 2K GI 1/32, each of the first eight restored symbols against the genie
$(eval $(call gen_variant,scan_live_g32_2k,scan_live_2k,--set guard=0 --set cfo_carriers=3.2777))
$(eval $(call gen_variant,scan_other_g32_2k,scan_other_2k,--set guard=0))
$(BUILD)/results/top_scan_restore_mer_2k.result: $(BUILD)/gen/scan_other_g32_2k/stamp
$(eval $(call accept_test,top_scan_restore_mer_2k,2k,scan_live_g32_2k,+TEST=scan +SCAN_CASE=$(BUILD)/gen/scan_other_g32_2k +TRK_F=8 +TRK_M=2 +SCO_KP=49152 +SCO_KI=4096 +FIRST_SYMBOLS=8 +AFTER_SYMBOLS=8 +MAX_KCYCLES=9000))
# A sleep a quarter period into the warm verify after a 1.5-period dropout, and a burst gap
# from about 2.5 periods after the input resumed
SLEEP_VERIFY_GAPS := [[97788, 3456], [107004, 27648]]
$(eval $(call gen_variant,sleep_verify_2k,dropout_2k,--set 'dropouts=$(SLEEP_VERIFY_GAPS)'))
$(eval $(call accept_test,top_sleep_verify_2k,2k,sleep_verify_2k,+TEST=sleep_verify +SLEEP_AFTER_VERIFY=0.25 +MAX_KCYCLES=3500))
# Restart commits while tracking, spread over the symbol period, each three output symbols
# into its epoch, inside the SCO pull-in batches
$(eval $(call accept_test,top_restart_sweep_2k,2k,race_2k,+TEST=restart_sweep +RESTART_WRITES=4 +RESTART_OUTPUTS=3 +MAX_KCYCLES=9000))

# Park of a cold start whose output is still held by the SCO pull-in (seed off, the word at
# the 100 ppm clamp after one update), a scan of a second channel of the same guard, and a
# restore. The restored channel must stay held until a pull-in update of its own releases it.
# The control parks once the output has been released, and the restored channel must then
# leave from its first data window after the verify: at most 4 periods after the slot is
# loaded, plus the verify's correction of Ng/2 and the window start Ng - 8 samples after its
# boundary, 4.04 periods in GI 1/32.
SCAN_PULL_RUN := +TEST=scan_restore_pull +SCO_SEED=0
SCAN_PULL_CI := +SCAN_CASE=$(BUILD)/gen/scan_other_g32_2k +PARK_AFTER_LOCK=10 +RESTORE_AFTER_LOCK=2
$(eval $(call gen_variant,scan_other_g16_2k,scan_other_2k,--set guard=1 --set symbols=60))
$(foreach test,top_scan_restore_pull_2k acc_scan_restore_pull_full acc_scan_restore_released_2k acc_scan_restore_pull_m145_g0,\
  $(eval $(BUILD)/results/$(test).result: $(BUILD)/gen/scan_other_g32_2k/stamp))
$(eval $(call top_test,top_scan_restore_pull_2k,2k,scan_pull_2k,$(SCAN_PULL_RUN) $(SCAN_PULL_CI) +MAX_KCYCLES=4500))
$(eval $(call accept_test,acc_scan_restore_pull_full,full,scan_pull_2k,$(SCAN_PULL_RUN) $(SCAN_PULL_CI) +MAX_KCYCLES=4500))
$(eval $(call accept_test,acc_scan_restore_released_2k,2k,scan_pull_2k,$(SCAN_PULL_RUN) +SCAN_CASE=$(BUILD)/gen/scan_other_g32_2k \
  +PARK_AFTER_OUTPUTS=4 +RESTORE_AFTER_LOCK=2 +RESTORE_LIMIT=4.05 +MAX_KCYCLES=5500))
# Four more draws of the held case, each with its own SCO, guard, park and restore placement
$(eval $(call gen_variant,scan_pull_p150_g1,scan_pull_2k,--set sco_ppm=150 --set guard=1 --set symbols=140))
$(eval $(call gen_variant,scan_pull_m170_g2,scan_pull_2k,--set sco_ppm=-170 --set guard=2 --set symbols=140))
$(eval $(call gen_variant,scan_pull_p199_g3,scan_pull_2k,--set sco_ppm=199 --set guard=3 --set symbols=140))
$(eval $(call gen_variant,scan_pull_m145_g0,scan_pull_2k,--set sco_ppm=-145 --set symbols=140))
$(BUILD)/results/acc_scan_restore_pull_p150_g1.result: $(BUILD)/gen/scan_other_g16_2k/stamp
$(BUILD)/results/acc_scan_restore_pull_m170_g2.result: $(BUILD)/gen/scan_other_2k/stamp
$(BUILD)/results/acc_scan_restore_pull_p199_g3.result: $(BUILD)/gen/scan_other_g4_2k/stamp
$(eval $(call accept_test,acc_scan_restore_pull_p150_g1,2k,scan_pull_p150_g1,$(SCAN_PULL_RUN) +SCAN_CASE=$(BUILD)/gen/scan_other_g16_2k \
  +PARK_AFTER_LOCK=9 +RESTORE_AFTER_LOCK=3 +MAX_KCYCLES=6000))
$(eval $(call accept_test,acc_scan_restore_pull_m170_g2,2k,scan_pull_m170_g2,$(SCAN_PULL_RUN) +SCAN_CASE=$(BUILD)/gen/scan_other_2k \
  +PARK_AFTER_LOCK=11 +RESTORE_AFTER_LOCK=1 +MAX_KCYCLES=6000))
$(eval $(call accept_test,acc_scan_restore_pull_p199_g3,2k,scan_pull_p199_g3,$(SCAN_PULL_RUN) +SCAN_CASE=$(BUILD)/gen/scan_other_g4_2k \
  +PARK_AFTER_LOCK=12 +RESTORE_AFTER_LOCK=4 +MAX_KCYCLES=6000))
$(eval $(call accept_test,acc_scan_restore_pull_m145_g0,2k,scan_pull_m145_g0,$(SCAN_PULL_RUN) +SCAN_CASE=$(BUILD)/gen/scan_other_g32_2k \
  +PARK_AFTER_LOCK=10.5 +RESTORE_AFTER_LOCK=2 +MAX_KCYCLES=6000))

# A sleep behind a sink that stopped between symbols until the output buffer filled, the input
# stopping SLEEP_LEAD symbol periods after the write while the drain waits for room, and the
# sink taking again SINK_RESUME periods after the stop. Each gap lasts 4 periods from half a
# period into a symbol, so the block sleeps one to three periods before the input resumes.
# The GI 1/4 gap comes later, because that cold start outputs only after about 45 symbols.
SLEEP_SINK_GAP_RUN := +TEST=sleep_sink_gap +PWR_MAX_DELAY_NS=1000
$(eval $(call accept_test,top_sleep_sink_gap_2k,2k,sleep_sink_gap_2k,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=0.9 +SINK_RESUME=1.55 +MAX_KCYCLES=2500))
SLEEP_SINK_GAP_G1 := [[96832, 8704]]
SLEEP_SINK_GAP_G2 := [[102528, 9216]]
SLEEP_SINK_GAP_G3 := [[149760, 10240]]
$(eval $(call gen_variant,sleep_sink_gap_g1,sleep_sink_gap_2k,--set guard=1 --set 'dropouts=$(SLEEP_SINK_GAP_G1)'))
$(eval $(call gen_variant,sleep_sink_gap_g2,sleep_sink_gap_2k,--set guard=2 --set 'dropouts=$(SLEEP_SINK_GAP_G2)'))
$(eval $(call gen_variant,sleep_sink_gap_g3,sleep_sink_gap_2k,--set guard=3 --set 'dropouts=$(SLEEP_SINK_GAP_G3)' --set symbols=76))
# Every guard with retention and with power-off on both builds, over the other placements
SLEEP_SINK_GAP_OFF := +PWR_OFF=1
$(eval $(call accept_test,acc_sleep_sink_gap_g0_2k_ret,2k,sleep_sink_gap_2k,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=2.0 +SINK_RESUME=0.65 +MAX_KCYCLES=2500))
$(eval $(call accept_test,acc_sleep_sink_gap_g0_2k_off,2k,sleep_sink_gap_2k,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=1.45 +SINK_RESUME=1.1 +MAX_KCYCLES=2500))
$(eval $(call accept_test,acc_sleep_sink_gap_g0_full_ret,full,sleep_sink_gap_2k,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=0.9 +SINK_RESUME=0.65 +MAX_KCYCLES=2500))
$(eval $(call accept_test,acc_sleep_sink_gap_g0_full_off,full,sleep_sink_gap_2k,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=2.0 +SINK_RESUME=1.55 +MAX_KCYCLES=2500))
$(eval $(call accept_test,acc_sleep_sink_gap_g1_2k_ret,2k,sleep_sink_gap_g1,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=1.45 +SINK_RESUME=0.65 +MAX_KCYCLES=2600))
$(eval $(call accept_test,acc_sleep_sink_gap_g1_2k_off,2k,sleep_sink_gap_g1,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=0.9 +SINK_RESUME=1.1 +MAX_KCYCLES=2600))
$(eval $(call accept_test,acc_sleep_sink_gap_g1_full_ret,full,sleep_sink_gap_g1,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=2.0 +SINK_RESUME=1.1 +MAX_KCYCLES=2600))
$(eval $(call accept_test,acc_sleep_sink_gap_g1_full_off,full,sleep_sink_gap_g1,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=1.45 +SINK_RESUME=1.55 +MAX_KCYCLES=2600))
$(eval $(call accept_test,acc_sleep_sink_gap_g2_2k_ret,2k,sleep_sink_gap_g2,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=0.9 +SINK_RESUME=0.65 +MAX_KCYCLES=2700))
$(eval $(call accept_test,acc_sleep_sink_gap_g2_2k_off,2k,sleep_sink_gap_g2,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=2.0 +SINK_RESUME=1.55 +MAX_KCYCLES=2700))
$(eval $(call accept_test,acc_sleep_sink_gap_g2_full_ret,full,sleep_sink_gap_g2,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=1.45 +SINK_RESUME=1.1 +MAX_KCYCLES=2700))
$(eval $(call accept_test,acc_sleep_sink_gap_g2_full_off,full,sleep_sink_gap_g2,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=2.0 +SINK_RESUME=0.65 +MAX_KCYCLES=2700))
$(eval $(call accept_test,acc_sleep_sink_gap_g3_2k_ret,2k,sleep_sink_gap_g3,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=2.0 +SINK_RESUME=1.1 +MAX_KCYCLES=3600))
$(eval $(call accept_test,acc_sleep_sink_gap_g3_2k_off,2k,sleep_sink_gap_g3,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=1.45 +SINK_RESUME=1.55 +MAX_KCYCLES=3600))
$(eval $(call accept_test,acc_sleep_sink_gap_g3_full_ret,full,sleep_sink_gap_g3,$(SLEEP_SINK_GAP_RUN) +SLEEP_LEAD=0.9 +SINK_RESUME=1.1 +MAX_KCYCLES=3600))
$(eval $(call accept_test,acc_sleep_sink_gap_g3_full_off,full,sleep_sink_gap_g3,$(SLEEP_SINK_GAP_RUN) $(SLEEP_SINK_GAP_OFF) +SLEEP_LEAD=1.45 +SINK_RESUME=0.65 +MAX_KCYCLES=3600))

# Channel delay steps early in a warm start, which must reach neither loop. Each case places
# its steps on the data symbols given here, counted from the first data window after the
# verify, and the test fails when the warm start lands elsewhere.
# The CFO bound: two gear-0 updates with the reset 2K gains (KP 1/16, KI 1/32) move the word by
# at most 3/16 of the largest loop error, and at 25 dB that error is the residual of the verify's
# fractional estimate (0.0013 carriers RMS, 2,700 in word units) plus the CPE noise of 45 continual
# pilots, so the two updates spread by about 530 RMS and 4,000 (0.0019 carriers) is over 7 sigma.
WARM_STEP_RUN := +TEST=warm_step +CFO_STEP_BOUND=4000 +SCO_LIMIT_PPM=10
$(eval $(call top_test,top_warm_step_2k,2k,warm_step_2k,$(WARM_STEP_RUN) +STEP_DATA_SYMBOLS=3:5 +EXPECT_DROPOUTS=2 +MAX_KCYCLES=3400))
# The dropout comes while the SCO word is in its pull-in gear, and the sleep five symbols after
# the step drains the three held symbols
$(eval $(call accept_test,top_warm_step_sco_2k,2k,warm_step_sco_2k,$(WARM_STEP_RUN) +STEP_DATA_SYMBOLS=5 +EXPECT_DROPOUTS=1 +EXPECT_PULL_IN=1 +SLEEP_AFTER_STEP=5 +MIN_AFTER=3 +MAX_KCYCLES=2500))
$(eval $(call accept_test,acc_wake_step_2k,2k,wake_step_2k,$(WARM_STEP_RUN) +STEP_DATA_SYMBOLS=5 +SLEEP_GAP=1 +MIN_AFTER=12 +MAX_KCYCLES=3400))
# The control: the first dropout of top_warm_step_2k with its step at data symbol 12, where the
# fit before it gives the step test its reference
$(eval $(call accept_test,top_warm_step_late_2k,2k,warm_step_late_2k,$(WARM_STEP_RUN) +STEP_DATA_SYMBOLS=12 +EXPECT_DROPOUTS=1 +MAX_KCYCLES=2800))
# Delay steps of -7 samples in tracking, -6 in a gap, +12 after a first wake, and -7 then +14
# after a second wake, which sleeps two symbols after the +14 step. These steps must not raise
# the mean change of the delay test so far that the +4 step at data symbol 5 of the third wake,
# with no fit before it to compare with, goes unmarked.
STEPS_WAKE_RUN := +TEST=steps_wake +CFO_STEP_BOUND=4000 +SCO_LIMIT_PPM=10 +SLEEP_AT_SYMBOLS=44:66:89
$(eval $(call accept_test,acc_steps_wake_step_2k,2k,steps_wake_2k,$(STEPS_WAKE_RUN) +STEP_DATA_SYMBOLS=9:0:7:7:9:5 +MIN_AFTER=14 +MAX_KCYCLES=4800))

# A 4-sample delay step at data symbol 3 of the cold start after a loss of lock in noise, with
# TRK F/M 1/2 so that the SCO word is batch-driven (about 86 periods into the stream) before
# four periods of noise alone from period 96. The cold start keeps the word, so it outputs from
# its first data symbol, 22 periods after the signal returns. The estimates of the first four
# symbols span the step and may match nothing, so the model searches on until a symbol matches.
# The CFO bound of the warm-step tests holds with more room here. The acquisition's fractional
# estimate correlates a 256-sample guard, four times the one of the warm-step case, so its
# residual is about half the verify's (1,400 in word units), and with the CPE noise two gear-0
# updates spread by about 310 RMS.
NOISE_STEP_RUN := +TEST=noise_step +N_LOSS=2 +TRK_F=1 +TRK_M=2 +CFO_STEP_BOUND=4000 +SCO_LIMIT_PPM=10 \
  +STEP_DATA_SYMBOLS=3 +MIN_AFTER=16 +SCO_TRACE +MAX_KCYCLES=6500
$(eval $(call accept_test,top_noise_step_2k,2k,noise_step_2k,$(NOISE_STEP_RUN)))
$(eval $(call accept_test,top_noise_step_minus_2k,2k,noise_step_minus_2k,$(NOISE_STEP_RUN)))

# Delay steps where the fits have no reference, after noise or earlier steps that must not raise
# the mean change S: a warm start after four periods of noise that the lock tests ride out
# (one period in the accept case), a warm start whose second step comes at
# the first data symbol after the hold of the first, and a restore parked one symbol into the
# hold of the last of four steps. The accept control runs the hold end in steady tracking after
# a cold start, where the CFO loop is in gear 1. The CFO bound is that of the warm-step tests.
STEP_START_BOUNDS := +CFO_STEP_BOUND=4000 +SCO_LIMIT_PPM=10
$(eval $(call accept_test,top_step_warm_noise_2k,2k,warm_noise_step_2k,+TEST=warm_noise_step $(STEP_START_BOUNDS) \
  +N_LOSS=6 +STEP_DATA_SYMBOLS=3 +EXPECT_DROPOUTS=1 +MAX_KCYCLES=3000))
$(eval $(call accept_test,acc_step_warm_noise_short_2k,2k,warm_noise_short_2k,+TEST=warm_noise_step $(STEP_START_BOUNDS) \
  +N_LOSS=3 +STEP_DATA_SYMBOLS=3 +EXPECT_DROPOUTS=1 +MAX_KCYCLES=3000))
$(eval $(call top_test,top_step_hold_end_2k,2k,warm_hold_step_2k,+TEST=hold_step $(STEP_START_BOUNDS) +HOLD_END_SYMBOL=1 \
  +STEP_DATA_SYMBOL=3 +MAX_KCYCLES=3000))
$(eval $(call accept_test,acc_step_hold_end_tracking_2k,2k,hold_step_2k,+TEST=hold_step $(STEP_START_BOUNDS) \
  +HOLD_END_SYMBOL=1 +MAX_KCYCLES=3400))
$(BUILD)/results/acc_step_restore_2k.result: $(BUILD)/gen/scan_other_2k/stamp
$(eval $(call accept_test,acc_step_restore_2k,2k,restore_step_2k,+TEST=restore_step $(STEP_START_BOUNDS) \
  +PARK_AT=71 +STEP_DATA_SYMBOL=3 $(SCAN_RUN) +MAX_KCYCLES=4800))

# The delay test's spread across a change of channel. The Jakes taps of the -200 ppm case stand
# still up to stream symbol 110, about 85 symbols into tracking, and fade from there. Every
# output symbol is judged against the genie and no LOCK_LOST is allowed.
FADING_ONSET := {"profile": "exponential", "rms_delay_us": 5.2, "fm_tu": 0.015, "still_until_symbol": 110}
FADING_ONSET_RUN := +TEST=sco_start_no_loss +TRK_F=63 +TRK_M=2 +EVERY_SYMBOL +FIRST_SYMBOLS=8 $(SCO_PULL_IN) \
  $(SCO_JAKES_MARGIN) +EXPECT_BATCH +SCO_TRACE +MAX_KCYCLES=10500
$(eval $(call gen_variant,fading_onset_2k,sco_2k_jakes,--set sco_ppm=-200 --set symbols=240 --set 'channel=$(FADING_ONSET)'))
$(eval $(call accept_test,acc_delay_fading_onset_2k,2k,fading_onset_2k,$(FADING_ONSET_RUN)))
# The same scene, on a draw of its own, with a dropout of 1.5 periods from the middle of stream
# symbol 112, so that the warm start, where the delay test alone looks for steps, comes a few
# symbols into the fading
FADING_ONSET_GAP := [[287960, 3840]]
$(eval $(call gen_variant,fading_onset_gap_2k,sco_2k_jakes,--set sco_ppm=-200 --set symbols=240 --set 'channel=$(FADING_ONSET)' \
  --set 'dropouts=$(FADING_ONSET_GAP)'))
$(eval $(call accept_test,acc_delay_fading_onset_gap_2k,2k,fading_onset_gap_2k,$(FADING_ONSET_RUN)))
# A 4-sample delay step at stream symbol 116, six symbols into the fading, which the fits must
# mark and hold. The SCO bound is the pull-in bound, because the word is still pulling in.
FADING_ONSET_STEP := [{"mode": 0, "guard": 3, "symbols": 116}, {"mode": 0, "guard": 3, "symbols": 64, "delay": 4}]
$(eval $(call gen_variant,fading_onset_step_2k,sco_2k_jakes,--set sco_ppm=-200 --set 'channel=$(FADING_ONSET)' \
  --set 'segments=$(FADING_ONSET_STEP)'))
$(eval $(call accept_test,acc_delay_fading_onset_step_2k,2k,fading_onset_step_2k,+TEST=delay_step_sco +SETTLE_SYMBOLS=40 \
  +TRK_F=63 +TRK_M=2 +SCO_LIMIT_PPM=10 +SCO_TRACE +MAX_KCYCLES=8000))
# A single path up to stream symbol 110 and the Jakes multipath from there, as when the line of
# sight is lost. The channel delay jumps by about 45 samples at the change, and the spread then
# has to grow from the clean channel's value while the fading moves the delay.
FLAT_ONSET := {"profile": "exponential", "rms_delay_us": 5.2, "fm_tu": 0.015, "flat_until_symbol": 110}
FLAT_ONSET_SEGMENTS := [{"mode": 0, "guard": 3, "symbols": 110}, {"mode": 0, "guard": 3, "symbols": 110}]
FLAT_ONSET_RUN := +TEST=delay_step_sco +SETTLE_SYMBOLS=40 +TRK_F=63 +TRK_M=2 +SCO_LIMIT_PPM=10 +SCO_TRACE +MAX_KCYCLES=10000
$(eval $(call gen_variant,flat_onset_2k,sco_2k_jakes,--set sco_ppm=-200 --set 'channel=$(FLAT_ONSET)' \
  --set 'segments=$(FLAT_ONSET_SEGMENTS)'))
$(eval $(call accept_test,acc_delay_flat_onset_2k,2k,flat_onset_2k,$(FLAT_ONSET_RUN)))
# The same scene with a dropout of 1.5 periods from the middle of stream symbol 114, so that the
# warm start and its delay test come while the spread is still growing
FLAT_ONSET_GAP := [[293080, 3840]]
$(eval $(call gen_variant,flat_onset_gap_2k,sco_2k_jakes,--set sco_ppm=-200 --set 'channel=$(FLAT_ONSET)' \
  --set 'segments=$(FLAT_ONSET_SEGMENTS)' --set 'dropouts=$(FLAT_ONSET_GAP)'))
$(eval $(call accept_test,acc_delay_flat_onset_gap_2k,2k,flat_onset_gap_2k,$(FLAT_ONSET_RUN)))
# The dropout at stream symbol 160 instead, once the window has followed the jump
FLAT_ONSET_LATE_GAP := [[410818, 3840]]
$(eval $(call gen_variant,flat_onset_late_gap_2k,sco_2k_jakes,--set sco_ppm=-200 --set 'channel=$(FLAT_ONSET)' \
  --set 'segments=$(FLAT_ONSET_SEGMENTS)' --set 'dropouts=$(FLAT_ONSET_LATE_GAP)'))
$(eval $(call accept_test,acc_delay_flat_onset_late_gap_2k,2k,flat_onset_late_gap_2k,$(FLAT_ONSET_RUN)))

# The control in AWGN: the 48-sample step of top_delay_step_2k with a dropout of 1.5 periods
# from the middle of stream symbol 74, four symbols after the step
DELAY_STEP_GAP := [[157364, 3168]]
$(eval $(call gen_variant,delay_step_gap_2k,delay_step_2k,--set 'dropouts=$(DELAY_STEP_GAP)'))
$(eval $(call accept_test,acc_delay_step_gap_2k,2k,delay_step_gap_2k,+TEST=delay_step +SCO_TRACE +MAX_KCYCLES=5500))

# The fading gap case at 10 dB, the lowest SNR of the requirements. Taken offline from the
# genie's FFT output, the lock metric of this draw stays near 0.95 of the pilot energy, so no
# lock test should fail at the reset LOCK_FRAC. At 238/256 about one pair in nine falls under it
# offline, and the block fails enough lock tests to lose lock.
$(eval $(call gen_variant,fading_onset_gap_10db_2k,sco_2k_jakes,--set sco_ppm=-200 --set symbols=240 --set snr_db=10.0 \
  --set 'channel=$(FADING_ONSET)' --set 'dropouts=$(FADING_ONSET_GAP)'))
$(eval $(call accept_test,acc_delay_fading_onset_gap_10db_2k,2k,fading_onset_gap_10db_2k,$(FADING_ONSET_RUN)))
$(eval $(call accept_test,acc_delay_fading_onset_gap_10db_lock_2k,2k,fading_onset_gap_10db_2k,$(FADING_ONSET_RUN) +LOCK_FRAC=238))

# The 4-sample delay step at 10 dB in AWGN, at the reset LOCK_FRAC and at 240/256
$(eval $(call gen_variant,delay_step_small_10db_2k,delay_step_small_2k,--set snr_db=10.0))
$(eval $(call accept_test,acc_delay_step_small_10db_2k,2k,delay_step_small_10db_2k,$(DELAY_STEP_SCO_RUN)))
$(eval $(call accept_test,acc_delay_step_small_10db_lock_2k,2k,delay_step_small_10db_2k,$(DELAY_STEP_SCO_RUN) +LOCK_FRAC=240))
