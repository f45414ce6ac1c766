# Bracken-RSP build and test

BUILDS    := large small
BUILD_DIR ?= build
SEED      ?= 1

.DEFAULT_GOAL := all

include tools/tools.mk

# Order make targets by the CPU seconds in dv/run_times.tsv, the longest first
LONGEST_FIRST = $(shell python3 -c "import sys; sys.path.insert(0, 'dv'); import run_tests; \
                  print(' '.join(run_tests.longest_first(sys.argv[1:], run_tests.read_times())))" $(1))

TESTS :=
# The top-level fragment defines TOP_TEST, which the other top-level fragments use
-include dv/tb/tests.mk
-include $(filter-out dv/tb/tests.mk,$(sort $(wildcard dv/*/tests.mk dv/tb/*.mk dv/unit/*/tests.mk)))

# Proofs (coverage comes in with its test fragment)
-include dv/formal/formal.mk

.PHONY: all lint elab test synth mutants lint-illegal elab-illegal

all: lint test elab

ILLEGAL_BUILD_STOP := brk_rsp_build_must_be_2tx_512_8slots_or_1tx_256_2slots

# Lint every shipped build, then check that an illegal build stops. Unused
# signals and widths are Verilator's part (-Wall with the waivers in
# rtl/lint_waivers.vlt); slang adds its extra and conversion checks.
lint: $(addprefix lint-,$(BUILDS)) lint-illegal

lint-%:
	@echo "== lint $* build"
	verilator --lint-only -Wall --top-module brk_rsp -f rtl/brk_$*.f rtl/lint_waivers.vlt
	slang --top brk_rsp -Wextra -Wconversion -Werror -f rtl/brk_$*.f

lint-illegal:
	@echo "== lint of an illegal parameter set must stop"
	@mkdir -p $(BUILD_DIR)/lint
	@sed 's/-GNUM_SLOTS=2/-GNUM_SLOTS=4/' rtl/brk_small.f > $(BUILD_DIR)/lint/illegal.f
	@! verilator --lint-only --top-module brk_rsp -f $(BUILD_DIR)/lint/illegal.f > $(BUILD_DIR)/lint/illegal_verilator.log 2>&1
	@grep -q $(ILLEGAL_BUILD_STOP) $(BUILD_DIR)/lint/illegal_verilator.log
	@! slang --top brk_rsp -f $(BUILD_DIR)/lint/illegal.f > $(BUILD_DIR)/lint/illegal_slang.log 2>&1
	@grep -q $(ILLEGAL_BUILD_STOP) $(BUILD_DIR)/lint/illegal_slang.log
	@echo "   stopped with the build message in both linters"

# Read the whole design as synthesis does, then check that an illegal build stops
elab: $(addprefix elab-,$(BUILDS)) elab-illegal

elab-illegal: lint-illegal
	@echo "== elaboration of an illegal parameter set must stop"
	@mkdir -p $(BUILD_DIR)/elab
	@! $(ELAB_LINT) --top brk_rsp -f $(BUILD_DIR)/lint/illegal.f > $(BUILD_DIR)/elab/illegal.log 2>&1
	@grep -q $(ILLEGAL_BUILD_STOP) $(BUILD_DIR)/elab/illegal.log
	@echo "   stopped with the build message"

elab-%:
	@echo "== elab $* build"
	@mkdir -p $(BUILD_DIR)/elab
	$(ELAB_LINT) --top brk_rsp -f rtl/brk_$*.f > $(BUILD_DIR)/elab/$*.log 2>&1 || { cat $(BUILD_DIR)/elab/$*.log; exit 1; }
	@tail -n 3 $(BUILD_DIR)/elab/$*.log

# Run every registered test and summarize
test:
	python3 dv/run_tests.py --known doc/known_issues.rst $(TESTS)

# Keep the CPU times of the last tests and mutants, which order later runs
.PHONY: run-times
run-times:
	python3 dv/run_tests.py --merge-times $(BUILD_DIR)

synth: $(addprefix synth-,$(BUILDS))

# Apply each drawn mutant to a copy of the tree and run the test that must catch it
.PHONY: mutants-table mutants-tx1-correction-off

mutants: mutants-table mutants-tx1-correction-off

mutants-table:
	python3 dv/mutants/mutants.py run

mutants-tx1-correction-off:
	bash dv/mutants/tx1_correction_off.sh
