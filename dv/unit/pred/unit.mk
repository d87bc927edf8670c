UNIT_TESTS += pred
pred_TOP := tb_pred
pred_FILES := dv/unit/pred/pred.f
pred_CPP := dv/unit/pred/pred_main.cpp dv/model/predicate.cpp dv/model/memory.cpp
pred_ARGS := +jobs=100
