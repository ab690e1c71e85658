# =============================================================================
# model.mk : reference model library and its self-tests
# =============================================================================
MODEL_DIR      := dv/model
MODEL_BUILD    := build/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
MODEL_INC      := -I$(MODEL_DIR)
MODEL_HDRS     := $(MODEL_DIR)/tk_model.h $(MODEL_DIR)/tk_frame_file.h
MODEL_SRCS     := $(MODEL_DIR)/tk_model.cpp $(MODEL_DIR)/tk_frame_file.cpp
MODEL_OBJS     := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB      := $(MODEL_BUILD)/libtkm.a
MODEL_TEST     := $(MODEL_BUILD)/tk_model_test
MODEL_GEN      := python3 dv/gen/tk_gen.py
MODEL_MAKE     := $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

# -----------------------------------------------------------------------------
# Generated frame sets
# -----------------------------------------------------------------------------
MODEL_SET_L4     := --seed 11 --count 40 --rows 4 --length 100 --dims 80 70 90 84 --errors 5 --decode
MODEL_SET_L1     := --seed 12 --count 40 --rows 1 --length 255 --dims 223 --errors 16 --decode
MODEL_SET_L8     := --seed 13 --count 20 --rows 8 --length 255 --dims 223 --errors 26 --decode
MODEL_SET_L3     := --seed 14 --count 30 --rows 3 --length 45 --dims 30 --errors 9
MODEL_SET_BEYOND := --seed 15 --count 10 --rows 3 --length 120 --dims 100 104 96 --beyond --errors 2

# Sets with erasure flags: within the rows' radius, heterogeneous K, past the
# rows' radius, and collaborative with every row flagged
MODEL_ERA_L1     := --seed 21 --count 40 --rows 1 --length 255 --dims 223 --errors 8 --erasures 8 --decode
MODEL_ERA_L4     := --seed 22 --count 40 --rows 4 --length 100 --dims 80 70 90 84 --errors 5 \
                    --erasures 6 10 2 4 --decode
MODEL_ERA_L2     := --seed 23 --count 40 --rows 2 --length 64 --dims 48 --errors 9 --erasures 6 --decode
MODEL_ERA_L4C    := --seed 24 --count 30 --rows 4 --length 255 --dims 223 --errors 18 --erasures 8 --decode
MODEL_ERA_L3     := --seed 25 --count 40 --rows 3 --length 37 --dims 21 25 29 --errors 3 --erasures 4 2 1 \
                    --decode

# Header frames: the profile in a header with symbol errors up to the radius
MODEL_HDR_L8     := --seed 61 --count 20 --rows 8 --length 255 --dims 223 --errors 26 --header \
                    --header-errors 12
MODEL_HDR_L3     := --seed 62 --count 30 --rows 3 --length 45 --dims 30 25 40 --errors 3 --header \
                    --header-errors 7
MODEL_HDR_L1     := --seed 63 --count 30 --rows 1 --length 32 --dims 16 --errors 8 --header

# Trial erasures: at l = 1 the generator ranks the columns and decodes every
# pass with reedsolo, past the radius with ideal reliability, inside and past
# it with uninformative reliability, and with flags. At l = 4 it ranks only.
MODEL_TRIALS_L1  := --trials 8 8 16 4 24 0 --decode
MODEL_TRIALS_L4  := --trials 8 19 16 12 24 6 --cap 25
MODEL_TRIAL_TS   := 17 18 19 20 21 22 23 24
$(foreach t,$(MODEL_TRIAL_TS),$(eval MODEL_TRIAL_T$(t) := --seed 3$(t) --count 25 --rows 1 \
  --length 255 --dims 223 --errors $(t) --reliability ideal $(MODEL_TRIALS_L1)))
MODEL_TRIAL_U12  := --seed 41 --count 30 --rows 1 --length 255 --dims 223 --errors 12 \
                    --reliability uninformative $(MODEL_TRIALS_L1)
MODEL_TRIAL_U20  := --seed 42 --count 30 --rows 1 --length 255 --dims 223 --errors 20 \
                    --reliability uninformative $(MODEL_TRIALS_L1)
MODEL_TRIAL_F18  := --seed 43 --count 30 --rows 1 --length 255 --dims 223 --errors 18 \
                    --erasures 4 --reliability ideal $(MODEL_TRIALS_L1)
MODEL_TRIAL_N200 := --seed 44 --count 30 --rows 1 --length 200 --dims 168 --errors 19 \
                    --reliability ideal $(MODEL_TRIALS_L1)
MODEL_TRIAL_L4   := --seed 45 --count 20 --rows 4 --length 255 --dims 223 --errors 28 \
                    --erasures 2 --reliability ideal $(MODEL_TRIALS_L4)
MODEL_TRIAL_L4U  := --seed 46 --count 20 --rows 4 --length 255 --dims 223 --errors 27 \
                    --reliability uninformative $(MODEL_TRIALS_L4)

MODEL_SETS       := L4 L1 L8 L3 BEYOND
MODEL_ERA_SETS   := L1 L4 L2 L4C L3
MODEL_HDR_SETS   := L8 L3 L1
MODEL_TRIAL_SETS := $(addprefix T,$(MODEL_TRIAL_TS)) U12 U20 F18 N200 L4 L4U

# Header decodes by galois past the radius, where it fails or miscorrects
MODEL_HDR_ERRORS := 13 16
MODEL_HDR_FILES  := $(foreach e,$(MODEL_HDR_ERRORS),$(MODEL_BUILD)/hdr_galois_$(e).txt)

.PHONY: test-model model-lib model-test-bin measure-model-trials
TEST_TARGETS += test-model

model-lib: $(MODEL_LIB)

model-test-bin: $(MODEL_TEST)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_INC) -c -o $@ $<

$(MODEL_LIB): $(MODEL_OBJS)
	ar rcs $@ $^

$(MODEL_TEST): $(MODEL_BUILD)/tk_model_test.o $(MODEL_LIB)
	$(MODEL_CXX) -o $@ $^

# One generator process writes every set and checks the model's encoded
# frames, because the library set-up takes most of its time
$(MODEL_BUILD)/sets.txt: $(MODEL_DIR)/model.mk
	@mkdir -p $(MODEL_BUILD)
	@rm -f $@
	@$(foreach set,$(MODEL_SETS),echo '$(MODEL_SET_$(set)) --out $(MODEL_BUILD)/frames_$(set).txt' >> $@;)
	@$(foreach set,$(MODEL_ERA_SETS),echo '$(MODEL_ERA_$(set)) --out $(MODEL_BUILD)/erasures_$(set).txt' >> $@;)
	@$(foreach set,$(MODEL_HDR_SETS),echo '$(MODEL_HDR_$(set)) --out $(MODEL_BUILD)/headers_$(set).txt' >> $@;)
	@$(foreach set,$(MODEL_TRIAL_SETS),echo '$(MODEL_TRIAL_$(set)) --out $(MODEL_BUILD)/trials_$(set).txt' >> $@;)
	@echo '--check $(MODEL_BUILD)/encoded.txt' >> $@

test-model: $(MODEL_BUILD)/sets.txt
	@$(if $(RUN_TEST),$(RUN_TEST) test-model 900) bash -c '\
	  $(MODEL_MAKE) model-test-bin > $(MODEL_BUILD)/build.log 2>&1 \
	  || { cat $(MODEL_BUILD)/build.log; echo "TEST model: FAIL build"; exit 1; }; \
	  $(MODEL_TEST) --write-encoded=$(MODEL_BUILD)/encoded.txt \
	  || { echo "TEST model: FAIL encoded frames"; exit 1; }; \
	  $(MODEL_GEN) --batch $(MODEL_BUILD)/sets.txt \
	  || { echo "TEST model: FAIL frame generator"; exit 1; }; \
	  for errors in $(MODEL_HDR_ERRORS); do \
	    python3 dv/gen/tk_header.py --seed $$errors --count 60 --errors $$errors \
	      > $(MODEL_BUILD)/hdr_galois_$$errors.txt \
	    || { echo "TEST model: FAIL header generator"; exit 1; }; \
	  done; \
	  $(MODEL_TEST) $(foreach set,L4 L1 L8 L3,$(MODEL_BUILD)/frames_$(set).txt) \
	    $(foreach set,$(MODEL_ERA_SETS),$(MODEL_BUILD)/erasures_$(set).txt) \
	    $(foreach set,$(MODEL_TRIAL_SETS),$(MODEL_BUILD)/trials_$(set).txt) \
	    $(foreach set,$(MODEL_HDR_SETS),--header-frames=$(MODEL_BUILD)/headers_$(set).txt) \
	    $(foreach file,$(MODEL_HDR_FILES),--headers=$(file)) \
	    --beyond=$(MODEL_BUILD)/frames_BEYOND.txt'

# Trial decode rates at the frame counts of the targets, outside the test
# suite because it runs for minutes. The table goes to the log and the screen.
measure-model-trials:
	@mkdir -p $(MODEL_BUILD)
	@$(MODEL_MAKE) model-test-bin > $(MODEL_BUILD)/build.log 2>&1 \
	  || { cat $(MODEL_BUILD)/build.log; exit 1; }
	@$(MODEL_TEST) --measure-trials | tee $(MODEL_BUILD)/measure_trials.log; \
	  exit $${PIPESTATUS[0]}
