UNIT_TESTS += window_writer
window_writer_TOP := tb_window_writer
window_writer_FILES := dv/unit/window_writer/window_writer.f
window_writer_CPP := dv/unit/window_writer/window_writer_main.cpp
window_writer_ARGS := +jobs=2000
