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

# Floorplan. The 384 data macros stand in two hand-placed halves of 615.5 by 272 um at the bottom
# and top edges of the core (macros.tcl), and the rest of the slice lies in the band of 156 um
# between them. The core is set, not sized by utilization, so that both halves fit and the macro
# placer gets a fence in the band for the tag and state macros, 30 um off the left and right edges
# and 12 um off the halves. The pins stand 4 tracks apart so that they do not crowd an edge. A
# 10 um halo, and a stack of the state macros placed by hand, both left more router violations at
# the state macros' pins than this 4 um halo.
# Placement density is 0.70, because at 0.45 the placer spread the control logic through the
# channels of both halves, and setup after detailed placement ended 588 ps worse.
export DIE_AREA = 0 0 712 712
export CORE_AREA = 1 1 711 711
export PLACE_DENSITY = 0.70
export MACRO_PLACE_HALO = 4 4
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macros.tcl
export RTLMP_FENCE_LX = 30
export RTLMP_FENCE_LY = 290
export RTLMP_FENCE_UX = 681
export RTLMP_FENCE_UY = 422
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks

# Cells kept out, as on the platform, but for the hold buffers HB1xp67 to HB4xp67. Each of these
# gives two to three times the delay of BUFx2 for hold repair. The platform sets
# the list unconditionally, so it takes override here.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*

# Repair the worst 5% of failing endpoints only, because the full repair of about 27,000 failing
# endpoints gained 85 ps in its first pass. Hold is repaired with 50 ps in hand after the clock tree
# and again after global routing, as the tree grows with the wires. With 25 ps in hand, a data
# macro read into stage O's codeword ended at -4.8 ps of hold at the slow corner once the wires
# were extracted.
export TNS_END_PERCENT = 5
export SKIP_LAST_GASP = 1
export HOLD_SLACK_MARGIN = 50

# The platform has no GDS of its fakeram and fakeregfile macros and lets only the fakeram ones stay
# empty, so the merge would stop on the fakeregfile macros. Both stay empty boxes in the GDS.
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
