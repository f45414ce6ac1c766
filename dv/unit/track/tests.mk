TESTS += track_small track_large

test-track_small:
	$(SIM) -f rtl/brk_small.f rtl/brk_track_checker.sv dv/unit/track/tb_track.sv --top tb_track --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_track)

test-track_large:
	$(SIM) -f rtl/brk_large.f rtl/brk_track_checker.sv dv/unit/track/tb_track.sv --top tb_track --seed $(SEED) $(call SIM_RANDOM_INIT,$(SEED),brk_track)
