# Layout of one 256 KiB slice on ASAP7

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = bw_slice
export DESIGN_NICKNAME = bw_slice_256k
export PLATFORM = asap7

export SDC_FILE = $(LAYOUT_DIR)/../bw_llc.sdc

# RAM macros of the wrappers
LAYOUT_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow and fast corners. The macro libraries have one corner only, so both corners share them.
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The second run, at 60% utilization with the macros placed by the macro placer, left
# 11,323 tracks over capacity after global routing. The data macros now sit in two tiers of facing
# pairs on the bottom edge (macros.tcl), the macro placer takes the tag and state macros, and no
# pins go on the bottom edge under the data macros.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macros.tcl
export PLACE_PINS_ARGS = -exclude bottom:*

# Cells kept out, as on the platform, but for the hold buffers HB1xp67 to HB4xp67. Each of these
# gives two to three times the delay of BUFx2, so hold repair needs fewer cells. The platform sets
# the list unconditionally, so it takes override here.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Repair the worst 5% of failing endpoints only, because the full repair of about 27,000 failing
# endpoints gained 85 ps in its first pass. Incremental repair during routing is skipped, as it stops
# the router after a clock that is missed by far. Hold is therefore repaired once, after the clock
# tree, with 10 ps in hand for the wires of the router.
export TNS_END_PERCENT = 5
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_LAST_GASP = 1
export HOLD_SLACK_MARGIN = 10

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
