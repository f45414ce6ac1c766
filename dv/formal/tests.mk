# Formal properties in simulation

TESTS += formal_sva_ingest

# The ingest unit test with the proofs' assertions bound in, which also checks
# the timeline contract that the ingest proof assumes
test-formal_sva_ingest:
	$(SIM) -f rtl/brk_small.f rtl/brk_ingest_checker.sv dv/formal/brk_formal_sva.sv dv/unit/ingest/tb_ingest.sv --top tb_ingest --seed $(SEED)
