# Register file test on the small build with the ADC idle

REGS_OUT = $(BUILD_DIR)/regs

TESTS += regs

test-regs:
	@mkdir -p $(REGS_OUT)
	gcc -O2 -Wall -Wextra -Werror -Isw -o $(REGS_OUT)/regs_table dv/unit/regs/regs_table.c
	$(REGS_OUT)/regs_table > $(REGS_OUT)/regs_table.txt
	$(SIM) -f rtl/brk_small.f rtl/brk_regs_checker.sv rtl/brk_event_checker.sv rtl/brk_fifo_checker.sv dv/unit/regs/tb_regs.sv --top tb_regs --seed $(SEED) +table=$(REGS_OUT)/regs_table.txt

# Register header against the specification's tables
TESTS += regs-header

test-regs-header:
	python3 dv/unit/regs/check_header.py --spec doc/interface.rst --header sw/brk_rsp_regs.h --out $(REGS_OUT)

# Register map, status rules, run control and reset from the specification, both builds
REGS_SPEC_FILES := -f rtl/brk_checkers.f dv/tb/brk_rsp_sva.sv dv/unit/regs/tb_regs_spec.sv

define REGS_SPEC_TEST
TESTS += regs-spec-$(1)-$(2)
.PHONY: test-regs-spec-$(1)-$(2)
test-regs-spec-$(1)-$(2):
	$(SIM) -f rtl/brk_$(2).f $(REGS_SPEC_FILES) --top tb_regs_spec --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +part=$(1)
endef

REGS_SPEC_PARTS := map status slots sticky meet start cancel stop-before stop-at stop-after reset reset-short \
                   reset-held w1c irq anchored busy busy-start read-data
$(foreach build,small large,$(foreach part,$(REGS_SPEC_PARTS),$(eval $(call REGS_SPEC_TEST,$(part),$(build)))))
