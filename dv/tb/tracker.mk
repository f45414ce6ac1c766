# Tracker and large-build top-level tests

TRK_SMALL := trk_small_two trk_small_rebirth trk_small_reuse
TRK_LARGE := large_trk_occupants large_trk_cross large_fall_held large_trk_eight_live \
             large_trk_tx1

$(foreach case,$(TRK_SMALL),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(TRK_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Full-length falls and crossings through the model only (not part of make test)
.PHONY: model-full-length
model-full-length:
	python3 dv/model/full_length.py
