# Yardarm-PF in ASAP7 through the OpenROAD flow

YD_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Set YD_TOP to build one unit alone from the same files
YD_TOP ?= yd_pf

export PLATFORM = asap7
export DESIGN_NAME = $(YD_TOP)
export DESIGN_NICKNAME = $(YD_TOP)

export VERILOG_FILES = $(addprefix $(YD_ROOT)/,$(filter-out +incdir%,$(shell cat $(YD_ROOT)/rtl/yd_pf.f)))
export VERILOG_INCLUDE_DIRS = $(YD_ROOT)/rtl/pkg
export SDC_FILE = $(YD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep exactly the unit builds as modules in a hierarchical run of yd_pf.
# Slang names each instance's module <module>$yd_pf.<instance>, and the
# threshold is above the whole block so that no other module is kept. The
# flat run gets neither setting, because its netlist must not change.
YD_UNIT_BUILDS := $(shell sed -e 's/\#.*//' -e 's/  */:/g' $(YD_ROOT)/syn/unit_builds.txt)
ifeq ($(SYNTH_HIERARCHICAL)$(YD_TOP),1yd_pf)
export SYNTH_KEEP_MODULES = $(foreach build,$(YD_UNIT_BUILDS),$(word 1,$(subst :, ,$(build)))$$yd_pf.$(word 2,$(subst :, ,$(build))))
export SYNTH_MINIMUM_KEEP_SIZE = 100000000
endif

# Register file macros behind yd_ram_1r1w
YD_MACROS = fakeregfile_32x46 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(YD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)

# Time the macros at each corner from scaled copies of their Liberty files.
# The platform serves them at the typical corner only, and
# syn/macro_corners.py writes the WC and BC copies into build/macro_lib
# whenever the flow reads this file. The platform folder is not yet defined
# here, so it is found from the flow's own Makefile.
YD_MACRO_SOURCE := $(or $(FLOW_HOME),$(abspath $(dir $(firstword $(MAKEFILE_LIST)))))/platforms/$(PLATFORM)/lib/NLDM
YD_MACRO_LIB_DIR := $(YD_ROOT)/build/macro_lib
YD_MACRO_ERROR := $(shell python3 $(YD_ROOT)/syn/macro_corners.py $(YD_MACRO_SOURCE) $(YD_MACRO_LIB_DIR) $(YD_MACROS) 2>&1 || echo failed)
ifneq ($(YD_MACRO_ERROR),)
$(error syn/macro_corners.py: $(YD_MACRO_ERROR))
endif
YD_MACRO_LIBS_WC = $(foreach m,$(YD_MACROS),$(YD_MACRO_LIB_DIR)/$(m)_wc.lib)
YD_MACRO_LIBS_BC = $(foreach m,$(YD_MACROS),$(YD_MACRO_LIB_DIR)/$(m)_bc.lib)

# Synthesis and every single-corner step read ADDITIONAL_LIBS with the
# standard cells of CORNER
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS = $(YD_MACRO_LIBS_WC)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(YD_MACRO_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(YD_MACRO_LIBS_BC)

# Floorplan
# Give the two smallest unit builds a fixed die. Sized from utilization,
# the 37 cells of the flush controller leave too short an edge for its 246
# pins four tracks apart (PPL-0024), and the 7 cells of the reset
# synchronizer leave no room to place (DPL-0036).
ifneq ($(filter yd_flush_ctrl yd_reset_sync,$(YD_TOP)),)
export DIE_AREA = 0 0 40.5 40.5
export CORE_AREA = 2.16 2.16 38.34 38.34
else
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
endif
# Keep 3 um around each macro. At 2 um the macro placement of this netlist
# left a channel of 1.8 um on M2 that the power grid could not repair
# (PDN-0179).
export MACRO_PLACE_HALO = 3 3
# Cut the standard cell rows 3 um from each macro, as far as the halo. With
# the platform's 2 um, two macros placed one halo apart left row pieces of
# 1.8 um between them that no power strap reached, and the power grid check
# of yd_pf_queue failed on them (PSM-0069).
# The temporal engine and the sandbox keep the platform's 2 um, because at
# 3 um the legalizer could not place two clock buffers of the temporal
# engine's clock tree and two flops of the sandbox (DPL-0036).
ifneq ($(filter yd_temporal_engine yd_sandbox,$(YD_TOP)),)
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2
else
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3
endif

# Push the macros to the die edge so that the core stays one open region for
# the standard cells and their routes.
export RTLMP_BOUNDARY_WT = 500

# Remove the buffers of synthesis at the floorplan (8,897 in yd_pf, most of
# them ABC fanout trees). Placement and timing repair buffer again from placed
# distances.
export REMOVE_ABC_BUFFERS = 1

# Placement
export PLACE_DENSITY = 0.55

# Repair hold to 20 ps above zero. Repair at the placed estimates left
# yd_epoch_eval 0.57 ps short at the BC corner after detailed routing.
export HOLD_SLACK_MARGIN = 20

# Spread the pins four tracks apart along every edge. Pins packed at the
# default pitch crowd the edge tracks next to the macros.
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

export GDS_ALLOW_EMPTY = fake.*

# Per-corner slack, clock gate enables and routed nets for syn/report_pnr.py
export POST_FINAL_REPORT_TCL = $(YD_ROOT)/syn/report_corners.tcl
