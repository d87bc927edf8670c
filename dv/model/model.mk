MODEL_SRCS := \
  dv/model/crc32c.cpp \
  dv/model/memory.cpp \
  dv/model/encoder.cpp \
  dv/model/format.cpp \
  dv/model/predicate.cpp \
  dv/model/decoder.cpp \
  dv/model/reference.cpp \
  dv/model/archive.cpp \
  dv/model/fuzzer.cpp

MODEL_CXX ?= g++
MODEL_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra -Idv/model

$(BUILD)/model/selftest: $(MODEL_SRCS) dv/model/selftest.cpp dv/model/mcs_model.h
	mkdir -p $(BUILD)/model
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_SRCS) dv/model/selftest.cpp -o $@

.PHONY: model-selftest
model-selftest: $(BUILD)/model/selftest
	$(BUILD)/model/selftest
