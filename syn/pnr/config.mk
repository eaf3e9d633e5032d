export PLATFORM = asap7
export DESIGN_NICKNAME = dmt
export DESIGN_NAME ?= dmt_cpl_tx
# a unit of syn/pnr/units.txt is a module under other parameters
export DMT_UNIT ?= $(DESIGN_NAME)

export PNR_CONFIG_DIR := $(realpath $(dir $(lastword $(MAKEFILE_LIST))))
export DMT_ROOT := $(realpath $(PNR_CONFIG_DIR)/../..)

export VERILOG_FILES = $(addprefix $(DMT_ROOT)/,$(shell sed -e 's://.*::' $(DMT_ROOT)/rtl/dmt.f))
export SDC_FILE = $(PNR_CONFIG_DIR)/constraint.sdc

# every macro that rtl/dmt_ram_sp.sv can select
DMT_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
	fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(DMT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DMT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner for the flow, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The exact-match engine has some 12,000 port bits, more than the edges of its
# die hold at the default spacing of two tracks.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Dies sized for their port count
# dmt_upd_command: 4,401 port bits stopped pin placement at 40% (PPL-0024)
ifeq ($(DMT_UNIT),dmt_upd_command)
export CORE_UTILIZATION = 20
endif

# dmt_em_maint: 36,893 port bits need 1,019 um of perimeter on two layer pairs, the die at 25% has 944 um.
# At 20% (1,053 um) and 18% (1,110 um) the router left shorts between input nets at the die's edge.
ifeq ($(DMT_UNIT),dmt_em_maint)
export CORE_UTILIZATION = 16
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# dmt_acl_update: 95,273 port bits need 2,625 um of perimeter on two layer pairs (M4 and M5 take
# 21,880 places on 1,056 um), so its die is sized by its pins at 6%
ifeq ($(DMT_UNIT),dmt_acl_update)
export CORE_UTILIZATION = 6
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# Macro rows (macro_rows.tcl) on a die sized for them, for units whose macros the macro placer
# spread over a large die:
# dmt_lpm_result_table: the lookup address fan-out to 24 macros over a die of 455 um missed
# setup by 1,468 ps
ifeq ($(DMT_UNIT),dmt_lpm_result_table)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 330 440
export CORE_AREA = 2 2 328 438
export DMT_MACRO_ROWS = 2
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macro_rows.tcl
endif

# dmt_em_engine_t4: on a die of 491,210 um2 at 40% its lookup key reached the stash compare
# 541 ps late
ifeq ($(DMT_UNIT),dmt_em_engine_t4)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 390 850
export CORE_AREA = 2 2 388 848
export DMT_MACRO_ROWS = 4
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macro_rows.tcl
endif

# dmt_em_engine_t2: its 192 macros, placed by the macro placer on a die at 40% (1,645,014 um2),
# left 52,589 tracks of global route overflow and a clock tree of 1.4 to 1.7 ns. Each bank is
# one pair of rows, the two rows of its memory facing each other, with the four lanes of each
# column side by side, so that a bit of the write data and the way select of a column stay
# local. The pairs stand above a band for the stash and the hash (io_em_engine_t2.tcl).
ifeq ($(DMT_UNIT),dmt_em_engine_t2)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 1220 990
export CORE_AREA = 2 2 1218 988
export DMT_MACRO_ROWS = 4
export DMT_MACRO_ORDER = row_column_lane
export DMT_MACRO_ORIGIN_Y = 140
export MACRO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/macro_rows.tcl
export PRE_IO_PLACEMENT_TCL = $(PNR_CONFIG_DIR)/io_em_engine_t2.tcl
endif

# dmt_reset_sync: its two registers give a core too narrow for the power straps (PDN-0185)
ifeq ($(DMT_UNIT),dmt_reset_sync)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 30 30
export CORE_AREA = 2 2 28 28
endif

# timing repair
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 5
export TNS_END_PERCENT = 100

# The reset port has no buffer tree until placement, so it is left untimed
# through the floorplan repair and timed again from placement on.
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_timed.tcl

# The clock tree and global routing repair setup and hold with a timing mode
# per corner (corner_modes.tcl). The stages before the tree repair setup alone.
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)/modes_ideal.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_CONFIG_DIR)/modes_propagated.tcl

export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl
