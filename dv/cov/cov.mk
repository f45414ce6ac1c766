# Line and branch coverage of the RTL in Verilator

COV_DIR     ?= $(BUILD_DIR)/coverage
COV_JOBS    ?= $(shell nproc)
COV_TIMEOUT ?= 1500
COV_SIM      = python3 dv/cov/cov_sim.py --work $(COV_DIR)/obj --data $(COV_DIR)/data --
COV_UNITS    = bf_% clutter_% event_% mem mem_macros feat_% fft_sdf_% rfft_% ingest_% regs \
               stft_% track_%

# Take every top-level case and every unit test that runs a testbench. The X start
# state of top-small-static-x does not exist in Verilator, so that run would
# repeat top-small-static. The register test drops and raises the APB select
# from two task calls in one time step, which Verilator mishandles, so it is
# left out; the top-level cases measure the register file.
COV_SKIP     = top-small-static-x regs
COV_TESTS    = $(filter-out $(COV_SKIP),$(filter top-%,$(TESTS)) $(filter $(COV_UNITS),$(TESTS)))

# Tests listed as failing tests in the known issues still give their coverage,
# and their failure does not fail the run, as in make test. The list is read
# only when a coverage run needs it.
COV_KNOWN    = $(shell python3 -c "import sys; sys.path.insert(0, 'dv'); import run_tests; from pathlib import Path; print(' '.join(sorted(name[5:] for name in run_tests.known_failures(Path('doc/known_issues.rst')))))")

.PHONY: coverage coverage-report coverage-list check

# Under a make -j of its own, the runs share that make's job slots
COV_PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(COV_JOBS))
COV_SLOTS    = $(if $(COV_PARALLEL),$(COV_JOBS) at a time,in the slots of make -j)

# Run every test in Verilator, the longest first, then merge and report
coverage:
	@echo "== coverage: $(words $(COV_TESTS)) tests, $(COV_SLOTS), data in $(COV_DIR)"
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs $(COV_DIR)/work
	@rm -f $(COV_DIR)/obj/*/built
	@mkdir -p $(COV_DIR)/data $(COV_DIR)/logs
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(COV_PARALLEL) $(call LONGEST_FIRST,$(addprefix cov-run-,$(COV_TESTS))); runs=$$?; \
	echo "== coverage: runs took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report || exit 1; \
	if [ $$runs -ne 0 ]; then echo "coverage: FAIL, see the failed runs above"; exit 1; fi

# Merge the data already in $(COV_DIR)/data and print the figures
coverage-report:
	python3 dv/cov/cov_report.py --data $(COV_DIR)/data --exclude dv/cov/exclusions.txt \
	  --points dv/cov/cover_points.txt --out $(COV_DIR)/report $(COV_REPORT_RUNS)

# Run every test once, and for the tests that coverage takes run Verilator
# right after the simulator on copies of the same case folders. The plant,
# the model and the checks after the simulation then run once per test, not
# once for the test and again for its coverage run.
COV_BOTH_SIM = python3 dv/cov/cov_sim.py --work $(COV_DIR)/obj --data $(COV_DIR)/data \
               --simulator "$(SIM)" $(SIM_COVERAGE_SKIP) --

check:
	@echo "== check: $(words $(TESTS)) tests, $(words $(COV_TESTS)) of them also with coverage, data in $(COV_DIR)"
	@rm -rf $(COV_DIR)/data $(COV_DIR)/logs $(COV_DIR)/work
	@rm -f $(COV_DIR)/obj/*/built
	@mkdir -p $(COV_DIR)/data
	@python3 dv/run_tests.py --known doc/known_issues.rst --coverage-sim '$(COV_BOTH_SIM)' \
	  --coverage-tests "$(COV_TESTS)" $(TESTS); echo $$? > $(COV_DIR)/tests.status
	@$(MAKE) --no-print-directory coverage-report \
	  COV_REPORT_RUNS='--runs "$(COV_TESTS)" --known doc/known_issues.rst'
	@exit $$(cat $(COV_DIR)/tests.status)

coverage-list:
	@for test in $(COV_TESTS); do echo $$test; done

# Run one test's own recipe with the Verilator stand-in for the simulator.
# Verilator starts every register at zero, so the random start state is left out.
cov-run-%:
	@echo "-- coverage run of $*"
	@start=$$(date +%s); \
	COV_TEST=$* timeout $(COV_TIMEOUT) $(MAKE) --no-print-directory test-$* \
	  BUILD_DIR=$(COV_DIR)/work SIM="$(COV_SIM)" SIM_RANDOM_INIT= \
	  > $(COV_DIR)/logs/$*.log 2>&1 \
	  || { echo "   FAIL $* after $$(( $$(date +%s) - start )) s, log $(COV_DIR)/logs/$*.log"; \
	       tail -n 12 $(COV_DIR)/logs/$*.log | sed 's/^/   | /'; \
	       if echo " $(COV_KNOWN) " | grep -q " $* "; then echo "   listed as a failing test"; exit 0; fi; \
	       exit 1; }; \
	echo "   pass $* ($$(( $$(date +%s) - start )) s)"
