# Bracken-RSP build and test

BUILDS    := large small
BUILD_DIR ?= build
SEED      ?= 1

include tools/tools.mk

TESTS :=
-include $(sort $(wildcard dv/*/tests.mk dv/unit/*/tests.mk))

.PHONY: all lint elab test

all: lint test elab

# Lint every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "== lint $* build"
	verilator --lint-only -Wall --top-module brk_rsp -f rtl/brk_$*.f rtl/lint_waivers.vlt
	slang --top brk_rsp -Weverything -f rtl/brk_$*.f

# Read the whole design as synthesis does
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== elab $* build"
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_LINT) --top brk_rsp -f rtl/brk_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 3 $(BUILD_DIR)/elab/$*.log

# Run every registered test and summarize
test:
	python3 dv/run_tests.py --known doc/known_issues.rst $(TESTS)
