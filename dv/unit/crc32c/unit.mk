UNIT_TESTS += crc32c
crc32c_TOP := tb_crc32c
crc32c_FILES := dv/unit/crc32c/crc32c.f
crc32c_CPP := dv/unit/crc32c/crc32c_main.cpp
crc32c_ARGS := +messages=3000
