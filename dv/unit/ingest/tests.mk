# Ingest unit tests, both builds

INGEST_TB := rtl/brk_ingest_checker.sv dv/unit/ingest/tb_ingest.sv

TESTS += ingest_small ingest_large

test-ingest_small:
	$(SIM) -f rtl/brk_small.f $(INGEST_TB) --top tb_ingest --seed $(SEED)

test-ingest_large:
	$(SIM) -f rtl/brk_large.f $(INGEST_TB) --top tb_ingest --seed $(SEED)
