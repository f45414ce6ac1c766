# Formal proofs

FORMAL_DIR    = $(abspath $(BUILD_DIR))/formal

# Proofs with the longest first, so that they start first under make -j
FORMAL_PROOFS = bf stream ingest event fifo regs clutter stft feat

# Tasks of each proof, empty for a proof without tasks
FORMAL_TASKS_fifo   = flops3 flops4 ram
FORMAL_TASKS_event  = small large
FORMAL_TASKS_regs   = small large
FORMAL_TASKS_stream = beats256 beats512
FORMAL_TASKS_ingest = small large
FORMAL_TASKS_bf     = cover bmc
FORMAL_TASKS_stft   = small large
FORMAL_TASKS_feat   = small large
FORMAL_TASKS_clutter = small large

# Proof runs, one per task or one for a proof without tasks
formal_runs = $(if $(FORMAL_TASKS_$(1)),$(addprefix $(1)_,$(FORMAL_TASKS_$(1))),$(1))
FORMAL_RUNS = $(foreach proof,$(FORMAL_PROOFS),$(call formal_runs,$(proof)))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-run-,$(FORMAL_RUNS))

# Run the tasks side by side under make -j
formal:
	@$(MAKE) --no-print-directory $(addprefix formal-run-,$(FORMAL_RUNS))
	@echo "== every proof passed: $(FORMAL_PROOFS)"

$(foreach proof,$(FORMAL_PROOFS),$(eval formal-$(proof): $(addprefix formal-run-,$(call formal_runs,$(proof)))))

# Run one task in a fresh folder and fail on anything but PASS, so an
# undecided proof or a missing tool stops the target. The lines of a task
# are printed together once it ends.
$(addprefix formal-run-,$(FORMAL_RUNS)): formal-run-%:
	@mkdir -p $(FORMAL_DIR)
	@proof=$(firstword $(subst _, ,$*)); task=$(word 2,$(subst _, ,$*)); \
	rm -rf $(FORMAL_DIR)/$*; start=$$(date +%s); \
	(cd dv/formal && sby -f -d $(FORMAL_DIR)/$* $$proof.sby $$task > /dev/null 2>&1); \
	lines=$$(echo "== proof $* ($$(( $$(date +%s) - start )) s)"; \
	  if [ -f $(FORMAL_DIR)/$*/logfile.txt ]; then \
	    grep -E "summary: (Elapsed clock|successful|failed|  failed)|DONE" $(FORMAL_DIR)/$*/logfile.txt | sed 's/^SBY [ 0-9:]*//'; \
	  else \
	    echo "   no log: the prover did not start"; \
	  fi); \
	echo "$$lines"; \
	grep -q "DONE (PASS" $(FORMAL_DIR)/$*/logfile.txt 2>/dev/null
