# -----------------------------------------------------------------------------
# tests_sc.mk : telemetry runs of the top level
# -----------------------------------------------------------------------------

top_VFLAGS += +incdir+dv/top

# PM with a BPSK subcarrier at 128 kHz and 8 ksym/s from the ADC port, 150 ms
TESTS += top_subc
top_subc_BENCH   := top
top_subc_ARGS    := +seed=4 +case=subc
top_subc_POST    := $(PYTHON) -m tgmodel.sc top --dir $$TEST_DIR
top_subc_TIMEOUT := 1500

# BPSK at 64 ksym/s from the ADC port, line search, 250 ms, outside make test.
# TOP_SC_ARGS adds plusargs (a shorter +run_ms, for example).
TOP_SC_ARGS ?=
# The bench's own verdict is checked as well, because tee hides its exit status.
.PHONY: top-bpsk
top-bpsk: $(BUILD)/trial/top/stamp
	@rm -rf $(BUILD)/tests/top_bpsk && mkdir -p $(BUILD)/tests/top_bpsk
	$(BUILD)/trial/top/Vtb +verilator+rand+reset+2 +test_dir=$(CURDIR)/$(BUILD)/tests/top_bpsk \
	  +seed=5 +case=bpsk $(TOP_SC_ARGS) | tee $(BUILD)/tests/top_bpsk/log
	@status=0; $(PYTHON) -m tgmodel.sc top --dir $(BUILD)/tests/top_bpsk || status=1; \
	 if ! grep -q "TEST PASSED" $(BUILD)/tests/top_bpsk/log || grep -q "%Error" $(BUILD)/tests/top_bpsk/log; \
	 then echo "top-bpsk: the bench did not pass, see $(BUILD)/tests/top_bpsk/log"; status=1; fi; \
	 exit $$status
