# -----------------------------------------------------------------------------
# tests.mk : tg_out unit tests
# -----------------------------------------------------------------------------

BENCHES += out
out_TOP   := tb_out
out_FLIST := rtl/out/out.f
out_SRCS  := dv/common/tb_pkg.sv dv/common/tb_watchdog.sv dv/unit/out/tb_out.sv

# three events per cycle against the event queue, then stalls past the FIFO
TESTS += out_events
out_events_BENCH := out
out_events_ARGS  := +seed=51 +case=events

# symbol completions bunched against busy measurement and event sources
TESTS += out_symbols
out_symbols_BENCH := out
out_symbols_ARGS  := +seed=52 +case=symbols

# measurement staging full, every record length from 3 to 32
TESTS += out_meas
out_meas_BENCH := out
out_meas_ARGS  := +seed=53 +case=meas

# two-word measurement records, the shortest the interface allows
TESTS += out_meas_short
out_meas_short_BENCH := out
out_meas_short_ARGS  := +seed=54 +case=meas +short_length=2

# reset in mid-traffic, traffic from the first cycle after it
TESTS += out_reset
out_reset_BENCH := out
out_reset_ARGS  := +seed=55 +case=reset
