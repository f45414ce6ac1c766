# Timeline cases: TX restart on the grid, the widest spacing and windows held for the beamformer queue
# (dv/tests/make_timeline_cases.py writes them)

TIMELINE_SMALL := small_long_spacing small_bf_overflow small_bf_overflow_stop
TIMELINE_LARGE := large_tx_restart large_bf_overflow large_bf_overflow_stop

$(foreach case,$(TIMELINE_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(TIMELINE_LARGE),$(eval $(call TOP_TEST,$(case),large)))
