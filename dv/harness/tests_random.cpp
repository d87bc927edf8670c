#include <algorithm>
#include <memory>
#include <vector>

#include "host.h"
#include "lane_meter.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr double kClockGhz = 0.36;

// with xor_groups set, extra draws make most archives binary32 with XOR groups, and the draws
// without it are those of the first random jobs
mcs::ArchiveSpec random_spec(Random& random, uint64_t base, bool xor_groups) {
  mcs::ArchiveSpec spec;
  spec.blocks = random.range(4, 24);
  spec.value_int = random.chance(0.5);
  spec.mean_payload_bytes = random.range(128, 2048);
  spec.mean_run_bytes = 2.0 + random.below(8);
  spec.literal_probability = random.below(50) / 100.0;
  spec.step_change_probability = random.below(20) / 100.0;
  spec.quality_change_probability = random.below(20) / 100.0;
  spec.special_value_probability = spec.value_int ? 0.0 : random.below(10) / 100.0;
  spec.padding_probability = random.below(20) / 100.0;
  spec.long_gap_probability = random.below(20) / 100.0;
  spec.window_base = spec.directory_addr = base;
  spec.window_slack = random.chance(0.5) ? 32 * random.below(8) : 0;
  if (xor_groups) {
    spec.value_int = random.chance(0.25);
    spec.special_value_probability = spec.value_int ? 0.0 : random.below(10) / 100.0;
    spec.xor_groups = !spec.value_int;
  }
  return spec;
}

void random_predicate(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  const mcs::Header& first = archive.headers.front();
  const mcs::Header& last = archive.headers.back();
  job.term_count = uint8_t(random.range(1, 6));
  for (unsigned t = 0; t < job.term_count; ++t) {
    mcs::Term& term = job.terms[t];
    term.kind = uint8_t(random.below(3));
    if (term.kind == mcs::kTermValue) {
      const mcs::Header& a = archive.headers[random.below(archive.headers.size())];
      const mcs::Header& b = archive.headers[random.below(archive.headers.size())];
      uint32_t low = random.chance(0.5) ? a.min_value : a.max_value;
      uint32_t high = random.chance(0.5) ? b.max_value : b.min_value;
      if (mcs::value_key(archive.value_int, low) > mcs::value_key(archive.value_int, high)) {
        std::swap(low, high);
      }
      term.low = low;
      term.high = high;
    } else if (term.kind == mcs::kTermTime) {
      uint64_t span = last.base_time - first.base_time + 1;
      uint64_t low = first.base_time + random.below(span);
      term.low = low;
      term.high = low + random.below(span);
    } else {
      uint64_t low = random.below(256);
      term.low = low;
      term.high = low + random.below(256 - low);
    }
  }
  job.product_count = uint8_t(random.range(1, 3));
  for (unsigned p = 0; p < job.product_count; ++p) {
    uint8_t all = uint8_t((1u << job.term_count) - 1);
    job.products[p].use_mask = uint8_t(random.next()) & all;
    job.products[p].negate_mask = uint8_t(random.next()) & job.products[p].use_mask;
  }
  job.nan_ordered = random.chance(0.5);
}

// bucket count, origin and width around the archive's span, with the odd tiny or huge width
void random_buckets(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  uint64_t first = ~uint64_t(0);
  uint64_t last = 0;
  for (const mcs::Header& header : archive.headers) {
    first = std::min(first, header.base_time);
    last = std::max(last, header.base_time);
  }
  uint64_t span = last - first + 1;

  uint32_t count = 0;
  double pick = random.next() * (1.0 / 18446744073709551616.0);
  if (pick < 0.15) {
    count = 0;
  } else if (pick < 0.3) {
    count = mcs::kMaxBuckets;
  } else if (pick < 0.4) {
    count = uint32_t(random.range(1, 4));
  } else {
    count = uint32_t(random.range(1, mcs::kMaxBuckets));
  }
  job.bucket_count = uint16_t(count);
  if (count == 0) {
    // ignored fields, which must not matter
    job.bucket_origin = random.chance(0.5) ? random.next() : 0;
    job.bucket_width = random.chance(0.5) ? random.next() : 0;
    return;
  }

  uint64_t width = std::max<uint64_t>(1, span / count * random.range(50, 200) / 100);
  pick = random.next() * (1.0 / 18446744073709551616.0);
  if (pick < 0.1) {
    width = 1;
  } else if (pick < 0.2) {
    width = random.range(2, 64);
  } else if (pick < 0.3) {
    width = random.chance(0.5) ? ~uint64_t(0) : random.range(uint64_t(1) << 40, ~uint64_t(0));
  }

  uint64_t origin = first;
  pick = random.next() * (1.0 / 18446744073709551616.0);
  if (pick < 0.4) {
    uint64_t back = random.below(span / 4 + 1);
    origin = first >= back ? first - back : 0;
  } else if (pick < 0.8) {
    origin = first + random.below(span / 2 + 1);
  } else if (pick < 0.9) {
    origin = 0;
  } else {
    origin = ~uint64_t(0) - random.below(uint64_t(1) << 41);
  }
  job.bucket_origin = origin;
  job.bucket_width = width;
}

void random_job_rounds(Bench& bench, bool xor_groups) {
  Host host(bench);
  start(bench, host);
  random_traffic(bench, 0.1 + bench.random.below(40) / 100.0);
  bench.axi.options.read_latency = bench.random.range(20, 400);
  bench.set_watchdog(40000);
  LaneMeter lanes;
  lanes.attach(bench);

  uint16_t job_id = xor_groups ? 0x2400 : 0x2000;
  unsigned xor_blocks = 0;
  unsigned float_blocks = 0;
  for (unsigned round = 0; round < 2; ++round) {
    for (unsigned i = 0; i < 3; ++i) {
      mcs::ArchiveSpec spec = random_spec(bench.random, 0x1000000 * (1 + i), xor_groups);
      mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
      if (xor_groups) {
        unsigned holding = unsigned(std::count(archive.xor_blocks.begin(), archive.xor_blocks.end(), true));
        std::printf("archive %u: %s, %u of %zu blocks with XOR groups\n", i,
                    spec.value_int ? "integer" : "binary32", holding, archive.headers.size());
        xor_blocks += holding;
        float_blocks += spec.value_int ? 0 : unsigned(archive.headers.size());
      }
      if (bench.random.chance(0.4)) {
        mcs::fuzz_archive(archive, 0.15, bench.random.chance(0.7), bench.random.next());
      }
      archive.store(bench.memory);
      mcs::Job job = job_for(archive, job_id++);
      random_predicate(bench.random, job, archive);
      job.abort_on_error = bench.random.chance(0.2);
      random_buckets(bench.random, job, archive);
      prepare_area(host, job);
      std::printf("job %u buckets %u from %llu width %llu\n", job.job_id, job.bucket_count,
                  (unsigned long long)job.bucket_origin, (unsigned long long)job.bucket_width);
      host.submit(job, mcs::Faults(), false);
    }
    host.ring_doorbell();
    host.wait_all(4000000);
    for (JobRun& run : host.runs) {
      if (run.job.job_id < job_id - 3) continue;
      check_run(host, run);
      unsigned filled = 0;
      for (const mcs::Bucket& bucket : run.expected.buckets) filled += bucket.count != 0;
      std::printf("job %u: %u of %u buckets filled in the model\n", run.job.job_id, filled,
                  run.job.bucket_count);
    }
  }
  bench.on_cycle = nullptr;
  lanes.print("random jobs");
  for (const JobRun& run : host.runs) std::printf("%s\n", describe(run.completion).c_str());
  if (xor_groups) {
    std::printf("%u of %u binary32 blocks with XOR groups\n", xor_blocks, float_blocks);
    bench.checks.check(xor_blocks > 0, "the random archives hold XOR groups");
  }
}

}  // namespace

TB_TEST(random_jobs) { random_job_rounds(bench, false); }

TB_TEST(xor_random_jobs) { random_job_rounds(bench, true); }

namespace {

// detection over one fuzzed archive: faulty blocks, of them with XOR groups or linear segments,
// and those detected
struct Detection {
  unsigned faulty = 0, detected = 0, xor_faulty = 0, xor_detected = 0;
  unsigned linear_faulty = 0, linear_detected = 0;
};

void count_detection(Bench& bench, const JobRun& run, const mcs::Archive& archive,
                     const std::vector<mcs::FuzzCase>& cases, Detection& detection) {
  for (const mcs::FuzzCase& fault : cases) {
    uint8_t want = run.expected.status[fault.block];
    if (!mcs::status_flags(want)) continue;
    bool holds_xor = fault.block < archive.xor_blocks.size() && archive.xor_blocks[fault.block];
    bool holds_linear =
        fault.block < archive.linear_blocks.size() && archive.linear_blocks[fault.block];
    ++detection.faulty;
    detection.xor_faulty += holds_xor;
    detection.linear_faulty += holds_linear;
    uint8_t got = bench.memory.read_u8(run.job.status_addr + fault.block);
    if (got == want) {
      ++detection.detected;
      detection.xor_detected += holds_xor;
      detection.linear_detected += holds_linear;
    } else {
      std::printf("miss: job %u block %u %s%s%s: %s, expected %s (%s)\n", run.job.job_id,
                  fault.block, fault.kind.c_str(), holds_xor ? " xor" : "",
                  holds_linear ? " linear" : "", mcs::status_name(got), mcs::status_name(want),
                  fault.detail.c_str());
    }
  }
}

}  // namespace

TB_TEST(fuzz_corpus) {
  uint32_t blocks = uint32_t(bench.plusarg("blocks", 1000));
  // a log that holds every flag, since the model assumes nothing is read during the job
  Layout layout;
  layout.qlog_size = blocks;
  Host host(bench, layout);
  start(bench, host);
  bench.set_watchdog(40000);

  // half the blocks integer, then the other half binary32 with XOR groups in a job of their own
  uint32_t integer_blocks = blocks / 2;
  uint32_t float_blocks = blocks - integer_blocks;
  mcs::ArchiveSpec spec = mcs::fuzz_corpus_spec(integer_blocks, false);
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
  unsigned linear_blocks =
      unsigned(std::count(archive.linear_blocks.begin(), archive.linear_blocks.end(), true));
  std::vector<mcs::FuzzCase> cases = mcs::fuzz_archive(archive, 0.5, true, bench.random.next());
  archive.store(bench.memory);

  mcs::ArchiveSpec float_spec = mcs::fuzz_corpus_spec(float_blocks, true);
  float_spec.window_base = float_spec.directory_addr = 0x50000000;
  mcs::Archive floats = mcs::make_archive(float_spec, bench.random.next());
  unsigned xor_blocks = unsigned(std::count(floats.xor_blocks.begin(), floats.xor_blocks.end(), true));
  std::vector<mcs::FuzzCase> float_cases = mcs::fuzz_archive(floats, 0.5, true, bench.random.next());
  floats.store(bench.memory);

  Detection detection;
  mcs::Job job = job_for(archive, 0x2100);
  JobRun& run = host.submit(job);
  host.wait_done(run, 40000000);
  std::printf("%s\n", describe(run.completion).c_str());
  host.check(run);
  count_detection(bench, run, archive, cases, detection);

  mcs::Job float_job = job_for(floats, 0x2101);
  JobRun& float_run = host.submit(float_job);
  host.wait_done(float_run, 40000000);
  std::printf("%s\n", describe(float_run.completion).c_str());
  host.check(float_run);
  count_detection(bench, float_run, floats, float_cases, detection);

  // detection: the share of faulty blocks whose status equals the model's
  double share = detection.faulty ? 100.0 * detection.detected / detection.faulty : 0.0;
  double xor_share =
      detection.xor_faulty ? 100.0 * detection.xor_detected / detection.xor_faulty : 0.0;
  double linear_share =
      detection.linear_faulty ? 100.0 * detection.linear_detected / detection.linear_faulty : 0.0;
  std::printf("binary32 blocks with XOR groups: %u of %u\n", xor_blocks, float_blocks);
  std::printf("integer blocks with linear segments: %u of %u (%.1f%%)\n", linear_blocks,
              integer_blocks, integer_blocks ? 100.0 * linear_blocks / integer_blocks : 0.0);
  std::printf("structural detection: %u of %u faulty blocks (%.2f%%), %zu faults injected in %u "
              "blocks\n",
              detection.detected, detection.faulty, share, cases.size() + float_cases.size(),
              blocks);
  std::printf("structural detection, blocks with XOR groups: %u of %u faulty blocks (%.2f%%)\n",
              detection.xor_detected, detection.xor_faulty, xor_share);
  std::printf("structural detection, blocks with linear segments: %u of %u faulty blocks "
              "(%.2f%%)\n",
              detection.linear_detected, detection.linear_faulty, linear_share);
  bench.checks.check(detection.faulty > 0, "the corpus has faulty blocks");
  bench.checks.check(4 * xor_blocks >= float_blocks,
                     format("%u of %u binary32 blocks with XOR groups, under a quarter", xor_blocks,
                            float_blocks));
  bench.checks.check(detection.xor_faulty > 0, "the corpus has faulty blocks with XOR groups");
  bench.checks.check(share >= 99.0, format("structural detection %.2f%% below 99%%", share));
  bench.checks.check(xor_share >= 99.0,
                     format("structural detection on XOR blocks %.2f%% below 99%%", xor_share));
  bench.checks.check(4 * linear_blocks >= integer_blocks,
                     format("%u of %u integer blocks with linear segments, under a quarter",
                            linear_blocks, integer_blocks));
  bench.checks.check(detection.linear_faulty > 0,
                     "the corpus has faulty blocks with linear segments");
  bench.checks.check(linear_share >= 99.0,
                     format("structural detection on linear blocks %.2f%% below 99%%",
                            linear_share));
}

TB_TEST(throughput) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;

  mcs::ArchiveSpec spec;
  spec.blocks = uint32_t(bench.plusarg("blocks", 2000));
  spec.mean_payload_bytes = 4096;
  spec.mean_run_bytes = 4.0;
  // segment mix of the measurement: runs, 5% step and 5% quality changes, 2% literal groups
  spec.literal_probability = 0.02;
  spec.max_literal_group = 16;
  spec.step_change_probability = 0.05;
  spec.quality_change_probability = 0.05;
  spec.value_int = true;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  uint64_t archive_bytes = archive_payload_bytes(archive);
  uint64_t kinds[7] = {};
  for (const std::vector<mcs::Segment>& segments : archive.segments) {
    for (const mcs::Segment& segment : segments) ++kinds[segment.kind];
  }
  std::printf("throughput archive: runs and literal groups only, %llu runs, %llu literal groups, "
              "%llu step and %llu quality changes, %llu XOR groups, %llu linear segments\n",
              (unsigned long long)kinds[mcs::Segment::Run],
              (unsigned long long)kinds[mcs::Segment::Literal],
              (unsigned long long)kinds[mcs::Segment::Step],
              (unsigned long long)kinds[mcs::Segment::Quality],
              (unsigned long long)kinds[mcs::Segment::Xor],
              (unsigned long long)kinds[mcs::Segment::Linear]);
  bench.checks.equal(kinds[mcs::Segment::Xor], 0, "XOR groups in the throughput archive");
  bench.checks.equal(kinds[mcs::Segment::Linear], 0, "linear segments in the throughput archive");

  // a value term and a time term that every zone map admits
  mcs::Job job = job_for(archive, 0x2200);
  job.value_int = true;
  uint32_t low = 0x7fffffff;
  uint32_t high = 0x80000000;
  for (const mcs::Header& header : archive.headers) {
    low = int32_t(header.min_value) < int32_t(low) ? header.min_value : low;
    high = int32_t(header.max_value) > int32_t(high) ? header.max_value : high;
  }
  add_term(job, mcs::kTermValue, low, high);
  add_term(job, mcs::kTermTime, archive.headers.front().base_time, ~uint64_t(0));

  PayloadMeter meter;
  meter.attach(bench, archive);
  uint64_t stall_cycles = 0;
  uint64_t idle_cycles = 0;
  uint64_t irq_cycle = 0;
  LaneMeter lanes;
  bench.on_cycle = [&](uint64_t cycle) {
    if (bench.axi.reads_outstanding() == 0) ++idle_cycles;
    if (bench.axi.reads_outstanding() == 16) ++stall_cycles;
    if (!irq_cycle && bench.irq()) {
      irq_cycle = cycle;
      lanes.running = false;
    }
  };
  host.poll_interval = 500;
  JobRun& run = host.submit(job, mcs::Faults(), false);
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  lanes.attach(bench);
  host.wait_done(run, 40000000);
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  host.check(run);

  // payload and directory bytes, each counted once
  uint64_t cycles = irq_cycle - doorbell->accept_cycle;
  double bytes_per_cycle = double(meter.counted()) / double(cycles);
  double rate = bytes_per_cycle * kClockGhz;
  std::printf("throughput: %llu payload bytes of %llu and %llu directory bytes in %llu cycles, "
              "%.3f bytes per cycle, %.2f GB/s at 360 MHz\n",
              (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              (unsigned long long)meter.directory_bytes, (unsigned long long)cycles,
              bytes_per_cycle, rate);
  std::printf("throughput: %llu header bytes read by the directory and candidate passes, "
              "not counted in the figure\n",
              (unsigned long long)meter.header_bytes);
  bench.checks.equal(meter.directory_bytes, archive.headers.size() * mcs::kHeaderBytes,
                     "directory bytes read");
  std::printf("records %u (%.2f per KiB), cycles with all 16 slots busy %llu, with no read "
              "outstanding %llu, peak slots %u, lanes %d\n",
              run.completion.records_written, 1024.0 * run.completion.records_written / meter.bytes,
              (unsigned long long)stall_cycles, (unsigned long long)idle_cycles,
              bench.axi.max_reads_outstanding(), MCS_TB_LANES);
  lanes.print("throughput");
  bench.checks.check(rate >= 10.0, format("throughput %.2f GB/s below 10.0 GB/s", rate));
}

TB_TEST(pruning_measure) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 200;
  spec.mean_payload_bytes = 1024;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  uint64_t archive_bytes = archive_payload_bytes(archive);

  // a time range over ten consecutive blocks
  mcs::Job job = job_for(archive, 0x2300);
  uint64_t low = archive.headers[95].base_time + 1;
  uint64_t high = archive.headers[104].base_time + 1;
  add_term(job, mcs::kTermTime, low, high);

  PayloadMeter meter;
  meter.attach(bench, archive);
  JobRun& run = run_job(bench, host, job);
  bench.axi.on_read = nullptr;
  double admitted = 100.0 * (spec.blocks - run.expected.blocks_pruned) / spec.blocks;
  double fetched = 100.0 * meter.bytes / archive_bytes;
  std::printf("pruning: zone maps admit %.1f%% of blocks, %llu of %llu payload bytes fetched "
              "(%.2f%%)\n",
              admitted, (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              fetched);
  bench.checks.check(admitted >= 4.0 && admitted <= 6.0,
                     format("zone maps admit %.1f%%, not about 5%% (test construction)", admitted));
  bench.checks.equal(meter.bytes, run.expected.payload_bytes, "payload bytes read on the bus");
  bench.checks.check(fetched < 8.0, format("%.2f%% of the archive fetched, not under 8%%", fetched));
}

namespace {

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr uint32_t kLongPayloadBytes = 16384;

// short blocks with one or two near-full ones among them, drawn again until a long block has a
// full credit of blocks for every lane behind it. The long blocks set the run time, because each
// decodes alone for about 16,000 cycles while the other lanes wait on their credits.
mcs::Archive four_block_archive(Random& random, uint64_t base, unsigned most_long,
                                unsigned& long_blocks) {
  for (;;) {
    mcs::ArchiveSpec spec;
    spec.blocks = uint32_t(random.range(40, 72));
    spec.value_int = random.chance(0.6);
    spec.mean_payload_bytes = uint32_t(random.range(64, 384));
    spec.large_block_probability = 0.02 + random.below(4) / 100.0;
    spec.mean_run_bytes = 2.0 + random.below(8);
    spec.literal_probability = random.below(50) / 100.0;
    spec.step_change_probability = random.below(20) / 100.0;
    spec.quality_change_probability = random.below(20) / 100.0;
    spec.special_value_probability = spec.value_int ? 0.0 : random.below(10) / 100.0;
    spec.padding_probability = random.below(20) / 100.0;
    spec.long_gap_probability = random.below(20) / 100.0;
    spec.window_base = spec.directory_addr = base;
    spec.window_slack = random.chance(0.5) ? 32 * random.below(8) : 0;
    spec.xor_groups = !spec.value_int && random.chance(0.5);
    spec.linear_segments = spec.value_int && random.chance(0.5);
    mcs::Archive archive = mcs::make_archive(spec, random.next());

    long_blocks = 0;
    bool headed = false;
    uint32_t behind = 4 * MCS_TB_LANES;
    for (uint32_t k = 0; k < archive.headers.size(); ++k) {
      if (archive.headers[k].payload_length < kLongPayloadBytes) continue;
      ++long_blocks;
      if (k + behind < archive.headers.size()) headed = true;
    }
    if (headed && long_blocks <= most_long) return archive;
  }
}

uint64_t block_payload_addr(const mcs::Archive& archive, uint32_t block) {
  return archive.window_base + archive.headers[block].payload_offset;
}

// most jobs admit every block, so the long blocks reach the lanes
void four_block_predicate(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  double pick = random.next() * (1.0 / 18446744073709551616.0);
  if (pick < 0.3) {
    random_predicate(random, job, archive);
  } else if (pick < 0.5) {
    middle_value_term(job, archive);
  }
}

// fuzzed payloads and read errors in some blocks, the faults handed to the model
mcs::Faults four_block_faults(Bench& bench, mcs::Archive& archive, bool& fuzzed) {
  mcs::Faults faults;
  Random& random = bench.random;
  fuzzed = random.chance(0.5);
  if (fuzzed) mcs::fuzz_archive(archive, 0.1, random.chance(0.6), random.next());
  if (random.chance(0.6)) {
    unsigned errors = unsigned(random.range(1, 4));
    for (unsigned e = 0; e < errors; ++e) {
      uint32_t block = uint32_t(random.below(archive.headers.size()));
      uint64_t beat = (block_payload_addr(archive, block) +
                       random.below(archive.headers[block].payload_length)) & ~uint64_t(31);
      faults.bad_beats.insert(beat);
      bench.axi.options.read_errors.insert(beat);
    }
  }
  return faults;
}

// the longest read of a long block, from its AR handshake to each of its beats
struct LongBlock {
  uint16_t job_id = 0;
  uint32_t block = 0;
  uint64_t first = 0;
  std::vector<uint64_t> issued;
  uint64_t longest_read = 0;
};

void track_long_blocks(Bench& bench, std::vector<LongBlock>& tracked) {
  bench.axi.on_read = [&tracked](uint64_t addr, unsigned beats, uint64_t cycle) {
    for (LongBlock& block : tracked) {
      for (unsigned beat = 0; beat < beats; ++beat) {
        uint64_t index = (addr - block.first) / 32 + beat;
        if (addr >= block.first && index < block.issued.size()) block.issued[index] = cycle;
      }
    }
  };
  bench.axi.on_read_beat = [&tracked](uint64_t addr, uint64_t cycle) {
    for (LongBlock& block : tracked) {
      uint64_t index = (addr - block.first) / 32;
      if (addr < block.first || index >= block.issued.size()) continue;
      block.longest_read = std::max(block.longest_read, cycle - block.issued[index]);
    }
  };
}

enum class Round { Jobs, Abort, Reset };

const char* round_name(Round round) {
  switch (round) {
    case Round::Jobs: return "jobs";
    case Round::Abort: return "host abort";
    default: return "reset";
  }
}

}  // namespace

TB_TEST(random_four_blocks) {
  Layout layout;
  auto host = std::make_unique<Host>(bench, layout);
  start(bench, *host);
  bench.set_watchdog(100000);
  LaneMeter lanes;
  lanes.attach(bench);
  std::vector<LongBlock> tracked;
  track_long_blocks(bench, tracked);
  Random& random = bench.random;
  Checks& checks = bench.checks;

  // jobs, a host abort and a reset in random order, then jobs again after all of them
  std::vector<Round> rounds = {Round::Jobs, Round::Jobs, Round::Abort, Round::Reset};
  for (size_t i = rounds.size() - 1; i > 0; --i) std::swap(rounds[i], rounds[random.below(i + 1)]);
  rounds.push_back(Round::Jobs);

  uint16_t job_id = 0x7400;
  unsigned resets = 0;
  unsigned flagged = 0;
  for (Round round : rounds) {
    // slow memory, backpressure on every channel and slow write responses
    random_traffic(bench, 0.1 + random.below(40) / 100.0);
    bench.axi.options.read_latency = uint32_t(random.range(300, 900));
    bench.axi.options.w_ready = 0.3 + random.below(50) / 100.0;
    bench.axi.options.write_latency_max = uint32_t(random.range(40, 200));
    bench.axi.options.read_errors.clear();
    uint64_t full_before = lanes.any_full;
    uint64_t cycle_before = bench.cycle();

    std::printf("%s round: read latency %u, pressure %.2f, w_ready %.2f, write latency up to %u\n",
                round_name(round), bench.axi.options.read_latency, 1.0 - bench.axi.options.r_valid,
                bench.axi.options.w_ready, bench.axi.options.write_latency_max);
    tracked.clear();
    unsigned jobs = round == Round::Jobs ? unsigned(random.range(1, 2)) : 1;
    std::vector<size_t> submitted;
    for (unsigned i = 0; i < jobs; ++i) {
      unsigned long_blocks = 0;
      mcs::Archive archive = four_block_archive(random, 0x1000000 * (1 + i), 2 - i, long_blocks);
      bool fuzzed = false;
      mcs::Faults faults = four_block_faults(bench, archive, fuzzed);
      archive.store(bench.memory);
      mcs::Job job = job_for(archive, job_id++);
      // no pruning under the abort and the reset, so their wait for full lanes is not in vain
      if (round == Round::Jobs) four_block_predicate(random, job, archive);
      job.abort_on_error = round == Round::Jobs && random.chance(0.25);
      random_buckets(random, job, archive);
      prepare_area(*host, job);
      std::printf("%s round, job %u: %zu %s blocks, %u long, %s, %zu read errors, %s policy, "
                  "%u buckets\n",
                  round_name(round), job.job_id, archive.headers.size(),
                  archive.value_int ? "integer" : "binary32", long_blocks,
                  fuzzed ? "fuzzed" : "not fuzzed", faults.bad_beats.size(),
                  job.abort_on_error ? "abort" : "skip", job.bucket_count);
      host->submit(job, faults, false);
      submitted.push_back(host->runs.size() - 1);
      for (uint32_t k = 0; k < archive.headers.size(); ++k) {
        const mcs::Header& header = archive.headers[k];
        if (header.payload_length < kLongPayloadBytes) continue;
        LongBlock block;
        block.job_id = job.job_id;
        block.block = k;
        block.first = block_payload_addr(archive, k) & ~uint64_t(31);
        uint64_t end = block_payload_addr(archive, k) + header.payload_length;
        block.issued.assign((end - block.first + 31) / 32, 0);
        tracked.push_back(block);
      }
    }
    bench.write(reg::kIrqStatus, reg::kIrqCompletion | reg::kIrqFatal | reg::kIrqQlogDrop);
    host->ring_doorbell();

    // every lane full, or the completion interrupt of a job that never filled them
    uint32_t every = MCS_TB_LANES >= 32 ? ~0u : (1u << MCS_TB_LANES) - 1;
    auto wait_full = [&](JobRun& run) {
      try {
        bench.wait([&] { return (bench.lanes_full() & every) == every || bench.irq(); }, 1000000,
                   "every lane full");
      } catch (const Abandon&) {
        host->dump(run);
        throw;
      }
      return checks.check(!bench.irq(), format("job %u ended before every lane was full",
                                               run.job.job_id));
    };
    if (round == Round::Jobs) {
      host->wait_all(4000000);
      for (size_t index : submitted) {
        JobRun& run = host->runs[index];
        std::printf("%s\n", describe(run.completion).c_str());
        check_run(*host, run);
        for (uint8_t status : run.expected.status) flagged += mcs::status_flags(status) ? 1 : 0;
      }
    } else if (round == Round::Abort) {
      // the abort lands while every lane holds four blocks behind a long one
      JobRun& run = host->runs[submitted.front()];
      bool aborting = wait_full(run);
      if (aborting) {
        bench.tick(uint32_t(random.range(0, 300)));
        bench.write(reg::kAbort, kAbortRequest | run.sq_index);
      }
      host->wait_done(run, 4000000);
      std::printf("%s\n", describe(run.completion).c_str());
      if (!aborting) {
        check_run(*host, run);
      } else {
        checks.equal(run.completion.code, mcs::kJobAborted, "completion code after the host abort");
        check_abort_anywhere(bench, *host, run, mcs::kJobAborted);
      }
    } else {
      // reset once every lane is full and reads and writes are in flight, then a fresh host
      JobRun& run = host->runs[submitted.front()];
      if (wait_full(run)) bench.tick(uint32_t(random.range(0, 1500)));
      for (unsigned wait = 0; wait < 20000 && !bench.irq(); ++wait) {
        if (bench.axi.reads_outstanding() && bench.axi.writes_outstanding()) break;
        bench.tick();
      }
      std::printf("reset at cycle %llu with %u reads and %u writes outstanding\n",
                  (unsigned long long)bench.cycle(), bench.axi.reads_outstanding(),
                  bench.axi.writes_outstanding());
      bench.assert_reset();
      bench.tick(uint32_t(random.range(1, 12)));
      bench.release_reset();
      bench.tick(2);
      bench.writes.clear();
      bench.writes.clear_status_counts();
      ++resets;
      // the old host goes first, since its destructor clears the bus meter the new one sets
      host.reset();
      layout.job_area = 0x40000000 + 0x1000000 * uint64_t(resets);
      host = std::make_unique<Host>(bench, layout);
      host->configure();
    }
    for (const LongBlock& block : tracked) {
      uint8_t status = 0;
      for (const JobRun& run : host->runs) {
        if (run.job.job_id == block.job_id && run.done) {
          status = bench.memory.read_u8(run.job.status_addr + block.block);
        }
      }
      std::printf("job %u long block %u: %zu beats, longest read %llu cycles, %s\n",
                  block.job_id, block.block, block.issued.size(),
                  (unsigned long long)block.longest_read,
                  status ? mcs::status_name(status) : "no status");
    }
    std::printf("%s round: %llu cycles, some lane full in %llu of them\n", round_name(round),
                (unsigned long long)(bench.cycle() - cycle_before),
                (unsigned long long)(lanes.any_full - full_before));
  }
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  bench.axi.on_read_beat = nullptr;
  bench.axi.options.read_errors.clear();
  lanes.print("four blocks");

  // the test holds four blocks per lane often and on every lane, or it does not test its claim
  for (int lane = 0; lane < MCS_TB_LANES; ++lane) {
    checks.check(lanes.full[lane] > 0, format("lane %d never held four blocks", lane));
  }
  checks.check(lanes.any_full * 10 >= lanes.cycles,
               format("some lane full in %llu of %llu cycles, under a tenth",
                      (unsigned long long)lanes.any_full, (unsigned long long)lanes.cycles));
  checks.check(flagged > 0, "the jobs hold flagged blocks");
}
