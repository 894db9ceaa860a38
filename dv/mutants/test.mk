# Mutation run over the deliberate faults in dv/mutants/mutants.tsv, outside TESTS

MUTANT_JOBS ?= 8
MUTANT_TIMEOUT ?= 1200

.PHONY: mutants
mutants:
	@mkdir -p $(BUILD)/mutants
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) VERILATOR=$(VERILATOR) \
		PYTHON=$(PYTHON) dv/mutants/run.sh dv/mutants/mutants.tsv dv/mutants/waivers.txt \
		$(BUILD)/mutants
