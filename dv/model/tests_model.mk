# -----------------------------------------------------------------------------
# tests_model.mk : reference-model studies outside make test
# -----------------------------------------------------------------------------

# sideband test error probabilities, present and extended, on the use case 2
# tone sets; SB_TRIALS lock trials per line (five times that on the carrier),
# SB_COVER_TRIALS per line for the other tone sets at 45 dB-Hz
SB_TRIALS       ?= 400
SB_COVER_TRIALS ?= 200
SB_ARGS         ?=

.PHONY: sb-model
sb-model:
	$(PYTHON) -m tgmodel.sbtest check --trials 100
	$(PYTHON) -m tgmodel.sbtest coverage --trials $(SB_COVER_TRIALS) --jobs 2
	$(PYTHON) -m tgmodel.sbtest study --trials $(SB_TRIALS) --jobs 2 $(SB_ARGS)
