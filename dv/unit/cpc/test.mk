# erd_cpc against the NumPy model of the cyclic-prefix estimator, 2K at every guard

CPC_DIR := dv/unit/cpc
CPC_OUT := $(BUILD)/cpc
CPC_BIN := $(CPC_OUT)/obj/Vtb_erd_cpc
CPC_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_cordic_vec.sv \
	$(shell cat rtl/cpc/files.f) $(CPC_DIR)/tb_erd_cpc.sv
CPC_TESTS := cpc_2k_g32 cpc_2k_g16 cpc_2k_g8 cpc_2k_g4
TESTS += $(CPC_TESTS)

# A failed build leaves no binary, and every test then reports FAIL
$(CPC_OUT)/build.stamp: $(CPC_SRC) rtl/cpc/files.f $(CPC_DIR)/test.mk
	@mkdir -p $(CPC_OUT)
	@rm -f $(CPC_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(CPC_OUT)/obj --top-module tb_erd_cpc \
		-o Vtb_erd_cpc $(CPC_SRC) > $(CPC_OUT)/build.log 2>&1
	@touch $@

$(BUILD)/results/cpc_2k_g32.result: CPC_CASE := --guard 0 --seed 11 --offset 700 --cfo 0.31
$(BUILD)/results/cpc_2k_g16.result: CPC_CASE := --guard 1 --seed 12 --offset 1500 --cfo -0.42
$(BUILD)/results/cpc_2k_g8.result: CPC_CASE := --guard 2 --seed 13 --offset 2100 --cfo 0.07
$(BUILD)/results/cpc_2k_g4.result: CPC_CASE := --guard 3 --seed 14 --offset 37 --cfo -0.18

$(addprefix $(BUILD)/results/,$(addsuffix .result,$(CPC_TESTS))): $(BUILD)/results/%.result: \
		$(CPC_OUT)/build.stamp $(CPC_DIR)/cpc_model.py
	@mkdir -p $(BUILD)/results $(CPC_OUT)/$*
	@rm -f $@
	@{ $(PYTHON) $(CPC_DIR)/cpc_model.py gen $(CPC_CASE) --stim $(CPC_OUT)/$*/stim.txt \
		--truth $(CPC_OUT)/$*/truth.txt && \
	  test -x $(CPC_BIN) && \
	  $(CPC_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +stim=$(CPC_OUT)/$*/stim.txt +out=$(CPC_OUT)/$*/out.txt \
		+guard=$(word 2,$(CPC_CASE)) > $(CPC_OUT)/$*/sim.log 2>&1 ; \
	  cat $(CPC_OUT)/$*/sim.log ; \
	  $(PYTHON) $(CPC_DIR)/cpc_model.py check $(CPC_CASE) --stim $(CPC_OUT)/$*/stim.txt \
		--truth $(CPC_OUT)/$*/truth.txt --result $(CPC_OUT)/$*/out.txt \
		--log $(CPC_OUT)/$*/sim.log --verdict $@ ; } > $(BUILD)/results/$*.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build or stimulus failed)\n' > $@
	@head -n 1 $@ | sed 's/^/$*: /'
