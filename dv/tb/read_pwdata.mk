# Reads whose PWDATA changes between the setup and access phases

READ_PWDATA_SMALL := small_enable
READ_PWDATA_LARGE := large_start_read_out

# Run one case end to end with the option on: $(1) case name, $(2) build
define READ_PWDATA_TEST
TESTS += top-$(subst _,-,$(1))-read-pwdata
.PHONY: test-top-$(subst _,-,$(1))-read-pwdata
test-top-$(subst _,-,$(1))-read-pwdata:
	@echo "== top-$(subst _,-,$(1))-read-pwdata: plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)_read_pwdata
	@echo "== top-$(subst _,-,$(1))-read-pwdata: model"
	python3 dv/model/run_model.py $(CASE_ROOT)/$(1)_read_pwdata
	@echo "== top-$(subst _,-,$(1))-read-pwdata: simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_$(2).f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/$(1)_read_pwdata +read_pwdata_change=$(SEED)
	@echo "== top-$(subst _,-,$(1))-read-pwdata: accuracy"
	@if [ -s $(CASE_ROOT)/$(1)_read_pwdata/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/$(1)_read_pwdata; else echo "no columns expected"; fi
	@echo "PASS top-$(subst _,-,$(1))-read-pwdata"
endef

$(foreach case,$(READ_PWDATA_SMALL),$(eval $(call READ_PWDATA_TEST,$(case),small)))
$(foreach case,$(READ_PWDATA_LARGE),$(eval $(call READ_PWDATA_TEST,$(case),large)))
