# Layout settings for the reduced build on ASAP7

export PLATFORM        = asap7
export DESIGN_NAME     = srg_top
export DESIGN_NICKNAME = srg_reduced

# The netlist comes from synthesis through SYNTH_NETLIST_FILES, so no
# sources are read here.
export VERILOG_FILES   =
export SDC_FILE        = $(dir $(DESIGN_CONFIG))pnr.sdc

# Register file macros
MACROS                 = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The kit has no layout of these macros, so the final merge leaves them as
# abstracts.
export GDS_ALLOW_EMPTY = fakeregfile_.*

# Slow and fast corners
#
# The steps repair at the slow corner, and the reports cover both.
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# An 8 um halo around each macro gives the router room at the pin columns.
# With 5 um it left one V3 cut against the pin access block of an alpha
# window macro, which no margin of that block from 0 to 48 nm removed.
export MACRO_PLACE_HALO = 8 8

# Put the macro pins on the track grid
#
# Read 5_route_drc.rpt first when the router leaves faults at a macro.
export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_snap.tcl

# Enter the macro pins on M4 alone
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_access.tcl

# Time the reset input from the clock tree on
export PRE_CTS_TCL      = $(dir $(DESIGN_CONFIG))pnr_reset.tcl

# Report setup and hold at each corner, the routed nets and the router faults,
# and fail on a miss of any of them
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_report.tcl
