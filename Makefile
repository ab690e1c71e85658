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
# Lint: Verilator -Wall and slang on every build
# -----------------------------------------------------------------------------
LINT_TARGETS := $(foreach v,$(VARIANTS),lint-verilator-$(v) lint-slang-$(v))
lint: $(LINT_TARGETS)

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

test: $(TEST_TARGETS)

# -----------------------------------------------------------------------------
# Tool-specific steps
# -----------------------------------------------------------------------------
include dv/mutants/mutants.mk
include tools/tools.mk
include tools/synth.mk

summary:
	@results=$$(cat $(RESULTS_DIR)/*.result 2>/dev/null); \
	 pass=$$(grep -c '^PASS' <<< "$$results"); \
	 fail=$$(grep -c '^FAIL' <<< "$$results"); \
	 known=$$(grep -c '^KNOWN' <<< "$$results"); \
	 grep '^FAIL\|^KNOWN' <<< "$$results"; \
	 echo "$$known known issues (dv/known_issues.txt)"; \
	 echo "$$pass passed, $$fail failed"; \
	 [ "$$fail" -eq 0 ] && [ "$$pass" -gt 0 ]

clean:
	rm -rf $(BUILD_DIR)
