# Coverage closure cases and the coverage flow

include dv/cov/cov.mk

COV_CASES_SMALL := cov_small_timeline cov_small_reanchor_load
COV_CASES_LARGE := cov_large_timeline cov_large_reanchor_load

# Run one case end to end: $(1) case name, $(2) build. The testbench files
# come from dv/tb/tests.mk, which is read after this file, so they expand late.
define COV_CASE
TESTS += top-$(subst _,-,$(1))
.PHONY: test-top-$(subst _,-,$(1))
test-top-$(subst _,-,$(1)):
	@echo "== top-$(subst _,-,$(1)): plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $$(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): model"
	python3 dv/model/run_model.py $$(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): simulation, seed $$(SEED)"
	$$(SIM) -f rtl/brk_$(2).f $$(TB_FILES) --top tb_rsp --seed $$(SEED) $$(call SIM_RANDOM_INIT,$$(SEED),brk_rsp) +case=$$(CASE_ROOT)/$(1)
	@echo "== top-$(subst _,-,$(1)): accuracy"
	@if [ -s $$(CASE_ROOT)/$(1)/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $$(CASE_ROOT)/$(1); else echo "no columns expected"; fi
	@echo "PASS top-$(subst _,-,$(1))"
endef

$(foreach case,$(COV_CASES_SMALL),$(eval $(call COV_CASE,$(case),small)))
$(foreach case,$(COV_CASES_LARGE),$(eval $(call COV_CASE,$(case),large)))
