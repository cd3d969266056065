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
