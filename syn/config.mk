# Layout of one unit at the layout size, DESIGN_NAME from the caller

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
HV_ROOT := $(abspath $(SYN_DIR)/..)

export PLATFORM = asap7
export DESIGN_NAME ?= hv_stage
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Netlist and constraints
SYN_BUILD ?= $(HV_ROOT)/build/syn
export SYNTH_NETLIST_FILES = $(SYN_BUILD)/layout/$(DESIGN_NAME)/$(DESIGN_NAME).v
export SDC_FILE = $(SYN_DIR)/hv_fec.sdc

# Slow and fast corners, macros in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register files that the RAM wrapper can choose
HV_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(HV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HV_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY_LB_ADDON = 0.2

# The register files of the ingress (five), of the register file (four) and of the bonded block's
# coded-output FIFO (two) stand in two columns at the sides of the core
ifneq ($(filter $(DESIGN_NAME),hv_llr_ingress hv_regs hv_bond_enc_out_alone),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_columns.tcl
export CORE_ASPECT_RATIO = 1.6
endif

# The eight of the bonded block's two deskew FIFOs stand four to a column, which needs a core more
# than twice as high as it is wide
ifeq ($(DESIGN_NAME),bond_lane_top)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_columns.tcl
export CORE_ASPECT_RATIO = 2.2

# The lanes' inputs need more than 5,000 hold buffers, near 40% of the cells, while the flow's
# repair behind the clock tree adds a fifth of the cells at most. A second repair there may add up
# to half, so the repair after global routing is left a few stragglers and not a third of the work.
export POST_CTS_TCL = $(SYN_DIR)/hold_repair.tcl
endif

# Hooks
export POST_FLOORPLAN_TCL = $(SYN_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
