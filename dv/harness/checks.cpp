#include "checks.h"

#include <cstdio>
#include <cstring>
#include <set>
#include <vector>

#include "host.h"

namespace tb {

std::string format(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  va_list copy;
  va_copy(copy, args);
  int length = std::vsnprintf(nullptr, 0, pattern, copy);
  va_end(copy);
  std::vector<char> buffer(length > 0 ? length + 1 : 1);
  std::vsnprintf(buffer.data(), buffer.size(), pattern, args);
  va_end(args);
  return std::string(buffer.data());
}

bool Checks::check(bool ok, const std::string& what) {
  ++count_;
  if (ok) return true;
  ++failed_;
  if (first_failure_.empty()) first_failure_ = what;
  if (failed_ <= print_limit_) {
    std::printf("error: %s\n", what.c_str());
  } else if (failed_ == print_limit_ + 1) {
    std::printf("error: further failures not printed\n");
  }
  return false;
}

bool Checks::equal(uint64_t got, uint64_t want, const std::string& what) {
  return check(got == want,
               format("%s: got 0x%llx, expected 0x%llx", what.c_str(),
                      static_cast<unsigned long long>(got),
                      static_cast<unsigned long long>(want)));
}

void Checks::note_abandon(const std::string& why) { fail("abandoned: " + why); }

void check_aggregate_area(Checks& checks, const mcs::Memory& memory, const mcs::Job& job,
                          const mcs::Expected& expected, const std::string& name, uint8_t fill) {
  if (!expected.aggregates_written) return;

  // aggregate fields
  uint8_t want[mcs::kAggregateBytes];
  uint8_t got[mcs::kAggregateBytes];
  mcs::write_aggregates(want, expected.aggregates);
  memory.read(job.aggregate_addr, mcs::kAggregateBytes, got);
  static const unsigned kFields[][2] = {{0x00, 8}, {0x08, 8}, {0x10, 4}, {0x14, 4},
                                        {0x18, 8}, {0x20, 4}, {0x24, 4}, {0x28, 8},
                                        {0x30, 8}, {0x38, 4}, {0x3c, 4}};
  for (const auto& field : kFields) {
    uint64_t got_value = 0;
    uint64_t want_value = 0;
    std::memcpy(&got_value, got + field[0], field[1]);
    std::memcpy(&want_value, want + field[0], field[1]);
    checks.equal(got_value, want_value, format("%s aggregate field 0x%02x", name.c_str(), field[0]));
  }

  // bucket array
  checks.equal(expected.buckets.size(), job.bucket_count, name + " model bucket entries");
  std::vector<uint8_t> want_array = mcs::bucket_bytes(expected.buckets);
  std::vector<uint8_t> got_array(want_array.size());
  uint64_t array_addr = job.aggregate_addr + mcs::kAggregateBytes;
  memory.read(array_addr, got_array.size(), got_array.data());
  static const unsigned kBucketFields[][2] = {{0x00, 8}, {0x08, 8}, {0x10, 4}, {0x14, 4}, {0x18, 8}};
  static const char* const kBucketNames[] = {"count", "time in range", "minimum", "maximum", "zero"};
  unsigned differing = 0;
  for (size_t bucket = 0; bucket < expected.buckets.size(); ++bucket) {
    const uint8_t* got_entry = got_array.data() + bucket * mcs::kBucketBytes;
    const uint8_t* want_entry = want_array.data() + bucket * mcs::kBucketBytes;
    if (std::memcmp(got_entry, want_entry, mcs::kBucketBytes) == 0) continue;
    if (++differing > 3) continue;
    const mcs::Bucket& model = expected.buckets[bucket];
    std::printf("bucket %zu: %llu samples from %u blocks, %u to %u, in the model\n", bucket,
                (unsigned long long)model.count, model.blocks, model.first_block, model.last_block);
    for (unsigned f = 0; f < 5; ++f) {
      uint64_t got_value = 0;
      uint64_t want_value = 0;
      std::memcpy(&got_value, got_entry + kBucketFields[f][0], kBucketFields[f][1]);
      std::memcpy(&want_value, want_entry + kBucketFields[f][0], kBucketFields[f][1]);
      if (got_value != want_value) {
        checks.equal(got_value, want_value,
                     format("%s bucket %zu %s", name.c_str(), bucket, kBucketNames[f]));
      }
    }
  }
  checks.check(differing == 0, format("%s bucket array: %u of %zu entries differ from the model",
                                      name.c_str(), differing, expected.buckets.size()));

  // nothing past the last entry
  if (fill != 0) {
    uint64_t used = mcs::kAggregateBytes + uint64_t(job.bucket_count) * mcs::kBucketBytes;
    std::vector<uint8_t> rest(kAreaSlotBytes - used);
    memory.read(job.aggregate_addr + used, rest.size(), rest.data());
    size_t touched = 0;
    for (uint8_t byte : rest) touched += byte != fill;
    checks.equal(touched, 0, format("%s bytes changed past bucket entry %u", name.c_str(),
                                    job.bucket_count));
  }
}

namespace {

std::set<uint64_t>& prepared_areas() {
  static std::set<uint64_t> areas;
  return areas;
}

}  // namespace

void prepare_area(Host& host, mcs::Job& job) {
  job.aggregate_addr = host.next_job_area(kAreaSlotBytes);
  host.bench.memory.fill(job.aggregate_addr, kAreaSlotBytes, kAreaFill);
  prepared_areas().insert(job.aggregate_addr);
}

void check_run(Host& host, JobRun& run, const mcs::Expected& expected, bool host_aborted) {
  mcs::Expected without_area = expected;
  without_area.aggregates_written = false;
  host.check(run, without_area, host_aborted);
  if (!run.done) return;

  // results are not compared when a block the specification leaves open went the other way
  for (uint32_t block : expected.unspecified_blocks) {
    if (block < expected.status.size() &&
        host.bench.memory.read_u8(run.job.status_addr + block) != expected.status[block]) {
      return;
    }
  }
  uint8_t fill = prepared_areas().count(run.job.aggregate_addr) ? kAreaFill : 0;
  check_aggregate_area(host.bench.checks, host.bench.memory, run.job, expected,
                       format("job %u", run.job.job_id), fill);
}

void check_run(Host& host, JobRun& run) { check_run(host, run, run.expected); }

}  // namespace tb
