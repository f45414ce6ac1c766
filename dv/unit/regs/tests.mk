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

# APB hold rule: each faulty transfer must stop in the register checker, both builds
APB_RULE_FILES  := -f rtl/brk_checkers.f dv/tb/brk_rsp_sva.sv dv/unit/regs/tb_apb_rule.sv
APB_RULE_FAULTS := write-data write-strobe read-address direction
APB_RULE_HELD   := APB address or direction changed between the setup and access phases
APB_RULE_WRITE  := APB write data or strobes changed between the setup and access phases

APB_RULE_MESSAGE_write-data   := $(APB_RULE_WRITE)
APB_RULE_MESSAGE_write-strobe := $(APB_RULE_WRITE)
APB_RULE_MESSAGE_read-address := $(APB_RULE_HELD)
APB_RULE_MESSAGE_direction    := $(APB_RULE_HELD)

# Run one fault ($(1)) or the legal control run (none) on one build ($(2)) into a fresh log
APB_RULE_RUN = rm -f $(REGS_OUT)/apb-rule-$(1)-$(2).log; \
  $(SIM) -f rtl/brk_$(2).f $(APB_RULE_FILES) --top tb_apb_rule --seed $(SEED) \
    $(call SIM_RANDOM_INIT,$(SEED),brk_rsp) +fault=$(1) > $(REGS_OUT)/apb-rule-$(1)-$(2).log 2>&1

# A fault run passes only when the simulation fails after the faulty transfer, with the
# expected checker message exactly once and no other error, fatal stop or failure in the log.
define APB_RULE_FAULT
TESTS += regs-apb-rule-$(1)-$(2)
.PHONY: test-regs-apb-rule-$(1)-$(2)
test-regs-apb-rule-$(1)-$(2):
	@mkdir -p $(REGS_OUT)
	@echo "== regs-apb-rule-$(1)-$(2): the checkers must stop the $(1) fault"
	@$(call APB_RULE_RUN,$(1),$(2)); status=$$$$?; log=$(REGS_OUT)/apb-rule-$(1)-$(2).log; \
	cat $$$$log; \
	if [ $$$$status -eq 0 ]; then echo "FAIL: the simulation passed the $(1) fault"; exit 1; fi; \
	grep -q "faulty transfer $(1)$$$$" $$$$log || { echo "FAIL: the testbench did not reach the fault"; exit 1; }; \
	count=$$$$(grep -c -F "$(APB_RULE_MESSAGE_$(1))" $$$$log); \
	[ "$$$$count" -eq 1 ] || { echo "FAIL: expected the checker message once, found it $$$$count times"; exit 1; }; \
	if grep -i -E "error|fatal|fail|watchdog" $$$$log | grep -v -F "$(APB_RULE_MESSAGE_$(1))"; then \
	  echo "FAIL: another failure besides the expected checker message"; exit 1; fi; \
	echo "PASS regs-apb-rule-$(1)-$(2): stopped with \"$(APB_RULE_MESSAGE_$(1))\""
endef

# The control run drives legal transfers only, reads with changing write data among them
define APB_RULE_LEGAL
TESTS += regs-apb-rule-legal-$(1)
.PHONY: test-regs-apb-rule-legal-$(1)
test-regs-apb-rule-legal-$(1):
	@mkdir -p $(REGS_OUT)
	@echo "== regs-apb-rule-legal-$(1): legal transfers must pass the checkers"
	@$(call APB_RULE_RUN,none,$(1)); status=$$$$?; log=$(REGS_OUT)/apb-rule-none-$(1).log; \
	cat $$$$log; \
	[ $$$$status -eq 0 ] || { echo "FAIL: the simulation failed"; exit 1; }; \
	grep -q "^PASS tb_apb_rule" $$$$log || { echo "FAIL: the testbench did not end"; exit 1; }; \
	if grep -i -E "error|fatal|fail|watchdog" $$$$log; then echo "FAIL: failure in the log"; exit 1; fi; \
	echo "PASS regs-apb-rule-legal-$(1)"
endef

$(foreach build,small large,$(foreach fault,$(APB_RULE_FAULTS),$(eval $(call APB_RULE_FAULT,$(fault),$(build)))))
$(foreach build,small large,$(eval $(call APB_RULE_LEGAL,$(build))))
