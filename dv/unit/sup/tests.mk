# -----------------------------------------------------------------------------
# tests.mk : tg_sup unit tests
# -----------------------------------------------------------------------------

BENCHES += sup_fit sup_sbt
sup_fit_TOP   := tb_sup_fit
sup_fit_FLIST := rtl/sup/sup.f
sup_fit_SRCS  := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/unit/sup/tb_sup_fit.sv

sup_sbt_TOP   := tb_sup_sbt
sup_sbt_FLIST := rtl/sup/sup.f
sup_sbt_SRCS  := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/unit/sup/tb_sup_sbt.sv

# ============================================================================
# Pattern fit cases from model vectors
# ============================================================================

SUP_FIT_CASES := patterns noise scale unused relations

sup_fit_patterns_SEED := 61
sup_fit_noise_SEED    := 62
sup_fit_scale_SEED    := 63
sup_fit_unused_SEED   := 66
sup_fit_relations_SEED := 75

define sup_fit_test
TESTS += sup_fit_$(1)
sup_fit_$(1)_BENCH   := sup_fit
sup_fit_$(1)_ARGS    := +seed=$$(sup_fit_$(1)_SEED)
sup_fit_$(1)_PRE     := python3 -m tgmodel.sbfit vectors --case $(1) --seed $$(sup_fit_$(1)_SEED) --out $$$$TEST_DIR
sup_fit_$(1)_POST    := python3 -m tgmodel.sbfit check --dir $$$$TEST_DIR
sup_fit_$(1)_TIMEOUT := 1800
endef

$(foreach case,$(SUP_FIT_CASES),$(eval $(call sup_fit_test,$(case))))

# ============================================================================
# Sideband test powers on a synthetic channel stream
# ============================================================================

SUP_SBT_CASES := falselock falselock_noise rotate discard lines carrier high harmonic generation \
                 commit

sup_sbt_falselock_SEED       := 64
sup_sbt_falselock_noise_SEED := 65
sup_sbt_rotate_SEED          := 67
sup_sbt_discard_SEED         := 68
sup_sbt_lines_SEED           := 69
sup_sbt_carrier_SEED         := 70
sup_sbt_high_SEED            := 71
sup_sbt_harmonic_SEED        := 72
sup_sbt_generation_SEED      := 73
sup_sbt_commit_SEED          := 74

define sup_sbt_test
TESTS += sup_sbt_$(1)
sup_sbt_$(1)_BENCH   := sup_sbt
sup_sbt_$(1)_ARGS    := +seed=$$(sup_sbt_$(1)_SEED)
sup_sbt_$(1)_PRE     := python3 -m tgmodel.sbfit vectors --case sbt_$(1) --seed $$(sup_sbt_$(1)_SEED) --out $$$$TEST_DIR
sup_sbt_$(1)_POST    := python3 -m tgmodel.sbfit check --dir $$$$TEST_DIR
sup_sbt_$(1)_TIMEOUT := 1800
endef

$(foreach case,$(SUP_SBT_CASES),$(eval $(call sup_sbt_test,$(case))))
