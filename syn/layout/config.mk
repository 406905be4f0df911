# =============================================================================
# config.mk : layout of the layout build on ihp-sg13g2
# =============================================================================

LAYOUT_DIR          := $(abspath $(dir $(DESIGN_CONFIG)))
REPO_DIR            := $(abspath $(LAYOUT_DIR)/../..)

export DESIGN_NAME   = rdg_top
export DESIGN_NICKNAME = rdg_top
export PLATFORM      = ihp-sg13g2

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
# The netlist comes from the team's synthesis of the layout build; the flow
# only copies it.
export SYNTH_NETLIST_FILES ?= $(REPO_DIR)/build/synth/rdg_top-layout/rdg_top.v
export SDC_FILE            = $(REPO_DIR)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# SRAM macros
# -----------------------------------------------------------------------------
SRAM_DIR             = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
# The macros are those that the netlist instantiates (the RAM wrapper maps
# every array over 4,096 bits to one of them)
SRAM_MACROS         := $(sort $(shell grep -ohE '\bRM_IHPSG13_[0-9A-Za-z_]+' $(SYNTH_NETLIST_FILES)))

export ADDITIONAL_LEFS      += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNERS              = slow fast
# Hold is repaired to this much above the SDC's hold uncertainty before the
# routes exist
export HOLD_SLACK_MARGIN    = 0.1

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# At 65% the macro placement left a 5 um channel of row pieces whose rails
# the grid could not reach from its straps (PDN-0110, PDN-0242); at 64% the
# grid stage raises no warning.
export CORE_UTILIZATION     = 64
export CORE_ASPECT_RATIO    = 1
export MACRO_PLACE_HALO     = 12 12
export PDN_TCL              = $(LAYOUT_DIR)/pdn.tcl
export TAPCELL_TCL          = $(LAYOUT_DIR)/tapcell.tcl
export POST_PDN_TCL         = $(LAYOUT_DIR)/pdn_check.tcl

# -----------------------------------------------------------------------------
# Placement and routing
# -----------------------------------------------------------------------------
export PLACE_DENSITY        = 0.62
export TNS_END_PERCENT      = 100

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# The stage reports take minutes each on a design of this size. The final
# report hook writes the figures that scripts/pnr_report.py checks.
export SKIP_REPORT_METRICS  = 1

# No IR drop analysis, which takes long on a grid of this size
export PWR_NETS_VOLTAGES    =
export GND_NETS_VOLTAGES    =
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_report.tcl
