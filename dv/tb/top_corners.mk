# Corner cases of the requirements at the top level

CORNER_SMALL        := small_thresholds_units small_overrun small_late
CORNER_LARGE        := large_slot_move large_close_fall large_thresholds large_reset \
                       large_min_spacing large_at_min_spacing large_below_min_spacing \
                       large_overrun large_late
CORNER_REVIEW_LARGE := large_strobe_faults large_held_fade r2_large_angle_change

$(foreach case,$(CORNER_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(CORNER_LARGE),$(eval $(call TOP_TEST,$(case),large)))
$(foreach case,$(CORNER_REVIEW_LARGE),$(eval $(call REVIEW_TEST,$(case),large)))

# A sample with an OVERRUN TX0 and a cut TX1 between live samples, below the
# minimum spacing. The model's chirps must show the gap and keep the TX0 of the
# next sample waiting for the release of the sample before the gap.
TESTS += top-large-cv-overrun-cut
.PHONY: test-top-large-cv-overrun-cut
test-top-large-cv-overrun-cut:
	@echo "== top-large-cv-overrun-cut: plant"
	python3 dv/plant/make_case.py dv/tests/cases/large_cv_overrun_cut.json $(CASE_ROOT)/large_cv_overrun_cut
	@echo "== top-large-cv-overrun-cut: model"
	python3 dv/model/run_model.py $(CASE_ROOT)/large_cv_overrun_cut
	@echo "== top-large-cv-overrun-cut: ownership on the model's chirps"
	python3 dv/model/checks/overrun_cut.py dv/tests/cases/large_cv_overrun_cut.json $(CASE_ROOT)/large_cv_overrun_cut
	@echo "== top-large-cv-overrun-cut: simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_large.f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/large_cv_overrun_cut
	@echo "== top-large-cv-overrun-cut: accuracy"
	@if [ -s $(CASE_ROOT)/large_cv_overrun_cut/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/large_cv_overrun_cut; else echo "no columns expected"; fi
	@echo "PASS top-large-cv-overrun-cut"
