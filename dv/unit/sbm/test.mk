# Unit tests of erd_sbm in both builds

SBM_UNIT_SOURCES := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_sync.sv \
	$(shell cat rtl/sbm/files.f) dv/unit/sbm/tb_erd_sbm.sv

TESTS += sbm_unit sbm_unit_8k

# $(1) test name, $(2) NMAX, $(3) seed
define sbm_unit_test
$(BUILD)/sbm/$(1)/Vtb_erd_sbm: $(SBM_UNIT_SOURCES) dv/unit/sbm/test.mk
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_SIM_FLAGS) $$(VL_COV_FLAGS) --top-module tb_erd_sbm -GNMAX=$(2) -GSEED=$(3) \
	  -Mdir $$(@D)/obj -o ../Vtb_erd_sbm $(SBM_UNIT_SOURCES) > $$(@D)/build.log 2>&1 \
	  || { rm -f $$@; cat $$(@D)/build.log; }

$(BUILD)/results/$(1).result: $(BUILD)/sbm/$(1)/Vtb_erd_sbm
	@mkdir -p $$(@D)
	@if [ ! -x $$< ]; then \
	  cp $(BUILD)/sbm/$(1)/build.log $$(@D)/$(1).log; \
	  printf 'FAIL\ntestbench did not build\n' > $$@; \
	elif ! $$< $(VL_RUN_FLAGS) $$(VL_COV_RUN) > $$(@D)/$(1).log 2>&1; then \
	  printf 'FAIL\nsimulation stopped with an error\n' > $$@; \
	elif grep -q '^TEST PASSED' $$(@D)/$(1).log && ! grep -q '^ERROR\|%Error' $$(@D)/$(1).log; then \
	  printf 'PASS\n%s\n' "$$$$(grep '^sent' $$(@D)/$(1).log)" > $$@; \
	else \
	  printf 'FAIL\n%s\n' "$$$$(grep -m1 '^ERROR\|%Error' $$(@D)/$(1).log)" > $$@; \
	fi
endef

$(eval $(call sbm_unit_test,sbm_unit,2048,1))
$(eval $(call sbm_unit_test,sbm_unit_8k,8192,2))
