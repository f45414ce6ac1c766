# Tracker and large-build top-level tests

TRK_SMALL := trk_small_two trk_small_rebirth trk_small_reuse
TRK_LARGE := large_trk_occupants large_trk_cross large_fall_held large_trk_eight_live \
             large_trk_tx1

$(foreach case,$(TRK_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(TRK_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Tracker cases whose records are also held to the case's own checks
TRK_CHECKED_SMALL := trk_small_cross trk_small_cross_breathing trk_small_min_range \
                     trk_small_shadow trk_small_last_gap
TRK_CHECKED_LARGE := large_trk_cross_long large_trk_cross_unequal large_trk_shadow \
                     large_trk_last_gap large_trk_last_gap_hold

# Run one checked tracker case end to end: $(1) case name, $(2) build
define TRACK_TEST
TESTS += top-$(subst _,-,$(1))
.PHONY: test-top-$(subst _,-,$(1))
test-top-$(subst _,-,$(1)):
	@echo "== top-$(subst _,-,$(1)): plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): model"
	python3 dv/model/run_model.py $(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_$(2).f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): accuracy"
	@if [ -s $(CASE_ROOT)/$(1)/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/$(1); else echo "no columns expected"; fi
	@echo "== top-$(subst _,-,$(1)): case checks"
	python3 dv/model/checks/review.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)
	@echo "PASS top-$(subst _,-,$(1))"
endef

$(foreach case,$(TRK_CHECKED_SMALL),$(eval $(call TRACK_TEST,$(case),small)))
$(foreach case,$(TRK_CHECKED_LARGE),$(eval $(call TRACK_TEST,$(case),large)))

# Full-length falls and crossings through the model only (not part of make test)
.PHONY: model-full-length
model-full-length:
	python3 dv/model/full_length.py
