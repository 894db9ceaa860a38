# Top-level runs of the full build in 4K and 8K

# $(1) test, $(2) case, $(3) plusargs
define big_test
TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/top/sim_full/stamp $(BUILD)/gen/$(2)/stamp $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) full $(2) $(1) '$(VL_RUN_FLAGS)' $(3)
endef

# Cold start to equalized output. The 40-symbol 8K case runs in make accept, and CI runs a
# shorter stream of the same case.
$(eval $(call big_test,big_cold_4k,big_cold_4k,+CHECK_CFO=1 +MAX_KCYCLES=4400))
$(eval $(call accept_test,big_cold_8k,full,big_cold_8k,+CHECK_CFO=1 +MAX_KCYCLES=9600))
$(eval $(call gen_variant,big_cold_8k_ci,big_cold_8k,--set symbols=48))
$(eval $(call big_test,big_cold_8k_ci,big_cold_8k_ci,+CHECK_CFO=1 +MIN_SYMBOLS=4 +MAX_KCYCLES=8200))
