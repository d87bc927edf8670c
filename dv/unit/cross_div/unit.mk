UNIT_TESTS += cross_div
cross_div_TOP := tb_cross_div
cross_div_FILES := dv/unit/cross_div/cross_div.f
cross_div_CPP := dv/unit/cross_div/cross_div_main.cpp
cross_div_ARGS := +divisions=100000
