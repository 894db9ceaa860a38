# erd_cpc against the NumPy model of the cyclic-prefix estimator: 2K at every
# guard in fixed mode, 8K under a sampling clock offset, noise ahead of the
# signal, a dropout, an aborted frequency estimate, blind detection on the 2K
# and the full build at several L_DET, and the tracking monitor across a change
# of guard

CPC_DIR := dv/unit/cpc
CPC_OUT := $(BUILD)/cpc
CPC_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_cordic_vec.sv \
	$(shell cat rtl/cpc/files.f) $(CPC_DIR)/tb_erd_cpc.sv
CPC_FIXED := cpc_2k_g32 cpc_2k_g16 cpc_2k_g8 cpc_2k_g4
CPC_ABORT := cpc_abort_2k_g8 cpc_abort_2k_g16
CPC_SHIFT := cpc_shift_2k_g32_p1 cpc_shift_2k_g32_m2 cpc_shift_2k_g32_0
CPC_SCO := cpc_8k_g4_p200 cpc_8k_g32_m200
CPC_BLIND := cpc_blind_2k_g32 cpc_blind_2k_g16 cpc_blind_2k_g8 cpc_blind_2k_g4 \
	cpc_blind_4k_g8 cpc_blind_4k_g32 cpc_blind_8k_g4 cpc_blind_8k_g16 cpc_mon_2k cpc_mon_4k_2k
CPC_SHORT := cpc_blind_2k_g8_l1 cpc_blind_2k_g4_l1 cpc_blind_2k_g8_l2 cpc_blind_full_2k_g8_l2 \
	cpc_blind_4k_g4_l1 cpc_blind_8k_g8_l1
CPC_NOISE := cpc_2k_g4_noise7 cpc_2k_g8_noise3 cpc_2k_g8_drop
CPC_SCO_L1 := cpc_8k_g32_m180_l1 cpc_8k_g32_m125_l1 cpc_8k_g32_p170_l1
CPC_TESTS := $(CPC_FIXED) $(CPC_ABORT) $(CPC_SHIFT) $(CPC_SCO) $(CPC_NOISE) $(CPC_SCO_L1) $(CPC_BLIND) $(CPC_SHORT)
TESTS += $(CPC_TESTS)

# One binary per build; a failed build leaves no binary, and its tests then report FAIL
CPC_NMAX_full := 8192
CPC_NMAX_2k := 2048

$(CPC_OUT)/%/build.stamp: $(CPC_SRC) rtl/cpc/files.f $(CPC_DIR)/test.mk
	@mkdir -p $(CPC_OUT)/$*
	@rm -f $(CPC_OUT)/$*/obj/Vtb_erd_cpc
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(CPC_OUT)/$*/obj --top-module tb_erd_cpc \
		-GNMAX=$(CPC_NMAX_$*) -o Vtb_erd_cpc $(CPC_SRC) > $(CPC_OUT)/$*/build.log 2>&1
	@touch $@

# Fixed mode, full build
$(BUILD)/results/cpc_2k_g32.result: CPC_CASE := --guard 0 --seed 11 --offset 700 --cfo 0.31
$(BUILD)/results/cpc_2k_g16.result: CPC_CASE := --guard 1 --seed 12 --offset 1500 --cfo -0.42
$(BUILD)/results/cpc_2k_g8.result: CPC_CASE := --guard 2 --seed 13 --offset 2100 --cfo 0.07
$(BUILD)/results/cpc_2k_g4.result: CPC_CASE := --guard 3 --seed 14 --offset 37 --cfo -0.18
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_FIXED))): CPC_BUILD := full
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_FIXED))): CPC_RUN = +guard=$(word 2,$(CPC_CASE))

# A frequency estimate aborted halfway through its guard window, then asked for
# again, with L_FINE written during the second estimate
$(BUILD)/results/cpc_abort_2k_g8.result: CPC_CASE := --guard 2 --seed 15 --offset 900 --cfo 0.23 --symbols 20
$(BUILD)/results/cpc_abort_2k_g8.result: CPC_MODE := --lfine 1 --aborts 1
$(BUILD)/results/cpc_abort_2k_g8.result: CPC_RUN := +guard=2 +lfine=1 +abort=1 +lfine_later=4
$(BUILD)/results/cpc_abort_2k_g16.result: CPC_CASE := --guard 1 --seed 16 --offset 1800 --cfo -0.29 --symbols 24
$(BUILD)/results/cpc_abort_2k_g16.result: CPC_MODE := --lfine 3 --aborts 1
$(BUILD)/results/cpc_abort_2k_g16.result: CPC_RUN := +guard=1 +lfine=3 +abort=1 +lfine_later=1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_ABORT))): CPC_BUILD := full

# A single-pass estimate in GI 1/32 at 25 dB from a fine position one or two
# samples off, as after a restore, and from the exact one. A window that took
# the edge products in put the first two 0.007 and 0.009 carriers off.
$(BUILD)/results/cpc_shift_2k_g32_p1.result: CPC_CASE := --guard 0 --seed 49 --offset 1091 --cfo -0.09 --snr 25 --symbols 12
$(BUILD)/results/cpc_shift_2k_g32_p1.result: CPC_SHIFT_BY := 1
$(BUILD)/results/cpc_shift_2k_g32_m2.result: CPC_CASE := --guard 0 --seed 38 --offset 812 --cfo 0.01 --snr 25 --symbols 12
$(BUILD)/results/cpc_shift_2k_g32_m2.result: CPC_SHIFT_BY := -2
$(BUILD)/results/cpc_shift_2k_g32_0.result: CPC_CASE := --guard 0 --seed 19 --offset 1900 --cfo 0.05 --snr 25 --symbols 12
$(BUILD)/results/cpc_shift_2k_g32_0.result: CPC_SHIFT_BY := 0
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SHIFT))): CPC_BUILD := 2k
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SHIFT))): CPC_MODE = --lfine 1 --theta_shift $(CPC_SHIFT_BY) \
	--cfo_tol 0.004
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SHIFT))): CPC_RUN = +guard=0 +lfine=1 +theta_shift=$(CPC_SHIFT_BY)

# Fixed mode 8K at a sampling clock offset of 200 ppm, where the copy of the prefix
# sits 1.6 samples off the lag and the full-band correlation changes sign
$(BUILD)/results/cpc_8k_g4_p200.result: CPC_CASE := --mode 2 --guard 3 --seed 21 --offset 3000 --cfo 0.09 \
	--sco 200
$(BUILD)/results/cpc_8k_g32_m200.result: CPC_CASE := --mode 2 --guard 0 --seed 22 --offset 6000 --cfo -0.27 \
	--sco -200
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO))): CPC_BUILD := full
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO))): CPC_RUN = +mode=2 +guard=$(word 4,$(CPC_CASE))
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO))): CPC_PLUS := +watchdog=4000000

# Noise alone for the first periods after the start, then the transmitter, so the
# first coarse periods hold no prefix
$(BUILD)/results/cpc_2k_g4_noise7.result: CPC_CASE := --guard 3 --seed 61 --offset 1200 --cfo 0.21 --snr 25 \
	--lead-noise 7 --symbols 14
$(BUILD)/results/cpc_2k_g4_noise7.result: CPC_RUN := +guard=3
$(BUILD)/results/cpc_2k_g8_noise3.result: CPC_CASE := --guard 2 --seed 62 --offset 500 --cfo -0.33 --lead-noise 3
$(BUILD)/results/cpc_2k_g8_noise3.result: CPC_RUN := +guard=2
# A dropout of 1.5 periods during the fine passes moves the boundary by half a period
$(BUILD)/results/cpc_2k_g8_drop.result: CPC_CASE := --guard 2 --seed 71 --offset 2284 --cfo 0.4 --snr 25 \
	--symbols 20 --drop 8084 3456
$(BUILD)/results/cpc_2k_g8_drop.result: CPC_RUN := +guard=2
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_NOISE))): CPC_BUILD := full

# 8K GI 1/32 at 125 to 180 ppm with a single fine period, where the copy of the prefix
# sits 1.0 to 1.5 samples off the lag
$(BUILD)/results/cpc_8k_g32_m180_l1.result: CPC_CASE := --mode 2 --guard 0 --seed 63 --offset 2000 --cfo 0.12 \
	--snr 25 --sco -180 --lfine 1
$(BUILD)/results/cpc_8k_g32_m125_l1.result: CPC_CASE := --mode 2 --guard 0 --seed 64 --offset 5000 --cfo -0.08 \
	--snr 25 --sco -125 --lfine 1
$(BUILD)/results/cpc_8k_g32_p170_l1.result: CPC_CASE := --mode 2 --guard 0 --seed 65 --offset 400 --cfo 0.36 \
	--snr 25 --sco 170 --lfine 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO_L1))): CPC_BUILD := full
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO_L1))): CPC_RUN := +mode=2 +guard=0 +lfine=1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_SCO_L1))): CPC_PLUS := +watchdog=4000000

# Blind detection, then the switch to the detected pair for timing and frequency
$(BUILD)/results/cpc_blind_2k_g32.result: CPC_CASE := --guard 0 --seed 31 --offset 900 --cfo 0.22 --symbols 24
$(BUILD)/results/cpc_blind_2k_g32.result: CPC_RUN := +guard=3
$(BUILD)/results/cpc_blind_2k_g16.result: CPC_CASE := --guard 1 --seed 32 --offset 1234 --cfo -0.35 --symbols 24
$(BUILD)/results/cpc_blind_2k_g16.result: CPC_RUN := +guard=0
$(BUILD)/results/cpc_blind_2k_g8.result: CPC_CASE := --guard 2 --seed 33 --offset 77 --cfo 0.41 --symbols 24
$(BUILD)/results/cpc_blind_2k_g8.result: CPC_RUN := +guard=1
$(BUILD)/results/cpc_blind_2k_g4.result: CPC_CASE := --guard 3 --seed 34 --offset 2000 --cfo -0.12 --symbols 24
$(BUILD)/results/cpc_blind_2k_g4.result: CPC_RUN := +guard=2
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_BLIND)))): CPC_BUILD := 2k
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_BLIND)))): CPC_MODE := \
	--nmax 2048 --ldet 4 --switch 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_BLIND)))): CPC_PLUS := \
	+auto=1 +ldet=4 +switch=1

$(BUILD)/results/cpc_blind_4k_g8.result: CPC_CASE := --mode 1 --guard 2 --seed 41 --offset 3000 --cfo 0.27 --symbols 18
$(BUILD)/results/cpc_blind_4k_g32.result: CPC_CASE := --mode 1 --guard 0 --seed 42 --offset 500 --cfo -0.31 --symbols 18
$(BUILD)/results/cpc_blind_8k_g4.result: CPC_CASE := --mode 2 --guard 3 --seed 43 --offset 4321 --cfo 0.15 --symbols 13
$(BUILD)/results/cpc_blind_8k_g16.result: CPC_CASE := --mode 2 --guard 1 --seed 44 --offset 7000 --cfo -0.44 --symbols 14
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_4k_% cpc_blind_8k_%,$(CPC_BLIND)))): CPC_BUILD := full
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_4k_% cpc_blind_8k_%,$(CPC_BLIND)))): CPC_MODE := \
	--nmax 8192 --ldet 3 --lfine 2 --switch 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_4k_% cpc_blind_8k_%,$(CPC_BLIND)))): CPC_PLUS := \
	+auto=1 +ldet=3 +lfine=2 +switch=1 +mode=0 +guard=0 +watchdog=4000000

# Blind detection over one and two periods, where a shorter guard window inside
# the true guard scores as well as the true one and its position can still look
# stable
$(BUILD)/results/cpc_blind_2k_g8_l1.result: CPC_CASE := --guard 2 --seed 61 --offset 500 --cfo 0.18 --snr 25 \
	--symbols 20
$(BUILD)/results/cpc_blind_2k_g4_l1.result: CPC_CASE := --guard 3 --seed 62 --offset 1700 --cfo -0.26 --snr 25 \
	--symbols 20
$(BUILD)/results/cpc_blind_2k_g8_l2.result: CPC_CASE := --guard 2 --seed 83 --offset 889 --cfo 0.2 --snr 25 \
	--symbols 26
$(BUILD)/results/cpc_blind_2k_g8_l1.result: CPC_LDET := 1
$(BUILD)/results/cpc_blind_2k_g4_l1.result: CPC_LDET := 1
$(BUILD)/results/cpc_blind_2k_g8_l2.result: CPC_LDET := 2
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_SHORT)))): CPC_BUILD := 2k
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_SHORT)))): CPC_MODE = \
	--nmax 2048 --ldet $(CPC_LDET) --switch 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter cpc_blind_2k_%,$(CPC_SHORT)))): CPC_PLUS = \
	+auto=1 +ldet=$(CPC_LDET) +switch=1 +guard=0

$(BUILD)/results/cpc_blind_full_2k_g8_l2.result: CPC_CASE := --guard 2 --seed 82 --offset 156 --cfo 0.2 --snr 25 \
	--symbols 26
$(BUILD)/results/cpc_blind_4k_g4_l1.result: CPC_CASE := --mode 1 --guard 3 --seed 65 --offset 2600 --cfo 0.12 \
	--snr 25 --symbols 14
$(BUILD)/results/cpc_blind_8k_g8_l1.result: CPC_CASE := --mode 2 --guard 2 --seed 66 --offset 5000 --cfo -0.37 \
	--snr 25 --symbols 10
$(BUILD)/results/cpc_blind_full_2k_g8_l2.result: CPC_LDET := 2
$(BUILD)/results/cpc_blind_4k_g4_l1.result: CPC_LDET := 1
$(BUILD)/results/cpc_blind_8k_g8_l1.result: CPC_LDET := 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter-out cpc_blind_2k_%,$(CPC_SHORT)))): CPC_BUILD := full
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter-out cpc_blind_2k_%,$(CPC_SHORT)))): CPC_MODE = \
	--nmax 8192 --ldet $(CPC_LDET) --lfine 2 --switch 1
$(addprefix $(BUILD)/results/,$(addsuffix .result,$(filter-out cpc_blind_2k_%,$(CPC_SHORT)))): CPC_PLUS = \
	+auto=1 +ldet=$(CPC_LDET) +lfine=2 +switch=1 +mode=0 +guard=0 +watchdog=4000000

# Monitor: guard 1/8 then 1/32 on the 2K build, three periods per round
$(BUILD)/results/cpc_mon_2k.result: CPC_CASE := --guard 2 --seed 51 --offset 1000 --cfo 0.1 --symbols 12 \
	--guard2 0 --symbols2 16
$(BUILD)/results/cpc_mon_2k.result: CPC_BUILD := 2k
$(BUILD)/results/cpc_mon_2k.result: CPC_MODE := --nmax 2048 --ldet 3 --monitor 1
$(BUILD)/results/cpc_mon_2k.result: CPC_PLUS := +auto=1 +ldet=3 +guard=0 +run_all=1

# Monitor across a change of mode: 4K 1/8 then 2K 1/16 on the full build
$(BUILD)/results/cpc_mon_4k_2k.result: CPC_CASE := --mode 1 --guard 2 --seed 52 --offset 2500 --cfo -0.2 \
	--symbols 16 --mode2 0 --guard2 1 --symbols2 44
$(BUILD)/results/cpc_mon_4k_2k.result: CPC_BUILD := full
$(BUILD)/results/cpc_mon_4k_2k.result: CPC_MODE := --nmax 8192 --ldet 3 --monitor 1
$(BUILD)/results/cpc_mon_4k_2k.result: CPC_PLUS := +auto=1 +ldet=3 +run_all=1 +watchdog=4000000

$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_TESTS))): $(BUILD)/results/%.result: \
		$(CPC_OUT)/full/build.stamp $(CPC_OUT)/2k/build.stamp $(CPC_DIR)/cpc_model.py
	@mkdir -p $(BUILD)/results $(CPC_OUT)/$*
	@rm -f $@
	@{ $(PYTHON) $(CPC_DIR)/cpc_model.py gen $(CPC_CASE) --stim $(CPC_OUT)/$*/stim.txt \
		--truth $(CPC_OUT)/$*/truth.txt && \
	  test -x $(CPC_OUT)/$(CPC_BUILD)/obj/Vtb_erd_cpc && \
	  $(CPC_OUT)/$(CPC_BUILD)/obj/Vtb_erd_cpc $(VL_RUN_FLAGS) $(VL_COV_RUN) +stim=$(CPC_OUT)/$*/stim.txt \
		+out=$(CPC_OUT)/$*/out.txt $(CPC_RUN) $(CPC_PLUS) > $(CPC_OUT)/$*/sim.log 2>&1 ; \
	  cat $(CPC_OUT)/$*/sim.log ; \
	  $(PYTHON) $(CPC_DIR)/cpc_model.py check $(CPC_CASE) $(CPC_MODE) --stim $(CPC_OUT)/$*/stim.txt \
		--truth $(CPC_OUT)/$*/truth.txt --result $(CPC_OUT)/$*/out.txt \
		--log $(CPC_OUT)/$*/sim.log --verdict $@ ; } > $(BUILD)/results/$*.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build or stimulus failed)\n' > $@
	@head -n 1 $@ | sed 's/^/$*: /'
