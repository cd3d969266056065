# -----------------------------------------------------------------------------
# tests_stale.mk : top-level setting commits over stale work
# -----------------------------------------------------------------------------

top_VFLAGS += +incdir+dv/top

# channel 0 alone, its nominal moved by a commit without a disable while its
# fourth look is transformed; the run ends once a look of the new setting can
# have ended
TESTS += top_stale
top_stale_BENCH   := top
top_stale_ARGS    := +seed=61 +case=stale +stale_look=1
top_stale_POST    := $(PYTHON) -m tgmodel.stale top --dir $$TEST_DIR
top_stale_TIMEOUT := 1200

# disable, retune and enable while a look is queued, while it runs and while a
# sideband test of a forced sideband lock runs, each followed by the lock
LONG_TESTS += top_stale_long
top_stale_long_BENCH   := top
top_stale_long_ARGS    := +seed=61 +case=stale
top_stale_long_POST    := $(PYTHON) -m tgmodel.stale top --dir $$TEST_DIR
top_stale_long_TIMEOUT := 2400
