# Tool commands for the Makefile

GATESYN ?= gatesyn

# Macros stay black boxes in the mapped elaboration
ASAP7_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

ELAB_RULES := --rules chip --no-latches

.PHONY: $(addprefix elab-,$(BUILDS)) elab-asap7
$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elab $*: gatesyn lint $(ELAB_RULES)"
	$(GATESYN) lint --top $(TOP) $(ELAB_RULES) $(BUILD_$*) -F $(RTL_LIST) > $(OUT)/elab/$*.log 2>&1 \
	  || { cat $(OUT)/elab/$*.log; exit 1; }
	@echo "elab $*: passed, $$(grep -c SV-276 $(OUT)/elab/$*.log || true) reads that can pass an array end ($(OUT)/elab/$*.log)"

elab-asap7:
	@mkdir -p $(OUT)/elab
	@echo "elab default with ASAP7 macros: gatesyn lint $(ELAB_RULES)"
	$(GATESYN) lint --top $(TOP) $(ELAB_RULES) -D$(MACRO_DEFINE) $(addprefix --blackbox ,$(ASAP7_MACROS)) \
	  $(BUILD_default) -F $(RTL_LIST) -F $(MACRO_LIST) -F $(MACRO_MODELS) > $(OUT)/elab/asap7.log 2>&1 \
	  || { cat $(OUT)/elab/asap7.log; exit 1; }
	@echo "elab default with ASAP7 macros: passed"


# Top-level tests on Poppy, four-state from unknown register state, with every bound checker. The
# corner builds run their whole suites, the large builds the basic and reset tests.
FOUR_STATE_PLAN := min,odd:all;default,mid,max:top_basic,top_reset

.PHONY: four-state
four-state:
	$(PYTHON) tools/poppy_top.py --plan "$(FOUR_STATE_PLAN)" --jobs $(JOBS) --out $(OUT)/four-state \
	  --known dv/known_issues.txt
