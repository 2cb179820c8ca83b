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

# Top-level tests on Poppy, four-state from unknown register state, with every bound checker. CI runs
# one short test of every top-level module on min (top_perf on default, its only build) and the basic
# and reset tests on the other corner builds. A release runs the full set, the whole min suite with
# the corner builds and top_perf.
FOUR_STATE_PLAN ?= min:top_basic.smoke_every_port_and_slice,top_bursts.unsupported_bursts_answer_slverr,\
top_order.reads_on_one_port_accepted_back_to_back,top_regs.reset_values_and_write_back,top_reset.reset_alone,\
top_partition.shrunk_mask_keeps_lines_resident,top_cost.io_misses_do_not_count,\
top_thresh.thresh_init_in_partition_scope,top_cost_cores.stalling_and_covering_cores_period_256,\
top_review.four_targets_then_partial_write,top_errors.read_error_answers_by_covered_words,\
top_maint.done_after_a_failed_write_back,top_ecc.errors_in_two_slices_in_one_cycle,\
top_ecc_log.tag_errors_counted_once,top_hazards.fifth_read_replayed_twice_keeps_its_place,\
top_soak.random_mix_seed_2_write_after_fifth_read,top_stash.core_read_merged_into_stash_miss,\
top_stray.stray_responses_one_by_one,top_waypower.dirty_lines_written_back_before_power_down,\
top_wayfault.reset_clears_faults_and_reports_nothing,top_waypower_cycles.way_enable_written_around_completion,\
top_qdepth.raw_above_and_weighted_below_the_threshold,\
top_log_clear.write_back_log_clear_meets_a_report,top_reorder.stalled_b_accepts_70_writes,\
top_spec_edges.slice_status_shows_a_load_from_the_cycle_after_its_effect,\
top_wb_idle.full_line_write_hit_after_one_drained_entry,top_same_id.same_id_write_responses_in_order;\
odd,mid,max:top_basic.smoke_every_port_and_slice,top_reset.reset_alone;default:top_perf.idle_read_hit_latency
FOUR_STATE_FULL_PLAN ?= min:all;odd,mid,max:top_basic,top_reset;default:top_perf
FOUR_STATE_TESTS ?=

FOUR_STATE = $(PYTHON) tools/poppy_top.py --jobs $(JOBS) --out $(OUT)/four-state --known dv/known_issues.txt

.PHONY: four-state four-state-full
four-state:
	$(FOUR_STATE) --plan "$(FOUR_STATE_PLAN)" $(if $(FOUR_STATE_TESTS),--tests $(FOUR_STATE_TESTS),--every-module)

four-state-full:
	$(FOUR_STATE) --plan "$(FOUR_STATE_FULL_PLAN)" --every-module
