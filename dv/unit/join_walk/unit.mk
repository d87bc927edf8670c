UNIT_TESTS += join_walk
join_walk_TOP := tb_join_walk
join_walk_FILES := dv/unit/join_walk/join_walk.f
join_walk_CPP := dv/unit/join_walk/join_walk_main.cpp
join_walk_ARGS := +jobs=300
