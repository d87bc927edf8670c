#include <algorithm>
#include <iterator>
#include <map>

#include "host.h"
#include "join_blocks.h"
#include "lane_meter.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint32_t kAbortRequest = 1u << 31;

// blocks of 16 groups of 16 samples at 10 ns, one group to a bucket of 160 ns
constexpr uint64_t kStep = 10;
constexpr uint32_t kGroupSamples = 16;
constexpr uint32_t kBlockGroups = 16;
constexpr uint64_t kGroupSpan = kStep * kGroupSamples;
constexpr uint64_t kBlockSpan = kGroupSpan * kBlockGroups;
constexpr uint64_t kFirstBase = 1000000;
constexpr uint32_t kFullBlocks = 64;
constexpr uint16_t kFullBuckets = 1024;

// join archives of B blocks every 2,000 ns whose last five samples match and of A samples every 5 ns
constexpr uint64_t kJoinBase = 100000;
constexpr uint64_t kJoinSpacing = 2000;
constexpr uint32_t kJoinBlocksB = 16;
constexpr uint32_t kJoinBlocksA = 17;
constexpr uint64_t kStepA = 5;
constexpr uint64_t kHitStart = 200;
constexpr uint64_t kHitEnd = 250;

enum Term { kNoTerm, kRangeTerm, kUpToNanTerm };

struct JobPlan {
  bool value_int = false;
  Term term = kNoTerm;
  bool nan_ordered = false;
  uint16_t buckets = kFullBuckets;
  uint64_t width = kGroupSpan;
};

uint32_t integer(int32_t value) { return uint32_t(value); }

void construction(Bench& bench, bool ok, const std::string& what) {
  bench.checks.check(ok, what + " (test construction)");
}

void shuffle(Random& random, std::vector<uint32_t>& values) {
  for (size_t i = values.size(); i > 1; --i) std::swap(values[i - 1], values[random.below(i)]);
}

// values of a group inside and outside the type's range term, chosen so that the two value orders
// disagree on the extremes of either half and of the whole
struct ValueSet {
  std::vector<uint32_t> inside, outside;
};

ValueSet value_set(bool value_int) {
  if (value_int) {
    return {{integer(-5), 3, integer(-1), 0, 1000, integer(-1000), 7, integer(-300)},
            {0x80000000u, 0x7fffffffu, kQuietNan, kPositiveInfinity, 5000, integer(-5000), 0xc0000000u, 123456}};
  }
  return {{float_bits(-1.0f), float_bits(-2.0f), float_bits(-3.5f), 0, kNegativeZero, float_bits(1.5f),
           float_bits(3.0f), float_bits(-0.25f)},
          {kQuietNan, kNegativeNan, kPositiveInfinity, kNegativeInfinity, float_bits(100.0f), float_bits(-100.0f),
           float_bits(7.0f), float_bits(-1.0e6f)}};
}

mcs::Segment literal_values(const std::vector<uint32_t>& values) {
  std::vector<int32_t> deltas;
  uint32_t current = 0;
  for (uint32_t value : values) {
    deltas.push_back(int32_t(value - current));
    current = value;
  }
  return mcs::literal_segment(deltas);
}

// every group holds the whole set, and a quarter of the blocks alternate inside and outside values
// so that they write eight records a group under the range term where the others write one
mcs::Archive group_archive(Random& random, bool value_int, uint32_t blocks, uint64_t window) {
  ValueSet set = value_set(value_int);
  std::vector<BlockPlan> plans(blocks);
  for (uint32_t k = 0; k < blocks; ++k) {
    bool busy = random.chance(0.25);
    std::vector<uint32_t> values;
    for (uint32_t group = 0; group < kBlockGroups; ++group) {
      std::vector<uint32_t> inside = set.inside;
      std::vector<uint32_t> outside = set.outside;
      shuffle(random, inside);
      shuffle(random, outside);
      if (busy) {
        for (size_t i = 0; i < inside.size(); ++i) {
          values.push_back(inside[i]);
          values.push_back(outside[i]);
        }
      } else {
        bool inside_first = random.chance(0.5);
        const std::vector<uint32_t>& head = inside_first ? inside : outside;
        const std::vector<uint32_t>& tail = inside_first ? outside : inside;
        values.insert(values.end(), head.begin(), head.end());
        values.insert(values.end(), tail.begin(), tail.end());
      }
    }
    plans[k].base_time = kFirstBase + k * kBlockSpan;
    plans[k].segments = {mcs::step_segment(kStep), literal_values(values), mcs::end_segment()};
  }
  return build_archive(plans, value_int, window);
}

mcs::Job plan_job(const mcs::Archive& archive, uint16_t job_id, const JobPlan& plan) {
  mcs::Job job = job_for(archive, job_id);
  job.value_int = archive.value_int;
  job.nan_ordered = plan.nan_ordered;
  if (plan.term == kRangeTerm && archive.value_int) {
    add_term(job, mcs::kTermValue, integer(-1000), 1000);
  } else if (plan.term == kRangeTerm) {
    add_term(job, mcs::kTermValue, float_bits(-4.0f), float_bits(4.0f));
  } else if (plan.term == kUpToNanTerm) {
    add_term(job, mcs::kTermValue, float_bits(-4.0f), kQuietNan);
  }
  job.bucket_count = plan.buckets;
  job.bucket_origin = kFirstBase;
  job.bucket_width = plan.width;
  return job;
}

// minimum and maximum under each value order, the earlier sample kept on a tie
struct Extremes {
  bool seen = false;
  uint32_t low[2] = {0, 0};
  uint32_t high[2] = {0, 0};

  void add(uint32_t value) {
    for (int order = 0; order < 2; ++order) {
      if (!seen || mcs::value_key(order, value) < mcs::value_key(order, low[order])) low[order] = value;
      if (!seen || mcs::value_key(order, value) > mcs::value_key(order, high[order])) high[order] = value;
    }
    seen = true;
  }
  bool orders_differ() const { return low[0] != low[1] || high[0] != high[1]; }
};

std::vector<mcs::DecodedSample> block_samples(const mcs::Archive& archive, size_t block) {
  const mcs::Header& header = archive.headers[block];
  return mcs::expand_segments(archive.segments[block], header.base_time, header.quality_low);
}

// a lane that took the other value type must leave other extremes in a bucket of every matching
// block and a sum that differs from the model's, with block sums of one sign so that they cannot
// cancel
void check_type_visible(Bench& bench, const mcs::Archive& archive, const mcs::Job& job,
                        const std::vector<mcs::Window>* windows = nullptr) {
  unsigned matching = 0;
  unsigned extremes = 0;
  unsigned summed = 0;
  int sign = 0;
  bool one_sign = true;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    std::map<uint32_t, Extremes> buckets;
    int64_t sum = 0;
    bool any = false;
    for (const mcs::DecodedSample& sample : block_samples(archive, k)) {
      if (!mcs::sample_matches(job, sample.value, sample.time, sample.quality)) continue;
      if (windows && !mcs::in_windows(*windows, sample.time)) continue;
      uint32_t bucket = mcs::bucket_index(job, sample.time);
      if (bucket != mcs::kNoBucket) buckets[bucket].add(sample.value);
      sum += int32_t(sample.value);
      any = true;
    }
    if (!any) continue;
    ++matching;
    bool differ = false;
    for (const auto& entry : buckets) differ = differ || entry.second.orders_differ();
    extremes += differ;
    if (sum == 0) continue;
    ++summed;
    int block_sign = sum > 0 ? 1 : -1;
    if (sign != 0 && block_sign != sign) one_sign = false;
    sign = block_sign;
  }
  std::string name = format("job %u", job.job_id);
  construction(bench, matching > 0, name + " matches samples");
  construction(bench, extremes == matching,
               format("%s: %u of %u matching blocks hold a bucket whose extremes follow the value type", name.c_str(),
                      extremes, matching));
  construction(bench, summed == matching && one_sign,
               format("%s: %u of %u matching blocks with an integer sum, all of one sign", name.c_str(), summed,
                      matching));
}

// every block must match other samples under the other NaN policy
void check_policy_visible(Bench& bench, const mcs::Archive& archive, const mcs::Job& job) {
  mcs::Job other = job;
  other.nan_ordered = !job.nan_ordered;
  unsigned differing = 0;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    unsigned count = 0;
    unsigned other_count = 0;
    for (const mcs::DecodedSample& sample : block_samples(archive, k)) {
      count += mcs::sample_matches(job, sample.value, sample.time, sample.quality);
      other_count += mcs::sample_matches(other, sample.value, sample.time, sample.quality);
    }
    differing += count != other_count;
  }
  construction(bench, differing == archive.headers.size(),
               format("job %u: %u of %zu blocks match otherwise under the other NaN policy", job.job_id, differing,
                      archive.headers.size()));
}

// writes held back, so lanes with many records stall on their result queues while the others run on
void slow_writes(Bench& bench) {
  MemoryOptions& options = bench.axi.options;
  options.aw_ready = 0.5;
  options.w_ready = 0.4;
  options.b_valid = 0.6;
  options.write_latency_min = 10;
  options.write_latency_max = 80;
}

void quick_writes(Bench& bench) {
  MemoryOptions& options = bench.axi.options;
  options.aw_ready = options.w_ready = options.b_valid = 1.0;
  options.write_latency_min = 2;
  options.write_latency_max = 8;
}

void check_every_lane(Bench& bench, const LaneMeter& lanes, const char* name) {
  lanes.print(name);
  unsigned idle = 0;
  for (int lane = 0; lane < MCS_TB_LANES; ++lane) idle += lanes.busy[lane] == 0;
  construction(bench, idle == 0, format("%u of %d lanes never busy", idle, MCS_TB_LANES));
}

JobRun& queue_job(Host& host, mcs::Job job) {
  prepare_area(host, job);
  return host.submit(job, mcs::Faults(), false);
}

void check_all(Host& host, size_t from) {
  for (size_t index = from; index < host.runs.size(); ++index) {
    JobRun& run = host.runs[index];
    std::printf("%s, %s, buckets %u\n", describe(run.completion).c_str(), run.job.value_int ? "integer" : "binary32",
                run.job.bucket_count);
    check_run(host, run);
  }
}

struct Archives {
  mcs::Archive integer, binary32;
  const mcs::Archive& of(bool value_int) const { return value_int ? integer : binary32; }
};

Archives store_full(Bench& bench) {
  Archives archives;
  archives.integer = group_archive(bench.random, true, kFullBlocks, 0x1000000);
  archives.binary32 = group_archive(bench.random, false, kFullBlocks, 0x2000000);
  store_raw(bench, archives.integer);
  store_raw(bench, archives.binary32);
  return archives;
}

// plans run as one batch behind one doorbell, each compared with the model
void run_batch(Bench& bench, Host& host, const Archives& archives, const std::vector<JobPlan>& plans,
               uint16_t& job_id) {
  size_t from = host.runs.size();
  for (const JobPlan& plan : plans) {
    const mcs::Archive& archive = archives.of(plan.value_int);
    mcs::Job job = plan_job(archive, job_id++, plan);
    check_type_visible(bench, archive, job);
    if (plan.term == kUpToNanTerm) check_policy_visible(bench, archive, job);
    queue_job(host, job);
  }
  host.ring_doorbell();
  host.wait_all();
  check_all(host, from);
}

uint32_t committed(Bench& bench, const JobRun& run) {
  uint32_t ok = 0;
  for (uint32_t k = 0; k < run.job.block_count; ++k) {
    ok += bench.memory.read_u8(run.job.status_addr + k) == mcs::kStatusOk;
  }
  return ok;
}

// join archives of either type for each tag
mcs::Archive join_archive_b(bool value_int, uint64_t window) {
  uint32_t hit = value_int ? 1 : float_bits(-1.5f);
  uint32_t miss = value_int ? 0xc0000000u : float_bits(0.5f);
  std::vector<BlockPlan> plans;
  for (uint32_t k = 0; k < kJoinBlocksB; ++k) {
    plans.push_back(plan_at(kJoinBase + k * kJoinSpacing,
                            {mcs::step_segment(kStep), mcs::run_segment(int32_t(miss), 20),
                             mcs::run_segment(int32_t(hit - miss), 5), mcs::end_segment()}));
  }
  return archive_b(plans, value_int, window);
}

void add_b_range(mcs::JoinDescriptor& b) {
  if (b.value_int) {
    add_b_term(b, mcs::kTermValue, integer(-5), 3);
  } else {
    add_b_term(b, mcs::kTermValue, float_bits(-2.0f), float_bits(-1.0f));
  }
}

mcs::Archive join_archive_a(bool value_int, uint64_t window) {
  const std::vector<uint32_t> cycle =
      value_int ? std::vector<uint32_t>{integer(-1), integer(-300), integer(-7), integer(-70000)}
                : std::vector<uint32_t>{float_bits(-1.0f), float_bits(-2.0f), float_bits(-3.5f), float_bits(-0.5f)};
  uint32_t samples = uint32_t(kJoinSpacing / kStepA);
  std::vector<BlockPlan> plans;
  for (uint32_t k = 0; k < kJoinBlocksA; ++k) {
    std::vector<uint32_t> values;
    for (uint32_t i = 0; i < samples; ++i) values.push_back(cycle[(i + k) % cycle.size()]);
    plans.push_back(plan_at(kJoinBase + k * kJoinSpacing,
                            {mcs::step_segment(kStepA), literal_values(values), mcs::end_segment()}));
  }
  return archive_a(plans, value_int, window);
}

// A samples before a window end
uint64_t samples_before(uint64_t end) {
  uint64_t a_end = kJoinBase + kJoinBlocksA * kJoinSpacing;
  return (std::min(end, a_end) - kJoinBase + kStepA - 1) / kStepA;
}

// every B block must match other samples under the other value type
void check_b_type_visible(Bench& bench, const mcs::Archive& archive, const mcs::Job& job,
                          const mcs::JoinDescriptor& descriptor) {
  mcs::Job b_job = mcs::join_b_job(job, descriptor);
  mcs::Job other = b_job;
  other.value_int = !b_job.value_int;
  unsigned differing = 0;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    bool differs = false;
    for (const mcs::DecodedSample& sample : block_samples(archive, k)) {
      differs = differs || mcs::sample_matches(b_job, sample.value, sample.time, sample.quality) !=
                               mcs::sample_matches(other, sample.value, sample.time, sample.quality);
    }
    differing += differs;
  }
  construction(bench, differing == archive.headers.size(),
               format("job %u: %u of %zu B blocks match otherwise under the other value type", job.job_id, differing,
                      archive.headers.size()));
}

uint64_t hold_end(uint32_t block, uint64_t limit) {
  uint64_t last_end = kJoinBase + block * kJoinSpacing + kHitEnd;
  uint64_t end = last_end + limit < last_end ? kNoLimit : last_end + limit;
  if (block + 1 < kJoinBlocksB) end = std::min(end, kJoinBase + (block + 1) * kJoinSpacing);
  return end;
}

}  // namespace

TB_TEST(job_fields_value_type) {
  Host host(bench);
  start(bench, host);
  slow_writes(bench);
  bench.set_watchdog(40000);
  LaneMeter lanes;
  lanes.attach(bench);
  Archives archives = store_full(bench);

  // types alternating from one the seed picks for the first job, each with its own terms and NaN
  // policies
  bool first_int = bench.random.chance(0.5);
  const Term float_terms[] = {kNoTerm, kUpToNanTerm, kUpToNanTerm};
  const Term int_terms[] = {kNoTerm, kRangeTerm, kRangeTerm};
  const bool float_policies[] = {false, false, true};
  const bool int_policies[] = {false, true, false};
  std::vector<JobPlan> plans;
  for (unsigned i = 0; i < 6; ++i) {
    JobPlan plan;
    plan.value_int = first_int != (i % 2 == 1);
    plan.term = plan.value_int ? int_terms[i / 2] : float_terms[i / 2];
    plan.nan_ordered = plan.value_int ? int_policies[i / 2] : float_policies[i / 2];
    plans.push_back(plan);
  }
  std::printf("first job %s\n", first_int ? "integer" : "binary32");
  uint16_t job_id = 0x4100;
  run_batch(bench, host, archives, plans, job_id);
  bench.on_cycle = nullptr;
  check_every_lane(bench, lanes, "value type");
}

TB_TEST(job_fields_abort) {
  Host host(bench);
  start(bench, host);
  slow_writes(bench);
  bench.set_watchdog(40000);
  Archives archives = store_full(bench);

  // the first job of each pair is aborted once a quarter of its blocks are OK, the second is of the
  // other type and starts while the lanes drain
  uint16_t job_id = 0x4200;
  for (bool first_int : {false, true}) {
    JobPlan cut_plan;
    cut_plan.value_int = first_int;
    cut_plan.term = kRangeTerm;
    JobPlan next_plan;
    next_plan.value_int = !first_int;
    next_plan.term = first_int ? kUpToNanTerm : kRangeTerm;
    next_plan.nan_ordered = true;
    mcs::Job cut = plan_job(archives.of(first_int), job_id++, cut_plan);
    mcs::Job next = plan_job(archives.of(!first_int), job_id++, next_plan);
    check_type_visible(bench, archives.of(first_int), cut);
    check_type_visible(bench, archives.of(!first_int), next);

    JobRun& run = queue_job(host, cut);
    JobRun& after = queue_job(host, next);
    host.ring_doorbell();
    uint32_t depth = kFullBlocks / 4;
    bench.wait([&] { return committed(bench, run) >= depth; }, 400000, "blocks OK");
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_all();

    uint32_t from = first_aborted(bench, run);
    std::printf("abort after %u blocks OK: %s, committed below block %u\n", depth, describe(run.completion).c_str(),
                from);
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after abort");
    construction(bench, from > 0 && from < cut.block_count, "the abort lands inside the job");
    mcs::Expected expected = mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, from);
    expected.completion_code = mcs::kJobAborted;
    check_run(host, run, expected, true);
    std::printf("%s\n", describe(after.completion).c_str());
    check_run(host, after);
  }
}

TB_TEST(job_fields_bucket_counts) {
  Host host(bench);
  start(bench, host);
  bench.set_watchdog(40000);
  mcs::Archive archive = group_archive(bench.random, true, kFullBlocks, 0x1000000);
  store_raw(bench, archive);

  // a new bucket count at every job, with three narrow buckets over the head of block 0 and three
  // wide ones over the whole archive, so that a lane that kept the previous count puts samples in
  // other buckets
  const uint64_t wide = kGroupSpan * 342;
  const std::pair<uint16_t, uint64_t> settings[] = {
      {1024, kGroupSpan}, {3, kGroupSpan}, {0, kGroupSpan}, {3, wide}, {1024, kGroupSpan},
      {0, kGroupSpan},    {1024, kGroupSpan}, {3, kGroupSpan}, {1024, kGroupSpan}};
  uint16_t job_id = 0x4300;
  uint16_t previous = 0;
  size_t from = host.runs.size();
  for (size_t i = 0; i < std::size(settings); ++i) {
    JobPlan plan;
    plan.value_int = true;
    plan.buckets = settings[i].first;
    plan.width = settings[i].second;
    mcs::Job job = plan_job(archive, job_id++, plan);
    if (i > 0) {
      mcs::Job stale = job;
      stale.bucket_count = previous;
      unsigned moved = 0;
      for (size_t k = 0; k < archive.headers.size(); ++k) {
        bool differs = false;
        for (const mcs::DecodedSample& sample : block_samples(archive, k)) {
          differs = differs || mcs::bucket_index(job, sample.time) != mcs::bucket_index(stale, sample.time);
        }
        moved += differs;
      }
      std::printf("job %u: %u buckets after %u, %u of %u blocks in other buckets under the old count\n",
                  job.job_id, job.bucket_count, previous, moved, kFullBlocks);
      construction(bench, moved > 0, format("job %u: the old bucket count moves samples", job.job_id));
    }
    previous = job.bucket_count;
    queue_job(host, job);
  }
  host.ring_doorbell();
  host.wait_all();
  check_all(host, from);
}

TB_TEST(job_fields_idle_lanes) {
  Host host(bench);
  start(bench, host);
  slow_writes(bench);
  bench.set_watchdog(40000);
  LaneMeter lanes;
  lanes.attach(bench);
  Archives full = store_full(bench);
  Archives one;
  one.integer = group_archive(bench.random, true, 1, 0x3000000);
  one.binary32 = group_archive(bench.random, false, 1, 0x3400000);
  Archives two;
  two.integer = group_archive(bench.random, true, 2, 0x3800000);
  two.binary32 = group_archive(bench.random, false, 2, 0x3c00000);
  for (const Archives* small : {&one, &two}) {
    store_raw(bench, small->integer);
    store_raw(bench, small->binary32);
  }

  // a full job and a small one of the other type, which leaves most lanes idle with the first job's
  // fields, then a full job of the small one's type, then a small job of the other type again whose
  // lanes hold a field the next full job must replace
  struct Step {
    const Archives* archives;
    bool other;
    Term term;
    uint16_t buckets;
  };
  const Step steps[] = {{&full, false, kRangeTerm, kFullBuckets}, {&one, true, kNoTerm, 16},
                        {&full, true, kRangeTerm, kFullBuckets},  {&two, false, kRangeTerm, 32},
                        {&full, true, kNoTerm, kFullBuckets},     {&one, false, kNoTerm, 16},
                        {&full, false, kRangeTerm, kFullBuckets}};

  // first as one batch, then one job at a time with the engine idle between them, starting from
  // the other type
  uint16_t job_id = 0x4400;
  for (bool batch : {true, false}) {
    bool first_int = batch;
    if (!batch) quick_writes(bench);
    size_t from = host.runs.size();
    for (const Step& step : steps) {
      JobPlan plan;
      plan.value_int = first_int != step.other;
      plan.term = step.term;
      plan.buckets = step.buckets;
      const mcs::Archive& archive = step.archives->of(plan.value_int);
      mcs::Job job = plan_job(archive, job_id++, plan);
      check_type_visible(bench, archive, job);
      JobRun& run = queue_job(host, job);
      if (batch) continue;
      host.ring_doorbell();
      host.wait_done(run);
      bench.tick(200);
    }
    if (batch) {
      host.ring_doorbell();
      host.wait_all();
    }
    check_all(host, from);
  }
  bench.on_cycle = nullptr;
  check_every_lane(bench, lanes, "idle lanes");
}

TB_TEST(job_fields_join_limits) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  slow_writes(bench);
  bench.set_watchdog(40000);

  Archives a;
  a.integer = join_archive_a(true, 0x100000);
  a.binary32 = join_archive_a(false, 0x400000);
  Archives b;
  b.integer = join_archive_b(true, 0x800000);
  b.binary32 = join_archive_b(false, 0xa00000);
  for (const Archives* archives : {&a, &b}) {
    store_raw(bench, archives->integer);
    store_raw(bench, archives->binary32);
  }

  // joins with other limits back to back, a plain job between them, and B of the other type than A
  // in most, so each phase must take its own tag's type
  struct Step {
    bool join;
    bool a_int, b_int;
    uint64_t limit;
  };
  const Step steps[] = {{true, true, false, 0},          {true, false, true, 333},  {true, true, false, kNoLimit},
                        {false, false, false, 0},        {true, true, true, 100},   {false, true, false, 0},
                        {true, false, false, 1200},      {true, false, true, 0}};
  std::vector<uint64_t> limits;
  for (const Step& step : steps) {
    if (step.join) limits.push_back(step.limit);
  }

  uint16_t job_id = 0x4500;
  size_t from = host.runs.size();
  for (const Step& step : steps) {
    const mcs::Archive& archive = a.of(step.a_int);
    mcs::Job job = job_for(archive, job_id++);
    job.bucket_count = step.join ? 425 : 850;
    job.bucket_origin = kJoinBase;
    job.bucket_width = step.join ? 80 : 40;
    prepare_area(host, job);
    if (!step.join) {
      check_type_visible(bench, archive, job);
      host.submit(job, mcs::Faults(), false);
      continue;
    }

    mcs::JoinDescriptor descriptor = join_descriptor_for(b.of(step.b_int));
    add_b_range(descriptor);
    descriptor.asof_limit = step.limit;
    JobRun& run = host.submit_join(job, descriptor, mcs::Faults(), false);
    const std::vector<mcs::Window>& windows = run.expected.windows;
    bool placed = windows.size() == kJoinBlocksB;
    for (uint32_t k = 0; placed && k < kJoinBlocksB; ++k) {
      uint64_t start = kJoinBase + k * kJoinSpacing + kHitStart;
      placed = windows[k].start == start && windows[k].end == hold_end(k, step.limit);
    }
    construction(bench, placed, format("job %u: one window a B block, ending at its hold", job.job_id));
    unsigned alike = 0;
    for (uint64_t other : limits) {
      for (uint32_t k = 0; other != step.limit && k < kJoinBlocksB; ++k) {
        alike += samples_before(hold_end(k, other)) == samples_before(hold_end(k, step.limit));
      }
    }
    construction(bench, alike == 0,
                 format("job %u: every other limit of the test moves every window end across an A sample",
                        job.job_id));
    check_type_visible(bench, archive, run.job, &windows);
    check_b_type_visible(bench, b.of(step.b_int), run.job, descriptor);
  }
  host.ring_doorbell();
  host.wait_all();
  check_all(host, from);
}
