# =============================================================================
# tools.mk : commands of the synthesis and simulation tools
# =============================================================================
# Elaboration check: gatesyn reads each build and refuses latches,
# combinational loops, undriven and multiply driven nets. The macro
# simulation models are read as trusted cells.
GATESYN       ?= gatesyn
MACRO_MODELS  := $(wildcard rtl/macros/*.sv)
ELAB_TARGETS  := $(foreach v,$(VARIANTS),elab-$(v))

elab: $(ELAB_TARGETS)

elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$*
	@$(RUN_TEST) $@ 600 bash -c 'grep -v "rtl/macros/" $(FLIST_$*) > $(BUILD_DIR)/elab/$*/design.f; \
	  sed -i "s|-f rtl/tk_irs.f|-f $(BUILD_DIR)/elab/$*/common.f|" $(BUILD_DIR)/elab/$*/design.f; \
	  grep -v "rtl/macros/" rtl/tk_irs.f > $(BUILD_DIR)/elab/$*/common.f; \
	  $(GATESYN) lint --top $(TOP) --rules chip --no-latches --check-all \
	    $(foreach m,$(MACRO_MODELS),--ours $(m)) \
	    -f $(BUILD_DIR)/elab/$*/design.f \
	    --lists $(BUILD_DIR)/elab/$*/ \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL elaboration findings"'
include tools/sva.mk
