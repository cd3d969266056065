# -----------------------------------------------------------------------------
# tests.mk : channel back-end bench, its test and its trials
# -----------------------------------------------------------------------------

BENCHES += backend
backend_TOP    := tb_backend
backend_FLIST  := rtl/tg_backend.f
backend_SRCS   := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/plant/tb_plant_pkg.sv \
                  dv/backend/tb_backend.sv
backend_VFLAGS := +incdir+dv/backend -MAKEFLAGS OPT_FAST=-O2

# the same bench without coverage, for the longest tests
BENCHES += backend_long
backend_long_TOP   := $(backend_TOP)
backend_long_FLIST := $(backend_FLIST)
backend_long_SRCS  := $(backend_SRCS)
backend_long_VFLAGS:= $(backend_VFLAGS)
backend_long_NOCOV := 1

# channel 0 of the quick case without coverage, ended 40 ms after TRACK with phase lock
TESTS += backend_quick
backend_quick_BENCH   := backend_long
backend_quick_ARGS    := +seed=1 +case=quick +chans=1 +stop_ms=40
backend_quick_POST    := $(PYTHON) -m tgmodel.records backend --chans 1 --dir $$TEST_DIR && \
                         $(PYTHON) -m tgmodel.loops check --case quick --chans 1 --dir $$TEST_DIR
backend_quick_TIMEOUT := 2400

# four channels at 50 dB-Hz from up to 200 kHz, 200 ms
LONG_TESTS += backend_quick_long
backend_quick_long_BENCH   := backend
backend_quick_long_ARGS    := +seed=1 +case=quick
backend_quick_long_POST    := $(PYTHON) -m tgmodel.records backend --dir $$TEST_DIR && \
                              $(PYTHON) -m tgmodel.loops check --case quick --dir $$TEST_DIR
backend_quick_long_TIMEOUT := 3600

# ============================================================================
# Trials, outside make test
# ============================================================================

BACKEND_BIN   := $(BUILD)/trial/backend/Vtb
TRIALS_JOBS   ?= 2
TRIALS_ARGS   ?=
TRIALS_RUN    := $(PYTHON) -m tgmodel.loops trials --bench $(BACKEND_BIN) --jobs $(TRIALS_JOBS)

# run length per bandwidth code 0 to 5, long enough for a 15 % rms figure
RMS_RUN_MS    ?= 6000 3000 1500 1000 800 800

# bandwidth codes run by trials-rms
RMS_CODES     ?= 0 1 2 3 4 5

.PHONY: backend-uc1 trials-uc1 trials-rms trials-hold35 trials-gain

# one use case 1 run of four channels, seed 1
backend-uc1: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case uc1 --n 4 --first-seed 1 --out $(BUILD)/trials/uc1_seed1 --target backend-uc1

# one searching channel per run, ended once it has held TRACK for 100 ms
trials-uc1: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case uc1 --n $(or $(N),100) --out $(BUILD)/trials/uc1 --target trials-uc1 \
	  --first-seed $(or $(FIRST_SEED),1000) --plusargs "+chans=1 +stop_ms=100 $(TRIALS_ARGS)"

trials-rms: $(BUILD)/trial/backend/stamp
	@status=0; for code in $(RMS_CODES); do \
	  ms=$$(echo $(RMS_RUN_MS) | cut -d' ' -f$$((code + 1))); \
	  $(TRIALS_RUN) --case rms --n $$((4 * $(or $(N),1))) --out $(BUILD)/trials/rms_bw$$code \
	    --plusargs "+bw=$$code +run_ms=$$ms $(TRIALS_ARGS)" --target trials-rms || status=1; \
	done; exit $$status

trials-hold35: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case hold35 --n $(or $(N),4) --out $(BUILD)/trials/hold35 --target trials-hold35 \
	  --plusargs "$(TRIALS_ARGS)"

trials-gain: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case gain --n $(or $(N),4) --out $(BUILD)/trials/gain --target trials-gain \
	  --plusargs "$(TRIALS_ARGS)"

# ============================================================================
# PM use cases and corner cases, outside make test
# ============================================================================

PM_CASES := dds tonedev ambig edge sweep index14

.PHONY: $(addprefix backend-,$(PM_CASES)) trials-narrow

# one run of four channels, seed 1
$(addprefix backend-,$(PM_CASES)): backend-%: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case $* --n 4 --first-seed 1 --out $(BUILD)/trials/$* --target backend-$* \
	  --plusargs "$(TRIALS_ARGS)"

# commits to 10 Hz from 300 Hz (channels 0 and 1) and 100 Hz (channels 2 and 3)
trials-narrow: $(BUILD)/trial/backend/stamp
	$(TRIALS_RUN) --case narrow --n $(or $(N),40) --out $(BUILD)/trials/narrow \
	  --target trials-narrow --plusargs "$(TRIALS_ARGS)"

# ============================================================================
# Bad lock, fades and slips
# ============================================================================

BAD_RUN := $(PYTHON) -m tgmodel.badlock trials --bench $(BACKEND_BIN) --jobs $(TRIALS_JOBS) \
           --first-seed $(or $(FIRST_SEED),1000)

.PHONY: trials-uc2 trials-falselock trials-fade trials-slip

# use case 2 acquisition, one tone of 0.8 to 1.4 rad or two tones of 1.8 rad
trials-uc2: $(BUILD)/trial/backend/stamp
	$(BAD_RUN) --case uc2 --n $(or $(N),200) --out $(BUILD)/trials/uc2 --target trials-uc2 \
	  --plusargs "$(TRIALS_ARGS)"

# lock forced onto a first sideband, a 2f line or a cross-product in TRACK or
# PULL_IN, at the tone set's C/N0 and at 60 dB-Hz
trials-falselock: $(BUILD)/trial/backend/stamp
	$(BAD_RUN) --case falselock --n $(or $(N),100) --out $(BUILD)/trials/falselock \
	  --target trials-falselock --plusargs "$(TRIALS_ARGS)"

# 50 ms fade in the 10 Hz, 100 Hz, 300 Hz and 1 kHz loops of each run
trials-fade: $(BUILD)/trial/backend/stamp
	$(BAD_RUN) --case fade --n $(or $(N),100) --out $(BUILD)/trials/fade --target trials-fade \
	  --plusargs "$(TRIALS_ARGS)"

# one cycle of phase while locked, both directions
trials-slip: $(BUILD)/trial/backend/stamp
	$(BAD_RUN) --case slip --n $(or $(N),8) --out $(BUILD)/trials/slip --target trials-slip \
	  --plusargs "$(TRIALS_ARGS)"

# make test: a forced false lock on -f1 of one tone at 1.4 rad and 45 dB-Hz in
# TRACK, alone on channel 0, and a slip each way
TESTS += backend_falselock backend_slip
backend_falselock_BENCH   := backend_long
backend_falselock_ARGS     = $(call FL_FORM_ARGS,backend_falselock)
backend_falselock_POST     = $(call FL_FORM_CHECK,backend_falselock)
backend_falselock_TIMEOUT := 3600

# The make test slip runs channel 0 alone, a positive slip 5 ms after its first
# TRACK entry, without coverage. The long form keeps all four channels, both
# directions and the wait of 20 ms.
backend_slip_BENCH   := backend_long
backend_slip_ARGS    := +seed=1 +case=slip +chans=1 +slip_after_ms=5
backend_slip_POST    := $(PYTHON) -m tgmodel.loops check --case slip --dir $$TEST_DIR
backend_slip_TIMEOUT := 3600

LONG_TESTS += backend_slip_long
backend_slip_long_BENCH   := backend
backend_slip_long_ARGS    := +seed=1 +case=slip
backend_slip_long_POST    := $(PYTHON) -m tgmodel.loops check --case slip --dir $$TEST_DIR
backend_slip_long_TIMEOUT := 3600
