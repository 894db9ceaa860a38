# Full-build synthesis with the OpenROAD flow and slow-corner timing
SYN_WORK ?= /tmp/erd_syn
SYN_NMAX := 8192
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK)/flow ERD_NMAX=$(SYN_NMAX)
SYN_REPORTS = $(SYN_WORK)/flow/reports/asap7/erd_top_$(SYN_NMAX)/base

SYN_CHECK_SRC := rtl/common/erd_ram_sp.sv rtl/common/erd_ram_1r1w.sv \
	$(wildcard syn/models/*.sv) $(wildcard syn/check/*.sv)

.PHONY: synth synth-check

# Macro tiling of the RAM wrappers against plain arrays
synth-check: $(SYN_CHECK_SRC)
	@mkdir -p $(SYN_WORK)/check
	$(VERILATOR) $(VL_SIM_FLAGS) -DERD_MACROS --top-module tb_erd_ram_macros \
		--Mdir $(SYN_WORK)/check/obj $(SYN_CHECK_SRC) > $(SYN_WORK)/check/build.log 2>&1
	$(SYN_WORK)/check/obj/Vtb_erd_ram_macros $(VL_RUN_FLAGS) > $(SYN_WORK)/check/run.log 2>&1
	@grep -q '^PASS' $(SYN_WORK)/check/run.log || { tail -25 $(SYN_WORK)/check/run.log; exit 1; }

synth: synth-check
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYN_FLOW) synth
	rm -f $(SYN_WORK)/sta_summary.txt
	ERD_SYN_OUT=$(SYN_WORK) $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=erd_sta
	$(PYTHON) syn/summary.py --stat $(SYN_REPORTS)/synth_stat.txt --sta $(SYN_WORK)/sta_summary.txt \
		--check $(SYN_WORK)/check/run.log --lef-dir $(FLOW_HOME)/platforms/asap7/lef \
		--nmax $(SYN_NMAX) --out $(SYN_WORK)/summary.txt
