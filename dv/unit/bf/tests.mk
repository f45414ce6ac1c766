# Beamformer unit tests, one per build

BF_OUT = $(BUILD_DIR)/bf

TESTS += bf_small bf_large

test-bf_%:
	@mkdir -p $(BF_OUT)/$*
	python3 dv/unit/bf/bf_model.py --build $* --seed $(SEED) --out $(BF_OUT)/$*
	$(SIM) -f rtl/brk_$*.f rtl/brk_bf_checker.sv dv/unit/bf/tb_bf.sv --top tb_bf --seed $(SEED) +vectors=$(BF_OUT)/$* $(call SIM_RANDOM_INIT,$(SEED),brk_bf)
