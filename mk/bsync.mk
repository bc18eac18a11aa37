# Bit-sync target trials

BSYNC_TRIALS ?= 500

.PHONY: bsync-trials

# Run every seeded 27 dB-Hz trial through the bit synchronizer, outside CI
bsync-trials:
	BSYNC_TRIALS=$(BSYNC_TRIALS) $(PYTHON) dv/run_tests.py --hook $(SIM_HOOK) --out build/bsync-trials --timeout 7200 bsync_model
