#include "mcs_model.h"

namespace mcs {

namespace {

struct CrcTable {
  uint32_t entry[256];
  CrcTable() {
    for (uint32_t byte = 0; byte < 256; ++byte) {
      uint32_t state = byte;
      for (int bit = 0; bit < 8; ++bit) {
        state = (state & 1u) ? (state >> 1) ^ 0x82F63B78u : state >> 1;
      }
      entry[byte] = state;
    }
  }
};

const CrcTable& table() {
  static const CrcTable instance;
  return instance;
}

}  // namespace

uint32_t crc32c_update(uint32_t state, const uint8_t* data, size_t length) {
  const CrcTable& crc = table();
  for (size_t i = 0; i < length; ++i) {
    state = (state >> 8) ^ crc.entry[(state ^ data[i]) & 0xFFu];
  }
  return state;
}

uint32_t crc32c(const uint8_t* data, size_t length) {
  return crc32c_update(0xFFFFFFFFu, data, length) ^ 0xFFFFFFFFu;
}

}  // namespace mcs
