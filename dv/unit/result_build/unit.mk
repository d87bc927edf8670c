UNIT_TESTS += result_build
result_build_TOP := tb_result_build
result_build_FILES := dv/unit/result_build/result_build.f
result_build_CPP := dv/unit/result_build/result_build_main.cpp
result_build_ARGS := +jobs=1000
