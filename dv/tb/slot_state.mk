# Slot state and alarm slots read every 150 cycles across a swap that frees
# slot 0, once from MOTION and once from ALARM

# Run one case end to end: $(1) case name, $(2) build
define SLOT_STATE_CASE
.PHONY: slot-state-case-$(1)
slot-state-case-$(1):
	@echo "== $(1): plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)
	@echo "== $(1): model"
	python3 dv/model/run_model.py $(CASE_ROOT)/$(1)
	@echo "== $(1): simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_$(2).f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/$(1)
	@echo "== $(1): accuracy"
	@if [ -s $(CASE_ROOT)/$(1)/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/$(1); else echo "no columns expected"; fi
	@echo "PASS $(1)"
endef

# Both cases of one build under one test
define SLOT_STATE_TEST
TESTS += top-$(1)-slot-state-swap
.PHONY: test-top-$(1)-slot-state-swap
test-top-$(1)-slot-state-swap: slot-state-case-$(1)_slot_state_swap slot-state-case-$(1)_slot_state_alarm
	@echo "PASS top-$(1)-slot-state-swap"
$(call SLOT_STATE_CASE,$(1)_slot_state_swap,$(1))
$(call SLOT_STATE_CASE,$(1)_slot_state_alarm,$(1))
endef

$(foreach build,small large,$(eval $(call SLOT_STATE_TEST,$(build))))
