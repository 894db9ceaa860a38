# erd_trk testbench: fits, SCO estimate, loops and window drift against a floating-point model

TRKV_DIR := dv/trk
TRKV_OUT := $(BUILD)/trkv
TRKV_BIN := $(TRKV_OUT)/obj/Verd_trk_tb
TRKV_UNIT := $(shell cat rtl/trk/files.f)
TRKV_COMMON := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_ram_1r1w.sv \
	rtl/common/erd_cordic_vec.sv rtl/common/erd_cordic_rot.sv rtl/common/erd_conj_mult.sv $(wildcard rtl/common/erd_recip.sv)
TRKV_RTL := $(filter-out $(TRKV_UNIT),$(TRKV_COMMON)) $(TRKV_UNIT)
TRKV_TB := $(TRKV_DIR)/erd_trk_tb_if.sv $(TRKV_DIR)/erd_trk_tb_pkg.sv $(TRKV_DIR)/erd_trk_tb.sv
TRKV_SCO_DIR := $(TRKV_OUT)/sco_closed
TRKV_SCO_CASES := jakes_p50 jakes_m50 jakes_p200 jakes_m200 awgn_m200
TRKV_TESTS := trk_fit trk_wrap trk_sco_corners trk_sco_switch trk_loops trk_clear_freeze trk_forget trk_bounds trk_drift
TESTS += $(TRKV_TESTS)

# Fixed seeds, so a failure reproduces
TRKV_SEED_trk_fit := 11
TRKV_SEED_trk_wrap := 12
TRKV_SEED_trk_sco_corners := 13
TRKV_SEED_trk_sco_switch := 18
TRKV_SEED_trk_loops := 14
TRKV_SEED_trk_clear_freeze := 15
TRKV_SEED_trk_forget := 19
TRKV_SEED_trk_bounds := 16
TRKV_SEED_trk_drift := 17

# The tests run about ten times as long as the build, so the bench takes the optimization of
# the top-level builds (trk_sco_switch went from 156 to 116 CPU-seconds for 28 more in the build)
$(TRKV_OUT)/build.stamp: VL_OPT_FAST = $(VL_OPT_TOP)

# A failed build leaves no binary, and every test then reports FAIL
$(TRKV_OUT)/build.stamp: $(TRKV_RTL) $(TRKV_TB) rtl/trk/files.f $(TRKV_DIR)/test.mk
	@mkdir -p $(TRKV_OUT)
	@rm -f $(TRKV_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --timescale 1ns/1ps -Mdir $(TRKV_OUT)/obj --top-module erd_trk_tb \
		-o Verd_trk_tb $(TRKV_RTL) $(TRKV_TB) > $(TRKV_OUT)/build.log 2>&1
	@touch $@

define TRKV_TEST_RULE
$$(BUILD)/results/$(1).result: $$(TRKV_OUT)/build.stamp
	@mkdir -p $$(BUILD)/results
	@rm -f $$@
	@{ test -x $$(TRKV_BIN) && $$(TRKV_BIN) $$(VL_RUN_FLAGS) $$(VL_COV_RUN) +test=$(1) \
		+seed=$$(TRKV_SEED_$(1)) +result=$$@ ; } > $$(BUILD)/results/$(1).log 2>&1 || true
	@test -s $$@ || printf 'FAIL\nno verdict (build failed or simulation crashed)\n' > $$@
	@if grep -q '%Error' $$(BUILD)/results/$(1).log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $$@; fi
	@head -n 1 $$@ | sed 's/^/$(1): /'
endef

$(foreach t,$(TRKV_TESTS),$(eval $(call TRKV_TEST_RULE,$(t))))

# Closed-loop SCO test on the pilots of the SCO model's channel draws. The simulation drives and
# logs; the verdict comes from the model's check of the log. trk_sco_closed runs two draws in
# CI, trkv-sco-closed all eight draws of every case, one simulation per case.
TESTS += trk_sco_closed

$(TRKV_SCO_DIR)/stamp: $(TRKV_DIR)/sco_closed.py dv/gen/sco_loop_model.py dv/gen/erd_gen.py
	@mkdir -p $(@D)
	@if $(PYTHON) $(TRKV_DIR)/sco_closed.py export --out $(@D) > $(@D)/export.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

# $(1) result name, $(2) run list, $(3) runs in the list
define TRKV_SCO_RULE
$$(BUILD)/results/$(1).result: $$(TRKV_OUT)/build.stamp $$(TRKV_SCO_DIR)/stamp $$(TRKV_DIR)/sco_closed.py
	@mkdir -p $$(BUILD)/results
	@rm -f $$@ $$(BUILD)/results/$(1).sim.result
	@if [ "$$$$(cat $$(TRKV_SCO_DIR)/stamp)" != ok ]; then printf 'FAIL\ndraw export failed\n' > $$@; else \
	  { test -x $$(TRKV_BIN) && $$(TRKV_BIN) $$(VL_RUN_FLAGS) $$(VL_COV_RUN) +test=trk_sco_closed +seed=19 \
	    +sco_list=$$(TRKV_SCO_DIR)/$(2).list +sco_log=$$(BUILD)/results/$(1).sim.txt \
	    +result=$$(BUILD)/results/$(1).sim.result ; } > $$(BUILD)/results/$(1).log 2>&1 || true; \
	  if [ "$$$$(head -n 1 $$(BUILD)/results/$(1).sim.result 2>/dev/null)" != PASS ] || \
	    grep -q '%Error' $$(BUILD)/results/$(1).log; then \
	    printf 'FAIL\nsimulation did not complete\n' > $$@; \
	  elif ! $(PYTHON) $$(TRKV_DIR)/sco_closed.py check $$(BUILD)/results/$(1).sim.txt --draws $$(TRKV_SCO_DIR) \
	    --runs $(3) --result $$@ >> $$(BUILD)/results/$(1).log 2>&1; then \
	    printf 'FAIL\nmodel check crashed\n' > $$@; fi; fi
	@test -s $$@ || printf 'FAIL\nno verdict\n' > $$@
	@head -n 1 $$@ | sed 's/^/$(1): /'
endef

$(eval $(call TRKV_SCO_RULE,trk_sco_closed,ci,2))
$(foreach c,$(TRKV_SCO_CASES),$(eval $(call TRKV_SCO_RULE,trk_sco_closed_$(c),$(c),8)))

.PHONY: trkv-sco-selftest
trkv-sco-selftest: $(TRKV_SCO_DIR)/stamp
	@$(PYTHON) $(TRKV_DIR)/sco_closed.py selftest --draws $(TRKV_SCO_DIR)

.PHONY: trkv-sco-closed
trkv-sco-closed: $(foreach c,$(TRKV_SCO_CASES),$(BUILD)/results/trk_sco_closed_$(c).result)
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(foreach c,$(TRKV_SCO_CASES),trk_sco_closed_$(c))

.PHONY: trkv-test
trkv-test: $(foreach t,$(TRKV_TESTS),$(BUILD)/results/$(t).result)
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(TRKV_TESTS)

# Deliberate model faults against the design: every run must FAIL, which shows
# that the checks of that test catch the fault. Not part of TESTS.
# Entries: fault number, test, seed, SCO corner (-1 for all)
TRKV_FAULTS := 1:trk_loops:14:-1 2:trk_wrap:12:-1 3:trk_loops:14:-1 4:trk_loops:14:-1 \
	5:trk_drift:17:-1 6:trk_loops:14:-1 7:trk_wrap:12:-1 9:trk_drift:17:-1 \
	10:trk_sco_switch:18:-1 11:trk_sco_corners:13:-1 12:trk_sco_corners:13:2

.PHONY: trkv-faults
trkv-faults: $(TRKV_OUT)/build.stamp
	@mkdir -p $(TRKV_OUT)/faults
	@for f in $(TRKV_FAULTS); do \
	  n=$$(echo $$f | cut -d: -f1); t=$$(echo $$f | cut -d: -f2); \
	  seed=$$(echo $$f | cut -d: -f3); corner=$$(echo $$f | cut -d: -f4); \
	  $(TRKV_BIN) +test=$$t +seed=$$seed +corner=$$corner +model_fault=$$n +max_print=5 \
	    +result=$(TRKV_OUT)/faults/$$n.result > $(TRKV_OUT)/faults/$$n.log 2>&1; \
	  if [ "$$(head -n 1 $(TRKV_OUT)/faults/$$n.result 2>/dev/null)" = FAIL ]; then \
	    echo "model fault $$n caught by $$t: $$(sed -n 2p $(TRKV_OUT)/faults/$$n.result)"; \
	  else echo "model fault $$n NOT caught by $$t"; fi; \
	done
