# -----------------------------------------------------------------------------
# tests.mk : tg_demod unit tests
# -----------------------------------------------------------------------------

BENCHES += demod
demod_TOP    := tb_demod
demod_FLIST  := rtl/tg_backend.f
demod_SRCS   := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/plant/tb_plant_pkg.sv \
                dv/unit/demod/tb_demod.sv
demod_VFLAGS := -MAKEFLAGS OPT_FAST=-O2

DEMOD_CASES := bpsk_1k bpsk_16k bpsk_256k qpsk uqpsk snr subc gear

demod_bpsk_1k_SEED   := 41
demod_bpsk_16k_SEED  := 42
demod_bpsk_256k_SEED := 43
demod_qpsk_SEED      := 44
demod_uqpsk_SEED     := 45
demod_snr_SEED       := 46
demod_subc_SEED      := 47
demod_gear_SEED      := 49

define demod_test
TESTS += demod_$(1)
demod_$(1)_BENCH   := demod
demod_$(1)_ARGS    := +seed=$$(demod_$(1)_SEED) +case=$(1)
demod_$(1)_POST    := $$(PYTHON) -m tgmodel.symbols check --dir $$$$TEST_DIR
demod_$(1)_TIMEOUT := 600
endef

$(foreach case,$(DEMOD_CASES),$(eval $(call demod_test,$(case))))

BENCHES += demod_qarm
demod_qarm_TOP    := tb_demod_qarm
demod_qarm_FLIST  := rtl/tg_backend.f
demod_qarm_SRCS   := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/unit/demod/tb_demod_qarm.sv
demod_qarm_VFLAGS := -MAKEFLAGS OPT_FAST=-O2

TESTS += demod_qarm_noise
demod_qarm_noise_BENCH   := demod_qarm
demod_qarm_noise_ARGS    := +seed=48
demod_qarm_noise_TIMEOUT := 600

# spread of the symbol amplitude S after a restart of the symbol moments, bit-exact
# model of the means and the sequential unit, against the figure of the specification
.PHONY: demod-gear-model
demod-gear-model:
	$(PYTHON) -m tgmodel.moments spread --trials 20000
