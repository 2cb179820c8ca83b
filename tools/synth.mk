# Synthesis for ASAP7 at the slow corner

SYNTH_GATESYN ?= gatesyn
SYNTH_THREADS ?= 4
SYNTH_RTL ?= rtl
SYNTH_OUT ?= $(OUT)/synth
SYNTH_SDC ?= syn/bw_llc.sdc
SYNTH_STAGES ?= syn/stages.txt
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Standard cells (RVT, SS) first, then the macros
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(ASAP7_MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units: top module, parameters and modules kept as black boxes. The flat top (llc) peaks near 15 GB
# on 4 threads, so do not start it beside another large run.
SYNTH_UNITS := llc top_shell slice slice_256k ingress resp rsp_xbar regs maint cost
SYNTH_TOP_llc := bw_llc
SYNTH_PARAMS_llc := $(BUILD_default)
SYNTH_TOP_top_shell := bw_llc
SYNTH_PARAMS_top_shell := $(BUILD_default)
SYNTH_BLACKBOX_top_shell := bw_slice
SYNTH_TOP_slice := bw_slice
SYNTH_PARAMS_slice := $(BUILD_default)
SYNTH_TOP_slice_256k := bw_slice
SYNTH_PARAMS_slice_256k := -GNUM_SETS=256 -GNUM_WAYS=16 -GNUM_MSHRS=48

# Units of the layout slice kept whole for the equivalence check. The tag pipeline back end is left
# in bw_tag_pipe, because the reference cannot box a module that an interface port of its parent
# enters.
SYNTH_KEEP_slice_256k := bw_tag_pipe bw_tag_pipe_tags bw_tag_pipe_state bw_tag_pipe_decide \
  bw_mshr bw_replay_q bw_data_array bw_fill_buf bw_writeback bw_out_q bw_repl bw_cost \
  bw_ram_1rw_asap7 bw_ram_1r1w_asap7
SYNTH_TOP_ingress := bw_ingress
SYNTH_PARAMS_ingress :=
SYNTH_TOP_resp := bw_resp
SYNTH_PARAMS_resp :=
SYNTH_TOP_rsp_xbar := bw_rsp_xbar
SYNTH_PARAMS_rsp_xbar := -GNUM_SLICES=8
SYNTH_TOP_regs := bw_regs
SYNTH_PARAMS_regs := $(BUILD_default)
SYNTH_TOP_maint := bw_maint
SYNTH_PARAMS_maint := -GNUM_SLICES=8 -GNUM_WAYS=16 -GNUM_SETS=2048
SYNTH_TOP_cost := bw_cost
SYNTH_PARAMS_cost := -GNUM_PARTS=16 -GHIST_ENTRIES=16384

# Small full build for the netlist simulations, not part of make synth
SYNTH_EXTRA_UNITS := llc_min
SYNTH_TOP_llc_min := bw_llc
SYNTH_PARAMS_llc_min := $(BUILD_min)

SYNTH_FLAGS = -sdc $(SYNTH_SDC) -threads $(SYNTH_THREADS) \
  $(addprefix -lib ,$(SYNTH_LIBS)) $(addprefix -macro_lib ,$(SYNTH_MACRO_LIBS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),-dont_use '$(pattern)') -define $(MACRO_DEFINE) \
  -list $(SYNTH_RTL)/bw_llc.f -list $(SYNTH_RTL)/asap7_macros.f

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_EXTRA_UNITS))

# Run every unit, then fail if a report is missing or a unit misses the clock
synth:
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(addprefix synth-,$(SYNTH_UNITS)); \
	  status=$$?; \
	  $(PYTHON) tools/synth_summary.py $(SYNTH_OUT) $(SYNTH_UNITS) || status=1; \
	  exit $$status

$(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_EXTRA_UNITS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth $*: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(SYNTH_STAGES) || { echo "synth $*: $(SYNTH_STAGES) is missing" >&2; exit 1; }
	@rm -rf $(SYNTH_OUT)/$* && mkdir -p $(SYNTH_OUT)/$*
	@echo "synth $*: $(SYNTH_TOP_$*) $(SYNTH_PARAMS_$*) $(addprefix black box ,$(SYNTH_BLACKBOX_$*)), log in $(SYNTH_OUT)/$*/synth.log"
	$(SYNTH_GATESYN) tools/synth.tcl -top $(SYNTH_TOP_$*) -out $(SYNTH_OUT)/$* $(SYNTH_FLAGS) \
	  $(patsubst -G%,-param %,$(SYNTH_PARAMS_$*)) $(addprefix -blackbox ,$(SYNTH_BLACKBOX_$*)) \
	  $(addprefix -keep ,$(SYNTH_KEEP_$*)) > $(SYNTH_OUT)/$*/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/$*/synth.log; exit 1; }
	@echo "synth $*: done, $$(cat $(SYNTH_OUT)/$*/wns.rpt)"
	@if grep -q '^$* ' $(SYNTH_STAGES); then \
	  echo "synth $*: timing the stages listed in $(SYNTH_STAGES)"; \
	  $(SYNTH_GATESYN) tools/synth_paths.tcl -netlist $(SYNTH_OUT)/$*/netlist.v -top $(SYNTH_TOP_$*) \
	    -sdc $(SYNTH_SDC) -stages $(SYNTH_STAGES) -unit $* $(addprefix -lib ,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)) \
	    > $(SYNTH_OUT)/$*/stages.rpt 2>&1 || { tail -20 $(SYNTH_OUT)/$*/stages.rpt; exit 1; }; \
	fi
