#pragma once

#include <cstdint>

#include "bench.h"

namespace tb {

// lane occupancy from the wrapper's probes, for measurements and cover points only
struct LaneMeter {
  uint64_t cycles = 0;
  uint64_t busy[32] = {};
  uint64_t full[32] = {};
  // lane cycles full with nothing left to decode, the lane's blocks waiting to commit
  uint64_t idle_full = 0;
  uint64_t any_full = 0;
  uint64_t all_full = 0;
  uint64_t credit_wait = 0;
  bool running = true;

  // chained behind the bench's cycle hook, which must outlive no test that replaces it
  void attach(Bench& bench);
  void print(const char* name) const;
};

}  // namespace tb
