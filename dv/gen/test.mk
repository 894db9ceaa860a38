# Generator and genie receiver self-tests, and the case generation rule

GEN_CASES := dv/tests/cases
GEN_SOURCES := dv/gen/erd_gen.py dv/gen/genie.py $(GEN_CASES)/carrier_map.json

TESTS += gen_genie_awgn gen_genie_impaired

# A case folder is complete when its stamp reads "ok"; a failed run leaves "failed"
# in the stamp so that the tests that use it report FAIL instead of stopping make.
$(BUILD)/gen/%/stamp: $(GEN_CASES)/%.json $(GEN_SOURCES)
	@mkdir -p $(@D)
	@if $(PYTHON) dv/gen/erd_gen.py $< -o $(@D) > $(@D)/gen.log 2>&1; \
	then echo ok > $@; else echo failed > $@; fi

define gen_selftest
$(BUILD)/results/$(1).result: $(BUILD)/gen/$(2)/stamp
	@mkdir -p $$(@D)
	@if [ "$$$$(cat $$<)" != ok ]; then \
	  cp $$(<D)/gen.log $$(@D)/$(1).log; printf 'FAIL generation failed\ngeneration failed\n' > $$@; \
	elif ! $(PYTHON) dv/gen/genie.py $$(<D) --check 0.5 --result $$@ > $$(@D)/$(1).log 2>&1; then \
	  printf 'FAIL genie crashed\ngenie crashed\n' > $$@; fi
endef

$(eval $(call gen_selftest,gen_genie_awgn,gen_awgn25_2k))
$(eval $(call gen_selftest,gen_genie_impaired,gen_impaired_2k))
