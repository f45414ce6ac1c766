# Column engine unit tests, vectors from the Python model and a float64 check

STFT_VECTORS = $(BUILD_DIR)/unit/stft

TESTS += stft_large stft_small

test-stft_large:
	python3 dv/unit/stft/gen_stft.py --slots 8 --hops 12 --seed $(SEED) --out $(STFT_VECTORS)/large
	$(SIM) -f rtl/brk_large.f rtl/brk_stft_checker.sv dv/unit/stft/tb_stft.sv --top tb_stft --seed $(SEED) +vectors=$(STFT_VECTORS)/large
	python3 dv/unit/stft/check_stft.py --slots 8 $(STFT_VECTORS)/large

test-stft_small:
	python3 dv/unit/stft/gen_stft.py --slots 2 --hops 24 --seed $(SEED) --out $(STFT_VECTORS)/small
	$(SIM) -f rtl/brk_small.f rtl/brk_stft_checker.sv dv/unit/stft/tb_stft.sv --top tb_stft --seed $(SEED) +vectors=$(STFT_VECTORS)/small
	python3 dv/unit/stft/check_stft.py --slots 2 $(STFT_VECTORS)/small
