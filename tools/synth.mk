# =============================================================================
# synth.mk : gatesyn synthesis of the default build
# =============================================================================
# Slow corner (SS, 0.63 V, 100 C), RVT cells, SRAM macros as black boxes with
# their Liberty timing. Reports and netlists go to build/synth/.

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
SYNTH_DIR      := $(BUILD_DIR)/synth
SYNTH_FLIST    ?= $(FLIST_enc1_era1)
SYNTH_THREADS  ?= 4
SYNTH_PATHS    ?= 10
ASAP7_NLDM     := $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_LIBS := \
  $(ASAP7_NLDM)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

SYNTH_MACROS     := fakeram7_256x256 fakeram7_256x32 fakeram_256x128
SYNTH_MACRO_LIBS := $(foreach m,$(SYNTH_MACROS),$(ASAP7_NLDM)/$(m).lib)

# Same cells as the layout platform leaves out
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units kept as their own modules, one per top-level instance u_*
SYNTH_KEEP := tk_reset_sync tk_regs tk_stats tk_ingress tk_frame_store \
  tk_syndrome tk_trial_select tk_ctx_store tk_frame_tracker tk_synth_engine tk_root_search \
  tk_error_eval tk_egress tk_gen_table tk_encoder

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
.PHONY: synth

synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@SYN_TOP=$(TOP) \
	 SYN_FLIST=$(SYNTH_FLIST) \
	 SYN_SDC=$(ROOT)/syn/constraints.sdc \
	 SYN_OUT=$(SYNTH_DIR) \
	 SYN_LIBS="$(SYNTH_LIBS)" \
	 SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	 SYN_MACROS="$(SYNTH_MACROS)" \
	 SYN_RESET=rst_ni \
	 SYN_KEEP="$(SYNTH_KEEP)" \
	 SYN_DONT_USE="$(SYNTH_DONT_USE)" \
	 SYN_THREADS=$(SYNTH_THREADS) \
	 SYN_PATHS=$(SYNTH_PATHS) \
	 gatesyn --run-record $(SYNTH_DIR)/run.json tools/synth.tcl \
	   > $(SYNTH_DIR)/synth.log 2>&1; \
	 status=$$?; \
	 grep -E 'ERROR|Warning|FLOW-04[0-2]|PROOF-001' $(SYNTH_DIR)/synth.log; \
	 cat $(SYNTH_DIR)/results.rpt $(SYNTH_DIR)/worst_paths.rpt \
	   $(SYNTH_DIR)/unit_paths.rpt 2> /dev/null; \
	 echo "synthesis exit $$status, reports in $(SYNTH_DIR)"; \
	 exit $$status
