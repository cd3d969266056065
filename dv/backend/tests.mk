# -----------------------------------------------------------------------------
# tests.mk : channel back-end bench, its test and its trials
# -----------------------------------------------------------------------------

BENCHES += backend
backend_TOP    := tb_backend
backend_FLIST  := rtl/tg_backend.f
backend_SRCS   := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/plant/tb_plant_pkg.sv \
                  dv/backend/tb_backend.sv
backend_VFLAGS := +incdir+dv/backend -CFLAGS -O2

# four channels at 50 dB-Hz from up to 200 kHz, 200 ms
TESTS += backend_quick
backend_quick_BENCH   := backend
backend_quick_ARGS    := +seed=1 +case=quick
backend_quick_POST    := $(PYTHON) -m tgmodel.records backend --dir $$TEST_DIR && \
                         $(PYTHON) -m tgmodel.loops check --case quick --dir $$TEST_DIR
backend_quick_TIMEOUT := 900

# ============================================================================
# Trials, outside make test
# ============================================================================

BACKEND_BIN   := $(BUILD)/bench/backend/Vtb
TRIALS_JOBS   ?= 3
TRIALS_ARGS   ?=
TRIALS_RUN    := $(PYTHON) -m tgmodel.loops trials --bench $(BACKEND_BIN) --jobs $(TRIALS_JOBS)

# run length per bandwidth code 0 to 5, long enough for a 15 % rms figure
RMS_RUN_MS    := 6000 3000 1500 1000 800 800

.PHONY: backend-uc1 trials-uc1 trials-rms trials-hold35 trials-gain

# one use case 1 run of four channels, seed 1
backend-uc1: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case uc1 --n 4 --first-seed 1 --out $(BUILD)/trials/uc1_seed1 --target backend-uc1

trials-uc1: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case uc1 --n $(or $(N),100) --out $(BUILD)/trials/uc1 --target trials-uc1 \
	  --plusargs "$(TRIALS_ARGS)"

trials-rms: $(BUILD)/bench/backend/stamp
	@status=0; for code in 0 1 2 3 4 5; do \
	  ms=$$(echo $(RMS_RUN_MS) | cut -d' ' -f$$((code + 1))); \
	  $(TRIALS_RUN) --case rms --n $$((4 * $(or $(N),1))) --out $(BUILD)/trials/rms_bw$$code \
	    --plusargs "+bw=$$code +run_ms=$$ms" --target trials-rms || status=1; \
	done; exit $$status

trials-hold35: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case hold35 --n $(or $(N),4) --out $(BUILD)/trials/hold35 --target trials-hold35

trials-gain: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case gain --n $(or $(N),4) --out $(BUILD)/trials/gain --target trials-gain

# ============================================================================
# PM use cases and corner cases, outside make test
# ============================================================================

PM_CASES := dds tonedev ambig edge sweep index14

.PHONY: $(addprefix backend-,$(PM_CASES)) trials-fade trials-narrow

# one run of four channels, seed 1
$(addprefix backend-,$(PM_CASES)): backend-%: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case $* --n 4 --first-seed 1 --out $(BUILD)/trials/$* --target backend-$* \
	  --plusargs "$(TRIALS_ARGS)"

# 50 ms fade in the 100 Hz, 300 Hz, 1 kHz and 100 Hz loops of each run
trials-fade: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case fade --n $(or $(N),100) --out $(BUILD)/trials/fade --target trials-fade \
	  --plusargs "$(TRIALS_ARGS)"

# commits to 10 Hz from 300 Hz (channels 0 and 1) and 100 Hz (channels 2 and 3)
trials-narrow: $(BUILD)/bench/backend/stamp
	$(TRIALS_RUN) --case narrow --n $(or $(N),40) --out $(BUILD)/trials/narrow \
	  --target trials-narrow --plusargs "$(TRIALS_ARGS)"
