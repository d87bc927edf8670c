#include <algorithm>

#include "cover.h"
#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

// deltas that walk the value through the given bit patterns
std::vector<int32_t> walk(const std::vector<uint32_t>& patterns, uint32_t start = 0) {
  std::vector<int32_t> deltas;
  uint32_t value = start;
  for (uint32_t pattern : patterns) {
    deltas.push_back(int32_t(pattern - value));
    value = pattern;
  }
  return deltas;
}

BlockPlan literal_block(const std::vector<uint32_t>& patterns, uint64_t step = 1) {
  BlockPlan plan;
  plan.segments = {mcs::step_segment(step), mcs::literal_segment(walk(patterns)),
                   mcs::end_segment()};
  return plan;
}

void chain(std::vector<BlockPlan>& plans, uint64_t first, uint64_t gap) {
  uint64_t base = first;
  for (BlockPlan& plan : plans) {
    plan.base_time = base;
    base = block_end(plan) + gap;
  }
}

}  // namespace

TB_TEST(float_specials) {
  Host host(bench);
  start(bench, host);

  const std::vector<uint32_t> specials = {
      kQuietNan,         kNegativeNan,      kPositiveInfinity, kNegativeInfinity,
      kNegativeZero,     0x00000000u,       float_bits(1.0f),  float_bits(-1.0f),
      0x00000001u,       0x80000001u,       0x7f7fffffu,       0xff7fffffu,
      0x7f800001u,       0xff800001u,       float_bits(2.5f),  kNegativeZero};
  std::vector<BlockPlan> plans;
  plans.push_back(literal_block(specials));
  plans.push_back(literal_block({kNegativeZero, 0, kNegativeZero, float_bits(-0.5f)}));
  plans.push_back(literal_block({kPositiveInfinity, kPositiveInfinity, float_bits(3.0f)}));
  plans.push_back(literal_block({float_bits(4.0f), float_bits(5.0f), float_bits(6.0f)}));
  plans.push_back(literal_block({kNegativeNan, kNegativeInfinity, kNegativeNan}));
  chain(plans, 7000000, 0);
  mcs::Archive archive = build_archive(plans, false);
  store_raw(bench, archive);

  struct Range {
    uint32_t low, high;
  };
  const Range ranges[] = {
      {kNegativeZero, 0},                       // both zeros
      {0, kNegativeZero},                       // same, bounds swapped in bit order
      {kNegativeInfinity, kPositiveInfinity},   // every ordered value
      {float_bits(1.0f), kPositiveInfinity},    // upper half with infinity
      {kNegativeNan, kQuietNan},                // every key
      {kPositiveInfinity, kPositiveInfinity},   // infinity alone
  };
  uint16_t job_id = 0x400;
  for (bool nan_ordered : {false, true}) {
    for (const Range& range : ranges) {
      mcs::Job job = job_for(archive, job_id++);
      job.nan_ordered = nan_ordered;
      add_term(job, mcs::kTermValue, range.low, range.high);
      run_job(bench, host, job);
    }
    // a negated value term, where a nan fails the term before negation
    mcs::Job negated = job_for(archive, job_id++);
    negated.nan_ordered = nan_ordered;
    add_term(negated, mcs::kTermValue, float_bits(-1.0f), float_bits(1.0f), 0, true);
    run_job(bench, host, negated);
  }
}

TB_TEST(time_edge_run) {
  Host host(bench);
  start(bench, host);

  // runs of step 7 and 13, edges that fall strictly inside them
  std::vector<BlockPlan> plans(3);
  plans[0].segments = {mcs::step_segment(7), mcs::run_segment(4, 1000), mcs::end_segment()};
  plans[1].segments = {mcs::step_segment(13), mcs::run_segment(1, 500), mcs::run_segment(-2, 333),
                       mcs::end_segment()};
  plans[2].segments = {mcs::step_segment(1000003), mcs::run_segment(9, 40000), mcs::end_segment()};
  chain(plans, 10000000, 0);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  uint64_t base0 = plans[0].base_time;
  uint64_t base1 = plans[1].base_time;
  uint64_t base2 = plans[2].base_time;
  const std::pair<uint64_t, uint64_t> windows[] = {
      {base0 + 100, base0 + 5000},            // inside the first run
      {base0 + 3, base1 + 4000},              // across the block edge
      {base1 + 6501, base1 + 6502},           // between two samples
      {base1 + 6499, base1 + 6499},           // exactly one sample
      {base2 + 12345678901ull, base2 + 22345678901ull},  // large step
      {0, base0 - 1},                         // before everything
  };
  uint16_t job_id = 0x500;
  for (const auto& window : windows) {
    mcs::Job job = job_for(archive, job_id++);
    job.value_int = true;
    add_term(job, mcs::kTermTime, window.first, window.second);
    run_job(bench, host, job);
  }

  // two time terms in one product, one negated, and a second product
  mcs::Job job = job_for(archive, job_id++);
  job.value_int = true;
  add_term(job, mcs::kTermTime, base0 + 10, base2 + 5000000);
  add_term(job, mcs::kTermTime, base0 + 2000, base1 + 3001, 0, true);
  add_term(job, mcs::kTermValue, 0, 3, 1);
  run_job(bench, host, job);
}

TB_TEST(interval_multi_block) {
  Host host(bench);
  start(bench, host);

  // value 10 from the end of block 1 through the start of block 6, value 100 elsewhere
  std::vector<BlockPlan> plans(8);
  plans[0].segments = {mcs::run_segment(100, 50), mcs::end_segment()};
  plans[1].segments = {mcs::run_segment(100, 30), mcs::run_segment(-90, 20), mcs::end_segment()};
  for (int k = 2; k <= 5; ++k) {
    plans[k].segments = {mcs::run_segment(10, 64), mcs::literal_segment({0, 0, 0}),
                         mcs::end_segment()};
  }
  plans[6].segments = {mcs::run_segment(10, 5), mcs::run_segment(90, 40), mcs::end_segment()};
  plans[7].segments = {mcs::run_segment(10, 10), mcs::end_segment()};
  chain(plans, 20000000, 0);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x600);
  job.value_int = true;
  add_term(job, mcs::kTermValue, 0, 50);
  JobRun& run = run_job(bench, host, job);
  bench.checks.check(!run.expected.intervals.empty() &&
                         run.expected.intervals[0].first_block == 1 &&
                         run.expected.intervals[0].last_block == 6,
                     "model joins blocks 1 to 6 into one interval (test construction)");
}

TB_TEST(recording_gap) {
  Host host(bench);
  start(bench, host);

  // blocks 0-1 touch, 1-2 have a gap, 2-3 touch again, and 3-4 overlap by one step
  std::vector<BlockPlan> plans(5);
  for (BlockPlan& plan : plans) {
    plan.segments = {mcs::step_segment(10), mcs::run_segment(5, 20), mcs::end_segment()};
  }
  plans[0].base_time = 30000000;
  plans[1].base_time = block_end(plans[0]);
  plans[2].base_time = block_end(plans[1]) + 1;
  plans[3].base_time = block_end(plans[2]);
  // block 3 is shortened so its last step runs past the base of block 4
  plans[3].segments = {mcs::step_segment(10), mcs::run_segment(5, 19), mcs::step_segment(25),
                       mcs::run_segment(0, 1), mcs::end_segment()};
  plans[4].base_time = plans[3].base_time + 190 + 10;
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x700);
  job.value_int = true;
  JobRun& run = run_job(bench, host, job);
  bench.checks.equal(run.expected.intervals.size(), 2,
                     "model splits at the recording gap only (test construction)");
}

TB_TEST(pruning_terms) {
  Host host(bench);
  start(bench, host);

  // each block holds one value band, one quality band and one time span
  std::vector<BlockPlan> plans(20);
  for (size_t k = 0; k < plans.size(); ++k) {
    plans[k].start_quality = uint8_t(10 * k);
    plans[k].segments = {mcs::run_segment(int32_t(100 * k + 1), 200),
                         mcs::literal_segment({1, 1, -2, 5}), mcs::run_segment(-5, 300),
                         mcs::end_segment()};
  }
  chain(plans, 40000000, 1000);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);
  uint64_t archive_bytes = archive_payload_bytes(archive);

  struct Case {
    uint8_t kind;
    uint64_t low, high;
    bool negate;
  };
  const Case cases[] = {
      {mcs::kTermValue, 400, 750, false},
      {mcs::kTermValue, 400, 750, true},
      {mcs::kTermTime, plans[3].base_time + 10, plans[5].base_time + 2, false},
      {mcs::kTermTime, plans[3].base_time, block_end(plans[12]) - 1, true},
      {mcs::kTermQuality, 35, 70, false},
      {mcs::kTermQuality, 0, 255, true},
  };
  uint16_t job_id = 0x800;
  for (const Case& test : cases) {
    mcs::Job job = job_for(archive, job_id++);
    job.value_int = true;
    add_term(job, test.kind, test.low, test.high, 0, test.negate);
    PayloadMeter meter;
    meter.attach(bench, archive);
    JobRun& run = run_job(bench, host, job);
    bench.axi.on_read = nullptr;
    bench.checks.equal(meter.bytes, run.expected.payload_bytes,
                       format("job %u payload bytes read on the bus", job.job_id));
    std::printf("job %u: %u pruned, %llu of %llu payload bytes fetched\n", job.job_id,
                run.expected.blocks_pruned, (unsigned long long)meter.bytes,
                (unsigned long long)archive_bytes);
  }
}

TB_TEST(timestamp_overflow) {
  Host host(bench);
  start(bench, host);

  const uint64_t top = ~uint64_t(0);
  std::vector<BlockPlan> plans(3);
  // ends exactly at 2^64 - 1 in block 1, one step past it in block 2
  plans[0].segments = {mcs::run_segment(1, 10), mcs::end_segment()};
  plans[0].base_time = top - 100000;
  plans[1].segments = {mcs::step_segment(100), mcs::run_segment(2, 5), mcs::end_segment()};
  plans[1].base_time = top - 500;
  plans[2].segments = {mcs::step_segment(100), mcs::run_segment(3, 5), mcs::end_segment()};
  plans[2].base_time = top - 499;
  // blocks 1 and 2 overlap, so block 1 meets a next bound; give it its own archive
  mcs::Archive first = build_archive({plans[0], plans[1]}, true, 0x100000);
  mcs::Archive second = build_archive({plans[0], plans[2]}, true, 0x200000);
  store_raw(bench, first);
  store_raw(bench, second);

  mcs::Job job = job_for(first, 0x900);
  job.value_int = true;
  JobRun& run = run_job(bench, host, job);
  bench.checks.equal(run.expected.status[1], mcs::kStatusOk, "model: ending at 2^64 - 1 is OK");

  mcs::Job past = job_for(second, 0x901);
  past.value_int = true;
  JobRun& overflow = run_job(bench, host, past);
  bench.checks.equal(overflow.expected.status[1], mcs::kStatusTimeOrder,
                     "model: one past 2^64 - 1 is TIME_ORDER");
}

TB_TEST(last_block_window_end) {
  Host host(bench);
  start(bench, host);

  // payloads first from offset 0, the directory after them, and the window ends with it
  mcs::ArchiveSpec spec;
  spec.blocks = 6;
  spec.mean_payload_bytes = 600;
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
  uint64_t offset = 0;
  for (uint32_t k = 0; k < archive.headers.size(); ++k) {
    archive.headers[k].payload_offset = offset;
    offset += (archive.headers[k].payload_length + 31) & ~31u;
  }
  uint64_t directory_offset = (offset + 63) & ~uint64_t(63);
  archive.directory_addr = archive.window_base + directory_offset;
  archive.window_size = directory_offset + archive.headers.size() * mcs::kHeaderBytes;
  for (uint32_t k = 0; k < archive.headers.size(); ++k) reseal(archive, k);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0xa00);
  JobRun& run = run_job(bench, host, job);
  bench.checks.equal(run.expected.status.back(), mcs::kStatusOk, "model: last block OK");

  // the window now ends one beat short of the directory end, failing validation
  mcs::Job short_window = job_for(archive, 0xa01);
  short_window.window_size -= 32;
  run_job(bench, host, short_window);
}

TB_TEST(back_to_back_edge_match) {
  Host host(bench);
  start(bench, host);

  // job A ends on a match at its last sample and job B starts on one where A stopped
  std::vector<BlockPlan> first(3);
  std::vector<BlockPlan> second(3);
  for (BlockPlan& plan : first) plan.segments = {mcs::run_segment(1, 30), mcs::end_segment()};
  for (BlockPlan& plan : second) plan.segments = {mcs::run_segment(1, 30), mcs::end_segment()};
  first[2].segments = {mcs::run_segment(50, 10), mcs::run_segment(-50, 10), mcs::end_segment()};
  second[0].segments = {mcs::run_segment(1, 10), mcs::run_segment(60, 10), mcs::end_segment()};
  chain(first, 50000000, 0);
  chain(second, block_end(first[2]), 0);
  mcs::Archive archive_a = build_archive(first, true, 0x100000);
  mcs::Archive archive_b = build_archive(second, true, 0x200000);
  store_raw(bench, archive_a);
  store_raw(bench, archive_b);

  mcs::Job job_a = job_for(archive_a, 0xb00);
  mcs::Job job_b = job_for(archive_b, 0xb01);
  for (mcs::Job* job : {&job_a, &job_b}) {
    job->value_int = true;
    add_term(*job, mcs::kTermValue, 0, 5);
  }
  JobRun& run_a = host.submit(job_a, mcs::Faults(), false);
  JobRun& run_b = host.submit(job_b, mcs::Faults(), false);
  host.ring_doorbell();
  host.wait_done(run_b);
  host.check(run_a);
  host.check(run_b);
  bench.checks.check(!run_b.records.empty() && run_b.records[0].start_time == second[0].base_time,
                     "job B's first record starts at its own first sample");
}

TB_TEST(descriptor_errors) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 4;
  spec.mean_payload_bytes = 256;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Job base = job_for(archive, 0);
  add_term(base, mcs::kTermValue, 0, 0xffffffff);

  struct Case {
    const char* rule;
    void (*edit)(mcs::Job&);
    bool valid;
  };
  const Case cases[] = {
      {"version 0", [](mcs::Job& j) { j.version = 0; }, false},
      {"version 2", [](mcs::Job& j) { j.version = 2; }, false},
      {"reserved flag bit 3", [](mcs::Job& j) { j.reserved_flags = 1; }, false},
      {"reserved flag bit 7", [](mcs::Job& j) { j.reserved_flags = 0x10; }, false},
      {"block count 0", [](mcs::Job& j) { j.block_count = 0; }, false},
      {"block count 65537", [](mcs::Job& j) { j.block_count = 65537; }, false},
      {"bucket count 1025", [](mcs::Job& j) { j.bucket_count = 1025; j.bucket_width = 10; }, false},
      {"bucket width 0", [](mcs::Job& j) { j.bucket_count = 4; j.bucket_width = 0; }, false},
      {"term count 9", [](mcs::Job& j) { j.term_count = 9; }, false},
      {"product count 0", [](mcs::Job& j) { j.product_count = 0; }, false},
      {"product count 9", [](mcs::Job& j) { j.product_count = 9; }, false},
      {"used term kind 3", [](mcs::Job& j) { j.terms[0].kind = 3; }, false},
      {"quality bound 256",
       [](mcs::Job& j) { j.terms[0].kind = mcs::kTermQuality; j.terms[0].low = 0; j.terms[0].high = 256; },
       false},
      {"product uses a term past the count", [](mcs::Job& j) { j.products[0].use_mask |= 0x4; }, false},
      {"product negates a term past the count",
       [](mcs::Job& j) { j.products[0].negate_mask |= 0x80; }, false},
      {"window base unaligned", [](mcs::Job& j) { j.window_base += 16; }, false},
      {"window size 0", [](mcs::Job& j) { j.window_size = 0; }, false},
      {"window passes 2^64",
       [](mcs::Job& j) { j.window_base = ~uint64_t(0) - 0x1f; j.window_size = 0x40; }, false},
      {"directory unaligned", [](mcs::Job& j) { j.directory_addr += 32; }, false},
      {"directory before the window", [](mcs::Job& j) { j.window_base += 64; j.window_size -= 64; }, false},
      {"directory past the window", [](mcs::Job& j) { j.window_size = 64 * j.block_count - 32; }, false},
      {"aggregate area unaligned", [](mcs::Job& j) { j.aggregate_addr = 0x50000010; }, false},
      {"aggregate buckets pass 2^64",
       [](mcs::Job& j) { j.bucket_count = 4; j.bucket_width = 1000; j.aggregate_addr = ~uint64_t(0) - 0x9f; },
       false},
      // near misses that must run
      {"unused term kind 3", [](mcs::Job& j) { j.terms[3].kind = 3; }, true},
      {"unused product past the count",
       [](mcs::Job& j) { j.products[5].use_mask = 0xff; j.products[5].negate_mask = 0xff; }, true},
      {"bucket count 1024", [](mcs::Job& j) { j.bucket_count = 1024; j.bucket_width = 1000; }, true},
      {"aggregate buckets end at 2^64",
       [](mcs::Job& j) { j.bucket_count = 4; j.bucket_width = 1000; j.aggregate_addr = ~uint64_t(0) - 0xbf; },
       true},
      {"quality bound 255",
       [](mcs::Job& j) { j.terms[0].kind = mcs::kTermQuality; j.terms[0].low = 0; j.terms[0].high = 255; },
       true},
      {"window exactly the directory", [](mcs::Job& j) { j.window_size = 64 * j.block_count; }, true},
      {"window size above 4 GiB", [](mcs::Job& j) { j.window_size += uint64_t(1) << 32; }, true},
      {"window size above 2^63", [](mcs::Job& j) { j.window_size += uint64_t(1) << 63; }, true},
  };
  uint16_t job_id = 0xc00;
  for (const Case& test : cases) {
    mcs::Job job = base;
    job.job_id = job_id++;
    test.edit(job);
    JobRun& run = host.submit(job);
    bench.checks.equal(mcs::descriptor_valid(run.job), test.valid,
                       format("model validity of '%s' (test construction)", test.rule));
    host.wait_done(run);
    std::printf("%-40s %s\n", test.rule, describe(run.completion).c_str());
    if (!test.valid) {
      bench.checks.equal(run.completion.code, mcs::kJobDescriptorError,
                         format("'%s' completion code", test.rule));
    }
    host.check(run);
  }

  // a read error on the second descriptor beat
  mcs::Job job = base;
  job.job_id = job_id++;
  uint64_t descriptor = host.layout.sq_base + uint64_t(host.sq_tail % 64) * mcs::kDescriptorBytes;
  bench.axi.options.read_errors.insert(descriptor + 32);
  JobRun& run = host.submit(job);
  host.wait_done(run);
  bench.axi.options.read_errors.clear();
  bench.checks.equal(run.completion.code, mcs::kJobReadError, "descriptor read error code");
  bench.checks.equal(run.completion.job_id, 0, "descriptor read error job ID");
  bench.checks.equal(run.completion.block_count, 0, "descriptor read error block count");
  bench.checks.equal((run.completion.flags >> 1) & 1, 0, "descriptor read error join bit");
  cover("completion_code_" + std::to_string(run.completion.code));
  uint32_t written = 0;
  for (uint32_t k = 0; k < job.block_count; ++k) {
    written += bench.writes.status_writes(run.job.status_addr + k);
  }
  bench.checks.equal(written, 0, "no status byte after a descriptor read error");
}

TB_TEST(config_error) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 3;
  spec.mean_payload_bytes = 256;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  uint16_t job_id = 0xd00;
  for (uint32_t size : {1u, 32768u, 32769u}) {
    bench.write(reg::kRrSize, size);
    host.layout.result_size = size;
    host.result_head = host.result_tail_predicted = bench.read(reg::kRrTail);
    bench.write(reg::kRrHead, host.result_head);
    mcs::Job job = job_for(archive, job_id++);
    JobRun& run = host.submit(job);
    host.wait_done(run);
    std::printf("RR_SIZE %u: %s\n", size, describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, size < 32769 ? mcs::kJobConfigError : mcs::kJobOk,
                       format("completion code with RR_SIZE %u", size));
    host.check(run);
  }
}
