# =============================================================================
# mutants.mk : mutant runs, top-level tests and equivalence proofs
# =============================================================================
MUTANT_JOBS          ?= 4
MUTANT_TIMEOUT       ?= 1200
MUTANT_EQUIV_TIMEOUT ?= 1200

.PHONY: mutants
mutants:
	@$(RUN_TEST) mutants 7200 python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT)

# A mutant copy builds its top-level model at -O1, because the compile of
# that model takes most of a copy's time and the compiler cache seldom serves
# it: the mutated unit is inlined into most of the generated files.
ifeq ($(MUTANT_RUN),1)
TB_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
endif

# One top-level test as its own target, for the mutant table
mutant-top-%: tb-build
	@$(RUN_TEST) mutant-top-$* 900 $(TB_BIN) --test $(firstword $(subst _s, ,$*)) \
	  $(if $(findstring _s,$*),--seed $(lastword $(subst _s, ,$*)),--seed 1) \
	  +verilator+rand+reset+2 +verilator+seed+1

# One unit of a mutant copy proved equal to the same unit of MUTANT_GOLD, for
# rows whose fault no test can observe
mutant-equiv-%:
	@$(RUN_TEST) mutant-equiv-$* $(MUTANT_EQUIV_TIMEOUT) $(ROOT)/dv/mutants/prove_equiv.sh \
	  mutant-equiv-$* $* "$(MUTANT_GOLD)" $(BUILD_DIR)/equiv/$*

# One unit of a mutant copy proved equal to the same unit of MUTANT_GOLD from
# reset, for rows whose fault is a reset value that no input sequence can
# observe. A unit listed here is read with the reduced sizes of its proofs,
# because its netlists at full size take most of the time limit.
RESET_EQUIV_SIZES_tk_syndrome = $(FORMAL_SIZES_pkg_syndrome)

mutant-reset-equiv-%:
	@$(RUN_TEST) mutant-reset-equiv-$* $(MUTANT_EQUIV_TIMEOUT) \
	  $(ROOT)/dv/mutants/prove_reset_equiv.sh mutant-reset-equiv-$* $* "$(MUTANT_GOLD)" \
	  $(BUILD_DIR)/reset_equiv/$* $(RESET_EQUIV_SIZES_$*)
