# Protocol models of the slice

PROTOCOL_DIR   := dv/protocol
PROTOCOL_BUILD := build/protocol
RUMUR          ?= rumur
MODEL_CC       ?= cc
MODEL_CFLAGS   ?= -O2 -mcx16
MODEL_THREADS  ?= 2
MODEL_TIMEOUT  ?= 300

PROTOCOL_MODELS := slice_message slice_pipeline slice_maint
RUMUR_FLAGS     := --deadlock-detection off --pack-state off --threads $(MODEL_THREADS)

.PHONY: model model-variants

$(PROTOCOL_BUILD):
	mkdir -p $@

# Generate and compile a verifier
$(PROTOCOL_BUILD)/%.c: $(PROTOCOL_BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(PROTOCOL_BUILD)/%.bin: $(PROTOCOL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(PROTOCOL_BUILD)/%.m: $(PROTOCOL_DIR)/%.m | $(PROTOCOL_BUILD)
	cp $< $@

# Switch on set ops, clean-invalidate and the done check in the pipeline model, with two requests
$(PROTOCOL_BUILD)/slice_maint.m: $(PROTOCOL_DIR)/slice_pipeline.m | $(PROTOCOL_BUILD)
	sed -e 's/^  MAINT_FULL: false;/  MAINT_FULL: true;/' -e 's/^  REQUEST_BUDGET: 3;/  REQUEST_BUDGET: 2;/' $< > $@
	grep -q '^  MAINT_FULL: true;' $@
	grep -q '^  REQUEST_BUDGET: 2;' $@

# Run one verifier and require a clean finish inside the time limit
$(PROTOCOL_BUILD)/%.pass: $(PROTOCOL_BUILD)/%.bin
	@echo "model $*: checking (limit $(MODEL_TIMEOUT) s)"
	@rm -f $@
	@status=0; timeout $(MODEL_TIMEOUT) ./$< > $(PROTOCOL_BUILD)/$*.log 2>&1 || status=$$?; \
	grep -E "states, .* rules fired" $(PROTOCOL_BUILD)/$*.log | tail -1 | sed 's/^[[:space:]]*/model $*: /'; \
	if [ $$status -eq 124 ]; then echo "model $*: FAIL, time-out"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(PROTOCOL_BUILD)/$*.log; then \
	  grep -A3 "error trace for the error\|violated" $(PROTOCOL_BUILD)/$*.log | head -8; \
	  echo "model $*: FAIL, see $(PROTOCOL_BUILD)/$*.log"; exit 1; fi
	@echo "model $*: pass"
	@touch $@

model: $(foreach m,$(PROTOCOL_MODELS),$(PROTOCOL_BUILD)/$(m).pass)
	@echo "model: all protocol models pass"

# Earlier rules must fail. Arguments: model, constant, expected text.
define protocol_variant
$(PROTOCOL_BUILD)/$(1)__$(2).m: $(PROTOCOL_BUILD)/$(1).m | $(PROTOCOL_BUILD)
	sed 's/^  $(2): false;/  $(2): true;/' $$< > $$@
	grep -q '^  $(2): true;' $$@

$(PROTOCOL_BUILD)/$(1)__$(2).fails: $(PROTOCOL_BUILD)/$(1)__$(2).bin
	@echo "variant $(1) $(2): expecting \"$(3)\""
	@rm -f $$@
	@status=0; timeout $(MODEL_TIMEOUT) ./$$< > $(PROTOCOL_BUILD)/$(1)__$(2).log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 124 ]; then echo "variant $(1) $(2): FAIL, time-out"; exit 1; fi; \
	if [ $$$$status -eq 0 ] || ! grep -q "$(3)" $(PROTOCOL_BUILD)/$(1)__$(2).log; then \
	  echo "variant $(1) $(2): FAIL, expected failure not seen"; exit 1; fi
	@echo "variant $(1) $(2): fails as expected"
	@touch $$@

PROTOCOL_VARIANT_RESULTS += $(PROTOCOL_BUILD)/$(1)__$(2).fails
endef

$(eval $(call protocol_variant,slice_message,SELF_FILL_WAY_NOT_PENDING,one MSHR per way))
$(eval $(call protocol_variant,slice_message,LINE_REPLAY_WAITS_FOR_FILL,every request answered))
$(eval $(call protocol_variant,slice_message,MAINT_IGNORES_MSHR,no dirty data lost))
$(eval $(call protocol_variant,slice_message,WB_FREED_AT_B,freed before its copy was read))
$(eval $(call protocol_variant,slice_message,READ_VALUE_AT_OWN_COMMIT,committed after the read))
$(eval $(call protocol_variant,slice_pipeline,SELF_FILL_WAY_NOT_PENDING,one MSHR per way))
$(eval $(call protocol_variant,slice_pipeline,LINE_REPLAY_WAITS_FOR_FILL,every request answered))
$(eval $(call protocol_variant,slice_pipeline,MAINT_IGNORES_MSHR,no dirty data lost))
$(eval $(call protocol_variant,slice_pipeline,NO_RECHECK_IN_D,one MSHR per line))
$(eval $(call protocol_variant,slice_pipeline,WB_FREED_IN_B_CYCLE,copy ordered from a free write-back entry))
$(eval $(call protocol_variant,slice_maint,DONE_WITHOUT_B,done before its write-backs reached memory))
$(eval $(call protocol_variant,slice_maint,SET_OP_SKIPS_PENDING,done before its write-backs reached memory))
$(eval $(call protocol_variant,slice_maint,MAINT_WB_NOT_RECHECKED,other than the latest committed write))

model-variants: $(PROTOCOL_VARIANT_RESULTS)
	@echo "model-variants: every earlier rule fails as expected"

.PRECIOUS: $(PROTOCOL_BUILD)/%.m $(PROTOCOL_BUILD)/%.c $(PROTOCOL_BUILD)/%.bin
