# Equalizer training through the transponder model, outside CI

.PHONY: train

# Regenerate the committed bank images of the trained equalizer and its linear fallback
train:
	cd dv/model && $(PYTHON) -m pkd_model.train --out ../tests/cases/equalizer
