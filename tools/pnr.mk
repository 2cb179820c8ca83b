# Layout of the 256 KiB slice with laypnr under OpenROAD-flow-scripts

PNR_LAYPNR ?= $(shell command -v laypnr)
PNR_YOSYS ?= $(shell command -v yosys)
PNR_UNIT := slice_256k
PNR_THREADS ?= 4
PNR_WORK := $(OUT)/pnr
PNR_CONFIG := syn/layout/config.mk
PNR_NETLIST := $(SYNTH_OUT)/$(PNR_UNIT)/netlist.v
PNR_REPORTS := $(PNR_WORK)/reports/asap7/bw_slice_256k/base

.PHONY: pnr pnr-flow pnr-report

# Synthesize the slice, lay it out, then read the sign-off figures
pnr: synth-$(PNR_UNIT)
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-flow
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-report

pnr-flow:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(PNR_LAYPNR)" || { echo "pnr: laypnr is not on PATH" >&2; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing" >&2; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "pnr: laying out $(PNR_NETLIST) on $(PNR_THREADS) threads, logs in $(PNR_WORK)/logs"
	cd $(PNR_WORK) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_WORK) \
	  OPENROAD_EXE=$(PNR_LAYPNR) YOSYS_EXE=$(PNR_YOSYS) NUM_CORES=$(PNR_THREADS) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) finish > $(CURDIR)/$(PNR_WORK)/flow.log 2>&1 \
	  || { tail -30 $(CURDIR)/$(PNR_WORK)/flow.log; exit 1; }
	@echo "pnr: flow finished"

pnr-report:
	$(PYTHON) syn/layout/report.py $(PNR_REPORTS) $(PNR_CONFIG)
