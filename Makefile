# Erding-OFDM receiver: lint, elaboration and tests

BUILD ?= build
export TMPDIR := /tmp
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOP := erd_top
TOP_F := rtl/erd_top.f
BUILDS := full 2k
NMAX_full := 8192
NMAX_2k := 2048

# Common simulation flags: assertions on, X and initial state randomized
VL_SIM_FLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs 4 \
	-CFLAGS -O1
VL_RUN_FLAGS := +verilator+rand+reset+2

TESTS :=

.PHONY: all lint elab test model clean

all: lint elab test

include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
include cov/coverage.mk
include formal/formal.mk
include syn/synth.mk
include syn/pnr.mk

# Lint: Verilator -Wall and slang on both builds
lint: $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).ok)

$(BUILD)/lint/%.ok: $(shell cat $(TOP_F)) $(TOP_F) rtl/lint_waivers.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f $(TOP_F) --top-module $(TOP) -GNMAX=$(NMAX_$*)
	$(SLANG) -q -f $(TOP_F) --top $(TOP) -G NMAX=$(NMAX_$*)
	@touch $@

# Elaboration: Yosys reads the whole design and checks its netlist
elab: $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok)

$(BUILD)/elab/%.ok: $(shell cat $(TOP_F)) $(TOP_F) syn/elab.tcl
	@mkdir -p $(@D)
	NMAX=$(NMAX_$*) TOP_F=$(TOP_F) $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl
	@touch $@

# Tests: every test writes PASS or FAIL into its result file
test: $(foreach t,$(TESTS),$(BUILD)/results/$(t).result)
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(TESTS)

clean:
	rm -rf $(BUILD)
