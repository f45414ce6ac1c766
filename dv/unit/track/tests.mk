TESTS += track_small track_large

TRACK_OUT = $(BUILD_DIR)/track

test-track_small:
	@mkdir -p $(TRACK_OUT)
	python3 dv/unit/track/directed.py --build small --out $(TRACK_OUT)/directed_small.txt
	$(SIM) -f rtl/brk_small.f rtl/brk_track_checker.sv dv/unit/track/tb_track.sv --top tb_track --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_track) +directed=$(TRACK_OUT)/directed_small.txt

test-track_large:
	@mkdir -p $(TRACK_OUT)
	python3 dv/unit/track/directed.py --build large --out $(TRACK_OUT)/directed_large.txt
	$(SIM) -f rtl/brk_large.f rtl/brk_track_checker.sv dv/unit/track/tb_track.sv --top tb_track --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_track) +directed=$(TRACK_OUT)/directed_large.txt
