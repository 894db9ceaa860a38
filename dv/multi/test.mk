# Four-branch bench: erd_top on one transmission through four channels, combined by CSI

MULTI_TB_SOURCES := dv/top/erd_tb_if.sv dv/top/erd_tb_pkg.sv dv/multi/erd_multi_pkg.sv \
	dv/multi/erd_multi_checks.sv dv/multi/erd_multi_top.sv
MULTI_TB_FLAGS := --timescale 1ps/1ps --top-module erd_multi_top
MULTI_RUN := dv/multi/run_multi.sh
MULTI_CASES := dv/multi/cases

# The 2K build only, without coverage. A failed build leaves "failed" in the stamp, so the
# tests report FAIL.
$(BUILD)/multi/sim/stamp: $(shell cat $(TOP_F)) $(TOP_F) $(MULTI_TB_SOURCES) $(wildcard dv/top/*.svh)
	@mkdir -p $(@D)
	@if $(VERILATOR) $(VL_SIM_FLAGS) $(MULTI_TB_FLAGS) -GNMAX=$(NMAX_2k) -f $(TOP_F) \
	    $(MULTI_TB_SOURCES) -Mdir $(@D)/obj -o erd_multi > $(@D)/build.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

$(BUILD)/multi/sim/stamp: VL_OPT_FAST = $(VL_OPT_TOP)
$(BUILD)/multi/sim/stamp: VL_OPT_GLOBAL = $(VL_OPT_TOP)
$(BUILD)/multi/sim/stamp: VL_ONE_FILE = 0

$(BUILD)/multi/gen/%/stamp: $(GEN_CASES)/%.json $(GEN_SOURCES) dv/multi/gen_multi.py
	@mkdir -p $(@D)
	@if $(PYTHON) dv/multi/gen_multi.py $< -o $(@D) > $(@D)/gen.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

# Cases with a second channel for the scan; the carrier map is the common one
$(BUILD)/multi/gen/%/stamp: $(MULTI_CASES)/%.json $(GEN_SOURCES) dv/multi/gen_multi.py
	@mkdir -p $(@D)
	@if $(PYTHON) dv/multi/gen_multi.py $< -o $(@D) --maps $(GEN_CASES) > $(@D)/gen.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

# $(1) test, $(2) case, $(3) plusargs, for make accept. The four-branch simulator build
# alone took about 20 CPU-minutes, so no four-branch case runs in CI.
define multi_test
ACCEPT_TESTS += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/multi/sim/stamp $(BUILD)/multi/gen/$(2)/stamp $(MULTI_RUN)
	@$(MULTI_RUN) $(BUILD) $(2) $(1) '$(VL_RUN_FLAGS)' $(3)
endef

# Maximum-ratio combining of four Rayleigh branches
$(eval $(call multi_test,multi_mrc_2k,multi_mrc_2k,+MIN_SYMBOLS=10 +MRC_GAIN_DB=6.0 +MER_MARGIN=1.0 +MAX_KCYCLES=2400))

# Background scan on branch 1: a run without and a run with the scan, beats of the others
# compared. Both cases run in make accept: the 76-symbol case, in which the restore completes
# even if the scanned channel takes the whole 32 periods to lock, and the 80-symbol case.
MULTI_SCAN_RUN := +SCAN_BRANCH=1 +SCAN_SLOT=1 +PARK_AFTER=2 +SCAN_LOCK_PERIODS=32 \
	+SCAN_HOLD_PERIODS=3 +RETUNE_RISE=3000 +RETUNE_FALL=200 +MIN_SCAN_SYMBOLS=4 +MRC_GAIN_DB=6.0 \
	+MER_MARGIN=1.0

# $(1) test, $(2) case, $(3) list to join, $(4) plusargs
define multi_scan_test
$(3) += $(1)
$(BUILD)/results/$(1).result: $(BUILD)/multi/sim/stamp $(BUILD)/multi/gen/$(2)/stamp \
    dv/multi/run_scan.sh dv/multi/compare_beats.py
	@dv/multi/run_scan.sh $(BUILD) $(2) $(1) '$(VL_RUN_FLAGS)' $(MULTI_SCAN_RUN) $(4)
endef
$(eval $(call multi_scan_test,multi_scan_short_2k,multi_scan_short_2k,ACCEPT_TESTS,+MIN_SYMBOLS=8 +MAX_KCYCLES=3600))
$(eval $(call multi_scan_test,multi_scan_2k,multi_scan_2k,ACCEPT_TESTS,+MIN_SYMBOLS=10 +MAX_KCYCLES=3800))
