#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "checks.h"

namespace tb {

class WriteChecker {
 public:
  explicit WriteChecker(Checks& checks) : checks_(checks) {}

  void allow(uint64_t base, uint64_t bytes, const std::string& name);
  void allow_status(uint64_t base, uint32_t blocks);
  void allow_completions(uint64_t base, uint64_t bytes);
  void clear();
  void clear_status_counts() { status_writes_.clear(); }

  void observe(const WriteBeat& beat, unsigned writes_outstanding, uint64_t cycle);

  unsigned status_writes(uint64_t addr) const;
  uint64_t stray_bytes() const { return stray_bytes_; }
  uint64_t completion_writes() const { return completion_writes_; }

 private:
  struct Region {
    uint64_t base;
    uint64_t bytes;
    std::string name;
    bool status;
    bool completion;
  };

  Checks& checks_;
  std::vector<Region> regions_;
  std::map<uint64_t, unsigned> status_writes_;
  uint64_t stray_bytes_ = 0;
  uint64_t completion_writes_ = 0;
};

}  // namespace tb
