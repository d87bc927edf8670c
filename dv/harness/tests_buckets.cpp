#include <algorithm>

#include "cover.h"
#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::Segment;

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr uint64_t kTimeMax = ~uint64_t(0);
constexpr double kClockGhz = 0.36;

// literal group of the given patterns, as deltas from the running value
Segment values(const std::vector<uint32_t>& patterns, uint32_t& current) {
  std::vector<int32_t> deltas;
  for (uint32_t pattern : patterns) {
    deltas.push_back(int32_t(pattern - current));
    current = pattern;
  }
  return mcs::literal_segment(deltas);
}

// value patterns that alternate between two values
std::vector<uint32_t> alternating(uint32_t count, uint32_t even, uint32_t odd) {
  std::vector<uint32_t> out;
  for (uint32_t i = 0; i < count; ++i) out.push_back(i % 2 ? odd : even);
  return out;
}

void set_buckets(mcs::Job& job, uint32_t count, uint64_t origin, uint64_t width) {
  job.bucket_count = uint16_t(count);
  job.bucket_origin = origin;
  job.bucket_width = width;
}

// first sample time and end of the last sample of an archive built from segments
void archive_span(const mcs::Archive& archive, uint64_t& first, uint64_t& end) {
  first = archive.headers.front().base_time;
  const mcs::Header& last = archive.headers.back();
  std::vector<mcs::DecodedSample> samples =
      mcs::expand_segments(archive.segments.back(), last.base_time, last.quality_low);
  end = samples.empty() ? last.base_time + 1 : samples.back().time + samples.back().step;
}

// buckets spread evenly over the archive's time span
void spread_buckets(mcs::Job& job, const mcs::Archive& archive, uint32_t count) {
  uint64_t first = 0;
  uint64_t end = 0;
  archive_span(archive, first, end);
  set_buckets(job, count, first, std::max<uint64_t>(1, (end - first + count - 1) / count));
}

unsigned filled_buckets(const mcs::Expected& expected) {
  unsigned filled = 0;
  for (const mcs::Bucket& bucket : expected.buckets) filled += bucket.count != 0;
  return filled;
}

// one job with its aggregate area in a filled slot, compared with the model
JobRun& run_buckets(Host& host, mcs::Job job, const mcs::Faults& faults = mcs::Faults()) {
  prepare_area(host, job);
  JobRun& run = host.submit(job, faults);
  host.wait_done(run);
  std::printf("%s, buckets %u from %llu width %llu, %u filled in the model\n",
              describe(run.completion).c_str(), job.bucket_count,
              (unsigned long long)job.bucket_origin, (unsigned long long)job.bucket_width,
              filled_buckets(run.expected));
  check_run(host, run);
  if (filled_buckets(run.expected)) cover("bucket_filled");
  return run;
}

}  // namespace

TB_TEST(bucket_edge_run) {
  Host host(bench);
  start(bench, host);

  // steps 7 and 13 against a width of 10, and a block that starts inside a bucket
  std::vector<BlockPlan> plans(3);
  uint32_t current = 0;
  plans[0].base_time = 1000;
  plans[0].segments = {mcs::step_segment(7), mcs::run_segment(5, 40), mcs::step_segment(13),
                       values({1, 9, 3, 7, 2, 8, 4, 6, 5, 5}, current), mcs::run_segment(-3, 25),
                       mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  current = 0;
  plans[1].segments = {mcs::step_segment(17), values({4, 4, 11, 0, 6}, current),
                       mcs::run_segment(2, 30), mcs::end_segment()};
  plans[2].base_time = block_end(plans[1]) + 3;
  plans[2].segments = {mcs::step_segment(3), mcs::run_segment(1, 100), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x3001);
  set_buckets(job, 256, 1003, 10);
  JobRun& run = run_buckets(host, job);
  bench.checks.check(filled_buckets(run.expected) > 100, "samples fill many buckets (test construction)");

  // a value term and a time term that cut runs inside buckets
  mcs::Job cut = job_for(archive, 0x3002);
  set_buckets(cut, 256, 1003, 10);
  add_term(cut, mcs::kTermValue, 2, 8);
  add_term(cut, mcs::kTermTime, 1100, 1500, 1);
  run_buckets(host, cut);
}

TB_TEST(bucket_span_all) {
  Host host(bench);
  start(bench, host);

  // 4,096 samples at step 3 fill all 1,024 buckets of width 12, then step 5 against width 13
  std::vector<BlockPlan> plans(2);
  uint32_t current = 0;
  plans[0].base_time = 50000;
  std::vector<uint32_t> ramp;
  for (uint32_t i = 0; i < 4096; ++i) ramp.push_back(i * 7 % 1000);
  plans[0].segments = {mcs::step_segment(3), values(ramp, current), mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  plans[1].segments = {mcs::step_segment(5), mcs::run_segment(3, 4000), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job exact = job_for(archive, 0x3011);
  set_buckets(exact, 1024, 50000, 12);
  JobRun& run = run_buckets(host, exact);
  bench.checks.equal(filled_buckets(run.expected), 1024, "every bucket filled (test construction)");

  mcs::Job across = job_for(archive, 0x3012);
  set_buckets(across, 1024, 50001, 31);
  JobRun& second = run_buckets(host, across);
  bench.checks.equal(filled_buckets(second.expected), 1024, "every bucket filled (test construction)");

  // one run segment alone covers all 1,024 buckets of width 19
  mcs::Job single = job_for(archive, 0x3013);
  set_buckets(single, 1024, plans[1].base_time + 2, 19);
  JobRun& third = run_buckets(host, single);
  bench.checks.equal(filled_buckets(third.expected), 1024, "every bucket filled (test construction)");
  bench.checks.check(plans[1].base_time + 2 + 1024 * 19 < block_end(plans[1]),
                     "the run passes the last bucket (test construction)");
}

TB_TEST(bucket_outside) {
  Host host(bench);
  start(bench, host);

  // buckets cover [10000, 11599]: samples at origin - 1, origin, the last ns and one past it
  std::vector<BlockPlan> plans(4);
  plans[0].base_time = 2000;
  plans[0].segments = {mcs::step_segment(100), mcs::run_segment(4, 70), mcs::end_segment()};
  plans[1].base_time = 9999;
  plans[1].segments = {mcs::run_segment(6, 2),     mcs::step_segment(1598), mcs::run_segment(1, 1),
                       mcs::step_segment(1),       mcs::run_segment(1, 2),  mcs::end_segment()};
  plans[2].base_time = block_end(plans[1]);
  plans[2].segments = {mcs::step_segment(50), mcs::run_segment(9, 40), mcs::end_segment()};
  plans[3].base_time = 9000;  // ORDER: a block that steps back before the origin
  plans[3].segments = {mcs::run_segment(2, 10), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x3021);
  set_buckets(job, 16, 10000, 100);
  JobRun& run = run_buckets(host, job);
  uint64_t in_buckets = 0;
  for (const mcs::Bucket& bucket : run.expected.buckets) in_buckets += bucket.count;
  bench.checks.check(in_buckets > 0 && run.expected.aggregates.count > in_buckets + 40,
                     "samples inside and outside the buckets (test construction)");

  // the same with the buckets placed wholly before and wholly after the samples
  mcs::Job before = job_for(archive, 0x3022);
  set_buckets(before, 8, 0, 250);
  run_buckets(host, before);
  mcs::Job after = job_for(archive, 0x3023);
  set_buckets(after, 8, 20000, 1000);
  run_buckets(host, after);
}

TB_TEST(bucket_order_step_back) {
  Host host(bench);
  start(bench, host);

  // block 1 has a CRC-valid base below block 0, so it is flagged ORDER and block 2 steps back
  // in time; block 3 streams from bucket 5 into bucket 10, which block 0 filled, and fails its CRC
  std::vector<BlockPlan> plans(5);
  uint32_t current = 0;
  plans[0].base_time = 10000;
  plans[0].segments = {mcs::step_segment(10), mcs::run_segment(7, 50), mcs::end_segment()};
  plans[1].base_time = 100;
  plans[1].segments = {mcs::run_segment(8, 5), mcs::end_segment()};
  plans[2].base_time = 200;
  plans[2].segments = {mcs::step_segment(100), mcs::run_segment(3, 20), mcs::end_segment()};
  std::vector<uint32_t> climbing;
  for (uint32_t i = 1; i <= 56; ++i) climbing.push_back(i);
  plans[3].base_time = 5000;
  plans[3].segments = {mcs::step_segment(100), values(climbing, current), mcs::end_segment()};
  plans[4].base_time = 10700;
  plans[4].segments = {mcs::step_segment(10), mcs::run_segment(1, 20), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);
  archive.headers[3].block_crc ^= 1;
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x3031);
  set_buckets(job, 16, 0, 1000);
  JobRun& run = run_buckets(host, job);
  const std::vector<uint8_t> want = {mcs::kStatusOk, mcs::kStatusOrder, mcs::kStatusOk,
                                     mcs::kStatusCrcMismatch, mcs::kStatusOk};
  for (uint32_t k = 0; k < 5; ++k) {
    bench.checks.equal(run.expected.status[k], want[k],
                       format("model status of block %u (test construction)", k));
  }

  // the same order with a value term, so block 3 streams only part of its samples
  mcs::Job cut = job_for(archive, 0x3032);
  set_buckets(cut, 16, 0, 1000);
  add_term(cut, mcs::kTermValue, 1, 50);
  run_buckets(host, cut);

  // two steps above 2^63 in one bucket, one from each side of an ORDER block: the time in
  // range wraps to 5 modulo 2^64
  std::vector<BlockPlan> wrap(3);
  wrap[0].base_time = 10;
  wrap[0].segments = {mcs::step_segment(uint64_t(1) << 63), mcs::run_segment(1, 1), mcs::end_segment()};
  wrap[1].base_time = 5;
  wrap[1].segments = {mcs::run_segment(1, 1), mcs::end_segment()};
  wrap[2].base_time = 6;
  wrap[2].segments = {mcs::step_segment((uint64_t(1) << 63) + 5), mcs::run_segment(2, 1),
                      mcs::end_segment()};
  mcs::Archive wrapped = build_archive(wrap, true, 0x800000);
  store_raw(bench, wrapped);
  mcs::Job sum = job_for(wrapped, 0x3033);
  set_buckets(sum, 4, 0, 1000);
  JobRun& sum_run = run_buckets(host, sum);
  bench.checks.equal(sum_run.expected.buckets[0].time_in_range, 5,
                     "model bucket time wraps (test construction)");
}

TB_TEST(bucket_flagged_head) {
  Host host(bench);
  start(bench, host);

  // block 1 spans buckets 1 to 3 between two committed blocks; it fails its CRC, then its count
  std::vector<BlockPlan> plans(3);
  uint32_t current = 0;
  plans[0].base_time = 0;
  plans[0].segments = {mcs::step_segment(10), values(alternating(150, 5, 6), current),
                       mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  current = 0;
  plans[1].segments = {mcs::step_segment(10), values(alternating(250, 1, 9), current),
                       mcs::end_segment()};
  plans[2].base_time = block_end(plans[1]);
  plans[2].segments = {mcs::step_segment(10), mcs::run_segment(4, 150), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);

  for (unsigned variant = 0; variant < 2; ++variant) {
    mcs::Archive damaged = archive;
    if (variant == 0) {
      damaged.headers[1].block_crc ^= 1;
    } else {
      damaged.headers[1].sample_count += 1;
      reseal(damaged, 1);
    }
    store_raw(bench, damaged);
    mcs::Job job = job_for(damaged, uint16_t(0x3041 + variant));
    set_buckets(job, 6, 0, 1000);
    JobRun& run = run_buckets(host, job);
    bench.checks.equal(run.expected.status[1],
                       variant == 0 ? mcs::kStatusCrcMismatch : mcs::kStatusSampleCount,
                       "model status of block 1 (test construction)");

    mcs::Job odd = job_for(damaged, uint16_t(0x3043 + variant));
    set_buckets(odd, 6, 0, 1000);
    add_term(odd, mcs::kTermValue, 5, 9);
    run_buckets(host, odd);
  }
}

TB_TEST(bucket_stale_jobs) {
  Host host(bench);
  start(bench, host);

  // job A fills 1,024 buckets of a generated archive
  mcs::ArchiveSpec spec;
  spec.blocks = 24;
  spec.mean_payload_bytes = 1024;
  spec.step_change_probability = 0.0;
  mcs::Archive wide = store_archive(bench, spec, bench.random.next());
  mcs::Job first = job_for(wide, 0x3051);
  spread_buckets(first, wide, 1024);
  JobRun& run_a = run_buckets(host, first);
  bench.checks.check(filled_buckets(run_a.expected) > 500, "job A fills most buckets (test construction)");

  // job B: fewer buckets at another origin, a pruned block between committed buckets, and a
  // step that jumps several buckets at once
  std::vector<BlockPlan> plans(4);
  plans[0].base_time = 700000;
  plans[0].segments = {mcs::step_segment(250), mcs::run_segment(1, 40), mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  plans[1].segments = {mcs::step_segment(250), mcs::run_segment(90, 40), mcs::end_segment()};
  plans[2].base_time = block_end(plans[1]);
  plans[2].segments = {mcs::step_segment(1003), mcs::run_segment(2, 30), mcs::end_segment()};
  plans[3].base_time = block_end(plans[2]);
  plans[3].segments = {mcs::step_segment(250), mcs::run_segment(3, 40), mcs::end_segment()};
  mcs::Archive narrow = build_archive(plans, true, 0x800000);
  store_raw(bench, narrow);
  mcs::Job second = job_for(narrow, 0x3052);
  set_buckets(second, 100, 700000, 200);
  add_term(second, mcs::kTermValue, 0, 50);
  JobRun& run_b = run_buckets(host, second);
  bench.checks.equal(run_b.expected.status[1], mcs::kStatusPruned, "block 1 pruned (test construction)");

  // job B again into job A's area: entries past B's count keep A's bytes
  std::vector<uint8_t> area_a(kAreaSlotBytes);
  bench.memory.read(run_a.job.aggregate_addr, area_a.size(), area_a.data());
  mcs::Job shared = second;
  shared.job_id = 0x3053;
  shared.aggregate_addr = run_a.job.aggregate_addr;
  JobRun& run_shared = host.submit(shared);
  host.wait_done(run_shared);
  mcs::Expected without_area = run_shared.expected;
  without_area.aggregates_written = false;
  host.check(run_shared, without_area);
  check_aggregate_area(bench.checks, bench.memory, shared, run_shared.expected, "job 0x3053");
  uint64_t used = mcs::kAggregateBytes + uint64_t(shared.bucket_count) * mcs::kBucketBytes;
  std::vector<uint8_t> after(kAreaSlotBytes);
  bench.memory.read(shared.aggregate_addr, after.size(), after.data());
  bench.checks.check(std::equal(after.begin() + used, after.end(), area_a.begin() + used),
                     "entries past the bucket count keep the earlier job's bytes");

  // A once more, then a job without buckets and one with all buckets past the archive
  mcs::Job again = first;
  again.job_id = 0x3054;
  run_buckets(host, again);
  mcs::Job none = job_for(wide, 0x3055);
  run_buckets(host, none);
  mcs::Job empty = job_for(wide, 0x3056);
  set_buckets(empty, 1024, kTimeMax - 5000000, 4000);
  JobRun& run_empty = run_buckets(host, empty);
  bench.checks.equal(filled_buckets(run_empty.expected), 0, "no sample in any bucket (test construction)");
}

TB_TEST(bucket_counts) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 800;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  const uint32_t counts[] = {0, 1, 1024, 1, 1023};
  for (unsigned pass = 0; pass < 5; ++pass) {
    mcs::Job job = job_for(archive, uint16_t(0x3061 + pass));
    middle_value_term(job, archive);
    if (counts[pass]) spread_buckets(job, archive, counts[pass]);
    // the second single bucket covers only the middle third of the archive
    if (pass == 3) {
      uint64_t first = 0;
      uint64_t end = 0;
      archive_span(archive, first, end);
      set_buckets(job, 1, first + (end - first) / 3, (end - first) / 3);
    }
    run_buckets(host, job);
  }
}

TB_TEST(bucket_width_one) {
  Host host(bench);
  start(bench, host);

  std::vector<BlockPlan> plans(3);
  uint32_t current = 0;
  plans[0].base_time = 123456;
  plans[0].segments = {values(alternating(300, 10, 20), current), mcs::step_segment(2),
                       mcs::run_segment(1, 200), mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  plans[1].segments = {mcs::step_segment(3), mcs::run_segment(-4, 200), mcs::end_segment()};
  plans[2].base_time = block_end(plans[1]) + 1;
  plans[2].segments = {mcs::run_segment(9, 300), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  uint16_t job_id = 0x3071;
  for (uint64_t origin : {uint64_t(123456 - 10), uint64_t(123456 + 600), block_end(plans[1]) - 500}) {
    mcs::Job job = job_for(archive, job_id++);
    set_buckets(job, 1024, origin, 1);
    add_term(job, mcs::kTermValue, 0, 15, 0, true);
    run_buckets(host, job);
  }
}

TB_TEST(bucket_width_huge) {
  Host host(bench);
  start(bench, host);

  // samples from 2^64 - 1,000,000 up to 2^64 - 2, the last ending exactly at 2^64 - 1
  const uint64_t base = kTimeMax - 999999;
  std::vector<BlockPlan> plans(2);
  plans[0].base_time = base;
  plans[0].segments = {mcs::step_segment(1000), mcs::run_segment(3, 600), mcs::end_segment()};
  plans[1].base_time = block_end(plans[0]);
  plans[1].segments = {mcs::step_segment(999), mcs::run_segment(4, 400),
                       mcs::step_segment(1), mcs::run_segment(1, 399), mcs::end_segment()};
  uint64_t end = block_end(plans[1]);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);
  std::printf("samples from 0x%llx, last step ends at 0x%llx\n", (unsigned long long)base,
              (unsigned long long)end);

  struct Setting {
    uint32_t count;
    uint64_t origin, width;
  };
  const Setting settings[] = {
      {8, kTimeMax - 2500000, 1000000},           // bucket 2 ends at 2^64 - 1, 3 to 7 are empty
      {2, 0, kTimeMax},                          // bucket 0 ends at 2^64 - 2, bucket 1 is one ns
      {1024, uint64_t(1) << 63, uint64_t(1) << 63},  // bucket 0 ends exactly at 2^64 - 1
      {1024, kTimeMax - 700000, kTimeMax},       // the first bucket is clipped
      {1024, kTimeMax - 2500000, uint64_t(1) << 62},
      {1024, kTimeMax - 3000000, 3000},          // the last edge passes 2^64 inside the samples
      {1024, base + 1, 999},
  };
  uint16_t job_id = 0x3081;
  for (const Setting& setting : settings) {
    mcs::Job job = job_for(archive, job_id++);
    set_buckets(job, setting.count, setting.origin, setting.width);
    JobRun& run = run_buckets(host, job);
    bench.checks.check(filled_buckets(run.expected) > 0, "samples in buckets (test construction)");
  }
}

TB_TEST(bucket_abort_host) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 30;
  spec.mean_payload_bytes = 1024;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  // aborts once the first block, half the blocks and all but two are OK
  uint16_t job_id = 0x3091;
  bool removed = false;
  for (unsigned part = 0; part < 3; ++part) {
    mcs::Job job = job_for(archive, job_id++);
    middle_value_term(job, archive);
    spread_buckets(job, archive, 1024);
    prepare_area(host, job);
    JobRun& run = host.submit(job);
    uint32_t ok = run.expected.blocks_ok;
    uint32_t depth = part == 0 ? 1 : part == 1 ? ok / 2 : ok - 2;
    bench.checks.check(ok >= 6, "six blocks or more end OK (test construction)");
    auto committed = [&] {
      uint32_t ok = 0;
      for (uint32_t k = 0; k < job.block_count; ++k) {
        ok += bench.memory.read_u8(run.job.status_addr + k) == mcs::kStatusOk;
      }
      return ok;
    };
    bench.wait([&] { return committed() >= depth; }, 200000, "blocks OK");
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run);
    uint32_t from = first_aborted(bench, run);
    std::printf("abort after %u blocks OK: %s, committed below block %u\n", depth,
                describe(run.completion).c_str(), from);
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after abort");
    mcs::Expected expected =
        mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, from);
    expected.completion_code = mcs::kJobAborted;
    check_run(host, run, expected, true);
    bench.checks.check(from < job.block_count, "the abort lands inside the job (test construction)");
    removed = removed || filled_buckets(expected) < filled_buckets(run.expected);
  }
  bench.checks.check(removed, "an abort removes filled buckets (test construction)");

  mcs::Job after = job_for(archive, job_id++);
  spread_buckets(after, archive, 1024);
  run_buckets(host, after);
}

TB_TEST(bucket_abort_policy) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 20;
  spec.mean_payload_bytes = 800;
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
  archive.headers[9].block_crc ^= 1;
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x30a1);
  job.abort_on_error = true;
  spread_buckets(job, archive, 1024);
  JobRun& run = run_buckets(host, job);
  bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted, "model code (test construction)");

  // a flag found in the directory pass, with buckets only over the aborted blocks
  mcs::Archive late = mcs::make_archive(spec, bench.random.next());
  late.window_base = late.directory_addr = 0x800000;
  late.repack();
  late.headers[12].magic = 0;
  store_raw(bench, late);
  mcs::Job strict = job_for(late, 0x30a2);
  strict.abort_on_error = true;
  middle_value_term(strict, late);
  spread_buckets(strict, late, 700);
  run_buckets(host, strict);
  mcs::Job skip = strict;
  skip.job_id = 0x30a3;
  skip.abort_on_error = false;
  run_buckets(host, skip);
}

TB_TEST(bucket_write_error) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 600;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  // error on the fourth result record, which cuts the job short
  mcs::Job cut = job_for(archive, 0x30b1);
  middle_value_term(cut, archive);
  spread_buckets(cut, archive, 1024);
  prepare_area(host, cut);
  uint32_t tail = host.result_tail_predicted & 0xffffff;
  uint64_t record = host.layout.result_base + uint64_t((tail + 3) % host.layout.result_size) * 32;
  bench.axi.options.write_errors.insert(record & ~uint64_t(31));
  JobRun& run = host.submit(cut);
  bench.checks.check(run.expected.intervals.size() >= 4, "the job writes four records (test construction)");
  host.wait_done(run);
  bench.axi.options.write_errors.clear();
  std::printf("%s\n", describe(run.completion).c_str());
  bench.checks.equal(run.completion.code, mcs::kJobWriteError, "code after a record write error");
  uint32_t from = first_aborted(bench, run);
  mcs::Expected expected = mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, from);
  for (uint32_t k = 0; k < cut.block_count; ++k) {
    bench.checks.equal(bench.memory.read_u8(run.job.status_addr + k), expected.status[k],
                       format("block %u status after the write error", k));
  }
  check_aggregate_area(bench.checks, bench.memory, run.job, expected, "job 0x30b1", kAreaFill);
  host.result_tail_predicted = bench.read(reg::kRrTail);

  // error on one bucket entry, written after every block has its status
  mcs::Job area = job_for(archive, 0x30b2);
  spread_buckets(area, archive, 512);
  prepare_area(host, area);
  bench.axi.options.write_errors.insert(area.aggregate_addr + mcs::kAggregateBytes + 200 * 32);
  JobRun& area_run = host.submit(area);
  host.wait_done(area_run);
  bench.axi.options.write_errors.clear();
  std::printf("%s\n", describe(area_run.completion).c_str());
  mcs::Expected area_expected = area_run.expected;
  area_expected.completion_code = mcs::kJobWriteError;
  check_run(host, area_run, area_expected);

  mcs::Job after = job_for(archive, 0x30b3);
  spread_buckets(after, archive, 1024);
  run_buckets(host, after);
}

TB_TEST(bucket_float_specials) {
  Host host(bench);
  start(bench, host);

  // ties of both zeros, NaNs of both signs and infinities, a few samples per bucket
  std::vector<BlockPlan> plans(2);
  uint32_t current = 0;
  plans[0].base_time = 1000;
  plans[0].segments = {
      mcs::step_segment(5),
      values({kNegativeZero, 0, kQuietNan, kNegativeInfinity, kPositiveInfinity, 0, kNegativeZero,
              kNegativeNan, float_bits(1.5f), kQuietNan, kNegativeNan, float_bits(-2.0f), 0,
              kPositiveInfinity, kNegativeInfinity, kNegativeZero},
             current),
      mcs::run_segment(int32_t(kQuietNan - current), 7), mcs::end_segment()};
  current = 0;
  plans[1].base_time = block_end(plans[0]);
  plans[1].segments = {mcs::step_segment(5),
                       values({0, kNegativeZero, float_bits(3.0f), kNegativeInfinity}, current),
                       mcs::run_segment(int32_t(kNegativeZero - current), 5), mcs::end_segment()};
  mcs::Archive archive = build_archive(plans, false);
  store_raw(bench, archive);

  uint16_t job_id = 0x30c1;
  for (bool nan_ordered : {false, true}) {
    mcs::Job all = job_for(archive, job_id++);
    all.nan_ordered = nan_ordered;
    set_buckets(all, 12, 1000, 15);
    run_buckets(host, all);

    mcs::Job ranged = job_for(archive, job_id++);
    ranged.nan_ordered = nan_ordered;
    set_buckets(ranged, 12, 1000, 15);
    add_term(ranged, mcs::kTermValue, kNegativeNan, kQuietNan);
    run_buckets(host, ranged);

    mcs::Job finite = job_for(archive, job_id++);
    finite.nan_ordered = nan_ordered;
    set_buckets(finite, 12, 1002, 10);
    add_term(finite, mcs::kTermValue, kNegativeInfinity, kPositiveInfinity, 0, true);
    run_buckets(host, finite);
  }

  // zeros of both signs from different blocks tie in one bucket, the earlier one stays
  std::vector<BlockPlan> zeros(4);
  current = 0;
  zeros[0].base_time = 5000;
  zeros[0].segments = {mcs::step_segment(5), values({float_bits(1.0f), kNegativeZero}, current),
                       mcs::end_segment()};
  for (size_t k = 1; k < zeros.size(); ++k) {
    current = 0;
    zeros[k].segments = {values({k == 3 ? kNegativeZero : 0u}, current), mcs::end_segment()};
  }
  zeros[1].base_time = 5010;
  zeros[2].base_time = 5020;
  zeros[3].base_time = 5024;
  mcs::Archive signed_zeros = build_archive(zeros, false, 0x400000);
  store_raw(bench, signed_zeros);
  mcs::Job tie = job_for(signed_zeros, job_id++);
  set_buckets(tie, 2, 5005, 10);
  run_buckets(host, tie);
  mcs::Job zero_term = job_for(signed_zeros, job_id++);
  set_buckets(zero_term, 2, 5005, 10);
  add_term(zero_term, mcs::kTermValue, 0, kNegativeZero);
  run_buckets(host, zero_term);

  // a generated binary32 archive with many specials
  mcs::ArchiveSpec spec;
  spec.blocks = 10;
  spec.mean_payload_bytes = 600;
  spec.special_value_probability = 0.3;
  spec.window_base = spec.directory_addr = 0x800000;
  mcs::Archive random = store_archive(bench, spec, bench.random.next());
  for (bool nan_ordered : {false, true}) {
    mcs::Job job = job_for(random, job_id++);
    job.nan_ordered = nan_ordered;
    middle_value_term(job, random);
    spread_buckets(job, random, 1024);
    run_buckets(host, job);
  }
}

TB_TEST(bucket_no_deadlock) {
  Host host(bench);
  start(bench, host);
  bench.set_watchdog(40000);

  // the head block alternates match and miss over 1,024 buckets of eight samples; the blocks
  // after it hold 500 intervals each, more than a lane's result queue
  std::vector<BlockPlan> plans(17);
  uint32_t current = 0;
  plans[0].base_time = 1000000;
  plans[0].segments = {values(alternating(8192, 1, 0), current), mcs::end_segment()};
  for (size_t k = 1; k < plans.size(); ++k) {
    current = 0;
    plans[k].base_time = block_end(plans[k - 1]);
    plans[k].segments = {values(alternating(1000, 1, 0), current), mcs::end_segment()};
  }
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x30d1);
  add_term(job, mcs::kTermValue, 1, 1);
  set_buckets(job, 1024, 1000000, 8);
  prepare_area(host, job);
  JobRun& run = host.submit(job);
  uint64_t start_cycle = bench.cycle();
  // about 12,000 records and the bucket array take near 16,000 cycles; a stall ends the test
  host.wait_done(run, 300000);
  std::printf("%s in %llu cycles\n", describe(run.completion).c_str(),
              (unsigned long long)(bench.cycle() - start_cycle));
  check_run(host, run);
  bench.checks.equal(filled_buckets(run.expected), 1024, "the head block fills every bucket (test construction)");
}

TB_TEST(bucket_abort_streaming) {
  Host host(bench);
  start(bench, host);
  bench.set_watchdog(40000);

  // the archive of bucket_no_deadlock: the head block streams 4,096 records among its bucket
  // partials, and the blocks behind it 500 each
  std::vector<BlockPlan> plans(9);
  uint32_t current = 0;
  plans[0].base_time = 1000000;
  plans[0].segments = {values(alternating(8192, 1, 0), current), mcs::end_segment()};
  for (size_t k = 1; k < plans.size(); ++k) {
    current = 0;
    plans[k].base_time = block_end(plans[k - 1]);
    plans[k].segments = {values(alternating(1000, 1, 0), current), mcs::end_segment()};
  }
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  uint64_t ring_low = host.layout.result_base;
  uint64_t ring_high = ring_low + uint64_t(host.layout.result_size) * 32;
  uint64_t record_writes = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    if (observe) observe(beat, cycle);
    if (beat.addr >= ring_low && beat.addr < ring_high) ++record_writes;
  };

  // aborts while the head block streams, and while the second block streams
  const uint64_t points[] = {200, 3000, 4096 + 200};
  uint16_t job_id = 0x3131;
  for (uint64_t point : points) {
    mcs::Job job = job_for(archive, job_id++);
    add_term(job, mcs::kTermValue, 1, 1);
    set_buckets(job, 1024, 1000000, 12);
    prepare_area(host, job);
    JobRun& run = host.submit(job);
    uint64_t start_writes = record_writes;
    bench.wait([&] { return record_writes >= start_writes + point; }, 300000, "record writes");
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run, 300000);
    uint32_t from = first_aborted(bench, run);
    std::printf("abort after %llu record writes: %s, committed below block %u\n",
                (unsigned long long)point, describe(run.completion).c_str(), from);
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after abort");
    mcs::Expected expected =
        mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, from);
    expected.completion_code = mcs::kJobAborted;
    check_run(host, run, expected, true);
  }
  bench.axi.on_write = observe;

  mcs::Job after = job_for(archive, job_id++);
  add_term(after, mcs::kTermValue, 1, 1);
  set_buckets(after, 1024, 1000000, 12);
  run_buckets(host, after);
}

TB_TEST(bucket_throughput) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;

  // the archive of the throughput test
  mcs::ArchiveSpec spec;
  spec.blocks = uint32_t(bench.plusarg("blocks", 2000));
  spec.mean_payload_bytes = 4096;
  spec.mean_run_bytes = 4.0;
  spec.literal_probability = 0.02;
  spec.max_literal_group = 16;
  spec.step_change_probability = 0.05;
  spec.quality_change_probability = 0.05;
  spec.value_int = true;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  uint64_t archive_bytes = archive_payload_bytes(archive);

  mcs::Job job = job_for(archive, 0x30e1);
  job.value_int = true;
  uint32_t low = 0x7fffffff;
  uint32_t high = 0x80000000;
  for (const mcs::Header& header : archive.headers) {
    low = int32_t(header.min_value) < int32_t(low) ? header.min_value : low;
    high = int32_t(header.max_value) > int32_t(high) ? header.max_value : high;
  }
  add_term(job, mcs::kTermValue, low, high);
  add_term(job, mcs::kTermTime, archive.headers.front().base_time, kTimeMax);

  // median time a run covers, from the first blocks' segments; the odd step of 2^20 ns or more
  // would dominate a mean
  std::vector<uint64_t> spans;
  for (size_t k = 0; k < std::min<size_t>(20, archive.segments.size()); ++k) {
    uint64_t step = 1;
    for (const Segment& segment : archive.segments[k]) {
      if (segment.kind == Segment::Step) step = segment.step;
      if (segment.kind == Segment::Run) spans.push_back(uint64_t(segment.count) * step);
    }
  }
  std::sort(spans.begin(), spans.end());
  uint64_t median = spans.empty() ? 1 : spans[spans.size() / 2];
  uint64_t runs_per_edge = bench.plusarg("runs_per_edge", 3);
  uint64_t width = std::max<uint64_t>(1, runs_per_edge * median);
  // the buckets start at the first block from the middle (or +origin_block) on without a step
  // of 2^20 ns or more, so every bucket holds samples; +spread=1 spreads them over the whole
  // archive instead
  size_t start_block = std::min<size_t>(bench.plusarg("origin_block", archive.headers.size() / 2),
                                        archive.headers.size() - 1);
  for (size_t k = start_block; k < archive.segments.size(); ++k) {
    bool long_step = false;
    for (const Segment& segment : archive.segments[k]) {
      long_step = long_step || (segment.kind == Segment::Step && segment.step >= (uint64_t(1) << 20));
    }
    if (!long_step) {
      start_block = k;
      break;
    }
  }
  if (bench.plusarg("spread", 0)) {
    spread_buckets(job, archive, 1024);
  } else {
    set_buckets(job, 1024, archive.headers[start_block].base_time, width);
  }
  prepare_area(host, job);

  PayloadMeter meter;
  meter.attach(bench, archive);
  uint64_t irq_cycle = 0;
  bench.on_cycle = [&](uint64_t cycle) {
    if (!irq_cycle && bench.irq()) irq_cycle = cycle;
  };
  host.poll_interval = 500;
  JobRun& run = host.submit(job, mcs::Faults(), false);
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  host.wait_done(run, 40000000);
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  check_run(host, run);

  uint64_t in_buckets = 0;
  for (const mcs::Bucket& bucket : run.expected.buckets) in_buckets += bucket.count;
  uint64_t cycles = irq_cycle - doorbell->accept_cycle;
  double rate = double(meter.counted()) / double(cycles) * kClockGhz;
  std::printf("bucket throughput: %llu payload bytes of %llu and %llu directory bytes in %llu cycles, "
              "%.2f GB/s at 360 MHz, lanes %d\n",
              (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              (unsigned long long)meter.directory_bytes, (unsigned long long)cycles, rate, MCS_TB_LANES);
  std::printf("bucket throughput: %llu header bytes read by the directory and candidate passes, not "
              "counted in the figure\n",
              (unsigned long long)meter.header_bytes);
  std::printf("buckets: 1024 from %llu, width %llu ns (median run %llu ns), %u filled, %llu of %llu "
              "matching samples in buckets\n",
              (unsigned long long)run.job.bucket_origin, (unsigned long long)run.job.bucket_width,
              (unsigned long long)median,
              filled_buckets(run.expected), (unsigned long long)in_buckets,
              (unsigned long long)run.expected.aggregates.count);
  bench.checks.check(irq_cycle > doorbell->accept_cycle, "completion interrupt seen");
}

TB_TEST(bucket_random_dense) {
  Host host(bench);
  start(bench, host);
  random_traffic(bench, 0.1 + bench.random.below(30) / 100.0);
  bench.set_watchdog(40000);

  // back-to-back jobs over fuzzed archives, each block spanning one to a few buckets
  uint16_t job_id = 0x3101;
  for (unsigned round = 0; round < 2; ++round) {
    std::vector<size_t> batch;
    for (unsigned i = 0; i < 4; ++i) {
      mcs::ArchiveSpec spec;
      spec.blocks = uint32_t(bench.random.range(30, 120));
      spec.value_int = bench.random.chance(0.5);
      spec.mean_payload_bytes = uint32_t(bench.random.range(128, 1024));
      spec.literal_probability = bench.random.below(40) / 100.0;
      spec.special_value_probability = spec.value_int ? 0.0 : 0.05;
      spec.window_base = spec.directory_addr = 0x1000000 * (1 + i + 4 * round);
      mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
      uint64_t first = 0;
      uint64_t end = 0;
      archive_span(archive, first, end);
      mcs::fuzz_archive(archive, 0.2, bench.random.chance(0.7), bench.random.next());
      archive.store(bench.memory);

      mcs::Job job = job_for(archive, job_id++);
      if (bench.random.chance(0.6)) middle_value_term(job, archive);
      if (bench.random.chance(0.3)) add_term(job, mcs::kTermQuality, 0, bench.random.below(256), 0);
      job.nan_ordered = bench.random.chance(0.5);
      job.abort_on_error = bench.random.chance(0.25);
      uint64_t per_block = bench.random.range(1, 5);
      uint32_t count = uint32_t(std::min<uint64_t>(mcs::kMaxBuckets, spec.blocks * per_block + 8));
      uint64_t width = std::max<uint64_t>(1, (end - first) / (spec.blocks * per_block));
      uint64_t back = bench.random.below(4 * width);
      set_buckets(job, count, first >= back ? first - back : 0, width);
      prepare_area(host, job);
      host.submit(job, mcs::Faults(), false);
      batch.push_back(host.runs.size() - 1);
    }
    host.ring_doorbell();
    host.wait_all(4000000);
    for (size_t index : batch) {
      JobRun& run = host.runs[index];
      std::printf("%s, buckets %u width %llu, %u filled in the model\n",
                  describe(run.completion).c_str(), run.job.bucket_count,
                  (unsigned long long)run.job.bucket_width, filled_buckets(run.expected));
      check_run(host, run);
    }
  }
}

TB_TEST(bucket_watchdog_partial) {
  Host host(bench);
  host.layout.watchdog = 3000;
  start(bench, host);

  // block 2 streams its first KiB into buckets, then the rest of its payload is held for
  // 7,500 cycles, past the decode limit and below the read timeout
  std::vector<BlockPlan> plans(5);
  uint64_t base = 400000;
  for (size_t k = 0; k < plans.size(); ++k) {
    uint32_t current = 0;
    plans[k].base_time = base;
    uint32_t samples = k == 2 ? 3000 : 400;
    plans[k].segments = {mcs::step_segment(3), values(alternating(samples, uint32_t(k + 1), 40), current),
                         mcs::end_segment()};
    base = block_end(plans[k]);
  }
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  const uint32_t held = 2;
  uint64_t payload = archive.window_base + archive.headers[held].payload_offset;
  uint64_t padded = (archive.headers[held].payload_length + 31) & ~uint64_t(31);
  MemoryOptions& options = bench.axi.options;
  options.hold_low = (payload + 1024) & ~uint64_t(1023);
  options.hold_high = payload + padded;
  options.hold_cycles = 7500;
  bench.axi.clear_hold_marks();

  mcs::Job job = job_for(archive, 0x3111);
  set_buckets(job, 64, plans[0].base_time + 7, 125);
  prepare_area(host, job);
  JobRun& run = host.submit(job);
  host.wait_done(run);
  options.hold_low = options.hold_high = options.hold_cycles = 0;
  std::printf("%s\n", describe(run.completion).c_str());

  // the parse position is left open up to the first byte that had not arrived
  uint32_t offset = 0;
  for (const QlogRecord& entry : run.qlog) {
    if (entry.block_index == held) offset = entry.offset;
  }
  uint64_t arrived = ((payload + 1024) & ~uint64_t(1023)) - payload;
  std::printf("block %u ended at offset %u, %llu bytes arrived before the hold\n", held, offset,
              (unsigned long long)arrived);
  bench.checks.check(offset <= arrived, format("WATCHDOG offset %u past the first missing byte %llu",
                                               offset, (unsigned long long)arrived));
  bench.checks.check(offset > 0, "block 2 decoded part of its payload (test construction)");
  mcs::Faults faults;
  faults.watchdog_blocks[held] = offset;
  mcs::Expected expected = mcs::run_reference(bench.memory, run.job, run.regs, faults);
  expected.payload_bytes_max = std::max(expected.payload_bytes_max, expected.payload_bytes);
  expected.payload_bytes -= padded - arrived;
  bench.checks.equal(expected.status[held], mcs::kStatusWatchdog, "model status of the held block");
  check_run(host, run, expected);

  mcs::Job after = job_for(archive, 0x3112);
  set_buckets(after, 64, plans[0].base_time + 7, 125);
  run_buckets(host, after);
}

TB_TEST(bucket_ring_exact) {
  Host host(bench);
  host.layout.result_size = mcs::kMinResultRecords;
  start(bench, host);

  // two blocks of the worst interval density on a ring of exactly 32,769 records, with 1,024
  // buckets of 128 ns over both, so bucket partials queue among a full ring's records
  std::vector<BlockPlan> plans(2);
  for (BlockPlan& plan : plans) {
    uint32_t current = 0;
    plan.segments = {values(alternating(65531, 1, 0), current), mcs::end_segment()};
  }
  plans[0].base_time = 60000000;
  plans[1].base_time = block_end(plans[0]);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x3121);
  add_term(job, mcs::kTermValue, 1, 1);
  set_buckets(job, 1024, plans[0].base_time + 5, 128);
  prepare_area(host, job);
  bench.axi.options.write_latency_min = 100;
  bench.axi.options.write_latency_max = 300;
  host.poll_interval = 200;
  bench.set_watchdog(50000);
  host.consume_results = false;
  JobRun& run = host.submit(job);

  // the ring fills once before software reads it
  uint64_t ring_low = host.layout.result_base;
  uint64_t ring_high = ring_low + uint64_t(host.layout.result_size) * 32;
  uint64_t record_writes = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    observe(beat, cycle);
    if (beat.addr >= ring_low && beat.addr < ring_high) ++record_writes;
  };
  uint64_t before = ~uint64_t(0);
  while (record_writes != before || bench.axi.writes_outstanding() != 0) {
    before = record_writes;
    bench.touch();
    bench.tick(3000);
  }
  bench.axi.on_write = observe;
  std::printf("writes stopped after %llu records at cycle %llu\n", (unsigned long long)record_writes,
              (unsigned long long)bench.cycle());
  bench.checks.check(!run.done, "the job waits for ring space");
  host.consume_results = true;
  host.wait_done(run, 5000000);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  bench.checks.equal(filled_buckets(run.expected), 1024, "every bucket filled (test construction)");
}
