#include <algorithm>
#include <climits>

#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::PatternBlockSpec;
using mcs::PatternPiece;

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr uint64_t kNone = ~uint64_t(0);

// the classes of the specification's examples: product 0 from 410 up is H, product 1 up to 379 is R
constexpr int32_t kHold = 420;
constexpr int32_t kBetween = 400;
constexpr int32_t kRecovery = 370;

uint32_t bits(int32_t value) { return uint32_t(value); }

PatternBlockSpec block_of(std::vector<PatternPiece> pieces, int64_t gap = 0) {
  PatternBlockSpec block;
  block.pieces = std::move(pieces);
  block.gap = gap;
  return block;
}

PatternPiece hold(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kHold), count, step); }
PatternPiece between(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kBetween), count, step); }
PatternPiece recovery(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kRecovery), count, step); }

mcs::Archive store_pattern(Bench& bench, const std::vector<PatternBlockSpec>& blocks, uint64_t first_base = 1000,
                           uint64_t window = kWindowA, bool value_int = true) {
  mcs::PatternArchiveSpec spec;
  spec.value_int = value_int;
  spec.first_base_time = first_base;
  spec.window_base = window;
  spec.blocks = blocks;
  mcs::Archive archive = mcs::make_pattern_archive(spec);
  archive.store(bench.memory);
  return archive;
}

// two value bands, each a product of its own; the recovery mask picks R
mcs::Job band_job(const mcs::Archive& archive, uint16_t job_id, int32_t hold_low = 410, int32_t recovery_high = 379) {
  mcs::Job job = job_for(archive, job_id);
  add_term(job, mcs::kTermValue, bits(hold_low), bits(INT32_MAX), 0);
  add_term(job, mcs::kTermValue, bits(INT32_MIN), bits(recovery_high), 1);
  return job;
}

mcs::PatternExtension extension_of(uint64_t min_hold, uint64_t max_wait, uint8_t mask = 0x02) {
  mcs::PatternExtension extension;
  extension.min_hold = min_hold;
  extension.max_wait = max_wait;
  extension.recovery_mask = mask;
  return extension;
}

struct Want {
  uint64_t start, end, recovery;
  uint32_t count;
  bool joined;
};

// the model's episodes against those the stimulus was built for
void construction(Bench& bench, const mcs::Expected& expected, const std::vector<Want>& want,
                  const std::string& what) {
  bool same = expected.pattern && expected.episodes.size() == want.size();
  for (size_t i = 0; same && i < want.size(); ++i) {
    const mcs::Episode& got = expected.episodes[i];
    same = got.hold_start == want[i].start && got.hold_end == want[i].end &&
           got.recovery_start == want[i].recovery && got.hold_count == want[i].count &&
           got.joined == want[i].joined;
  }
  if (!same) {
    for (const mcs::Episode& got : expected.episodes) {
      std::printf("  model episode s %llu e %llu r %llu count %u joined %d\n", (unsigned long long)got.hold_start,
                  (unsigned long long)got.hold_end, (unsigned long long)got.recovery_start, got.hold_count,
                  got.joined);
    }
  }
  bench.checks.check(same, what + ": model episodes as built (test construction)");
}

void construction(Bench& bench, bool ok, const std::string& what) {
  bench.checks.check(ok, what + " (test construction)");
}

JobRun& submit_pattern_job(Host& host, mcs::Job job, const mcs::PatternExtension& extension,
                           const mcs::Faults& faults = mcs::Faults(), bool ring = true) {
  if (job.aggregate_addr == 0) prepare_area(host, job);
  return host.submit_pattern(job, extension, faults, ring);
}

void finish(Host& host, JobRun& run, const std::string& what) {
  host.wait_done(run);
  std::printf("%-44s %s\n", what.c_str(), describe(run.completion).c_str());
  check_run(host, run);
}

// one pattern job, with the model's episodes checked against the built ones first
JobRun& run_pattern(Bench& bench, Host& host, const mcs::Job& job, const mcs::PatternExtension& extension,
                    const std::vector<Want>& want, const std::string& what,
                    const mcs::Faults& faults = mcs::Faults()) {
  JobRun& run = submit_pattern_job(host, job, extension, faults);
  construction(bench, run.expected, want, what);
  finish(host, run, what);
  return run;
}

// a block of neither class whose header claims the hold range, so the zone map keeps it a candidate
void widen(mcs::Archive& archive, uint32_t block) {
  archive.headers[block].max_value = bits(450);
  reseal(archive, block);
}

// neither class at step 1 in many short runs and pairs, a block that takes a while to decode
PatternBlockSpec filler(unsigned rounds) {
  std::vector<PatternPiece> pieces;
  for (unsigned i = 0; i < rounds; ++i) {
    pieces.push_back(mcs::level_piece(bits(kBetween + 1 + int32_t(i % 5)), 3, 1));
    pieces.push_back(mcs::pair_piece(bits(390), bits(405)));
  }
  return block_of(pieces);
}

void begin(Bench& bench, Host& host) {
  start(bench, host);
  quick_memory(bench);
}

}  // namespace

TB_TEST(pattern_thresholds) {
  Host host(bench);
  begin(bench, host);

  // the specification's block: hold [1000, 1300) of 30 samples, two samples of neither class, and a
  // recovery from 1320
  mcs::Archive example = store_pattern(bench, {block_of({hold(30, 10), between(2), recovery(5)})});
  uint16_t job_id = 0x5100;
  struct Threshold {
    uint64_t min_hold, max_wait;
    std::vector<Want> want;
    const char* what;
  };
  const Threshold thresholds[] = {
      {300, 20, {{1000, 1300, 1320, 30, false}}, "T and U met exactly"},
      {301, 20, {}, "T missed by 1 ns"},
      {300, 19, {}, "U missed by 1 ns"},
      {300, 0, {}, "U of 0 behind two samples of neither class"},
      {0, 20, {{1000, 1300, 1320, 30, false}}, "T of 0"},
      {300, kNone, {{1000, 1300, 1320, 30, false}}, "U of all ones"},
  };
  for (const Threshold& threshold : thresholds) {
    run_pattern(bench, host, band_job(example, job_id++), extension_of(threshold.min_hold, threshold.max_wait),
                threshold.want, threshold.what);
  }

  // the recovery right at the hold's end: U of 0 gives the episode
  mcs::Archive direct = store_pattern(bench, {block_of({hold(30, 10), recovery(5)})}, 1000, 0x200000);
  run_pattern(bench, host, band_job(direct, job_id++), extension_of(300, 0), {{1000, 1300, 1300, 30, false}},
              "U of 0 at the hold's end");

  // T of 0 makes every hold long, single samples of step 1 included; each recovery ends a wait
  mcs::Archive single = store_pattern(
      bench, {block_of({hold(1, 1), recovery(1), between(3), hold(1), between(1), recovery(2), hold(2), between(1)})},
      5000, 0x300000);
  run_pattern(bench, host, band_job(single, job_id++), extension_of(0, 0),
              {{5000, 5001, 5001, 1, false}}, "T of 0 and U of 0 on single samples");
  run_pattern(bench, host, band_job(single, job_id++), extension_of(0, 2),
              {{5000, 5001, 5001, 1, false}, {5005, 5006, 5007, 1, false}}, "T of 0, U of 2");
  run_pattern(bench, host, band_job(single, job_id++), extension_of(2, kNone), {}, "T of 2 on single samples");

  // a recovery 2^40 ns after the hold: only no limit reaches it
  const uint64_t far = uint64_t(1) << 40;
  mcs::Archive distant = store_pattern(bench, {block_of({hold(10, 10), between(1, far), recovery(3, 10)})}, 1000,
                                       0x400000);
  const uint64_t far_recovery = 1100 + far;
  run_pattern(bench, host, band_job(distant, job_id++), extension_of(100, kNone),
              {{1000, 1100, far_recovery, 10, false}}, "U of all ones, recovery 2^40 ns on");
  run_pattern(bench, host, band_job(distant, job_id++), extension_of(100, far), {{1000, 1100, far_recovery, 10, false}},
              "U of 2^40, met exactly");
  run_pattern(bench, host, band_job(distant, job_id++), extension_of(100, far - 1), {}, "U of 2^40 - 1");
}

TB_TEST(pattern_join_blocks) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5200;

  // block 0 ends with six holds from 940 to 990, block 1 starts at 1000 with six more
  mcs::Archive two = store_pattern(bench, {block_of({between(4, 10), hold(6)}), block_of({hold(6, 10), recovery(4)})},
                                   900);
  run_pattern(bench, host, band_job(two, job_id++), extension_of(120, 0), {{940, 1060, 1060, 12, true}},
              "hold of 120 across two blocks");
  run_pattern(bench, host, band_job(two, job_id++), extension_of(121, 0), {}, "T 1 ns above the joined hold");

  // the same blocks 10 ns apart do not join, and neither half is long
  mcs::Archive apart = store_pattern(
      bench, {block_of({between(4, 10), hold(6)}), block_of({hold(6, 10), recovery(4)}, 10)}, 900, 0x200000);
  run_pattern(bench, host, band_job(apart, job_id++), extension_of(61, kNone), {}, "two holds of 60 with a gap");
  run_pattern(bench, host, band_job(apart, job_id++), extension_of(60, 0), {{1010, 1070, 1070, 6, false}},
              "the second hold of 60 alone");

  // four holds, a block of five and four more: 130 ns only across all three blocks
  mcs::Archive three = store_pattern(bench,
                                     {block_of({recovery(3, 10), hold(4)}), block_of({hold(5, 10)}),
                                      block_of({hold(4, 10), between(2), recovery(3)})},
                                     2000, 0x300000);
  run_pattern(bench, host, band_job(three, job_id++), extension_of(130, 20), {{2030, 2160, 2180, 13, true}},
              "hold of 130 across three blocks");
  run_pattern(bench, host, band_job(three, job_id++), extension_of(131, kNone), {}, "T 1 ns above three blocks");

  // the last sample of block 0 lasts past block 1's base, so the hold joins and the recovery comes
  // before its end (the specification's example, 905 to 1005 and r 1000)
  PatternBlockSpec inside = block_of({recovery(3, 5)});
  inside.base = 1000;
  mcs::Archive overlap = store_pattern(bench, {block_of({between(1, 10), hold(10)}), inside}, 895, 0x400000);
  run_pattern(bench, host, band_job(overlap, job_id++), extension_of(100, 0), {{905, 1005, 1000, 10, false}},
              "recovery before the hold's end");
}

TB_TEST(pattern_flagged_recovery) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5300;

  // block 1 holds a recovery and a long tail of neither class at step 1, so it is the head block
  // for most of its decoding, and fails its CRC; block 2's recovery starts 2,100 ns after the hold
  auto build = [&](uint64_t window, int64_t second_gap) {
    std::vector<PatternPiece> head = {recovery(5, 10), mcs::pair_piece(bits(kHold), bits(kRecovery))};
    for (int i = 0; i < 1000; ++i) head.push_back(mcs::level_piece(bits(kBetween + i % 2), 2, 1));
    std::vector<PatternBlockSpec> blocks = {block_of({between(2, 10), hold(30)}), block_of(head),
                                            block_of({between(1, 1), recovery(4, 10)}, second_gap)};
    mcs::Archive archive = store_pattern(bench, blocks, 1000, window);
    break_block_crc(archive, 1);
    archive.store(bench.memory);
    return archive;
  };
  mcs::Archive archive = build(kWindowA, 0);
  // hold [1020, 1320), block 1 from 1320 to 3390, block 2's recovery at 3391
  const uint64_t recovery_start = 3391;
  const uint64_t wait = recovery_start - 1320;
  JobRun& met = run_pattern(bench, host, band_job(archive, job_id++), extension_of(300, wait),
                            {{1020, 1320, recovery_start, 30, false}}, "later recovery by the deadline");
  bench.checks.equal(bench.memory.read_u8(met.job.status_addr + 1), mcs::kStatusCrcMismatch, "block 1 flagged");
  if (met.completion.code == mcs::kJobOk && met.records.size() == 1) cover("pattern_flagged_head_recovery");
  run_pattern(bench, host, band_job(archive, job_id++), extension_of(300, wait - 1), {}, "later recovery 1 ns late");

  // the recovery of block 2 further on in time, past a U that block 1's own recovery would have met
  mcs::Archive later = build(0x300000, 500);
  run_pattern(bench, host, band_job(later, job_id++), extension_of(300, 10), {}, "block 1's recovery absent");
  run_pattern(bench, host, band_job(later, job_id++), extension_of(300, wait + 500),
              {{1020, 1320, recovery_start + 500, 30, false}}, "later recovery after a gap");
}

TB_TEST(pattern_flagged_between) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5400;

  // block 1 holds a short hold that would cancel the wait and fails its CRC; block 2 holds neither
  // class and is pruned; block 3 starts with the recovery
  std::vector<PatternBlockSpec> blocks = {
      block_of({between(3, 10), hold(20)}),
      block_of({between(2, 10), hold(1), between(300, 1), recovery(2, 10)}),
      block_of({between(40, 10)}),
      block_of({recovery(3, 10), hold(3), between(1)})};
  mcs::Archive archive = store_pattern(bench, blocks, 1000);
  break_block_crc(archive, 1);
  archive.store(bench.memory);
  // hold [1030, 1230), block 1 ends at 1580, block 2 at 1980
  JobRun& run = run_pattern(bench, host, band_job(archive, job_id++), extension_of(200, 750),
                            {{1030, 1230, 1980, 20, false}}, "flagged and pruned blocks in the wait");
  bench.checks.equal(bench.memory.read_u8(run.job.status_addr + 2), mcs::kStatusPruned, "block 2 PRUNED");
  run_pattern(bench, host, band_job(archive, job_id++), extension_of(200, 749), {}, "deadline 1 ns short");

  // the same with block 1 flagged in the directory pass, and the pruned block first
  std::vector<PatternBlockSpec> swapped = {blocks[0], blocks[2], blocks[1], blocks[3]};
  mcs::Archive directory = store_pattern(bench, swapped, 1000, 0x300000);
  directory.headers[2].magic = 0x4253434e;
  directory.store(bench.memory);
  run_pattern(bench, host, band_job(directory, job_id++), extension_of(200, 750), {{1030, 1230, 1980, 20, false}},
              "pruned block, then a bad magic, in the wait");
}

TB_TEST(pattern_overlap) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5500;

  // H from 410 up and R up to 450 share 410 to 450, where a sample is hold
  std::vector<PatternBlockSpec> blocks = {
      block_of({mcs::level_piece(460, 5, 10), mcs::level_piece(430, 5), mcs::level_piece(300, 3),
                mcs::level_piece(430, 1), mcs::level_piece(300, 2), mcs::level_piece(500, 2)}),
      block_of({mcs::level_piece(440, 4, 10), mcs::level_piece(200, 2)})};
  mcs::Archive archive = store_pattern(bench, blocks, 1000);
  mcs::Job job = band_job(archive, job_id++, 410, 450);
  run_pattern(bench, host, job, extension_of(100, 0), {{1000, 1100, 1100, 10, false}}, "overlap is hold, R as product 1");
  run_pattern(bench, host, job, extension_of(10, 0),
              {{1000, 1100, 1100, 10, false}, {1130, 1140, 1140, 1, false}, {1160, 1220, 1220, 6, true}},
              "overlap is hold, short holds");

  // the products swapped, so the recovery mask is bit 0
  mcs::Job swapped = job_for(archive, job_id++);
  add_term(swapped, mcs::kTermValue, bits(INT32_MIN), bits(450), 0);
  add_term(swapped, mcs::kTermValue, bits(410), bits(INT32_MAX), 1);
  run_pattern(bench, host, swapped, extension_of(100, 0, 0x01), {{1000, 1100, 1100, 10, false}},
              "overlap is hold, R as product 0");

  // three products, R the middle one, H the OR of the other two
  mcs::Job three = job_for(archive, job_id++);
  add_term(three, mcs::kTermValue, bits(455), bits(INT32_MAX), 0);
  add_term(three, mcs::kTermValue, bits(INT32_MIN), bits(450), 1);
  add_term(three, mcs::kTermValue, bits(420), bits(445), 2);
  run_pattern(bench, host, three, extension_of(50, 0, 0x02),
              {{1000, 1100, 1100, 10, false}, {1160, 1220, 1220, 6, true}}, "H from two products");
}

TB_TEST(pattern_short_hold) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5600;

  // hold [1000, 1200), neither, a hold of one sample at 1300, neither, recovery at 1320
  mcs::Archive cancelled =
      store_pattern(bench, {block_of({hold(20, 10), between(10), hold(1), between(1), recovery(3)})});
  run_pattern(bench, host, band_job(cancelled, job_id++), extension_of(100, kNone), {},
              "short hold between a long hold and its recovery");
  run_pattern(bench, host, band_job(cancelled, job_id++), extension_of(10, kNone), {{1300, 1310, 1320, 1, false}},
              "the short hold long enough itself");

  // the same without the short hold
  mcs::Archive kept = store_pattern(bench, {block_of({hold(20, 10), between(12), recovery(3)})}, 1000, 0x200000);
  run_pattern(bench, host, band_job(kept, job_id++), extension_of(100, kNone), {{1000, 1200, 1320, 20, false}},
              "no hold between");

  // a second long hold replaces the first, and a short hold in the next block cancels a wait
  mcs::Archive replaced = store_pattern(
      bench,
      {block_of({hold(20, 10), between(2), hold(12), between(2), recovery(2), hold(15), between(1)}),
       block_of({between(3, 10), hold(5), recovery(2)}), block_of({hold(12, 10), recovery(1)})},
      1000, 0x300000);
  run_pattern(bench, host, band_job(replaced, job_id++), extension_of(100, kNone),
              {{1220, 1340, 1360, 12, false}, {1640, 1760, 1760, 12, false}}, "replacing and cancelling holds");
}

TB_TEST(pattern_literal_pairs) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5700;

  // behind an open hold a pair of recovery and hold closes two intervals in one word, and behind an
  // open recovery a pair of hold and recovery does the same; pairs with a sample of neither class
  // change class once
  auto pair = [](int32_t first, int32_t second) { return mcs::pair_piece(bits(first), bits(second)); };
  std::vector<PatternBlockSpec> blocks = {
      block_of({hold(30, 10), pair(kRecovery, kHold), hold(9), recovery(3), pair(kHold, kRecovery), recovery(2),
                pair(kBetween, kHold), hold(4), pair(kHold, kBetween), recovery(1), pair(kRecovery, kBetween),
                hold(10), pair(kBetween, kRecovery)}),
      block_of({hold(2, 10), pair(kRecovery, kHold), pair(kRecovery, kHold), pair(kRecovery, kRecovery),
                pair(kHold, kHold), pair(kRecovery, kBetween)})};
  mcs::Archive archive = store_pattern(bench, blocks, 1000);
  for (unsigned i = 0; i < 2; ++i) {
    if (i == 1) {
      // write backpressure behind the same pairs
      bench.axi.options.aw_ready = 0.2;
      bench.axi.options.w_ready = 0.3;
      bench.axi.options.write_latency_max = 60;
    }
    std::string pressure = i ? " under backpressure" : "";
    JobRun& run = run_pattern(bench, host, band_job(archive, job_id++), extension_of(0, 0),
                              {{1000, 1300, 1300, 30, false},
                               {1310, 1410, 1410, 10, false},
                               {1440, 1450, 1450, 1, false},
                               {1710, 1730, 1730, 2, false},
                               {1740, 1750, 1750, 1, false},
                               {1760, 1770, 1770, 1, false},
                               {1790, 1810, 1810, 2, false}},
                              "pairs of T 0 and U 0" + pressure);
    if (run.completion.code == mcs::kJobOk && run.records.size() == 7) cover("pattern_class_pair");
    run_pattern(bench, host, band_job(archive, job_id++), extension_of(100, 10),
                {{1000, 1300, 1300, 30, false}, {1310, 1410, 1410, 10, false}, {1590, 1690, 1700, 10, false}},
                "pairs of T 100" + pressure);
  }

  // a literal group of alternating classes gives one episode per pair of samples
  std::vector<int32_t> deltas;
  for (int i = 0; i < 200; ++i) deltas.push_back(i == 0 ? kHold : (i % 2 ? kRecovery - kHold : kHold - kRecovery));
  BlockPlan plan;
  plan.base_time = 100000;
  plan.segments = {mcs::step_segment(3), mcs::literal_segment(deltas), mcs::end_segment()};
  mcs::Archive alternating = build_archive({plan}, true, 0x300000);
  store_raw(bench, alternating);
  std::vector<Want> want;
  for (uint64_t i = 0; i < 100; ++i) want.push_back({100000 + 6 * i, 100003 + 6 * i, 100003 + 6 * i, 1, false});
  run_pattern(bench, host, band_job(alternating, job_id++), extension_of(3, 0), want,
              "alternating literal group under backpressure");
  bench.axi.options.aw_ready = 1.0;
  bench.axi.options.w_ready = 1.0;
}

TB_TEST(pattern_linear) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5800;

  // H is 410 to 600, so 700 is of neither class, and one segment falls from 700 by 30 through the
  // hold (580 to 430 at 1040 to 1090), neither (400) and the recovery (370 and 340 from 1110)
  mcs::Archive whole = store_pattern(
      bench, {block_of({mcs::level_piece(700, 1, 10), mcs::ramp_piece(-30, 12), mcs::level_piece(700, 1)})});
  auto banded = [&](uint16_t id) {
    mcs::Job job = job_for(whole, id);
    add_term(job, mcs::kTermValue, bits(410), bits(600), 0);
    add_term(job, mcs::kTermValue, bits(INT32_MIN), bits(379), 1);
    return job;
  };
  JobRun& run = run_pattern(bench, host, banded(job_id++), extension_of(60, 10), {{1040, 1100, 1110, 6, false}},
                            "one segment holds a whole episode");
  if (run.completion.code == mcs::kJobOk && run.records.size() == 1) cover("pattern_linear_both_edges");
  run_pattern(bench, host, banded(job_id++), extension_of(61, kNone), {}, "segment hold 1 ns short");
  run_pattern(bench, host, banded(job_id++), extension_of(60, 9), {}, "segment recovery 1 ns late");

  // H and R share the edge at 410, and segments cross it both ways, also between two samples
  mcs::Archive shared = store_pattern(
      bench,
      {block_of({mcs::level_piece(420, 3, 10), mcs::ramp_piece(-10, 6), mcs::ramp_piece(20, 5),
                 mcs::ramp_piece(-30, 4), mcs::ramp_piece(25, 4), mcs::ramp_piece(-7, 9)}),
       block_of({mcs::level_piece(405, 2, 10), mcs::ramp_piece(3, 6), mcs::ramp_piece(-100, 2)})},
      1000, 0x200000);
  mcs::Job edge = band_job(shared, job_id++, 410, 409);
  for (uint64_t min_hold : {uint64_t(0), uint64_t(30), uint64_t(40)}) {
    JobRun& edges = submit_pattern_job(host, edge, extension_of(min_hold, 0));
    construction(bench, !edges.expected.episodes.empty(), "episodes at a shared edge");
    finish(host, edges, format("shared edge, T %llu", (unsigned long long)min_hold));
    edge.job_id = job_id++;
  }

  // a time term cuts the hold inside the segment
  mcs::Job timed = banded(job_id++);
  add_term(timed, mcs::kTermTime, 1060, kNone, 0);
  run_pattern(bench, host, timed, extension_of(40, 10), {{1060, 1100, 1110, 4, false}},
              "a time edge inside the segment's hold");
}

TB_TEST(pattern_xor) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5900;

  // binary32 holds and recoveries inside repeat strings of 300 codes, which cross beats
  auto level = [](float value, uint32_t count, uint64_t step = 0) {
    return mcs::repeat_piece(float_bits(value), count, step);
  };
  std::vector<PatternBlockSpec> blocks = {
      block_of({level(400.0f, 3, 1), level(420.5f, 300), level(400.0f, 5), level(370.0f, 300), level(415.0f, 40),
                level(360.0f, 1), level(430.0f, 33)}),
      block_of({level(430.0f, 2, 1), level(375.0f, 7), level(411.0f, 299), level(401.0f, 1), level(-5.0f, 2)})};
  mcs::Archive archive = store_pattern(bench, blocks, 1000, kWindowA, false);
  construction(bench, archive.xor_blocks[0] && archive.xor_blocks[1], "blocks of XOR groups");
  auto job_of = [&](uint16_t id) {
    mcs::Job job = job_for(archive, id);
    add_term(job, mcs::kTermValue, float_bits(410.0f), kPositiveInfinity, 0);
    add_term(job, mcs::kTermValue, kNegativeInfinity, float_bits(379.0f), 1);
    return job;
  };
  // holds [1003, 1303), [1608, 1648), [1649, 1684) joined and [1691, 1990), recoveries from 1308,
  // 1648, 1684 and 1991
  JobRun& run = run_pattern(bench, host, job_of(job_id++), extension_of(300, 5),
                            {{1003, 1303, 1308, 300, false}}, "hold of 300 repeat codes");
  if (run.completion.code == mcs::kJobOk && run.records.size() == 1) cover("pattern_xor_string");
  run_pattern(bench, host, job_of(job_id++), extension_of(301, kNone), {}, "T 1 ns above the repeat string");
  run_pattern(bench, host, job_of(job_id++), extension_of(35, 5),
              {{1003, 1303, 1308, 300, false},
               {1608, 1648, 1648, 40, false},
               {1649, 1684, 1684, 35, true},
               {1691, 1990, 1991, 299, false}},
              "holds and recoveries in strings");
}

TB_TEST(pattern_buckets) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5a00;

  // holds and recoveries of varying values across blocks, a flagged block and a pruned one
  std::vector<PatternBlockSpec> blocks = {
      block_of({mcs::level_piece(430, 7, 10), recovery(3), mcs::level_piece(415, 12), between(2),
                mcs::pair_piece(420, 300), mcs::ramp_piece(30, 6)}),
      block_of({mcs::level_piece(500, 5, 7), mcs::level_piece(200, 2), mcs::level_piece(440, 9)}),
      block_of({between(10, 10)}),
      block_of({mcs::level_piece(460, 4, 3), mcs::ramp_piece(-40, 5), hold(8, 10), recovery(2)}, 25),
      block_of({mcs::level_piece(470, 11, 10), recovery(2)})};
  mcs::Archive archive = store_pattern(bench, blocks, 1000);
  break_block_crc(archive, 4);
  archive.store(bench.memory);

  for (unsigned round = 0; round < 3; ++round) {
    mcs::Job job = band_job(archive, job_id++);
    job.bucket_count = round == 0 ? 16 : round == 1 ? 1 : 1024;
    job.bucket_origin = round == 0 ? 1000 : round == 1 ? 1100 : 0;
    job.bucket_width = round == 0 ? 50 : round == 1 ? 200 : 2;
    JobRun& run = submit_pattern_job(host, job, extension_of(60, 30));
    construction(bench, run.expected.aggregates.count > 0 && !run.expected.episodes.empty(),
                 "hold samples and episodes");

    // the model's pattern aggregates are those of the hold predicate alone, every status being the same
    mcs::Job hold_only = job;
    hold_only.product_count = 1;
    hold_only.products[1] = mcs::Product();
    mcs::Expected plain = mcs::run_reference(bench.memory, hold_only, run.regs, mcs::Faults());
    uint8_t pattern_area[mcs::kAggregateBytes];
    uint8_t plain_area[mcs::kAggregateBytes];
    mcs::write_aggregates(pattern_area, run.expected.aggregates);
    mcs::write_aggregates(plain_area, plain.aggregates);
    construction(bench, std::equal(pattern_area, pattern_area + sizeof pattern_area, plain_area) &&
                            mcs::bucket_bytes(run.expected.buckets) == mcs::bucket_bytes(plain.buckets),
                 "pattern aggregates equal the hold predicate's");
    finish(host, run, format("buckets %u of width %llu", job.bucket_count, (unsigned long long)job.bucket_width));
    if (run.completion.code == mcs::kJobOk) cover("pattern_buckets");
  }

  // under the abort policy block 2 is pruned, the flagged block 4 stops the job, and the episodes and
  // aggregates are those of blocks 0 to 3
  mcs::Job policy = band_job(archive, job_id++);
  policy.abort_on_error = true;
  policy.bucket_count = 16;
  policy.bucket_origin = 1000;
  policy.bucket_width = 50;
  JobRun& run = submit_pattern_job(host, policy, extension_of(60, 30));
  construction(bench, run.expected.completion_code == mcs::kJobPolicyAborted, "policy abort on block 4");
  finish(host, run, "buckets under the abort policy");
}

TB_TEST(pattern_abort) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5b00;

  // 24 blocks: early episodes, a long hold at the end of block 3, blocks of neither class at step 1
  // that take a while to decode, and the recovery in block 23
  std::vector<PatternBlockSpec> blocks = {block_of({hold(12, 10), recovery(2), hold(15), recovery(1)}),
                                          block_of({between(2, 10), hold(20), recovery(2)}),
                                          block_of({mcs::pair_piece(bits(kHold), bits(kRecovery), 10)}),
                                          block_of({between(1, 10), hold(30)})};
  for (int k = 4; k < 23; ++k) blocks.push_back(filler(60));
  blocks.push_back(block_of({recovery(4, 10)}));
  auto widened = [&](uint64_t window) {
    mcs::Archive archive = store_pattern(bench, blocks, 1000, window);
    for (uint32_t k = 4; k < 23; ++k) widen(archive, k);
    archive.store(bench.memory);
    return archive;
  };
  mcs::Archive archive = widened(kWindowA);
  const mcs::PatternExtension extension = extension_of(100, kNone);
  {
    JobRun& full = submit_pattern_job(host, band_job(archive, job_id++), extension);
    construction(bench, full.expected.episodes.size() == 4 && full.expected.episodes.back().recovery_block == 23,
                 "the waiting hold completes in block 23 without an abort");
    finish(host, full, "no abort");
  }

  // host aborts once a block after block 3 has its status, with the hold of block 3 waiting. The
  // payload of block 23 is held, so the abort always lands before the last block has its status
  // and the query phase cannot end first.
  MemoryOptions& options = bench.axi.options;
  options.hold_low = archive.window_base + archive.headers[23].payload_offset;
  options.hold_high = options.hold_low + ((archive.headers[23].payload_length + 31) & ~uint64_t(31));
  options.hold_cycles = 3000;
  for (uint32_t depth : {5u, 12u, 20u}) {
    bench.axi.clear_hold_marks();
    JobRun& run = submit_pattern_job(host, band_job(archive, job_id++), extension);
    uint64_t status = run.job.status_addr + depth;
    bench.wait([&] { return bench.writes.status_writes(status) > 0 || run.done; }, 200000, "block status");
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run);
    std::printf("abort once block %u has its status: %s\n", depth, describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after a host abort");
    uint32_t from = first_aborted(bench, run);
    check_cut_short(bench, host, run, mcs::kJobAborted);
    if (from > 3 && from <= 23 && run.completion.code == mcs::kJobAborted) cover("pattern_abort_waiting");
  }
  options.hold_low = options.hold_high = options.hold_cycles = 0;
  // the abort policy: a block flagged in the directory pass and one flagged by its CRC, each while
  // the hold of block 3 waits
  for (unsigned kind = 0; kind < 2; ++kind) {
    mcs::Archive flagged = widened(0x800000 + 0x100000 * kind);
    if (kind == 0) {
      flagged.headers[9].tag ^= 1;
      mcs::Header& header = flagged.headers[9];
      uint8_t bytes[mcs::kHeaderBytes];
      mcs::write_header(bytes, header);
      header.header_crc = mcs::header_crc(bytes);
    } else {
      break_block_crc(flagged, 9);
    }
    flagged.store(bench.memory);
    mcs::Job job = band_job(flagged, job_id++);
    job.abort_on_error = true;
    JobRun& run = submit_pattern_job(host, job, extension);
    construction(bench, run.expected.completion_code == mcs::kJobPolicyAborted && run.expected.episodes.size() == 3,
                 "policy abort with the hold waiting");
    finish(host, run, kind == 0 ? "abort policy, WRONG_TAG" : "abort policy, CRC_MISMATCH");
    if (run.completion.code == mcs::kJobPolicyAborted && run.records.size() == 3) cover("pattern_policy_waiting");
  }

  // a clean job afterwards
  run_pattern(bench, host, band_job(archive, job_id++), extension_of(100, 0), {{1000, 1120, 1120, 12, false},
                                                                               {1140, 1290, 1290, 15, false},
                                                                               {1320, 1520, 1520, 20, false}},
              "clean job after the aborts");
}

TB_TEST(pattern_reset) {
  Host host(bench);
  begin(bench, host);

  // a hold waits at the end of block 1 while long blocks of neither class decode
  std::vector<PatternBlockSpec> blocks = {block_of({hold(12, 10), recovery(2)}), block_of({between(2, 10), hold(30)})};
  for (int k = 2; k < 16; ++k) blocks.push_back(filler(80));
  mcs::Archive archive = store_pattern(bench, blocks, 1000);
  for (uint32_t k = 2; k < 16; ++k) widen(archive, k);
  archive.store(bench.memory);
  // the next job starts with a recovery, which a hold kept over the reset would complete
  mcs::Archive second = store_pattern(bench, {block_of({recovery(3, 10), hold(11), recovery(1)})}, 500000, 0x300000);

  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  unsigned payload_reads = 0;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low && addr < archive.window_base + archive.window_size) ++payload_reads;
  };
  JobRun& first = submit_pattern_job(host, band_job(archive, 0x5c00), extension_of(100, kNone));
  bench.wait([&] { return payload_reads >= 6 && bench.axi.writes_outstanding() > 0; }, 200000,
             "payload reads and writes in flight");
  bench.checks.check(!first.done, "the pattern job still runs at reset");
  bench.axi.on_read = nullptr;

  // reset, with a register read and the doorbell of the next job waiting from the first cycle out
  bench.assert_reset();
  bench.tick(5);
  bench.release_reset();
  bench.lite.random_timing = false;
  uint64_t released = bench.cycle();
  auto identity = bench.lite.start_read(reg::kId);
  auto doorbell = bench.post(reg::kSqTail, 1);
  bench.wait([&] { return identity->done && doorbell->done; }, 1000, "first accesses after reset");
  std::printf("read taken %llu and doorbell %llu cycles after release\n",
              (unsigned long long)(identity->accept_cycle - released),
              (unsigned long long)(doorbell->accept_cycle - released));
  bench.checks.equal(identity->data, 0x4553434d, "ID read in the first cycle out of reset");
  bench.checks.equal(doorbell->response, 0, "doorbell write response");
  bench.checks.equal(bench.read(reg::kSqTail), 1, "doorbell written at reset release kept");
  bench.checks.equal(bench.read(reg::kSqHead), 0, "SQ_HEAD cleared by reset");
  bench.checks.equal(bench.read(reg::kRrTail), 0, "RR_TAIL cleared by reset");

  bench.writes.clear();
  bench.writes.clear_status_counts();
  Layout layout;
  layout.sq_base = 0;
  layout.job_area = 0x48000000;
  Host fresh(bench, layout);
  fresh.configure(reg::kIrqCompletion, false);
  mcs::Job job = band_job(second, 0x5c01);
  prepare_area(fresh, job);
  JobRun& run = fresh.submit_pattern(job, extension_of(100, kNone), mcs::Faults(), false);
  construction(bench, run.expected, {{500030, 500140, 500140, 11, false}}, "job after reset");
  bench.write(reg::kCtrl, 1);
  fresh.wait_done(run);
  std::printf("after reset: %s\n", describe(run.completion).c_str());
  check_run(fresh, run);
  if (run.completion.code == mcs::kJobOk && run.records.size() == 1) cover("pattern_reset");

  // and a whole pattern job again
  mcs::Job again = band_job(archive, 0x5c02);
  prepare_area(fresh, again);
  JobRun& whole = fresh.submit_pattern(again, extension_of(100, kNone));
  construction(bench, whole.expected.episodes.size() == 1, "the first job's one episode");
  fresh.wait_done(whole);
  std::printf("whole job: %s\n", describe(whole.completion).c_str());
  check_run(fresh, whole);
}

TB_TEST(pattern_ring_full) {
  Host host(bench);
  host.layout.result_size = mcs::kMinResultRecords;
  begin(bench, host);

  // literal groups of alternating hold and recovery samples at step 1 give one episode per pair;
  // three blocks of 11,000 episodes each overfill the ring of 32,769 records
  auto alternating = [](uint32_t pairs) {
    std::vector<mcs::Segment> segments;
    for (uint32_t done = 0; done < pairs;) {
      uint32_t group = std::min<uint32_t>(pairs - done, 2000);
      std::vector<int32_t> deltas;
      for (uint32_t i = 0; i < group; ++i) {
        deltas.push_back(done == 0 && i == 0 ? kHold : kHold - kRecovery);
        deltas.push_back(kRecovery - kHold);
      }
      segments.push_back(mcs::literal_segment(deltas));
      done += group;
    }
    segments.push_back(mcs::end_segment());
    return segments;
  };
  std::vector<BlockPlan> plans(3);
  for (size_t k = 0; k < plans.size(); ++k) {
    plans[k].segments = alternating(11000);
    plans[k].base_time = k == 0 ? 1000000 : block_end(plans[k - 1]);
  }
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  bench.set_watchdog(60000);
  host.consume_results = false;
  JobRun& run = submit_pattern_job(host, band_job(archive, 0x5d00), extension_of(0, 0));
  const uint32_t size = host.layout.result_size;
  construction(bench, run.expected.episodes.size() == 33000 && !run.expected.episodes[11000].joined,
               "33,000 episodes");

  // the ring fills up and the engine waits with the job unfinished
  uint64_t ring_low = host.layout.result_base;
  uint64_t ring_high = ring_low + uint64_t(size) * mcs::kResultRecordBytes;
  uint64_t ring_writes = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    if (observe) observe(beat, cycle);
    if (beat.addr >= ring_low && beat.addr < ring_high) ++ring_writes;
  };
  uint64_t previous = ~uint64_t(0);
  while (ring_writes == 0 || ring_writes != previous || bench.axi.writes_outstanding() != 0) {
    previous = ring_writes;
    bench.touch();
    bench.tick(2000);
    host.service();
    if (run.done) break;
  }
  uint32_t visible = bench.read(reg::kRrTail) & 0xffffff;
  std::printf("ring writes stopped after %llu records with RR_TAIL at %u, cycle %llu\n",
              (unsigned long long)ring_writes, visible, (unsigned long long)bench.cycle());
  bench.checks.check(!run.done, "the job waits for ring space");
  bench.checks.equal(ring_writes, size, "records written into an unread ring");
  bench.checks.check(visible >= size - 11000 && visible <= size, "RR_TAIL near a full ring while the engine waits");
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "BUSY while the ring is full");

  // software then frees 16 records every 400 cycles, and the engine fills each gap
  host.consume_results = true;
  host.result_batch = 16;
  host.poll_interval = 400;
  uint64_t refills = 0;
  uint64_t written = ring_writes;
  while (!run.done && bench.cycle() < 2000000) {
    bench.tick(host.poll_interval);
    host.service();
    if (ring_writes - written == 16) ++refills;
    written = ring_writes;
  }
  bench.axi.on_write = observe;
  std::printf("%llu polls with the ring refilled to full\n", (unsigned long long)refills);
  bench.checks.check(refills >= 4, "the ring refilled between slow reads");
  if (refills >= 4) cover("pattern_ring_full");
  host.result_batch = 0;
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
}

TB_TEST(pattern_descriptor_errors) {
  Host host(bench);
  begin(bench, host);
  uint16_t job_id = 0x5e00;

  mcs::Archive archive = store_pattern(
      bench, {block_of({hold(30, 10), recovery(5), hold(2)}), block_of({hold(3, 10), recovery(1)})});
  const mcs::PatternExtension fine = extension_of(300, 20);

  // each rule of the extension, and near misses that must run
  struct Case {
    const char* rule;
    uint8_t products;
    uint8_t mask;
    unsigned dirty_byte;  // 0x11 to 0x1f, or 0
    bool valid;
  };
  const Case cases[] = {
      {"no bit of R", 2, 0x00, 0, false},
      {"every product in R", 2, 0x03, 0, false},
      {"R bit at the product count", 2, 0x06, 0, false},
      {"R bit 7 with 2 products", 2, 0x82, 0, false},
      {"byte 0x11 set", 2, 0x02, 0x11, false},
      {"byte 0x18 set", 2, 0x02, 0x18, false},
      {"byte 0x1f set", 2, 0x02, 0x1f, false},
      {"every product but one of 8 in R", 8, 0xfe, 0, true},
      {"one product of 8 in R", 8, 0x80, 0, true},
      {"every product of 8 in R", 8, 0xff, 0, false},
      {"R product 0 of 3", 3, 0x01, 0, true},
      {"R bit 3 with 3 products", 3, 0x0a, 0, false},
  };
  for (const Case& test : cases) {
    mcs::Job job = job_for(archive, job_id++);
    for (unsigned p = 0; p < test.products; ++p) {
      add_term(job, mcs::kTermValue, bits(p % 2 ? INT32_MIN : 410), bits(p % 2 ? 379 : INT32_MAX), uint8_t(p));
    }
    mcs::PatternExtension extension = fine;
    extension.recovery_mask = test.mask;
    if (test.dirty_byte) extension.zero[test.dirty_byte - 0x11] = 0x40;
    construction(bench, mcs::pattern_extension_valid(job, extension) == test.valid,
                 std::string("validity of '") + test.rule + "'");
    JobRun& run = submit_pattern_job(host, job, extension);
    finish(host, run, test.rule);
    if (!test.valid) {
      bench.checks.equal(run.completion.code, mcs::kJobDescriptorError, format("'%s' completion code", test.rule));
      if (run.completion.code == mcs::kJobDescriptorError) cover("pattern_extension_invalid");
    }
  }

  // the extension's address: zero, 32-byte aligned, and the pattern flag with the join flag
  for (unsigned variant = 0; variant < 4; ++variant) {
    mcs::Job job = band_job(archive, job_id++);
    prepare_area(host, job);
    uint64_t slot = host.next_job_area(mcs::kDescriptorBytes);
    const char* what = "extension address zero";
    if (variant == 0) mcs::set_pattern(job, 0);
    if (variant == 1) {
      mcs::set_pattern(job, slot + 32);
      what = "extension address 32-byte aligned";
    }
    if (variant == 2) {
      mcs::set_pattern(job, slot);
      job.join = true;
      what = "pattern and join flags";
    }
    if (variant == 3) {
      mcs::set_pattern(job, slot + 64);
      job.version = 2;
      what = "pattern job with version 2";
    }
    JobRun& run = host.submit_pattern(job, fine, mcs::Faults(), true, true);
    finish(host, run, what);
    bench.checks.equal(run.completion.code, mcs::kJobDescriptorError, format("'%s' completion code", what));
  }

  // a read error on the extension, then the ring size check after both validations
  mcs::Job unreadable = band_job(archive, job_id++);
  prepare_area(host, unreadable);
  mcs::set_pattern(unreadable, host.next_job_area(mcs::kPatternExtensionBytes) + 0x40);
  mcs::Faults faults;
  faults.bad_beats.insert(unreadable.join_addr);
  bench.axi.options.read_errors = faults.bad_beats;
  JobRun& read_error = host.submit_pattern(unreadable, fine, faults, true, true);
  finish(host, read_error, "extension read error");
  bench.axi.options.read_errors.clear();
  bench.checks.equal(read_error.completion.code, mcs::kJobReadError, "extension read error code");

  bench.write(reg::kRrSize, mcs::kMinResultRecords - 1);
  host.layout.result_size = mcs::kMinResultRecords - 1;
  for (uint8_t mask : {uint8_t(0x02), uint8_t(0x00)}) {
    JobRun& run = submit_pattern_job(host, band_job(archive, job_id++), extension_of(300, 20, mask));
    finish(host, run, "RR_SIZE 32,768");
    bench.checks.equal(run.completion.code, mask ? mcs::kJobConfigError : mcs::kJobDescriptorError,
                       "ring size check after the extension");
  }
  bench.write(reg::kRrSize, host.layout.result_size = 40000);

  // a plain job and a join job right after pattern jobs that end with a hold waiting, queued behind
  // one doorbell
  mcs::Archive tail = store_pattern(bench, {block_of({hold(3, 10), recovery(1), hold(40)})}, 1000, 0x300000);
  mcs::Archive b = store_pattern(bench, {block_of({mcs::level_piece(1, 50, 10), mcs::level_piece(0, 50)})}, 900,
                                 kWindowB);
  mcs::JoinDescriptor join = join_descriptor_for(b);
  add_b_term(join, mcs::kTermValue, 1, 1);
  for (int i = 0; i < 4; ++i) {
    mcs::Job job = band_job(i % 2 ? archive : tail, job_id++);
    prepare_area(host, job);
    if (i % 2 == 0) {
      host.submit_pattern(job, extension_of(10, kNone), mcs::Faults(), false);
    } else if (i == 1) {
      job.product_count = 1;
      host.submit(job, mcs::Faults(), false);
    } else {
      host.submit_join(job, join, mcs::Faults(), false);
    }
  }
  host.ring_doorbell();
  host.wait_all();
  size_t first = host.runs.size() - 4;
  for (size_t i = first; i < host.runs.size(); ++i) {
    JobRun& run = host.runs[i];
    std::printf("%-44s %s\n", i - first == 1 ? "plain job after a pattern job" :
                              i - first == 3 ? "join job after a pattern job" : "pattern job, a hold waiting",
                describe(run.completion).c_str());
    check_run(host, run);
  }
  JobRun& plain = host.runs[first + 1];
  JobRun& joined = host.runs[first + 3];
  construction(bench, !plain.expected.intervals.empty() && !joined.expected.intervals.empty(),
               "intervals in the plain and the join job");
  if (plain.completion.code == mcs::kJobOk && plain.records.size() == plain.expected.intervals.size()) {
    cover("pattern_then_plain");
  }
  if (joined.completion.code == mcs::kJobOk && joined.records.size() == joined.expected.intervals.size()) {
    cover("pattern_then_join");
  }
}
