# =============================================================================
# pdn_check.tcl : supply connectivity check of the new power grid
# =============================================================================

source [file join [file dirname [info script]] grid_check.tcl]
write_grid_check $::env(REPORTS_DIR)/2_4_grid_check.rpt floorplan 1
