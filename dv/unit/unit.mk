# =============================================================================
# unit.mk : unit testbenches of the synthesis engine and error evaluator
# =============================================================================
UNIT_BUILD    := build/unit
UNIT_SEED     ?= 1
UNIT_MODEL    := $(abspath dv/model)
# No -O in -CFLAGS, which would override the split below: the evaluation code
# is optimized and the code that runs once is not
UNIT_VERILATE := verilator --cc --exe --build -j 2 --assert -Wall -Wno-fatal \
                 --x-assign unique --x-initial unique -O2 \
                 +incdir+rtl -y rtl -y rtl/macros rtl/tk_pkg.sv rtl/tk_gf_pkg.sv \
                 -CFLAGS "-std=c++17 -I$(UNIT_MODEL)" $(UNIT_MODEL)/tk_model.cpp \
                 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
UNIT_SIM_ARGS := +verilator+rand+reset+2 +verilator+seed+$(UNIT_SEED) +seed=$(UNIT_SEED)

# $(1) test name, $(2) module, $(3) time limit in seconds, $(4) bench arguments
define UNIT_TEST_RULE
.PHONY: test-$(1)
TEST_TARGETS += test-$(1)
test-$(1):
	@mkdir -p $(UNIT_BUILD)/$(1)
	@$$(if $$(RUN_TEST),$$(RUN_TEST) test-$(1) $(3)) bash -c '\
	  $(UNIT_VERILATE) --top-module $(2) --Mdir $(UNIT_BUILD)/$(1) -o tb_$(1) \
	    rtl/$(2).sv $(abspath $(wildcard dv/unit/$(1)/*.cpp)) > $(UNIT_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(UNIT_BUILD)/$(1)/build.log; echo "TEST $(1): FAIL build"; exit 1; }; \
	  $(UNIT_BUILD)/$(1)/tb_$(1) $(UNIT_SIM_ARGS) $(4)'
endef

$(eval $(call UNIT_TEST_RULE,engine,tk_synth_engine,1200,))
$(eval $(call UNIT_TEST_RULE,eval,tk_error_eval,1200,))
$(eval $(call UNIT_TEST_RULE,trial_select,tk_trial_select,600,))
$(eval $(call UNIT_TEST_RULE,erasure,tk_erasure,600,))
$(eval $(call UNIT_TEST_RULE,ctx_store,tk_ctx_store,600,))

# Header decoder: cases from galois at test time, erasure builds 1 and 0
.PHONY: test-hdr_decoder
TEST_TARGETS += test-hdr_decoder
test-hdr_decoder:
	@mkdir -p $(UNIT_BUILD)/hdr_decoder
	@$(if $(RUN_TEST),$(RUN_TEST) test-hdr_decoder 600) env BUILD_DIR=$(abspath $(UNIT_BUILD)/hdr_decoder) \
	  SEED=$(UNIT_SEED) bash dv/unit/hdr_decoder/run.sh
