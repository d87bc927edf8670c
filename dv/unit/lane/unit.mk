UNIT_TESTS += lane
lane_TOP := tb_lane
lane_FILES := dv/unit/lane/lane.f
lane_CPP := dv/unit/lane/lane_main.cpp dv/model/crc32c.cpp dv/model/memory.cpp \
  dv/model/encoder.cpp dv/model/format.cpp dv/model/predicate.cpp dv/model/decoder.cpp \
  dv/model/reference.cpp dv/model/archive.cpp dv/model/fuzzer.cpp dv/model/pattern.cpp \
  dv/model/pattern_encoder.cpp
lane_ARGS := +blocks=100
