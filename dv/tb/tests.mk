# Top-level tests: plant, model, simulation, accuracy

TB_FILES  := -f rtl/brk_checkers.f dv/tb/brk_rsp_sva.sv dv/tb/tb_rsp.sv
CASE_ROOT := $(BUILD_DIR)/cases

TOP_SMALL := small_static small_walk small_fall_forward small_fall_side small_sit \
             small_bend small_slump small_close_fall small_faults small_reanchor \
             small_thresholds small_slot_move small_backpressure small_stall \
             small_enable small_reset
TOP_LARGE := large_eight_slots large_pair_gap

# Run one case end to end: $(1) case name, $(2) build, and for a variant of
# the case $(3) a suffix of its name and folder and $(4) its testbench options
define TOP_TEST
TESTS += top-$(subst _,-,$(1)$(3))
.PHONY: test-top-$(subst _,-,$(1)$(3))
test-top-$(subst _,-,$(1)$(3)):
	@echo "== top-$(subst _,-,$(1)$(3)): plant"
	python3 dv/plant/make_case.py dv/tests/cases/$(1).json $(CASE_ROOT)/$(1)$(3)
	@echo "== top-$(subst _,-,$(1)$(3)): model"
	python3 dv/model/run_model.py $(CASE_ROOT)/$(1)$(3)
	@echo "== top-$(subst _,-,$(1)$(3)): simulation, seed $(SEED)"
	$(SIM) -f rtl/brk_$(2).f $(TB_FILES) --top tb_rsp --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +case=$(CASE_ROOT)/$(1)$(3) $(4)
	@echo "== top-$(subst _,-,$(1)$(3)): accuracy"
	@if [ -s $(CASE_ROOT)/$(1)$(3)/exp_columns.txt ]; then python3 dv/model/check_accuracy.py $(CASE_ROOT)/$(1)$(3); else echo "no columns expected"; fi
	@echo "PASS top-$(subst _,-,$(1)$(3))"
endef

# Start from unknown register values instead of random ones, so that any
# control state left without a reset shows up as X at the outputs
TESTS += top-small-static-x
.PHONY: test-top-small-static-x
test-top-small-static-x:
	python3 dv/plant/make_case.py dv/tests/cases/small_static.json $(CASE_ROOT)/small_static_x
	python3 dv/model/run_model.py $(CASE_ROOT)/small_static_x
	$(SIM) -f rtl/brk_small.f $(TB_FILES) --top tb_rsp --seed $(SEED) +case=$(CASE_ROOT)/small_static_x
	@echo "PASS top-small-static-x"

$(foreach case,$(TOP_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(TOP_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Build the testbench with line and branch coverage (not part of make test)
define TB_COVERAGE
.PHONY: tb-coverage-$(1)
tb-coverage-$(1):
	@echo "== coverage build of the $(1) testbench"
	@mkdir -p $(BUILD_DIR)/coverage/$(1)
	verilator --binary --timing --assert --coverage --coverage-user -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_rsp -f rtl/brk_$(1).f $(TB_FILES) --Mdir $(BUILD_DIR)/coverage/$(1) -j 0
endef

$(foreach build,small large,$(eval $(call TB_COVERAGE,$(build))))
