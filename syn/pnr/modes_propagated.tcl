source $::env(PNR_CONFIG_DIR)/corner_modes.tcl
dmt_corner_modes 1
