# erd_fft testbench: SQNR against NumPy, throughput, overrun, flush and reset

FFT_DIR := $(BUILD)/fft
FFT_FILES_F := $(wildcard rtl/fft/files.f)
FFT_RTL := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_ram_1r1w.sv \
	$(if $(FFT_FILES_F),-f $(FFT_FILES_F),rtl/fft/erd_fft.sv)
FFT_RTL_DEPS := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_ram_1r1w.sv \
	$(if $(FFT_FILES_F),$(FFT_FILES_F) $(filter %.sv,$(shell cat $(FFT_FILES_F))),rtl/fft/erd_fft.sv)
FFT_TB := dv/fft/erd_fft_if.sv dv/fft/erd_fft_tb_pkg.sv dv/fft/erd_fft_tb.sv

FFT_TESTS_full := fft_sqnr_2k fft_sqnr_4k fft_sqnr_8k \
	fft_sqnr_tone_2k fft_sqnr_tone_4k fft_sqnr_tone_8k \
	fft_sqnr_offtone_2k fft_sqnr_offtone_4k fft_sqnr_offtone_8k \
	fft_stream_2k fft_stream_4k fft_stream_8k \
	fft_mixed fft_overrun fft_flush fft_flush_release fft_reset fft_mode_change_hold
FFT_TESTS_2k := fft_sqnr_2k_n2k fft_sqnr_tone_2k_n2k fft_sqnr_offtone_2k_n2k fft_stream_2k_n2k

TESTS += $(FFT_TESTS_full) $(FFT_TESTS_2k)

# A failed build leaves no simulator, so its tests fail instead of stopping make
$(FFT_DIR)/%.build: $(FFT_RTL_DEPS) $(FFT_TB)
	@mkdir -p $(FFT_DIR)
	rm -rf $(FFT_DIR)/obj_$*
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --timescale 1ns/1ps -GNMAX=$(NMAX_$*) \
		--top-module erd_fft_tb -Mdir $(FFT_DIR)/obj_$* -o Verd_fft_tb \
		$(FFT_RTL) $(FFT_TB) > $(FFT_DIR)/$*.build.log 2>&1
	@touch $@

define FFT_TEST_RULE
$$(BUILD)/results/$(1).result: $$(FFT_DIR)/$(2).build dv/fft/fft_stimulus.py dv/fft/run_test.sh dv/fft/fft_sqnr_summary.py
	dv/fft/run_test.sh $(1) $$(FFT_DIR)/obj_$(2)/Verd_fft_tb $$(FFT_DIR)/$(1) $$(BUILD)/results $$(VL_RUN_FLAGS) $$(VL_COV_RUN)
endef

$(foreach t,$(FFT_TESTS_full),$(eval $(call FFT_TEST_RULE,$(t),full)))
$(foreach t,$(FFT_TESTS_2k),$(eval $(call FFT_TEST_RULE,$(t),2k)))

.PHONY: fft-test
fft-test: $(foreach t,$(FFT_TESTS_full) $(FFT_TESTS_2k),$(BUILD)/results/$(t).result)
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(FFT_TESTS_full) $(FFT_TESTS_2k)
