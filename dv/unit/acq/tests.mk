# -----------------------------------------------------------------------------
# tests.mk : tg_acq unit tests
# -----------------------------------------------------------------------------

BENCHES += acq
acq_TOP   := tb_acq
acq_FLIST := rtl/acq/acq.f
acq_SRCS  := dv/unit/acq/tb_acq.sv

# ============================================================================
# Cases from model vectors
# ============================================================================

ACQ_CASES := detect fft nearest template square queue partner sweep pm abandon claimlines edge pmpair probe \
             far line14 line18 gen

acq_detect_SEED   := 31
acq_fft_SEED      := 30
acq_nearest_SEED  := 37
acq_template_SEED := 38
acq_square_SEED   := 39
acq_queue_SEED    := 32
acq_partner_SEED  := 33
acq_sweep_SEED    := 34
acq_pm_SEED       := 35
acq_abandon_SEED  := 36
acq_claimlines_SEED := 40
acq_edge_SEED       := 41
acq_pmpair_SEED     := 42
acq_probe_SEED      := 43
acq_far_SEED        := 44
acq_line14_SEED     := 45
acq_line18_SEED     := 46
acq_gen_SEED        := 47

define acq_test
TESTS += acq_$(1)
acq_$(1)_BENCH   := acq
acq_$(1)_ARGS    := +seed=$$(acq_$(1)_SEED)
acq_$(1)_PRE     := python3 -m tgmodel.acq vectors --case $(1) --seed $$(acq_$(1)_SEED) --out $$$$TEST_DIR
acq_$(1)_POST    := python3 -m tgmodel.acq check --dir $$$$TEST_DIR
acq_$(1)_TIMEOUT := 1800
endef

$(foreach case,$(ACQ_CASES),$(eval $(call acq_test,$(case))))

# per-look detection and false-candidate rates of the line search, model only
.PHONY: acq-stats
acq-stats:
	$(PYTHON) -m tgmodel.acq stats --trials 200
