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
COV_NO_SIM := gen_genie_awgn gen_genie_impaired plt_margins

# The timing-acquisition targets give no data. Their trials on the acquisition assembly
# run on a build without line coverage, and those on the full top (accept) write one data
# file per trial next to its case, which the report does not read.
#
# The four-branch bench runs the 2K top four times over, which adds no line of
# its own, and its simulator built with coverage took over half an hour, so it
# is built and run without coverage.
COV_SKIP ?= top_acq_4k_guard% acc_acq_4k_guard% multi_%
COV_TESTS = $(filter-out $(COV_NO_SIM) $(COV_SKIP),$(TESTS))
COV_DATA_MAP :=

.PHONY: coverage cov-run cov-report accept-cov-report

# Every run starts from fresh results and data, while the simulator builds
# under $(COV_BUILD) are reused when their sources have not changed.
coverage:
	rm -rf $(COV_BUILD)/results $(COV_BUILD)/top/coverage $(COV_BUILD)/top/acq \
		$(COV_BUILD)/merged.dat $(COV_BUILD)/merged_all.dat \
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

# The coverage of a make accept run made with COVERAGE=1 in ACCEPT_BUILD, on its own. The
# accept set is not meant to reach every line or bin, so the report gives its figures and
# fails only on a failed test, missing data or a broken exclusion.
accept-cov-report:
	$(PYTHON) cov/cov_report.py --build $(ACCEPT_BUILD) --figures-only \
		--exclusions cov/exclusions.txt --known dv/known_failures.txt $(COV_DATA_MAP) \
		--skipped $(filter $(COV_SKIP),$(ACCEPT_TESTS)) \
		--tests $(filter-out $(COV_NO_SIM) $(COV_SKIP),$(ACCEPT_TESTS))
