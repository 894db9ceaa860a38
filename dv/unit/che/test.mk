# Channel estimator unit tests: 2K on the 2K-maximum build, 8K on the full build, and
# every other pilot shift in both

TESTS += che_unit_2k che_unit_8k che_unit_2k_shift1 che_unit_2k_shift2 che_unit_2k_shift4 che_unit_8k_shift1
TESTS += che_unit_8k_shift2 che_unit_8k_shift4

CHE_DIR := $(BUILD)/che
CHE_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_cordic_rot.sv rtl/common/erd_cordic_vec.sv rtl/common/erd_conj_mult.sv $(shell cat rtl/che/files.f) dv/unit/che/tb_che.sv
CHE_MODE_2k := 0
CHE_MODE_8k := 2
CHE_NMAX_2k := 2048
CHE_NMAX_8k := 8192
CHE_SCENARIO_2k := full
CHE_SCENARIO_8k := short
CHE_SHIFT_2k := 3
CHE_SHIFT_8k := 3
CHE_MODE_2k_shift1 := 0
CHE_NMAX_2k_shift1 := 2048
CHE_SCENARIO_2k_shift1 := full
CHE_SHIFT_2k_shift1 := 1
CHE_MODE_2k_shift2 := 0
CHE_NMAX_2k_shift2 := 2048
CHE_SCENARIO_2k_shift2 := full
CHE_SHIFT_2k_shift2 := 2
CHE_MODE_2k_shift4 := 0
CHE_NMAX_2k_shift4 := 2048
CHE_SCENARIO_2k_shift4 := full
CHE_SHIFT_2k_shift4 := 4
CHE_MODE_8k_shift1 := 2
CHE_NMAX_8k_shift1 := 8192
CHE_SCENARIO_8k_shift1 := short
CHE_SHIFT_8k_shift1 := 1
CHE_MODE_8k_shift2 := 2
CHE_NMAX_8k_shift2 := 8192
CHE_SCENARIO_8k_shift2 := short
CHE_SHIFT_8k_shift2 := 2
CHE_MODE_8k_shift4 := 2
CHE_NMAX_8k_shift4 := 8192
CHE_SCENARIO_8k_shift4 := short
CHE_SHIFT_8k_shift4 := 4

$(BUILD)/results/che_unit_%.result: $(CHE_SRC) rtl/che/files.f dv/unit/che/che_model.py
	@mkdir -p $(CHE_DIR)/$* $(@D)
	@rm -f $@ $(CHE_DIR)/$*/che_out.txt $(CHE_DIR)/$*/che_delay.txt
	@( $(PYTHON) dv/unit/che/che_model.py gen $(CHE_DIR)/$*/che_stim.txt $(CHE_DIR)/$*/che_coef.txt \
	    --seed 11 --mode $(CHE_MODE_$*) --scenario $(CHE_SCENARIO_$*) --shift $(CHE_SHIFT_$*) && \
	  $(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_che -GNMAX=$(CHE_NMAX_$*) \
	    -GSP_SHIFT=$(CHE_SHIFT_$*) --Mdir $(CHE_DIR)/$*/obj -o tb_che $(CHE_SRC) && \
	  cd $(CHE_DIR)/$* && ./obj/tb_che $(VL_RUN_FLAGS) $(VL_COV_RUN) ) > $(BUILD)/results/che_unit_$*.log 2>&1 \
	  && $(PYTHON) dv/unit/che/che_model.py check $(CHE_DIR)/$*/che_stim.txt $(CHE_DIR)/$*/che_coef.txt \
	    $(CHE_DIR)/$*/che_out.txt $@ $(CHE_DIR)/$*/che_delay.txt --shift $(CHE_SHIFT_$*) >> $(BUILD)/results/che_unit_$*.log 2>&1 ; \
	  test -s $@ || printf 'FAIL\nbuild or simulation failed\n' > $@
