# Reset in mid-traffic with the sinks held, then a new run

RESET_SMALL := small_reset_traffic

$(foreach case,$(RESET_SMALL),$(eval $(call TOP_TEST,$(case),small)))
