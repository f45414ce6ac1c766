# Detection figures of the scenario sets

DETECT_JOBS ?= $(shell nproc)

# Full-length scenario sets through the model (not part of make test)
.PHONY: detect detect-tune
detect:
	python3 dv/detect/run_detect.py eval --jobs $(DETECT_JOBS) --out $(BUILD_DIR)/detect

detect-tune:
	python3 dv/detect/run_detect.py tune --jobs $(DETECT_JOBS) --out $(BUILD_DIR)/detect
