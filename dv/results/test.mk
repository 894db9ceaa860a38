# Acceptance results that add up across runs

ACCEPT_TABLE := dv/results/accept.tsv
RESULT_TABLE := $(PYTHON) dv/result_table.py

# Sources of each accept test, first match wins. A test's row is current while these paths
# are the same as on the commit it ran on.
ACCEPT_MAKE_SOURCES := Makefile cov/coverage.mk
ACCEPT_SOURCES_CFG := rtl/common rtl/cfg dv/unit/cfg $(ACCEPT_MAKE_SOURCES)
ACCEPT_SOURCES_MULTI := rtl dv/top dv/multi dv/gen dv/tests/cases $(ACCEPT_MAKE_SOURCES)
ACCEPT_SOURCES_TOP := rtl dv/top dv/gen dv/tests/cases dv/unit/big/test.mk $(ACCEPT_MAKE_SOURCES)
ACCEPT_SOURCE_SETS = --sources 'cfg_unit_*=$(ACCEPT_SOURCES_CFG)' --sources 'multi_*=$(ACCEPT_SOURCES_MULTI)' \
	--sources '*=$(ACCEPT_SOURCES_TOP)'

# These targets must not add to the CPU log of the build they read
.PHONY: accept-record accept-summary
accept-record accept-summary: SHELL := /bin/sh
accept-record accept-summary: .SHELLFLAGS := -c

accept-record:
	@$(RESULT_TABLE) record accept --build $(BUILD) --table $(ACCEPT_TABLE) $(if $(PART),--part '$(PART)') \
		$(ACCEPT_SOURCE_SETS) $(ACCEPT_TESTS)

accept-summary:
	@$(RESULT_TABLE) summary accept --table $(ACCEPT_TABLE) --known dv/known_failures.txt \
		$(ACCEPT_SOURCE_SETS) $(ACCEPT_TESTS)
