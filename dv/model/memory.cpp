#include "mcs_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace mcs {

void model_fatal(const char* what) {
  std::fprintf(stderr, "mcs model: %s\n", what);
  std::abort();
}

void Memory::read(uint64_t addr, size_t length, uint8_t* data) const {
  size_t done = 0;
  while (done < length) {
    uint64_t byte_addr = addr + done;
    uint64_t in_page = byte_addr % kPageBytes;
    size_t chunk = static_cast<size_t>(std::min<uint64_t>(kPageBytes - in_page, length - done));
    auto page = pages_.find(byte_addr / kPageBytes);
    if (page == pages_.end()) {
      std::memset(data + done, 0, chunk);
    } else {
      std::memcpy(data + done, page->second.data() + in_page, chunk);
    }
    done += chunk;
  }
}

void Memory::write(uint64_t addr, size_t length, const uint8_t* data) {
  size_t done = 0;
  while (done < length) {
    uint64_t byte_addr = addr + done;
    uint64_t in_page = byte_addr % kPageBytes;
    size_t chunk = static_cast<size_t>(std::min<uint64_t>(kPageBytes - in_page, length - done));
    std::vector<uint8_t>& page = pages_[byte_addr / kPageBytes];
    if (page.empty()) page.assign(kPageBytes, 0);
    std::memcpy(page.data() + in_page, data + done, chunk);
    done += chunk;
  }
}

void Memory::fill(uint64_t addr, size_t length, uint8_t value) {
  std::vector<uint8_t> bytes(length, value);
  write(addr, length, bytes.data());
}

bool Memory::written(uint64_t addr) const { return pages_.count(addr / kPageBytes) != 0; }

void Memory::clear() { pages_.clear(); }

uint8_t Memory::read_u8(uint64_t addr) const {
  uint8_t value;
  read(addr, 1, &value);
  return value;
}

uint16_t Memory::read_u16(uint64_t addr) const {
  uint8_t bytes[2];
  read(addr, 2, bytes);
  return load_u16(bytes);
}

uint32_t Memory::read_u32(uint64_t addr) const {
  uint8_t bytes[4];
  read(addr, 4, bytes);
  return load_u32(bytes);
}

uint64_t Memory::read_u64(uint64_t addr) const {
  uint8_t bytes[8];
  read(addr, 8, bytes);
  return load_u64(bytes);
}

void Memory::write_u8(uint64_t addr, uint8_t value) { write(addr, 1, &value); }

void Memory::write_u16(uint64_t addr, uint16_t value) {
  uint8_t bytes[2];
  store_u16(bytes, value);
  write(addr, 2, bytes);
}

void Memory::write_u32(uint64_t addr, uint32_t value) {
  uint8_t bytes[4];
  store_u32(bytes, value);
  write(addr, 4, bytes);
}

void Memory::write_u64(uint64_t addr, uint64_t value) {
  uint8_t bytes[8];
  store_u64(bytes, value);
  write(addr, 8, bytes);
}

uint16_t load_u16(const uint8_t* p) { return static_cast<uint16_t>(p[0] | (p[1] << 8)); }

uint32_t load_u32(const uint8_t* p) {
  return static_cast<uint32_t>(p[0]) | (static_cast<uint32_t>(p[1]) << 8) |
         (static_cast<uint32_t>(p[2]) << 16) | (static_cast<uint32_t>(p[3]) << 24);
}

uint64_t load_u64(const uint8_t* p) {
  return static_cast<uint64_t>(load_u32(p)) | (static_cast<uint64_t>(load_u32(p + 4)) << 32);
}

void store_u16(uint8_t* p, uint16_t value) {
  p[0] = static_cast<uint8_t>(value);
  p[1] = static_cast<uint8_t>(value >> 8);
}

void store_u32(uint8_t* p, uint32_t value) {
  for (int i = 0; i < 4; ++i) p[i] = static_cast<uint8_t>(value >> (8 * i));
}

void store_u64(uint8_t* p, uint64_t value) {
  for (int i = 0; i < 8; ++i) p[i] = static_cast<uint8_t>(value >> (8 * i));
}

}  // namespace mcs
