#include <algorithm>

#include "checks.h"
#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::Segment;

// base of block 10 in the review's archive, which the review gave as time 0
constexpr uint64_t kReviewBase = 1000000;
constexpr uint32_t kReviewBlocks = 16;

void construction(Bench& bench, bool ok, const std::string& what) {
  bench.checks.check(ok, what + " (test construction)");
}

void add_fault(Bench& bench, mcs::Faults& faults, uint64_t beat) {
  faults.bad_beats.insert(beat);
  bench.axi.options.read_errors.insert(beat);
}

void add_reread_fault(Bench& bench, mcs::Faults& faults, uint64_t beat) {
  faults.reread_bad_beats.insert(beat);
  bench.axi.options.reread_errors.insert(beat);
}

// values 3 and 8 in turns of four samples, so a value term of [5, 9] cuts intervals
Segment pulses(uint32_t samples, int32_t& current) {
  std::vector<int32_t> deltas;
  for (uint32_t i = 0; i < samples; ++i) {
    int32_t value = (i / 4) % 2 ? 8 : 3;
    deltas.push_back(value - current);
    current = value;
  }
  return mcs::literal_segment(deltas);
}

BlockPlan pulse_plan(uint64_t base, uint64_t step, uint32_t samples) {
  BlockPlan plan;
  plan.base_time = base;
  int32_t current = 0;
  plan.segments = {mcs::step_segment(step), pulses(samples, current), mcs::end_segment()};
  return plan;
}

// blocks 0 to 9 well before block 10, block 10 from the review's base with samples every 10 ns up to
// block10_end, block 11 with a bad magic at +300, block 12 at +500 failing its block crc, and three
// intact blocks after them
std::vector<BlockPlan> review_plans(uint64_t block10_end) {
  std::vector<BlockPlan> plans;
  for (uint64_t k = 0; k < 10; ++k) plans.push_back(pulse_plan(kReviewBase - 100000 + 10000 * k, 10, 60));
  plans.push_back(pulse_plan(kReviewBase, 10, uint32_t(block10_end / 10 + 1)));
  plans.push_back(pulse_plan(kReviewBase + 300, 10, 12));
  plans.push_back(pulse_plan(kReviewBase + 500, 10, 50));
  plans.push_back(pulse_plan(kReviewBase + 2000, 10, 40));
  plans.push_back(pulse_plan(kReviewBase + 2500, 10, 30));
  plans.push_back(pulse_plan(kReviewBase + 2900, 5, 40));
  return plans;
}

mcs::Archive review_archive(uint64_t block10_end, bool block12_crc = true, uint64_t window = 0x100000,
                            bool b_tag = false) {
  std::vector<BlockPlan> plans = review_plans(block10_end);
  mcs::Archive archive = b_tag ? archive_b(plans, true, window) : build_archive(plans, true, window);
  archive.headers[11].magic = 0;
  if (block12_crc) archive.headers[12].block_crc ^= 1;
  return archive;
}

// one job with its aggregate area in a filled slot, compared with the model
JobRun& run_area(Bench& bench, Host& host, mcs::Job job, const mcs::Faults& faults = mcs::Faults()) {
  prepare_area(host, job);
  JobRun& run = host.submit(job, faults);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  (void)bench;
  return run;
}

void expect_status(Bench& bench, const JobRun& run, uint32_t block, uint8_t status) {
  construction(bench, run.expected.status[block] == status,
               format("job %u model status of block %u is %s", run.job.job_id, block, mcs::status_name(status)));
}

bool bound_pruned(const mcs::Expected& expected, uint32_t block) {
  return std::find(expected.bound_pruned.begin(), expected.bound_pruned.end(), block) != expected.bound_pruned.end();
}

// bytes read on the bus from one block's payload
struct BlockReads {
  uint64_t low = 0, high = 0, bytes = 0;
  void attach(Bench& bench, const mcs::Archive& archive, uint32_t block) {
    low = archive.window_base + archive.headers[block].payload_offset;
    high = low + ((archive.headers[block].payload_length + 31) & ~uint64_t(31));
    bytes = 0;
    bench.axi.on_read = [this](uint64_t addr, unsigned beats, uint64_t) {
      uint64_t end = addr + uint64_t(beats) * kBeatBytes;
      if (addr < high && end > low) bytes += std::min(end, high) - std::max(addr, low);
    };
  }
};

}  // namespace

TB_TEST(next_base_buckets) {
  Host host(bench);
  start(bench, host);

  mcs::Archive archive = review_archive(1000);
  store_raw(bench, archive);

  // 100 ns buckets from block 10's base, ten over block 10's span and past block 15's end
  mcs::Job job = job_for(archive, 0x9b00);
  job.bucket_count = 32;
  job.bucket_origin = kReviewBase;
  job.bucket_width = 100;
  JobRun& run = run_area(bench, host, job);
  expect_status(bench, run, 10, mcs::kStatusTimeOrder);
  expect_status(bench, run, 11, mcs::kStatusBadMagic);
  expect_status(bench, run, 12, mcs::kStatusCrcMismatch);
  for (uint32_t bucket = 0; bucket < 20; ++bucket) {
    construction(bench, run.expected.buckets[bucket].count == 0, format("bucket %u empty in the model", bucket));
  }

  // the same with a value term and buckets that start before block 10
  mcs::Job cut = job_for(archive, 0x9b01);
  add_term(cut, mcs::kTermValue, 5, 9);
  cut.bucket_count = 64;
  cut.bucket_origin = kReviewBase - 2000;
  cut.bucket_width = 100;
  run_area(bench, host, cut);
  if (bench.memory.read_u8(run.job.status_addr + 10) == mcs::kStatusTimeOrder) cover("next_base_far_bound_time_order");
}

TB_TEST(next_base_intervals) {
  Host host(bench);
  start(bench, host);

  // block 10 past block 12's base, then below it, then below it with block 12 intact
  const struct {
    uint64_t block10_end;
    bool block12_crc;
    uint8_t block10_status;
  } variants[] = {{1000, true, mcs::kStatusTimeOrder}, {490, true, mcs::kStatusOk}, {490, false, mcs::kStatusOk}};
  uint16_t job_id = 0x9b10;
  uint64_t window = 0x100000;
  for (const auto& variant : variants) {
    mcs::Archive archive = review_archive(variant.block10_end, variant.block12_crc, window);
    window += 0x100000;
    store_raw(bench, archive);
    mcs::Job job = job_for(archive, job_id++);
    add_term(job, mcs::kTermValue, 5, 9);
    JobRun& run = run_job(bench, host, job);
    expect_status(bench, run, 10, variant.block10_status);
    expect_status(bench, run, 12, variant.block12_crc ? mcs::kStatusCrcMismatch : mcs::kStatusOk);

    // an interval that ends at block 10's last sample never joins one of block 12
    mcs::Job all = job_for(archive, job_id++);
    run_job(bench, host, all);
  }
}

TB_TEST(next_base_join) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // A holds one sample every 5 ns over the whole span of B's blocks 10 to 15
  std::vector<BlockPlan> a_plans;
  for (uint64_t k = 0; k < 4; ++k) {
    a_plans.push_back(plan_at(kReviewBase - 200 + 1000 * k, {mcs::step_segment(5), mcs::run_segment(int32_t(k), 200),
                                                            mcs::end_segment()}));
  }
  mcs::Archive a = archive_a(a_plans);
  a.store(bench.memory);

  uint16_t job_id = 0x9b20;
  uint64_t window = kWindowB;
  for (uint64_t block10_end : {uint64_t(1000), uint64_t(490)}) {
    mcs::Archive b = review_archive(block10_end, true, window, true);
    window += 0x100000;
    b.store(bench.memory);
    // B's value 3 matches block 10's last sample when it ends at 490, whose hold then runs for its own
    // step whatever the limit, because block 11 is not header-valid
    for (uint64_t limit : {uint64_t(0), uint64_t(7), kNoLimit}) {
      for (int32_t value : {3, 8}) {
        mcs::Job job = job_for(a, job_id++);
        job.bucket_count = 40;
        job.bucket_origin = kReviewBase - 200;
        job.bucket_width = 100;
        JobRun& run = run_join_job(bench, host, job, b_equal(b, value, limit));
        construction(bench,
                     run.expected.b_status[10] == (block10_end == 1000 ? mcs::kStatusTimeOrder : mcs::kStatusOk),
                     "B block 10 status in the model");
        construction(bench, run.expected.b_status[12] == mcs::kStatusCrcMismatch, "B block 12 flagged in the model");
        construction(bench, !run.expected.windows.empty(), "the model holds windows");
        bool held = std::find(run.expected.windows.begin(), run.expected.windows.end(),
                              mcs::Window{kReviewBase + 480, kReviewBase + 500}) != run.expected.windows.end();
        if (block10_end == 490 && value == 3) {
          construction(bench, held, "block 10's last window ends at its last sample's end in the model");
        }
      }
    }
  }
}

TB_TEST(next_base_intact) {
  Layout layout;
  layout.qlog_size = 1024;
  Host host(bench, layout);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 600;
  spec.mean_payload_bytes = 160;
  spec.value_int = true;
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
  uint64_t directory = archive.directory_addr;

  // one bad header of each kind, each followed by a valid block, at bitmap word edges (255, 256 and
  // 512), directory burst edges (47, 64, 319) and elsewhere, a run of five, and a bad last header
  mcs::Faults faults;
  std::vector<uint32_t> bad;
  auto bad_magic = [&](uint32_t k) {
    archive.headers[k].magic = 0x4d43534c;
    bad.push_back(k);
  };
  auto bad_crc = [&](uint32_t k) {
    archive.headers[k].header_crc ^= 0x100;
    bad.push_back(k);
  };
  auto wrong_tag = [&](uint32_t k) {
    archive.headers[k].tag ^= 1;
    mcs::seal_header(archive.headers[k], archive.payloads[k].data(), archive.headers[k].payload_length);
    bad.push_back(k);
  };
  auto read_error = [&](uint32_t k, unsigned beat) {
    add_fault(bench, faults, directory + 64ull * k + 32 * beat);
    bad.push_back(k);
  };
  bad_magic(2);
  bad_crc(47);
  wrong_tag(64);
  read_error(130, 1);
  bad_magic(255);
  read_error(257, 0);
  bad_crc(319);
  for (uint32_t k = 400; k < 405; ++k) {
    switch (k % 4) {
      case 0: bad_magic(k); break;
      case 1: bad_crc(k); break;
      case 2: wrong_tag(k); break;
      default: read_error(k, 1); break;
    }
  }
  wrong_tag(511);
  bad_magic(512);
  bad_magic(599);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x9b30);
  job.bucket_count = 256;
  job.bucket_origin = archive.headers.front().base_time;
  job.bucket_width = std::max<uint64_t>(1, (archive.headers.back().base_time - job.bucket_origin) / 256);
  JobRun& run = run_area(bench, host, job, faults);
  unsigned ok = 0;
  for (uint32_t k = 0; k < spec.blocks; ++k) {
    bool flagged = std::find(bad.begin(), bad.end(), k) != bad.end();
    if (!flagged) ok += run.expected.status[k] == mcs::kStatusOk;
  }
  construction(bench, ok + bad.size() == spec.blocks, "every block but the bad headers OK in the model");
  unsigned engine_ok = 0;
  for (uint32_t k = 0; k < spec.blocks; ++k) engine_ok += bench.memory.read_u8(run.job.status_addr + k) == mcs::kStatusOk;
  std::printf("%u of %zu intact blocks OK\n", engine_ok, spec.blocks - bad.size());

  // a value range that prunes some blocks around the bad headers
  mcs::Job cut = job_for(archive, 0x9b31);
  middle_value_term(cut, archive);
  run_area(bench, host, cut, faults);
}

TB_TEST(next_base_pruned) {
  Host host(bench);
  start(bench, host);

  // block 4 runs from T to T + 400, block 5's header is bad and block 6 starts at T + 500; a time term
  // on [T + 500, T + 600] is false for block 4 only with T + 500 as its bound. With blocks 5 and 6 bad
  // the bound is block 7's base at T + 1000, and the term moves there
  const uint64_t base = kReviewBase;
  auto plans = [&] {
    std::vector<BlockPlan> out;
    for (uint64_t k = 0; k < 4; ++k) out.push_back(pulse_plan(base - 5000 + 1000 * k, 10, 50));
    out.push_back(pulse_plan(base, 10, 41));
    out.push_back(pulse_plan(base + 450, 10, 4));
    out.push_back(pulse_plan(base + 500, 10, 30));
    out.push_back(pulse_plan(base + 1000, 1, 5));
    out.push_back(pulse_plan(base + 2000, 10, 30));
    return out;
  };

  uint16_t job_id = 0x9b40;
  uint64_t window = 0x100000;
  for (unsigned variant = 0; variant < 4; ++variant) {
    mcs::Archive archive = build_archive(plans(), true, window);
    window += 0x100000;
    mcs::Faults faults;
    // a bad magic, a header crc, a directory read error, then two bad entries in a row
    if (variant == 0) archive.headers[5].magic = 0;
    if (variant == 1) archive.headers[5].header_crc ^= 1;
    if (variant == 2) add_fault(bench, faults, archive.directory_addr + 5 * 64 + 32);
    if (variant == 3) {
      archive.headers[5].magic = 0;
      archive.headers[6].tag ^= 1;
      mcs::seal_header(archive.headers[6], archive.payloads[6].data(), archive.headers[6].payload_length);
    }
    store_raw(bench, archive);

    uint64_t bound = variant == 3 ? base + 1000 : base + 500;
    BlockReads reads;
    reads.attach(bench, archive, 4);
    mcs::Job job = job_for(archive, job_id++);
    add_term(job, mcs::kTermTime, bound, bound + 100);
    JobRun& run = run_job(bench, host, job, faults);
    expect_status(bench, run, 4, mcs::kStatusPruned);
    construction(bench, bound_pruned(run.expected, 4), "block 4 pruned by the candidate pass in the model");
    bench.checks.equal(reads.bytes, 0, format("job %u payload bytes read from block 4", run.job.job_id));
    if (bench.memory.read_u8(run.job.status_addr + 4) == mcs::kStatusPruned) cover("next_base_candidate_pruned");

    // a term that reaches below the bound keeps block 4 and decodes it
    reads.attach(bench, archive, 4);
    mcs::Job wide = job_for(archive, job_id++);
    add_term(wide, mcs::kTermTime, base + 350, bound + 100);
    JobRun& kept = run_job(bench, host, wide, faults);
    expect_status(bench, kept, 4, mcs::kStatusOk);
    bench.checks.equal(reads.bytes, (archive.headers[4].payload_length + 31) & ~uint64_t(31),
                       format("job %u payload bytes read from block 4", kept.job.job_id));
    bench.axi.on_read = nullptr;
    bench.axi.options.read_errors.clear();
  }
}

TB_TEST(next_base_order) {
  Host host(bench);
  start(bench, host);

  // block 3's following header is bad and the nearest header-valid block, 5, lies at or below block
  // 3's base and fails ORDER, so block 3 has no bound; block 6 follows at T + 1000
  const uint64_t base = kReviewBase;
  uint16_t job_id = 0x9b50;
  uint64_t window = 0x100000;
  const struct {
    uint64_t block5_base;
    uint32_t block3_samples;  // every 10 ns
  } variants[] = {{base - 100, 60}, {base, 60}, {base - 100, 150}};
  for (const auto& variant : variants) {
    std::vector<BlockPlan> plans;
    for (uint64_t k = 0; k < 3; ++k) plans.push_back(pulse_plan(base - 5000 + 1000 * k, 10, 50));
    plans.push_back(pulse_plan(base, 10, variant.block3_samples));
    plans.push_back(pulse_plan(base + 300, 10, 10));
    plans.push_back(pulse_plan(variant.block5_base, 10, 8));
    plans.push_back(pulse_plan(base + 1000, 10, 40));
    plans.push_back(pulse_plan(base + 2000, 10, 40));
    mcs::Archive archive = build_archive(plans, true, window);
    window += 0x100000;
    archive.headers[4].magic = 0;
    store_raw(bench, archive);

    mcs::Job job = job_for(archive, job_id++);
    job.bucket_count = 40;
    job.bucket_origin = base - 1000;
    job.bucket_width = 100;
    JobRun& run = run_area(bench, host, job);
    expect_status(bench, run, 3, mcs::kStatusOk);
    expect_status(bench, run, 5, mcs::kStatusOrder);
    expect_status(bench, run, 6, mcs::kStatusOk);

    mcs::Job cut = job_for(archive, job_id++);
    add_term(cut, mcs::kTermValue, 5, 9);
    run_job(bench, host, cut);
  }
}

TB_TEST(next_base_abort_policy) {
  Host host(bench);
  start(bench, host);

  // block 5 runs to T + 1000, block 6 has a bad magic and block 7 starts at T + 500: the walk stops at
  // block 6, and block 5's bound is read from above that limit
  const uint64_t base = kReviewBase;
  uint16_t job_id = 0x9b60;
  uint64_t window = 0x100000;
  const struct {
    uint32_t block5_samples;
    bool time_term;
    uint8_t block5_status;
  } variants[] = {{101, false, mcs::kStatusTimeOrder}, {45, false, mcs::kStatusOk}, {41, true, mcs::kStatusPruned}};
  for (const auto& variant : variants) {
    std::vector<BlockPlan> plans;
    for (uint64_t k = 0; k < 5; ++k) plans.push_back(pulse_plan(base - 5000 + 1000 * k, 10, 50));
    plans.push_back(pulse_plan(base, 10, variant.block5_samples));
    plans.push_back(pulse_plan(base + 300, 10, 10));
    plans.push_back(pulse_plan(base + 500, 10, 30));
    plans.push_back(pulse_plan(base + 2000, 10, 30));
    mcs::Archive archive = build_archive(plans, true, window);
    window += 0x100000;
    archive.headers[6].magic = 0;
    store_raw(bench, archive);

    mcs::Job job = job_for(archive, job_id++);
    job.abort_on_error = true;
    job.bucket_count = 16;
    job.bucket_origin = base - 200;
    job.bucket_width = 100;
    if (variant.time_term) add_term(job, mcs::kTermTime, base + 500, base + 600);
    JobRun& run = run_area(bench, host, job);
    construction(bench, run.expected.completion_code == mcs::kJobPolicyAborted, "policy abort in the model");
    expect_status(bench, run, 5, variant.block5_status);
    expect_status(bench, run, 7, mcs::kStatusAborted);
  }
}

TB_TEST(next_base_random) {
  Layout layout;
  layout.qlog_size = 2048;
  Host host(bench, layout);
  start(bench, host);
  random_traffic(bench, 0.1 + bench.random.below(30) / 100.0);
  bench.axi.options.read_latency = bench.random.range(20, 300);
  bench.set_watchdog(40000);

  uint16_t job_id = 0x9b70;
  unsigned far_time_order = 0;
  unsigned far_pruned = 0;
  for (unsigned round = 0; round < 3; ++round) {
    mcs::ArchiveSpec spec;
    spec.blocks = bench.random.range(120, 240);
    spec.value_int = bench.random.chance(0.5);
    spec.mean_payload_bytes = bench.random.range(96, 400);
    spec.step_change_probability = bench.random.below(20) / 100.0;
    spec.long_gap_probability = bench.random.below(10) / 100.0;
    spec.window_base = spec.directory_addr = 0x1000000 * (1 + round);
    mcs::Archive archive = mcs::make_archive(spec, bench.random.next());
    if (bench.random.chance(0.5)) mcs::fuzz_archive(archive, 0.05, bench.random.chance(0.5), bench.random.next());

    // bad headers, singly and in runs, and a block after some of them moved back into the span of the
    // block before the bad ones, so that block ends TIME_ORDER or is pruned by its far bound
    mcs::Faults faults;
    uint64_t directory = archive.directory_addr;
    uint32_t count = spec.blocks;
    for (uint32_t k = 1; k + 1 < count; ++k) {
      if (!bench.random.chance(0.12)) continue;
      uint32_t run = bench.random.chance(0.3) ? uint32_t(bench.random.range(2, 4)) : 1;
      uint32_t last = std::min(count - 1, k + run);
      for (uint32_t j = k; j < last; ++j) {
        switch (bench.random.below(4)) {
          case 0: archive.headers[j].magic = 0; break;
          case 1: archive.headers[j].header_crc ^= 1u << bench.random.below(32); break;
          case 2:
            archive.headers[j].tag ^= 1;
            mcs::seal_header(archive.headers[j], archive.payloads[j].data(), archive.headers[j].payload_length);
            break;
          default: add_fault(bench, faults, directory + 64ull * j + 32 * bench.random.below(2)); break;
        }
      }
      if (last < count && bench.random.chance(0.5)) {
        const mcs::Header& before = archive.headers[k - 1];
        mcs::Header& after = archive.headers[last];
        uint64_t room = after.base_time - before.base_time;
        if (room > 2) {
          after.base_time = before.base_time + 1 + bench.random.below(room - 1);
          mcs::seal_header(after, archive.payloads[last].data(), after.payload_length);
        }
      }
      // the entry that bounds block k - 1 fails when the candidate pass reads it again
      if (last < count && bench.random.chance(0.15)) add_reread_fault(bench, faults, directory + 64ull * last);
      k = last;
    }
    // a bad last header now and then
    if (bench.random.chance(0.5)) archive.headers[count - 1].magic = 0;
    store_raw(bench, archive);

    mcs::Job all = job_for(archive, job_id++);
    all.bucket_count = uint16_t(bench.random.range(1, 1024));
    all.bucket_origin = archive.headers.front().base_time;
    all.bucket_width = std::max<uint64_t>(1, (archive.headers.back().base_time - all.bucket_origin) / all.bucket_count);
    prepare_area(host, all);
    host.submit(all, faults, false);

    // a time term over part of the span and a value range; the first job has read every re-read
    // fault once, so each of them fails every read of the second
    mcs::Faults later = faults;
    later.bad_beats.insert(faults.reread_bad_beats.begin(), faults.reread_bad_beats.end());
    later.reread_bad_beats.clear();
    mcs::Job cut = job_for(archive, job_id++);
    uint64_t first = archive.headers.front().base_time;
    uint64_t span = archive.headers.back().base_time - first + 1;
    uint64_t low = first + bench.random.below(span);
    add_term(cut, mcs::kTermTime, low, low + bench.random.below(span / 4 + 1));
    if (bench.random.chance(0.5)) middle_value_term(cut, archive, 1);
    prepare_area(host, cut);
    host.submit(cut, later, false);
    host.ring_doorbell();
    host.wait_all(4000000);

    for (JobRun& run : host.runs) {
      if (run.job.job_id < job_id - 2) continue;
      std::printf("%s\n", describe(run.completion).c_str());
      check_run(host, run);
      for (uint32_t k = 0; k < run.job.block_count; ++k) {
        if (bound_pruned(run.expected, k)) ++far_pruned;
        if (run.expected.status[k] == mcs::kStatusTimeOrder && k + 1 < run.job.block_count &&
            run.expected.status[k + 1] >= mcs::kStatusDirReadError && run.expected.status[k + 1] <= mcs::kStatusWindow) {
          ++far_time_order;
        }
      }
    }
  }
  std::printf("blocks pruned by a far bound %u, TIME_ORDER before a bad header %u\n", far_pruned, far_time_order);
  construction(bench, far_time_order > 0, "some block ends TIME_ORDER before a bad header");
}
