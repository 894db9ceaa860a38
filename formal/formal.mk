# Formal proofs, and Verilator runs of the same properties as concurrent SVA

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT := 1200

# The longest proof comes first, so that -j2 runs it beside the rest
FORMAL_PROOFS := erd_out_whole erd_cfg erd_sbm_pwr erd_out_stream erd_out_order_bmc \
	erd_out_order_cover erd_out_whole_cover
FORMAL_SIMS := sim_cfg sim_cfg_reset sim_sbm_pwr sim_out sim_out_reset sim_out_small
FORMAL_CHECKS := $(FORMAL_PROOFS) $(FORMAL_SIMS)

FORMAL_CFG_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv rtl/cfg/erd_cfg_pkg.sv \
	rtl/cfg/erd_cfg_coef.sv rtl/cfg/erd_cfg_map.sv rtl/cfg/erd_cfg_shadow.sv rtl/cfg/erd_cfg_commit.sv \
	rtl/cfg/erd_cfg_irq.sv rtl/cfg/erd_cfg.sv formal/erd_cfg_props.sv formal/erd_cfg_formal.sv
FORMAL_PWR_SRC := rtl/common/erd_pkg.sv rtl/common/erd_sync.sv rtl/sbm/erd_sbm_pwr.sv \
	formal/erd_sbm_pwr_props.sv formal/erd_sbm_pwr_formal.sv
FORMAL_OUT_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/out/erd_out.sv \
	formal/erd_out_props.sv formal/erd_out_formal.sv

# Small build of erd_out. Its package differs from rtl/common/erd_pkg.sv only in
# the carrier counts (7, 11 and 15 for 2K, 4K and 8K), and the check fails if it
# cannot find them. Every check of the build writes the package in its own
# recipe, because a separate target for it held the long proof back under -j2.
FORMAL_SMALL_PKG := $(FORMAL_DIR)/small/erd_pkg.sv
export ERD_SMALL_PKG := $(abspath $(FORMAL_SMALL_PKG))
FORMAL_WHOLE_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_sp.sv rtl/out/erd_out.sv \
	formal/erd_out_props.sv formal/erd_out_small_formal.sv formal/erd_out_formal.sv
FORMAL_WHOLE_SIM_SRC := $(FORMAL_SMALL_PKG) rtl/common/erd_ram_sp.sv rtl/out/erd_out.sv \
	formal/erd_out_props.sv formal/erd_out_formal.sv

# Writes the small package, $(1) naming the temporary file
small_pkg = mkdir -p $(dir $(FORMAL_SMALL_PKG)) && \
	sed -e 's/MODE_2K: return 1705;/MODE_2K: return 7;/' \
	-e 's/MODE_4K: return 3409;/MODE_4K: return 11;/' \
	-e 's/default: return 6817;/default: return 15;/' \
	rtl/common/erd_pkg.sv > $(FORMAL_SMALL_PKG).$(1) && \
	test "$$$$(diff rtl/common/erd_pkg.sv $(FORMAL_SMALL_PKG).$(1) | grep -c '^>')" -eq 3 && \
	mv $(FORMAL_SMALL_PKG).$(1) $(FORMAL_SMALL_PKG) || \
	{ echo 'rtl/common/erd_pkg.sv: carrier counts of the small build not found'; exit 1; }

.PHONY: formal

formal: $(foreach c,$(FORMAL_CHECKS),$(FORMAL_DIR)/results/$(c).result)
	@dv/summarize.sh $(FORMAL_DIR)/results /dev/null $(FORMAL_CHECKS)

# One proof: $(1) result name, $(2) sby file, $(3) task, $(4) sources, $(5) setup command
define formal_proof
$(FORMAL_DIR)/results/$(1).result: formal/$(2).sby $(4) formal/formal.mk
	@mkdir -p $$(@D)
	@$(5)
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$(1) formal/$(2).sby $(3) \
		> $(FORMAL_DIR)/results/$(1).log 2>&1; \
	rc=$$$$?; \
	if [ $$$$rc -eq 0 ]; then \
	  printf 'PASS\n%s (depth %s)\n' "$$$$(grep -E 'successful proof|returned' \
	    $(FORMAL_DIR)/results/$(1).log | tail -1 | sed 's/.*summary: //')" \
	    "$$$$(awk '/^($(3):[ ]*)?depth/ {print $$$$NF}' formal/$(2).sby | grep . || echo unbounded)" > $$@; \
	else \
	  printf 'FAIL\nsby exit %s: %s\n' "$$$$rc" "$$$$(grep -m1 -E 'failed assertion|ERROR|DONE' \
	    $(FORMAL_DIR)/results/$(1).log | sed 's/.*summary: //')" > $$@; \
	fi
endef

$(eval $(call formal_proof,erd_cfg,erd_cfg,,$(FORMAL_CFG_SRC)))
$(eval $(call formal_proof,erd_sbm_pwr,erd_sbm_pwr,,$(FORMAL_PWR_SRC)))
$(eval $(call formal_proof,erd_out_stream,erd_out_stream,,$(FORMAL_OUT_SRC)))
$(eval $(call formal_proof,erd_out_order_bmc,erd_out_order,bmc,$(FORMAL_OUT_SRC)))
$(eval $(call formal_proof,erd_out_order_cover,erd_out_order,cover,$(FORMAL_OUT_SRC)))
$(eval $(call formal_proof,erd_out_whole,erd_out_whole,prove,$(FORMAL_WHOLE_SRC),\
	$(call small_pkg,prove)))
$(eval $(call formal_proof,erd_out_whole_cover,erd_out_whole,cover,$(FORMAL_WHOLE_SRC),\
	$(call small_pkg,cover)))

# One Verilator build: $(1) build name, $(2) testbench, $(3) sources, $(4) build options,
# $(5) setup command. A failed build leaves "failed" in its stamp and its log in every run.
define formal_sim_build
$(FORMAL_DIR)/$(1)/stamp: formal/$(2).sv $(patsubst $(FORMAL_SMALL_PKG),rtl/common/erd_pkg.sv,$(3)) \
		formal/formal.mk
	@mkdir -p $$(@D)
	@$(5)
	@if $(VERILATOR) $(VL_SIM_FLAGS) $(4) --top-module $(2) -Mdir $$(@D)/obj -o $(2) \
		$(3) formal/$(2).sv > $$(@D)/build.log 2>&1; then echo ok > $$@; else echo failed > $$@; fi
endef

# One run of a build: $(1) result name, $(2) build name, $(3) testbench, $(4) run options
define formal_sim
$(FORMAL_DIR)/results/$(1).result: $(FORMAL_DIR)/$(2)/stamp
	@mkdir -p $$(@D)
	@( cat $(FORMAL_DIR)/$(2)/build.log && grep -qx ok $$< && \
	  timeout 600 $(FORMAL_DIR)/$(2)/obj/$(3) $(VL_RUN_FLAGS) $(4) ) \
		> $(FORMAL_DIR)/results/$(1).log 2>&1; \
	if grep -q '^RESULT PASS' $(FORMAL_DIR)/results/$(1).log; then \
	  printf 'PASS\n%s\n' "$$$$(grep -m1 -B1 '^RESULT' $(FORMAL_DIR)/results/$(1).log | head -1)" > $$@; \
	else \
	  printf 'FAIL\n%s\n' "$$$$(grep -m1 '%Error\|RESULT' $(FORMAL_DIR)/results/$(1).log | grep . || \
	    echo 'build failed')" > $$@; \
	fi
endef

# The runs with and without resets share one build
$(eval $(call formal_sim_build,sim_cfg,tb_erd_cfg_formal,$(FORMAL_CFG_SRC)))
$(eval $(call formal_sim_build,sim_sbm_pwr,tb_erd_sbm_pwr_formal,$(FORMAL_PWR_SRC)))
$(eval $(call formal_sim_build,sim_out,tb_erd_out_formal,$(FORMAL_OUT_SRC)))
$(eval $(call formal_sim_build,sim_out_small,tb_erd_out_formal,$(FORMAL_WHOLE_SIM_SRC),\
	-GNMAX=16 -GTAGGED=1,$(call small_pkg,sim)))
$(eval $(call formal_sim,sim_cfg,sim_cfg,tb_erd_cfg_formal,))
$(eval $(call formal_sim,sim_cfg_reset,sim_cfg,tb_erd_cfg_formal,+resets))
$(eval $(call formal_sim,sim_sbm_pwr,sim_sbm_pwr,tb_erd_sbm_pwr_formal,))
$(eval $(call formal_sim,sim_out,sim_out,tb_erd_out_formal,))
$(eval $(call formal_sim,sim_out_reset,sim_out,tb_erd_out_formal,+resets))
$(eval $(call formal_sim,sim_out_small,sim_out_small,tb_erd_out_formal,+resets))

# Scan contexts: bounded restore and the tuner handshake
FORMAL_CTX_SRC := rtl/common/erd_pkg.sv rtl/common/erd_sync.sv rtl/acq/erd_acq_scan.sv \
	formal/erd_acq_ctx_props.sv formal/erd_acq_ctx_formal.sv
FORMAL_CHECKS += erd_acq_ctx sim_acq_ctx

$(eval $(call formal_proof,erd_acq_ctx,erd_acq_ctx,,$(FORMAL_CTX_SRC)))
$(eval $(call formal_sim_build,sim_acq_ctx,tb_erd_acq_ctx_formal,$(FORMAL_CTX_SRC)))
$(eval $(call formal_sim,sim_acq_ctx,sim_acq_ctx,tb_erd_acq_ctx_formal,))
formal: $(FORMAL_DIR)/results/erd_acq_ctx.result $(FORMAL_DIR)/results/sim_acq_ctx.result


# Sleep sequencing: a sleep written at any clock completes, no window asleep
FORMAL_SLEEP_SRC := rtl/common/erd_pkg.sv rtl/acq/erd_acq_pkg.sv rtl/acq/erd_acq_slip.sv \
	rtl/acq/erd_acq_mon.sv rtl/acq/erd_acq_flow.sv rtl/acq/erd_acq_break.sv rtl/acq/erd_acq_seq.sv \
	rtl/acq/erd_acq_sleep.sv rtl/acq/erd_acq_win.sv formal/erd_acq_sleep_props.sv \
	formal/erd_acq_sleep_formal.sv
FORMAL_CHECKS += erd_acq_sleep sim_acq_sleep

$(eval $(call formal_proof,erd_acq_sleep,erd_acq_sleep,prove,$(FORMAL_SLEEP_SRC)))
$(eval $(call formal_sim_build,sim_acq_sleep,tb_erd_acq_sleep_formal,$(FORMAL_SLEEP_SRC)))
$(eval $(call formal_sim,sim_acq_sleep,sim_acq_sleep,tb_erd_acq_sleep_formal,))
formal: $(FORMAL_DIR)/results/erd_acq_sleep.result $(FORMAL_DIR)/results/sim_acq_sleep.result
