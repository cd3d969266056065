# -----------------------------------------------------------------------------
# tests.mk : tg_chan unit tests
# -----------------------------------------------------------------------------

BENCHES += chan
chan_TOP   := tb_chan
chan_FLIST := rtl/chan/chan.f
chan_SRCS  := dv/unit/chan/tb_chan.sv

# ============================================================================
# Cases from model vectors
# ============================================================================

CHAN_CASES := filter mix nco branch reset

chan_filter_SEED := 20
chan_mix_SEED    := 21
chan_nco_SEED    := 22
chan_branch_SEED := 23
chan_reset_SEED  := 24

define chan_test
TESTS += chan_$(1)
chan_$(1)_BENCH := chan
chan_$(1)_ARGS  := +seed=$$(chan_$(1)_SEED)
chan_$(1)_PRE   := python3 -m tgmodel.chan vectors --case $(1) --seed $$(chan_$(1)_SEED) --out $$$$TEST_DIR
chan_$(1)_POST  := python3 -m tgmodel.chan check --dir $$$$TEST_DIR
endef

$(foreach case,$(CHAN_CASES),$(eval $(call chan_test,$(case))))

# x^2 and x^4 of a tone that steps up to near full scale, past both limits
TESTS += chan_power
chan_power_BENCH := chan
chan_power_ARGS  := +seed=25
chan_power_PRE   := python3 -m tgmodel.chanpower vectors --seed 25 --out $$TEST_DIR
chan_power_POST  := python3 -m tgmodel.chanpower check --dir $$TEST_DIR
