# erd_cfg unit test against the testbench's register-map model

CFG_UNIT_DIR := $(BUILD)/cfg
CFG_UNIT_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv $(shell cat rtl/cfg/files.f) \
	dv/unit/cfg/tb_erd_cfg.sv

# Seeds after the fixed one. Each seeds the stimulus and the random initial state. A few run
# in CI, and all of them with make accept.
CFG_SEEDS_CI := 2 9 39
CFG_SEEDS_ACCEPT := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 18 19 20 21 22

$(CFG_UNIT_DIR)/obj/tb_erd_cfg: $(CFG_UNIT_SRC) rtl/cfg/files.f dv/unit/cfg/test.mk
	@mkdir -p $(CFG_UNIT_DIR)
	@$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_erd_cfg -Mdir $(CFG_UNIT_DIR)/obj \
		-o tb_erd_cfg $(CFG_UNIT_SRC) > $(CFG_UNIT_DIR)/build.log 2>&1 || rm -f $@

# $(1) test name, $(2) extra run flags
define cfg_unit_test
$(BUILD)/results/$(1).result: $(CFG_UNIT_DIR)/obj/tb_erd_cfg
	@mkdir -p $$(@D)
	@if [ ! -x $$< ]; then \
	  cp $(CFG_UNIT_DIR)/build.log $$(@D)/$(1).log; \
	  printf 'FAIL\ntestbench did not build\n' > $$@; \
	else \
	  timeout 600 $$< $(VL_RUN_FLAGS) $(2) $$(VL_COV_RUN) > $$(@D)/$(1).log 2>&1; \
	  if grep -q '^RESULT PASS' $$(@D)/$(1).log; then \
	    printf 'PASS\n%s\n' "$$$$(grep '^commits' $$(@D)/$(1).log)" > $$@; \
	  else \
	    printf 'FAIL\n%s\n' "$$$$(grep -m1 'ERROR\|%Error\|RESULT' $$(@D)/$(1).log)" > $$@; \
	  fi; \
	fi
endef

TESTS += cfg_unit $(foreach seed,$(CFG_SEEDS_CI),cfg_unit_seed$(seed))
ACCEPT_TESTS += $(foreach seed,$(CFG_SEEDS_ACCEPT),cfg_unit_seed$(seed))
$(eval $(call cfg_unit_test,cfg_unit,))
$(foreach seed,$(sort $(CFG_SEEDS_CI) $(CFG_SEEDS_ACCEPT)),\
  $(eval $(call cfg_unit_test,cfg_unit_seed$(seed),+SEED=$(seed) +verilator+seed+$(seed))))
