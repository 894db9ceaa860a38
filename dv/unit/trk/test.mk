# erd_trk loop response against a floating-point model of the loop filter

TRK_DIR := dv/unit/trk
TRK_OUT := $(BUILD)/trk
TRK_BIN := $(TRK_OUT)/obj/Vtb_erd_trk
TRK_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv rtl/common/erd_cordic_vec.sv rtl/common/erd_cordic_rot.sv rtl/common/erd_conj_mult.sv $(shell cat rtl/trk/files.f) \
	$(TRK_DIR)/tb_erd_trk.sv
TESTS += trk_cfo_loop

# A failed build leaves no binary, and the test then reports FAIL
$(TRK_OUT)/build.stamp: $(TRK_SRC) rtl/trk/files.f $(TRK_DIR)/test.mk
	@mkdir -p $(TRK_OUT)
	@rm -f $(TRK_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(TRK_OUT)/obj --top-module tb_erd_trk \
		-o Vtb_erd_trk $(TRK_SRC) > $(TRK_OUT)/build.log 2>&1
	@touch $@

$(BUILD)/results/trk_cfo_loop.result: $(TRK_OUT)/build.stamp
	@mkdir -p $(BUILD)/results
	@rm -f $@
	@{ test -x $(TRK_BIN) && $(TRK_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +result=$@ ; } \
		> $(BUILD)/results/trk_cfo_loop.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build failed or simulation crashed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/trk_cfo_loop.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/trk_cfo_loop: /'

# erd_trk pilot fit, SCO estimate, gears and window drift against a real-valued model
TRK_TRACK_BIN := $(TRK_OUT)/obj_track/Vtb_erd_trk_track
TRK_TRACK_SRC := rtl/common/erd_pkg.sv rtl/common/erd_ram_1r1w.sv rtl/common/erd_cordic_vec.sv rtl/common/erd_cordic_rot.sv rtl/common/erd_conj_mult.sv \
	$(shell cat rtl/trk/files.f) $(TRK_DIR)/tb_erd_trk_track.sv
TESTS += trk_track

$(TRK_OUT)/build_track.stamp: $(TRK_TRACK_SRC) rtl/trk/files.f $(TRK_DIR)/test.mk
	@mkdir -p $(TRK_OUT)
	@rm -f $(TRK_TRACK_BIN)
	-$(VERILATOR) $(VL_SIM_FLAGS) $(VL_COV_FLAGS) -Mdir $(TRK_OUT)/obj_track --top-module tb_erd_trk_track \
		-o Vtb_erd_trk_track $(TRK_TRACK_SRC) > $(TRK_OUT)/build_track.log 2>&1
	@touch $@

$(BUILD)/results/trk_track.result: $(TRK_OUT)/build_track.stamp
	@mkdir -p $(BUILD)/results
	@rm -f $@
	@{ test -x $(TRK_TRACK_BIN) && $(TRK_TRACK_BIN) $(VL_RUN_FLAGS) $(VL_COV_RUN) +result=$@ ; } \
		> $(BUILD)/results/trk_track.log 2>&1 || true
	@test -s $@ || printf 'FAIL\nno verdict (build failed or simulation crashed)\n' > $@
	@if grep -q '%Error' $(BUILD)/results/trk_track.log; then \
	  printf 'FAIL\nassertion or runtime error in the log\n' > $@; fi
	@head -n 1 $@ | sed 's/^/trk_track: /'
