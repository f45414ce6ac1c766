# Design-review cases: plant, model, simulation, accuracy, case checks

REVIEW_SMALL := dr_enable_restart dr_partial_ring dr_slot_reprogram dr_thresholds_short \
                r2_centre_span r2_outage r2_angle_change r2_sit_arm r2_held_miss
REVIEW_LARGE := dr_tx0_missing

# Run one review case end to end: $(1) case name, $(2) build
define REVIEW_TEST
TESTS += top-$(subst _,-,$(1))
.PHONY: test-top-$(subst _,-,$(1))
test-top-$(subst _,-,$(1)):
	@echo "== top-$(subst _,-,$(1)): plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): model"
	python3 dv/model/checks/moved_writes.py $(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_$(2).f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): accuracy"
	@if [ -s $(CASE_ROOT)/$(1)/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/$(1); else echo "no columns expected"; fi
	@echo "== top-$(subst _,-,$(1)): case checks"
	python3 dv/model/checks/review.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)
	@echo "PASS top-$(subst _,-,$(1))"
endef

$(foreach case,$(REVIEW_SMALL),$(eval $(call REVIEW_TEST,$(case),small)))
$(foreach case,$(REVIEW_LARGE),$(eval $(call REVIEW_TEST,$(case),large)))
