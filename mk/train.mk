# Equalizer training through the transponder model, outside CI

.PHONY: train

# Regenerate the committed bank images of the trained equalizer and its linear fallback. BLAS runs
# on one thread, because the products are small and threads only contend on a shared machine.
train:
	cd dv/model && OPENBLAS_NUM_THREADS=1 OMP_NUM_THREADS=1 $(PYTHON) -m pkd_model.train --out ../tests/cases/equalizer
