# Reset in mid-traffic with the sinks held, then a new run
RESET_SMALL := small_reset_traffic

$(foreach case,$(RESET_SMALL),$(eval $(call TOP_TEST,$(case),small)))

# Enable cleared in an acquisition and set again in the large build
ENABLE_LARGE := large_enable

$(foreach case,$(ENABLE_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Writes next to the load cycles of the active set, with case checks
LOAD_SMALL := small_load_edges
LOAD_LARGE := large_load_edges

$(foreach case,$(LOAD_SMALL),$(eval $(call REVIEW_TEST,$(case),small)))
$(foreach case,$(LOAD_LARGE),$(eval $(call REVIEW_TEST,$(case),large)))

# Slot state and alarm slots read at the end against the model's last records
STATE_SMALL := small_fall_status
STATE_LARGE := large_fall_status

$(foreach case,$(STATE_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(STATE_LARGE),$(eval $(call TOP_TEST,$(case),large)))
