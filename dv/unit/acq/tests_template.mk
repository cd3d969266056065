# -----------------------------------------------------------------------------
# tests_template.mk : tg_acq template-search cases
# -----------------------------------------------------------------------------

# swept BPSK at 1 ksym/s, BPSK at 4 ksym/s and noise alone, four frames per look
acq_template_low_SEED := 44
$(eval $(call acq_test,template_low))
