# Flameback-DPC layout settings for OpenROAD-flow-scripts on ASAP7

FBK_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME    ?= fbk_top
export DESIGN_NICKNAME = fbk

# Netlist and constraints
# The layout starts from the synthesized netlist of the same top, so a unit
# can be laid out alone by setting DESIGN_NAME to its module.
export SYNTH_NETLIST_FILES ?= $(FBK_ROOT)/build/syn/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(FBK_ROOT)/syn/constraints.sdc

# RAM macros
# Every macro of the platform, as synthesis reads them, so that a wrapper
# that picks another size needs no change here.
FBK_MACROS = $(sort $(basename $(notdir $(wildcard \
               $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))))

export ADDITIONAL_LEFS = $(foreach macro,$(FBK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FBK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no layout, only abstracts
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The macros come with one Liberty view, which serves both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
# Every data pin of a RAM macro sits on one edge, hundreds of them on the
# wide ones. With a halo of 2 um the global route of fbk_ingress still had
# 18,000 tracks of overflow after 20 iterations, so the halo is 10 um.
export MACRO_PLACE_HALO ?= 10 10

# Macro pin edges midway between the routing tracks, see the script
export POST_MACRO_PLACE_TCL = $(FBK_ROOT)/syn/macro_snap.tcl

# The register files of the inverse transform's headers and of the egress
# FIFO also need the tracks of the layer above their pins lined up, see the
# script.
ifneq ($(filter fbk_inv fbk_egress,$(DESIGN_NAME)),)
  export FBK_SNAP_ABOVE = 1
endif

# Whole engine
# The top holds about 295,000 cells and 332 macros. Its core is drawn larger
# and less dense than a unit's, to leave channels between the macro columns,
# and the global router gets more rounds before it gives up on overflow.
ifeq ($(DESIGN_NAME),fbk_top)
  export CORE_UTILIZATION  = 30
  export PLACE_DENSITY     = 0.55
  export MACRO_PLACE_HALO  = 12 12
  export GLOBAL_ROUTE_ARGS = -congestion_iterations 50 -congestion_report_iter_step 5 -verbose
endif

# Summary of the finished layout for the report reader
export POST_FINAL_REPORT_TCL = $(FBK_ROOT)/syn/layout_summary.tcl
