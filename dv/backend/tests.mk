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
backend_falselock_BENCH   := backend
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

# ============================================================================
# Slips by modulation, under a rate and after commits
# ============================================================================

# Each slip runs channel 0 alone in the 1 kHz loop, 5 ms (PM) or 20 ms (BPSK,
# QPSK) after its first TRACK entry, or 100 ms after a commit made 10 ms after
# that entry. The line-search pull-in can end within 22.5 ms of its load, before
# the handover may arm the detector, hence the later slip in BPSK and QPSK. A positive slip
# rides on +10 kHz/s and a negative one on -10 kHz/s. The clean runs keep the
# timing and stop rule of a slip without applying the pulse.
SLIP_CHECK := $(PYTHON) -m tgmodel.loops check --case slip --dir $$TEST_DIR
SLIP_ONE   := +seed=1 +case=slip +chans=1
SLIP_PM    := $(SLIP_ONE) +slip_after_ms=5
SLIP_SC    := $(SLIP_ONE) +slip_after_ms=20
SLIP_UP    := +slip_sign=1 +rate_hz=10000
SLIP_DOWN  := +slip_sign=-1 +rate_hz=-10000
SLIP_AFTER := +commit_after_ms=10 +slip_after_ms=100

SLIP_SET := backend_slip_pm_up backend_slip_pm_down backend_slip_bpsk_up backend_slip_bpsk_down \
            backend_slip_qpsk_up backend_slip_qpsk_down backend_slip_pm_bpsk backend_slip_bpsk_qpsk \
            backend_slip_clean_pm backend_slip_clean_bpsk backend_slip_clean_qpsk \
            backend_slip_clean_pm_bpsk backend_slip_clean_bpsk_qpsk
LONG_TESTS += $(SLIP_SET)

backend_slip_pm_up_ARGS            := $(SLIP_PM) $(SLIP_UP) +offset_hz=-40000
backend_slip_pm_down_ARGS          := $(SLIP_PM) $(SLIP_DOWN) +offset_hz=40000
backend_slip_bpsk_up_ARGS          := $(SLIP_SC) $(SLIP_UP) +offset_hz=-60000 +slip_mod=bpsk
backend_slip_bpsk_down_ARGS        := $(SLIP_SC) $(SLIP_DOWN) +offset_hz=60000 +slip_mod=bpsk
backend_slip_qpsk_up_ARGS          := $(SLIP_SC) $(SLIP_UP) +offset_hz=-40000 +slip_mod=qpsk
backend_slip_qpsk_down_ARGS        := $(SLIP_SC) $(SLIP_DOWN) +offset_hz=40000 +slip_mod=qpsk
backend_slip_pm_bpsk_ARGS          := $(SLIP_ONE) $(SLIP_UP) +offset_hz=-40000 $(SLIP_AFTER) \
                                      +commit_mod=bpsk
backend_slip_bpsk_qpsk_ARGS        := $(SLIP_ONE) $(SLIP_DOWN) +offset_hz=60000 $(SLIP_AFTER) \
                                      +slip_mod=bpsk +commit_mod=qpsk
backend_slip_clean_pm_ARGS         := $(backend_slip_pm_up_ARGS) +slip_clean
backend_slip_clean_bpsk_ARGS       := $(backend_slip_bpsk_up_ARGS) +slip_clean
backend_slip_clean_qpsk_ARGS       := $(backend_slip_qpsk_up_ARGS) +slip_clean
backend_slip_clean_pm_bpsk_ARGS    := $(backend_slip_pm_bpsk_ARGS) +slip_clean
backend_slip_clean_bpsk_qpsk_ARGS  := $(backend_slip_bpsk_qpsk_ARGS) +slip_clean

$(foreach t,$(SLIP_SET),$(eval $(t)_BENCH := backend_long)$(eval $(t)_POST = $$(SLIP_CHECK)) \
  $(eval $(t)_TIMEOUT := 3600))

# the whole set, two runs at a time
.PHONY: slip-set
slip-set:
	@$(MAKE) --no-print-directory test-long LONG_TESTS="$(SLIP_SET)"

# handover of the slip detector against the smoother transient of a load
.PHONY: slip-handover
slip-handover:
	$(PYTHON) -m tgmodel.slip handover
