UNIT_TESTS += front
front_TOP := tb_front
front_FILES := dv/unit/front/front.f
front_CPP = dv/unit/front/front_main.cpp $(MODEL_SRCS)
front_ARGS := +jobs=60
