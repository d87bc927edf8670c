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
  WriteChecker(Checks& checks, const AxiMemory& axi) : checks_(checks), axi_(axi) {}

  void allow(uint64_t base, uint64_t bytes, const std::string& name);
  void allow_status(uint64_t base, uint32_t blocks);
  void allow_completions(uint64_t base, uint64_t bytes);
  void clear();
  void clear_status_counts() { status_writes_.clear(); }

  void observe(const WriteBeat& beat, uint64_t cycle);

  // a completion entry normally follows the last read of its job
  bool completion_after_reads = true;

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

  bool in_completion_ring(uint64_t addr) const;

  Checks& checks_;
  const AxiMemory& axi_;
  std::vector<Region> regions_;
  std::map<uint64_t, unsigned> status_writes_;
  uint64_t stray_bytes_ = 0;
  uint64_t completion_writes_ = 0;
};

}  // namespace tb
