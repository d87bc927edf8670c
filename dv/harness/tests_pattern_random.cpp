#include <algorithm>
#include <climits>
#include <set>

#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint64_t kForever = ~uint64_t(0);

uint32_t bits(int32_t value) { return uint32_t(value); }

// value pools of each class, and the bands the jobs are drawn around
struct Bands {
  std::vector<uint32_t> hold, recovery, none;
  uint32_t hold_low, hold_high, recovery_low, recovery_high, none_low, none_high;
};

Bands integer_bands() {
  Bands bands;
  bands.hold = {410, 415, 420, 433, 460, 1000};
  bands.recovery = {379, 370, 351, 300, bits(-40)};
  bands.none = {380, 390, 400, 409};
  bands.hold_low = 410;
  bands.hold_high = bits(INT32_MAX);
  bands.recovery_low = bits(INT32_MIN);
  bands.recovery_high = 379;
  bands.none_low = 380;
  bands.none_high = 409;
  return bands;
}

Bands float_bands() {
  Bands bands;
  bands.hold = {float_bits(410.0f), float_bits(415.5f), float_bits(420.25f), float_bits(1.0e6f), kPositiveInfinity};
  bands.recovery = {float_bits(379.0f), float_bits(370.0f), float_bits(0.0f), kNegativeZero, float_bits(-5.5f)};
  bands.none = {float_bits(380.0f), float_bits(395.5f), float_bits(409.75f)};
  bands.hold_low = float_bits(410.0f);
  bands.hold_high = kPositiveInfinity;
  bands.recovery_low = kNegativeInfinity;
  bands.recovery_high = float_bits(379.0f);
  bands.none_low = float_bits(380.0f);
  bands.none_high = float_bits(409.75f);
  return bands;
}

uint32_t pick(Random& random, const std::vector<uint32_t>& values) { return values[random.below(values.size())]; }

mcs::Archive random_archive(Random& random, const Bands& bands, bool value_int, uint64_t window) {
  mcs::PatternRandomSpec spec;
  spec.blocks = uint32_t(random.range(6, 28));
  spec.value_int = value_int;
  spec.hold_values = bands.hold;
  spec.recovery_values = bands.recovery;
  spec.none_values = bands.none;
  spec.max_stretch = uint32_t(random.range(2, 40));
  spec.max_block_samples = uint32_t(random.range(8, 240));
  spec.max_step = random.range(1, 60);
  spec.gap_probability = random.below(40) / 100.0;
  spec.inside_probability = random.below(30) / 100.0;
  spec.pair_probability = random.below(40) / 100.0;
  spec.ramp_probability = random.below(40) / 100.0;
  spec.repeat_probability = random.below(50) / 100.0;
  mcs::PatternArchiveSpec archive_spec = mcs::random_pattern_spec(spec, random.next());
  archive_spec.window_base = window;
  mcs::Archive archive = mcs::make_pattern_archive(archive_spec);

  // now and then the same archive moved up against the end of time
  if (random.chance(0.15)) {
    uint64_t span = mcs::archive_end(archive) - archive.headers.front().base_time;
    archive_spec.first_base_time = kForever - span - random.below(3);
    archive = mcs::make_pattern_archive(archive_spec);
    cover("pattern_random_end_of_time");
  }
  return archive;
}

uint64_t payload_beat(Random& random, const mcs::Archive& archive, uint32_t block) {
  const mcs::Header& header = archive.headers[block];
  return (archive.window_base + header.payload_offset + random.below(header.payload_length)) & ~uint64_t(31);
}

// at most one fault per block: structural faults with sealed crcs, crc faults, bad headers, ORDER
// step-backs and payload read errors
mcs::Faults random_faults(Bench& bench, mcs::Archive& archive, std::string& summary) {
  Random& random = bench.random;
  mcs::Faults faults;
  std::set<uint32_t> touched;
  uint32_t blocks = uint32_t(archive.headers.size());
  unsigned counts[5] = {};

  if (random.chance(0.35)) {
    for (const mcs::FuzzCase& fault : mcs::fuzz_archive(archive, 0.2, true, random.next())) {
      touched.insert(fault.block);
      ++counts[0];
    }
  }
  auto fresh = [&](uint32_t& block) {
    for (unsigned tries = 0; tries < 8; ++tries) {
      block = uint32_t(random.below(blocks));
      if (touched.insert(block).second) return true;
    }
    return false;
  };
  uint32_t block = 0;
  if (random.chance(0.4)) {
    for (unsigned i = 0, n = unsigned(random.range(1, 3)); i < n; ++i) {
      if (fresh(block)) {
        archive.headers[block].block_crc ^= uint32_t(1) << random.below(32);
        ++counts[1];
      }
    }
  }
  if (random.chance(0.3) && fresh(block)) {
    mcs::Header& header = archive.headers[block];
    if (random.chance(0.5)) {
      header.magic ^= 0x100;
    } else {
      header.tag ^= 1;
      reseal(archive, block);
    }
    ++counts[2];
  }
  if (random.chance(0.3) && blocks > 2 && fresh(block) && block > 0) {
    // the block steps back to its predecessor's base or below it
    mcs::Header& header = archive.headers[block];
    uint64_t previous = archive.headers[block - 1].base_time;
    header.base_time = previous - std::min<uint64_t>(previous, random.below(50));
    reseal(archive, block);
    ++counts[3];
  }
  if (random.chance(0.25)) {
    for (unsigned i = 0, n = unsigned(random.range(1, 2)); i < n; ++i) {
      if (!fresh(block)) continue;
      uint64_t beat = payload_beat(random, archive, block);
      faults.bad_beats.insert(beat);
      bench.axi.options.read_errors.insert(beat);
      ++counts[4];
    }
  }
  summary = format("%u structural, %u crc, %u header, %u order, %u read error", counts[0], counts[1], counts[2],
                   counts[3], counts[4]);
  return faults;
}

void band_term(mcs::Job& job, uint32_t low, uint32_t high, uint8_t product, bool negate = false) {
  add_term(job, mcs::kTermValue, low, high, product, negate);
}

// H and R from products of every shape: one band each in either order, bands split over products,
// bands that overlap so that H takes the shared values, a negated band, a time cut
void random_products(Random& random, mcs::Job& job, const mcs::Archive& archive, const Bands& bands,
                     uint8_t& mask, std::string& shape) {
  unsigned kind = unsigned(random.below(6));
  uint64_t first = archive.headers.front().base_time;
  uint64_t end = mcs::archive_end(archive);
  switch (kind) {
    case 0:
      band_term(job, bands.hold_low, bands.hold_high, 0);
      band_term(job, bands.recovery_low, bands.recovery_high, 1);
      mask = 0x02;
      shape = "H then R";
      break;
    case 1:
      band_term(job, bands.recovery_low, bands.recovery_high, 0);
      band_term(job, bands.hold_low, bands.hold_high, 1);
      mask = 0x01;
      shape = "R then H";
      break;
    case 2:
      // R reaches into the hold band, where H wins
      band_term(job, bands.hold_low, bands.hold_high, 0);
      band_term(job, bands.recovery_low, pick(random, bands.hold), 1);
      mask = 0x02;
      shape = "overlapping bands";
      break;
    case 3: {
      // H split over two products, R over two, in a random order
      uint32_t split = pick(random, bands.hold);
      uint32_t below = pick(random, bands.recovery);
      std::vector<int> order = {0, 1, 2, 3};
      for (size_t i = order.size() - 1; i > 0; --i) std::swap(order[i], order[random.below(i + 1)]);
      mask = 0;
      for (int p = 0; p < 4; ++p) {
        uint8_t product = uint8_t(p);
        switch (order[p]) {
          case 0: band_term(job, bands.hold_low, split, product); break;
          case 1: band_term(job, split, bands.hold_high, product); break;
          case 2: band_term(job, bands.recovery_low, below, product); mask |= uint8_t(1u << p); break;
          default: band_term(job, below, bands.recovery_high, product); mask |= uint8_t(1u << p); break;
        }
      }
      shape = "four products";
      break;
    }
    case 4:
      // R is everything outside the band of neither class and the hold band
      band_term(job, bands.hold_low, bands.hold_high, 0);
      band_term(job, bands.none_low, bands.hold_high, 1, true);
      mask = 0x02;
      shape = "negated R";
      break;
    default: {
      // a time term ANDed into H cuts holds inside runs
      band_term(job, bands.hold_low, bands.hold_high, 0);
      band_term(job, bands.recovery_low, bands.recovery_high, 1);
      uint64_t cut = first + random.below(end - first + 1);
      add_term(job, mcs::kTermTime, cut, kForever, 0);
      mask = 0x02;
      shape = "time-cut H";
      break;
    }
  }
}

// T and U from the archive's own hold lengths and waits, as the model reads them with T of 0 and
// no limit, with the extremes mixed in
void random_limits(Bench& bench, const mcs::Job& job, uint8_t mask, const mcs::Faults& faults,
                   mcs::PatternExtension& extension) {
  Random& random = bench.random;
  const uint64_t scratch = 0x7f000000;
  mcs::Job probe = job;
  mcs::set_pattern(probe, scratch);
  mcs::PatternExtension open;
  open.min_hold = 0;
  open.max_wait = kForever;
  open.recovery_mask = mask;
  uint8_t bytes[mcs::kPatternExtensionBytes];
  mcs::write_pattern_extension(bytes, open);
  bench.memory.write(scratch, sizeof bytes, bytes);
  mcs::RegConfig regs;
  regs.result_size = 40000;
  regs.qlog_size = 4096;
  mcs::Expected all = mcs::run_reference(bench.memory, probe, regs, faults);

  std::vector<uint64_t> lengths, waits;
  for (const mcs::Episode& episode : all.episodes) {
    lengths.push_back(episode.hold_end - episode.hold_start);
    waits.push_back(episode.recovery_start >= episode.hold_end ? episode.recovery_start - episode.hold_end : 0);
  }
  auto near = [&](const std::vector<uint64_t>& values, uint64_t fallback) {
    if (values.empty()) return fallback;
    uint64_t value = values[random.below(values.size())];
    unsigned shift = unsigned(random.below(3));
    if (shift == 0 && value > 0) return value - 1;
    if (shift == 1 && value < kForever) return value + 1;
    return value;
  };
  double pick_hold = random.below(100) / 100.0;
  extension.min_hold = pick_hold < 0.1 ? 0 : pick_hold < 0.15 ? kForever : pick_hold < 0.3 ? random.range(1, 400)
                                                                                            : near(lengths, 100);
  double pick_wait = random.below(100) / 100.0;
  extension.max_wait = pick_wait < 0.15 ? 0 : pick_wait < 0.3 ? kForever : pick_wait < 0.45 ? random.range(1, 300)
                                                                                            : near(waits, 50);
  extension.recovery_mask = mask;
}

void random_pattern_rounds(Bench& bench) {
  Host host(bench);
  start(bench, host);
  Random& random = bench.random;
  random_traffic(bench, 0.05 + random.below(40) / 100.0);
  bench.axi.options.read_latency = unsigned(random.range(20, 400));
  bench.axi.options.w_ready = 0.2 + random.below(70) / 100.0;
  bench.axi.options.write_latency_max = unsigned(random.range(8, 120));
  bench.set_watchdog(40000);
  std::printf("read latency %u, w_ready %.2f, write latency up to %u\n", bench.axi.options.read_latency,
              bench.axi.options.w_ready, bench.axi.options.write_latency_max);

  uint16_t job_id = 0x6c00;
  unsigned episodes = 0, flagged = 0, policy = 0;
  for (unsigned round = 0; round < 3; ++round) {
    bench.axi.options.read_errors.clear();
    std::vector<size_t> submitted;
    for (unsigned i = 0; i < 3; ++i) {
      bool value_int = random.chance(0.6);
      Bands bands = value_int ? integer_bands() : float_bands();
      mcs::Archive archive = random_archive(random, bands, value_int, 0x1000000 * (1 + i));
      std::string fault_summary;
      mcs::Faults faults = random_faults(bench, archive, fault_summary);
      store_raw(bench, archive);

      mcs::Job job = job_for(archive, job_id++);
      uint8_t mask = 0;
      std::string shape;
      random_products(random, job, archive, bands, mask, shape);
      job.abort_on_error = random.chance(0.25);
      if (random.chance(0.3)) {
        uint64_t first = archive.headers.front().base_time;
        uint64_t span = mcs::archive_end(archive) - first;
        job.bucket_count = uint16_t(random.range(1, 64));
        job.bucket_origin = first - std::min<uint64_t>(first, random.below(span / 4 + 1));
        job.bucket_width = std::max<uint64_t>(1, span / job.bucket_count);
      }
      mcs::PatternExtension extension;
      random_limits(bench, job, mask, faults, extension);
      prepare_area(host, job);
      std::printf("job %u: %zu %s blocks, %s, mask 0x%02x, T %llu, U %llu, %s policy, %u buckets, %s\n", job.job_id,
                  archive.headers.size(), value_int ? "integer" : "binary32", shape.c_str(), mask,
                  (unsigned long long)extension.min_hold, (unsigned long long)extension.max_wait,
                  job.abort_on_error ? "abort" : "skip", job.bucket_count, fault_summary.c_str());
      host.submit_pattern(job, extension, faults, false);
      submitted.push_back(host.runs.size() - 1);
    }
    host.ring_doorbell();
    host.wait_all(4000000);
    for (size_t index : submitted) {
      JobRun& run = host.runs[index];
      std::printf("%s\n", describe(run.completion).c_str());
      check_run(host, run);
      episodes += unsigned(run.expected.episodes.size());
      for (uint8_t status : run.expected.status) flagged += mcs::status_flags(status) ? 1 : 0;
      policy += run.expected.completion_code == mcs::kJobPolicyAborted;
    }
  }
  bench.axi.options.read_errors.clear();
  std::printf("model: %u episodes, %u flagged blocks, %u jobs ended by the abort policy\n", episodes, flagged, policy);
  bench.checks.check(episodes > 0, "the random jobs give episodes (test construction)");
  if (flagged) cover("pattern_random_flagged");
}

}  // namespace

TB_TEST(pattern_random) { random_pattern_rounds(bench); }
