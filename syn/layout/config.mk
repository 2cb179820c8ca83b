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
# pairs on the bottom edge (macros.tcl), and no pins go on the bottom edge under them. The macro
# placer takes the tag and state macros, within a fence 30 um off the left, top and right edges of
# the core (1 to 620 um), and pins stand 4 tracks apart. In the third run the macro placer packed
# the state macros against the top edge, where pins crowd, and the router left 179 violations
# there. In the fourth run a 10 um halo kept the cells that far from the 210 pins of each state
# macro, and the router left 1,631 violations at their pins, so the halo is 4 um again. The fifth
# run left 1,544 there, and a sixth that stacked these macros at the right edge left 1,897 and lost
# 1 ns of setup after placement, so the macro placer keeps them.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.45
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macros.tcl
export RTLMP_FENCE_LX = 30
export RTLMP_FENCE_LY = 1
export RTLMP_FENCE_UX = 590
export RTLMP_FENCE_UY = 590
export PLACE_PINS_ARGS = -exclude bottom:* -min_distance 4 -min_distance_in_tracks

# Cells kept out, as on the platform, but for the hold buffers HB1xp67 to HB4xp67. Each of these
# gives two to three times the delay of BUFx2, so hold repair needs fewer cells. The platform sets
# the list unconditionally, so it takes override here.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Repair the worst 5% of failing endpoints only, because the full repair of about 27,000 failing
# endpoints gained 85 ps in its first pass. Hold is repaired with 10 ps in hand after the clock tree
# and again after global routing, where the third run, which skipped that repair, missed hold by
# 74 ps as the tree grew with the wires.
export TNS_END_PERCENT = 5
export SKIP_LAST_GASP = 1
export HOLD_SLACK_MARGIN = 10

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
