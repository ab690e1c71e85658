# =============================================================================
# pnr.mk : laypnr layout under the stock flow
# =============================================================================
# Each layout runs the OpenROAD-flow-scripts Makefile with laypnr as
# OPENROAD_EXE, on the netlist of make synth, in build/pnr/<layout>/.

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
LAYPNR       ?= $(shell command -v laypnr)
PNR_DIR      := $(BUILD_DIR)/pnr
PNR_CONFIG   := $(ROOT)/syn/pnr/config.mk
PNR_SDC      := $(ROOT)/syn/pnr/constraints.sdc
PNR_CHECK    := $(ROOT)/syn/pnr/check_layout.py
PNR_NETLIST  := $(BUILD_DIR)/synth/synth.v
PNR_CORES    ?= 2
PNR_JOBS     ?= 2

# units: one layout per kept unit of synthesis, each module once (the three
# engines share one layout); whole: the top level in one layout. Units are
# the default, because the whole block spent seven minutes on four cores
# before global placement began, which puts its full run well past an hour.
# They are listed largest first, so that make -j starts the long runs first.
PNR_MODE     ?= units
PNR_UNITS    := tk_encoder tk_syndrome tk_error_eval tk_egress tk_synth_engine \
  tk_frame_tracker tk_root_search tk_trial_select tk_regs tk_stats tk_frame_store tk_ingress \
  tk_ctx_store tk_gen_table tk_reset_sync
PNR_LAYOUTS   = $(if $(filter units,$(PNR_MODE)),$(PNR_UNITS),$(TOP))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The netlist and SDC are put in place as the flow's synthesis results and
# passed to make with -o, so the flow starts at the floorplan and does not
# synthesize again. The flow's own make runs with -j 1, because its stages
# are not ordered for parallel make.
.PHONY: pnr pnr-layouts pnr-check

# Two layouts of two cores each run at once by default.
pnr:
	@$(MAKE) --no-print-directory synth
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) -k pnr-layouts; \
	 $(MAKE) --no-print-directory pnr-check

pnr-layouts: $(addprefix pnr-,$(PNR_LAYOUTS))

pnr-check:
	@python3 $(PNR_CHECK) $(addprefix $(PNR_DIR)/,$(PNR_LAYOUTS))

pnr-%:
	@test -n "$(LAYPNR)" || { echo "laypnr not found"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "$(PNR_NETLIST) missing, run make synth"; exit 1; }
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*/results/asap7/$*/base
	@cp $(PNR_NETLIST) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v
	@cp $(PNR_SDC) $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc
	@echo "layout $* started $$(date +%T), logs in $(PNR_DIR)/$*/logs"
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory -j 1 -C $(PNR_DIR)/$* -f $(FLOW_HOME)/Makefile \
	   DESIGN_CONFIG=$(PNR_CONFIG) \
	   WORK_HOME=$(PNR_DIR)/$* \
	   DESIGN_NAME=$* \
	   DESIGN_NICKNAME=$* \
	   SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	   OPENROAD_EXE=$(LAYPNR) \
	   NUM_CORES=$(PNR_CORES) \
	   -o $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.v \
	   -o $(PNR_DIR)/$*/results/asap7/$*/base/1_2_yosys.sdc \
	   finish > $(PNR_DIR)/$*/flow.log 2>&1; \
	 status=$$?; \
	 echo "wall_s $$(( $$(date +%s) - start ))" > $(PNR_DIR)/$*/run_time.txt; \
	 echo "layout $* exit $$status after $$(( $$(date +%s) - start )) s"; \
	 tail -n 5 $(PNR_DIR)/$*/flow.log; \
	 exit $$status

# Every kept unit of synthesis has a layout of its own in units mode.
ifneq ($(filter-out $(PNR_UNITS),$(SYNTH_KEEP)),)
  $(error PNR_UNITS lacks $(filter-out $(PNR_UNITS),$(SYNTH_KEEP)))
endif
