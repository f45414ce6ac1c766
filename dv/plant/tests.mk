# Body model self-check

TESTS += plant-breathing

.PHONY: test-plant-breathing
test-plant-breathing:
	python3 dv/plant/check_breathing.py
