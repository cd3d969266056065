# -----------------------------------------------------------------------------
# tests_pm.mk : tg_acq PM carrier test at use-case tone sets
# -----------------------------------------------------------------------------

# one 100 kHz tone at 1.4 rad, carrier and either sideband first; tones near
# 100 and 30 kHz at 1.8 rad, each cross-product first; tones at 50 and
# 100 kHz; carriers at +-250 kHz with tones at 100 and 200 kHz
ACQ_PM_CASES := pm_first14 pm_first18 pm_harmonic pm_edge

acq_pm_first14_SEED  := 51
acq_pm_first18_SEED  := 52
acq_pm_harmonic_SEED := 53
acq_pm_edge_SEED     := 54

ACQ_PM_CHECK := $(PYTHON) -c "import sys; from tgmodel import acq, dsp; dsp.exit_with(acq.check_pm_case(sys.argv[1]))"

define acq_pm_test
TESTS += acq_$(1)
acq_$(1)_BENCH   := acq
acq_$(1)_ARGS    := +seed=$$(acq_$(1)_SEED)
acq_$(1)_PRE     := $(PYTHON) -m tgmodel.acq vectors --case $(1) --seed $$(acq_$(1)_SEED) --out $$$$TEST_DIR
acq_$(1)_POST    := $(ACQ_PM_CHECK) $$$$TEST_DIR
acq_$(1)_TIMEOUT := 1800
endef

$(foreach case,$(ACQ_PM_CASES),$(eval $(call acq_pm_test,$(case))))
