# =============================================================================
# gls.mk : Poppy runs of the synthesized netlist
# =============================================================================
# Both runs take the netlist of make synth with the ASAP7 RVT cell models
# (timing off) and the project's own fakeram models.

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
POPPY           ?= poppy
GLS_DIR         := $(BUILD_DIR)/gls
GLS_NETLIST     ?= $(SYNTH_DIR)/synth.v
GLS_CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS       := $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MACROS      := $(wildcard $(ROOT)/rtl/macros/*.sv)
GLS_SOURCES     := +incdir+$(ROOT)/rtl $(GLS_CELLS) $(GLS_MACROS) $(GLS_NETLIST)
GLS_THREADS     ?= 3
GLS_TEST        ?= store_wrap
GLS_SEED        ?= 1
GLS_TEST_ARGS   ?=
GLS_TIMEOUT     ?= 14400
RESET_X_TIMEOUT ?= 1800

.PHONY: gls gls-build gls-cells reset-x reset-x-rtl

# Name of the verdict line, also for a failure before the run
reset-x reset-x-rtl: GLS_NAME := reset_x
gls gls-build: GLS_NAME := gls

# The netlist is made again when the RTL changes
$(GLS_NETLIST): $(TB_RTL) $(wildcard $(ROOT)/rtl/*.f)
	@$(MAKE) --no-print-directory synth || { echo "TEST $(GLS_NAME): FAIL no netlist"; exit 1; }

# Missing cell models stop the run rather than leave cells unresolved
gls-cells:
	@for file in $(GLS_CELLS); do \
	   [ -f $$file ] || { echo "TEST $(GLS_NAME): FAIL cell model $$file not found"; exit 1; }; \
	 done
	@[ -n "$(wildcard $(GLS_CELL_DIR)/*RVT*.v)" ] || \
	  { echo "TEST $(GLS_NAME): FAIL no RVT cell models in $(GLS_CELL_DIR)"; exit 1; }

# -----------------------------------------------------------------------------
# Reset from X
# -----------------------------------------------------------------------------
# Four-state run from power-up, every register and memory word unknown.
# reset-x-rtl runs the same bench on the RTL, to tell a design fault from one
# of synthesis. $(1) folder, $(2) sources.
define GLS_RESET_X
	@mkdir -p $(GLS_DIR)/$(1)
	@start=$$(date +%s); \
	 timeout $(RESET_X_TIMEOUT) /usr/bin/time -v \
	   $(POPPY) sim -nospecify --threads 1 --build-threads $(GLS_THREADS) \
	   --cache $(GLS_DIR)/$(1)/cache $(2) \
	   $(ROOT)/dv/gls/tk_reset_x_tb.sv --top tk_reset_x_tb > $(GLS_DIR)/$(1)/run.log 2>&1; \
	 status=$$?; \
	 grep -E '^(ERROR|reset_x:)' $(GLS_DIR)/$(1)/run.log | sed 's/clock [0-9]*:/clock N:/' | sort | uniq -c; \
	 grep -E 'Elapsed|Maximum resident' $(GLS_DIR)/$(1)/run.log; \
	 echo "reset_x: exit $$status after $$(( $$(date +%s) - start )) s, log $(GLS_DIR)/$(1)/run.log"; \
	 line=$$(grep -E '^TEST reset_x: (PASS|FAIL)' $(GLS_DIR)/$(1)/run.log | tail -n 1); \
	 if [ $$status -eq 124 ]; then echo "TEST reset_x: FAIL time-out after $(RESET_X_TIMEOUT) s"; exit 1; fi; \
	 if [ -z "$$line" ]; then echo "TEST reset_x: FAIL no verdict, exit $$status"; exit 1; fi; \
	 if [ $$status -ne 0 ] && [[ "$$line" == *PASS ]]; then echo "TEST reset_x: FAIL exit $$status"; exit 1; fi; \
	 echo "$$line"; \
	 [[ "$$line" == *PASS ]]
endef

reset-x: $(GLS_NETLIST) gls-cells
	$(call GLS_RESET_X,reset_x,$(GLS_SOURCES))

reset-x-rtl:
	$(call GLS_RESET_X,reset_x_rtl,-f $(ROOT)/rtl/tk_irs.f)

# -----------------------------------------------------------------------------
# Top-level test on the netlist
# -----------------------------------------------------------------------------
# The C++ harness without its internal probes, which the netlist lacks
GLS_BIN    := $(GLS_DIR)/obj/tb_top
GLS_VFLAGS := --cc --exe --build -j $(GLS_THREADS) --top-module tk_irs_top \
              -Wno-fatal --x-assign unique --x-initial unique \
              -CFLAGS "$(TB_CFLAGS) -DTB_NO_PROBE" \
              -Mdir $(GLS_DIR)/obj -o tb_top $(GLS_SOURCES)

gls-build: $(GLS_BIN)

$(GLS_BIN): $(GLS_NETLIST) $(TB_SHARED_OBJS) $(TB_ROOT)/dv/tb/tb_dut_verilator.cpp $(TB_CXX_HDRS) \
            | gls-cells
	@mkdir -p $(GLS_DIR)/obj
	@rm -f $@
	@start=$$(date +%s); \
	 /usr/bin/time -v $(POPPY) verilate $(GLS_VFLAGS) $(TB_ROOT)/dv/tb/tb_dut_verilator.cpp \
	   $(TB_SHARED_OBJS) > $(GLS_DIR)/build.log 2>&1; \
	 status=$$?; \
	 grep -E 'Elapsed|Maximum resident' $(GLS_DIR)/build.log; \
	 echo "gls build: exit $$status after $$(( $$(date +%s) - start )) s, log $(GLS_DIR)/build.log"; \
	 [ $$status -eq 0 ] && [ -x $@ ] || \
	   { tail -n 30 $(GLS_DIR)/build.log; echo "TEST $(GLS_NAME): FAIL build, exit $$status"; exit 1; }

gls: $(GLS_BIN)
	@$(TB_RUN) gls $(GLS_TIMEOUT) $(GLS_DIR)/$(GLS_TEST).log \
	  /usr/bin/time -v -o $(GLS_DIR)/$(GLS_TEST).time \
	  $(GLS_BIN) --test $(GLS_TEST) --name gls --seed $(GLS_SEED) $(GLS_TEST_ARGS) \
	  $(call TB_PLUSARGS,$(GLS_SEED))
	@grep -E 'Elapsed|Maximum resident' $(GLS_DIR)/$(GLS_TEST).time
