# Detection figures and the top-level cases cut from the evaluation set

DETECT_JOBS ?= $(shell nproc)
DETECT_TOP := detect_small_fall detect_small_sit detect_small_enables
DETECT_TOP_LARGE := detect_large_fall detect_large_bend

$(foreach case,$(DETECT_TOP),$(eval $(call TOP_TEST,$(case),small)))
$(foreach case,$(DETECT_TOP_LARGE),$(eval $(call TOP_TEST,$(case),large)))

# Full-length scenario sets through the model (not part of make test)
.PHONY: detect detect-tune detect-cases
detect:
	python3 dv/detect/run_detect.py eval --jobs $(DETECT_JOBS) --out $(BUILD_DIR)/detect

detect-tune:
	python3 dv/detect/run_detect.py tune --jobs $(DETECT_JOBS) --out $(BUILD_DIR)/detect

# Rewrite the committed top-level cases from the evaluation set
detect-cases:
	python3 dv/detect/make_top_cases.py
