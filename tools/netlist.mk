# Netlist simulation with Poppy and equivalence with eqcheck

POPPY ?= poppy
NETLIST_UNIT := llc_min
NETLIST_BUILD := min
NETLIST_FILE := $(SYNTH_OUT)/$(NETLIST_UNIT)/netlist.v
NETLIST_OUT := $(OUT)/netlist
NETLIST_TEST ?= top_basic.smoke_every_port_and_slice
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_CELLS = $(sort $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v)) $(NETLIST_CELL_DIR)/empty.v

.PHONY: netlist netlist-reset netlist-top equiv

# Synthesize the small full build, then run the reset check and one top-level test on it
netlist: synth-$(NETLIST_UNIT)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k netlist-reset netlist-top

netlist-reset:
	@test -f $(NETLIST_FILE) || { echo "netlist reset: $(NETLIST_FILE) is missing" >&2; exit 1; }
	@test -f $(NETLIST_CELL_DIR)/empty.v || { echo "netlist reset: no cell models in $(NETLIST_CELL_DIR)" >&2; exit 1; }
	@mkdir -p $(NETLIST_OUT)/reset
	@echo "netlist reset: $(NETLIST_FILE) from unknown state, log in $(NETLIST_OUT)/reset/sim.log"
	$(POPPY) sim rtl/pkg/bw_pkg.sv $(NETLIST_FILE) -F rtl/asap7_models.f $(NETLIST_CELLS) \
	  dv/gate/bw_llc_reset_tb.sv -nospecify --top bw_llc_reset_tb --timescale 1ns/1ps \
	  $(filter -GNUM_SLICES=% -GNUM_WAYS=%,$(BUILD_$(NETLIST_BUILD))) > $(NETLIST_OUT)/reset/sim.log 2>&1 \
	  || { tail -20 $(NETLIST_OUT)/reset/sim.log; exit 1; }
	@grep '^reset: ' $(NETLIST_OUT)/reset/sim.log
	@grep -q '^reset: PASSED' $(NETLIST_OUT)/reset/sim.log

netlist-top:
	$(PYTHON) tools/netlist_top.py --netlist $(NETLIST_FILE) --build $(NETLIST_BUILD) \
	  --test $(NETLIST_TEST) --flow-home $(FLOW_HOME) --out $(NETLIST_OUT)/top

# Prove the routed netlist of the layout equal to the RTL of the 256 KiB slice, unit by unit. Each
# job gets its own wall and memory budget, and one that runs out of either fails.
EQUIV_WALL ?= 900
EQUIV_MEMORY ?= 5
EQUIV_JOBS ?= 1
PNR_RESULTS := $(PNR_WORK)/results/asap7/bw_slice_256k/base

equiv:
	$(PYTHON) tools/layout_equiv.py --netlist $(PNR_RESULTS)/6_final.v --layout-input $(PNR_RESULTS)/1_2_yosys.v \
	  --synth-netlist $(PNR_NETLIST) --units $(SYNTH_OUT)/$(PNR_UNIT)/units.v --top bw_slice \
	  $(patsubst -G%,--param %,$(SYNTH_PARAMS_$(PNR_UNIT))) --flow-home $(FLOW_HOME) \
	  --wall $(EQUIV_WALL) --memory $(EQUIV_MEMORY) --jobs $(EQUIV_JOBS) --out $(OUT)/equiv
