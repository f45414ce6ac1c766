# Feature unit tests, vectors from the Python model

FEAT_VECTORS = $(BUILD_DIR)/unit/feat

TESTS += feat_large feat_small feat_large_drop feat_small_drop feat_code

test-feat_large:
	python3 dv/unit/feat/gen_feat.py --slots 8 --hops 12 --seed $(SEED) --out $(FEAT_VECTORS)/large
	$(SIM) -f rtl/brk_large.f rtl/brk_feat_checker.sv dv/unit/feat/tb_feat.sv --top tb_feat --seed $(SEED) +vectors=$(FEAT_VECTORS)/large

test-feat_small:
	python3 dv/unit/feat/gen_feat.py --slots 2 --hops 40 --seed $(SEED) --out $(FEAT_VECTORS)/small
	$(SIM) -f rtl/brk_small.f rtl/brk_feat_checker.sv dv/unit/feat/tb_feat.sv --top tb_feat --seed $(SEED) +vectors=$(FEAT_VECTORS)/small

test-feat_large_drop:
	python3 dv/unit/feat/gen_feat.py --slots 8 --hops 12 --seed $$(( $(SEED) + 100 )) --out $(FEAT_VECTORS)/large_drop
	$(SIM) -f rtl/brk_large.f rtl/brk_feat_checker.sv dv/unit/feat/tb_feat.sv --top tb_feat --seed $(SEED) +vectors=$(FEAT_VECTORS)/large_drop +stall_cycles=15000 +expect_drops

test-feat_small_drop:
	python3 dv/unit/feat/gen_feat.py --slots 2 --hops 40 --seed $$(( $(SEED) + 100 )) --out $(FEAT_VECTORS)/small_drop
	$(SIM) -f rtl/brk_small.f rtl/brk_feat_checker.sv dv/unit/feat/tb_feat.sv --top tb_feat --seed $(SEED) +vectors=$(FEAT_VECTORS)/small_drop +stall_cycles=8000 +expect_drops

test-feat_code:
	python3 dv/unit/feat/gen_feat_code.py --seed $(SEED) --out $(FEAT_VECTORS)/code
	$(SIM) +incdir+rtl rtl/brk_feat_code.v dv/unit/feat/tb_feat_code.sv --top tb_feat_code --seed $(SEED) +vectors=$(FEAT_VECTORS)/code
	python3 dv/unit/feat/check_feat_code.py $(FEAT_VECTORS)/code
