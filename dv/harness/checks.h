#pragma once

#include <cstdarg>
#include <cstdint>
#include <random>
#include <stdexcept>
#include <string>

#include "mcs_model.h"

namespace tb {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

// thrown when a test cannot go on, for example when the design stops making progress
struct Abandon : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Checks {
 public:
  bool check(bool ok, const std::string& what);
  bool equal(uint64_t got, uint64_t want, const std::string& what);
  void fail(const std::string& what) { check(false, what); }
  void note_abandon(const std::string& why);

  uint64_t count() const { return count_; }
  uint64_t failed() const { return failed_; }
  const std::string& first_failure() const { return first_failure_; }
  void set_print_limit(unsigned limit) { print_limit_ = limit; }

 private:
  uint64_t count_ = 0;
  uint64_t failed_ = 0;
  unsigned print_limit_ = 40;
  std::string first_failure_;
};

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t bound) { return bound ? engine_() % bound : 0; }
  uint64_t range(uint64_t low, uint64_t high) { return low + below(high - low + 1); }
  bool chance(double probability) {
    if (probability >= 1.0) return true;
    if (probability <= 0.0) return false;
    return (engine_() >> 11) * (1.0 / 9007199254740992.0) < probability;
  }

 private:
  std::mt19937_64 engine_;
};

// aggregate fields and the bucket array against the model, the array byte for byte; bytes
// from the end of the array to the end of the 1,024-entry slot must still hold fill when nonzero
void check_aggregate_area(Checks& checks, const mcs::Memory& memory, const mcs::Job& job,
                          const mcs::Expected& expected, const std::string& name,
                          uint8_t fill = 0);

constexpr uint8_t kAreaFill = 0xa5;
constexpr uint64_t kAreaSlotBytes = mcs::kAggregateBytes + uint64_t(mcs::kMaxBuckets) * mcs::kBucketBytes;

class Host;
struct JobRun;

// places the aggregate area in a slot of its own filled with kAreaFill, so a bucket the engine
// never writes differs from the model's zero entry
void prepare_area(Host& host, mcs::Job& job);
// host.check without its aggregate comparison, then check_aggregate_area
void check_run(Host& host, JobRun& run, const mcs::Expected& expected, bool host_aborted = false);
void check_run(Host& host, JobRun& run);

}  // namespace tb
