# Top-level runs of the full build in 4K and 8K

# $(1) test, $(2) case, $(3) plusargs
define big_test
TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_full/stamp $(BUILD)/gen/$(2)/stamp $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) full $(2) $(1) '$(VL_RUN_FLAGS)' $(3)
endef

# Cold start to equalized output
$(eval $(call big_test,big_cold_4k,big_cold_4k,+CHECK_CFO=1 +MAX_KCYCLES=3500))
$(eval $(call big_test,big_cold_8k,big_cold_8k,+CHECK_CFO=1 +MAX_KCYCLES=6500))
