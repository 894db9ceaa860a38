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

# A test name is the build size, then an optional pilot shift (3 when absent)
che_size = $(word 1,$(subst _shift, ,$(1)))
che_shift = $(or $(word 2,$(subst _shift, ,$(1))),3)

# One simulator per build size, and the shift is a plusarg. A failed build leaves no
# simulator, so its tests report FAIL.
$(CHE_DIR)/%/build.stamp: $(CHE_SRC) rtl/che/files.f dv/unit/che/test.mk
	@mkdir -p $(@D)
	@rm -f $(@D)/obj/tb_che
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_che -GNMAX=$(CHE_NMAX_$*) \
		--Mdir $(@D)/obj -o tb_che $(CHE_SRC) > $(@D)/build.log 2>&1
	@touch $@

$(foreach test,$(filter che_unit_%,$(TESTS)),\
  $(eval $(BUILD)/results/$(test).result: $(CHE_DIR)/$(call che_size,$(test:che_unit_%=%))/build.stamp))

$(BUILD)/results/che_unit_%.result: dv/unit/che/che_model.py
	@mkdir -p $(CHE_DIR)/$* $(@D)
	@rm -f $@ $(CHE_DIR)/$*/che_out.txt $(CHE_DIR)/$*/che_delay.txt
	@( cat $(CHE_DIR)/$(call che_size,$*)/build.log && \
	  $(PYTHON) dv/unit/che/che_model.py gen $(CHE_DIR)/$*/che_stim.txt $(CHE_DIR)/$*/che_coef.txt \
	    --seed 11 --mode $(CHE_MODE_$(call che_size,$*)) --scenario $(CHE_SCENARIO_$(call che_size,$*)) --shift $(call che_shift,$*) && \
	  cd $(CHE_DIR)/$* && $(abspath $(CHE_DIR))/$(call che_size,$*)/obj/tb_che $(VL_RUN_FLAGS) $(VL_COV_RUN) \
	    +SP_SHIFT=$(call che_shift,$*) ) > $(BUILD)/results/che_unit_$*.log 2>&1 \
	  && $(PYTHON) dv/unit/che/che_model.py check $(CHE_DIR)/$*/che_stim.txt $(CHE_DIR)/$*/che_coef.txt \
	    $(CHE_DIR)/$*/che_out.txt $@ $(CHE_DIR)/$*/che_delay.txt --shift $(call che_shift,$*) >> $(BUILD)/results/che_unit_$*.log 2>&1 ; \
	  test -s $@ || printf 'FAIL\nbuild or simulation failed\n' > $@
