# Column accuracy cases

ACCURACY_SMALL := small_fall_entering

$(foreach case,$(ACCURACY_SMALL),$(eval $(call TOP_TEST,$(case),small)))
