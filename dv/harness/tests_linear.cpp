#include <algorithm>
#include <climits>
#include <functional>

#include "cover.h"
#include "host.h"
#include "lane_meter.h"
#include "linear_blocks.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr double kClockGhz = 0.36;
constexpr int32_t kLowest = INT32_MIN;
constexpr int32_t kHighest = INT32_MAX;

void value_term(mcs::Job& job, int64_t low, int64_t high, uint8_t product = 0,
                bool negate = false) {
  add_term(job, mcs::kTermValue, uint32_t(int32_t(low)), uint32_t(int32_t(high)), product, negate);
}

std::vector<uint32_t> all_blocks(const mcs::Archive& archive) {
  std::vector<uint32_t> out;
  for (uint32_t k = 0; k < archive.headers.size(); ++k) out.push_back(k);
  return out;
}

uint64_t payload_addr(const mcs::Archive& archive, uint32_t block) {
  return archive.window_base + archive.headers[block].payload_offset;
}

// a job over blocks first to first + count - 1 of an archive
mcs::Job job_over(const mcs::Archive& archive, uint16_t job_id, uint32_t first, uint32_t count) {
  mcs::Job job = job_for(archive, job_id);
  job.directory_addr = archive.directory_addr + uint64_t(first) * mcs::kHeaderBytes;
  job.block_count = count;
  return job;
}

void spread_buckets(mcs::Job& job, uint64_t first, uint64_t end, uint32_t count) {
  job.bucket_count = uint16_t(count);
  job.bucket_origin = first;
  job.bucket_width = std::max<uint64_t>(1, (end - first + count - 1) / count);
}

mcs::Archive store_linear(Bench& bench, const std::vector<LinearPlan>& plans,
                          std::vector<LinearBlock>& blocks, uint64_t window_base) {
  mcs::Archive archive = linear_archive(plans, blocks, window_base);
  store_raw(bench, archive);
  check_linear_samples(bench.checks, archive, blocks);
  return archive;
}

JobRun& run_compared(Bench& bench, Host& host, mcs::Job job,
                     const mcs::Faults& faults = mcs::Faults()) {
  prepare_area(host, job);
  JobRun& run = host.submit(job, faults);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  (void)bench;
  return run;
}

// the cuts of the job's linear segments as cover points, then the run against the model
JobRun& run_linear(Bench& bench, Host& host, mcs::Job job, const std::vector<LinearBlock>& blocks,
                   uint32_t first = 0, const mcs::Faults& faults = mcs::Faults()) {
  LinearStats stats = linear_stats(blocks, job, first, job.block_count);
  cover_linear(stats);
  print_linear(format("job 0x%04x", job.job_id).c_str(), stats);
  return run_compared(bench, host, job, faults);
}

// short lines in a wide band, which cross the band of crossing_band often
std::vector<LinearPlan> crossing_plans(Random& random, uint32_t blocks, uint32_t samples,
                                       uint64_t first_base) {
  LinearMix mix;
  mix.line_probability = 0.85;
  mix.literal_probability = 0.04;
  mix.step_probability = 0.03;
  mix.quality_probability = 0.03;
  mix.max_count = 24;
  mix.max_slope = 3000;
  mix.centre = 0;
  mix.spread = 20000;
  std::vector<LinearPlan> plans;
  for (uint32_t k = 0; k < blocks; ++k) {
    mix.target_samples = uint32_t(random.range(samples / 2, samples * 3 / 2));
    plans.push_back(random_linear_plan(random, mix));
  }
  chain_linear(plans, first_base, 0);
  return plans;
}

void crossing_band(mcs::Job& job) { value_term(job, -5000, 5000); }

}  // namespace

TB_TEST(linear_crossings) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;

  // the worked example of the specification, through both encoders
  LinearPlan example = LinearBuilder().line(25, 4).line(-30, 3).end();
  const std::vector<uint8_t> example_bytes = {0x06, 0x32, 0x04, 0x06, 0x3B, 0x03, 0x0F};
  checks.check(encode_linear(example).payload == example_bytes,
               "encoder against the specification's example (test construction)");
  checks.check(mcs::encode_segments({mcs::linear_segment(25, 4), mcs::linear_segment(-30, 3),
                                     mcs::end_segment()}) == example_bytes,
               "model encoder against the specification's example (test construction)");

  constexpr int32_t kLow = 1000;
  constexpr int32_t kHigh = 1100;
  std::vector<LinearPlan> plans;
  plans.push_back(example);
  // a rising line whose second piece holds six samples, and the falling line of the review
  plans.push_back(LinearBuilder().line(1, 8).end());
  plans.push_back(LinearBuilder().run(110, 1).line(-10, 10).end());

  // each edge met by rising and falling lines at every phase of the samples
  for (int32_t slope : {1, 2, 3, 7, 50, 1000}) {
    std::vector<int32_t> phases;
    for (int32_t phase = 0; phase < std::min(slope, 8); ++phase) phases.push_back(phase);
    if (slope > 8) {
      phases.push_back(slope / 2);
      phases.push_back(slope - 1);
    }
    for (int32_t phase : phases) {
      LinearBuilder block(uint64_t(slope % 5 + 1));
      block.run(kLow - 4 * slope - phase, 1).line(slope, 8);
      block.run(kHigh + 1 - 4 * slope - phase, 1).line(slope, 8);
      block.run(kHigh + 1 + 4 * slope + phase, 1).line(-slope, 8);
      block.run(kLow + 4 * slope + phase, 1).line(-slope, 8);
      uint32_t across = uint32_t((kHigh - kLow) / slope + 6);
      block.run(kLow - 2 * slope - phase, 1).line(slope, across);
      block.line(-slope, across + 1);
      plans.push_back(block.end());
    }
  }
  chain_linear(plans, 1000000, 0);
  for (size_t k = 10; k < plans.size(); ++k) plans[k].base_time += 777;

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  std::printf("%zu blocks\n", plans.size());

  // the example alone, which must give the specification's outcome
  {
    mcs::Job job = job_over(archive, 0x6001, 0, 1);
    value_term(job, 40, 80);
    JobRun& run = run_linear(bench, host, job, blocks);
    uint64_t base = plans[0].base_time;
    const mcs::Expected& model = run.expected;
    checks.check(model.intervals.size() == 2 && model.intervals[0].start_time == base + 1 &&
                     model.intervals[0].end_time == base + 3 &&
                     model.intervals[1].start_time == base + 4 &&
                     model.intervals[1].end_time == base + 6 && model.aggregates.count == 4 &&
                     model.aggregates.sum == 235,
                 "model against the specification's example (test construction)");
  }

  // value 0 by 1 for 8 under [3, 100]: one interval T + 2 to T + 8 of six samples, sum 33
  {
    mcs::Job job = job_over(archive, 0x6002, 1, 1);
    value_term(job, 3, 100);
    JobRun& run = run_linear(bench, host, job, blocks, 1);
    uint64_t base = plans[1].base_time;
    const mcs::Expected& model = run.expected;
    checks.check(model.intervals.size() == 1 && model.intervals[0].start_time == base + 2 &&
                     model.intervals[0].end_time == base + 8 && model.aggregates.count == 6 &&
                     model.aggregates.sum == 33 && model.aggregates.last_time == base + 7,
                 "model on the second-piece case (test construction)");
  }

  // value 110 by -10 for 10 under [40, 80]: the five samples 80 down to 40
  {
    mcs::Job job = job_over(archive, 0x6003, 2, 1);
    value_term(job, 40, 80);
    JobRun& run = run_linear(bench, host, job, blocks, 2);
    const mcs::Expected& model = run.expected;
    checks.check(model.aggregates.count == 5 && model.aggregates.sum == 300 &&
                     model.aggregates.first_value == 80 && model.aggregates.last_value == 40,
                 "model on the falling-line case (test construction)");
  }

  mcs::Job band = job_for(archive, 0x6004);
  value_term(band, kLow, kHigh);
  run_linear(bench, host, band, blocks);

  mcs::Job negated = job_for(archive, 0x6005);
  value_term(negated, kLow, kHigh, 0, true);
  run_linear(bench, host, negated, blocks);

  // one value, both edges between the same two samples of a steep line
  mcs::Job single = job_for(archive, 0x6006);
  value_term(single, kLow, kLow);
  run_linear(bench, host, single, blocks);

  mcs::Job inner = job_for(archive, 0x6007);
  value_term(inner, kLow + 1, kHigh - 1);
  add_term(inner, mcs::kTermTime, plans[5].base_time + 3, linear_end(plans[20]) - 7);
  spread_buckets(inner, plans[3].base_time, linear_end(plans.back()), 64);
  run_linear(bench, host, inner, blocks);

  mcs::Job wide = job_for(archive, 0x6008);
  value_term(wide, kLow - 1, kHigh + 1);
  value_term(wide, kLow + 50, kHigh + 1, 1);
  spread_buckets(wide, plans[0].base_time, linear_end(plans.back()), 300);
  run_linear(bench, host, wide, blocks);
}

TB_TEST(linear_bands) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;

  std::vector<LinearPlan> plans;
  // three edges cut before the second sample of a line from 550 by 300
  plans.push_back(LinearBuilder(5).run(550, 1).line(300, 2).end());
  plans.push_back(LinearBuilder(5).run(550, 1).line(300, 3).end());
  plans.push_back(LinearBuilder(5).run(1450, 1).line(-300, 2).end());
  plans.push_back(LinearBuilder(5).run(1450, 1).line(-300, 3).end());
  plans.push_back(LinearBuilder(5).run(550, 1).line(300, 2).line(-300, 2).line(300, 2).end());

  // lines over both bands, some of them jumping a band between two samples
  for (int32_t slope : {30, 110, 150, 250, 299, 301, 650, 5000}) {
    LinearBuilder block(3);
    uint32_t count = uint32_t(1400 / slope + 2);
    block.run(800 - slope - slope % 7, 1).line(slope, count).line(-slope, count + 1);
    count = uint32_t(700 / slope + 2);
    block.run(50 - slope - slope % 11, 1).line(slope, count).line(-slope, count);
    plans.push_back(block.end());
  }

  // lines into, over and out of a hole [250, 300]
  plans.push_back(LinearBuilder(2).run(200, 1).line(120, 3).line(-120, 3).end());
  plans.push_back(LinearBuilder(2).run(240, 1).line(60, 3).line(-60, 3).end());
  plans.push_back(LinearBuilder(2).run(249, 1).line(52, 2).line(-52, 2).end());
  plans.push_back(LinearBuilder(2).run(100, 1).line(1, 450).line(-1, 450).end());
  chain_linear(plans, 2000000, 0);

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);

  auto two_bands = [](mcs::Job& job, int32_t a, int32_t b, int32_t c, int32_t d) {
    value_term(job, a, b, 0);
    value_term(job, c, d, 1);
  };

  // the line from 550 alone: only 1150 matches
  {
    mcs::Job job = job_over(archive, 0x6101, 0, 1);
    two_bands(job, 900, 1000, 1100, 1200);
    JobRun& run = run_linear(bench, host, job, blocks);
    const mcs::Expected& model = run.expected;
    checks.check(model.aggregates.count == 1 && model.aggregates.min_value == 1150 &&
                     model.aggregates.max_value == 1150,
                 "model: 1150 is the only match of the line from 550 (test construction)");
  }
  for (uint32_t k = 1; k < 5; ++k) {
    mcs::Job job = job_over(archive, uint16_t(0x6101 + k), k, 1);
    two_bands(job, 900, 1000, 1100, 1200);
    spread_buckets(job, plans[k].base_time, linear_end(plans[k]), 4);
    run_linear(bench, host, job, blocks, k);
  }

  uint16_t job_id = 0x6110;
  mcs::Job upper = job_for(archive, job_id++);
  two_bands(upper, 900, 1000, 1100, 1200);
  run_linear(bench, host, upper, blocks);

  mcs::Job lower = job_for(archive, job_id++);
  two_bands(lower, 100, 200, 400, 500);
  spread_buckets(lower, plans[0].base_time, linear_end(plans.back()), 40);
  run_linear(bench, host, lower, blocks);

  mcs::Job hole = job_for(archive, job_id++);
  value_term(hole, 100, 500);
  value_term(hole, 250, 300, 0, true);
  run_linear(bench, host, hole, blocks);

  mcs::Job outside = job_for(archive, job_id++);
  value_term(outside, 100, 200, 0, true);
  value_term(outside, 400, 500, 0, true);
  value_term(outside, 0, 600);
  run_linear(bench, host, outside, blocks);

  mcs::Job windowed = job_for(archive, job_id++);
  value_term(windowed, 900, 1000, 0);
  add_term(windowed, mcs::kTermTime, plans[6].base_time + 7, linear_end(plans[11]) - 4, 0);
  value_term(windowed, 1100, 1200, 1);
  add_term(windowed, mcs::kTermTime, plans[6].base_time + 7, linear_end(plans[11]) - 4, 1);
  spread_buckets(windowed, plans[5].base_time, linear_end(plans.back()), 1024);
  run_linear(bench, host, windowed, blocks);
}

TB_TEST(linear_slopes) {
  Host host(bench);
  start(bench, host);

  std::vector<LinearPlan> plans;
  // whole blocks of one line of 65,535 samples
  plans.push_back(LinearBuilder().line(0, mcs::kMaxSamples).end());
  plans.push_back(LinearBuilder(3).line(1, mcs::kMaxSamples).end());
  plans.push_back(LinearBuilder(2).line(-1, mcs::kMaxSamples).end());
  plans.push_back(LinearBuilder(1000).line(32767, mcs::kMaxSamples).end());
  plans.push_back(LinearBuilder(7).line(-32768, mcs::kMaxSamples).end());

  // the widest slopes whose samples stay in range
  plans.push_back(LinearBuilder(11)
                      .run(kLowest, 1)
                      .line(kHighest, 2)
                      .line(kLowest, 1)
                      .line(-1073741823, 2)
                      .line(kHighest, 1)
                      .line(1, 1)
                      .end());
  plans.push_back(LinearBuilder(13)
                      .run(kHighest, 1)
                      .line(kLowest, 1)
                      .line(kHighest, 1)
                      .line(-kHighest, 2)
                      .line(1, 5)
                      .end());

  // short lines of slope one, zero slope between others, and the longest legal varints
  plans.push_back(LinearBuilder(1)
                      .run(-10, 1)
                      .line(1, 20)
                      .line(-1, 20)
                      .line(0, 5)
                      .line(1, 1)
                      .line(-1, 1)
                      .line(0, 1)
                      .end());
  plans.push_back(LinearBuilder(5).run(7, 2).line(0, 100).line(3, 3).line(0, 1).run(7, 1).end());
  plans.push_back(LinearBuilder(5)
                      .run(50, 1)
                      .line(5, 10, 4)
                      .line(-3, 7, 4)
                      .line(0, 65, 4)
                      .line(kHighest / 4, 2, 4)
                      .end());
  chain_linear(plans, 3000000, 0);

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t first = plans.front().base_time;
  uint64_t end = linear_end(plans.back());

  struct Range {
    int64_t low, high;
    bool negate;
  };
  const Range ranges[] = {{kLowest, -1, false},      {0, kHighest, false},
                          {-1, 0, false},            {kLowest, kLowest, false},
                          {kHighest, kHighest, false}, {-5, 5, false},
                          {100, 200, true},          {1, mcs::kMaxSamples, false},
                          {2147483646, kHighest, false}, {-2147450880, 2147352545, true}};
  uint16_t job_id = 0x6201;
  unsigned index = 0;
  for (const Range& range : ranges) {
    mcs::Job job = job_for(archive, job_id++);
    value_term(job, range.low, range.high, 0, range.negate);
    if (index % 3 == 1) spread_buckets(job, first, end, 200);
    if (index % 4 == 3) add_term(job, mcs::kTermTime, first + 100000, end - 99999);
    run_linear(bench, host, job, blocks);
    ++index;
  }
}

TB_TEST(linear_many_edges) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;

  std::vector<LinearPlan> plans;
  plans.push_back(LinearBuilder(3).run(0, 1).line(10, 1000).end());
  plans.push_back(LinearBuilder(3).run(10010, 1).line(-10, 1000).end());
  // every edge between the same two samples
  plans.push_back(LinearBuilder(3).run(-20000, 1).line(20000, 2).end());
  plans.push_back(LinearBuilder(3).run(40000, 1).line(-20000, 2).end());
  plans.push_back(LinearBuilder(3).run(0, 1).line(700, 15).line(-700, 15).line(333, 30).end());
  LinearMix mix;
  mix.centre = 5000;
  mix.spread = 6000;
  mix.max_slope = 3000;
  for (int k = 0; k < 6; ++k) {
    mix.target_samples = uint32_t(bench.random.range(300, 3000));
    plans.push_back(random_linear_plan(bench.random, mix));
  }
  chain_linear(plans, 4000000, 0);

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t first = plans.front().base_time;
  uint64_t end = linear_end(plans.back());

  // eight disjoint bands, sixteen edges inside the first lines
  auto bands = [](mcs::Job& job) {
    for (int i = 0; i < 8; ++i) {
      job.terms[i].kind = mcs::kTermValue;
      job.terms[i].low = uint32_t(1000 * i + 500);
      job.terms[i].high = uint32_t(1000 * i + 800);
    }
    job.term_count = 8;
  };
  uint16_t job_id = 0x6301;

  mcs::Job either = job_for(archive, job_id++);
  bands(either);
  either.product_count = 8;
  for (int i = 0; i < 8; ++i) either.products[i].use_mask = uint8_t(1u << i);
  {
    LinearStats stats = linear_stats(blocks, either);
    checks.check(stats.most_crossings == 16, format("a line crosses %llu edges, not 16 (test "
                                                    "construction)",
                                                    (unsigned long long)stats.most_crossings));
  }
  run_linear(bench, host, either, blocks);

  mcs::Job none = job_for(archive, job_id++);
  bands(none);
  none.products[0].use_mask = 0xff;
  none.products[0].negate_mask = 0xff;
  run_linear(bench, host, none, blocks);

  mcs::Job mixed = job_for(archive, job_id++);
  bands(mixed);
  mixed.product_count = 4;
  mixed.products[0] = {0x06, 0x04};
  mixed.products[1] = {0x29, 0x29};
  mixed.products[2] = {0x80, 0x00};
  mixed.products[3] = {0x50, 0x10};
  spread_buckets(mixed, first, end, 128);
  run_linear(bench, host, mixed, blocks);

  // nested ranges, rings from negated inner ones
  mcs::Job rings = job_for(archive, job_id++);
  for (int i = 0; i < 8; ++i) {
    rings.terms[i].kind = mcs::kTermValue;
    rings.terms[i].low = uint32_t(500 + 600 * i);
    rings.terms[i].high = uint32_t(9500 - 600 * i);
  }
  rings.term_count = 8;
  rings.product_count = 4;
  for (int p = 0; p < 4; ++p) rings.products[p] = {uint8_t(3u << (2 * p)), uint8_t(2u << (2 * p))};
  run_linear(bench, host, rings, blocks);

  // repeated bounds, so fewer distinct edges than terms
  mcs::Job repeated = job_for(archive, job_id++);
  value_term(repeated, 1500, 4800, 0);
  value_term(repeated, 1500, 2500, 1, true);
  value_term(repeated, 2501, 4800, 1);
  value_term(repeated, 7000, 7000, 2);
  value_term(repeated, 6999, 7001, 2, true);
  value_term(repeated, -1000, 1500, 2);
  add_term(repeated, mcs::kTermTime, first + 5000, end - 5000, 0);
  spread_buckets(repeated, first, end, 1024);
  run_linear(bench, host, repeated, blocks);

  mcs::Job timed = job_for(archive, job_id++);
  bands(timed);
  timed.terms[7].kind = mcs::kTermTime;
  timed.terms[7].low = first + 1001;
  timed.terms[7].high = linear_end(plans[3]) + 17;
  timed.product_count = 7;
  for (int i = 0; i < 7; ++i) timed.products[i].use_mask = uint8_t((1u << i) | 0x80);
  run_linear(bench, host, timed, blocks);
}

TB_TEST(linear_cut_coincide) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;

  struct Shape {
    uint64_t step;
    int32_t start, slope;
  };
  const Shape shapes[] = {{10, 100, 7}, {3, 5000, -11}, {1000, -3000, 250},
                          {1, 0, 1},    {7, 40, -1},    {64, -90000, 5000}};
  constexpr uint32_t kCount = 20;
  std::vector<LinearPlan> plans;
  for (const Shape& shape : shapes) {
    plans.push_back(
        LinearBuilder(shape.step).run(shape.start, 1).line(shape.slope, kCount).run(shape.start, 2).end());
  }
  // the bucket case of the review: origin 0, width 4, value 0 by 1 for 8 at 0 to 7
  plans.push_back(LinearBuilder().line(1, 8).end());
  chain_linear(plans, 5000000, 0);
  plans.back().base_time = 0;
  std::vector<LinearPlan> first_plans(plans.begin(), plans.end() - 1);
  std::vector<LinearPlan> bucket_plans(plans.end() - 1, plans.end());

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, first_plans, blocks, 0x100000);
  std::vector<LinearBlock> bucket_blocks;
  mcs::Archive bucket_archive = store_linear(bench, bucket_plans, bucket_blocks, 0x800000);

  {
    mcs::Job job = job_for(bucket_archive, 0x6400);
    value_term(job, 1, 4, 0);
    value_term(job, 5, 8, 1);
    job.bucket_count = 2;
    job.bucket_origin = 0;
    job.bucket_width = 4;
    JobRun& run = run_linear(bench, host, job, bucket_blocks);
    const std::vector<mcs::Bucket>& buckets = run.expected.buckets;
    checks.check(buckets.size() == 2 && buckets[0].count == 4 && buckets[1].count == 4,
                 "model: four samples in each bucket (test construction)");
  }

  uint16_t job_id = 0x6401;
  uint64_t same_time = 0;
  uint64_t same_bucket = 0;
  for (uint32_t k = 0; k < first_plans.size(); ++k) {
    const Shape& shape = shapes[k];
    uint64_t base = first_plans[k].base_time;
    auto sample_value = [&](uint32_t c) { return int64_t(shape.start) + int64_t(c) * shape.slope; };
    auto sample_time = [&](uint32_t c) { return base + uint64_t(c) * shape.step; };
    bool rising = shape.slope > 0;
    for (uint32_t c : {1u, 2u, 11u, 20u}) {
      // 0: edges on the samples, 1: edges between samples, 2: time and bucket one sample later
      for (unsigned variant = 0; variant < 3; ++variant) {
        if (variant == 1 && c == 1) continue;
        int64_t edge = sample_value(c);
        if (variant == 1 && std::abs(shape.slope) > 1) edge -= rising ? 1 : -1;
        uint32_t timed = variant == 2 ? std::min(c + 1, kCount) : c;
        uint64_t time_edge = sample_time(timed);
        if (variant == 1 && shape.step > 1) time_edge -= shape.step - 1;

        // a rising line meets the low bound, a falling one the high bound
        mcs::Job job = job_over(archive, job_id++, k, 1);
        if (rising) {
          value_term(job, edge, kHighest);
        } else {
          value_term(job, kLowest, edge);
        }
        add_term(job, mcs::kTermTime, time_edge, ~uint64_t(0));
        job.bucket_count = 8;
        job.bucket_width = shape.step * 3;
        job.bucket_origin = time_edge - job.bucket_width;
        LinearStats stats = linear_stats(blocks, job, k, 1);
        same_time += stats.time_value_same;
        same_bucket += stats.bucket_value_same;
        run_linear(bench, host, job, blocks, k);
      }
    }
  }
  std::printf("time edges at a value cut %llu, bucket edges at a value cut %llu\n",
              (unsigned long long)same_time, (unsigned long long)same_bucket);
  checks.check(same_time > 0 && same_bucket > 0,
               "time and bucket edges at the index of a value cut (test construction)");
}

TB_TEST(linear_sum_extreme) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;
  bench.set_watchdog(100000);
  uint32_t count = uint32_t(bench.plusarg("blocks", 1024));

  // blocks of 65,535 samples at the ends of the range, in three shapes each
  auto make = [&](bool top, uint64_t window_base, std::vector<LinearBlock>& kept) {
    int32_t edge = top ? kHighest : kLowest;
    int32_t inward = top ? -1 : 1;
    std::vector<LinearPlan> shapes = {
        LinearBuilder().run(edge, 1).line(0, mcs::kMaxSamples - 1).end(),
        LinearBuilder().run(edge + inward * int32_t(mcs::kMaxSamples - 1), 1).line(-inward, mcs::kMaxSamples - 1).end(),
        LinearBuilder().run(edge, 1).line(inward, mcs::kMaxSamples - 1).end()};
    std::vector<LinearBlock> encoded;
    for (const LinearPlan& shape : shapes) encoded.push_back(encode_linear(shape));
    mcs::Archive archive;
    archive.value_int = true;
    archive.tag = 0x54534554u;
    archive.window_base = archive.directory_addr = window_base;
    uint64_t base = 6000000000ull;
    for (uint32_t k = 0; k < count; ++k) {
      const LinearBlock& block = encoded[k % 3];
      mcs::Header header = block.header;
      header.magic = mcs::kBlockMagic;
      header.tag = archive.tag;
      header.base_time = base;
      archive.headers.push_back(header);
      archive.payloads.push_back(block.payload);
      if (k < 3) {
        LinearPlan plan = shapes[k];
        plan.base_time = base;
        kept.push_back(encode_linear(plan));
      }
      base += mcs::kMaxSamples;
    }
    archive.repack();
    archive.store(bench.memory);
    check_linear_samples(checks, archive, kept, {0, 1, 2});
    return archive;
  };

  const double limit = 9223372036854775808.0;
  uint16_t job_id = 0x6501;
  for (bool top : {true, false}) {
    std::vector<LinearBlock> kept;
    mcs::Archive archive = make(top, top ? 0x50000000 : 0x58000000, kept);
    mcs::Job job = job_for(archive, job_id++);
    JobRun& run = run_compared(bench, host, job);
    const mcs::Aggregates& model = run.expected.aggregates;
    std::printf("%u blocks at the %s end: sum %lld in the model, %.6f of 2^63, overflow %d\n",
                count, top ? "top" : "bottom", (long long)model.sum,
                double(model.sum) / limit, int(model.sum_overflow));
    checks.check(!model.sum_overflow && (top ? model.sum > 0 : model.sum < 0),
                 "model sum without overflow (test construction)");

    // a value term that cuts every falling or rising line, and a time term inside a line
    if (top) {
      mcs::Job cut = job_over(archive, job_id++, 0, std::min<uint32_t>(count, 128));
      value_term(cut, kHighest - 30000, kHighest);
      add_term(cut, mcs::kTermTime, archive.headers[1].base_time + 12345, ~uint64_t(0));
      run_compared(bench, host, cut);
    }
  }
}

TB_TEST(linear_aggregates) {
  Host host(bench);
  start(bench, host);

  std::vector<LinearPlan> plans;
  plans.push_back(LinearBuilder(3).run(500, 3).line(-10, 30).line(10, 30).run(480, 2).end());
  plans.push_back(LinearBuilder(5).run(200, 1).line(7, 40).line(-7, 40).end());
  plans.push_back(LinearBuilder(2).run(600, 1).line(-13, 20).quality(50).line(13, 20).end());
  plans.push_back(LinearBuilder(4).run(600, 2).line(0, 10).line(-1, 5).line(1, 5).end());
  plans.push_back(LinearBuilder(1).line(450, 1).line(-250, 1).line(100, 4).line(-1, 3).end());
  LinearMix mix;
  mix.centre = 400;
  mix.spread = 300;
  mix.max_slope = 60;
  for (int k = 0; k < 5; ++k) {
    mix.target_samples = uint32_t(bench.random.range(100, 800));
    plans.push_back(random_linear_plan(bench.random, mix));
  }
  plans.push_back(LinearBuilder(3).run(300, 1).line(25, 8).line(-25, 8).end());
  chain_linear(plans, 6000000, 0);

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t first = plans.front().base_time;
  uint64_t end = linear_end(plans.back());
  uint16_t job_id = 0x6601;

  mcs::Job middle = job_for(archive, job_id++);
  value_term(middle, 300, 450);
  run_linear(bench, host, middle, blocks);

  mcs::Job ties = job_for(archive, job_id++);
  value_term(ties, 200, 200);
  value_term(ties, 600, 600, 1);
  run_linear(bench, host, ties, blocks);

  mcs::Job low = job_for(archive, job_id++);
  value_term(low, kLowest, 250);
  spread_buckets(low, first, end, 50);
  run_linear(bench, host, low, blocks);

  mcs::Job high = job_for(archive, job_id++);
  value_term(high, 480, kHighest);
  add_term(high, mcs::kTermTime, plans[0].base_time + 40, plans[3].base_time + 29);
  spread_buckets(high, first + 13, end, 333);
  run_linear(bench, host, high, blocks);

  mcs::Job outer = job_for(archive, job_id++);
  value_term(outer, 250, 480, 0, true);
  add_term(outer, mcs::kTermQuality, 0, 100);
  run_linear(bench, host, outer, blocks);

  mcs::Job everything = job_for(archive, job_id++);
  spread_buckets(everything, first, end, 1024);
  run_linear(bench, host, everything, blocks);
}

TB_TEST(linear_join) {
  Host host(bench);
  start(bench, host);

  // bases set by hand: a gap of one, an overlap inside the last step, or back to back
  std::vector<LinearPlan> plans;
  std::vector<int64_t> gaps;
  auto add = [&](LinearPlan plan, int64_t gap) {
    plans.push_back(plan);
    gaps.push_back(gap);
  };
  // an interval across a line, a run and a line inside one block, open at its end
  add(LinearBuilder(2).run(0, 2).line(10, 20).run(200, 5).line(-10, 10).end(), 0);
  add(LinearBuilder(2).line(100, 3).line(-50, 10).end(), 0);
  // five blocks of lines only, all matching, back to back
  for (int k = 0; k < 5; ++k) {
    add(LinearBuilder(3).line(300, 1).line(7, 30).line(-7, 30).line(2, 11).end(), 0);
  }
  // a gap of one nanosecond, then an overlap
  add(LinearBuilder(10).line(500, 2).line(-3, 9).end(), 1);
  add(LinearBuilder(10).line(480, 1).line(4, 12).end(), -9);
  add(LinearBuilder(10).line(470, 1).line(-1, 5).end(), -5);
  // a block whose last sample leaves the range, then one that starts inside it
  add(LinearBuilder(4).run(600, 2).line(100, 5).end(), 0);
  add(LinearBuilder(4).line(900, 1).line(-100, 4).end(), 0);
  // a block that starts outside the range and enters it at its second sample
  add(LinearBuilder(4).line(2000, 1).line(-500, 4).end(), 0);

  uint64_t base = 7000000;
  for (size_t k = 0; k < plans.size(); ++k) {
    base = uint64_t(int64_t(base) + gaps[k]);
    plans[k].base_time = base;
    base = linear_end(plans[k]);
  }
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t first = plans.front().base_time;
  uint64_t end = linear_end(plans.back());
  uint16_t job_id = 0x6701;

  mcs::Job band = job_for(archive, job_id++);
  value_term(band, 50, 1000);
  run_linear(bench, host, band, blocks);

  mcs::Job bucketed = job_for(archive, job_id++);
  value_term(bucketed, 50, 1000);
  spread_buckets(bucketed, first, end, 97);
  run_linear(bench, host, bucketed, blocks);

  mcs::Job window = job_for(archive, job_id++);
  value_term(window, 50, 1000);
  add_term(window, mcs::kTermTime, plans[1].base_time + 3, plans[5].base_time + 100);
  run_linear(bench, host, window, blocks);

  mcs::Job outside = job_for(archive, job_id++);
  value_term(outside, 150, 350, 0, true);
  run_linear(bench, host, outside, blocks);
}

TB_TEST(linear_mixed) {
  Host host(bench);
  start(bench, host);

  std::vector<LinearPlan> plans;
  plans.push_back(LinearBuilder(7)
                      .run(100, 3)
                      .line(5, 10)
                      .literal({160, 140, 155})
                      .step(13)
                      .line(-3, 20)
                      .quality(40)
                      .run(90, 2)
                      .line(2, 8)
                      .step(1)
                      .literal({-5})
                      .line(4, 30)
                      .quality(200)
                      .line(0, 3)
                      .end());
  plans.push_back(LinearBuilder(2)
                      .literal({1000, -1000, 5})
                      .line(50, 21)
                      .literal({1060, 1070})
                      .line(-20, 50)
                      .step(1u << 20)
                      .line(1, 2)
                      .end());
  plans.push_back(LinearBuilder().quality(17).line(3, 3).run(9, 1).line(-3, 3).end());
  const std::pair<int32_t, int32_t> bands[] = {{0, 2000}, {0, 200000}, {-1000000, 300}};
  for (int k = 0; k < 12; ++k) {
    LinearMix mix;
    mix.line_probability = 0.3 + 0.05 * k;
    mix.literal_probability = 0.06;
    mix.centre = bands[k % 3].first;
    mix.spread = bands[k % 3].second;
    mix.max_slope = std::max(1, bands[k % 3].second / 50);
    mix.target_samples = uint32_t(bench.random.range(200, 4000));
    plans.push_back(random_linear_plan(bench.random, mix));
  }
  chain_linear(plans, 8000000, 0);
  for (size_t k = 7; k < plans.size(); ++k) plans[k].base_time += 4321;

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t first = plans.front().base_time;
  uint64_t end = linear_end(plans.back());
  uint16_t job_id = 0x6801;

  mcs::Job everything = job_for(archive, job_id++);
  spread_buckets(everything, first, end, 16);
  run_linear(bench, host, everything, blocks);

  mcs::Job ranged = job_for(archive, job_id++);
  value_term(ranged, 100, 1500);
  add_term(ranged, mcs::kTermTime, plans[1].base_time + 17, linear_end(plans[9]) - 5);
  spread_buckets(ranged, first, end, 100);
  run_linear(bench, host, ranged, blocks);

  mcs::Job negated = job_for(archive, job_id++);
  value_term(negated, -50000, 50000, 0, true);
  add_term(negated, mcs::kTermQuality, 30, 220, 1);
  value_term(negated, 140, 160, 1);
  spread_buckets(negated, first, end, 1024);
  run_linear(bench, host, negated, blocks);

  mcs::Job middle = job_for(archive, job_id++);
  middle_value_term(middle, archive);
  run_linear(bench, host, middle, blocks);
}

namespace {

struct FaultCase {
  uint32_t block;
  uint8_t status;
  uint32_t offset;
  const char* point;
};

struct FaultArchive {
  mcs::Archive archive;
  std::vector<LinearBlock> blocks;
  std::vector<FaultCase> cases;
  mcs::Faults faults;
  mcs::Archive floats;
  FaultCase float_case;
};

FaultArchive build_faults(Bench& bench) {
  FaultArchive out;
  std::vector<LinearPlan> plans;
  // edits before the headers are sealed, or after, for read errors and a stale block CRC
  struct Planned {
    uint32_t block;
    uint8_t status;
    const char* point;
    bool late;
    std::function<uint32_t(FaultArchive&, uint32_t)> edit;
  };
  std::vector<Planned> planned;
  LinearMix mix;
  mix.target_samples = 300;
  mix.spread = 5000;
  auto good = [&] { plans.push_back(random_linear_plan(bench.random, mix)); };
  auto add = [&](LinearPlan plan, uint8_t status, const char* point, bool late,
                 std::function<uint32_t(FaultArchive&, uint32_t)> edit) {
    good();
    planned.push_back({uint32_t(plans.size()), status, point, late, edit});
    plans.push_back(plan);
  };
  auto part_offset = [](uint32_t part) {
    return [part](FaultArchive& archive, uint32_t block) { return archive.blocks[block].offsets[part]; };
  };
  auto header = [](FaultArchive& archive, uint32_t block) -> mcs::Header& {
    return archive.archive.headers[block];
  };

  // varints past their limits
  add(LinearBuilder(2).run(100, 2).raw({0x06, 0x80, 0x80, 0x80, 0x80, 0x81, 0x01}).end(),
      mcs::kStatusBadVarint, "linear_fault_slope_varint", false, part_offset(2));
  add(LinearBuilder(2).run(100, 2).raw({0x06, 0xff, 0xff, 0xff, 0xff, 0x10, 0x01}).end(),
      mcs::kStatusBadVarint, "linear_fault_slope_varint", false, part_offset(2));
  add(LinearBuilder(2).run(100, 2).raw({0x06, 0x04, 0x81, 0x80, 0x80, 0x00}).end(),
      mcs::kStatusBadVarint, "linear_fault_count_varint", false, part_offset(2));

  // counts
  add(LinearBuilder(2).run(100, 2).line(5, 0).run(50, 1).end(), mcs::kStatusZeroCount,
      "linear_fault_zero_count", false, part_offset(2));
  add(LinearBuilder(2).run(100, 2).line(3, 10).run(50, 3).end(), mcs::kStatusCountOverflow,
      "linear_fault_count_overflow", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).sample_count = 7;
        return archive.blocks[block].offsets[2];
      });
  add(LinearBuilder(2).run(100, 2).raw({0x06, 0x04, 0x80, 0x80, 0x04}).end(),
      mcs::kStatusCountOverflow, "linear_fault_count_overflow", false, part_offset(2));

  // first or last sample outside the header's range
  add(LinearBuilder(2).line(5, 10).run(20, 3).end(), mcs::kStatusValueRange,
      "linear_fault_value_first", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).min_value = 10;
        return archive.blocks[block].offsets[1];
      });
  add(LinearBuilder(2).line(-5, 10).run(-20, 3).end(), mcs::kStatusValueRange,
      "linear_fault_value_first", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).max_value = uint32_t(-10);
        return archive.blocks[block].offsets[1];
      });
  add(LinearBuilder(2).run(500, 2).line(-10, 5).run(600, 1).end(), mcs::kStatusValueRange,
      "linear_fault_value_last", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).min_value = 455;
        return archive.blocks[block].offsets[2];
      });
  add(LinearBuilder(2).run(500, 2).line(10, 5).run(400, 1).end(), mcs::kStatusValueRange,
      "linear_fault_value_last", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).max_value = 545;
        return archive.blocks[block].offsets[2];
      });

  // exact values past the 32-bit range, which a wrapping sum would bring back inside it
  auto full_range = [&](uint32_t part) {
    return [&header, part](FaultArchive& archive, uint32_t block) {
      header(archive, block).min_value = uint32_t(kLowest);
      header(archive, block).max_value = uint32_t(kHighest);
      return archive.blocks[block].offsets[part];
    };
  };
  add(LinearBuilder(2).run(kHighest - 10, 1).line(5, 3).end(), mcs::kStatusValueRange,
      "linear_fault_value_wrap", false, full_range(2));
  add(LinearBuilder(2).run(kLowest + 10, 1).line(-5, 3).end(), mcs::kStatusValueRange,
      "linear_fault_value_wrap", false, full_range(2));
  add(LinearBuilder(1).line(65537, mcs::kMaxSamples).end(), mcs::kStatusValueRange,
      "linear_fault_value_wrap", false, full_range(1));

  // quality above the highest and below the lowest
  add(LinearBuilder(3).quality(100).run(10, 2).quality(200).line(3, 5).end(),
      mcs::kStatusQualityRange, "linear_fault_quality", false,
      [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).quality_high = 150;
        return archive.blocks[block].offsets[4];
      });
  add(LinearBuilder(3).quality(100).run(10, 2).quality(20).line(-3, 4).end(),
      mcs::kStatusQualityRange, "linear_fault_quality", false,
      [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).quality_low = 50;
        return archive.blocks[block].offsets[4];
      });

  // the next block's base inside the line
  add(LinearBuilder(10).run(0, 2).line(4, 30).end(), mcs::kStatusTimeOrder,
      "linear_fault_time_next", false, [&](FaultArchive& archive, uint32_t block) {
        const LineSite& line = archive.blocks[block].lines[0];
        header(archive, block + 1).base_time = line.first_time + 19 * line.step;
        return line.offset;
      });

  // the payload length inside the tag, the slope and the count
  for (uint32_t cut : {1u, 2u, 3u, 4u}) {
    add(LinearBuilder(2).run(7, 2).line(-300, 20, 0).line(1, 200).end(), mcs::kStatusTruncated,
        "linear_fault_truncated", false, [cut](FaultArchive& archive, uint32_t block) {
          uint32_t offset = archive.blocks[block].lines[cut < 4 ? 0 : 1].offset;
          archive.archive.payloads[block].resize(offset + (cut < 4 ? cut : 2));
          return offset;
        });
  }

  // read errors in a run of lines, one on the beat where a line goes on
  for (unsigned which = 0; which < 2; ++which) {
    LinearBuilder block(3);
    block.run(0, 1);
    for (int i = 0; i < 200; ++i) block.line(i % 2 ? -(70 + i) : 70 + i, uint32_t(3 + i % 5));
    add(block.end(), mcs::kStatusPayloadReadError, "linear_fault_read_error", true,
        [&bench, which](FaultArchive& archive, uint32_t block) {
          const LinearBlock& encoded = archive.blocks[block];
          uint64_t base = payload_addr(archive.archive, block);
          // a line across a beat boundary, on an even beat for SLVERR and an odd one for DECERR
          for (const LineSite& line : encoded.lines) {
            uint32_t next_beat = (line.offset / 32 + 1) * 32;
            if (line.offset < 64 || line.offset + line.bytes <= next_beat) continue;
            uint64_t beat = base + next_beat;
            if (((beat >> 5) & 1) != which) continue;
            archive.faults.bad_beats.insert(beat);
            bench.axi.options.read_errors.insert(beat);
            return next_beat;
          }
          return 0u;
        });
  }

  // a slope changed after sealing, which still decodes inside the range
  add(LinearBuilder(2).run(600, 1).run(500, 1).line(2, 3).end(), mcs::kStatusCrcMismatch,
      "linear_fault_crc", true, [](FaultArchive& archive, uint32_t block) {
        std::vector<uint8_t>& payload = archive.archive.payloads[block];
        payload[archive.blocks[block].lines[0].offset + 1] = 0x06;
        return uint32_t(payload.size());
      });

  // fewer samples than the header's count
  add(LinearBuilder(2).run(5, 2).line(1, 4).end(), mcs::kStatusSampleCount,
      "linear_fault_sample_count", false, [&](FaultArchive& archive, uint32_t block) {
        header(archive, block).sample_count += 3;
        return archive.blocks[block].offsets[3];
      });
  good();

  // a line past 2^64 - 1, in the last block
  planned.push_back({uint32_t(plans.size()), mcs::kStatusTimeOrder, "linear_fault_time_end", false,
                     part_offset(2)});
  plans.push_back(LinearBuilder(100).run(0, 1).line(1, 10).end());
  chain_linear(plans, 100000000, 0);
  plans.back().base_time = ~uint64_t(0) - 999;

  out.archive = linear_archive(plans, out.blocks, 0x100000);
  std::vector<uint32_t> offsets(planned.size());
  for (size_t i = 0; i < planned.size(); ++i) {
    if (!planned[i].late) offsets[i] = planned[i].edit(out, planned[i].block);
  }
  out.archive.repack();
  for (size_t i = 0; i < planned.size(); ++i) {
    if (planned[i].late) offsets[i] = planned[i].edit(out, planned[i].block);
  }
  fit_window(out.archive);
  for (size_t i = 0; i < planned.size(); ++i) {
    out.cases.push_back({planned[i].block, planned[i].status, offsets[i], planned[i].point});
  }

  // tag 0x06 in a binary32 block
  std::vector<LinearPlan> float_plans = {
      LinearBuilder(2).run(int32_t(float_bits(1.0f)), 3).end(),
      LinearBuilder(2).run(int32_t(float_bits(2.0f)), 2).raw({0x06, 0x02, 0x03}).end(),
      LinearBuilder(2).run(int32_t(float_bits(3.0f)), 3).end()};
  chain_linear(float_plans, 200000000, 0);
  std::vector<LinearBlock> float_blocks;
  out.floats = linear_archive(float_plans, float_blocks, 0x4000000, false);
  out.float_case = {1, mcs::kStatusUnknownSegment, float_blocks[1].offsets[2],
                    "linear_fault_float_tag"};
  return out;
}

// the model's reading of each fault against the one planned, then the design against the model
void check_cases(Bench& bench, const JobRun& run, const std::vector<FaultCase>& cases,
                 uint32_t first_block = 0) {
  for (const FaultCase& fault : cases) {
    if (fault.block < first_block || fault.block - first_block >= run.job.block_count) continue;
    uint32_t index = fault.block - first_block;
    uint8_t want = run.expected.status[index];
    uint32_t offset = run.expected.offset[index];
    bench.checks.check(want == fault.status && offset == fault.offset,
                       format("model reads block %u as %s at %u, planned %s at %u (test "
                              "construction)",
                              fault.block, mcs::status_name(want), offset,
                              mcs::status_name(fault.status), fault.offset));
    uint8_t got = bench.memory.read_u8(run.job.status_addr + index);
    if (got == want && want == fault.status) cover(fault.point);
  }
}

}  // namespace

TB_TEST(linear_faults) {
  Host host(bench);
  start(bench, host);
  FaultArchive faults = build_faults(bench);
  store_raw(bench, faults.archive);
  store_raw(bench, faults.floats);
  std::printf("%zu faults in %zu blocks\n", faults.cases.size(), faults.archive.headers.size());

  mcs::Job job = job_for(faults.archive, 0x6901);
  value_term(job, -2000, 3000);
  JobRun& run = run_linear(bench, host, job, faults.blocks, 0, faults.faults);
  check_cases(bench, run, faults.cases);

  mcs::Job everything = job_for(faults.archive, 0x6902);
  JobRun& all = run_compared(bench, host, everything, faults.faults);
  check_cases(bench, all, faults.cases);

  mcs::Job floats = job_for(faults.floats, 0x6903);
  JobRun& float_run = run_compared(bench, host, floats);
  check_cases(bench, float_run, {faults.float_case});
}

TB_TEST(linear_faults_abort) {
  Host host(bench);
  start(bench, host);
  FaultArchive faults = build_faults(bench);
  store_raw(bench, faults.archive);
  store_raw(bench, faults.floats);

  // one job per fault over the good block before it, the fault and the block after it
  uint16_t job_id = 0x6a00;
  uint32_t total = uint32_t(faults.archive.headers.size());
  for (const FaultCase& fault : faults.cases) {
    mcs::Job job = job_over(faults.archive, job_id++, fault.block - 1,
                            std::min<uint32_t>(3, total - (fault.block - 1)));
    job.abort_on_error = true;
    value_term(job, -100000, 100000);
    JobRun& run = run_compared(bench, host, job, faults.faults);
    bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted,
                       format("model code of the job over block %u (test construction)",
                              fault.block));
    check_cases(bench, run, {fault}, fault.block - 1);
  }

  mcs::Job whole = job_for(faults.archive, job_id++);
  whole.abort_on_error = true;
  run_compared(bench, host, whole, faults.faults);

  mcs::Job floats = job_for(faults.floats, job_id++);
  floats.abort_on_error = true;
  JobRun& float_run = run_compared(bench, host, floats);
  check_cases(bench, float_run, {faults.float_case});
}

TB_TEST(linear_abort) {
  Host host(bench);
  start(bench, host);
  std::vector<LinearPlan> plans = crossing_plans(bench.random, 30, 6000, 600000000);
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);

  uint64_t payload_reads = 0;
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low) ++payload_reads;
  };

  // after the first payload reads, then once 3 and 12 candidates have their status
  uint16_t job_id = 0x6b01;
  for (unsigned depth : {0u, 3u, 12u}) {
    mcs::Job job = job_for(archive, job_id++);
    crossing_band(job);
    cover_linear(linear_stats(blocks, job));
    JobRun& run = host.submit(job);
    uint64_t start_reads = payload_reads;
    auto statuses = [&] {
      unsigned written = 0;
      for (uint32_t k = 0; k < run.job.block_count; ++k) {
        uint64_t addr = run.job.status_addr + k;
        written += bench.writes.status_writes(addr) != 0 &&
                   bench.memory.read_u8(addr) != mcs::kStatusPruned;
      }
      return written;
    };
    bench.wait([&] { return payload_reads >= start_reads + 2 && statuses() >= depth; }, 400000,
               "payload reads and status bytes");
    bench.tick(uint32_t(bench.random.range(20, 200)));
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run);
    std::printf("abort after %u status bytes: %s\n", depth, describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after abort");
    check_cut_short(bench, host, run, mcs::kJobAborted);
  }
  bench.axi.on_read = nullptr;

  mcs::Job after = job_for(archive, job_id++);
  crossing_band(after);
  run_linear(bench, host, after, blocks);
}

TB_TEST(linear_job_start) {
  Host host(bench);
  start(bench, host);
  std::vector<LinearPlan> plans = crossing_plans(bench.random, 24, 8000, 700000000);
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);

  // the next job's edges differ, and its first lines cross them at once
  std::vector<LinearPlan> next_plans;
  next_plans.push_back(LinearBuilder(2).run(-600, 1).line(97, 13).line(-89, 13).end());
  next_plans.push_back(LinearBuilder(2).line(310, 2).line(-200, 3).end());
  LinearMix mix;
  mix.spread = 1000;
  mix.max_slope = 400;
  for (int k = 0; k < 6; ++k) next_plans.push_back(random_linear_plan(bench.random, mix));
  chain_linear(next_plans, 800000000, 0);
  std::vector<LinearBlock> next_blocks;
  mcs::Archive next_archive = store_linear(bench, next_plans, next_blocks, 0x2000000);

  uint64_t payload_reads = 0;
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  uint64_t payload_high = archive.window_base + archive.window_size;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low && addr < payload_high) ++payload_reads;
  };

  uint16_t job_id = 0x6c01;
  for (uint64_t depth : {4u, 40u}) {
    mcs::Job first = job_for(archive, job_id++);
    crossing_band(first);
    mcs::Job second = job_for(next_archive, job_id++);
    value_term(second, -100, 150);
    value_term(second, 300, 420, 1);
    spread_buckets(second, next_plans.front().base_time, linear_end(next_plans.back()), 32);
    prepare_area(host, second);
    cover_linear(linear_stats(blocks, first));
    cover_linear(linear_stats(next_blocks, second));
    JobRun& run = host.submit(first, mcs::Faults(), false);
    JobRun& next = host.submit(second, mcs::Faults(), false);
    host.ring_doorbell();
    uint64_t start_reads = payload_reads;
    bench.wait([&] { return payload_reads >= start_reads + depth; }, 400000, "payload reads");
    bench.tick(uint32_t(bench.random.range(20, 300)));
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run);
    host.wait_done(next);
    std::printf("%s\n%s\n", describe(run.completion).c_str(), describe(next.completion).c_str());
    check_cut_short(bench, host, run, mcs::kJobAborted);
    check_run(host, next);
  }
  bench.axi.on_read = nullptr;

  mcs::Job after = job_for(archive, job_id++);
  crossing_band(after);
  run_linear(bench, host, after, blocks);
}

TB_TEST(linear_reset) {
  std::vector<LinearPlan> plans = crossing_plans(bench.random, 24, 8000, 900000000);
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;

  for (unsigned round = 0; round < 3; ++round) {
    // reset while the lanes hold crossing lines
    unsigned depth = 4 + 20 * round;
    {
      Layout layout;
      layout.job_area = 0x40000000 + 0x2000000 * uint64_t(round);
      Host busy(bench, layout);
      start(bench, busy);
      random_traffic(bench, 0.2);
      unsigned payload_reads = 0;
      bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
        if (addr >= payload_low) ++payload_reads;
      };
      mcs::Job job = job_for(archive, uint16_t(0x6d01 + 2 * round));
      crossing_band(job);
      busy.submit(job);
      bench.wait([&] { return payload_reads >= depth; }, 400000, "payload reads");
      bench.tick(uint32_t(bench.random.range(10, 300)));
      bench.axi.on_read = nullptr;
      bench.assert_reset();
      bench.tick(5);
      bench.release_reset();
    }

    // a clean job from the first cycles after release
    bench.writes.clear();
    bench.writes.clear_status_counts();
    Layout layout;
    layout.job_area = 0x41000000 + 0x2000000 * uint64_t(round);
    Host fresh(bench, layout);
    fresh.configure();
    mcs::Job again = job_for(archive, uint16_t(0x6d02 + 2 * round));
    crossing_band(again);
    value_term(again, 9000, 12000, 1);
    spread_buckets(again, plans.front().base_time, linear_end(plans.back()), 128);
    run_linear(bench, fresh, again, blocks);
    std::printf("reset after %u payload reads, then a clean job\n", depth);
  }
}

namespace {

uint64_t padded_length(const mcs::Archive& archive, uint32_t block) {
  return (archive.headers[block].payload_length + 31) & ~uint64_t(31);
}

}  // namespace

TB_TEST(linear_watchdog) {
  // the smallest limit a healthy block passes under the memory model
  MemoryOptions& options = bench.axi.options;
  options.read_latency = 200;
  options.latency_jitter = 0;
  const uint32_t limit = options.read_latency + 16 * 32;
  Host host(bench);
  host.layout.watchdog = limit;
  start(bench, host);
  bench.set_watchdog(400000);
  Checks& checks = bench.checks;

  // two blocks of lines that cross both edges, far longer to decode than the limit
  std::vector<LinearPlan> plans;
  for (int32_t slope : {35, 7}) {
    LinearBuilder block(3);
    block.run(-2 * slope, 3);
    for (uint32_t i = 0; i < 5000; ++i) block.line(i % 2 ? -slope : slope, 4);
    plans.push_back(block.end());
  }
  plans.insert(plans.begin(), LinearBuilder(3).run(0, 2).end());
  plans.push_back(LinearBuilder(3).run(0, 2).end());
  chain_linear(plans, 500000000, 0);
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);
  std::printf("WATCHDOG %u, payloads of %u and %u bytes\n", limit, archive.headers[1].payload_length,
              archive.headers[2].payload_length);

  mcs::Job job = job_for(archive, 0x6e01);
  value_term(job, -30, 30);
  JobRun& run = run_linear(bench, host, job, blocks);
  for (uint32_t k = 0; k < archive.headers.size(); ++k) {
    checks.equal(run.expected.status[k], mcs::kStatusOk,
                 format("model status of block %u (test construction)", k));
  }

  // a long head block keeps the other lanes' records, whose blocks end in lines across both
  // edges, while the payloads after them are held past the limit and below the read timeout
  uint16_t job_id = 0x6e02;
  for (uint32_t round = 0; round < 3; ++round) {
    std::vector<LinearPlan> held_plans;
    LinearBuilder head(1);
    head.run(-70, 3);
    for (uint32_t i = 0; i < 6000; ++i) head.line(i % 2 ? -35 : 35, 4);
    held_plans.push_back(head.end());
    for (uint32_t k = 0; k < 7; ++k) {
      LinearBuilder block(2);
      block.run(-100, 1);
      uint32_t records = 120 + 3 * k + 9 * round;
      for (uint32_t i = 0; i < records; ++i) block.run(0, 1).run(100, 1);
      block.line(-40, 5).line(40, 5).line(-40, 5);
      held_plans.push_back(block.end());
    }
    for (uint32_t k = 0; k < 16; ++k) {
      held_plans.push_back(LinearBuilder(2).run(-90, 1).line(30, 6).line(-30, 6).end());
    }
    chain_linear(held_plans, 600000000 + 100000000 * uint64_t(round), 0);
    std::vector<LinearBlock> held_blocks;
    mcs::Archive held_archive =
        store_linear(bench, held_plans, held_blocks, 0x2000000 + 0x1000000 * uint64_t(round));

    // blocks 8 to 15 are held, each payload a single burst
    std::vector<uint32_t> held;
    for (uint32_t k = 8; k < 16; ++k) held.push_back(k);
    options.hold_low = payload_addr(held_archive, held.front());
    options.hold_high = payload_addr(held_archive, held.back()) + padded_length(held_archive, held.back());
    options.hold_cycles = 3 * limit;
    bench.axi.clear_hold_marks();

    mcs::Job queued = job_for(held_archive, job_id++);
    value_term(queued, -10, 10);
    prepare_area(host, queued);
    cover_linear(linear_stats(held_blocks, queued));
    JobRun& held_run = host.submit(queued);
    host.wait_done(held_run);
    options.hold_low = options.hold_high = options.hold_cycles = 0;
    std::printf("%s\n", describe(held_run.completion).c_str());

    // the specification leaves open which held blocks reach the limit, since that depends on
    // when each becomes its lane's decoding block, so each may end OK or WATCHDOG and the model
    // is run with the design's choice; everything else is compared
    mcs::Faults faults;
    unsigned timed_out = 0;
    for (uint32_t block : held) {
      uint8_t got = bench.memory.read_u8(held_run.job.status_addr + block);
      checks.check(got == mcs::kStatusOk || got == mcs::kStatusWatchdog,
                   format("held block %u ends %s, not OK or WATCHDOG", block, mcs::status_name(got)));
      if (got == mcs::kStatusWatchdog) {
        faults.watchdog_blocks[block] = 0;
        ++timed_out;
      }
    }
    std::printf("round %u: %u of %zu held blocks ended WATCHDOG\n", round, timed_out, held.size());
    if (timed_out) cover("linear_watchdog_behind_crossing");
    held_run.faults = faults;
    mcs::Expected expected = host.reference(held_run);
    // a timed-out block's bursts need not all be issued
    expected.payload_bytes_max = std::max(expected.payload_bytes_max, expected.payload_bytes);
    for (const auto& entry : faults.watchdog_blocks) {
      expected.payload_bytes -= padded_length(held_archive, entry.first);
    }
    check_run(host, held_run, expected);
    checks.equal(bench.read(reg::kStatus) & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
                 "no read timeout while payloads were held");

    mcs::Job after = job_for(held_archive, job_id++);
    value_term(after, -10, 10);
    run_linear(bench, host, after, held_blocks);
  }
}

namespace {

// value, time and quality terms drawn around the archive's values
void random_linear_predicate(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  const mcs::Header& first = archive.headers.front();
  const mcs::Header& last = archive.headers.back();
  job.term_count = uint8_t(random.range(1, 6));
  for (unsigned t = 0; t < job.term_count; ++t) {
    mcs::Term& term = job.terms[t];
    uint64_t pick = random.below(10);
    term.kind = pick < 6 ? mcs::kTermValue : pick < 9 ? mcs::kTermTime : mcs::kTermQuality;
    if (term.kind == mcs::kTermValue) {
      const mcs::Header& a = archive.headers[random.below(archive.headers.size())];
      const mcs::Header& b = archive.headers[random.below(archive.headers.size())];
      auto inside = [&](const mcs::Header& header) {
        if (!archive.value_int) return random.chance(0.5) ? header.min_value : header.max_value;
        int64_t low = int32_t(header.min_value);
        int64_t high = int32_t(header.max_value);
        return uint32_t(int32_t(low + int64_t(random.below(uint64_t(high - low + 1)))));
      };
      uint32_t low = inside(a);
      uint32_t high = inside(b);
      if (mcs::value_key(archive.value_int, low) > mcs::value_key(archive.value_int, high)) {
        std::swap(low, high);
      }
      // the upper halves of the bounds are ignored
      term.low = low | (random.chance(0.2) ? random.next() << 32 : 0);
      term.high = high | (random.chance(0.2) ? random.next() << 32 : 0);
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

void random_linear_buckets(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  uint64_t first = archive.headers.front().base_time;
  uint64_t last = archive.headers.back().base_time;
  uint64_t span = last - first + 1;
  double pick = double(random.below(1000)) / 1000.0;
  if (pick < 0.2) {
    job.bucket_count = 0;
    return;
  }
  uint32_t count = pick < 0.35 ? mcs::kMaxBuckets : uint32_t(random.range(1, mcs::kMaxBuckets));
  job.bucket_count = uint16_t(count);
  job.bucket_width = std::max<uint64_t>(1, span / count * random.range(50, 200) / 100);
  if (random.chance(0.1)) job.bucket_width = random.range(1, 64);
  uint64_t back = random.below(span / 4 + 1);
  job.bucket_origin = random.chance(0.5) ? (first >= back ? first - back : 0)
                                         : first + random.below(span / 2 + 1);
}

}  // namespace

TB_TEST(linear_random_jobs) {
  Host host(bench);
  start(bench, host);
  random_traffic(bench, 0.1 + bench.random.below(40) / 100.0);
  bench.axi.options.read_latency = uint32_t(bench.random.range(20, 400));
  bench.set_watchdog(40000);
  LaneMeter lanes;
  lanes.attach(bench);

  uint16_t job_id = 0x6f00;
  unsigned linear_blocks = 0;
  unsigned integer_blocks = 0;
  for (unsigned round = 0; round < 2; ++round) {
    bench.axi.options.read_errors.clear();
    std::vector<std::vector<LinearBlock>> kept(3);
    std::vector<mcs::Archive> archives;
    for (unsigned i = 0; i < 3; ++i) {
      uint64_t base = 0x1000000 * (1 + i);
      mcs::Archive archive;
      bool ours = bench.random.chance(0.4);
      if (ours) {
        // lines of our own builder, crossing a band often
        uint32_t count = uint32_t(bench.random.range(4, 20));
        std::vector<LinearPlan> plans =
            crossing_plans(bench.random, count, uint32_t(bench.random.range(50, 3000)),
                           1000000 + bench.random.below(1000000));
        archive = linear_archive(plans, kept[i], base);
        check_linear_samples(bench.checks, archive, kept[i]);
        linear_blocks += count;
        integer_blocks += count;
      } else {
        mcs::ArchiveSpec spec;
        spec.blocks = uint32_t(bench.random.range(4, 24));
        spec.value_int = bench.random.chance(0.85);
        spec.mean_payload_bytes = uint32_t(bench.random.range(128, 2048));
        spec.mean_run_bytes = 2.0 + bench.random.below(8);
        spec.literal_probability = bench.random.below(30) / 100.0;
        spec.step_change_probability = bench.random.below(20) / 100.0;
        spec.quality_change_probability = bench.random.below(20) / 100.0;
        spec.padding_probability = bench.random.below(20) / 100.0;
        spec.long_gap_probability = bench.random.below(20) / 100.0;
        spec.window_base = spec.directory_addr = base;
        spec.window_slack = bench.random.chance(0.5) ? 32 * bench.random.below(8) : 0;
        spec.linear_segments = spec.value_int;
        spec.linear_block_probability = 0.5 + bench.random.below(50) / 100.0;
        spec.linear_probability = 0.2 + bench.random.below(70) / 100.0;
        archive = mcs::make_archive(spec, bench.random.next());
        unsigned holding = unsigned(std::count(archive.linear_blocks.begin(), archive.linear_blocks.end(), true));
        std::printf("archive %u: %s, %u of %zu blocks with linear segments\n", i,
                    spec.value_int ? "integer" : "binary32", holding, archive.headers.size());
        linear_blocks += holding;
        integer_blocks += spec.value_int ? unsigned(archive.headers.size()) : 0;
        if (bench.random.chance(0.4)) {
          mcs::fuzz_archive(archive, 0.15, bench.random.chance(0.7), bench.random.next());
        }
      }
      archive.store(bench.memory);
      archives.push_back(archive);
    }

    for (unsigned i = 0; i < 3; ++i) {
      const mcs::Archive& archive = archives[i];
      mcs::Faults faults;
      if (bench.random.chance(0.3)) {
        unsigned errors = unsigned(bench.random.range(1, 3));
        for (unsigned e = 0; e < errors; ++e) {
          uint32_t block = uint32_t(bench.random.below(archive.headers.size()));
          uint64_t beat = (payload_addr(archive, block) +
                           bench.random.below(archive.headers[block].payload_length)) & ~uint64_t(31);
          faults.bad_beats.insert(beat);
          bench.axi.options.read_errors.insert(beat);
        }
      }
      mcs::Job job = job_for(archive, job_id++);
      random_linear_predicate(bench.random, job, archive);
      job.abort_on_error = bench.random.chance(0.2);
      random_linear_buckets(bench.random, job, archive);
      prepare_area(host, job);
      if (!kept[i].empty()) cover_linear(linear_stats(kept[i], job));
      std::printf("job %u buckets %u from %llu width %llu, %zu read errors\n", job.job_id,
                  job.bucket_count, (unsigned long long)job.bucket_origin,
                  (unsigned long long)job.bucket_width, faults.bad_beats.size());
      host.submit(job, faults, false);
    }
    host.ring_doorbell();
    host.wait_all(4000000);
    for (JobRun& run : host.runs) {
      if (run.job.job_id < job_id - 3) continue;
      check_run(host, run);
    }
  }
  bench.on_cycle = nullptr;
  for (const JobRun& run : host.runs) std::printf("%s\n", describe(run.completion).c_str());
  lanes.print("random jobs");
  std::printf("%u of %u integer blocks with linear segments\n", linear_blocks, integer_blocks);
  bench.checks.check(linear_blocks > 0, "the random archives hold linear segments");
}

namespace {

// a linear archive for the rate runs: its payload mean, segment sizes and value range
struct RateArchive {
  mcs::Archive archive;
  std::vector<LinearBlock> blocks;
  uint64_t samples = 0;
};

// a job over the whole archive: a value term and a time term that every zone map admits
double measure_rate(Bench& bench, const RateArchive& rate, mcs::Job job, const char* name) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;
  bench.axi.options.read_latency = 200;
  const mcs::Archive& archive = rate.archive;
  Checks& checks = bench.checks;

  LinearStats stats = linear_stats(rate.blocks, job);
  cover_linear(stats);
  print_linear(name, stats);
  uint64_t archive_bytes = archive_payload_bytes(archive);
  uint64_t payload_bytes = 0;
  for (const mcs::Header& header : archive.headers) payload_bytes += header.payload_length;
  double mean_payload = double(payload_bytes) / double(archive.headers.size());
  double mean_line = double(stats.line_bytes) / double(std::max<uint64_t>(1, stats.lines));
  double crossing_share = double(stats.crossing_lines) / double(std::max<uint64_t>(1, stats.lines));
  std::printf("%s archive: %zu blocks, mean payload %.1f bytes, %llu segments of %.3f bytes on "
              "average, %llu samples\n",
              name, archive.headers.size(), mean_payload, (unsigned long long)stats.lines,
              mean_line, (unsigned long long)rate.samples);
  std::printf("%s edges: %llu of %llu segments (%.4f, one in %.1f) with an edge strictly inside, "
              "%llu with two or more\n",
              name, (unsigned long long)stats.crossing_lines, (unsigned long long)stats.lines,
              crossing_share, crossing_share > 0 ? 1.0 / crossing_share : 0.0,
              (unsigned long long)stats.multiple_crossing_lines);

  PayloadMeter meter;
  meter.attach(bench, archive);
  // lane occupancy from the doorbell to the interrupt
  LaneMeter lanes;
  uint64_t irq_cycle = 0;
  bench.on_cycle = [&](uint64_t cycle) {
    if (!irq_cycle && bench.irq()) {
      irq_cycle = cycle;
      lanes.running = false;
    }
  };
  host.poll_interval = 500;
  JobRun& run = host.submit(job, mcs::Faults(), false);
  checks.equal(run.expected.blocks_ok, archive.headers.size(),
               "model: every block a candidate and OK (test construction)");
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  lanes.attach(bench);
  host.wait_done(run, 40000000);
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  host.check(run);

  uint64_t cycles = irq_cycle - doorbell->accept_cycle;
  double bytes_per_cycle = double(meter.counted()) / double(cycles);
  double rate_gbs = bytes_per_cycle * kClockGhz;
  std::printf("%s: %llu payload bytes of %llu and %llu directory bytes in %llu cycles, %.3f bytes "
              "per cycle, %.2f GB/s at 360 MHz\n",
              name, (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              (unsigned long long)meter.directory_bytes, (unsigned long long)cycles, bytes_per_cycle,
              rate_gbs);
  std::printf("%s: %llu header bytes read by the directory and candidate passes, not counted in "
              "the figure\n",
              name, (unsigned long long)meter.header_bytes);
  checks.equal(meter.directory_bytes, archive.headers.size() * mcs::kHeaderBytes,
               "directory bytes read");
  std::printf("%s pieces: %llu (%llu elements and %llu cuts), %.3f pieces per cycle, %.3f samples "
              "per cycle, records %u (%.2f per block), lanes %d\n",
              name, (unsigned long long)stats.pieces(), (unsigned long long)stats.elements,
              (unsigned long long)(stats.pieces() - stats.elements),
              double(stats.pieces()) / double(cycles), double(rate.samples) / double(cycles),
              run.completion.records_written,
              double(run.completion.records_written) / double(archive.headers.size()),
              MCS_TB_LANES);
  lanes.print(name);
  return rate_gbs;
}

}  // namespace

TB_TEST(linear_throughput) {
  Checks& checks = bench.checks;
  uint32_t block_count = uint32_t(bench.plusarg("blocks", 2000));
  const uint32_t deviation = 2;
  const int32_t band = 1 << 17;
  const uint64_t step = 1000;

  // a signal of integer-slope lines between turning points inside the value range, with an
  // excursion just past one edge now and then, put through the swinging-door encoder
  RateArchive rate;
  std::vector<LinearPlan> plans;
  int64_t level = 0;
  uint64_t base = 1000000;
  for (uint32_t k = 0; k < block_count; ++k) {
    uint32_t target = uint32_t(bench.random.range(3072, 5120));
    std::vector<int32_t> signal;
    bool outside = false;
    while (signal.size() < 60000 && signal.size() < target * 12ull) {
      uint32_t count = uint32_t(bench.random.range(16, 56));
      int64_t goal;
      if (!outside && bench.random.chance(0.025)) {
        int64_t past = int64_t(bench.random.range(1, 3000));
        goal = bench.random.chance(0.5) ? band + 1 + past : -band - 1 - past;
        outside = true;
      } else {
        goal = -band + 4000 + int64_t(bench.random.below(uint64_t(2 * band - 8000)));
        outside = false;
      }
      // slopes of 65 and more in either direction take two bytes or three
      int64_t slope = (goal - level) / int64_t(count);
      if (std::abs(slope) < 65) slope = goal >= level ? 65 : -65;
      for (uint32_t i = 1; i <= count; ++i) {
        int64_t value = level + slope * int64_t(i);
        int64_t noise = int64_t(bench.random.below(2 * deviation - 1)) - (deviation - 1);
        signal.push_back(int32_t(value + noise));
      }
      level += slope * int64_t(count);
    }
    std::vector<mcs::Segment> segments = mcs::swinging_door_segments(0, signal, deviation);

    // the segments that fit the payload length drawn for the block
    LinearBuilder block;
    block.step(step);
    uint32_t bytes = 1 + 2;
    uint32_t samples = 0;
    for (const mcs::Segment& segment : segments) {
      uint32_t size = uint32_t(mcs::segment_bytes(segment, uint32_t(int32_t(block.value))));
      uint32_t emitted = segment.kind == mcs::Segment::Literal ? uint32_t(segment.deltas.size())
                                                                : segment.count;
      if (bytes + size > target || samples + emitted > mcs::kMaxSamples) break;
      block.segment(segment);
      bytes += size;
      samples += emitted;
    }
    LinearPlan plan = block.end();
    plan.base_time = base;
    base = linear_end(plan);
    plans.push_back(plan);
    rate.samples += samples;
  }
  rate.archive = checked_linear_archive(checks, plans, rate.blocks, 0x1000000);
  rate.archive.store(bench.memory);

  // a value range and a time window
  mcs::Job job = job_for(rate.archive, 0x7001);
  value_term(job, -band, band);
  add_term(job, mcs::kTermTime, rate.archive.headers.front().base_time, ~uint64_t(0));
  LinearStats stats = linear_stats(rate.blocks, job);
  uint64_t kinds = 0;
  for (const LinearPlan& plan : plans) {
    for (const LinearPart& part : plan.parts) {
      kinds += part.segment.kind != mcs::Segment::Linear && part.segment.kind != mcs::Segment::End &&
               part.segment.kind != mcs::Segment::Step;
    }
  }
  uint64_t payload_bytes = 0;
  for (const mcs::Header& header : rate.archive.headers) payload_bytes += header.payload_length;
  double mean_payload = double(payload_bytes) / double(block_count);
  double mean_line = double(stats.line_bytes) / double(std::max<uint64_t>(1, stats.lines));
  checks.check(16 * stats.crossing_lines <= stats.lines,
               format("%llu of %llu segments cross an edge, over one in sixteen (test construction)",
                      (unsigned long long)stats.crossing_lines, (unsigned long long)stats.lines));
  checks.equal(stats.multiple_crossing_lines, 0,
               "segments with two or more crossings (test construction)");
  checks.check(mean_line >= 4.0, format("mean segment of %.3f bytes, under 4 (test construction)",
                                        mean_line));
  checks.check(mean_payload > 4096 * 0.98 && mean_payload < 4096 * 1.02,
               format("mean payload %.1f bytes, not that of the throughput archive (test "
                      "construction)",
                      mean_payload));
  std::printf("segments other than linear, step changes and end markers: %llu\n",
              (unsigned long long)kinds);

  double rate_gbs = measure_rate(bench, rate, job, "linear throughput");
  checks.check(rate_gbs >= 10.0, format("linear throughput %.2f GB/s below 10.0 GB/s", rate_gbs));
}

TB_TEST(linear_dense) {
  Checks& checks = bench.checks;
  uint32_t block_count = uint32_t(bench.plusarg("blocks", 150));
  const int32_t low = -50000;
  const int32_t high = 50000;

  // every line runs from below the range to above it or back
  RateArchive rate;
  std::vector<LinearPlan> plans;
  uint64_t base = 1000000;
  for (uint32_t k = 0; k < block_count; ++k) {
    uint32_t target = uint32_t(bench.random.range(3072, 5120));
    LinearBuilder block(1000);
    int64_t level = low - int64_t(bench.random.range(20000, 60000));
    block.run(int32_t(level), 1);
    uint32_t bytes = 1 + 10 + 6 + 1;
    uint32_t samples = 1;
    bool up = true;
    while (true) {
      uint32_t count = uint32_t(bench.random.range(16, 100));
      int64_t goal = up ? high + int64_t(bench.random.range(20000, 60000))
                        : low - int64_t(bench.random.range(20000, 60000));
      int32_t slope = int32_t((goal - level) / int64_t(count));
      uint32_t size = uint32_t(linear_bytes(slope, count).size());
      if (bytes + size > target || samples + count > mcs::kMaxSamples) break;
      block.line(slope, count);
      level += int64_t(slope) * count;
      bytes += size;
      samples += count;
      up = !up;
    }
    LinearPlan plan = block.end();
    plan.base_time = base;
    base = linear_end(plan);
    plans.push_back(plan);
    rate.samples += samples;
  }
  rate.archive = checked_linear_archive(checks, plans, rate.blocks, 0x1000000);
  rate.archive.store(bench.memory);

  mcs::Job job = job_for(rate.archive, 0x7101);
  value_term(job, low, high);
  add_term(job, mcs::kTermTime, rate.archive.headers.front().base_time, ~uint64_t(0));
  LinearStats stats = linear_stats(rate.blocks, job);
  checks.equal(stats.crossing_lines, stats.lines,
               "every segment crosses the range (test construction)");
  checks.equal(stats.by_cuts[2], stats.lines, "every segment crosses both edges (test construction)");
  measure_rate(bench, rate, job, "linear dense");
}

TB_TEST(credit_four_blocks) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;
  bench.set_watchdog(100000);
  LaneMeter lanes;
  lanes.attach(bench);

  // short blocks behind a long head block, so every lane fills while the head decodes
  auto build = [&](uint64_t window_base, uint64_t first_base, std::vector<LinearBlock>& blocks) {
    std::vector<LinearPlan> plans;
    LinearBuilder head(2);
    std::vector<int32_t> values;
    for (uint32_t i = 0; i < 12000; ++i) values.push_back(int32_t(bench.random.range(0, 4000)));
    head.literal(values).line(3, 20000).run(5, 20000);
    plans.push_back(head.end());
    LinearMix mix;
    mix.spread = 3000;
    mix.max_slope = 200;
    for (int k = 0; k < 120; ++k) {
      mix.target_samples = uint32_t(bench.random.range(5, 60));
      plans.push_back(random_linear_plan(bench.random, mix));
    }
    chain_linear(plans, first_base, 0);
    mcs::Archive archive = linear_archive(plans, blocks, window_base);
    check_linear_samples(checks, archive, blocks);
    return archive;
  };

  std::vector<LinearBlock> blocks;
  mcs::Archive archive = build(0x100000, 1000000000, blocks);
  archive.store(bench.memory);
  uint16_t job_id = 0x7201;

  // slow memory with backpressure
  random_traffic(bench, 0.15);
  bench.axi.options.read_latency = 600;

  mcs::Job plain = job_for(archive, job_id++);
  value_term(plain, 1000, 2500);
  run_linear(bench, host, plain, blocks);
  lanes.print("plain job");

  // faults among the short blocks: read errors and fuzzed payloads with their CRCs recomputed
  std::vector<LinearBlock> fuzzed_blocks;
  mcs::Archive fuzzed = build(0x2000000, 1100000000, fuzzed_blocks);
  mcs::Faults faults;
  for (uint32_t k = 5; k < fuzzed.headers.size(); k += 13) {
    std::vector<uint8_t>& payload = fuzzed.payloads[k];
    payload[bench.random.below(payload.size())] ^= uint8_t(1u << bench.random.below(8));
    reseal(fuzzed, k);
  }
  for (uint32_t k = 9; k < fuzzed.headers.size(); k += 17) {
    uint64_t beat = payload_addr(fuzzed, k) & ~uint64_t(31);
    faults.bad_beats.insert(beat);
    bench.axi.options.read_errors.insert(beat);
  }
  fuzzed.store(bench.memory);
  mcs::Job faulty = job_for(fuzzed, job_id++);
  value_term(faulty, 1000, 2500);
  run_linear(bench, host, faulty, fuzzed_blocks, 0, faults);
  mcs::Job policy = job_for(fuzzed, job_id++);
  policy.abort_on_error = true;
  run_linear(bench, host, policy, fuzzed_blocks, 0, faults);

  // a host abort once the lanes are loaded
  uint64_t payload_reads = 0;
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  uint64_t payload_high = archive.window_base + archive.window_size;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low && addr < payload_high) ++payload_reads;
  };
  mcs::Job aborted = job_for(archive, job_id++);
  value_term(aborted, 1000, 2500);
  JobRun& run = host.submit(aborted);
  bench.wait([&] { return payload_reads >= 48; }, 400000, "payload reads");
  bench.tick(uint32_t(bench.random.range(50, 500)));
  bench.write(reg::kAbort, kAbortRequest | run.sq_index);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_cut_short(bench, host, run, mcs::kJobAborted);

  // reset with the lanes loaded, then a clean job
  {
    Layout layout;
    layout.job_area = 0x48000000;
    Host busy(bench, layout);
    start(bench, busy);
    mcs::Job job = job_for(archive, job_id++);
    busy.submit(job);
    uint64_t start_reads = payload_reads;
    bench.wait([&] { return payload_reads >= start_reads + 48; }, 400000, "payload reads");
    bench.tick(uint32_t(bench.random.range(50, 500)));
    bench.assert_reset();
    bench.tick(5);
    bench.release_reset();
  }
  bench.axi.on_read = nullptr;
  bench.writes.clear();
  bench.writes.clear_status_counts();
  Layout layout;
  layout.job_area = 0x49000000;
  Host fresh(bench, layout);
  fresh.configure();
  mcs::Job again = job_for(archive, job_id++);
  value_term(again, 1000, 2500);
  spread_buckets(again, archive.headers.front().base_time, archive.headers.back().base_time + 100, 256);
  run_linear(bench, fresh, again, blocks);

  bench.on_cycle = nullptr;
  lanes.print("four blocks");
}

namespace {

// the ramp splitter's divisions by its cut rule, B - first - 1 by the slope for every edge B in
// (first, last] of a rising line and first - B by its magnitude for every B in (last, first] of a
// falling one, with the cut one sample after the quotient
struct RampCut {
  uint64_t dividend, divisor;
  uint64_t quotient() const { return dividend / divisor; }
  uint64_t remainder() const { return dividend % divisor; }
};

std::vector<RampCut> ramp_cuts(Checks& checks, const std::vector<LinearBlock>& blocks, const mcs::Job& job,
                               uint32_t first_block, uint32_t count) {
  const JobEdges edges = job_edges(job);
  std::vector<RampCut> cuts;
  unsigned misplaced = 0;
  for (uint32_t k = first_block; k < first_block + count && k < blocks.size(); ++k) {
    for (const LineSite& site : blocks[k].lines) {
      if (site.slope == 0) continue;
      const bool rising = site.slope > 0;
      for (int64_t edge : edges.values) {
        if (rising ? !(edge > site.first && edge <= site.last) : !(edge > site.last && edge <= site.first)) continue;
        const RampCut cut{uint64_t(rising ? edge - site.first - 1 : site.first - edge),
                          uint64_t(rising ? int64_t(site.slope) : -int64_t(site.slope))};
        // the first sample past the edge, found from the sample values
        uint32_t past = 0;
        while (past < site.count && (rising ? site.first + int64_t(past) * site.slope < edge
                                            : site.first + int64_t(past) * site.slope >= edge)) {
          ++past;
        }
        misplaced += past != cut.quotient() + 1;
        cuts.push_back(cut);
      }
    }
  }
  checks.check(misplaced == 0,
               format("%u ramp cuts where the rule and the samples disagree (test construction)", misplaced));
  return cuts;
}

void print_ramp_cuts(const char* name, const std::vector<RampCut>& cuts) {
  uint64_t exact = 0, top = 0, largest_divisor = 0, largest_dividend = 0, largest_quotient = 0;
  for (const RampCut& cut : cuts) {
    exact += cut.remainder() == 0;
    top += cut.remainder() == cut.divisor - 1;
    largest_divisor = std::max(largest_divisor, cut.divisor);
    largest_dividend = std::max(largest_dividend, cut.dividend);
    largest_quotient = std::max(largest_quotient, cut.quotient());
  }
  std::printf("%s: %zu ramp cuts, %llu with remainder 0, %llu with remainder slope - 1, largest divisor 0x%llx, "
              "dividend 0x%llx, quotient %llu\n",
              name, cuts.size(), (unsigned long long)exact, (unsigned long long)top,
              (unsigned long long)largest_divisor, (unsigned long long)largest_dividend,
              (unsigned long long)largest_quotient);
}

bool any_ramp_cut(const std::vector<RampCut>& cuts, const std::function<bool(const RampCut&)>& wanted) {
  return std::any_of(cuts.begin(), cuts.end(), wanted);
}

// at most 16 distinct value edges, as terms [e0, e1 - 1], [e2, e3 - 1] and so on in products of
// their own, with a last odd edge as a term up to the top of the range
void edge_terms(mcs::Job& job, std::vector<int64_t> edges) {
  std::sort(edges.begin(), edges.end());
  edges.erase(std::unique(edges.begin(), edges.end()), edges.end());
  if (edges.size() > 16) edges.resize(16);
  for (size_t i = 0; i < edges.size(); i += 2) {
    const int64_t high = i + 1 < edges.size() ? edges[i + 1] - 1 : kHighest;
    value_term(job, edges[i], high, uint8_t(i / 2));
  }
}

// edges on sample m and one beyond it in the direction of the line, so the cut has remainder
// slope - 1 and then 0
void sample_edges(const LineSite& site, const std::vector<uint32_t>& indices, std::vector<int64_t>& edges) {
  for (uint32_t m : indices) {
    if (m >= site.count) continue;
    const int64_t value = site.first + int64_t(m) * site.slope;
    edges.push_back(site.slope > 0 ? value : value + 1);
    edges.push_back(site.slope > 0 ? value + 1 : value);
  }
}

}  // namespace

// value edges that give the ramp splitter's divider its largest quotients, dividends and divisors,
// and slopes of single bits and all ones
TB_TEST(linear_cut_limits) {
  Host host(bench);
  start(bench, host);
  Checks& checks = bench.checks;

  // lines across the whole signed range, the widest slopes, and the longest lines from zero
  std::vector<LinearPlan> plans;
  plans.push_back(LinearBuilder(3).run(kLowest, 1).line(65538, mcs::kMaxSamples - 1).end());
  plans.push_back(LinearBuilder(3).run(kHighest, 1).line(-65538, mcs::kMaxSamples - 1).end());
  plans.push_back(LinearBuilder(5).run(kLowest, 1).line(kHighest, 2).end());
  plans.push_back(LinearBuilder(5).run(kHighest, 1).line(-kHighest, 2).end());
  plans.push_back(LinearBuilder(7).run(kLowest, 1).line(0x55555555, 2).end());
  plans.push_back(LinearBuilder(7).run(kHighest, 1).line(-0x55555555, 2).end());
  plans.push_back(LinearBuilder(2).run(kLowest, 1).line(0xffff, mcs::kMaxSamples - 1).end());
  plans.push_back(LinearBuilder(2).run(kHighest, 1).line(-0xffff, mcs::kMaxSamples - 1).end());
  plans.push_back(LinearBuilder(1).line(32768, mcs::kMaxSamples).end());
  plans.push_back(LinearBuilder(1).line(-32768, mcs::kMaxSamples).end());
  const uint32_t targeted = uint32_t(plans.size());

  // single-bit and all-ones slopes, each as long as the range allows, rising and falling
  for (int bit = 0; bit < 31; ++bit) {
    for (int64_t slope : {int64_t(1) << bit, (int64_t(1) << (bit + 1)) - 1}) {
      if (slope > kHighest) continue;
      const uint32_t count = uint32_t(std::min<int64_t>(mcs::kMaxSamples - 1, 0xffffffffll / slope));
      plans.push_back(LinearBuilder(11).run(kLowest, 1).line(int32_t(slope), count).end());
      plans.push_back(LinearBuilder(11).run(kHighest, 1).line(int32_t(-slope), count).end());
    }
  }
  chain_linear(plans, 7000000, 0);
  std::vector<LinearBlock> blocks;
  mcs::Archive archive = store_linear(bench, plans, blocks, 0x100000);

  std::vector<RampCut> all;
  uint16_t job_id = 0x6a01;

  // one job per targeted line: its ends, its first two samples, samples whose index has one bit
  // set, all bits set or alternating bits, and one edge anywhere in it
  for (uint32_t k = 0; k < targeted; ++k) {
    const LineSite& site = blocks[k].lines.front();
    std::vector<int64_t> edges;
    sample_edges(site, {1, site.count - 1, 0x5555, 0xaaaa, 0x7fff, 0x8000}, edges);
    const int64_t low = std::min(site.first, site.last);
    const int64_t span = std::max(site.first, site.last) - low;
    edges.push_back(low + 1 + int64_t(bench.random.below(uint64_t(span))));
    edges.push_back(site.slope > 0 ? site.first + 1 : site.first);
    mcs::Job job = job_over(archive, job_id++, k, 1);
    edge_terms(job, edges);
    std::vector<RampCut> cuts = ramp_cuts(checks, blocks, job, k, 1);
    print_ramp_cuts(format("line %u, slope %d, %u samples", k, site.slope, site.count).c_str(), cuts);
    run_linear(bench, host, job, blocks, k);
    all.insert(all.end(), cuts.begin(), cuts.end());
  }

  // edges on and beside 2^30, 2^31 and 3 * 2^30 from either end of the range, on a sample of every
  // single-bit line from 2^16 up, then a second job at 2^15 and 2^16 from either end because the
  // shorter lines end below those
  const uint32_t patterned = uint32_t(blocks.size()) - targeted;
  std::vector<RampCut> aligned_cuts;
  for (const int64_t unit : {int64_t(1) << 30, int64_t(1) << 15}) {
    std::vector<int64_t> aligned = {kLowest + 1, kLowest + 2, kHighest - 1, kHighest};
    for (int64_t multiple = 1; multiple <= (unit == (int64_t(1) << 30) ? 3 : 2); ++multiple) {
      aligned.push_back(kLowest + multiple * unit);
      aligned.push_back(kLowest + multiple * unit + 1);
      aligned.push_back(kHighest - multiple * unit);
      if (unit != (int64_t(1) << 30)) aligned.push_back(kHighest - multiple * unit + 1);
    }
    mcs::Job bits = job_over(archive, job_id++, targeted, patterned);
    edge_terms(bits, aligned);
    std::vector<RampCut> cuts = ramp_cuts(checks, blocks, bits, targeted, patterned);
    const int power = unit == int64_t(1) << 15 ? 15 : 30;
    print_ramp_cuts(format("single-bit and all-ones slopes, edges at multiples of 2^%d", power).c_str(), cuts);
    run_linear(bench, host, bits, blocks, targeted);
    all.insert(all.end(), cuts.begin(), cuts.end());
    aligned_cuts.insert(aligned_cuts.end(), cuts.begin(), cuts.end());
  }

  std::vector<int64_t> spread;
  for (int i = 0; i < 16; ++i) spread.push_back(int64_t(kLowest) + 1 + int64_t(bench.random.below(0xfffffffeull)));
  mcs::Job random = job_over(archive, job_id++, targeted, patterned);
  edge_terms(random, spread);
  std::vector<RampCut> cuts = ramp_cuts(checks, blocks, random, targeted, patterned);
  print_ramp_cuts("single-bit and all-ones slopes, random edges", cuts);
  run_linear(bench, host, random, blocks, targeted);
  all.insert(all.end(), cuts.begin(), cuts.end());

  auto with_remainder = [](const std::vector<RampCut>& cuts, uint64_t divisor, uint64_t remainder) {
    return any_ramp_cut(cuts, [&](const RampCut& c) { return c.divisor == divisor && c.remainder() == remainder; });
  };
  const uint64_t widest = uint64_t(kHighest);
  checks.check(with_remainder(all, widest, 0) && with_remainder(all, widest, widest - 1),
               "divisor 2^31 - 1 with remainders 0 and divisor - 1 (test construction)");
  checks.check(any_ramp_cut(all, [](const RampCut& c) {
                 return c.quotient() == mcs::kMaxSamples - 3 && c.dividend >= 0xfffe0000ull;
               }),
               "quotient 65,532 with a dividend above 2^32 - 2^17 (test construction)");
  checks.check(any_ramp_cut(all, [](const RampCut& c) { return c.quotient() == mcs::kMaxSamples - 2; }),
               "quotient 65,533 (test construction)");
  uint64_t quotient_bits = 0;
  for (const RampCut& cut : all) quotient_bits |= cut.quotient();
  checks.check(quotient_bits == 0xffff, "every quotient bit set in some cut (test construction)");
  unsigned single_bits = 0;
  for (int bit = 0; bit < 31; ++bit) {
    const uint64_t slope = uint64_t(1) << bit;
    single_bits += with_remainder(aligned_cuts, slope, 0) && with_remainder(aligned_cuts, slope, slope - 1);
  }
  checks.check(single_bits == 31,
               format("slopes 2^0 to 2^30 each with remainders 0 and slope - 1 (%u, test construction)", single_bits));
}
