# FFT core and range FFT unit tests

FFT_BUILD  := $(BUILD_DIR)/fft
FFT_FRAMES := 36

TESTS += fft_sdf_512 fft_sdf_256 fft_sdf_128

# Core at each size against the Python reference
test-fft_sdf_512: FFT_LOG2 := 9
test-fft_sdf_256: FFT_LOG2 := 8
test-fft_sdf_128: FFT_LOG2 := 7

test-fft_sdf_512 test-fft_sdf_256 test-fft_sdf_128: test-fft_sdf_%:
	python3 dv/unit/fft/gen_fft_vectors.py --mode sdf --size $* --frames $(FFT_FRAMES) --seed $(SEED) --out $(FFT_BUILD)/sdf_$*
	$(SIM) -f dv/unit/fft/fft_core.f rtl/brk_fft_checker.sv dv/unit/fft/tb_fft_sdf.sv --top tb_fft_sdf --seed $(SEED) $(call SIM_DEFINE,FFT_LOG2_SIZE=$(FFT_LOG2)) $(call SIM_DEFINE,FFT_FRAMES=$(FFT_FRAMES)) +vectors=$(FFT_BUILD)/sdf_$*

# Range FFT in both builds, from a random start state
RFFT_CHIRPS := 16

TESTS += rfft_small rfft_large

test-rfft_small: RFFT_SIZE := 256
test-rfft_large: RFFT_SIZE := 512

test-rfft_small test-rfft_large: test-rfft_%:
	python3 dv/unit/fft/gen_fft_vectors.py --mode rfft --size $(RFFT_SIZE) --frames $(RFFT_CHIRPS) --seed $(SEED) --out $(FFT_BUILD)/rfft_$*
	$(SIM) -f rtl/brk_$*.f rtl/brk_fft_checker.sv rtl/brk_rfft_checker.sv dv/unit/fft/tb_rfft.sv --top tb_rfft --seed $(SEED) $(call SIM_DEFINE,RFFT_CHIRPS=$(RFFT_CHIRPS)) $(call SIM_RANDOM_INIT,$(SEED),brk_rfft) +vectors=$(FFT_BUILD)/rfft_$*
