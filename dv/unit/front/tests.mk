# -----------------------------------------------------------------------------
# tests.mk : tg_front unit tests
# -----------------------------------------------------------------------------

BENCHES += front
front_TOP   := tb_front
front_FLIST := rtl/front/front.f
front_SRCS  := dv/unit/front/tb_front.sv

# ============================================================================
# Open-loop cases from model vectors
# ============================================================================

FRONT_CASES := filter fs4 clip reset config fields agc_step agc_hold agc_limit

front_filter_SEED    := 11
front_fs4_SEED       := 12
front_clip_SEED      := 13
front_reset_SEED     := 14
front_config_SEED    := 18
front_fields_SEED    := 19
front_agc_step_SEED  := 15
front_agc_hold_SEED  := 16
front_agc_limit_SEED := 17

define front_test
TESTS += front_$(1)
front_$(1)_BENCH := front
front_$(1)_ARGS  := +seed=$$(front_$(1)_SEED)
front_$(1)_PRE   := python3 -m tgmodel.front vectors --case $(1) --seed $$(front_$(1)_SEED) --out $$$$TEST_DIR
front_$(1)_POST  := python3 -m tgmodel.front check --dir $$$$TEST_DIR
endef

$(foreach case,$(FRONT_CASES),$(eval $(call front_test,$(case))))
