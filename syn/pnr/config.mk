export PLATFORM         = asap7

# The caller sets DESIGN_NAME, FLOW_VARIANT (the build) and SYNTH_NETLIST_FILES
export DESIGN_NAME     ?= ond_bfly_array
export DESIGN_NICKNAME  = ondangwa
export SDC_FILE         = $(dir $(DESIGN_CONFIG))constraint.sdc

# MACROS
export REGFILE_LEF    ?= $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LEFS = $(REGFILE_LEF) \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

# The macros have no GDS of their own
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.60
ifeq ($(DESIGN_NAME),ond_twiddle)
export CORE_UTILIZATION ?= 20
else ifneq ($(filter ond_scratchpad ond_dma,$(DESIGN_NAME)),)
export CORE_UTILIZATION ?= 30
else
export CORE_UTILIZATION ?= 45
endif

# The large DMA needs more than 18,000 hold buffers at the fast corner, and at
# the default density the rows where they belong fill up before hold is met.
# Repair to the default margin still ended a few ps short at the fast corner,
# so this unit is repaired to a wider one.
ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),ond_dma-large)
export CORE_UTILIZATION  = 20
export PLACE_DENSITY     = 0.45
export HOLD_SLACK_MARGIN = 20
endif

# Hold into the large twiddle store's macro write data ended 4 ps short at the
# fast corner after routing, repaired to the default margin, so this unit is
# repaired to the DMA's wider one.
ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),ond_twiddle-large)
export HOLD_SLACK_MARGIN = 20
endif

# Macro channels: the register file has all 210 pins on one 33.6 um edge of
# M4, so the placement halo and the rows and supply straps are kept 10 um
# and 4 um clear of it for the router to reach them.
export MACRO_PLACE_HALO  = 10 10
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 4

# TIMING REPAIR
# Hold is repaired to a small positive margin at every corner
export HOLD_SLACK_MARGIN ?= 5

# REPORTS
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))unit_report.tcl
