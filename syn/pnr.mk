# Place and route of the 2K-maximum build, unit by unit
PNR_WORK ?= /tmp/erd_pnr
PNR_NMAX := 2048

# Flow units, one per distinct piece, from the generated table. Equal
# instances (the three multiplying FFT lanes, the two pilot pairs and the two
# tracking loops) share one layout.
include syn/pnr_pieces.mk
PNR_UNITS ?= $(PNR_TABLE_UNITS)

# Every piece of the 2K-maximum build, by instance path below erd_top, as make
# pnr-size chooses them
PNR_PIECES := erd_top \
	u_acq u_acq.u_corr u_acq.u_corr.u_cpc u_acq.u_corr.u_cpc.g_track[0].u_track \
	u_acq.u_corr.u_cpc.u_cordic u_acq.u_corr.u_cpc.u_detect u_acq.u_corr.u_cpc.u_lowpass \
	u_acq.u_corr.u_cpc.u_peak u_acq.u_corr.u_cpc.u_sum u_acq.u_scan u_acq.u_seq \
	u_cfg u_eqz \
	u_est.u_che u_est.u_che.u_delay u_est.u_che.u_fir u_est.u_che.u_fir.u_ramp u_est.u_che.u_time \
	u_est.u_plt u_est.u_plt.u_cordic u_est.u_plt.u_cpe u_est.u_plt.u_cpe.u_band \
	u_est.u_plt.u_cpe.u_rot u_est.u_plt.u_int u_est.u_plt.u_phase u_est.u_plt.u_seed \
	u_est.u_plt.u_walk \
	u_est.u_trk u_est.u_trk.u_cfo_loop u_est.u_trk.u_fit u_est.u_trk.u_pilot \
	u_est.u_trk.u_pilot.g_pair[0].u_pair u_est.u_trk.u_pilot.g_pair[0].u_pair.u_conj \
	u_est.u_trk.u_pilot.g_pair[0].u_pair.u_cordic \
	u_est.u_trk.u_pilot.g_pair[1].u_pair u_est.u_trk.u_pilot.g_pair[1].u_pair.u_conj \
	u_est.u_trk.u_pilot.g_pair[1].u_pair.u_cordic \
	u_est.u_trk.u_sco u_est.u_trk.u_sco.u_hist u_est.u_trk.u_sco.u_mac u_est.u_trk.u_sco.u_recip \
	u_est.u_trk.u_sco.u_rot u_est.u_trk.u_sco.u_sum u_est.u_trk.u_sco.u_vec u_est.u_trk.u_sco_loop \
	u_fft u_fft.u_engine u_fft.u_engine.g_lane[1].u_lane u_fft.u_engine.g_lane[2].u_lane \
	u_fft.u_engine.g_lane[3].u_lane u_fft.u_engine.u_butterfly \
	u_out \
	u_rsmp u_rsmp.u_farrow u_rsmp.u_hb u_rsmp.u_nco u_rsmp.u_rot \
	u_sbm

PNR_FLOW_BASE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(abspath syn/flow_deps.mk) \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK)/flow ERD_NMAX=$(PNR_NMAX)
PNR_FLOW = $(PNR_FLOW_BASE) ERD_UNIT=$*
pnr_dir = $(PNR_WORK)/flow/$(1)/asap7/$(2)_$(PNR_NMAX)/base

# Layouts run side by side, each flow with its share of the cores, and the
# largest pieces start first. A unit that fails does not stop the others, and
# the summary then lists it as missing. The large pieces alternate with smaller
# ones, so that a job seldom waits for the routing lock below.
PNR_JOBS ?= 2
PNR_CORES ?= $(shell n=$$(nproc); echo $$(( n > $(PNR_JOBS) ? n / $(PNR_JOBS) : 1 )))
PNR_FIRST := erd_eqz erd_plt_cpe_own erd_che_fir_own erd_trk_pair_own erd_trk_sco_own \
	erd_rsmp_farrow erd_che_delay erd_trk_pair_cordic erd_plt_cordic erd_trk_sco_vec erd_cfg
PNR_ORDER = $(foreach u,$(PNR_FIRST),$(filter $(u),$(PNR_UNITS))) $(filter-out $(PNR_FIRST),$(PNR_UNITS))

# Detailed routing of these pieces took 8.9 to 12.3 GB (erd_cfg, which has as
# many cells, is not measured yet), so only one of them routes at a time
PNR_LARGE := erd_eqz erd_che_fir_own erd_trk_sco_own erd_che_delay erd_plt_cordic erd_cfg

.PHONY: pnr pnr-units pnr-size pnr-pieces pnr-pieces-check

# The summary covers every piece in the table, so a piece left out of
# PNR_UNITS or not laid out yet shows as missing
pnr: synth-check pnr-pieces-check
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) NUM_CORES=$(PNR_CORES) pnr-units; \
	units=$$?; \
	$(PYTHON) syn/pnr_summary.py --work $(PNR_WORK) --nmax $(PNR_NMAX) \
		--table syn/pnr_pieces.mk --out $(PNR_WORK)/summary.txt && [ $$units -eq 0 ]

pnr-units: $(foreach u,$(PNR_ORDER),$(PNR_WORK)/$(u).sta)

# Module, parameters and removed children of every piece
PNR_PIECES_GEN = $(PYTHON) syn/pnr_pieces.py --slang $(SLANG) --filelist $(TOP_F) --nmax $(PNR_NMAX)

pnr-pieces:
	$(PNR_PIECES_GEN) --out syn/pnr_pieces.mk $(foreach piece,$(PNR_PIECES),'$(piece)')

pnr-pieces-check:
	@mkdir -p $(PNR_WORK)
	$(PNR_PIECES_GEN) --out $(PNR_WORK)/pnr_pieces.mk $(foreach piece,$(PNR_PIECES),'$(piece)')
	@cmp -s $(PNR_WORK)/pnr_pieces.mk syn/pnr_pieces.mk || \
		{ echo "pnr: syn/pnr_pieces.mk is out of date, run make pnr-pieces"; exit 1; }

# Own-logic pieces with their children put back, against the split unit
PNR_EQUIV_UNITS ?= $(foreach unit,$(PNR_TABLE_UNITS),$(if $($(unit).remove),$(unit)))
PNR_EQUIV_KEEP ?= erd_fft_own erd_trk_own erd_top_own
PNR_EQUIV_TIMEOUT ?= 1800

.PHONY: pnr-equiv

pnr-equiv:
	$(PYTHON) syn/pnr_equiv.py --yosys $(YOSYS) --table syn/pnr_pieces.mk --filelist $(TOP_F) \
		--work $(PNR_WORK)/equiv --timeout $(PNR_EQUIV_TIMEOUT) $(foreach unit,$(PNR_EQUIV_KEEP),--keep $(unit)) \
		$(PNR_EQUIV_UNITS)

# The flow stops after its final report, because the fake macros have no GDS
$(PNR_WORK)/%.sta: $(shell cat $(TOP_F)) syn/config.mk syn/constraint.sdc syn/pnr_sta.tcl \
		syn/pnr_pieces.mk syn/canonicalize.tcl syn/remove_children.tcl
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) $(call pnr_dir,results,$*)/5_1_grt.odb
	$(if $(filter $*,$(PNR_LARGE)),flock $(PNR_WORK)/route.lock )$(PNR_FLOW) $(call pnr_dir,logs,$*)/6_report.log
	rm -f $@
	ERD_PNR_OUT=$@ $(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=erd_pnr_sta

$(foreach file,$(wildcard syn/pieces/*.mk),$(eval $(PNR_WORK)/$(notdir $(file:.mk=.sta)): $(file)))

# Generic gate count of every instance of the 2K-maximum build, to choose the pieces
PNR_MACRO_LIBS = $(foreach m,fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
	fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46,$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

pnr-size: $(PNR_WORK)/size/erd_top.stat
	$(PYTHON) syn/pnr_summary.py --work $(PNR_WORK) --nmax $(PNR_NMAX) --size erd_top \
		$(foreach piece,$(PNR_PIECES),'$(piece)')

$(PNR_WORK)/size/erd_top.stat: $(shell cat $(TOP_F)) $(TOP_F) syn/size.tcl
	@mkdir -p $(@D)
	UNIT=erd_top UNIT_NMAX=$(PNR_NMAX) TOP_F=$(TOP_F) MACRO_LIBS="$(PNR_MACRO_LIBS)" \
		STAT_FILE=$@.tmp $(YOSYS) -q -l $(@D)/erd_top.log -c syn/size.tcl
	mv $@.tmp $@

# Gate-level reset check of one unit's synthesized netlist in Icarus
GATE_UNIT := erd_out
GATE_DIR := $(PNR_WORK)/gate
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_NETLIST := $(call pnr_dir,results,$(GATE_UNIT))/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp

$(GATE_NETLIST): $(shell cat $(TOP_F))
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	$(PNR_FLOW_BASE) ERD_UNIT=$(GATE_UNIT) synth

.PHONY: gate

gate: $(GATE_NETLIST) dv/gate/$(GATE_UNIT)_gate_tb.sv $(wildcard syn/models/*.sv)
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

# Cells for Verilator: the library's combinational models and our own flip-flops
GATE_VL_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_flops.v

# The erd_out netlist beside its RTL in Verilator. The netlist module is renamed
# in a copy, because both carry the name erd_out.
GATE_LOCK_DIR := $(BUILD)/gate/out_lockstep

$(GATE_LOCK_DIR)/stamp: $(GATE_NETLIST) dv/gate/erd_out_lockstep_tb.sv $(GATE_VL_CELLS) $(wildcard syn/models/*.sv)
	@mkdir -p $(@D)
	sed 's/^module erd_out(/module erd_out_gate(/' $(GATE_NETLIST) > $(@D)/erd_out_gate.v
	$(VERILATOR) $(VL_SIM_FLAGS) -Wno-SPECIFYIGN --top-module erd_out_lockstep_tb -Mdir $(@D)/obj \
		rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/common/erd_ram_1r1w.sv rtl/out/erd_out.sv \
		$(wildcard syn/models/*.sv) $(GATE_VL_CELLS) $(@D)/erd_out_gate.v dv/gate/erd_out_lockstep_tb.sv \
		> $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }
	@touch $@

.PHONY: gate-lockstep

gate-lockstep: $(GATE_LOCK_DIR)/stamp
	$(GATE_LOCK_DIR)/obj/Verd_out_lockstep_tb $(VL_RUN_FLAGS) > $(GATE_LOCK_DIR)/run.log 2>&1
	@grep -E '^(FIGURE|PASS|FAIL)' $(GATE_LOCK_DIR)/run.log
	@grep -q '^PASS' $(GATE_LOCK_DIR)/run.log

# Top-level testbench on the 2K-maximum netlist: the cold start of top_cold_2k
# in Verilator and the reset check from X in Icarus. Neither is in CI, because
# the netlist alone takes one to two hours to synthesize.
GATE_2K_WORK ?= $(PNR_WORK)/flow
GATE_2K_NETLIST ?= $(GATE_2K_WORK)/results/asap7/erd_top_$(PNR_NMAX)/base/1_2_yosys.v
GATE_2K_SIM := $(BUILD)/top/sim_gate2k
GATE_2K_TESTS := gate_reset_2k gate_cold_2k

$(GATE_2K_NETLIST): $(shell cat $(TOP_F))
	@test -n "$(FLOW_HOME)" || { echo "gate-top2k: FLOW_HOME is not set"; exit 1; }
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(abspath syn/flow_deps.mk) \
		DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(GATE_2K_WORK) ERD_NMAX=$(PNR_NMAX) \
		ERD_UNIT=erd_top synth

# Verilator was still in its front end after 31 CPU-minutes on the 576,728 cell
# instances. With the combinational cells rewritten as assigns taken from the library
# models, it wrote its C++ after about 21. Every rewritten cell type is first compared
# with its library model in Icarus. Only the flip-flops and macros stay instances.
GATE_2K_JOBS ?= 3
GATE_2K_FLAT := $(GATE_2K_SIM)/erd_top_flat.v
GATE_COMB_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v %/empty.v,$(GATE_CELLS))

# Even so the netlist gives about 340 MB of C++. At -O0 a 7 MB group compiled in
# 16 CPU-seconds, against more than five CPU-minutes at -O1.
$(GATE_2K_SIM)/stamp: VL_OPT_FAST = -O0
$(GATE_2K_SIM)/stamp: VL_OPT_GLOBAL = -O0
$(GATE_2K_SIM)/stamp: VL_BUILD_JOBS = $(GATE_2K_JOBS)
$(GATE_2K_SIM)/stamp: VL_OUTPUT_GROUPS = 24

# ERD_TB_GATE leaves out the probes of RTL signals, which the flat netlist lacks
$(GATE_2K_SIM)/stamp: $(GATE_2K_NETLIST) dv/gate/gate_flatten.py $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) \
    $(GATE_VL_CELLS) $(wildcard syn/models/*.sv)
	@mkdir -p $(@D)
	@if ! { $(PYTHON) dv/gate/gate_flatten.py $(GATE_2K_NETLIST) --cells $(GATE_COMB_CELLS) \
	    --out $(GATE_2K_FLAT) --check $(@D)/flatten_check.sv && \
	  $(IVERILOG) -g2012 -s gate_flatten_check -o $(@D)/flatten_check.vvp $(GATE_COMB_CELLS) \
	    $(@D)/flatten_check.sv && \
	  $(VVP) -n $(@D)/flatten_check.vvp; } > $(@D)/build.log 2>&1 || ! grep -q '^PASS' $(@D)/build.log; then \
	  echo failed > $@; \
	elif $(VERILATOR) $(VL_SIM_FLAGS) --verilate-jobs $(GATE_2K_JOBS) -Wno-SPECIFYIGN --timescale 1ps/1ps \
	    --top-module erd_tb_top -GNMAX=$(PNR_NMAX) +define+ERD_TB_GATE rtl/common/erd_pkg.sv \
	    $(wildcard syn/models/*.sv) $(GATE_VL_CELLS) $(GATE_2K_FLAT) $(TOP_TB_SOURCES) -Mdir $(@D)/obj \
	    -o erd_tb >> $(@D)/build.log 2>&1; then \
	  echo ok > $@; \
	else echo failed > $@; fi

$(BUILD)/results/gate_cold_2k.result: $(GATE_2K_SIM)/stamp $(BUILD)/gen/cold_2k_16qam/stamp $(TOP_RUN)
	@$(TOP_RUN) $(BUILD) gate2k cold_2k_16qam gate_cold_2k '$(VL_RUN_FLAGS)' \
		+CHECK_CFO=1 +FIRST_SYMBOLS=4 +MAX_KCYCLES=2500

# Icarus keeps X in every flop and macro word until reset clears it
$(BUILD)/results/gate_reset_2k.result: $(GATE_2K_NETLIST) dv/gate/erd_top_gate_tb.sv $(wildcard syn/models/*.sv)
	@mkdir -p $(BUILD)/gate $(@D)
	@if ! $(IVERILOG) -g2012 -s erd_top_gate_tb -o $(BUILD)/gate/erd_top_2k.vvp rtl/common/erd_pkg.sv \
	    $(wildcard syn/models/*.sv) $(GATE_CELLS) $(GATE_2K_NETLIST) dv/gate/erd_top_gate_tb.sv \
	    > $(BUILD)/gate/erd_top_2k.build.log 2>&1; then \
	  printf 'FAIL Icarus build failed\nsee %s\n' $(BUILD)/gate/erd_top_2k.build.log > $@; \
	elif ! $(VVP) -n $(BUILD)/gate/erd_top_2k.vvp > $(@D)/gate_reset_2k.log 2>&1; then \
	  printf 'FAIL simulator exit status\n\n' > $@; \
	elif grep -q '^PASS' $(@D)/gate_reset_2k.log; then \
	  printf 'PASS reset from X\n%s\n' "$$(sed -n 's/^FIGURE //p' $(@D)/gate_reset_2k.log)" > $@; \
	else \
	  printf 'FAIL %s\n%s\n' "$$(grep -m1 -E '^(ERROR|FAIL)' $(@D)/gate_reset_2k.log)" \
	    "$$(sed -n 's/^FIGURE //p' $(@D)/gate_reset_2k.log)" > $@; \
	fi

.PHONY: gate-top2k

gate-top2k: $(foreach t,$(GATE_2K_TESTS),$(BUILD)/results/$(t).result)
	@for t in $(GATE_2K_TESTS); do printf '%s: %s\n' "$$t" "$$(sed -n 2p $(BUILD)/results/$$t.result)"; done
	@dv/summarize.sh $(BUILD)/results dv/known_failures.txt $(GATE_2K_TESTS)

# Layout results that add up across runs. A unit's row is current while the flow
# settings, its die settings and the RTL of its module tree are the same as on the
# commit it ran on.
PNR_TABLE := syn/results/pnr.tsv
PNR_FLOW_SOURCES := syn/config.mk syn/constraint.sdc syn/canonicalize.tcl syn/remove_children.tcl \
	syn/pnr_sta.tcl syn/pnr_pieces.mk
PNR_RESULT_TABLE = $(PYTHON) dv/result_table.py $(1) pnr --table $(PNR_TABLE) --nmax $(PNR_NMAX) \
	--slang $(SLANG) --flow '$(PNR_FLOW_SOURCES)'

.PHONY: pnr-record pnr-summary
pnr-record pnr-summary: SHELL := /bin/sh
pnr-record pnr-summary: .SHELLFLAGS := -c

pnr-record:
	@$(call PNR_RESULT_TABLE,record) --work $(PNR_WORK) $(if $(PNR_CPU_LOG),--cpu-log $(PNR_CPU_LOG)) \
		$(if $(PART),--part '$(PART)') $(PNR_UNITS)

# The piece table must match the RTL, or the rows may not cover the build
pnr-summary:
	@table=$$(mktemp); \
	$(PNR_PIECES_GEN) --out $$table $(foreach piece,$(PNR_PIECES),'$(piece)') && cmp -s $$table syn/pnr_pieces.mk; \
	status=$$?; rm -f $$table; \
	[ $$status -eq 0 ] || { echo "pnr-summary: syn/pnr_pieces.mk is out of date, run make pnr-pieces"; exit 1; }
	@$(call PNR_RESULT_TABLE,summary) $(PNR_TABLE_UNITS)
