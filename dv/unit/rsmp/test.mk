# erd_rsmp unit tests: the NumPy model in rsmp_model.py checks every run

RSMP_CASES := w1 w1_noise ppm_plus ppm_plus_noise ppm_minus w075 w075_noise w13 \
	count_plus count_minus derot slip reset
TESTS += $(addprefix rsmp_,$(RSMP_CASES))

RSMP_DIR := $(BUILD)/rsmp
RSMP_SRC := rtl/common/erd_pkg.sv rtl/common/erd_sincos_rom.sv rtl/common/erd_sincos.sv $(shell cat rtl/rsmp/files.f) dv/unit/rsmp/tb_erd_rsmp.sv
RSMP_TB := $(RSMP_DIR)/obj/tb_erd_rsmp

$(RSMP_TB): $(RSMP_SRC) rtl/rsmp/files.f dv/unit/rsmp/test.mk
	@mkdir -p $(RSMP_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_erd_rsmp -Mdir $(RSMP_DIR)/obj -o tb_erd_rsmp \
		$(RSMP_SRC) > $(RSMP_DIR)/build.log 2>&1 || true

$(BUILD)/results/rsmp_%.result: $(RSMP_TB) dv/unit/rsmp/rsmp_model.py
	@mkdir -p $(@D) $(RSMP_DIR)
	@log=$(BUILD)/results/rsmp_$*.log; \
	if [ ! -x $(RSMP_TB) ]; then \
	  cp $(RSMP_DIR)/build.log $$log; printf 'FAIL\ntestbench did not build\n' > $@; exit 0; \
	fi; \
	$(PYTHON) dv/unit/rsmp/rsmp_model.py gen $* $(RSMP_DIR)/$*.stim > $$log 2>&1 && \
	timeout 600 $(RSMP_TB) $(VL_RUN_FLAGS) $(VL_COV_RUN) +stim=$(RSMP_DIR)/$*.stim +log=$(RSMP_DIR)/$*.out >> $$log 2>&1; \
	if grep -q '^RESULT DONE' $$log; then \
	  $(PYTHON) dv/unit/rsmp/rsmp_model.py check $* $(RSMP_DIR)/$*.stim $(RSMP_DIR)/$*.out $@ >> $$log 2>&1 || \
	    printf 'FAIL\nchecker did not run\n' > $@; \
	else \
	  printf 'FAIL\n%s\n' "$$(grep -m1 'ERROR\|%Error\|RESULT' $$log)" > $@; \
	fi
