# Corner cases of the requirements at the top level

CORNER_SMALL        := small_thresholds_units small_overrun small_late
CORNER_LARGE        := large_slot_move large_close_fall large_thresholds large_reset \
                       large_min_spacing large_at_min_spacing large_below_min_spacing \
                       large_overrun large_late
CORNER_REVIEW_LARGE := large_strobe_faults large_held_fade r2_large_angle_change

$(foreach case,$(CORNER_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(CORNER_LARGE),$(eval $(call TOP_TEST,$(case),large)))
$(foreach case,$(CORNER_REVIEW_LARGE),$(eval $(call REVIEW_TEST,$(case),large)))
