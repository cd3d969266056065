# -----------------------------------------------------------------------------
# tests_falselock.mk : forced false locks and carrier locks by tone set
# -----------------------------------------------------------------------------

# Each force or carrier lock runs alone on channel 0 from its own reset. The
# test's own run is the form's first entry, and its check runs the others.
FL_FORM_ARGS  = $(shell $(PYTHON) -m tgmodel.badlock plusargs --form $(1))
FL_FORM_CHECK = $(PYTHON) -m tgmodel.badlock check --form $(1) --dir $$TEST_DIR \
                --bench $(BUILD)/bench/backend_long/Vtb

# make test: -f1 at 1.0 rad and 45 dB-Hz forced in PULL_IN
TESTS += backend_falselock_set
backend_falselock_set_BENCH   := backend_long
backend_falselock_set_ARGS     = $(call FL_FORM_ARGS,backend_falselock_set)
backend_falselock_set_POST     = $(call FL_FORM_CHECK,backend_falselock_set)
backend_falselock_set_TIMEOUT := 3600

# +f1 at 1.4 rad and 45 dB-Hz, -2f1 at 1.4 rad and +f1-f2 of two tones at
# 60 dB-Hz in TRACK, and -f1 at 1.0 rad and 45 dB-Hz in PULL_IN, four runs
LONG_TESTS += backend_falselock_set_long
backend_falselock_set_long_BENCH   := backend_long
backend_falselock_set_long_ARGS     = $(call FL_FORM_ARGS,backend_falselock_set_long)
backend_falselock_set_long_POST     = $(call FL_FORM_CHECK,backend_falselock_set_long)
backend_falselock_set_long_TIMEOUT := 7200

# make test: carrier lock of two tones of 1.8 rad at 60 dB-Hz, two tests
TESTS += backend_carrier_lock
backend_carrier_lock_BENCH   := backend
backend_carrier_lock_ARGS     = $(call FL_FORM_ARGS,backend_carrier_lock)
backend_carrier_lock_POST     = $(call FL_FORM_CHECK,backend_carrier_lock)
backend_carrier_lock_TIMEOUT := 3600

# carrier locks of 1.2 rad and 200 kHz at 45 dB-Hz, and of two tones of
# 1.8 rad and of 100 and 50 kHz at 1.0 rad at 60 dB-Hz, two tests each
LONG_TESTS += backend_carrier_lock_long
backend_carrier_lock_long_BENCH   := backend_long
backend_carrier_lock_long_ARGS     = $(call FL_FORM_ARGS,backend_carrier_lock_long)
backend_carrier_lock_long_POST     = $(call FL_FORM_CHECK,backend_carrier_lock_long)
backend_carrier_lock_long_TIMEOUT := 7200

# -f1 at 1.4 rad and 45 dB-Hz, +2f1 at 1.4 rad, +f1+f2 and -2f2 of two tones
# at 60 dB-Hz, all in TRACK, four runs
LONG_TESTS += backend_falselock_long
backend_falselock_long_BENCH   := backend_long
backend_falselock_long_ARGS     = $(call FL_FORM_ARGS,backend_falselock_long)
backend_falselock_long_POST     = $(call FL_FORM_CHECK,backend_falselock_long)
backend_falselock_long_TIMEOUT := 7200

# ============================================================================
# Whole sets, outside make test
# ============================================================================

# RUNS limits a target to its first entries, 0 runs them all
FL_SETS = $(PYTHON) -m tgmodel.badlock sets --bench $(BACKEND_BIN) --jobs $(TRIALS_JOBS) \
          --first-seed $(or $(FIRST_SEED),1000) --runs $(or $(RUNS),0) --plusargs "$(TRIALS_ARGS)"

.PHONY: trials-falselock-set trials-carrier-lock falselock-model falselock-coast

# every force of the requirement that a loop can hold, one per run
trials-falselock-set: $(BUILD)/trial/backend/stamp
	$(FL_SETS) --set force --out $(BUILD)/trials/falselock_set --target trials-falselock-set

# every carrier-lock tone set at 45 and 60 dB-Hz, ten sideband tests each, one per run
trials-carrier-lock: $(BUILD)/trial/backend/stamp
	$(FL_SETS) --set carrier --out $(BUILD)/trials/carrier_lock --target trials-carrier-lock

# model shares of every force and carrier lock of the sets, about a minute
falselock-model:
	$(PYTHON) -m tgmodel.badlock model --trials $(or $(MODEL_TRIALS),2000)

# lock metric after a force in TRACK onto every line of the force set
falselock-coast:
	$(PYTHON) -m tgmodel.badlock coast
