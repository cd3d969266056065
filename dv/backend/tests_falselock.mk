# -----------------------------------------------------------------------------
# tests_falselock.mk : forced false locks and carrier locks by tone set
# -----------------------------------------------------------------------------

FL_ARGS = $(shell $(PYTHON) -m tgmodel.badlock plusargs --set $(1))

# make test: +f1 at 1.4 rad and 45 dB-Hz, -2f1 at 1.4 rad and +f1-f2 of two
# tones at 60 dB-Hz, all in TRACK, and -f1 at 1.0 rad and 45 dB-Hz in PULL_IN
TESTS += backend_falselock_set
backend_falselock_set_BENCH   := backend_long
backend_falselock_set_ARGS     = +seed=1 +case=fl_force $(call FL_ARGS,force_short)
backend_falselock_set_POST    := $(PYTHON) -m tgmodel.loops check --case fl_force_short --dir $$TEST_DIR
backend_falselock_set_TIMEOUT := 3600

# make test: carrier locks of 1.2 rad and 200 kHz at 45 dB-Hz, of two tones
# of 1.8 rad rms and of 100 and 50 kHz at 1.0 rad at 60 dB-Hz, two tests each
TESTS += backend_carrier_lock
backend_carrier_lock_BENCH   := backend_long
backend_carrier_lock_ARGS     = +seed=1 +case=fl_carrier $(call FL_ARGS,carrier_short)
backend_carrier_lock_POST    := $(PYTHON) -m tgmodel.loops check --case fl_carrier_short --dir $$TEST_DIR
backend_carrier_lock_TIMEOUT := 3600

# ============================================================================
# Whole sets, outside make test
# ============================================================================

# RUNS limits a target to its first runs of four channels, 0 runs them all
FL_SETS = $(PYTHON) -m tgmodel.badlock sets --bench $(BACKEND_BIN) --jobs $(TRIALS_JOBS) \
          --first-seed $(or $(FIRST_SEED),1000) --runs $(or $(RUNS),0) --plusargs "$(TRIALS_ARGS)"

.PHONY: trials-falselock-set trials-carrier-lock falselock-model

# every force of the requirement that a loop can hold, four per run
trials-falselock-set: $(BUILD)/trial/backend/stamp
	$(FL_SETS) --set force --out $(BUILD)/trials/falselock_set --target trials-falselock-set

# every carrier-lock tone set at 45 and 60 dB-Hz, ten sideband tests each
trials-carrier-lock: $(BUILD)/trial/backend/stamp
	$(FL_SETS) --set carrier --out $(BUILD)/trials/carrier_lock --target trials-carrier-lock

# model shares of every force and carrier lock of the sets, about a minute
falselock-model:
	$(PYTHON) -m tgmodel.badlock model --trials $(or $(MODEL_TRIALS),2000)
