UNIT_TESTS += reorder
reorder_TOP := tb_reorder
reorder_FILES := dv/unit/reorder/reorder.f
reorder_CPP := dv/unit/reorder/reorder_main.cpp
reorder_ARGS := +jobs=60
