# erd_cfg unit test against the testbench's register-map model

TESTS += cfg_unit

CFG_UNIT_DIR := $(BUILD)/cfg
CFG_UNIT_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv $(shell cat rtl/cfg/files.f) \
	dv/unit/cfg/tb_erd_cfg.sv

$(BUILD)/results/cfg_unit.result: $(CFG_UNIT_SRC) rtl/cfg/files.f dv/unit/cfg/test.mk
	@mkdir -p $(@D) $(CFG_UNIT_DIR)
	@( $(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_erd_cfg -Mdir $(CFG_UNIT_DIR)/obj \
		-o tb_erd_cfg $(CFG_UNIT_SRC) && \
	  timeout 600 $(CFG_UNIT_DIR)/obj/tb_erd_cfg $(VL_RUN_FLAGS) $(VL_COV_RUN) ) > $(BUILD)/results/cfg_unit.log 2>&1; \
	if grep -q '^RESULT PASS' $(BUILD)/results/cfg_unit.log; then \
	  printf 'PASS\n%s\n' "$$(grep '^commits' $(BUILD)/results/cfg_unit.log)" > $@; \
	else \
	  printf 'FAIL\n%s\n' "$$(grep -m1 'ERROR\|%Error\|RESULT' $(BUILD)/results/cfg_unit.log)" > $@; \
	fi
