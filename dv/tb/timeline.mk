# Timeline cases: TX restart on the grid, the widest spacing, windows held for the beamformer queue,
# strobes in the opening cycle of a late held window and slots held for the clutter filter's descriptors
# (dv/tests/make_timeline_cases.py writes them)

TIMELINE_SMALL := small_long_spacing small_bf_overflow small_bf_overflow_stop small_late_window
TIMELINE_LARGE := large_tx_restart large_bf_overflow large_bf_overflow_stop large_late_window \
                  large_desc_queue large_desc_queue_chirp large_desc_queue_stop

$(foreach case,$(TIMELINE_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(TIMELINE_LARGE),$(eval $(call TOP_TEST,$(case),large)))
