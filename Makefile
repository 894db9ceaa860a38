# Erding-OFDM receiver: lint, elaboration and tests

BUILD ?= build
export TMPDIR := /tmp
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Every recipe line runs under a timing shell, so the CPU seconds of each target
# land in $(BUILD)/cpu.log and dv/cpu_report.py can sum them by stage
SHELL := $(CURDIR)/dv/cpu_shell.sh
.SHELLFLAGS = $(abspath $(BUILD))/cpu.log $@ -c

TOP := erd_top
TOP_F := rtl/erd_top.f
BUILDS := full 2k
NMAX_full := 8192
NMAX_2k := 2048

# C++ build of the simulators. The generated files are joined into a few groups,
# because every compile of a single file parses the same Verilator headers again
# (the 2K top took about 30 % less CPU with six groups than with one file each). The
# code that runs once at start-up is compiled without optimization.
VL_BUILD_JOBS ?= 4
VL_OUTPUT_GROUPS ?= 6
VL_OPT_FAST ?= -O1
VL_OPT_GLOBAL ?= -O1
VL_BUILD_FLAGS = --build-jobs $(VL_BUILD_JOBS) --output-groups $(VL_OUTPUT_GROUPS) -MAKEFLAGS OPT_SLOW=-O0 \
	-MAKEFLAGS OPT_FAST=$(VL_OPT_FAST) -MAKEFLAGS OPT_GLOBAL=$(VL_OPT_GLOBAL) \
	-MAKEFLAGS OBJCACHE=$(CURDIR)/dv/vl_runtime_cache.sh $(VL_ONE_FILE_FLAGS)

# A unit bench compiles as one file, which took the erd_cfg bench from 77 to 42 CPU-seconds,
# because its twenty small files each loaded the precompiled header. The slow code is then
# compiled at VL_OPT_FAST too. The top-level builds keep their groups, so that they compile
# in parallel.
VL_ONE_FILE ?= 1
VL_ONE_FILE_FLAGS = $(if $(filter 1,$(VL_ONE_FILE)),-MAKEFLAGS VM_PARALLEL_BUILDS=0)

# Every simulator build would compile the Verilator runtime again (36 of the 113 CPU-seconds
# of the erd_cfg bench), so the wrapper keeps one copy per set of flags here. The mutant copies of the tree
# inherit the folder of the make that started them.
export VL_RUNTIME_CACHE ?= $(abspath $(BUILD))/vl_runtime

# The top-level simulators take most of the CPU time of a test run. At -O2 a timing
# trial ran about 15 % faster than at -O1 for about 40 % more build time, so those
# builds take VL_OPT_TOP, while the unit benches stay at -O1.
VL_OPT_TOP ?= -O2

# Common simulation flags: assertions on, X and initial state randomized
VL_SIM_FLAGS = --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 $(VL_BUILD_FLAGS)
VL_RUN_FLAGS := +verilator+rand+reset+2

TESTS :=

.PHONY: all lint elab test model clean

all: lint elab test

include cov/coverage.mk
include $(sort $(wildcard dv/*/test.mk dv/unit/*/test.mk))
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

# Tests: every test writes PASS or FAIL into its result file. Make -j starts them in
# list order, so the longest runs, and with them the simulators they need, go first.
TESTS_LONG := big_cold_8k% top_acq_% multi_% big_cold_4k trk_sco_corners top_bandwidth_2k \
	top_auto_guard_% top_scan_% top_slip_%
TESTS_ORDER = $(foreach p,$(TESTS_LONG),$(filter $(p),$(TESTS))) $(filter-out $(TESTS_LONG),$(TESTS))

test: $(foreach t,$(TESTS_ORDER),$(BUILD)/results/$(t).result)
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(TESTS)

# Acceptance: every test that CI leaves out, with the same summary. The rule comes after
# every fragment, because its prerequisites are expanded when make reads it.
.PHONY: accept accept-run
accept:
	@$(MAKE) --no-print-directory -j$(ACCEPT_JOBS) accept-run

accept-run: $(foreach t,$(ACCEPT_TESTS),$(BUILD)/results/$(t).result)
	@for t in $(ACCEPT_TESTS); do printf '%s: %s\n' "$$t" "$$(sed -n 2p $(BUILD)/results/$$t.result)"; done
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(ACCEPT_TESTS)

cov-run: $(foreach t,$(filter $(COV_TESTS),$(TESTS_ORDER)),$(BUILD)/results/$(t).result)

clean:
	rm -rf $(BUILD)
