UNIT_TESTS += agg
agg_TOP := tb_agg
agg_FILES := dv/unit/agg/agg.f
agg_CPP := dv/unit/agg/agg_main.cpp
agg_ARGS := +jobs=100 +seeds=4
