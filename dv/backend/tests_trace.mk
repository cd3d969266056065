# -----------------------------------------------------------------------------
# tests_trace.mk : output trace of the RTL against an earlier revision
# -----------------------------------------------------------------------------

# make trace-compare TRACE_REF=<revision> runs one case on the trial bench
# built from the current tree and on the same bench built from the RTL of the
# revision. Only rtl/ is taken from the revision, so the bench, the stimulus
# and the seed are the same in both runs. The target fails unless both runs
# exit cleanly, both write the same set of files, the set is not empty and
# every file is identical, cycle stamps included. A bench that reads its
# stimulus from its test folder (the unit benches) takes it from TRACE_INPUT,
# a folder whose files are copied into both runs' folders first, for example
# the folder of a chan unit test after its vectors were written.
TRACE_REF   ?= HEAD
TRACE_BENCH ?= backend
TRACE_ARGS  ?= +seed=1 +case=meas_tones +run_ms=60
TRACE_INPUT ?=
TRACE_DIR   := $(BUILD)/trace/$(TRACE_BENCH)

.PHONY: trace-compare

trace-compare: $(BUILD)/trial/$(TRACE_BENCH)/stamp
	@rm -rf $(TRACE_DIR)
	@mkdir -p $(TRACE_DIR)/ref $(TRACE_DIR)/run_ref $(TRACE_DIR)/run_new
	$(if $(TRACE_INPUT),cp $(TRACE_INPUT)/* $(TRACE_DIR)/run_ref/ && cp $(TRACE_INPUT)/* $(TRACE_DIR)/run_new/)
	git archive $(TRACE_REF) rtl | tar -x -C $(TRACE_DIR)/ref
	ln -s $(CURDIR)/dv $(TRACE_DIR)/ref/dv
	cd $(TRACE_DIR)/ref && $(VERILATOR) $(VL_TRIAL_FLAGS) \
	  $(call flist_args,$($(TRACE_BENCH)_FLIST)) $($(TRACE_BENCH)_SRCS) $($(TRACE_BENCH)_VFLAGS) \
	  --top-module $($(TRACE_BENCH)_TOP) -Mdir obj -o Vtb > build.log 2>&1 \
	  || { echo "trace-compare: bench of $(TRACE_REF) failed to build"; exit 1; }
	$(TRACE_DIR)/ref/obj/Vtb +test_dir=$(CURDIR)/$(TRACE_DIR)/run_ref $(TRACE_ARGS) \
	  > $(TRACE_DIR)/run_ref.log 2>&1; echo $$? > $(TRACE_DIR)/run_ref.exit
	$(BUILD)/trial/$(TRACE_BENCH)/Vtb +test_dir=$(CURDIR)/$(TRACE_DIR)/run_new $(TRACE_ARGS) \
	  > $(TRACE_DIR)/run_new.log 2>&1; echo $$? > $(TRACE_DIR)/run_new.exit
	@status=0; \
	 for run in run_ref run_new; do \
	   test "$$(cat $(TRACE_DIR)/$$run.exit)" = 0 \
	     || { echo "trace-compare: $$run exited with $$(cat $(TRACE_DIR)/$$run.exit)"; status=1; }; \
	 done; \
	 files="$$(cd $(TRACE_DIR)/run_ref && ls)"; \
	 test -n "$$files" || { echo "trace-compare: no output files"; status=1; }; \
	 test "$$files" = "$$(cd $(TRACE_DIR)/run_new && ls)" \
	   || { echo "trace-compare: the runs wrote different files"; status=1; }; \
	 for file in $$files; do \
	   if cmp -s $(TRACE_DIR)/run_ref/$$file $(TRACE_DIR)/run_new/$$file; then \
	     echo "trace-compare: $$file identical ($$(wc -c < $(TRACE_DIR)/run_new/$$file) bytes)"; \
	   else \
	     echo "trace-compare: $$file differs"; status=1; \
	   fi; \
	 done; \
	 test $$status = 0 && echo "trace-compare: $(TRACE_ARGS) identical to $(TRACE_REF)"; \
	 exit $$status
