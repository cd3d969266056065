# -----------------------------------------------------------------------------
# tests_sc.mk : suppressed-carrier back-end tests and targets
# -----------------------------------------------------------------------------

# model check, then the record check of the enabled channels, both always run
sc_post = $(PYTHON) -m tgmodel.sc check --dir $$TEST_DIR --case $(1); status=$$?; \
          $(PYTHON) -m tgmodel.sc records --dir $$TEST_DIR && exit $$status

# ============================================================================
# Line search at 256 ksym/s, one frame per look
# ============================================================================

# make test: channel 0 alone, so its looks are not shared, from an offset in
# sub-band 0 at 10 kHz/s towards the nominal, ended once it has held TRACK for
# 40 ms (20 ms of settling and 20 ms of symbols), or at 400 ms outside it
SC_LINE_SHORT := +k_log2=0 +chans=1 +hold_ms=40

TESTS += backend_bpsk_line backend_qpsk_line backend_uqpsk_line

backend_bpsk_line_BENCH    := backend_long
backend_bpsk_line_ARGS     := +seed=1 +case=bpsk_line $(SC_LINE_SHORT) +offset_hz=-60000 +rate_hz=10000
backend_bpsk_line_POST     := $(call sc_post,bpsk_line)
backend_bpsk_line_TIMEOUT  := 3600

backend_qpsk_line_BENCH    := backend_long
backend_qpsk_line_ARGS     := +seed=1 +case=qpsk_line $(SC_LINE_SHORT) +offset_hz=40000 +rate_hz=-10000
backend_qpsk_line_POST     := $(call sc_post,qpsk_line)
backend_qpsk_line_TIMEOUT  := 3600

backend_uqpsk_line_BENCH   := backend_long
backend_uqpsk_line_ARGS    := +seed=1 +case=uqpsk_line $(SC_LINE_SHORT) +offset_hz=100000 +rate_hz=-10000
backend_uqpsk_line_POST    := $(call sc_post,uqpsk_line)
backend_uqpsk_line_TIMEOUT := 3600

# Long forms: four channels from +-250 kHz at 10 kHz/s, ended once all four
# have held TRACK for 70 ms, or at 400 ms with a channel outside it, so the
# longest run is 470 ms.
LONG_TESTS += backend_bpsk_line_long backend_qpsk_line_long backend_uqpsk_line_long

backend_bpsk_line_long_BENCH    := backend_long
backend_bpsk_line_long_ARGS     := +seed=1 +case=bpsk_line +k_log2=0
backend_bpsk_line_long_POST     := $(call sc_post,bpsk_line)
backend_bpsk_line_long_TIMEOUT  := 3600

backend_qpsk_line_long_BENCH    := backend_long
backend_qpsk_line_long_ARGS     := +seed=1 +case=qpsk_line +k_log2=0
backend_qpsk_line_long_POST     := $(call sc_post,qpsk_line)
backend_qpsk_line_long_TIMEOUT  := 3600

backend_uqpsk_line_long_BENCH   := backend_long
backend_uqpsk_line_long_ARGS    := +seed=1 +case=uqpsk_line +k_log2=0
backend_uqpsk_line_long_POST    := $(call sc_post,uqpsk_line)
backend_uqpsk_line_long_TIMEOUT := 3600

# UQPSK Q arm at Q rate ratios 1, 2, 4 and 8 before any lock, 20 ms
TESTS += backend_uqpsk_arm
backend_uqpsk_arm_BENCH   := backend
backend_uqpsk_arm_ARGS    := +seed=1 +case=uqpsk_arm +k_log2=0
backend_uqpsk_arm_POST    := $(PYTHON) -m tgmodel.sc check --dir $$TEST_DIR --case uqpsk_arm
backend_uqpsk_arm_TIMEOUT := 900

# ============================================================================
# Long runs, outside make test
# ============================================================================

# SC_ARGS adds plusargs to every run (a shorter +run_ms, for example), and the
# lists below pick the modulations, the number of step runs and the first seed.
# The step angles follow the seed, so seed 2 alone gives 50.6 to 84.4 degrees.
SC_RUNS          ?= 1
SC_JOBS          ?= 2
SC_ARGS          ?=
SC_TEMPLATE_MODS ?= bpsk qpsk uqpsk
SC_FLL_MODS      ?= bpsk qpsk
SC_STEP_RUNS     ?= 4
SC_FIRST_SEED    ?= 1
SC_TRIAL         := $(PYTHON) -m tgmodel.sc trials --bench $(BACKEND_BIN) --jobs $(SC_JOBS) \
                    --first-seed $(SC_FIRST_SEED)

.PHONY: trials-sc-line45 trials-sc-template trials-sc-ratio trials-sc-ber trials-sc-fll trials-sc-step \
        trials-sc-hold trials-sc-commit

# line search at 45 dB-Hz, four frames per look
trials-sc-line45: $(BUILD)/trial/backend/stamp
	@status=0; for mod in bpsk uqpsk; do \
	  $(SC_TRIAL) --case $${mod}_line --runs $(SC_RUNS) --out $(BUILD)/trials/sc_line45 \
	    --plusargs "+cn0_db=45 +run_ms=1000 $(SC_ARGS)" --target trials-sc-line45 || status=1; \
	done; exit $$status

# template search at 1 ksym/s and 35 dB-Hz, each modulation, TRACK within 1.5 s, ended 2 s after TRACK
trials-sc-template: $(BUILD)/trial/backend/stamp
	@status=0; for mod in $(SC_TEMPLATE_MODS); do \
	  $(SC_TRIAL) --case $${mod}_template --runs $(SC_RUNS) --out $(BUILD)/trials/sc_template \
	    --plusargs "$(SC_ARGS)" --target trials-sc-template || status=1; \
	done; exit $$status

# template-search looks of the reference model on model BPSK frames at 1, 4, 16
# and 32 ksym/s, K = 4 and the specified thresholds, against the carrier and on
# noise alone, about three minutes (SC_LOOKS_ARGS="--modulation qpsk" for QPSK)
.PHONY: sc-template-looks
sc-template-looks:
	$(PYTHON) -m tgmodel.sc template-looks --looks 200 --noise-looks 2000 --cn0 35 38 41 \
	  $(SC_LOOKS_ARGS)

# noise of the symbol frequency error E, the cos metric and the lock metric
# against the freq_lock hold terms, on model symbols at Es/N0 5, 5.9 and 15.9 dB
# with the E filter shifts of 1 and 256 ksym/s (7 and 14), and the release of freq_lock
# when the carrier turns away with the loop open
.PHONY: sc-freq-lock-noise
sc-freq-lock-noise:
	$(PYTHON) -m tgmodel.sc freq-lock-noise

# UQPSK Q symbols at rate ratios 1, 2 and 4 from every I boundary
trials-sc-ratio: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case uqpsk_ratio --runs $(SC_RUNS) --out $(BUILD)/trials/sc_ratio \
	  --plusargs "+k_log2=0 $(SC_ARGS)" --target trials-sc-ratio

# BER of BPSK at 256 ksym/s for 0.8 s at the Eb/N0 of 1e-3 in theory
# (channel 1), 0.5 dB below (channel 0) and 0.5 dB above (channels 2 and 3).
# Each run is another seed, run in parallel up to SC_JOBS, and the symbols of
# every point are pooled over the runs. Seeds run as separate jobs (one
# SC_FIRST_SEED each, SC_BER_RUNS=1) are pooled afterwards by
# trials-sc-ber-report from their run folders.
SC_BER_RUNS ?= 2
trials-sc-ber: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case bpsk_ber --runs $(SC_BER_RUNS) --out $(BUILD)/trials/sc_ber \
	  --plusargs "+k_log2=0 $(SC_ARGS)" --target trials-sc-ber

.PHONY: trials-sc-ber-report
trials-sc-ber-report:
	$(PYTHON) -m tgmodel.sc ber-report --target trials-sc-ber \
	  --dirs $(sort $(wildcard $(BUILD)/trials/sc_ber/bpsk_ber_*))

# BER of the symbol synchronizer model at 6.3 to 7.8 dB Eb/N0, term by term:
# the specified window at exact timing, the timing loop, the carrier phase
# jitter and the soft symbols with zeros counted as errors
BER_MODEL_ARGS ?=
.PHONY: ber-model
ber-model:
	$(PYTHON) -m tgmodel.symsync $(BER_MODEL_ARGS)

# wide FLL gain of BPSK and QPSK at 35, 45 and 60 dB-Hz
trials-sc-fll: $(BUILD)/trial/backend/stamp
	@status=0; for mod in $(SC_FLL_MODS); do \
	  $(SC_TRIAL) --case $${mod}_fll --runs $(SC_RUNS) --out $(BUILD)/trials/sc_fll \
	    --plusargs "$(SC_ARGS)" --target trials-sc-fll || status=1; \
	done; exit $$status

# UQPSK phase steps at 16 angles across 0 to 180 degrees at 450 ms. Each run
# ends at the first 25 ms report point that falls 125 ms after the step, or
# after the last channel's return to TRACK if later, and a channel still
# outside TRACK at 800 ms fails.
trials-sc-step: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case uqpsk_step --runs $(SC_STEP_RUNS) --out $(BUILD)/trials/sc_step \
	  --plusargs "+k_log2=0 $(SC_ARGS)" --target trials-sc-step

# UQPSK phase steps at 85.1 to 94.9 degrees in steps of 1.4, four per seed,
# with the end rule of trials-sc-step
SC_STEP90_RUNS ?= 2
.PHONY: trials-sc-step90
trials-sc-step90: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case uqpsk_step --runs $(SC_STEP90_RUNS) --out $(BUILD)/trials/sc_step90 \
	  --plusargs "+k_log2=0 +step_first_deg=85.1 +step_spacing_deg=1.4 $(SC_ARGS)" \
	  --target trials-sc-step90

# QPSK held in track for 10 s at 35 dB-Hz and 1 ksym/s
trials-sc-hold: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case qpsk_hold --runs $(SC_RUNS) --out $(BUILD)/trials/sc_hold \
	  --plusargs "$(SC_ARGS)" --target trials-sc-hold

# BPSK to QPSK commit and back in track
trials-sc-commit: $(BUILD)/trial/backend/stamp
	$(SC_TRIAL) --case sc_commit --runs $(SC_RUNS) --out $(BUILD)/trials/sc_commit \
	  --plusargs "+k_log2=0 $(SC_ARGS)" --target trials-sc-commit
