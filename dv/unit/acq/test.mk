# erd_acq sequencing with the real correlator, a derotator and behavioural pilot answers

ACQ_DIR := dv/unit/acq
ACQ_OUT := $(BUILD)/acq
ACQ_BIN := $(ACQ_OUT)/obj/Vtb_erd_acq
ACQ_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_cordic_vec.sv rtl/common/erd_sync.sv \
	$(shell cat rtl/cpc/files.f rtl/acq/files.f) $(ACQ_DIR)/tb_erd_acq.sv
ACQ_TESTS := acq_2k_g8 acq_2k_g32_restart acq_2k_g16_breaks acq_2k_g8_warm acq_2k_g4_warm_fail \
	acq_2k_scan_restore acq_2k_scan_warm_fail acq_2k_scan_timeout
TESTS += $(ACQ_TESTS)

# A failed build leaves no binary, and every test then reports FAIL
$(ACQ_OUT)/build.stamp: $(ACQ_SRC) rtl/cpc/files.f rtl/acq/files.f $(ACQ_DIR)/test.mk
	@mkdir -p $(ACQ_OUT)
	@rm -f $(ACQ_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(ACQ_OUT)/obj --top-module tb_erd_acq \
		-o Vtb_erd_acq $(ACQ_SRC) > $(ACQ_OUT)/build.log 2>&1
	@touch $@

$(BUILD)/results/acq_2k_g8.result: ACQ_CASE := --guard 2 --seed 21 --offset 900 --cfo 3.3
$(BUILD)/results/acq_2k_g8.result: ACQ_SCENARIO := 0
$(BUILD)/results/acq_2k_g8.result: ACQ_SHIFT := 3
$(BUILD)/results/acq_2k_g32_restart.result: ACQ_CASE := --guard 0 --seed 22 --offset 1300 --cfo -2.45
$(BUILD)/results/acq_2k_g32_restart.result: ACQ_SCENARIO := 1
$(BUILD)/results/acq_2k_g32_restart.result: ACQ_SHIFT := 1
$(BUILD)/results/acq_2k_g16_breaks.result: ACQ_CASE := --guard 1 --seed 23 --offset 333 --cfo -7.12 --symbols 110
$(BUILD)/results/acq_2k_g16_breaks.result: ACQ_SCENARIO := 2
$(BUILD)/results/acq_2k_g16_breaks.result: ACQ_SHIFT := 2
$(BUILD)/results/acq_2k_g8_warm.result: ACQ_CASE := --guard 2 --seed 24 --offset 1500 --cfo 1.7 --symbols 110
$(BUILD)/results/acq_2k_g8_warm.result: ACQ_SCENARIO := 3
$(BUILD)/results/acq_2k_g8_warm.result: ACQ_SHIFT := 2
$(BUILD)/results/acq_2k_g4_warm_fail.result: ACQ_CASE := --guard 3 --seed 25 --offset 600 --cfo -4.4 --symbols 120
$(BUILD)/results/acq_2k_g4_warm_fail.result: ACQ_SCENARIO := 4
$(BUILD)/results/acq_2k_g4_warm_fail.result: ACQ_SHIFT := 3

# Scan: a second channel B with its own offset and carrier
$(BUILD)/results/acq_2k_scan_restore.result: ACQ_CASE := --guard 2 --seed 26 --offset 700 --cfo 2.2 --symbols 150
$(BUILD)/results/acq_2k_scan_restore.result: ACQ_CASE_B := --guard 2 --seed 27 --offset 1234 --cfo -5.3 --symbols 80
$(BUILD)/results/acq_2k_scan_restore.result: ACQ_SCENARIO := 5
$(BUILD)/results/acq_2k_scan_restore.result: ACQ_SHIFT := 1
$(BUILD)/results/acq_2k_scan_warm_fail.result: ACQ_CASE := --guard 2 --seed 28 --offset 400 --cfo -1.8 --symbols 190
$(BUILD)/results/acq_2k_scan_warm_fail.result: ACQ_CASE_B := --guard 2 --seed 29 --offset 2000 --cfo 6.1 --symbols 80
$(BUILD)/results/acq_2k_scan_warm_fail.result: ACQ_SCENARIO := 6
$(BUILD)/results/acq_2k_scan_warm_fail.result: ACQ_SHIFT := 2
$(BUILD)/results/acq_2k_scan_timeout.result: ACQ_CASE := --guard 2 --seed 30 --offset 1100 --cfo 4.05 --symbols 190
$(BUILD)/results/acq_2k_scan_timeout.result: ACQ_CASE_B := --guard 2 --seed 31 --offset 1800 --cfo -3.6 --symbols 80
$(BUILD)/results/acq_2k_scan_timeout.result: ACQ_SCENARIO := 7
$(BUILD)/results/acq_2k_scan_timeout.result: ACQ_SHIFT := 3

$(addprefix $(BUILD)/results/,$(addsuffix .result,$(ACQ_TESTS))): $(BUILD)/results/%.result: \
		$(ACQ_OUT)/build.stamp $(ACQ_DIR)/acq_gen.py
	@mkdir -p $(BUILD)/results $(ACQ_OUT)/$*
	@rm -f $@
	@{ $(PYTHON) $(ACQ_DIR)/acq_gen.py $(ACQ_CASE) --stim $(ACQ_OUT)/$*/stim.txt \
		--args $(ACQ_OUT)/$*/args.txt && \
	  $(if $(ACQ_CASE_B),$(PYTHON) $(ACQ_DIR)/acq_gen.py $(ACQ_CASE_B) --stim $(ACQ_OUT)/$*/stim_b.txt \
		--args $(ACQ_OUT)/$*/args_b.txt &&) \
	  test -x $(ACQ_BIN) && \
	  $(ACQ_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +stim=$(ACQ_OUT)/$*/stim.txt +scenario=$(ACQ_SCENARIO) +phase_shift=$(ACQ_SHIFT) \
		$$(cat $(ACQ_OUT)/$*/args.txt) \
		$(if $(ACQ_CASE_B),+stim_b=$(ACQ_OUT)/$*/stim_b.txt $$(sed -e 's/+guard=[0-9]* //' \
		-e 's/+offset=/+offset_b=/' -e 's/+cfo_micro=/+cfo_b_micro=/' $(ACQ_OUT)/$*/args_b.txt)) ; } \
		> $(BUILD)/results/$*.log 2>&1 || true
	@if grep -q '^TB PASS' $(BUILD)/results/$*.log && \
	    ! grep -q -e '%Error' -e '%Fatal' -e 'TB ERROR' $(BUILD)/results/$*.log; then \
	  printf 'PASS\n%s\n' "$$(grep '^TB figures' $(BUILD)/results/$*.log)" > $@; \
	else \
	  printf 'FAIL\n%s\n' "$$(grep -m1 -e 'TB ERROR' -e 'TB FAIL' -e '%Error' $(BUILD)/results/$*.log || echo 'no verdict (build or stimulus failed)')" > $@; \
	fi
	@head -n 1 $@ | sed 's/^/$*: /'
