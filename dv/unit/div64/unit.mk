UNIT_TESTS += div64
div64_TOP := tb_div64
div64_FILES := dv/unit/div64/div64.f
div64_CPP := dv/unit/div64/div64_main.cpp
div64_ARGS := +divisions=20000
