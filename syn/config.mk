# OpenROAD flow configuration of erd_top or one of its units on ASAP7
ERD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ERD_NMAX ?= 8192
ERD_UNIT ?= erd_top

# Units without an NMAX parameter are the same in every build
ERD_FIXED_UNITS := erd_cfg erd_rsmp% erd_eqz%

# A piece of the 2K-maximum build takes its module, parameters and removed
# children from the generated table
include $(ERD_ROOT)/syn/pnr_pieces.mk
ERD_PIECE := $(filter $(ERD_UNIT),$(PNR_TABLE_UNITS))
ifneq ($(ERD_PIECE),)
ifneq ($(ERD_NMAX),$(PNR_TABLE_NMAX))
$(error $(ERD_UNIT) is a piece of the NMAX = $(PNR_TABLE_NMAX) build only)
endif
endif

export PLATFORM = asap7
export DESIGN_NAME = $(if $(ERD_PIECE),$($(ERD_PIECE).module),$(ERD_UNIT))
export DESIGN_NICKNAME = $(ERD_UNIT)_$(ERD_NMAX)

# Sources
export VERILOG_FILES = $(addprefix $(ERD_ROOT)/,$(shell cat $(ERD_ROOT)/rtl/erd_top.f))
export VERILOG_DEFINES = -D ERD_MACROS
export VERILOG_TOP_PARAMS = $(if $(ERD_PIECE),$($(ERD_PIECE).params),$(if \
	$(filter $(ERD_FIXED_UNITS),$(ERD_UNIT)),,NMAX $(ERD_NMAX)))
export ERD_REMOVE = $(if $(ERD_PIECE),$($(ERD_PIECE).remove))
export SDC_FILE = $(ERD_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(ERD_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE :=

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Memory macros
ERD_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
	fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(ERD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ERD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Die and macro settings of one piece
-include $(ERD_ROOT)/syn/pieces/$(ERD_UNIT).mk
