# Formal proofs

FORMAL_DIR     := dv/formal
FORMAL_BUILD   := $(OUT)/formal
SBY            ?= sby
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 960

# Job name, proof file and task
FORMAL_JOBS_LIST := writeback_release tag_pipe tag_pipe_reach rob_order4_order rob_order4_one_id \
  rob_order4 rob_order3 rob_order2 writeback writeback_in_flight repl_ways8 repl_ways10 repl_ways12 \
  repl_ways16 mshr3 mshr4 cost_parts2 cost_parts3
FORMAL_FILE_repl_ways8  := bw_repl.sby ways8
FORMAL_FILE_repl_ways10 := bw_repl.sby ways10
FORMAL_FILE_repl_ways12 := bw_repl.sby ways12
FORMAL_FILE_repl_ways16 := bw_repl.sby ways16
FORMAL_FILE_rob_order2  := bw_rob_order.sby entries2
FORMAL_FILE_rob_order3  := bw_rob_order.sby entries3
FORMAL_FILE_rob_order4  := bw_rob_order.sby entries4
FORMAL_FILE_rob_order4_one_id := bw_rob_order.sby entries4_one_id
FORMAL_FILE_rob_order4_order := bw_rob_order.sby entries4_order
FORMAL_FILE_writeback   := bw_writeback.sby entries
FORMAL_FILE_writeback_in_flight := bw_writeback.sby in_flight
FORMAL_FILE_writeback_release := bw_writeback.sby release
FORMAL_FILE_mshr3       := bw_mshr.sby mshrs3
FORMAL_FILE_mshr4       := bw_mshr.sby mshrs4
FORMAL_FILE_cost_parts2 := bw_cost_period.sby parts2
FORMAL_FILE_cost_parts3 := bw_cost_period.sby parts3
FORMAL_FILE_tag_pipe    := bw_tag_pipe.sby proof
FORMAL_FILE_tag_pipe_reach := bw_tag_pipe.sby reach

.PHONY: formal formal-jobs

formal:
	@mkdir -p $(FORMAL_BUILD)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(if $(IN_JOBSERVER),,-j$(FORMAL_JOBS)) --output-sync=target formal-jobs && \
	echo "formal: every proof passed in $$(( $$(date +%s) - start )) s"

formal-jobs: $(foreach j,$(FORMAL_JOBS_LIST),$(FORMAL_BUILD)/$(j).pass)

# Absolute file list with one rewrite, because the proof front end lacks $onehot
$(FORMAL_BUILD)/bw_secded_dec.sv: rtl/common/bw_secded_dec.sv
	@mkdir -p $(@D)
	sed 's/\$$onehot(syndrome)/(syndrome != '"'"'0 \&\& (syndrome \& (syndrome - 1'"'"'b1)) == '"'"'0)/' $< > $@
	@grep -q 'syndrome - 1' $@ || { echo "formal: rewrite of $< failed" >&2; exit 1; }

$(FORMAL_BUILD)/rtl.f: $(RTL_LIST) $(FORMAL_BUILD)/bw_secded_dec.sv
	@mkdir -p $(@D)
	grep -v '^//' $< | sed 's#^#$(CURDIR)/rtl/#; s#^$(CURDIR)/rtl/common/bw_secded_dec.sv#$(CURDIR)/$(FORMAL_BUILD)/bw_secded_dec.sv#' > $@
	@grep -q '$(FORMAL_BUILD)/bw_secded_dec.sv' $@ || { echo "formal: $@ lacks the rewritten decoder" >&2; exit 1; }

# Run one proof and require sby's PASS inside the time limit
$(FORMAL_BUILD)/%.pass: $(FORMAL_BUILD)/rtl.f $(FORMAL_DIR)/*.sby $(FORMAL_DIR)/*.sv $(shell grep -v '^//' $(RTL_LIST) | sed 's#^#rtl/#')
	@echo "formal $*: $(FORMAL_FILE_$*)"
	@rm -rf $@ $(FORMAL_BUILD)/$*
	@start=$$(date +%s); status=0; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_BUILD)/$* $(FORMAL_DIR)/$(FORMAL_FILE_$*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then echo "formal $*: FAIL, time-out after $$seconds s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS, rc=0)' $(FORMAL_BUILD)/$*.log; then \
	  grep -E 'Assert failed|failed assertion|summary|ERROR|error' $(FORMAL_BUILD)/$*.log | head -12; \
	  echo "formal $*: FAIL, see $(FORMAL_BUILD)/$*.log"; exit 1; fi; \
	cpu=$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$*.log | tail -1); \
	echo "formal $*: pass in $$seconds s, $${cpu:-unknown} s of processor time"
	@touch $@
