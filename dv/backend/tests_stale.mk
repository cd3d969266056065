# -----------------------------------------------------------------------------
# tests_stale.mk : back-end commits over stale looks and sideband tests
# -----------------------------------------------------------------------------

STALE_POST := $(PYTHON) -m tgmodel.stale backend --dir $$TEST_DIR

# channel 0 alone, forced in PULL_IN onto the upper sideband of one tone of
# 1.4 rad, then disabled, retuned and enabled while its first test integrates,
# or inside the fit of that test, or given a new tone 0 inside that fit; each
# ends once a stale verdict would have been seen
TESTS += backend_stale backend_stale_fit_retune backend_stale_fit_tone
backend_stale_BENCH   := backend_long
backend_stale_ARGS    := +seed=3 +case=stale_window +chans=1
backend_stale_POST    := $(STALE_POST)
backend_stale_TIMEOUT := 1200

backend_stale_fit_retune_BENCH   := backend_long
backend_stale_fit_retune_ARGS    := +seed=5 +case=stale_fit_retune +chans=1
backend_stale_fit_retune_POST    := $(STALE_POST)
backend_stale_fit_retune_TIMEOUT := 1200

backend_stale_fit_tone_BENCH   := backend_long
backend_stale_fit_tone_ARGS    := +seed=6 +case=stale_fit_tone +chans=1
backend_stale_fit_tone_POST    := $(STALE_POST)
backend_stale_fit_tone_TIMEOUT := 1200

# the lone forced channel given a new nominal without a disable while its
# first test integrates, so that only the generation discards the test
TESTS += backend_stale_nominal
backend_stale_nominal_BENCH   := backend_long
backend_stale_nominal_ARGS    := +seed=3 +case=stale_nominal +chans=1
backend_stale_nominal_POST    := $(STALE_POST)
backend_stale_nominal_TIMEOUT := 1200

# channel 0 alone on a carrier, its nominal moved by 40 kHz and the carrier by
# 120 kHz while its fourth look is transformed
TESTS += backend_stale_look
backend_stale_look_BENCH   := backend
backend_stale_look_ARGS    := +seed=4 +case=stale_look +chans=1
backend_stale_look_POST    := $(STALE_POST)
backend_stale_look_TIMEOUT := 1200

# ============================================================================
# Long forms
# ============================================================================

# forced sideband locks in TRACK on four channels, two disabled, retuned and
# enabled and two given a new tone while the sideband test of the forced line
# runs, then held on the carrier for 30 ms or watched for 80 ms
LONG_TESTS += backend_stale_long
backend_stale_long_BENCH   := backend_long
backend_stale_long_ARGS    := +seed=3 +case=stale
backend_stale_long_POST    := $(STALE_POST)
backend_stale_long_TIMEOUT := 3600

# the fit placements, held on the carrier for 30 ms or watched for 80 ms
LONG_TESTS += backend_stale_fit_retune_long backend_stale_fit_tone_long
backend_stale_fit_retune_long_BENCH   := backend_long
backend_stale_fit_retune_long_ARGS    := $(backend_stale_fit_retune_ARGS) +stale_hold_ms=30
backend_stale_fit_retune_long_POST    := $(STALE_POST)
backend_stale_fit_retune_long_TIMEOUT := 3600

backend_stale_fit_tone_long_BENCH   := backend_long
backend_stale_fit_tone_long_ARGS    := $(backend_stale_fit_tone_ARGS) +stale_watch_ms=80
backend_stale_fit_tone_long_POST    := $(STALE_POST)
backend_stale_fit_tone_long_TIMEOUT := 3600
