#include "write_checker.h"

namespace tb {

void WriteChecker::allow(uint64_t base, uint64_t bytes, const std::string& name) {
  regions_.push_back(Region{base, bytes, name, false, false});
}

void WriteChecker::allow_status(uint64_t base, uint32_t blocks) {
  regions_.push_back(Region{base, blocks, "status array", true, false});
}

void WriteChecker::allow_completions(uint64_t base, uint64_t bytes) {
  regions_.push_back(Region{base, bytes, "completion ring", false, true});
}

void WriteChecker::clear() { regions_.clear(); }

unsigned WriteChecker::status_writes(uint64_t addr) const {
  auto found = status_writes_.find(addr);
  return found == status_writes_.end() ? 0 : found->second;
}

bool WriteChecker::in_completion_ring(uint64_t addr) const {
  for (const Region& region : regions_) {
    if (region.completion && addr >= region.base && addr - region.base < region.bytes) return true;
  }
  return false;
}

void WriteChecker::observe(const WriteBeat& beat, uint64_t cycle) {
  bool completion = false;
  unsigned stray = 0;
  for (unsigned i = 0; i < kBeatBytes; ++i) {
    if (!(beat.strobe >> i & 1)) continue;
    uint64_t addr = beat.addr + i;
    const Region* inside = nullptr;
    for (const Region& region : regions_) {
      if (addr >= region.base && addr - region.base < region.bytes) {
        inside = &region;
        break;
      }
    }
    if (!inside) {
      ++stray;
      continue;
    }
    if (inside->status) ++status_writes_[addr];
    if (inside->completion) completion = true;
  }
  stray_bytes_ += stray;
  checks_.check(stray == 0, format("cycle %llu: write to 0x%llx strobe 0x%08x has %u bytes outside "
                                   "every structure of the job",
                                   (unsigned long long)cycle, (unsigned long long)beat.addr,
                                   beat.strobe, stray));
  if (!completion) return;

  ++completion_writes_;
  unsigned others = 0;
  uint64_t first_other = 0;
  for (uint64_t pending : axi_.pending_write_addresses()) {
    if (in_completion_ring(pending)) continue;
    if (others++ == 0) first_other = pending;
  }
  checks_.check(others == 0, format("cycle %llu: completion entry 0x%llx written with %u job writes "
                                    "awaiting B (lowest 0x%llx)",
                                    (unsigned long long)cycle, (unsigned long long)beat.addr, others,
                                    (unsigned long long)first_other));
  if (completion_after_reads) {
    checks_.check(axi_.reads_outstanding() == 0,
                  format("cycle %llu: completion entry written with %u reads outstanding",
                         (unsigned long long)cycle, axi_.reads_outstanding()));
  }
}

}  // namespace tb
