# -----------------------------------------------------------------------------
# tests_usecases.mk : one top-level trial of each use case
# -----------------------------------------------------------------------------

# Each run starts from the ADC port on the trial bench, ends once its
# acceptance is decided and is checked against the model. Columns: name,
# use case, CPU minutes measured on the trial bench (longest first),
# plusargs, model checks joined by && with {dir} for the run's directory.
UC_JOBS ?= 5
UC_OUT  := $(BUILD)/usecases

UC_RUN_uc5       := uc5 5 19 '+seed=21 +case=four +cn0_db=50 +imbalance_db=0 +max_cycles=300000000' \
                    '$(PYTHON) -m tgmodel.records four --dir {dir} --lock-within 2.0'
UC_RUN_uc3_delay := uc3_delay 3 15 '+seed=12 +case=delay +level_db=0 +doppler_sign=1 +hold_ms=110' \
                    '$(PYTHON) -m tgmodel.records delay --dir {dir} && \
                     $(PYTHON) -m tgmodel.records delay-summary --points 4 {dir}'
UC_RUN_uc1       := uc1 1 9 '+seed=7 +case=uc1' \
                    '$(PYTHON) -m tgmodel.records top --dir {dir} --lock-within 0.4'
UC_RUN_uc2       := uc2 2 12 '+seed=51 +case=falselock +max_cycles=160000000' \
                    '$(PYTHON) dv/scripts/falselock_top.py --dir {dir}'
UC_RUN_uc3_range := uc3_range 3 9 '+seed=34 +case=range +hold_ms=120 +cn0_db=66' \
                    '$(PYTHON) -m tgmodel.topcases range --dir {dir}'
UC_RUN_uc4       := uc4 4 9 '+seed=5 +case=bpsk' \
                    '$(PYTHON) -m tgmodel.sc top --dir {dir}'

UC_RUNS ?= uc1 uc2 uc3_delay uc3_range uc4 uc5

# UC_RUNS="uc2" runs a part of the set
.PHONY: top-usecases
top-usecases: $(BUILD)/trial/top/stamp
	$(PYTHON) dv/scripts/usecases.py --bench $(BUILD)/trial/top/Vtb --out $(UC_OUT) \
	  --jobs $(UC_JOBS) $(foreach r,$(UC_RUNS),--run $(UC_RUN_$(r)))
