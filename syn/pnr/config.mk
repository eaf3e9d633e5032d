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

# The update command unit (4,401 port bits), the route walk unit (19,434), the
# route copy unit (32,664) and the update router (47,813) have more ports than
# the edges of a die at the default utilization hold, so their dies are set by
# the pin count instead of the cells.
ifeq ($(DMT_UNIT),dmt_upd_command)
export CORE_UTILIZATION = 20
endif

# On dies sized for the route walk and copy units on one layer pair (8% and
# 7%) both needed more hold delay than the repair could insert (the clock tree
# of the copy unit reached its registers up to 516 ps after the ports), so
# their pins take two layer pairs on a smaller die.
ifneq ($(filter dmt_lpm_walk dmt_lpm_copy,$(DMT_UNIT)),)
export CORE_UTILIZATION = 25
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
ifeq ($(DMT_UNIT),dmt_upd_router)
export CORE_UTILIZATION = 0.6
endif

# The exact-match engine of table 2 is 192 RAM macros. At the default
# utilization its die is 1.3 mm wide and its clock tree reaches 1.5 ns, which
# leaves no time for paths to the ports, so the die is packed tighter and the
# tree is built from stronger buffers.
ifeq ($(DMT_UNIT),dmt_em_engine_t2)
export CORE_UTILIZATION = 60
export CTS_BUF_LIST = BUFx12f_ASAP7_75t_R BUFx16f_ASAP7_75t_R BUFx24_ASAP7_75t_R
endif

# In units with RAM macros the clock tree reaches the registers 200 to 450 ps
# after the port, so every input needs up to 400 ps of hold delay. That is
# more buffers than the repair after the clock tree may insert by default (the
# ACL memory unit stopped at 4,396), so a second hold repair runs with a larger
# allowance. The route walk and copy units have no macros but dies sized by
# their pins, and need the same.
HOLD_REPAIR_UNITS = dmt_acl_memory dmt_lpm_level_% dmt_em_engine_t2 dmt_em_engine_t4 \
	dmt_lpm_walk dmt_lpm_copy
ifneq ($(filter $(HOLD_REPAIR_UNITS),$(DMT_UNIT)),)
export POST_CTS_TCL = $(PNR_CONFIG_DIR)/hold_repair.tcl
endif

# timing repair
export HOLD_SLACK_MARGIN = 5
export SETUP_SLACK_MARGIN = 5
export TNS_END_PERCENT = 100

# The reset port has no buffer tree until placement, so it is left untimed
# through the floorplan repair and timed again from placement on.
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/reset_timed.tcl

export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/signoff.tcl
