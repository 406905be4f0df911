# =============================================================================
# tapcell.tcl : rows cut clear of the SRAM macros
# =============================================================================

# The platform has no tap or end cap cells. The rows stop a halo short of each
# macro, so that no rail runs under the Metal5 straps of the macro grid and
# every rail keeps its vias up to the core straps.
cut_rows -halo_width_x 12 -halo_width_y 12
