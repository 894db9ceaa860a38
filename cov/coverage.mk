# Line and branch coverage of rtl/ over every simulator test

COV_BUILD := build/cov
# Where a make accept run leaves its results and cover data
ACCEPT_BUILD ?= build
COV_MIN := 90
COVERAGE ?= 0

# Test fragments add these to their simulator build and run lines. The run
# plusarg puts each test's data next to its target (results/<test>.dat).
ifeq ($(COVERAGE),1)
VL_COV_FLAGS := --coverage-line cov/coverage.vlt
VL_COV_RUN = +verilator+coverage+file+$(abspath $(basename $@)).dat
else
VL_COV_FLAGS :=
VL_COV_RUN =
endif

# Tests that run no simulator
COV_NO_SIM := gen_genie_awgn gen_genie_impaired

# The timing-acquisition targets repeat one 4K case a hundred times per guard
# for a success rate, and would take most of the run. We leave them out by
# default, and COV_SKIP= brings them back. Each of their blocks of ten trials
# keeps the data of its last trial only, because the trials share one plusarg.
#
# The four-branch bench runs the 2K top four times over, which adds no line of
# its own, and its simulator built with coverage took over half an hour, so it
# is built and run without coverage.
COV_SKIP ?= top_acq_4k_guard% big_acq_4k_guard% multi_mrc_2k
COV_TESTS = $(filter-out $(COV_NO_SIM) $(COV_SKIP),$(TESTS))

# Line coverage slows the full-build simulator by about a tenth, so when the trials
# give no coverage data they run on a full build of their own without it.
ACQ_SIM := $(if $(and $(filter 1,$(COVERAGE)),$(filter top_acq_4k_guard%,$(COV_SKIP))),full_plain,full)
NMAX_full_plain := $(NMAX_full)
$(BUILD)/top/sim_full_plain/stamp: VL_COV_FLAGS :=
COV_DATA_MAP := --map 'top_acq_4k_guard(\d+)=top/acq/g\1_*.dat' \
	--map 'big_acq_4k_guard(\d+)=big/acq/top/acq/g\1_*.dat'

.PHONY: coverage cov-run cov-report

# Every run starts from fresh results and data, while the simulator builds
# under $(COV_BUILD) are reused when their sources have not changed.
coverage:
	rm -rf $(COV_BUILD)/results $(COV_BUILD)/top/coverage $(COV_BUILD)/top/acq \
		$(COV_BUILD)/big/acq $(COV_BUILD)/merged.dat $(COV_BUILD)/merged_all.dat \
		$(COV_BUILD)/merged.info $(COV_BUILD)/summary.txt $(COV_BUILD)/annotate
	-$(MAKE) -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(shell nproc)) \
		BUILD=$(COV_BUILD) COVERAGE=1 cov-run
	$(MAKE) --no-print-directory cov-report

# The report alone, over the data of a test run made with BUILD=$(COV_BUILD)
# COVERAGE=1. CI takes its coverage that way, so the tests run only once.
cov-report:
	$(PYTHON) cov/cov_report.py --build $(COV_BUILD) --min $(COV_MIN) \
		--exclusions cov/exclusions.txt --known dv/known_failures.txt \
		$(COV_DATA_MAP) --skipped $(filter $(COV_SKIP),$(TESTS)) --tests $(COV_TESTS) \
		--accept-build $(ACCEPT_BUILD) --accept $(ACCEPT_TESTS)
