# -----------------------------------------------------------------------------
# tests.mk : tg_cloop unit tests and gain measurement
# -----------------------------------------------------------------------------

BENCHES += cloop
cloop_TOP   := tb_cloop
cloop_FLIST := rtl/cloop/cloop.f
cloop_SRCS  := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/unit/cloop/tb_cloop.sv

# ============================================================================
# Cases from model schedules
# ============================================================================

CLOOP_CASES := narrow narrow_first fll flock

cloop_narrow_SEED       := 51
cloop_narrow_first_SEED := 51
cloop_fll_SEED          := 52
cloop_flock_SEED        := 53

define cloop_test
TESTS += cloop_$(1)
cloop_$(1)_BENCH   := cloop
cloop_$(1)_ARGS    := +seed=$$(cloop_$(1)_SEED)
cloop_$(1)_PRE     := python3 -m tgmodel.cloop vectors --case $(1) --seed $$(cloop_$(1)_SEED) --out $$$$TEST_DIR
cloop_$(1)_POST    := python3 -m tgmodel.cloop check --case $(1) --dir $$$$TEST_DIR
cloop_$(1)_TIMEOUT := 1800
endef

$(foreach case,$(CLOOP_CASES),$(eval $(call cloop_test,$(case))))

# ============================================================================
# Discriminator gain, open loop, seeds in parallel
# ============================================================================

CLOOP_GAIN_JOBS ?= 2

.PHONY: cloop-gain
cloop-gain: $(BUILD)/trial/cloop/stamp
	$(PYTHON) -m tgmodel.cloop gain --bench $(BUILD)/trial/cloop/Vtb --out $(BUILD)/trials/cloop_gain \
	  --seeds $(or $(N),2) --jobs $(CLOOP_GAIN_JOBS) --target cloop-gain $(CLOOP_GAIN_ARGS)

# ============================================================================
# freq_lock set test at zero error and at P df Ts = 0.04, model symbols
# ============================================================================

.PHONY: cloop-freq-lock-set
cloop-freq-lock-set:
	$(PYTHON) -m tgmodel.cloop freq-lock-set $(CLOOP_FLOCK_ARGS)

# ============================================================================
# Phase deviation under a constant Doppler rate, smoother and leak replayed
# ============================================================================

.PHONY: cloop-ramp
cloop-ramp: $(BUILD)/trial/cloop/stamp
	$(PYTHON) dv/unit/cloop/ramp.py --bench $(BUILD)/trial/cloop/Vtb --out $(BUILD)/trials/cloop_ramp \
	  --target cloop-ramp
