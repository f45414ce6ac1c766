# Formal proofs

FORMAL_DIR    = $(abspath $(BUILD_DIR))/formal
FORMAL_PROOFS = fifo event regs stream ingest bf stft feat clutter

# Tasks of each proof, empty for a proof without tasks
FORMAL_TASKS_fifo   = flops3 flops4 ram
FORMAL_TASKS_event  = small large
FORMAL_TASKS_regs   = small large
FORMAL_TASKS_stream = beats256 beats512
FORMAL_TASKS_ingest = small large
FORMAL_TASKS_bf     = bmc cover
FORMAL_TASKS_stft   = small large
FORMAL_TASKS_feat   = small large
FORMAL_TASKS_clutter = small large

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "== every proof passed: $(FORMAL_PROOFS)"

# Run each task in a fresh folder and fail on anything but PASS, so an
# undecided proof or a missing tool stops the target
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	for task in $(or $(FORMAL_TASKS_$*),-); do \
	  name=$*; [ "$$task" = "-" ] && task= || name=$*_$$task; \
	  echo "== proof $$name"; \
	  rm -rf $(FORMAL_DIR)/$$name; \
	  (cd dv/formal && sby -f -d $(FORMAL_DIR)/$$name $*.sby $$task > /dev/null 2>&1); \
	  if [ -f $(FORMAL_DIR)/$$name/logfile.txt ]; then \
	    grep -E "summary: (Elapsed clock|successful|failed|  failed)|DONE" $(FORMAL_DIR)/$$name/logfile.txt | sed 's/^SBY [ 0-9:]*//'; \
	  else \
	    echo "   no log: the prover did not start"; \
	  fi; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$name/logfile.txt 2>/dev/null || status=1; \
	done; \
	exit $$status
