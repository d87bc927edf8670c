UNIT_TESTS += agg_lane
agg_lane_TOP := tb_agg_lane
agg_lane_FILES := dv/unit/agg_lane/agg_lane.f
agg_lane_CPP := dv/unit/agg_lane/agg_lane_main.cpp
agg_lane_ARGS := +jobs=300
