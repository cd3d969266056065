# -----------------------------------------------------------------------------
# Makefile : lint, elaboration, tests and mutants
# -----------------------------------------------------------------------------

SHELL      := /bin/bash
PYTHON     ?= python3
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)
VL_JOBS    ?= 2
VL_COVERAGE?= --coverage-line --coverage-user
BUILD      := build
# wall time of make ci, taken when the top make reads this file
CI_START   := $(shell date +%s)

export PYTHONPATH := $(CURDIR)/dv/model
export TMPDIR     ?= /tmp

BENCHES    :=
TESTS      :=
# long forms of tests whose short forms are in TESTS, run by make test-long
LONG_TESTS :=
include $(sort $(wildcard dv/*/tests*.mk dv/unit/*/tests*.mk))

RTL_SRCS   := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
DV_SRCS    := $(shell find dv -name '*.sv' -o -name '*.svh')
FORMAT_SRCS:= $(shell find rtl dv -name '*.sv' -o -name '*.svh')

# ============================================================================
# Builds
# ============================================================================

# benches of a whole shipped build bring their own common list
flist_args = $(if $(filter rtl/tg_top.f rtl/tg_backend.f,$(1)),,+incdir+rtl/common -f rtl/common/common.f) \
             $(addprefix -f ,$(1))

VL_BASE_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                  +incdir+rtl/common +incdir+dv/common --output-split-cfuncs 2000 -j $(VL_JOBS)
# A bench marked NOCOV is built as the test benches are, less coverage. The
# longest back-end tests run on one, because coverage costs them about 40 %
# of their run time, and make coverage leaves their tests out by name.
VL_NOCOV_FLAGS := $(VL_BASE_FLAGS) --x-assign unique --x-initial unique
VL_BENCH_FLAGS := $(VL_NOCOV_FLAGS) $(VL_COVERAGE)

# Statistical trials run on their own bench, built without coverage and with
# X resolved to zero, because both cost run time the trials have no use for.
# make test keeps unique X and coverage. FAST_BENCH=1 builds the benches of
# make test in the same way for a single run by hand.
VL_TRIAL_FLAGS := $(VL_BASE_FLAGS) --x-assign fast --x-initial fast
FAST_BENCH     ?=
bench_flags     = $(if $(FAST_BENCH),$(VL_TRIAL_FLAGS),$(if $($(1)_NOCOV),$(VL_NOCOV_FLAGS),$(VL_BENCH_FLAGS)))

.PHONY: all ci lint elab test test-long run-test coverage formal mutants clean
all: ci

# ============================================================================
# Lint
# ============================================================================

VL_LINT := $(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt

lint:
	$(VL_LINT) -f rtl/tg_top.f --top-module tg_top
	$(VL_LINT) -f rtl/tg_backend.f --top-module tg_core
	$(VL_LINT) -f rtl/tg_backend.f --top-module tg_chan_branch
	$(SLANG) --quiet -f rtl/tg_top.f --top tg_top
	$(SLANG) --quiet -f rtl/tg_backend.f --top tg_core --top tg_chan_branch
	verible-verilog-format --verify --inplace $(FORMAT_SRCS)
	@echo "lint: clean"

# ============================================================================
# Elaboration check
# ============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	ELAB_TOPS=tg_top ELAB_FLIST=rtl/tg_top.f $(YOSYS) -q -l $(BUILD)/elab/top.log -c syn/elab.tcl
	ELAB_TOPS="tg_core tg_chan_branch" ELAB_FLIST=rtl/tg_backend.f $(YOSYS) -q -l $(BUILD)/elab/backend.log -c syn/elab.tcl
	@echo "elab: clean"

# ============================================================================
# Tests
# ============================================================================

# every bench prints its signal time per CPU minute as it ends
BENCH_COMMON := dv/common/tb_speed.sv

.SECONDEXPANSION:

$(BUILD)/bench/%/stamp: Makefile $(RTL_SRCS) $(DV_SRCS) $$($$*_SRCS)
	@mkdir -p $(@D)
	@rm -f $@
	@if $(VERILATOR) $(call bench_flags,$*) $(call flist_args,$($*_FLIST)) $(BENCH_COMMON) $($*_SRCS) $($*_VFLAGS) \
	     --top-module $($*_TOP) -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1; \
	 then echo ok > $@; else echo failed > $@; echo "bench $* failed to build, see $(@D)/build.log"; fi

$(BUILD)/trial/%/stamp: Makefile $(RTL_SRCS) $(DV_SRCS) $$($$*_SRCS)
	@mkdir -p $(@D)
	@rm -f $@
	@$(VERILATOR) $(VL_TRIAL_FLAGS) $(call flist_args,$($*_FLIST)) $(BENCH_COMMON) $($*_SRCS) $($*_VFLAGS) \
	   --top-module $($*_TOP) -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 \
	 || { echo "trial bench $* failed to build, see $(@D)/build.log"; exit 1; }
	@echo ok > $@

$(BUILD)/tests/%/status: $(BUILD)/bench/$$($$*_BENCH)/stamp FORCE
	@$(PYTHON) dv/scripts/run_test.py --name $* --bench-dir $(BUILD)/bench/$($*_BENCH) \
	  --args '$($*_ARGS)' --pre '$($*_PRE)' --post '$($*_POST)' --timeout '$($*_TIMEOUT)'

FORCE:

# Jobs start longest first, by the CPU minutes in dv/run_minutes.txt, so the
# short unit tests fill the cores around the long runs.
SCHEDULE      := $(PYTHON) dv/scripts/schedule.py --minutes dv/run_minutes.txt --build $(BUILD)
ORDERED_TESTS  = $(shell $(SCHEDULE) --tests $(TESTS))

# The benches of the registered tests, coverage and no-coverage forms alike,
# are all built before any test starts, so the longest tests start at once.
# The benches of the longest tests are built first. A bench that fails to
# build writes a stamp that fails each of its tests.
uniq         = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
TEST_BENCHES = $(call uniq,$(foreach t,$(patsubst $(BUILD)/tests/%/status,%,$(ORDERED_TESTS)),$($(t)_BENCH)))
BENCH_STAMPS = $(foreach b,$(TEST_BENCHES),$(BUILD)/bench/$(b)/stamp)

.PHONY: benches
benches:
	@test -n "$(strip $(BENCH_STAMPS))" || { echo "benches: no bench registered"; exit 1; }
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory -k -j $(JOBS) $(BENCH_STAMPS) || true; \
	 echo "benches: $(words $(BENCH_STAMPS)) built or up to date in $$(( $$(date +%s) - start )) s"

test: benches
	@rm -rf $(BUILD)/tests
	@goals="$(ORDERED_TESTS)"; test -n "$$goals" || { echo "test: no tests scheduled"; exit 1; }; \
	 $(MAKE) --no-print-directory -k -j $(JOBS) $$goals || true
	@$(PYTHON) dv/scripts/summary.py $(TESTS)

# The long forms share the test rule, so make run-test runs one of them alone.
test-long:
	@test -n "$(strip $(LONG_TESTS))" || { echo "test-long: no long tests registered"; exit 1; }
	@$(MAKE) --no-print-directory benches TESTS="$(LONG_TESTS)"
	@rm -rf $(addprefix $(BUILD)/tests/,$(LONG_TESTS))
	@goals="$$($(SCHEDULE) --tests $(LONG_TESTS))"; \
	 $(MAKE) --no-print-directory -k -j $(JOBS) $$goals || true
	@$(PYTHON) dv/scripts/summary.py $(LONG_TESTS)

run-test:
	@rm -rf $(BUILD)/tests/$(T)
	@$(MAKE) --no-print-directory $(BUILD)/tests/$(T)/status
	@$(PYTHON) dv/scripts/summary.py $(T)

# ============================================================================
# make ci
# ============================================================================

# The tests, the mutant rows and the proofs share one pool of JOBS jobs,
# longest first, so no core waits for the end of a phase. The test benches
# are built before the pool, because mutant rows would otherwise fill the
# cores while the long tests wait for their benches. Each job only records
# its result, and the summaries after the pool decide the outcome.
# CI_TESTS and CI_MUTANTS narrow the pool for a trial of the schedule.
CI_TESTS   ?= $(TESTS)
CI_MUTANTS ?=
POOL_GOALS  = $(shell $(SCHEDULE) --tests $(CI_TESTS) --mutants dv/mutants.tsv --formal \
                $(if $(CI_MUTANTS),--only $(CI_MUTANTS)))

ci: lint elab
	@rm -rf $(BUILD)/tests $(BUILD)/pool
	@mkdir -p $(BUILD)/pool
	@$(MAKE) --no-print-directory benches TESTS="$(CI_TESTS)"
	@goals="$(POOL_GOALS)"; test -n "$$goals" || { echo "ci: no jobs scheduled"; exit 1; }; \
	 start=$$(date +%s); \
	 $(MAKE) --no-print-directory -k -j $(JOBS) $$goals || true; \
	 echo "ci: pool of $$(echo $$goals | wc -w) jobs ended in $$(( $$(date +%s) - start )) s"
	@status=0; \
	 $(PYTHON) dv/scripts/summary.py $(TESTS) || status=1; \
	 $(MAKE) --no-print-directory coverage || status=1; \
	 cat $(BUILD)/pool/formal.log; \
	 test "$$(cat $(BUILD)/pool/formal.status 2>/dev/null)" = 0 || { echo "formal: failed or not run"; status=1; }; \
	 $(PYTHON) dv/scripts/run_mutants.py dv/mutants.tsv --collect $(BUILD)/pool/mutants || status=1; \
	 echo "ci: $$(( $$(date +%s) - $(CI_START) )) s"; \
	 exit $$status

$(BUILD)/pool/mutants/%: FORCE
	@$(PYTHON) dv/scripts/run_mutants.py dv/mutants.tsv --row $* $@

$(BUILD)/pool/formal.status: FORCE
	@$(MAKE) --no-print-directory formal > $(BUILD)/pool/formal.log 2>&1; echo $$? > $@

# ============================================================================
# Coverage of the last make test
# ============================================================================

NOCOV_TESTS   = $(foreach t,$(TESTS),$(if $($($(t)_BENCH)_NOCOV),$(t)))

coverage:
	@echo "coverage leaves out the tests of benches built without it: $(strip $(NOCOV_TESTS))"
	@$(PYTHON) dv/scripts/coverage.py --tests $(filter-out $(NOCOV_TESTS),$(TESTS))

# ============================================================================
# Formal
# ============================================================================

SBY_FILES := $(sort $(wildcard formal/*/*.sby))

formal:
	@test -n "$(SBY_FILES)" || { echo "formal: no proofs found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@fail=0; for f in $(SBY_FILES); do \
	  name=$$(basename $$f .sby); \
	  if (cd $$(dirname $$f) && sby -f -d $(CURDIR)/$(BUILD)/formal/$$name $$(basename $$f)) \
	       > $(BUILD)/formal/$$name.log 2>&1 \
	     && grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; \
	  then echo "PASS $$name"; else echo "FAIL $$name"; fail=1; fi; \
	done; exit $$fail

# ============================================================================
# Mutants
# ============================================================================

# MUTANTS names rows to run alone (make mutants MUTANTS="M1 M9")
mutants:
	YOSYS=$(YOSYS) $(PYTHON) dv/scripts/run_mutants.py dv/mutants.tsv --jobs $(JOBS) \
	  $(if $(MUTANTS),--only $(MUTANTS))

clean:
	rm -rf $(BUILD)

# ============================================================================
# Synthesis and layout
# ============================================================================

include syn/flow.mk
