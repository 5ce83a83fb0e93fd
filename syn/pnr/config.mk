# Layout of lrs_switch on IHP SG13G2 for the OpenROAD flow scripts

layout_dir := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
project_dir := $(abspath $(layout_dir)/../..)
sram_dir = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export DESIGN_NAME = lrs_switch
export DESIGN_NICKNAME = lrs_switch
export PLATFORM = ihp-sg13g2

# The netlist comes from the synthesis step of the top Makefile.
export SYNTH_NETLIST_FILES ?= $(project_dir)/build/synth/lrs_switch.v
export SDC_FILE = $(project_dir)/syn/lrs_switch.sdc

# SRAM macros picked by the RAM wrapper
sram_macros = RM_IHPSG13_1P_512x16_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist \
	RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_8192x32_c4
export ADDITIONAL_LEFS = $(foreach m,$(sram_macros),$(sram_dir)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(sram_macros),$(sram_dir)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(sram_macros),$(sram_dir)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(sram_macros),$(sram_dir)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(sram_macros),$(sram_dir)/lib/$(m)_fast_1p32V_m55C.lib)
export CDL_FILE = $(PLATFORM_DIR)/cdl/sg13g2_stdcell.cdl $(foreach m,$(sram_macros),$(sram_dir)/cdl/$(m).cdl)

# Sign-off corners, 1.08 V at 125 C and 1.32 V at -40 C
export CORNERS = slow fast

# floorplan
# The power ring sits in the 20 um between die and core.
export DIE_AREA = 0 0 3200 2700
export CORE_AREA = 20 20 3180 2680
export MACRO_PLACEMENT_TCL = $(layout_dir)/macros.tcl
export MACRO_PLACE_HALO = 20 20
export TAPCELL_TCL = $(layout_dir)/rows.tcl
export PDN_TCL = $(layout_dir)/pdn.tcl

# Ports go on the left and right edges beside the open core, because the macro rows cover
# the top and bottom edges.
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* -exclude left:0-760 \
	-exclude left:1990-2700 -exclude right:0-760 -exclude right:1990-2700

# The reset trees are still single nets before placement, so the steps up to global
# placement time data pins only.
export PRE_FLOORPLAN_TCL = $(layout_dir)/data_pins_only.tcl
export PRE_MACRO_PLACE_TCL = $(layout_dir)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(layout_dir)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(layout_dir)/data_pins_only.tcl

# per-clock and per-corner figures for the layout summary
export POST_FINAL_REPORT_TCL = $(layout_dir)/signoff.tcl

# placement and repair
# Output ports can end far from the logic that drives them, and the repairs leave port
# buffers as they are, so the port buffers get the drive for a long wire.
export BUFFER_PORTS_ARGS = -buffer_cell sg13g2_buf_4
export PLACE_DENSITY = 0.55
export TNS_END_PERCENT = 100

# The repairs run on global-route estimates, and the final extraction takes up to 0.09 ns off
# the fast corner's hold slack of the paths into the SRAM data pins, so hold repair aims at
# 0.35 ns to keep 0.2 ns after routing. That costs some 18,000 more hold buffers than 0.2 ns.
export HOLD_SLACK_MARGIN = 0.35

# A net of an SRAM read register passed its limit (0.31 pF against 0.30 pF) only on the
# final extraction, so the repairs keep a fifth of each capacitance limit in hand.
export CAP_MARGIN = 20

# second slew and capacitance repair after the timing repair of global route
export POST_GLOBAL_ROUTE_TCL = $(layout_dir)/grt_repair.tcl

# Decap cells break rule M1.b of the PDK's DRC deck, so the rows are filled with fill cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# metal fill for the density rules
export USE_FILL = 1

export NUM_CORES ?= 4
