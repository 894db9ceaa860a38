# Unit tests of erd_out in both builds

OUT_UNIT_SOURCES := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv \
	$(shell cat rtl/out/files.f) dv/unit/out/tb_erd_out.sv

TESTS += out_unit out_unit_2k out_unit_purge_race

# $(1) test name, $(2) NMAX, $(3) seed, $(4) further parameters
define out_unit_test
$(BUILD)/out/$(1)/Vtb_erd_out: $(OUT_UNIT_SOURCES) dv/unit/out/test.mk
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_SIM_FLAGS) $$(VL_COV_FLAGS) --top-module tb_erd_out -GNMAX=$(2) -GSEED=$(3) $(4) \
	  -Mdir $$(@D)/obj -o ../Vtb_erd_out $(OUT_UNIT_SOURCES) > $$(@D)/build.log 2>&1 \
	  || { rm -f $$@; cat $$(@D)/build.log; }

$(BUILD)/results/$(1).result: $(BUILD)/out/$(1)/Vtb_erd_out
	@mkdir -p $$(@D)
	@if [ ! -x $$< ]; then \
	  cp $(BUILD)/out/$(1)/build.log $$(@D)/$(1).log; \
	  printf 'FAIL\ntestbench did not build\n' > $$@; \
	elif ! $$< $(VL_RUN_FLAGS) $$(VL_COV_RUN) > $$(@D)/$(1).log 2>&1; then \
	  printf 'FAIL\nsimulation stopped with an error\n' > $$@; \
	elif grep -q '^TEST PASSED' $$(@D)/$(1).log && ! grep -q '^ERROR\|%Error' $$(@D)/$(1).log; then \
	  printf 'PASS\n%s\n' "$$$$(grep '^sent' $$(@D)/$(1).log)" > $$@; \
	else \
	  printf 'FAIL\n%s\n' "$$$$(grep -m1 '^ERROR\|%Error' $$(@D)/$(1).log)" > $$@; \
	fi
endef

$(eval $(call out_unit_test,out_unit,8192,1))
$(eval $(call out_unit_test,out_unit_2k,2048,2))
$(eval $(call out_unit_test,out_unit_purge_race,2048,3,-GPURGE_RACE=1))
