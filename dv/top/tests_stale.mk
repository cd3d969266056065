# -----------------------------------------------------------------------------
# tests_stale.mk : top-level retune commits over stale work
# -----------------------------------------------------------------------------

top_VFLAGS += +incdir+dv/top

# disable, retune and enable while a look is queued, while it runs and while a
# sideband test of a forced sideband lock runs
TESTS += top_stale
top_stale_BENCH   := top
top_stale_ARGS    := +seed=61 +case=stale
top_stale_POST    := $(PYTHON) -m tgmodel.stale top --dir $$TEST_DIR
top_stale_TIMEOUT := 2400
