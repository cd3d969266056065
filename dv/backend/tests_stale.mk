# -----------------------------------------------------------------------------
# tests_stale.mk : back-end commits over a running sideband test
# -----------------------------------------------------------------------------

# forced sideband locks in TRACK at 1.4 rad and 60 dB-Hz, two channels
# disabled, retuned and enabled and two given a new tone frequency while the
# sideband test of the forced line runs
TESTS += backend_stale
backend_stale_BENCH   := backend
backend_stale_ARGS    := +seed=3 +case=stale
backend_stale_POST    := $(PYTHON) -m tgmodel.stale backend --dir $$TEST_DIR
backend_stale_TIMEOUT := 3600

# channel 0 alone, forced in PULL_IN onto the upper sideband of one tone of
# 1.4 rad, then a disable, retune and enable, or a tone commit, placed before
# the step of its first test
TESTS += backend_stale_fit_retune backend_stale_fit_tone
backend_stale_fit_retune_BENCH   := backend
backend_stale_fit_retune_ARGS    := +seed=5 +case=stale_fit_retune +chans=1
backend_stale_fit_retune_POST    := $(PYTHON) -m tgmodel.stale backend --dir $$TEST_DIR
backend_stale_fit_retune_TIMEOUT := 3600

backend_stale_fit_tone_BENCH   := backend
backend_stale_fit_tone_ARGS    := +seed=6 +case=stale_fit_tone +chans=1
backend_stale_fit_tone_POST    := $(PYTHON) -m tgmodel.stale backend --dir $$TEST_DIR
backend_stale_fit_tone_TIMEOUT := 3600
