# erd_plt pass 1 against NumPy spectra and expected results

PLT_DIR := dv/unit/plt
PLT_OUT := $(BUILD)/plt
PLT_BIN := $(PLT_OUT)/obj/Vtb_erd_plt
PLT_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv rtl/common/erd_cordic_vec.sv rtl/common/erd_cordic_rot.sv \
	rtl/common/erd_recip.sv \
	$(filter rtl/plt/erd_plt%,$(shell cat rtl/plt/files.f)) $(PLT_DIR)/tb_erd_plt.sv
TESTS += plt_pass1

# A failed build leaves no binary, and the test then reports FAIL
$(PLT_OUT)/build.stamp: $(PLT_SRC) rtl/plt/files.f $(PLT_DIR)/test.mk
	@mkdir -p $(PLT_OUT)
	@rm -f $(PLT_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(PLT_OUT)/obj --top-module tb_erd_plt \
		-o Vtb_erd_plt $(PLT_SRC) > $(PLT_OUT)/build.log 2>&1
	@touch $@

$(BUILD)/results/plt_pass1.result: $(PLT_OUT)/build.stamp $(PLT_DIR)/plt_model.py
	@mkdir -p $(BUILD)/results $(PLT_OUT)/case
	@rm -f $@
	@{ $(PYTHON) $(PLT_DIR)/plt_model.py --out $(PLT_OUT)/case && \
	  test -x $(PLT_BIN) && \
	  $(PLT_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +dir=$(PLT_OUT)/case +result=$@ ; } \
		> $(BUILD)/results/plt_pass1.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build, stimulus or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_pass1.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_pass1: /'

# Per-mode sub-band count: drift, 10 dB integer search and noise alone through the RTL
TESTS += plt_modes

$(BUILD)/results/plt_modes.result: $(PLT_OUT)/build.stamp $(PLT_DIR)/plt_model.py
	@mkdir -p $(BUILD)/results $(PLT_OUT)/modes
	@rm -f $@
	@{ $(PYTHON) $(PLT_DIR)/plt_model.py --set modes --out $(PLT_OUT)/modes && \
	  test -x $(PLT_BIN) && \
	  $(PLT_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +dir=$(PLT_OUT)/modes +result=$@ ; } \
		> $(BUILD)/results/plt_modes.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build, stimulus or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_modes.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_modes: /'

# TRK.SEED at 0: the pass-1 case with no SCO seed and no refinement after any integer search,
# and the data after it held until two pair fits in a row have settled
TESTS += plt_seed_off

$(BUILD)/results/plt_seed_off.result: $(PLT_OUT)/build.stamp $(PLT_DIR)/plt_model.py
	@mkdir -p $(BUILD)/results $(PLT_OUT)/seed_off
	@rm -f $@
	@{ $(PYTHON) $(PLT_DIR)/plt_model.py --seed-off --out $(PLT_OUT)/seed_off && \
	  test -x $(PLT_BIN) && \
	  $(PLT_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +dir=$(PLT_OUT)/seed_off +result=$@ +SEED_OFF ; } \
		> $(BUILD)/results/plt_seed_off.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build, stimulus or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_seed_off.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_seed_off: /'

# A seed left from an earlier launch, TRK.SEED of the pilot-phase windows' bank, the output
# hold of an unseeded start and its release, and the hold that a park saves and a restore loads
TESTS += plt_seed_stale

$(BUILD)/results/plt_seed_stale.result: $(PLT_OUT)/build.stamp $(PLT_DIR)/plt_model.py
	@mkdir -p $(BUILD)/results $(PLT_OUT)/stale
	@rm -f $@
	@{ $(PYTHON) $(PLT_DIR)/plt_model.py --set stale --out $(PLT_OUT)/stale && \
	  test -x $(PLT_BIN) && \
	  $(PLT_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +dir=$(PLT_OUT)/stale +result=$@ ; } \
		> $(BUILD)/results/plt_seed_stale.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build, stimulus or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_seed_stale.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_seed_stale: /'

# False-lock rate, 2K integer margin and drift held, in NumPy on the team's carrier map
TESTS += plt_margins

$(BUILD)/results/plt_margins.result: $(PLT_DIR)/plt_model.py dv/tests/cases/carrier_map.json
	@mkdir -p $(BUILD)/results
	@rm -f $@
	@$(PYTHON) $(PLT_DIR)/plt_model.py --margins $@ > $(BUILD)/results/plt_margins.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (model failed)\n' > $@
	@head -n 1 $@ | sed 's/^/plt_margins: /'

# Flushes at several points of every kind of job, and the symbols after them against the model
TESTS += plt_flush

$(BUILD)/results/plt_flush.result: $(PLT_OUT)/build.stamp $(PLT_DIR)/plt_model.py
	@mkdir -p $(BUILD)/results $(PLT_OUT)/flush
	@rm -f $@
	@{ $(PYTHON) $(PLT_DIR)/plt_model.py --set flush --out $(PLT_OUT)/flush && \
	  test -x $(PLT_BIN) && \
	  $(PLT_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +dir=$(PLT_OUT)/flush +result=$@ ; } \
		> $(BUILD)/results/plt_flush.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build, stimulus or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_flush.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_flush: /'

# Lock correlation of repeated pilots against the energy, at full and small scale, at the
# top of the 32-bit range and across exponent differences
CPE_OUT := $(BUILD)/plt_cpe
CPE_BIN := $(CPE_OUT)/obj/Vtb_erd_plt_cpe
CPE_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv rtl/common/erd_cordic_vec.sv \
	rtl/common/erd_cordic_rot.sv rtl/plt/erd_plt_band.sv rtl/plt/erd_plt_cpe.sv \
	$(PLT_DIR)/tb_erd_plt_cpe.sv
TESTS += plt_cpe_bound

$(CPE_OUT)/build.stamp: $(CPE_SRC) $(PLT_DIR)/test.mk
	@mkdir -p $(CPE_OUT)
	@rm -f $(CPE_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(CPE_OUT)/obj --top-module tb_erd_plt_cpe \
		-o Vtb_erd_plt_cpe $(CPE_SRC) > $(CPE_OUT)/build.log 2>&1
	@touch $@

$(BUILD)/results/plt_cpe_bound.result: $(CPE_OUT)/build.stamp
	@mkdir -p $(BUILD)/results
	@rm -f $@
	@{ test -x $(CPE_BIN) && \
	  $(CPE_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +result=$@ ; } \
		> $(BUILD)/results/plt_cpe_bound.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build or simulation failed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/plt_cpe_bound.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/plt_cpe_bound: /'
