# Yardarm-PF in ASAP7 through the OpenROAD flow

YD_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME = yd_pf
export DESIGN_NICKNAME = yd_pf

export VERILOG_FILES = $(addprefix $(YD_ROOT)/,$(filter-out +incdir%,$(shell cat $(YD_ROOT)/rtl/yd_pf.f)))
export VERILOG_INCLUDE_DIRS = $(YD_ROOT)/rtl/pkg
export SDC_FILE = $(YD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Register file macros behind yd_ram_1r1w
YD_MACROS = fakeregfile_32x46 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(YD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(YD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
