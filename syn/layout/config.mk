# Layout for ASAP7 of a block, or of one unit given as DESIGN_NAME
export PLATFORM = asap7
export DESIGN_NAME ?= nat_ats
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Constraints of the block being laid out, which make pnr names. A unit laid
# out alone takes those of its block, here the shaper's by default.
export SDC_FILE ?= $(abspath $(dir $(DESIGN_CONFIG))../nat_ats.sdc)

# RAM macros the wrappers can place
export ADDITIONAL_LEFS = $(foreach macro,fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 \
	fakeregfile_128x64,$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,fakeram7_128x64 fakeram7_256x256 fakeram7_2048x39 \
	fakeregfile_128x64,$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners; the macros have one Liberty view for both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
# Every macro has all its pins on one edge, on M4, so each keeps 10 um of room
# around it for the wires to them
export MACRO_PLACE_HALO = 10 10

export TNS_END_PERCENT = 100

# The register files' pins are reached from outside only, through keep-outs
# made before global routing
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(dir $(DESIGN_CONFIG))macro_access.tcl)

# Hold is repaired with margin, because detailed routing took up to 4 ps of
# hold slack that the repair after global routing had left at zero
export HOLD_SLACK_MARGIN = 10
