UNIT_TESTS += front
front_TOP := tb_front
front_FILES := dv/unit/front/front.f
front_CPP := dv/unit/front/front_main.cpp dv/model/format.cpp dv/model/crc32c.cpp dv/model/memory.cpp
front_ARGS := +jobs=60
