MODEL_SRCS := \
  dv/model/crc32c.cpp \
  dv/model/memory.cpp \
  dv/model/encoder.cpp \
  dv/model/format.cpp \
  dv/model/predicate.cpp \
  dv/model/decoder.cpp \
  dv/model/reference.cpp \
  dv/model/archive.cpp \
  dv/model/fuzzer.cpp \
  dv/model/pattern.cpp \
  dv/model/pattern_encoder.cpp

MODEL_CXX ?= g++
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Idv/model

# the two self-tests link the same model objects
MODEL_OBJS = $(patsubst dv/model/%.cpp,$(BUILD)/model/obj/%.o,$(MODEL_SRCS))

$(BUILD)/model/obj/%.o: dv/model/%.cpp dv/model/mcs_model.h
	mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(BUILD)/model/selftest: $(MODEL_OBJS) $(BUILD)/model/obj/selftest.o
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

$(BUILD)/model/pattern_selftest: $(MODEL_OBJS) $(BUILD)/model/obj/pattern_selftest.o
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

.PHONY: model-selftest
model-selftest: $(BUILD)/model/selftest $(BUILD)/model/pattern_selftest
	$(BUILD)/model/selftest
	$(BUILD)/model/pattern_selftest
