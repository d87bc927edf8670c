UNIT_TESTS += window_split
window_split_TOP := tb_window_split
window_split_FILES := dv/unit/window_split/window_split.f
window_split_CPP := dv/unit/window_split/window_split_main.cpp
window_split_ARGS := +jobs=120
