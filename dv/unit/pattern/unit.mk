UNIT_TESTS += pattern
pattern_TOP := tb_pattern
pattern_FILES := dv/unit/pattern/pattern.f
pattern_CPP := dv/unit/pattern/pattern_main.cpp
pattern_ARGS := +jobs=600
