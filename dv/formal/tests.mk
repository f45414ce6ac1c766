# Formal properties in simulation

TESTS += formal_sva_ingest

# The ingest unit test with the proofs' assertions bound in, which also checks
# the timeline contract that the ingest proof assumes
test-formal_sva_ingest:
	$(SIM) -f rtl/brk_small.f rtl/brk_ingest_checker.sv dv/formal/brk_formal_sva.sv dv/unit/ingest/tb_ingest.sv --top tb_ingest --seed $(SEED)

# The register tests of the specification with the proofs' assertions bound
# in, on the parts that reach the response map, held transfers and the active set
FORMAL_SVA_REGS_PARTS := map meet start stop-at reset reset-held busy

define FORMAL_SVA_REGS_TEST
TESTS += formal_sva_regs-$(1)

test-formal_sva_regs-$(1):
	$$(foreach part,$$(FORMAL_SVA_REGS_PARTS),$$(SIM) -f rtl/brk_$(1).f $$(REGS_SPEC_FILES) dv/formal/brk_formal_sva.sv --top tb_regs_spec --seed $$(SEED) $$(call SIM_RANDOM_INIT,$$(SEED),brk_rsp) +part=$$(part) && ) true
endef

$(foreach build,small large,$(eval $(call FORMAL_SVA_REGS_TEST,$(build))))
