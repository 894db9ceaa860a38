# Place and route of the 2K-maximum build, unit by unit
PNR_WORK ?= /tmp/erd_pnr
PNR_NMAX := 2048

# Laid-out units, smallest first
PNR_UNITS ?= erd_out erd_eqz erd_cfg erd_rsmp
PNR_ALL_UNITS := erd_cfg erd_rsmp erd_cpc erd_acq erd_fft erd_plt erd_trk erd_che erd_sbm \
	erd_eqz erd_out

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK)/flow ERD_NMAX=$(PNR_NMAX) ERD_UNIT=$*
pnr_dir = $(PNR_WORK)/flow/$(1)/asap7/$(2)_$(PNR_NMAX)/base

.PHONY: pnr pnr-size

pnr: synth-check $(foreach u,$(PNR_UNITS),$(PNR_WORK)/$(u).sta)
	$(PYTHON) syn/pnr_summary.py --work $(PNR_WORK) --nmax $(PNR_NMAX) \
		--out $(PNR_WORK)/summary.txt $(PNR_UNITS)

# The flow stops after its final report, because the fake macros have no GDS
$(PNR_WORK)/%.sta: $(shell cat $(TOP_F)) syn/config.mk syn/constraint.sdc syn/pnr_sta.tcl
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) $(call pnr_dir,logs,$*)/6_report.log
	rm -f $@
	ERD_PNR_OUT=$@ $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=erd_pnr_sta

# Cell count of every unit after synthesis, to choose what fits
pnr-size: $(foreach u,$(PNR_ALL_UNITS),$(PNR_WORK)/$(u).size)
	@cat $^

$(PNR_WORK)/%.size: $(shell cat $(TOP_F)) syn/config.mk
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) synth
	$(PYTHON) syn/pnr_summary.py --work $(PNR_WORK) --nmax $(PNR_NMAX) --size $* > $@

# Gate-level reset check of one unit's synthesized netlist in Icarus
GATE_UNIT := erd_out
GATE_DIR := $(PNR_WORK)/gate
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_NETLIST := $(call pnr_dir,results,$(GATE_UNIT))/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate

gate: $(PNR_WORK)/$(GATE_UNIT).size dv/gate/$(GATE_UNIT)_gate_tb.sv $(wildcard syn/models/*.sv)
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -s $(GATE_UNIT)_gate_tb -o $(GATE_DIR)/$(GATE_UNIT).vvp rtl/common/erd_pkg.sv \
		$(wildcard syn/models/*.sv) $(GATE_CELLS) $(GATE_NETLIST) dv/gate/$(GATE_UNIT)_gate_tb.sv \
		> $(GATE_DIR)/$(GATE_UNIT).build.log 2>&1
	$(VVP) -n $(GATE_DIR)/$(GATE_UNIT).vvp > $(GATE_DIR)/$(GATE_UNIT).log 2>&1
	@tail -3 $(GATE_DIR)/$(GATE_UNIT).log
	@grep -q '^PASS' $(GATE_DIR)/$(GATE_UNIT).log

# The same check with register access and power-up on the full-build netlist
# of make synth, which must exist already
GATE_TOP_NETLIST := $(SYN_WORK)/flow/results/asap7/erd_top_$(SYN_NMAX)/base/1_2_yosys.v

.PHONY: gate-top

gate-top: dv/gate/erd_top_gate_tb.sv $(wildcard syn/models/*.sv)
	@test -f $(GATE_TOP_NETLIST) || { echo "gate-top: run make synth first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(IVERILOG) -g2012 -s erd_top_gate_tb -o $(GATE_DIR)/erd_top.vvp rtl/common/erd_pkg.sv \
		$(wildcard syn/models/*.sv) $(GATE_CELLS) $(GATE_TOP_NETLIST) dv/gate/erd_top_gate_tb.sv \
		> $(GATE_DIR)/erd_top.build.log 2>&1
	$(VVP) -n $(GATE_DIR)/erd_top.vvp > $(GATE_DIR)/erd_top.log 2>&1
	@tail -3 $(GATE_DIR)/erd_top.log
	@grep -q '^PASS' $(GATE_DIR)/erd_top.log
