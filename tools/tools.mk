# Tool commands for the Makefile

GATESYN ?= gatesyn

# Tools that the CI targets call, checked before a run starts
CI_TOOLS := verilator verilator_coverage slang $(GATESYN) poppy yosys yosys-abc sby bitwuzla eqcheck

.PHONY: tools-check
tools-check:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool is not installed" >&2; exit 1; }; \
	done
	@verilator --version
	@echo "tools-check: $(CI_TOOLS) found"

# Macros stay black boxes in the mapped elaboration
ASAP7_MACROS := fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

ELAB_RULES := --rules chip --no-latches

.PHONY: $(addprefix elab-,$(BUILDS)) elab-asap7

# Messages of reads past the end of an array (SV-276) and of writes past the end that simulators
# place elsewhere (SV-254). The tool shows 20 of one code and then notes how many more it held back.
ELAB_INDEX_CODES := SV-276|SV-254

# Fail on a read or write past the end, or on any form that the simulator runs otherwise than
# synthesis builds it (--cases)
define elab_index_check
	@test -f $(1).cases || { echo "elab $(2): $(1).cases was not written" >&2; exit 1; }
	@awk '/\[($(ELAB_INDEX_CODES))\]/ { print; if ($$1 == "Note:") { if ($$3 !~ /^[0-9]+$$/) { bad = 1 } \
	  else { count += $$3 } } else { count++ } } \
	  END { if (bad) { print "elab $(2): a note on an array end was not understood"; exit 1 } \
	  printf "elab $(2): %d reads or writes that can pass an array end\n", count; exit count > 0 }' $(1).log
	@if [ -s $(1).cases ]; then echo "elab $(2): the simulator runs these otherwise than synthesis:"; \
	  cat $(1).cases; exit 1; fi
endef

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab
	@echo "elab $*: gatesyn lint $(ELAB_RULES)"
	$(GATESYN) lint --top $(TOP) $(ELAB_RULES) --cases $(OUT)/elab/$*.cases $(BUILD_$*) -F $(RTL_LIST) \
	  > $(OUT)/elab/$*.log 2>&1 || { cat $(OUT)/elab/$*.log; exit 1; }
	$(call elab_index_check,$(OUT)/elab/$*,$*)
	@echo "elab $*: passed ($(OUT)/elab/$*.log)"

elab-asap7:
	@mkdir -p $(OUT)/elab
	@echo "elab default with ASAP7 macros: gatesyn lint $(ELAB_RULES)"
	$(GATESYN) lint --top $(TOP) $(ELAB_RULES) --cases $(OUT)/elab/asap7.cases -D$(MACRO_DEFINE) \
	  $(addprefix --blackbox ,$(ASAP7_MACROS)) $(BUILD_default) -F $(RTL_LIST) -F $(MACRO_LIST) \
	  -F $(MACRO_MODELS) > $(OUT)/elab/asap7.log 2>&1 || { cat $(OUT)/elab/asap7.log; exit 1; }
	$(call elab_index_check,$(OUT)/elab/asap7,default with ASAP7 macros)
	@echo "elab default with ASAP7 macros: passed ($(OUT)/elab/asap7.log)"

# Top-level tests on Poppy, four-state from unknown register state, with every bound checker. The
# min build runs its whole suite, the other corner builds the basic and reset tests.
FOUR_STATE_PLAN ?= min:all;odd,mid,max:top_basic,top_reset
FOUR_STATE_TESTS ?=

.PHONY: four-state
four-state:
	$(PYTHON) tools/poppy_top.py --plan "$(FOUR_STATE_PLAN)" $(if $(FOUR_STATE_TESTS),--tests $(FOUR_STATE_TESTS)) \
	  --jobs $(JOBS) --out $(OUT)/four-state --known dv/known_issues.txt
