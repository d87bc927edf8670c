#include <algorithm>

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

  // directory, candidate-header and payload bytes fetched
  uint64_t cycles = irq_cycle - doorbell->accept_cycle;
  uint64_t fetched = meter.bytes + meter.header_bytes;
  double bytes_per_cycle = double(fetched) / double(cycles);
  double rate = bytes_per_cycle * kClockGhz;
  std::printf("throughput: %llu payload bytes of %llu and %llu header bytes in %llu cycles, "
              "%.3f bytes per cycle, %.2f GB/s at 360 MHz\n",
              (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              (unsigned long long)meter.header_bytes, (unsigned long long)cycles,
              bytes_per_cycle, rate);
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
