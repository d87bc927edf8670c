UNIT_TESTS += integrity
integrity_TOP := tb_integrity
integrity_FILES := dv/unit/integrity/integrity.f
integrity_CPP = dv/unit/integrity/integ_main.cpp $(MODEL_SRCS)
integrity_ARGS :=
