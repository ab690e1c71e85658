# =============================================================================
# Makefile : lint, test and elaboration of Tackle-IRS
# =============================================================================
SHELL       := /bin/bash
ROOT        := $(abspath .)
BUILD_DIR   := $(ROOT)/build
RESULTS_DIR := $(BUILD_DIR)/results
RUN_TEST    := RESULTS_DIR=$(RESULTS_DIR) $(ROOT)/dv/run_test.sh
JOBS        ?= $(shell nproc)
export RESULTS_DIR

# Compiler cache for the C++ of every Verilated model and of the harness.
# Paths below ROOT are hashed relative to the build folder, so the copies of
# the mutant runs hit the objects of this tree. Without ccache everything is
# still built, only uncached.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export OBJCACHE
export CCACHE_BASEDIR := $(ROOT)
ifeq ($(OBJCACHE),)
  $(info ccache not found, C++ objects are built without a cache)
endif

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
VARIANTS        := enc1_era1 enc0_era1 enc1_era0 enc0_era0
FLIST_enc1_era1 := rtl/tk_irs.f
FLIST_enc0_era1 := rtl/tk_irs_enc0_era1.f
FLIST_enc1_era0 := rtl/tk_irs_enc1_era0.f
FLIST_enc0_era0 := rtl/tk_irs_enc0_era0.f
TOP             := tk_irs_top

.PHONY: all lint test elab clean summary
all: lint test elab

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every build, module size
# -----------------------------------------------------------------------------
LINT_TARGETS := $(foreach v,$(VARIANTS),lint-verilator-$(v) lint-slang-$(v)) lint-size
lint: $(LINT_TARGETS)

lint-size:
	@$(RUN_TEST) $@ 60 python3 dv/lint/logic_lines.py

lint-verilator-%:
	@$(RUN_TEST) $@ 300 bash -c 'verilator --lint-only -Wall --timing +incdir+rtl \
	  rtl/lint/verilator.vlt -f $(FLIST_$*) --top-module $(TOP) \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL lint findings"'

lint-slang-%:
	@$(RUN_TEST) $@ 300 bash -c 'slang --quiet -Irtl -f $(FLIST_$*) --top $(TOP) \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL lint findings"'

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
TEST_TARGETS :=
include dv/model/model.mk
include dv/unit/unit.mk
include dv/unit/smoke.mk
include dv/tb/tb.mk

# Longest first: make starts the prerequisites in this order, so the model
# builds and the long runs go ahead of the short ones. Top-level runs wait for
# their build and the unit tests fill the job slots meanwhile. The order
# follows measured run times.
TEST_FIRST := $(TB_BIN) $(foreach build,$(TB_OPTION_BUILDS),$(call TB_OPTION_BIN,$(build))) \
              test-syndrome test-eval-smoke test-root-search test-measure-rate-l8 \
              test-ingress test-egress test-regs test-eval test-tracker test-encoder-smoke \
              test-measure-rate-l8_n250 test-measure-depths-random test-measure-rate-l8_era \
              test-measure-depths-l8_l1 test-top-backpressure test-measure-depths-l1_l8 \
              test-measure-rate-l3_n250 test-engine-smoke test-engine test-model test-stats \
              test-measure-rate-l1_dec test-measure-rate-l1 test-top-below_tg

test: $(TEST_FIRST) $(TEST_TARGETS)

# -----------------------------------------------------------------------------
# Tool-specific steps
# -----------------------------------------------------------------------------
include dv/mutants/mutants.mk
include dv/formal/formal.mk
include tools/tools.mk
include tools/synth.mk
include tools/gls.mk
include dv/coverage/coverage.mk
include tools/pnr.mk
include tools/equivalence.mk

# Every check of the goals in CHECKS must leave a verdict. A target that make
# never reached, for example behind a failed build under -k, counts as failed.
CHECKS         ?= lint test elab formal coverage mutants
CHECKS_lint     = $(LINT_TARGETS)
CHECKS_test     = $(TEST_TARGETS)
CHECKS_elab     = $(ELAB_TARGETS)
CHECKS_mutants  = mutants
CHECKS_formal   = $(FORMAL_TARGETS)
CHECKS_coverage = $(COV_CHECKS)
CHECK_NAMES     = $(foreach goal,$(CHECKS),$(CHECKS_$(goal)))

summary:
	@results=$$(cat $(RESULTS_DIR)/*.result 2>/dev/null); \
	 missing=""; \
	 for name in $(CHECK_NAMES); do \
	   [ -f $(RESULTS_DIR)/$$name.result ] || missing="$$missing $$name"; \
	 done; \
	 pass=$$(grep -c '^PASS' <<< "$$results"); \
	 fail=$$(grep -c '^FAIL' <<< "$$results"); \
	 known=$$(grep -c '^KNOWN' <<< "$$results"); \
	 echo "Longest checks (seconds):"; \
	 cat $(RESULTS_DIR)/*.time 2>/dev/null | sort -rn | head -n 10 | sed 's/^/  /'; \
	 grep '^FAIL\|^KNOWN' <<< "$$results"; \
	 for name in $$missing; do echo "FAIL $$name no verdict, never run"; fail=$$((fail + 1)); done; \
	 echo "$$known known issues (dv/known_issues.txt)"; \
	 echo "$$pass passed, $$fail failed"; \
	 [ "$$fail" -eq 0 ] && [ "$$pass" -gt 0 ]

clean:
	rm -rf $(BUILD_DIR)
