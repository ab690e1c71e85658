# =============================================================================
# tb.mk : top-level testbench, tests and measurements
# =============================================================================
TB_DIR       := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
TB_ROOT      := $(abspath $(TB_DIR)/../..)
TB_BUILD     := $(TB_ROOT)/build/tb
TB_VARIANT   ?=
TB_OBJ       := $(TB_BUILD)/obj$(if $(TB_VARIANT),_$(TB_VARIANT))
TB_LOGS      := $(TB_BUILD)/logs$(if $(TB_VARIANT),_$(TB_VARIANT))
TB_BIN       := $(TB_OBJ)/tb_top
TB_RUN       := sh $(TB_ROOT)/dv/tb/run_test.sh

TB_VERILATOR ?= verilator
TB_PYTHON    ?= python3
TB_JOBS      ?= 2
TB_TIMEOUT   ?= 1800
TB_FILELIST  ?= $(TB_ROOT)/rtl/tk_irs.f
TB_DEFINES   ?=
TB_TEST_ARGS ?=

TB_CXX_SRCS  := $(TB_ROOT)/dv/tb/tb_tests.cpp \
                $(TB_ROOT)/dv/tb/tb_tests_enc.cpp \
                $(TB_ROOT)/dv/tb/tb_tests_hdr.cpp \
                $(TB_ROOT)/dv/tb/tb_tests_hdr2.cpp \
                $(TB_ROOT)/dv/tb/tb_tests_trial.cpp \
                $(TB_ROOT)/dv/tb/tb_tests_trial2.cpp \
                $(TB_ROOT)/dv/tb/tb_env.cpp \
                $(TB_ROOT)/dv/tb/tb_frames.cpp \
                $(TB_ROOT)/dv/tb/tb_dut_verilator.cpp \
                $(TB_ROOT)/dv/model/tk_model.cpp
TB_CXX_HDRS  := $(wildcard $(TB_ROOT)/dv/tb/*.h) $(TB_ROOT)/dv/model/tk_model.h \
                $(TB_ROOT)/sw/tk_irs_regs.h
TB_RTL       := $(wildcard $(TB_ROOT)/rtl/*.sv $(TB_ROOT)/rtl/*.svh)
TB_VLT       := $(TB_ROOT)/dv/tb/tb_probe.vlt
TB_LAYOUT    := $(TB_ROOT)/dv/tb/tb_layout_pkg.sv
TB_CXX       ?= g++
TB_INCLUDES  := -I$(TB_ROOT)/dv/tb -I$(TB_ROOT)/dv/model -I$(TB_ROOT)/sw
TB_CFLAGS    := -std=c++17 $(TB_INCLUDES)

# Optimization of the C++ code. The settle and clock functions take nearly all
# of the run time, so they get -O2, while the initial and final code runs once
# and builds fastest unoptimized. No -O may go in TB_CFLAGS, which comes after
# these on the compiler's command line and would override them.
TB_OPT       ?= OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2
TB_OPT_HARNESS ?= -O2

# Only tb_dut_verilator.cpp includes the Verilated model. The other harness
# sources are compiled once and linked into every build.
TB_HARNESS     := $(TB_BUILD)/harness
TB_SHARED_SRCS := $(filter-out %/tb_dut_verilator.cpp,$(TB_CXX_SRCS))
TB_SHARED_OBJS := $(addprefix $(TB_HARNESS)/,$(notdir $(TB_SHARED_SRCS:.cpp=.o)))

# Verilation only. The model's own makefile then runs under this make, so its
# compiles share the job slots of -j. Without -j it runs TB_JOBS compiles.
TB_VFLAGS    := --cc --exe --top-module tk_irs_top \
                --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
                -O3 -CFLAGS "$(TB_CFLAGS)" \
                --Mdir $(TB_OBJ) -o tb_top $(TB_DEFINES) \
                +incdir+$(TB_ROOT)/rtl $(TB_VLT) -f $(TB_FILELIST) $(TB_LAYOUT)
TB_MAKE_JOBS  = $(if $(filter -j%,$(MAKEFLAGS)),,-j $(TB_JOBS))

# Verilation, then the model's compiles and link. $(1) verilator flags,
# $(2) model folder.
define TB_VERILATE
	@mkdir -p $(2)
	cd $(TB_ROOT) && $(TB_VERILATOR) $(1) $(TB_ROOT)/dv/tb/tb_dut_verilator.cpp $(TB_SHARED_OBJS) \
	  > $(2)/verilate.log 2>&1 || (tail -n 40 $(2)/verilate.log; exit 1)
endef

define TB_COMPILE
	@rm -f $(1)/tb_top
	+$(MAKE) --no-print-directory $(TB_MAKE_JOBS) -C $(1) -f Vtk_irs_top.mk $(TB_OPT) \
	  OBJCACHE=$(OBJCACHE) > $(1)/compile.log 2>&1 || (tail -n 40 $(1)/compile.log; exit 1)
endef

$(TB_HARNESS)/%.o: $(TB_ROOT)/dv/tb/%.cpp $(TB_CXX_HDRS)
	@mkdir -p $(@D)
	$(OBJCACHE) $(TB_CXX) $(TB_OPT_HARNESS) $(TB_CFLAGS) -c -o $@ $<

$(TB_HARNESS)/%.o: $(TB_ROOT)/dv/model/%.cpp $(TB_CXX_HDRS)
	@mkdir -p $(@D)
	$(OBJCACHE) $(TB_CXX) $(TB_OPT_HARNESS) $(TB_CFLAGS) -c -o $@ $<

# Random initial state, seeded per run
TB_PLUSARGS   = +verilator+rand+reset+2 +verilator+seed+$(1)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Header frames (Interface Section 9)
TB_HDR_TESTS := hdr_random hdr_correct hdr_rules hdr_short hdr_bad_then_good hdr_cfg_live \
                hdr_disabled hdr_cap hdr_switch hdr_slots hdr_reset hdr_galois hdr_backpressure \
                hdr_rows_past hdr_cfg_fields hdr_loss enc_header hdr_cfg_mid hdr_priority \
                hdr_header_flags hdr_egress_gapless hdr_ingress_b2b hdr_ring_full hdr_reset_wait \
                hdr_irq hdr_enc_corner enc_hdr_wait hdr_beat_gaps

# Trial erasures (architecture specification, Section 10)
TB_TRIAL_TESTS := trial_galois trial_random

# Trial erasure corner cases (architecture specification, Section 10.9)
TB_TRIAL_CORNER_TESTS := trial_ties trial_equal_rel trial_candidates trial_no_fit trial_hetero \
                         trial_full_row trial_dr27 trial_causes trial_ambiguous trial_located \
                         trial_flag_radius trial_never trial_queue trial_erasure_busy \
                         trial_store_busy trial_backpressure trial_stale_erased trial_empty_lists \
                         trial_commit_live hdr_trial hdr_trial_mix trial_erasures_off trial_reset \
                         trial_reset_l4 trial_options trial_slot_reuse

TB_TESTS     := regs_reset regs_rw regs_commit irq clean below_tg galois galois_hetero \
                galois_erasures beyond_root beyond_tg reorder contention above_cap proportional \
                ambiguous consistent bad_frames bad_back_to_back policy backpressure \
                backpressure_l1 status_held status_first switch switch_inflight stats erasures \
                erasure_overflow random_erasures hetero hetero_erasures reset_mid reset_first_cycle encoder random_s1 random_s2 \
                 random_s3 outcomes store_wrap slot_pressure deep_then_shallow ring_full egress_held \
                enc_codeword enc_loopback enc_rate enc_backpressure enc_length enc_reset enc_reuse \
                regs_fields regs_refuse regs_staging commit_live stats_model stats_clear \
                irq_all build_options enc_selfcheck commit_at_end commit_at_start parity_one \
                $(TB_HDR_TESTS) $(TB_TRIAL_TESTS) $(TB_TRIAL_CORNER_TESTS)

# Frame sets from the generator, kept in dv/tests/cases because the generator
# takes about half a minute per set. tb-cases-refresh writes them again.
TB_CASE_DIR  := $(TB_ROOT)/dv/tests/cases
TB_GALOIS    := g1 g2 g3 g4 g5 g6 g7 g8
TB_BEYOND    := b1 b2 b3 b4
TB_EMPTY     :=
TB_SPACE     := $(TB_EMPTY) $(TB_EMPTY)
TB_COMMA     := ,
TB_HETERO    := h1 h2 h3 h4 h5 h6
TB_ERASED    := e1 e2 e3 e4
TB_HEADER    := hg1 hg2 hg3 hg4
TB_TRIAL     := t1 t2 t3 t4 t5 t6
TB_GALOIS_FILES := $(foreach set,$(TB_GALOIS),$(TB_CASE_DIR)/tb_galois_$(set).txt)
TB_BEYOND_FILES := $(foreach set,$(TB_BEYOND),$(TB_CASE_DIR)/tb_beyond_$(set).txt)
TB_HETERO_FILES := $(foreach set,$(TB_HETERO),$(TB_CASE_DIR)/tb_hetero_$(set).txt)
TB_ERASED_FILES := $(foreach set,$(TB_ERASED),$(TB_CASE_DIR)/tb_erased_$(set).txt)
TB_HEADER_FILES := $(foreach set,$(TB_HEADER),$(TB_CASE_DIR)/tb_header_$(set).txt)
TB_TRIAL_FILES  := $(foreach set,$(TB_TRIAL),$(TB_CASE_DIR)/tb_trial_$(set).txt)
TB_GEN_LIST      = --gen $(subst $(TB_SPACE),$(TB_COMMA),$(strip $(1)))
TB_GALOIS_ARG    = $(call TB_GEN_LIST,$(TB_GALOIS_FILES))
TB_BEYOND_ARG    = $(call TB_GEN_LIST,$(TB_BEYOND_FILES))
TB_HETERO_ARG    = $(call TB_GEN_LIST,$(TB_HETERO_FILES))
TB_ERASED_ARG    = $(call TB_GEN_LIST,$(TB_ERASED_FILES))
TB_HEADER_ARG    = $(call TB_GEN_LIST,$(TB_HEADER_FILES))
TB_TRIAL_ARG     = $(call TB_GEN_LIST,$(TB_TRIAL_FILES))

# Errors at most t_g in the galois sets, B columns beyond N in the others
TB_GEN_g1 := --seed 21 --count 8 --rows 1 --length 255 --dims 223 --errors 16
TB_GEN_g2 := --seed 22 --count 8 --rows 3 --length 45 --dims 30 --errors 7
TB_GEN_g3 := --seed 23 --count 8 --rows 5 --length 100 --dims 80 84 76 90 88 --errors 5
TB_GEN_g4 := --seed 24 --count 6 --rows 8 --length 255 --dims 223 --errors 12
TB_GEN_g5 := --seed 25 --count 8 --rows 6 --length 37 --dims 30 29 31 33 28 27 --errors 2
TB_GEN_g6 := --seed 26 --count 8 --rows 7 --length 200 --dims 190 --errors 5
TB_GEN_g7 := --seed 27 --count 8 --rows 2 --length 129 --dims 113 111 --errors 8
TB_GEN_g8 := --seed 28 --count 8 --rows 4 --length 64 --dims 48 --errors 3
TB_GEN_b1 := --seed 31 --count 6 --rows 3 --length 120 --dims 100 104 96 --beyond --errors 2
TB_GEN_b2 := --seed 32 --count 6 --rows 1 --length 200 --dims 180 --beyond --errors 1
TB_GEN_b3 := --seed 33 --count 6 --rows 8 --length 64 --dims 56 --beyond --errors 1
TB_GEN_b4 := --seed 34 --count 6 --rows 5 --length 160 --dims 140 --beyond --errors 4

# Rows of very different redundancy (2 to 32, and 1 beside 32 in h6), depths
# whose columns straddle beats, one error column (t_g = 1)
TB_GEN_h1 := --seed 41 --count 8 --rows 3 --length 97 --dims 95 65 80 --errors 1
TB_GEN_h2 := --seed 42 --count 8 --rows 5 --length 181 --dims 179 149 170 160 177 --errors 1
TB_GEN_h3 := --seed 43 --count 8 --rows 6 --length 77 --dims 45 73 60 70 50 74 --errors 1
TB_GEN_h4 := --seed 44 --count 8 --rows 7 --length 250 --dims 218 248 235 225 245 220 230 \
             --errors 1
TB_GEN_h5 := --seed 45 --count 8 --rows 8 --length 133 --dims 131 101 120 110 128 105 115 125 \
             --errors 1
TB_GEN_h6 := --seed 46 --count 8 --rows 2 --length 200 --dims 199 168 --errors 1 --rows-hit 1

# Erased symbols per row with errors inside the radius of every row
TB_GEN_e1 := --seed 51 --count 8 --rows 1 --length 255 --dims 223 --errors 6 --erasures 20
TB_GEN_e2 := --seed 52 --count 8 --rows 3 --length 97 --dims 65 75 80 --errors 2 --erasures 12
TB_GEN_e3 := --seed 53 --count 8 --rows 8 --length 255 --dims 223 --errors 8 --erasures 16
TB_GEN_e4 := --seed 54 --count 8 --rows 5 --length 181 --dims 149 150 160 155 170 --errors 1 \
             --erasures 8

# Header frames, the received header with symbol errors up to the radius
TB_GEN_hg1 := --seed 61 --count 8 --rows 8 --length 255 --dims 223 --errors 12 --header \
              --header-errors 12
TB_GEN_hg2 := --seed 62 --count 8 --rows 3 --length 45 --dims 30 --errors 7 --header \
              --header-errors 9
TB_GEN_hg3 := --seed 63 --count 8 --rows 1 --length 32 --dims 16 --errors 8 --header \
              --header-errors 12
TB_GEN_hg4 := --seed 64 --count 8 --rows 5 --length 181 --dims 149 150 160 155 170 --errors 1 \
              --header --header-errors 6

# Trial erasures with REL per symbol. The l = 1 sets carry the result of
# the decoder's schedule run with reedsolo (tdec and dec lines): t1 decodes
# in trial 2 or 3, t2 has uninformative REL, t3 adds 8 flags per frame. The
# deeper sets carry the trial columns alone.
TB_TRIAL_L1  := --rows 1 --length 255 --dims 223 --trials 8 8 16 4 24 0 --cap 16
TB_GEN_t1 := --seed 71 --count 12 $(TB_TRIAL_L1) --errors 20 --reliability ideal
TB_GEN_t2 := --seed 72 --count 12 $(TB_TRIAL_L1) --errors 24 --reliability uninformative
TB_GEN_t3 := --seed 73 --count 12 $(TB_TRIAL_L1) --errors 18 --erasures 8 --reliability ideal
TB_GEN_t4 := --seed 74 --count 8 --rows 4 --length 255 --dims 223 --cap 25 --errors 28 \
             --trials 8 19 16 12 24 6 --reliability ideal
TB_GEN_t5 := --seed 75 --count 6 --rows 8 --length 255 --dims 223 --errors 31 \
             --trials 8 21 16 14 24 7 --reliability ideal
TB_GEN_t6 := --seed 76 --count 8 --rows 2 --length 200 --dims 168 176 --errors 22 \
             --trials 8 13 16 8 24 0 --reliability ideal

.PHONY: test-top tb-build tb-cases-refresh measure-latency measure-rate measure-decode \
        measure-decode-full tb-clean TB_FORCE

tb-build: $(TB_BIN)

# The Verilated makefile lists the harness objects, so it follows tb.mk too
$(TB_OBJ)/Vtk_irs_top.mk: $(TB_RTL) $(TB_VLT) $(TB_LAYOUT) $(TB_FILELIST) $(TB_DIR)/tb.mk
	$(call TB_VERILATE,$(TB_VFLAGS),$(TB_OBJ))

$(TB_BIN): $(TB_OBJ)/Vtk_irs_top.mk $(TB_SHARED_OBJS) $(TB_CXX_SRCS) $(TB_CXX_HDRS)
	$(call TB_COMPILE,$(TB_OBJ))

$(TB_CASE_DIR)/tb_galois_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

$(TB_CASE_DIR)/tb_beyond_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

$(TB_CASE_DIR)/tb_hetero_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

$(TB_CASE_DIR)/tb_erased_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

$(TB_CASE_DIR)/tb_header_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

$(TB_CASE_DIR)/tb_trial_%.txt:
	$(TB_PYTHON) $(TB_ROOT)/dv/gen/tk_gen.py $(TB_GEN_$*) --decode --out $@

tb-cases-refresh:
	rm -f $(TB_GALOIS_FILES) $(TB_BEYOND_FILES) $(TB_HETERO_FILES) $(TB_ERASED_FILES) \
	  $(TB_HEADER_FILES) $(TB_TRIAL_FILES)
	$(MAKE) -f $(TB_ROOT)/dv/tb/tb.mk $(TB_GALOIS_FILES) $(TB_BEYOND_FILES) $(TB_HETERO_FILES) \
	  $(TB_ERASED_FILES) $(TB_HEADER_FILES) $(TB_TRIAL_FILES)

TB_FORCE:

# One log per test, so make -j2 runs two at a time. TB_TEST_ARGS can add flow
# control, for example --in-gap 0.1 --out-stall 0.01 --sts-low 0.3.
TB_ARGS_galois          = $(TB_GALOIS_ARG)
TB_ARGS_galois_hetero   = $(TB_HETERO_ARG)
TB_ARGS_galois_erasures = $(TB_ERASED_ARG)
TB_ARGS_beyond_root     = $(TB_BEYOND_ARG)
TB_ARGS_hdr_galois      = $(TB_HEADER_ARG)
# Header error counts drawn given at least 11 errors, where about one header
# in 19 is lost. measure-hdr-loss draws them without the condition.
TB_ARGS_hdr_loss        = --tail 11 --count 2000
TB_ARGS_build_options   = --build enc1_era1

# Time limits in seconds below TB_TIMEOUT, for tests that finish in about a
# minute and would otherwise hang a run for half an hour
TB_LIMIT_enc_hdr_wait   = 600
TB_LIMIT_hdr_beat_gaps  = 600
TB_LIMIT                = $(or $(TB_LIMIT_$(1)),$(TB_TIMEOUT))

$(TB_LOGS)/random_s%.log: $(TB_BIN) TB_FORCE
	-@$(TB_RUN) random_s$* $(TB_TIMEOUT) $@ $(TB_BIN) --test random --name random_s$* \
	  --seed $* $(TB_TEST_ARGS) $(call TB_PLUSARGS,$*)

$(TB_LOGS)/%.log: $(TB_BIN) TB_FORCE
	-@$(TB_RUN) $* $(call TB_LIMIT,$*) $@ $(TB_BIN) --test $* --seed 1 $(TB_ARGS_$*) $(TB_TEST_ARGS) \
	  $(call TB_PLUSARGS,1)

test-top: $(addprefix $(TB_LOGS)/,$(addsuffix .log,$(TB_TESTS)))
	@passed=$$(cat $^ | grep -c '^TEST .*: PASS$$'); \
	 echo "top-level tests: $$passed of $(words $(TB_TESTS)) passed"; \
	 for log in $^; do tail -n 1 $$log | grep -q ': PASS$$' || exit 1; done

# Every top-level test is also a target of the shared test list, with its
# verdict recorded by the project's runner. $(1) test, $(2) seed.
define TB_TEST_RULE
.PHONY: test-top-$(1)
TEST_TARGETS += test-top-$(1)
test-top-$(1): $(TB_BIN)
	@$$(RUN_TEST) test-top-$(1) $(call TB_LIMIT,$(2)) $(TB_BIN) --test $(2) --name test-top-$(1) \
	  --seed $(3) $$(TB_ARGS_$(1)) $(TB_TEST_ARGS) $$(call TB_PLUSARGS,$(3))
endef

$(foreach test,$(filter-out random_s%,$(TB_TESTS)),$(eval $(call TB_TEST_RULE,$(test),$(test),1)))
$(foreach seed,1 2 3,$(eval $(call TB_TEST_RULE,random_s$(seed),random,$(seed))))

# -----------------------------------------------------------------------------
# Build options
# -----------------------------------------------------------------------------
# One binary per source list, shared by its runs. Each run is a target
# test-top-<build>-<test>.
TB_OPTION_BUILDS  := enc0_era1 enc1_era0 enc0_era0
# Header tests in every build. The generator sets, the backpressure run and
# the loss count run in the default build only, to save time.
TB_OPTION_HDR_TESTS := hdr_random hdr_correct hdr_rules hdr_short hdr_bad_then_good hdr_cfg_live \
                       hdr_disabled hdr_cap hdr_switch hdr_slots hdr_reset hdr_rows_past \
                       hdr_cfg_fields hdr_cfg_mid hdr_priority hdr_header_flags hdr_reset_wait \
                       hdr_egress_gapless hdr_ingress_b2b hdr_ring_full hdr_irq hdr_beat_gaps
TB_OPTION_TESTS   := build_options commit_live random store_wrap trial_random trial_options $(TB_OPTION_HDR_TESTS)
TB_OPTION_TESTS_enc1_era0 := enc_loopback enc_length enc_header enc_reuse hdr_enc_corner \
                             enc_hdr_wait
TB_OPTION_BIN      = $(TB_BUILD)/obj_$(1)/tb_top
TB_OPTION_VFLAGS   = $(subst --Mdir $(TB_OBJ),--Mdir $(TB_BUILD)/obj_$(1),$(subst \
                     -f $(TB_FILELIST),-f $(TB_ROOT)/rtl/tk_irs_$(1).f,$(TB_VFLAGS)))

$(TB_BUILD)/obj_%/Vtk_irs_top.mk: $(TB_RTL) $(TB_VLT) $(TB_LAYOUT) $(TB_ROOT)/rtl/tk_irs_%.f \
                                  $(TB_DIR)/tb.mk
	$(call TB_VERILATE,$(call TB_OPTION_VFLAGS,$*),$(@D))

# Keep the verilated makefiles, which make would take for intermediate files
.SECONDARY: $(foreach build,$(TB_OPTION_BUILDS),$(TB_BUILD)/obj_$(build)/Vtk_irs_top.mk)

$(TB_BUILD)/obj_%/tb_top: $(TB_BUILD)/obj_%/Vtk_irs_top.mk $(TB_SHARED_OBJS) $(TB_CXX_SRCS) \
                          $(TB_CXX_HDRS)
	$(call TB_COMPILE,$(@D))

tb-build-%: $(TB_BUILD)/obj_%/tb_top
	@:

define TB_OPTION_RULE
.PHONY: test-top-$(1)-$(2)
TEST_TARGETS += test-top-$(1)-$(2)
test-top-$(1)-$(2): $(call TB_OPTION_BIN,$(1))
	@$$(RUN_TEST) test-top-$(1)-$(2) $(call TB_LIMIT,$(2)) $(call TB_OPTION_BIN,$(1)) --test $(2) \
	  --name test-top-$(1)-$(2) --build $(1) --seed 1 $$(call TB_PLUSARGS,1)
endef

$(foreach build,$(TB_OPTION_BUILDS),$(foreach test,$(TB_OPTION_TESTS) $(TB_OPTION_TESTS_$(build)),\
  $(eval $(call TB_OPTION_RULE,$(build),$(test)))))

# -----------------------------------------------------------------------------
# Measurements
# -----------------------------------------------------------------------------
measure-latency: $(TB_BIN)
	@$(TB_RUN) measure_latency $(TB_TIMEOUT) $(TB_LOGS)/measure_latency.log \
	  $(TB_BIN) --test measure_latency --seed 1 $(call TB_PLUSARGS,1)

measure-rate: $(foreach r,$(TB_RATES),test-measure-rate-$(r))

# Decode rate (t 17 to 25) and miscorrections (t 26 to 32) at l = 4, RS(255,223),
# cap 25. Shards are split by t and seed. The reduced set runs 2 x 250 frames
# per t.
TB_DECODE_T         := 17 18 19 20 21 22 23 24 25 26 27 28 29 30 31 32
TB_DECODE_CI_SEEDS  := 1 2
TB_DECODE_CI_COUNT  := 250
TB_DECODE_SEEDS     := 1 2 3 4 5 6 7 8
TB_DECODE_COUNT     := 2500

TB_CI_SHARDS   := $(foreach t,$(TB_DECODE_T),$(foreach s,$(TB_DECODE_CI_SEEDS),$(TB_BUILD)/decode_ci/t$(t)_s$(s).log))
# The full set takes the required counts: 1,000 frames per t up to the cap
# (2 x 500) and 20,000 per t above it (8 x 2,500).
TB_DECODE_T_LOW     := 17 18 19 20 21 22 23 24 25
TB_DECODE_T_HIGH    := 26 27 28 29 30 31 32
TB_FULL_SHARDS := $(foreach t,$(TB_DECODE_T_LOW),$(foreach s,1 2,$(TB_BUILD)/decode_full/t$(t)_s$(s).log)) \
                  $(foreach t,$(TB_DECODE_T_HIGH),$(foreach s,$(TB_DECODE_SEEDS),$(TB_BUILD)/decode_full/t$(t)_s$(s).log))
TB_FULL_COUNT   = $(if $(filter $(1),$(TB_DECODE_T_LOW)),500,$(TB_DECODE_COUNT))

TB_SHARD_T = $(word 1,$(subst _, ,$(patsubst t%,%,$(1))))
TB_SHARD_S = $(word 2,$(subst _s, ,$(1)))

$(TB_BUILD)/decode_ci/%.log: $(TB_BIN)
	-@$(TB_RUN) measure_decode_t$(call TB_SHARD_T,$*) 86400 $@ $(TB_BIN) --test measure_decode \
	  --t $(call TB_SHARD_T,$*) --seed $(call TB_SHARD_S,$*) --count $(TB_DECODE_CI_COUNT) \
	  $(call TB_PLUSARGS,$(call TB_SHARD_S,$*))

$(TB_BUILD)/decode_full/%.log: $(TB_BIN)
	-@$(TB_RUN) measure_decode_t$(call TB_SHARD_T,$*) 86400 $@ $(TB_BIN) --test measure_decode \
	  --t $(call TB_SHARD_T,$*) --seed $(call TB_SHARD_S,$*) \
	  --count $(call TB_FULL_COUNT,$(call TB_SHARD_T,$*)) \
	  $(call TB_PLUSARGS,$(call TB_SHARD_S,$*))

measure-decode: $(TB_CI_SHARDS)
	@sh $(TB_ROOT)/dv/tb/decode_summary.sh $^

measure-decode-full: $(TB_FULL_SHARDS)
	@sh $(TB_ROOT)/dv/tb/decode_summary.sh $^

tb-clean:
	rm -rf $(TB_BUILD)

# -----------------------------------------------------------------------------
# Measurements in the shared test list
# -----------------------------------------------------------------------------
# The ingress stall runs take the 2,000 frames of the target at l = 8 and
# l = 1 with 28 column errors, then the design budgets of the review: l = 1
# with decodable frames (1 to 16 errors), and l = 8 and l = 3 at N = 250.
TB_RATE_l8      := --rows 8 --t 28 --count 2000 --latency-max 1000
TB_RATE_l1      := --rows 1 --t 28 --count 2000 --latency-max 1000
TB_RATE_l1_dec  := --rows 1 --t-min 1 --t 16 --count 2000
TB_RATE_l8_n250 := --rows 8 --length 250 --t 28 --count 500
TB_RATE_l3_n250 := --rows 3 --length 250 --t 24 --count 1000
# Shorter frames run slower than the ingress, bound by the engines or the
# slots, and their frame period is checked against the specified formula.
TB_RATE_l8_n128 := --rows 8 --length 128 --t 28 --count 200 --formula
TB_RATE_l4_n128 := --rows 4 --length 128 --t 25 --count 200 --formula
TB_RATE_l1_n64  := --rows 1 --length 64 --t 16 --count 400 --formula
TB_RATE_l2_n64  := --rows 2 --length 64 --t 21 --count 400 --formula
# Every row at its erasure limit of 32, no errors
TB_RATE_l8_era  := --rows 8 --t 0 --erasures 32 --count 500 --latency-max 1000
TB_RATE_l1_era  := --rows 1 --t 0 --erasures 32 --count 1000
TB_RATES        := l8 l1 l1_dec l8_n250 l3_n250 l8_n128 l4_n128 l1_n64 l2_n64 l8_era l1_era

# N = 255, K = 223 with l changing between frames, errors within the cap
TB_DEPTH_random := --depths random --count 1000
TB_DEPTH_l8_l1  := --depths 8,1 --count 600
TB_DEPTH_l1_l8  := --depths 1,8 --count 600
# One l = 8 frame and five l = 1 frames in turn, 208 beats per group. About
# 22 frames start within the latency of a deep frame, more than the 16 slots,
# so the ingress stalls. Stall and frame period are checked against the formula.
TB_DEPTH_l8_5l1 := --depths 8,1,1,1,1,1 --count 600 --formula
TB_DEPTHS       := random l8_l1 l1_l8 l8_5l1

TB_MEASURE_TARGETS := test-measure-latency test-measure-latency-era test-measure-decode \
                      $(foreach r,$(TB_RATES),test-measure-rate-$(r)) \
                      $(foreach d,$(TB_DEPTHS),test-measure-depths-$(d))
TEST_TARGETS += $(TB_MEASURE_TARGETS)
.PHONY: $(TB_MEASURE_TARGETS)

test-measure-latency: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_latency --name $@ --seed 1 \
	  $(call TB_PLUSARGS,1)

test-measure-latency-era: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_latency --name $@ --erasures 16 \
	  --seed 1 $(call TB_PLUSARGS,1)

$(foreach d,$(TB_DEPTHS),test-measure-depths-$(d)): test-measure-depths-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_depths --name $@ $(TB_DEPTH_$*) \
	  --seed 1 $(call TB_PLUSARGS,1)

$(foreach r,$(TB_RATES),test-measure-rate-$(r)): test-measure-rate-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_rate --name $@ $(TB_RATE_$*) \
	  --seed 1 $(call TB_PLUSARGS,1)

test-measure-decode: $(TB_CI_SHARDS)
	@$(RUN_TEST) $@ 60 sh -c 'sh $(TB_ROOT)/dv/tb/decode_summary.sh $^ \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL decode targets missed or shards failed"'

# -----------------------------------------------------------------------------
# Header frame measurements
# -----------------------------------------------------------------------------
# 2,000 header frames at l = 8 and l = 1, RS(255,223), 28 column errors and
# header symbols in error at 28/255. make test runs l = 8 with 500 frames,
# measure-hdr-rate the full count. The period runs give every frame its own
# random code, or random K at a fixed l and N, and check the formula of
# doc/architecture.rst (section 9.3). In the mixed run half the frames take
# committed profiles instead. measure-hdr-loss counts lost headers at the
# symbol error rate 32/255 of Interface 9.2 over 100,000 header frames.
TB_HDR_RATE_l8      := --rows 8 --t 28 --count 500 --latency-max 1000
TB_HDR_RATE_l1      := --rows 1 --t 28 --count 2000 --latency-max 1000
TB_HDR_RATE_l8_full := --rows 8 --t 28 --count 2000 --latency-max 1000
TB_HDR_RATES        := l8 l1
TB_HDR_PERIOD_random := --count 400
TB_HDR_PERIOD_l1_n32 := --fixed-code --rows 1 --length 32 --count 400
TB_HDR_PERIOD_l1_n64 := --fixed-code --rows 1 --length 64 --count 400
TB_HDR_PERIOD_mixed  := --mixed --count 400
TB_HDR_PERIODS      := random l1_n32 l1_n64 mixed
TB_HDR_LOSS_COUNT   := 100000
TB_HDR_MEASURES     := $(foreach r,$(TB_HDR_RATES),test-measure-hdr-rate-$(r)) \
                       $(foreach p,$(TB_HDR_PERIODS),test-measure-hdr-period-$(p))
TEST_TARGETS += $(TB_HDR_MEASURES)
.PHONY: $(TB_HDR_MEASURES) measure-hdr-rate measure-hdr-loss

$(foreach r,$(TB_HDR_RATES),test-measure-hdr-rate-$(r)): test-measure-hdr-rate-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_hdr_rate --name $@ $(TB_HDR_RATE_$*) \
	  --seed 1 $(call TB_PLUSARGS,1)

$(foreach p,$(TB_HDR_PERIODS),test-measure-hdr-period-$(p)): test-measure-hdr-period-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_hdr_period --name $@ \
	  $(TB_HDR_PERIOD_$*) --seed 1 $(call TB_PLUSARGS,1)

measure-hdr-rate: $(TB_BIN)
	@$(TB_RUN) measure_hdr_rate_l8 $(TB_TIMEOUT) $(TB_LOGS)/measure_hdr_rate_l8.log $(TB_BIN) \
	  --test measure_hdr_rate --name measure_hdr_rate_l8 $(TB_HDR_RATE_l8_full) --seed 1 $(call TB_PLUSARGS,1)
	@$(TB_RUN) measure_hdr_rate_l1 $(TB_TIMEOUT) $(TB_LOGS)/measure_hdr_rate_l1.log $(TB_BIN) \
	  --test measure_hdr_rate --name measure_hdr_rate_l1 $(TB_HDR_RATE_l1) --seed 1 $(call TB_PLUSARGS,1)

measure-hdr-loss: $(TB_BIN)
	@$(TB_RUN) measure_hdr_loss $(TB_TIMEOUT) $(TB_LOGS)/measure_hdr_loss.log $(TB_BIN) \
	  --test hdr_loss --name measure_hdr_loss --count $(TB_HDR_LOSS_COUNT) --seed 1 \
	  $(call TB_PLUSARGS,1)

# -----------------------------------------------------------------------------
# Trial erasure tests and measurements
# -----------------------------------------------------------------------------
# RS(255,223) with the trial words of doc/architecture.rst (section 10.7):
# (8, 21), (16, 14), (24, 7) at l = 8, (8, 8), (16, 4), (24, 0) at l = 1 and
# (8, 19), (16, 12), (24, 6) at l = 4 with cap 25. Ideal REL puts the error
# symbols at 0 or 1 and the others at 2 to 7, uninformative REL is drawn
# from 0 to 7 for every symbol.
TB_ARGS_trial_galois = $(TB_TRIAL_ARG)

# The rate runs send 2,000 frames each without a stall allowed (about a
# minute at l = 8). The period runs send one frame in 32 that needs every
# trial and check the ingress rate, the period of section 10.7 and, at l = 8,
# the latency of that frame: 640 frames at l = 8 and 1,280 at l = 1, about
# 100,000 and 25,000 clocks.
TB_TRIAL_RATE_l8   := --rows 8 --t 28 --count 2000 --latency-max 1000
TB_TRIAL_RATE_l1   := --rows 1 --t-min 1 --t 16 --count 2000 --latency-max 1000
TB_TRIAL_PERIOD_l8 := --rows 8 --t 28 --every 32 --t-deep 31 --count 640 --formula \
                      --rate-min 0.75 --deep-latency-max 2000
TB_TRIAL_PERIOD_l1 := --rows 1 --t-min 1 --t 16 --every 32 --t-deep 24 --count 1280 --formula \
                      --rate-min 0.75
TB_TRIAL_RATES     := l8 l1

# The same period runs with header frames, HDR_TRIAL holding the trial word.
# Each header frame adds its two header beats to the ingress and HDR_LATENCY
# + 2 clocks to the time it holds its slot and its store beats.
TB_TRIAL_HDR_RATE_l8 := --header $(TB_TRIAL_PERIOD_l8)
TB_TRIAL_HDR_RATE_l1 := --header $(TB_TRIAL_PERIOD_l1)

# Decode rate with ideal REL, one shard of 1,000 frames per t: t 17 to 24 at
# l = 1 (about 20,000 clocks a shard) and t 26 to 30 at l = 4 (about
# 70,000). Miscorrections with uninformative REL, 8 x 2,500 = 20,000 frames
# per t, at l = 4 for t 26 to 32 and at l = 1 for t 25 to 32, outside CI.
TB_TRIAL_DECODE_T_l1 := 17 18 19 20 21 22 23 24
TB_TRIAL_DECODE_T_l4 := 26 27 28 29 30
TB_TRIAL_MISS_T_l1   := 25 26 27 28 29 30 31 32
TB_TRIAL_MISS_T_l4   := 26 27 28 29 30 31 32
TB_TRIAL_MISS_SEEDS  := 1 2 3 4 5 6 7 8
TB_TRIAL_MISS_COUNT  := 2500
TB_TRIAL_DECODE_DIR  := $(TB_BUILD)/trial_decode
TB_TRIAL_MISS_DIR    := $(TB_BUILD)/trial_miscorrect
TB_TRIAL_SUMMARY     := sh $(TB_ROOT)/dv/tb/trial_summary.sh

TB_TRIAL_SHARDS_l1 := $(foreach t,$(TB_TRIAL_DECODE_T_l1),$(TB_TRIAL_DECODE_DIR)/l1_t$(t).log)
TB_TRIAL_SHARDS_l4 := $(foreach t,$(TB_TRIAL_DECODE_T_l4),$(TB_TRIAL_DECODE_DIR)/l4_t$(t).log)
TB_TRIAL_MISS_SHARDS := \
  $(foreach t,$(TB_TRIAL_MISS_T_l1),$(foreach s,$(TB_TRIAL_MISS_SEEDS),$(TB_TRIAL_MISS_DIR)/l1_t$(t)_s$(s).log)) \
  $(foreach t,$(TB_TRIAL_MISS_T_l4),$(foreach s,$(TB_TRIAL_MISS_SEEDS),$(TB_TRIAL_MISS_DIR)/l4_t$(t)_s$(s).log))

# Shard names l<rows>_t<t> or l<rows>_t<t>_s<seed>
TB_TRIAL_WORDS = $(subst _, ,$(1))
TB_TRIAL_ROWS  = $(patsubst l%,%,$(word 1,$(call TB_TRIAL_WORDS,$(1))))
TB_TRIAL_T     = $(patsubst t%,%,$(word 2,$(call TB_TRIAL_WORDS,$(1))))
TB_TRIAL_SEED  = $(or $(patsubst s%,%,$(word 3,$(call TB_TRIAL_WORDS,$(1)))),1)

$(TB_TRIAL_DECODE_DIR)/%.log: $(TB_BIN)
	-@$(TB_RUN) measure_trial_decode_$* 86400 $@ $(TB_BIN) --test measure_trial_decode \
	  --name measure_trial_decode_$* --rows $(call TB_TRIAL_ROWS,$*) --t $(call TB_TRIAL_T,$*) \
	  --reliability ideal --count 1000 --seed 1 $(call TB_PLUSARGS,1)

$(TB_TRIAL_MISS_DIR)/%.log: $(TB_BIN)
	-@$(TB_RUN) measure_trial_decode_$* 86400 $@ $(TB_BIN) --test measure_trial_decode \
	  --name measure_trial_decode_$* --rows $(call TB_TRIAL_ROWS,$*) --t $(call TB_TRIAL_T,$*) \
	  --reliability uninformative --count $(TB_TRIAL_MISS_COUNT) --seed $(call TB_TRIAL_SEED,$*) \
	  $(call TB_PLUSARGS,$(call TB_TRIAL_SEED,$*))

# The model's own figures for the same frames, without a clock of the block,
# in about a minute and a half for the whole miscorrection set
TB_TRIAL_MODEL_DIR    := $(TB_BUILD)/trial_model
TB_TRIAL_MODEL_SHARDS := $(patsubst $(TB_TRIAL_MISS_DIR)/%,$(TB_TRIAL_MODEL_DIR)/%,$(TB_TRIAL_MISS_SHARDS))

$(TB_TRIAL_MODEL_DIR)/%.log: $(TB_BIN)
	-@$(TB_RUN) measure_trial_decode_$* 600 $@ $(TB_BIN) --test measure_trial_decode --model-fast \
	  --name measure_trial_decode_$* --rows $(call TB_TRIAL_ROWS,$*) --t $(call TB_TRIAL_T,$*) \
	  --reliability uninformative --count $(TB_TRIAL_MISS_COUNT) --seed $(call TB_TRIAL_SEED,$*)

.PHONY: measure-trial-rate measure-trial-period measure-trial-decode-l1 measure-trial-decode-l4 \
        measure-trial-miscorrect measure-trial-miscorrect-model

measure-trial-rate: $(TB_BIN)
	@$(foreach r,$(TB_TRIAL_RATES),$(TB_RUN) measure_trial_rate_$(r) $(TB_TIMEOUT) \
	  $(TB_LOGS)/measure_trial_rate_$(r).log $(TB_BIN) --test measure_trial_rate \
	  --name measure_trial_rate_$(r) $(TB_TRIAL_RATE_$(r)) --seed 1 $(call TB_PLUSARGS,1) &&) true

measure-trial-period: $(TB_BIN)
	@$(foreach r,$(TB_TRIAL_RATES),$(TB_RUN) measure_trial_period_$(r) $(TB_TIMEOUT) \
	  $(TB_LOGS)/measure_trial_period_$(r).log $(TB_BIN) --test measure_trial_rate \
	  --name measure_trial_period_$(r) $(TB_TRIAL_PERIOD_$(r)) --seed 1 $(call TB_PLUSARGS,1) &&) true

measure-trial-decode-l1: $(TB_TRIAL_SHARDS_l1)
	@$(TB_TRIAL_SUMMARY) decode $^

measure-trial-decode-l4: $(TB_TRIAL_SHARDS_l4)
	@$(TB_TRIAL_SUMMARY) decode $^

measure-trial-miscorrect: $(TB_TRIAL_MISS_SHARDS)
	@$(TB_TRIAL_SUMMARY) miscorrect $^

measure-trial-miscorrect-model: $(TB_TRIAL_MODEL_SHARDS)
	@$(TB_TRIAL_SUMMARY) miscorrect-model $^

TB_TRIAL_MEASURES := $(foreach r,$(TB_TRIAL_RATES),test-measure-trial-rate-$(r)) \
                     $(foreach r,$(TB_TRIAL_RATES),test-measure-trial-period-$(r)) \
                     $(foreach r,$(TB_TRIAL_RATES),test-measure-trial-hdr-rate-$(r)) \
                     test-measure-trial-decode-l1 test-measure-trial-decode-l4
TEST_TARGETS += $(TB_TRIAL_MEASURES)
.PHONY: $(TB_TRIAL_MEASURES)

$(foreach r,$(TB_TRIAL_RATES),test-measure-trial-rate-$(r)): test-measure-trial-rate-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_trial_rate --name $@ \
	  $(TB_TRIAL_RATE_$*) --seed 1 $(call TB_PLUSARGS,1)

$(foreach r,$(TB_TRIAL_RATES),test-measure-trial-period-$(r)): test-measure-trial-period-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_trial_rate --name $@ \
	  $(TB_TRIAL_PERIOD_$*) --seed 1 $(call TB_PLUSARGS,1)

$(foreach r,$(TB_TRIAL_RATES),test-measure-trial-hdr-rate-$(r)): test-measure-trial-hdr-rate-%: $(TB_BIN)
	@$(RUN_TEST) $@ $(TB_TIMEOUT) $(TB_BIN) --test measure_trial_rate --name $@ \
	  $(TB_TRIAL_HDR_RATE_$*) --seed 1 $(call TB_PLUSARGS,1)

test-measure-trial-decode-l1: $(TB_TRIAL_SHARDS_l1)
	@$(RUN_TEST) $@ 60 sh -c '$(TB_TRIAL_SUMMARY) decode $^ \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL decode target missed or shards failed"'

test-measure-trial-decode-l4: $(TB_TRIAL_SHARDS_l4)
	@$(RUN_TEST) $@ 60 sh -c '$(TB_TRIAL_SUMMARY) decode $^ \
	  && echo "TEST $@: PASS" || echo "TEST $@: FAIL decode target missed or shards failed"'
