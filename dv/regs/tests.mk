# -----------------------------------------------------------------------------
# tests.mk : top-level register, interrupt and stream tests
# -----------------------------------------------------------------------------

BENCHES += regs
regs_TOP    := tb_regs
regs_FLIST  := rtl/tg_top.f
regs_SRCS   := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/regs/tb_regs_pkg.sv \
               dv/regs/tb_regs.sv
regs_VFLAGS := +incdir+dv/regs -MAKEFLAGS OPT_FAST=-O2

# reset values, access types, strobes, read-back, W1C of set interrupt bits and
# the upper-word holding register with a running channel
TESTS += regs_access
regs_access_BENCH   := regs
regs_access_ARGS    := +seed=31 +case=access +ops=3000 +max_cycles=200000
regs_access_TIMEOUT := 300

# every PSLVERR case, with read-back of the whole map
TESTS += regs_errors
regs_errors_BENCH   := regs
regs_errors_ARGS    := +seed=32 +case=errors +rounds=6 +max_cycles=200000
regs_errors_TIMEOUT := 300

# commit timing against the loop ticks, refused requests
TESTS += regs_commit
regs_commit_BENCH   := regs
regs_commit_ARGS    := +seed=33 +case=commit +rounds=60 +max_cycles=400000
regs_commit_TIMEOUT := 300

# interrupt status, enables and irq_o from PPS, supervisor and output events
TESTS += regs_irq
regs_irq_BENCH   := regs
regs_irq_ARGS    := +seed=34 +case=irq +max_cycles=1500000
regs_irq_TIMEOUT := 300

# record stream with stalls, no loss up to the 5 ms content, exact drop count
TESTS += regs_stream
regs_stream_BENCH   := regs
regs_stream_ARGS    := +seed=35 +case=stream +rows=1952 +drops=60 +max_cycles=3000000
regs_stream_TIMEOUT := 300

# resets during transfers and output, access right after reset
TESTS += regs_reset
regs_reset_BENCH   := regs
regs_reset_ARGS    := +seed=36 +case=reset +max_cycles=600000
regs_reset_TIMEOUT := 300

# DDS word of channels in SEARCH at four nominal frequencies, every DDS_CHAN,
# five scales, an idle channel and reset
TESTS += regs_dds
regs_dds_BENCH   := regs
regs_dds_ARGS    := +seed=37 +case=dds +max_cycles=300000
regs_dds_TIMEOUT := 300

# no epoch with EPOCH_STEP below 2^31, the held low word, then exactly 2^31
TESTS += regs_epoch
regs_epoch_BENCH   := regs
regs_epoch_ARGS    := +seed=38 +case=epoch +max_cycles=1200000
regs_epoch_TIMEOUT := 300
