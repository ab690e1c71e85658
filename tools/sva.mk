# =============================================================================
# sva.mk : bound proof properties in top-level tests on Poppy
# =============================================================================
# The properties of dv/formal are bound into the top level, built by
# `poppy verilate` around the C++ harness, and checked as concurrent SVA on
# the tests below. A failed assertion stops the run and fails the test.
POPPY        ?= poppy
SVA_BUILD    := $(BUILD_DIR)/sva
SVA_BIN      := $(SVA_BUILD)/obj/tb_top
SVA_TESTS    := contention store_wrap reorder slot_pressure hdr_random
SVA_TARGETS  := $(addprefix formal-sva-,$(SVA_TESTS))
SVA_BINDS    := $(wildcard dv/formal/tk_*_fv.sv)
SVA_VFLAGS   := --cc --exe --top-module tk_irs_top \
                --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
                -O3 -CFLAGS "$(TB_CFLAGS)" \
                --Mdir $(SVA_BUILD)/obj -o tb_top \
                +incdir+$(ROOT)/rtl +incdir+$(ROOT)/dv/formal $(TB_VLT) -f $(TB_FILELIST) \
                $(TB_LAYOUT) $(addprefix $(ROOT)/,$(SVA_BINDS))

FORMAL_TARGETS += $(SVA_TARGETS)
formal: $(SVA_TARGETS)

$(SVA_BIN): $(TB_RTL) $(SVA_BINDS) dv/formal/tk_fv.svh $(TB_SHARED_OBJS) $(TB_CXX_SRCS) $(TB_CXX_HDRS)
	@mkdir -p $(SVA_BUILD)/obj
	cd $(ROOT) && $(POPPY) verilate $(SVA_VFLAGS) $(ROOT)/dv/tb/tb_dut_verilator.cpp \
	  $(TB_SHARED_OBJS) > $(SVA_BUILD)/verilate.log 2>&1 || (tail -n 40 $(SVA_BUILD)/verilate.log; exit 1)
	+$(MAKE) --no-print-directory -C $(SVA_BUILD)/obj -f Vtk_irs_top.mk $(TB_OPT) \
	  OBJCACHE=$(OBJCACHE) > $(SVA_BUILD)/compile.log 2>&1 || (tail -n 40 $(SVA_BUILD)/compile.log; exit 1)

# The checkers print what they saw at the end of the run, so the log shows
# that the bound properties took part.
formal-sva-%: $(SVA_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) bash -c '$(SVA_BIN) --test $* --seed 1 $(TB_ARGS_$*) \
	  $(call TB_PLUSARGS,1) > $(SVA_BUILD)/$*.log 2>&1; status=$$?; cat $(SVA_BUILD)/$*.log; \
	  grep -q "_fv: checked" $(SVA_BUILD)/$*.log || { echo "TEST $@: FAIL no checker summary"; exit 1; }; \
	  grep -q "^TEST $*: PASS" $(SVA_BUILD)/$*.log && [ $$status -eq 0 ] \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL exit $$status"'
