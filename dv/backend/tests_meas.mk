# -----------------------------------------------------------------------------
# tests_meas.mk : measurement-record and PPS back-end tests
# -----------------------------------------------------------------------------

# five tones and ambiguity chains on every channel, carriers held on the NCO phase, 31 ms
TESTS += backend_meas_tones
backend_meas_tones_BENCH   := backend
backend_meas_tones_ARGS    := +seed=1 +case=meas_tones_nominal
backend_meas_tones_POST    := $(PYTHON) -m tgmodel.sc check --dir $$TEST_DIR --case meas_tones_nominal
backend_meas_tones_TIMEOUT := 900

# the same tones after acquisition, ended once all channels hold TRACK
LONG_TESTS += backend_meas_tones_long
backend_meas_tones_long_BENCH   := backend
backend_meas_tones_long_ARGS    := +seed=1 +case=meas_tones
backend_meas_tones_long_POST    := $(PYTHON) -m tgmodel.sc check --dir $$TEST_DIR --case meas_tones
backend_meas_tones_long_TIMEOUT := 3600

# early PPS edges and a withheld phase snapshot on free-running epochs, 27 ms
TESTS += backend_meas_events
backend_meas_events_BENCH   := backend
backend_meas_events_ARGS    := +seed=1 +case=meas_events
backend_meas_events_POST    := $(PYTHON) -m tgmodel.sc check --dir $$TEST_DIR --case meas_events
backend_meas_events_TIMEOUT := 900
