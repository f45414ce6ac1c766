# Starts at the fall of BUSY after stops in a tracked hop end and in a chirp's read-out,
# strobes in the start cycle and the slot table after a start
# (dv/tests/make_start_cases.py writes them)

START_SMALL := small_start_track small_start_read_out small_start_held
START_LARGE := large_start_track large_start_read_out large_start_held

$(foreach case,$(START_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(START_LARGE),$(eval $(call TOP_TEST,$(case),large)))
