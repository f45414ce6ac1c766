# Reference model self-tests

MODEL_GROUPS := fft parseval energy envelope event release timeline tracker stalls end-to-end

TESTS += $(addprefix model-,$(MODEL_GROUPS))

.PHONY: $(addprefix test-model-,$(MODEL_GROUPS))

$(addprefix test-model-,$(MODEL_GROUPS)): test-model-%:
	python3 dv/model/tests/selftest.py $*

# Envelope margins of every committed case against float64 (not part of make test)
.PHONY: model-envelope-margin
model-envelope-margin:
	python3 dv/model/envelope_margin.py
