export PLATFORM         = asap7

# One unit, synthesized alone. The caller also sets FLOW_VARIANT and
# SYNTH_NETLIST_FILES.
export DESIGN_NAME     ?= ond_bfly_array
export DESIGN_NICKNAME  = ondangwa
export SDC_FILE         = $(dir $(DESIGN_CONFIG))constraint.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2

# The macros have no GDS of their own.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# Units built around macros get more room: a 2048x39 macro is 167 um tall, and
# the scratchpad's register files leave M4 congested at 45%.
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.60
ifeq ($(DESIGN_NAME),ond_twiddle)
export CORE_UTILIZATION ?= 20
else ifeq ($(DESIGN_NAME),ond_scratchpad)
export CORE_UTILIZATION ?= 30
else
export CORE_UTILIZATION ?= 45
endif
