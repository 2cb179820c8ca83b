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

# Floorplan. At 40% utilization the data macros spread over 400 by 650 um and the read of the data
# array missed the clock by 1.2 ns after placement. This smaller die missed by 3.2 ns after placement
# and by 1.0 ns after the clock tree and repair.
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Repair the worst 5% of failing endpoints only, because the full repair of about 27,000 failing
# endpoints gained 85 ps in its first pass. Incremental repair during routing is skipped, as it stops
# the router after a clock that is missed by far.
export TNS_END_PERCENT = 5
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_LAST_GASP = 1

# Sign-off figures
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
