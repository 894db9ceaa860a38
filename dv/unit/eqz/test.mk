# Equalizer unit test

TESTS += eqz_unit

EQZ_DIR := $(BUILD)/eqz
EQZ_SRC := rtl/common/erd_pkg.sv $(shell cat rtl/eqz/files.f) dv/unit/eqz/tb_eqz.sv

$(BUILD)/results/eqz_unit.result: $(EQZ_SRC) rtl/eqz/files.f dv/unit/eqz/eqz_model.py
	@mkdir -p $(EQZ_DIR) $(@D)
	@rm -f $@ $(EQZ_DIR)/eqz_out.txt
	@( $(PYTHON) dv/unit/eqz/eqz_model.py gen $(EQZ_DIR)/eqz_stim.txt --seed 7 && \
	  $(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) --top-module tb_eqz --Mdir $(EQZ_DIR)/obj -o tb_eqz $(EQZ_SRC) && \
	  cd $(EQZ_DIR) && ./obj/tb_eqz $(VL_RUN_FLAGS) $(VL_COV_RUN) ) > $(BUILD)/results/eqz_unit.log 2>&1 \
	  && $(PYTHON) dv/unit/eqz/eqz_model.py check $(EQZ_DIR)/eqz_stim.txt $(EQZ_DIR)/eqz_out.txt $@ \
	  >> $(BUILD)/results/eqz_unit.log 2>&1 ; \
	  test -s $@ || printf 'FAIL\nbuild or simulation failed\n' > $@
