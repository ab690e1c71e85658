# =============================================================================
# coverage.mk : line, branch and cover point coverage of rtl/
# =============================================================================
COV_DIR      := $(ROOT)/dv/coverage
COV_BUILD    := $(BUILD_DIR)/coverage
COV_BIN      := $(COV_BUILD)/bin
COV_DATA     := $(COV_BUILD)/data
COV_MERGED   := $(COV_BUILD)/merged.dat
COV_ANNOTATE := $(COV_BUILD)/annotate
COV_REPORT   := $(COV_BUILD)/report.txt
COV_VERILATOR = $(shell command -v verilator)
COV_PYTHON   ?= python3
COV_TIMEOUT  ?= 120

# Every test that simulates RTL, as make test runs it. test-measure-decode is
# left out to save its 32 shards, and its profile (l = 4, RS(255,223), cap 25)
# also runs in above_cap. The trial decode shards are left out for the same
# reason, and both of their profiles run in trial_galois.
COV_SKIP     := test-model test-measure-decode test-measure-trial-decode-l1 \
                test-measure-trial-decode-l4
COV_TESTS     = $(filter-out $(COV_SKIP),$(TEST_TARGETS))

# The models first and the longest runs next, in the order of make test
COV_BUILDS    = tb-build $(addprefix tb-build-,$(TB_OPTION_BUILDS))
COV_ORDER     = $(COV_BUILDS) $(filter $(COV_TESTS),$(TEST_FIRST)) \
                $(filter-out $(TEST_FIRST),$(COV_TESTS))

# Verdicts of the coverage goal
COV_CHECKS   := coverage-tests coverage-lines coverage-branches coverage-points
COV_TARGET_LINES    := 90
COV_TARGET_BRANCHES := 90

# The instrumented runs go to their own build folders and verdicts, so they
# never mix with the plain test objects of the same names.
COV_SUBMAKE_VARS = COV_BUILD=$(COV_BUILD) BUILD_DIR=$(COV_BUILD)/build TB_BUILD=$(COV_BUILD)/build/tb \
                   UNIT_BUILD=$(COV_BUILD)/build/unit COV_ACTIVE=1

# Verilator on the path of the instrumented runs. It adds the coverage options
# and binds the file writer into whatever top module a test builds, because
# the unit scripts call verilator by name.
define COV_WRAPPER
#!/bin/sh
real=$(COV_VERILATOR)
case " $$* " in
  *" --lint-only "*) exec "$$real" "$$@" ;;
esac
top=$$(printf '%s\n' "$$@" | sed -n '/^--top-module$$/{n;p;q;}')
[ -n "$$top" ] || { echo "coverage: no --top-module in: $$*" >&2; exit 2; }
bind=$(COV_BUILD)/bind/tk_cov_bind_$$top.sv
mkdir -p $(COV_BUILD)/bind
echo "bind $$top tk_cov_probe u_tk_cov_probe ();" > "$$bind.$$$$"
mv -f "$$bind.$$$$" "$$bind"
extra=""
[ "$$top" = tk_irs_top ] && extra=$(COV_DIR)/tk_cov_top.sv
exec "$$real" --coverage-line --coverage-user "$$@" $$extra $(COV_DIR)/tk_cov_probe.sv "$$bind" \
  $(COV_DIR)/tk_cov_probe.cpp
endef

.PHONY: coverage coverage-runs coverage-report $(COV_CHECKS)

# Each test writes its files into a folder of its own name. The top-level
# models are verilated again when the bound coverage sources change.
COV_SOURCES := $(COV_DIR)/tk_cov_top.sv $(COV_DIR)/tk_cov_probe.sv $(COV_DIR)/tk_cov_probe.cpp
ifeq ($(COV_ACTIVE),1)
$(COV_TESTS): export TK_COVERAGE_DIR = $(COV_DATA)/$(notdir $@)
$(TB_OBJ)/Vtk_irs_top.mk $(foreach build,$(TB_OPTION_BUILDS),$(TB_BUILD)/obj_$(build)/Vtk_irs_top.mk): \
  $(COV_SOURCES)
endif

coverage: coverage-runs
	+@$(MAKE) --no-print-directory coverage-report

coverage-runs:
	@[ -n "$(COV_VERILATOR)" ] || { echo "coverage: verilator not found"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@rm -rf $(COV_DATA) $(COV_BUILD)/build/results $(COV_BUILD)/bind
	@mkdir -p $(COV_DATA)
	$(shell mkdir -p $(COV_BIN))$(file > $(COV_BIN)/verilator,$(COV_WRAPPER))
	@chmod +x $(COV_BIN)/verilator
	@start=$$(date +%s); \
	 PATH=$(COV_BIN):$$PATH $(MAKE) --no-print-directory -k $(COV_SUBMAKE_VARS) $(COV_BUILDS); \
	 PATH=$(COV_BIN):$$PATH $(MAKE) --no-print-directory -k $(COV_SUBMAKE_VARS) $(COV_ORDER); \
	 echo "coverage runs $$(( $$(date +%s) - start )) s"

coverage-report: $(COV_CHECKS)

# The merge and the report come first, then one verdict per figure
$(COV_REPORT): FORCE_COVERAGE
	@rm -rf $(COV_ANNOTATE) $(COV_MERGED) $(COV_REPORT) \
	  $(foreach check,$(COV_CHECKS),$(RESULTS_DIR)/$(check).result)
	@files=$$(find $(COV_DATA) -name '*.dat' | sort); \
	 [ -n "$$files" ] || { echo "coverage: no coverage files in $(COV_DATA)"; exit 1; }; \
	 verilator_coverage --write $(COV_MERGED) $$files > $(COV_BUILD)/merge.log 2>&1 \
	   || { cat $(COV_BUILD)/merge.log; exit 1; }; \
	 verilator_coverage --annotate $(COV_ANNOTATE) --annotate-points $(COV_MERGED) \
	   > $(COV_BUILD)/annotate.log 2>&1 || { cat $(COV_BUILD)/annotate.log; exit 1; }
	@$(COV_PYTHON) $(COV_DIR)/coverage_report.py --root $(ROOT) --merged $(COV_MERGED) \
	   --data $(COV_DATA) --tests "$(COV_TESTS)" --results $(COV_BUILD)/build/results \
	   --exclusions $(COV_DIR)/exclusions.txt --lines $(COV_TARGET_LINES) \
	   --branches $(COV_TARGET_BRANCHES) --out $(COV_REPORT)

.PHONY: FORCE_COVERAGE
FORCE_COVERAGE:

$(COV_CHECKS): $(COV_REPORT)
	@$(RUN_TEST) $@ $(COV_TIMEOUT) grep -E '^TEST $@: ' $(COV_REPORT)
