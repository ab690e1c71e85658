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

.PHONY: test-model model-lib model-test-bin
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

# The generator sets run two at a time
test-model:
	@mkdir -p $(MODEL_BUILD)
	@$(if $(RUN_TEST),$(RUN_TEST) test-model 900) bash -c '\
	  $(MODEL_MAKE) model-test-bin > $(MODEL_BUILD)/build.log 2>&1 \
	  || { cat $(MODEL_BUILD)/build.log; echo "TEST model: FAIL build"; exit 1; }; \
	  ok=1; \
	  $(MODEL_GEN) $(MODEL_SET_L4) --out $(MODEL_BUILD)/frames_l4.txt & job=$$!; \
	  $(MODEL_GEN) $(MODEL_SET_L1) --out $(MODEL_BUILD)/frames_l1.txt || ok=0; \
	  wait $$job || ok=0; \
	  $(MODEL_GEN) $(MODEL_SET_L8) --out $(MODEL_BUILD)/frames_l8.txt & job=$$!; \
	  $(MODEL_GEN) $(MODEL_SET_L3) --out $(MODEL_BUILD)/frames_l3.txt || ok=0; \
	  wait $$job || ok=0; \
	  $(MODEL_GEN) $(MODEL_SET_BEYOND) --out $(MODEL_BUILD)/frames_beyond.txt || ok=0; \
	  if [ $$ok = 0 ]; then echo "TEST model: FAIL frame generator"; exit 1; fi; \
	  $(MODEL_TEST) $(MODEL_BUILD)/frames_l4.txt $(MODEL_BUILD)/frames_l1.txt \
	    $(MODEL_BUILD)/frames_l8.txt $(MODEL_BUILD)/frames_l3.txt \
	    --beyond=$(MODEL_BUILD)/frames_beyond.txt'
