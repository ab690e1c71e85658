# =============================================================================
# equivalence.mk : eqcheck of each routed netlist against the RTL
# =============================================================================
# The reference of each layout is written by gatesyn ref from the default
# build's sources, with the macro models as black boxes, and the routed
# netlist of make pnr is proved against it. Only exit 0 of eqcheck passes.

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
EQCHECK      ?= eqcheck
EQ_DIR       := $(BUILD_DIR)/eq
EQ_WALL_S    ?= 3600
EQ_THREADS   ?= 2
EQ_RESET_CYCLES ?= 2
EQ_LIBS      := $(SYNTH_LIBS)

# Parameters that the top level gives its units, where they differ from
# the defaults of the unit
EQ_PARAMS_tk_regs          := -G ENCODER_EN=1 -G ERASURE_EN=1 -G NUM_ENGINES=3
EQ_PARAMS_tk_frame_tracker := -G NUM_ENGINES=3

EQ_LAYOUTS    = $(PNR_LAYOUTS)

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
.PHONY: equivalence
equivalence: $(addprefix equivalence-,$(EQ_LAYOUTS))
	@fail=0; \
	 for name in $(EQ_LAYOUTS); do \
	   status=$$(cat $(EQ_DIR)/$$name/exit_code 2> /dev/null || echo none); \
	   echo "eqcheck $$name exit $$status"; \
	   [ "$$status" = 0 ] || fail=1; \
	 done; \
	 exit $$fail

# eqcheck refuses inputs in its working folder, so they go one folder below.
equivalence-%:
	@netlist=$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v; \
	 test -f $$netlist || { echo "$$netlist missing, run make pnr"; exit 1; }; \
	 rm -rf $(EQ_DIR)/$*; \
	 mkdir -p $(EQ_DIR)/$*/in; \
	 grep -v -e '^//' $(SYNTH_FLIST) > $(EQ_DIR)/$*/in/sources.f; \
	 cp $$netlist $(EQ_DIR)/$*/in/routed.v; \
	 gatesyn ref --top $* $(EQ_PARAMS_$*) -f $(EQ_DIR)/$*/in/sources.f \
	   $(foreach m,$(SYNTH_MACROS),--blackbox $(m)) \
	   --findings $(EQ_DIR)/$*/in/findings.txt \
	   -o $(EQ_DIR)/$*/in/ref.v > $(EQ_DIR)/$*/ref.log 2>&1 \
	   || { echo "reference of $* failed, see $(EQ_DIR)/$*/ref.log"; echo 5 > $(EQ_DIR)/$*/exit_code; exit 1; }; \
	 { echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$*'"; \
	   echo "verilog_design2_top: '$*'"; \
	   echo "liberty_files:"; \
	   for lib in $(EQ_LIBS); do echo "  - '$$lib'"; done; \
	   echo "mode: replace"; \
	   echo "reset: {rst_ni: 0}"; \
	   echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	   echo "unset_registers: chosen_after_reset"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: ['clk_i']"; \
	   echo "threads: $(EQ_THREADS)"; \
	   echo "budget_wall_s: $(EQ_WALL_S)"; \
	   echo "report_json: 'report.json'"; \
	   echo "log_file: 'eqcheck.log'"; \
	 } > $(EQ_DIR)/$*/job.yaml; \
	 start=$$(date +%s); \
	 cd $(EQ_DIR)/$* && $(EQCHECK) --config job.yaml > run.log 2>&1; \
	 status=$$?; \
	 echo $$status > exit_code; \
	 echo "wall_s $$(( $$(date +%s) - start ))" > run_time.txt; \
	 echo "eqcheck $* exit $$status after $$(( $$(date +%s) - start )) s: $$(grep -o 'Verdict: .*' run.log | cut -c1-120)"; \
	 exit $$status
