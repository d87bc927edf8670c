#include <algorithm>
#include <climits>
#include <set>

#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "lane_meter.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::PatternBlockSpec;
using mcs::PatternPiece;

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr uint64_t kForever = ~uint64_t(0);
constexpr double kClockGhz = 0.36;

// H is product 0 from 410 up and R product 1 up to 379, as in the specification's examples
constexpr int32_t kHold = 420;
constexpr int32_t kBetween = 400;
constexpr int32_t kRecovery = 370;

uint32_t bits(int32_t value) { return uint32_t(value); }

PatternPiece hold(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kHold), count, step); }
PatternPiece between(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kBetween), count, step); }
PatternPiece recovery(uint32_t count, uint64_t step = 0) { return mcs::level_piece(bits(kRecovery), count, step); }
PatternPiece pair(int32_t first, int32_t second, uint64_t step = 0) {
  return mcs::pair_piece(bits(first), bits(second), step);
}

PatternBlockSpec block_of(std::vector<PatternPiece> pieces, int64_t gap = 0) {
  PatternBlockSpec block;
  block.pieces = std::move(pieces);
  block.gap = gap;
  return block;
}

PatternBlockSpec block_at(uint64_t base, std::vector<PatternPiece> pieces) {
  PatternBlockSpec block = block_of(std::move(pieces));
  block.base = base;
  return block;
}

mcs::Archive pattern_archive(const std::vector<PatternBlockSpec>& blocks, uint64_t first_base, uint64_t window) {
  mcs::PatternArchiveSpec spec;
  spec.first_base_time = first_base;
  spec.window_base = window;
  spec.blocks = blocks;
  return mcs::make_pattern_archive(spec);
}

mcs::Job band_job(const mcs::Archive& archive, uint16_t job_id, int32_t hold_low = 410,
                  int32_t recovery_high = 379) {
  mcs::Job job = job_for(archive, job_id);
  add_term(job, mcs::kTermValue, bits(hold_low), bits(INT32_MAX), 0);
  add_term(job, mcs::kTermValue, bits(INT32_MIN), bits(recovery_high), 1);
  return job;
}

// the plain job on one band alone
mcs::Job band_only(const mcs::Archive& archive, uint16_t job_id, bool hold_band) {
  mcs::Job job = job_for(archive, job_id);
  if (hold_band) {
    add_term(job, mcs::kTermValue, bits(410), bits(INT32_MAX), 0);
  } else {
    add_term(job, mcs::kTermValue, bits(INT32_MIN), bits(379), 0);
  }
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

void construction(Bench& bench, bool ok, const std::string& what) {
  bench.checks.check(ok, what + " (test construction)");
}

void print_episodes(const mcs::Expected& expected) {
  for (const mcs::Episode& got : expected.episodes) {
    std::printf("  model episode s %llu e %llu r %llu count %u joined %d blocks %u to %u, recovery %u\n",
                (unsigned long long)got.hold_start, (unsigned long long)got.hold_end,
                (unsigned long long)got.recovery_start, got.hold_count, got.joined, got.first_block,
                got.last_block, got.recovery_block);
  }
}

// the model's episodes against the hand-worked ones of the review
void expect_episodes(Bench& bench, const mcs::Expected& expected, const std::vector<Want>& want,
                     const std::string& what) {
  bool same = expected.pattern && expected.episodes.size() == want.size();
  for (size_t i = 0; same && i < want.size(); ++i) {
    const mcs::Episode& got = expected.episodes[i];
    same = got.hold_start == want[i].start && got.hold_end == want[i].end && got.recovery_start == want[i].recovery &&
           got.hold_count == want[i].count && got.joined == want[i].joined;
  }
  if (!same) print_episodes(expected);
  construction(bench, same, what + ": model episodes as worked by hand");
}

JobRun& submit_pattern_job(Host& host, mcs::Job job, const mcs::PatternExtension& extension,
                           const mcs::Faults& faults = mcs::Faults(), bool ring = true) {
  prepare_area(host, job);
  return host.submit_pattern(job, extension, faults, ring);
}

void finish(Host& host, JobRun& run, const std::string& what) {
  host.wait_done(run);
  std::printf("%-48s %s\n", what.c_str(), describe(run.completion).c_str());
  check_run(host, run);
}

JobRun& run_pattern(Bench& bench, Host& host, const mcs::Job& job, const mcs::PatternExtension& extension,
                    const std::vector<Want>& want, const std::string& what) {
  JobRun& run = submit_pattern_job(host, job, extension);
  expect_episodes(bench, run.expected, want, what);
  finish(host, run, what);
  return run;
}

JobRun& run_plain(Host& host, mcs::Job job, const std::string& what) {
  prepare_area(host, job);
  JobRun& run = host.submit(job);
  finish(host, run, what);
  return run;
}

void expect_status(Bench& bench, const JobRun& run, uint32_t block, uint8_t status) {
  construction(bench, run.expected.status.size() > block && run.expected.status[block] == status,
               format("job %u model status of block %u is %s", run.job.job_id, block, mcs::status_name(status)));
}

// beats written into the result ring, committed or not
struct RingWrites {
  uint64_t beats = 0;
  std::function<void(const WriteBeat&, uint64_t)> previous;

  void attach(Bench& bench, const Host& host) {
    uint64_t low = host.layout.result_base;
    uint64_t high = low + uint64_t(host.layout.result_size) * mcs::kResultRecordBytes;
    previous = bench.axi.on_write;
    auto chained = previous;
    bench.axi.on_write = [this, low, high, chained](const WriteBeat& beat, uint64_t cycle) {
      if (chained) chained(beat, cycle);
      if (beat.addr >= low && beat.addr < high) ++beats;
    };
  }
  void detach(Bench& bench) { bench.axi.on_write = previous; }
};

// many short pieces at step 1, so a block takes a while to decode; with T up to 100 every round
// gives an episode
std::vector<PatternPiece> busy_pieces(unsigned rounds) {
  std::vector<PatternPiece> pieces;
  for (unsigned i = 0; i < rounds; ++i) {
    pieces.push_back(hold(11, 10));
    pieces.push_back(recovery(1));
    pieces.push_back(mcs::level_piece(bits(kBetween + 1 + int32_t(i % 4)), 2, 1));
  }
  return pieces;
}

std::vector<PatternPiece> joined(std::vector<PatternPiece> head, const std::vector<PatternPiece>& tail) {
  head.insert(head.end(), tail.begin(), tail.end());
  return head;
}

// blocks 0 to 3 short, block 4 ends with the open interval, blocks 5 and 6 long and flagged, block 7 after them
struct HeadCase {
  bool episode_behind;  // block 4 ends in a recovery that its long hold waits on, else in the long hold
  unsigned rounds5, rounds6;
  bool late_value_fault;  // block 6 ends VALUE_RANGE near its end, else CRC_MISMATCH
};

mcs::Archive flagged_heads_archive(const HeadCase& test, uint64_t window) {
  std::vector<PatternBlockSpec> blocks;
  blocks.push_back(block_of({hold(12, 10), recovery(2), between(3)}));
  for (int k = 1; k < 4; ++k) blocks.push_back(block_of({between(4, 10), hold(3), recovery(1)}));
  if (test.episode_behind) {
    blocks.push_back(block_of({between(2, 10), hold(30), recovery(6)}));
    blocks.push_back(block_of(joined({recovery(3, 10)}, busy_pieces(test.rounds5))));
  } else {
    blocks.push_back(block_of({between(2, 10), recovery(2), hold(30)}));
    blocks.push_back(block_of(joined({hold(5, 10)}, busy_pieces(test.rounds5))));
  }
  std::vector<PatternPiece> sixth = joined({recovery(2, 10)}, busy_pieces(test.rounds6));
  if (test.late_value_fault) {
    sixth.push_back(mcs::level_piece(9999, 1, 1));
    sixth.push_back(between(3, 1));
  }
  blocks.push_back(block_of(sixth));
  blocks.push_back(block_of({between(3, 10), recovery(3), hold(15), recovery(2)}));
  mcs::Archive archive = pattern_archive(blocks, 1000, window);

  archive.headers[5].block_crc ^= 1;
  if (test.late_value_fault) {
    archive.headers[6].max_value = bits(kHold);
    reseal(archive, 6);
  } else {
    archive.headers[6].block_crc ^= 0x100;
  }
  return archive;
}

// a job aborted before it issued its directory read has read no header, so it is compared field by
// field here, with the header bytes against the bus, in place of the host's floor of a whole directory
void check_aborted_before_directory(Bench& bench, JobRun& run) {
  Checks& checks = bench.checks;
  const Completion& c = run.completion;
  std::string name = format("job %u", run.job.job_id);
  mcs::Expected expected = mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, 0);
  checks.equal(c.code, mcs::kJobAborted, name + " completion code");
  checks.equal(c.job_id, run.job.job_id, name + " completion job ID");
  checks.equal(c.block_count, run.job.block_count, name + " completion block count");
  checks.equal(c.blocks_ok, expected.blocks_ok, name + " blocks OK");
  checks.equal(c.blocks_pruned, expected.blocks_pruned, name + " blocks PRUNED");
  checks.equal(c.blocks_flagged, expected.blocks_flagged, name + " blocks flagged");
  checks.equal(c.blocks_aborted, expected.blocks_aborted, name + " blocks ABORTED");
  checks.equal(c.records_written, 0, name + " records written");
  checks.equal(c.records_dropped, 0, name + " records dropped");
  checks.equal(run.records.size(), 0, name + " records in the ring");
  checks.equal(c.qlog_written, 0, name + " quarantine entries written");
  checks.equal(c.payload_bytes, 0, name + " payload bytes");
  checks.equal(c.header_bytes, run.bus_header_bytes, name + " header bytes against the bus");
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    checks.equal(bench.memory.read_u8(run.job.status_addr + block), expected.status[block],
                 format("%s block %u status", name.c_str(), block));
  }
  check_aggregate_area(checks, bench.memory, run.job, expected, name);
}

}  // namespace

TB_TEST(pattern_two_flagged_heads) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6100;

  const HeadCase cases[] = {{true, 300, 500, false}, {true, 200, 600, true},  {false, 300, 500, false},
                            {false, 200, 600, true}, {true, 400, 450, false}, {false, 400, 450, true}};
  uint64_t window = 0x100000;
  unsigned speculative = 0;
  for (const HeadCase& test : cases) {
    mcs::Archive archive = flagged_heads_archive(test, window);
    window += 0x100000;
    store_raw(bench, archive);
    std::string what = format("%s, blocks of %u and %u rounds%s",
                              test.episode_behind ? "episode behind" : "waiting hold behind", test.rounds5,
                              test.rounds6, test.late_value_fault ? ", late VALUE_RANGE" : "");

    // T of 100 and U of 0 for the recovery at block 4's end, no limit for the one in block 7
    mcs::PatternExtension extension = extension_of(100, test.episode_behind ? 0 : kForever);
    RingWrites ring;
    ring.attach(bench, host);
    JobRun& run = submit_pattern_job(host, band_job(archive, job_id++), extension);
    expect_status(bench, run, 5, mcs::kStatusCrcMismatch);
    expect_status(bench, run, 6, test.late_value_fault ? mcs::kStatusValueRange : mcs::kStatusCrcMismatch);
    bool behind = false;
    for (const mcs::Episode& episode : run.expected.episodes) {
      behind |= episode.last_block == 4 && episode.recovery_block == (test.episode_behind ? 4u : 7u);
    }
    construction(bench, behind, what + ": an episode of block 4's hold");
    finish(host, run, what);
    ring.detach(bench);
    uint64_t rewound = ring.beats > run.completion.records_written ? ring.beats - run.completion.records_written : 0;
    std::printf("  ring beats written %llu, records %u, rewritten %llu\n", (unsigned long long)ring.beats,
                run.completion.records_written, (unsigned long long)rewound);
    if (rewound > 0) {
      ++speculative;
      cover(test.episode_behind ? "pattern_two_heads_episode" : "pattern_two_heads_waiting");
    }
  }
  construction(bench, speculative > 0, "episodes of a flagged block written into the ring and rewound");
}

TB_TEST(two_flagged_heads) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6140;

  // the same archives as plain jobs on H alone and R alone: block 4's last interval stays open
  // across blocks 5 and 6 and must survive both rewinds
  const HeadCase cases[] = {{true, 300, 500, false}, {false, 200, 600, true}, {false, 400, 450, false}};
  uint64_t window = 0x100000;
  unsigned speculative = 0;
  for (const HeadCase& test : cases) {
    mcs::Archive archive = flagged_heads_archive(test, window);
    window += 0x100000;
    store_raw(bench, archive);
    for (bool hold_band : {test.episode_behind, !test.episode_behind}) {
      std::string what = format("%s band, blocks of %u and %u rounds%s", hold_band ? "hold" : "recovery",
                                test.rounds5, test.rounds6, test.late_value_fault ? ", late VALUE_RANGE" : "");
      RingWrites ring;
      ring.attach(bench, host);
      mcs::Job job = band_only(archive, job_id++, hold_band);
      prepare_area(host, job);
      JobRun& run = host.submit(job);
      bool open_at_edge = false;
      for (const mcs::Interval& interval : run.expected.intervals) {
        if (interval.last_block == 4 && interval.end_time == archive.headers[5].base_time) open_at_edge = true;
      }
      if (hold_band == !test.episode_behind) {
        construction(bench, open_at_edge, what + ": block 4's last interval ends at block 5's base");
      }
      finish(host, run, what);
      ring.detach(bench);
      if (ring.beats > run.completion.records_written) {
        ++speculative;
        cover("two_heads_interval");
      }
      std::printf("  ring beats written %llu, records %u\n", (unsigned long long)ring.beats,
                  run.completion.records_written);
    }
  }
  construction(bench, speculative > 0, "intervals of a flagged block written into the ring and rewound");
}

TB_TEST(pattern_time_gap) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6200;

  // block 0 holds for its last 6 samples up to 1000, block 1 holds for its first `second` samples
  // from its base; each part is short of T and only the joined hold is long
  struct Gap {
    int64_t gap;
    uint32_t second;
    const char* what;
  };
  const Gap gaps[] = {{3600, 6, "3,600 ns apart"},        {1, 6, "1 ns apart"},
                      {0, 6, "touching"},                 {-5, 6, "block 1 inside the last step"},
                      {0, 9, "touching, parts of 60 and 90"}, {1, 9, "1 ns apart, parts of 60 and 90"}};
  uint64_t window = 0x100000;
  for (const Gap& gap : gaps) {
    mcs::Archive archive =
        pattern_archive({block_of({between(4, 10), hold(6)}), block_of({hold(gap.second, 10), recovery(4)}, gap.gap)},
                        900, window);
    window += 0x100000;
    store_raw(bench, archive);
    uint64_t base = 1000 + uint64_t(gap.gap);
    uint64_t second_end = base + 10 * gap.second;
    uint64_t longest = 10 * std::max<uint64_t>(6, gap.second);
    bool join = gap.gap <= 0;
    // T just above the longer part, then the joined length and 1 ns above it
    std::vector<Want> above;
    if (join) above.push_back({940, second_end, second_end, 6 + gap.second, true});
    run_pattern(bench, host, band_job(archive, job_id++), extension_of(longest + 1, 0), above,
                format("%s, T just above each part", gap.what));
    if (join) {
      uint64_t length = second_end - 940;
      run_pattern(bench, host, band_job(archive, job_id++), extension_of(length, 0),
                  {{940, second_end, second_end, 6 + gap.second, true}}, format("%s, T of the joined hold", gap.what));
      run_pattern(bench, host, band_job(archive, job_id++), extension_of(length + 1, kForever), {},
                  format("%s, T 1 ns above the joined hold", gap.what));
    } else {
      run_pattern(bench, host, band_job(archive, job_id++), extension_of(10 * gap.second, 0),
                  {{base, second_end, second_end, gap.second, false}}, format("%s, T of block 1's part", gap.what));
    }
  }

  // touching in time, split in block order by a flagged block between them
  mcs::Archive split = pattern_archive(
      {block_of({between(4, 10), hold(6)}), block_of({recovery(1, 10)}), block_of({hold(6, 10), recovery(4)})}, 900,
      window);
  break_block_crc(split, 1);
  store_raw(bench, split);
  run_pattern(bench, host, band_job(split, job_id++), extension_of(61, kForever), {},
              "touching across a flagged block, T just above each part");
  JobRun& run = run_pattern(bench, host, band_job(split, job_id++), extension_of(60, 0),
                            {{1010, 1070, 1070, 6, false}}, "touching across a flagged block, T of one part");
  if (run.completion.code == mcs::kJobOk && run.records.size() == 1) cover("pattern_time_gap_split");
}

TB_TEST(pattern_next_base) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6300;

  // the review's archive with its time 0 at 1,000,000: blocks 0 to 9 well before, block 10 from the
  // base with samples every 10 ns up to block10_end ending in a hold, block 11 at +300 with a bad
  // magic, block 12 at +500 starting with a recovery and failing its CRC, then three intact blocks
  const uint64_t origin = 1000000;
  auto build = [&](bool long_tenth, bool block12_crc, uint64_t window) {
    std::vector<PatternBlockSpec> blocks;
    for (uint64_t k = 0; k < 10; ++k) {
      blocks.push_back(block_at(origin - 100000 + 10000 * k, {between(2, 10), hold(12), recovery(3), between(3)}));
    }
    if (long_tenth) {
      // 101 samples from 0 to 1,000
      blocks.push_back(block_at(origin, {recovery(5, 10), hold(40), between(10), hold(46)}));
    } else {
      // 50 samples from 0 to 490, the hold [50, 450)
      blocks.push_back(block_at(origin, {recovery(5, 10), hold(40), between(5)}));
    }
    blocks.push_back(block_at(origin + 300, {hold(12, 10)}));
    blocks.push_back(block_at(origin + 500, {recovery(3, 10), hold(12), recovery(2), between(3)}));
    blocks.push_back(block_at(origin + 2000, {hold(15, 10), recovery(2)}));
    blocks.push_back(block_at(origin + 2500, {recovery(2, 10), hold(11), between(1), recovery(1)}));
    blocks.push_back(block_at(origin + 2900, {hold(30, 5), recovery(4)}));
    mcs::Archive archive = pattern_archive(blocks, origin, window);
    archive.headers[11].magic = 0;
    if (block12_crc) archive.headers[12].block_crc ^= 1;
    return archive;
  };

  struct Variant {
    bool long_tenth, block12_crc;
    uint8_t tenth_status;
    const char* what;
  };
  const Variant variants[] = {{true, true, mcs::kStatusTimeOrder, "block 10 to 1,000"},
                              {false, true, mcs::kStatusOk, "block 10 to 490"},
                              {false, false, mcs::kStatusOk, "block 10 to 490, block 12 intact"}};
  uint64_t window = 0x100000;
  for (const Variant& variant : variants) {
    mcs::Archive archive = build(variant.long_tenth, variant.block12_crc, window);
    window += 0x100000;
    store_raw(bench, archive);
    for (unsigned buckets = 0; buckets < 2; ++buckets) {
      mcs::Job job = band_job(archive, job_id++);
      job.bucket_count = buckets ? 64 : 32;
      job.bucket_origin = buckets ? origin - 2000 : origin;
      job.bucket_width = 100;
      JobRun& run = submit_pattern_job(host, job, extension_of(100, 60));
      expect_status(bench, run, 10, variant.tenth_status);
      expect_status(bench, run, 11, mcs::kStatusBadMagic);
      expect_status(bench, run, 12, variant.block12_crc ? mcs::kStatusCrcMismatch : mcs::kStatusOk);
      bool before_end = false;
      for (const mcs::Episode& episode : run.expected.episodes) before_end |= episode.recovery_start < episode.hold_end;
      construction(bench, !before_end, std::string(variant.what) + ": no recovery before its hold's end");
      construction(bench, run.expected.aggregates.count > 0, std::string(variant.what) + ": hold samples counted");
      finish(host, run, format("%s, %u buckets", variant.what, job.bucket_count));
      if (variant.long_tenth && bench.memory.read_u8(run.job.status_addr + 10) == mcs::kStatusTimeOrder) {
        cover("pattern_next_base_time_order");
      }
    }
    // the hold of block 10 and the recovery of block 12 in the intact variant
    if (!variant.block12_crc) {
      mcs::Job job = band_job(archive, job_id++);
      JobRun& run = submit_pattern_job(host, job, extension_of(400, 50));
      bool found = false;
      for (const mcs::Episode& episode : run.expected.episodes) {
        found |= episode.hold_start == origin + 50 && episode.hold_end == origin + 450 &&
                 episode.recovery_start == origin + 500;
      }
      construction(bench, found, "block 10's hold completed by block 12");
      finish(host, run, "block 10's hold and block 12's recovery");
    }
  }
}

TB_TEST(pattern_end_of_time) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6400;
  const uint64_t last = kForever;

  // block 0 ends with a hold of 100 samples of step 1 up to 2^64 - 1; block 1 steps back and fails
  // ORDER; block 2 starts its recovery at 6,020. Block 3 holds 200 ns, then neither class, then 99
  // samples of step 1 up to 2^64 - 1; block 4 fails ORDER and block 5 recovers at 8,000.
  std::vector<PatternBlockSpec> blocks = {
      block_at(last - 1000, {between(90, 10), hold(100, 1)}),
      block_at(5000, {recovery(3, 10)}),
      block_at(6000, {between(2, 10), recovery(3), between(1)}),
      block_at(last - 1999, {hold(20, 10), between(170), hold(99, 1)}),
      block_at(7000, {recovery(3, 10)}),
      block_at(8000, {recovery(3, 10), between(2)})};
  mcs::Archive archive = pattern_archive(blocks, last - 1000, 0x100000);
  store_raw(bench, archive);

  const Want long_first = {last - 100, last, 6020, 100, false};
  const Want short_second = {last - 99, last, 8000, 99, false};
  struct Case {
    uint64_t min_hold, max_wait;
    std::vector<Want> want;
    const char* what;
  };
  const Case cases[] = {
      {100, 0, {long_first}, "T 100, holds of T and T - 1"},
      {100, kForever, {long_first}, "T 100, no limit"},
      {99, 0, {long_first, short_second}, "T 99, both holds long"},
      {101, kForever, {}, "T 101, 200 ns hold cancelled by the short one"},
      {200, kForever, {}, "T 200"},
      {0, 0, {long_first, short_second}, "T 0"},
      {last, kForever, {}, "T of all ones"},
  };
  for (const Case& test : cases) {
    JobRun& run = submit_pattern_job(host, band_job(archive, job_id++), extension_of(test.min_hold, test.max_wait));
    expect_status(bench, run, 1, mcs::kStatusOrder);
    expect_status(bench, run, 4, mcs::kStatusOrder);
    expect_status(bench, run, 0, mcs::kStatusOk);
    expect_status(bench, run, 3, mcs::kStatusOk);
    expect_episodes(bench, run.expected, test.want, test.what);
    finish(host, run, test.what);
    if (test.min_hold == 100 && run.completion.code == mcs::kJobOk && run.records.size() == 1) {
      cover("pattern_end_of_time");
    }
  }

  // the specification's example: T 200 and a hold of 99 from 2^64 - 100 alone
  mcs::Archive alone = pattern_archive(
      {block_at(last - 999, {hold(30, 10), between(60), hold(99, 1)}), block_at(9000, {recovery(2, 10)}),
       block_at(9100, {recovery(2, 10)})},
      last - 999, 0x200000);
  store_raw(bench, alone);
  run_pattern(bench, host, band_job(alone, job_id++), extension_of(200, kForever), {},
              "hold of 99 from 2^64 - 100, T 200");
  run_pattern(bench, host, band_job(alone, job_id++), extension_of(99, kForever), {{last - 99, last, 9100, 99, false}},
              "hold of 99 from 2^64 - 100, T 99");
}

TB_TEST(pattern_class_pairs) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6500;

  // the review's case: a hold open from 1000 to 1300, then 370 at 1300 and 420 at 1310 in one literal
  // group, and the mirror behind an open recovery; the lead-in shifts the pairs across beat edges
  std::vector<PatternBlockSpec> blocks;
  for (uint32_t lead = 1; lead <= 6; ++lead) {
    std::vector<PatternPiece> pieces = {between(lead, 10), hold(30), pair(kRecovery, kHold), hold(5),
                                        recovery(4), pair(kHold, kRecovery), recovery(3)};
    for (unsigned i = 0; i < 12; ++i) {
      pieces.push_back(hold(1 + i % 3));
      pieces.push_back(pair(kRecovery, kHold));
      pieces.push_back(recovery(1 + i % 2));
      pieces.push_back(pair(kHold, kRecovery));
    }
    pieces.push_back(between(1));
    blocks.push_back(block_of(pieces, 1000));
  }
  mcs::Archive archive = pattern_archive(blocks, 1000 - 10 * 1, 0x100000);
  store_raw(bench, archive);
  const uint64_t hold_start = archive.headers[0].base_time + 10;
  JobRun& review = submit_pattern_job(host, band_job(archive, job_id++), extension_of(300, 0));
  construction(bench,
               !review.expected.episodes.empty() && review.expected.episodes[0].hold_start == hold_start &&
                   review.expected.episodes[0].hold_end == hold_start + 300 &&
                   review.expected.episodes[0].recovery_start == hold_start + 300,
               "the review's episode (1000, 1300, 1300) first");
  finish(host, review, "pairs, T 300, U 0");

  // every pair an episode with T and U of 0, then under write backpressure
  for (unsigned pressure = 0; pressure < 3; ++pressure) {
    if (pressure) {
      bench.axi.options.aw_ready = pressure == 1 ? 0.3 : 0.1;
      bench.axi.options.w_ready = pressure == 1 ? 0.4 : 0.15;
      bench.axi.options.write_latency_max = pressure == 1 ? 60 : 150;
    }
    JobRun& run = submit_pattern_job(host, band_job(archive, job_id++), extension_of(0, 0));
    construction(bench, run.expected.episodes.size() >= 6 * 26, "an episode for every pair");
    finish(host, run, format("pairs, T 0, U 0, write pressure %u", pressure));
    if (pressure && run.completion.code == mcs::kJobOk && run.records.size() == run.expected.episodes.size()) {
      cover("pattern_pairs_backpressure");
    }
  }

  // H from 410 and R up to 409 share an edge, and ramps cross it between two samples both ways
  std::vector<PatternBlockSpec> lines;
  for (uint32_t lead = 1; lead <= 4; ++lead) {
    std::vector<PatternPiece> pieces = {mcs::level_piece(404, lead, 10)};
    for (unsigned i = 0; i < 10; ++i) {
      int32_t slope = int32_t(3 + (i + lead) % 5);
      pieces.push_back(mcs::ramp_piece(slope, 6));
      pieces.push_back(mcs::ramp_piece(-slope, 6));
      pieces.push_back(mcs::level_piece(bits(409 - int32_t(i % 3)), 2));
    }
    lines.push_back(block_of(pieces, 1000));
  }
  mcs::Archive shared = pattern_archive(lines, 50000, 0x200000);
  store_raw(bench, shared);
  for (unsigned pressure = 0; pressure < 2; ++pressure) {
    bench.axi.options.aw_ready = pressure ? 0.2 : 1.0;
    bench.axi.options.w_ready = pressure ? 0.3 : 1.0;
    bench.axi.options.write_latency_max = pressure ? 80 : 8;
    for (uint64_t min_hold : {uint64_t(0), uint64_t(20)}) {
      JobRun& run = submit_pattern_job(host, band_job(shared, job_id++, 410, 409), extension_of(min_hold, 0));
      construction(bench, run.expected.episodes.size() >= 10, "episodes at the shared edge");
      finish(host, run, format("shared edge, T %llu, write pressure %u", (unsigned long long)min_hold, pressure));
    }
  }
  bench.axi.options.aw_ready = 1.0;
  bench.axi.options.w_ready = 1.0;
  bench.axi.options.write_latency_max = 8;
}

TB_TEST(pattern_recovery_before_end) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6600;

  // blocks 0 to 6 from 100 to 800, block 7 holds from 905 to its last sample at 995, and block 8
  // starts at `base` with a recovery or a hold
  auto build = [&](uint64_t base, bool recovery_first, uint64_t window) {
    std::vector<PatternBlockSpec> blocks;
    for (uint64_t k = 0; k < 7; ++k) blocks.push_back(block_at(100 + 100 * k, {between(3, 10), recovery(1)}));
    blocks.push_back(block_at(895, {between(1, 10), hold(10)}));
    if (recovery_first) {
      blocks.push_back(block_at(base, {recovery(3, 5), between(2)}));
    } else {
      blocks.push_back(block_at(base, {hold(2, 5), recovery(3), between(2)}));
    }
    mcs::Archive archive = pattern_archive(blocks, 100, window);
    store_raw(bench, archive);
    return archive;
  };

  mcs::Archive review = build(1000, true, 0x100000);
  JobRun& run = run_pattern(bench, host, band_job(review, job_id++), extension_of(100, 0), {{905, 1005, 1000, 10, false}},
                            "block 8 from 1000, T 100, U 0");
  if (run.completion.code == mcs::kJobOk && run.records.size() == 1) cover("pattern_recovery_before_end");
  run_pattern(bench, host, band_job(review, job_id++), extension_of(101, kForever), {}, "block 8 from 1000, T 101");

  mcs::Archive later = build(1004, true, 0x200000);
  run_pattern(bench, host, band_job(later, job_id++), extension_of(100, 0), {{905, 1005, 1004, 10, false}},
              "block 8 from 1004");
  mcs::Archive at_end = build(1005, true, 0x300000);
  run_pattern(bench, host, band_job(at_end, job_id++), extension_of(100, 0), {{905, 1005, 1005, 10, false}},
              "block 8 from 1005");

  // a hold first instead joins, and the recovery follows the joined hold
  mcs::Archive holding = build(1000, false, 0x400000);
  run_pattern(bench, host, band_job(holding, job_id++), extension_of(100, 0), {{905, 1010, 1010, 12, true}},
              "block 8 from 1000 with a hold first");
}

TB_TEST(pattern_cancelling_hold) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  uint16_t job_id = 0x6700;

  // hold [0, 200), hold [300, 310), recovery at 320
  mcs::Archive review =
      pattern_archive({block_of({hold(20, 10), between(10), hold(1), between(1), recovery(3)})}, 0, 0x100000);
  store_raw(bench, review);
  JobRun& run = run_pattern(bench, host, band_job(review, job_id++), extension_of(100, kForever), {},
                            "hold [0, 200), hold [300, 310), recovery at 320, T 100");
  if (run.completion.code == mcs::kJobOk && run.records.empty()) cover("pattern_short_hold_cancels");
  run_pattern(bench, host, band_job(review, job_id++), extension_of(100, 120), {}, "the same, U 120");
  run_pattern(bench, host, band_job(review, job_id++), extension_of(10, kForever), {{300, 310, 320, 1, false}},
              "the same, T 10");
  run_pattern(bench, host, band_job(review, job_id++), extension_of(0, 10), {{300, 310, 320, 1, false}},
              "the same, T 0, U 10");

  // the short hold in a block of its own, then the same block flagged, where it is absent
  mcs::Archive apart = pattern_archive({block_of({hold(20, 10), between(10)}), block_of({hold(1, 10), between(1)}),
                                        block_of({recovery(3, 10)})},
                                       0, 0x200000);
  store_raw(bench, apart);
  run_pattern(bench, host, band_job(apart, job_id++), extension_of(100, kForever), {},
              "the short hold in the next block");
  break_block_crc(apart, 1);
  store_raw(bench, apart);
  run_pattern(bench, host, band_job(apart, job_id++), extension_of(100, kForever), {{0, 200, 320, 20, false}},
              "the short hold in a flagged block");
}

TB_TEST(pattern_abort_at_start) {
  Host host(bench);
  start(bench, host);
  bench.axi.options.read_latency = 24;
  bench.axi.options.latency_jitter = 0;
  bench.lite.random_timing = false;
  uint16_t job_id = 0x6800;

  // eight short blocks, so a job that is not aborted ends soon and one that is still has blocks to go
  std::vector<PatternBlockSpec> blocks;
  for (int k = 0; k < 8; ++k) blocks.push_back(block_of({hold(12, 10), recovery(2), between(40), hold(3), recovery(1)}));
  mcs::Archive archive = pattern_archive(blocks, 1000, 0x100000);
  store_raw(bench, archive);
  const uint64_t directory_high = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;

  // the cycles of the descriptor's last beat, the extension's beat and the first directory read
  struct Marks {
    uint64_t descriptor_low = 0, extension = 0;
    uint64_t last_descriptor_beat = 0, extension_beat = 0, directory_read = 0;
  } marks;
  bench.axi.on_read_beat = [&](uint64_t addr, uint64_t cycle) {
    if (addr >= marks.descriptor_low && addr < marks.descriptor_low + mcs::kDescriptorBytes) {
      marks.last_descriptor_beat = cycle;
    }
    if (addr == marks.extension && !marks.extension_beat) marks.extension_beat = cycle;
  };
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t cycle) {
    if (addr >= archive.directory_addr && addr < directory_high && !marks.directory_read) marks.directory_read = cycle;
  };

  // one job, with ABORT posted at post_at cycles after the doorbell's handshake when nonzero
  const mcs::PatternExtension extension = extension_of(100, 0);
  auto launch = [&](uint64_t post_at, uint64_t& doorbell_cycle, std::shared_ptr<LiteAccess>& abort) -> JobRun& {
    mcs::Job job = band_job(archive, job_id++);
    JobRun& run = submit_pattern_job(host, job, extension, mcs::Faults(), false);
    marks = Marks();
    marks.descriptor_low = host.layout.sq_base + uint64_t(run.sq_index) * mcs::kDescriptorBytes;
    marks.extension = run.job.join_addr;
    auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
    bench.wait([&] { return doorbell->accept_cycle != 0; }, 1000, "doorbell");
    doorbell_cycle = doorbell->accept_cycle;
    if (post_at) {
      bench.wait([&] { return bench.cycle() >= doorbell_cycle + post_at; }, 2000, "abort cycle");
      abort = bench.post(reg::kAbort, kAbortRequest | run.sq_index);
    }
    host.wait_done(run);
    return run;
  };

  // a job without an abort gives the marks and the write's latency from post to handshake
  uint64_t doorbell_cycle = 0;
  std::shared_ptr<LiteAccess> none;
  JobRun& calibration = launch(0, doorbell_cycle, none);
  check_run(host, calibration);
  const Marks reference = marks;
  construction(bench,
               reference.last_descriptor_beat && reference.extension_beat > reference.last_descriptor_beat &&
                   reference.directory_read > reference.extension_beat,
               "descriptor, extension and directory reads in order");
  uint64_t latency = 0;
  {
    uint64_t posted = bench.cycle();
    auto probe = bench.post(reg::kIrqCoalesce, 0);
    bench.wait([&] { return probe->done; }, 1000, "write latency probe");
    latency = probe->accept_cycle - posted;
  }
  const uint64_t descriptor_offset = reference.last_descriptor_beat - doorbell_cycle;
  const uint64_t span = reference.directory_read - reference.last_descriptor_beat;
  std::printf("descriptor beat %llu, extension beat %llu and directory read %llu cycles after the doorbell, "
              "write handshake %llu cycles after its post\n",
              (unsigned long long)descriptor_offset, (unsigned long long)(reference.extension_beat - doorbell_cycle),
              (unsigned long long)(reference.directory_read - doorbell_cycle), (unsigned long long)latency);
  construction(bench, descriptor_offset > latency + 1, "the abort can be posted ahead of the descriptor beat");

  // ABORT handshaken `offset` cycles after the last descriptor beat, up to two cycles past the
  // first directory read
  std::set<uint64_t> offsets;
  uint64_t first_aborted = kForever;
  uint64_t last_ok = 0;
  for (uint64_t offset = 0; offset <= span + 2; ++offset) {
    std::shared_ptr<LiteAccess> abort;
    JobRun& run = launch(descriptor_offset + offset - latency, doorbell_cycle, abort);
    uint64_t seen = abort && abort->accept_cycle >= marks.last_descriptor_beat
                        ? abort->accept_cycle - marks.last_descriptor_beat
                        : kForever;
    offsets.insert(seen);
    bool same_marks = marks.last_descriptor_beat - doorbell_cycle == descriptor_offset &&
                      marks.extension_beat - doorbell_cycle == reference.extension_beat - reference.last_descriptor_beat +
                                                                   descriptor_offset;
    construction(bench, same_marks, format("offset %llu: reads at the calibrated cycles", (unsigned long long)offset));
    std::printf("ABORT %llu cycles after the descriptor beat (%llu before the directory read): %s\n",
                (unsigned long long)seen, (unsigned long long)(span - std::min(span, seen)),
                describe(run.completion).c_str());

    uint64_t extension_offset = marks.extension_beat - marks.last_descriptor_beat;
    if (seen <= extension_offset) {
      bench.checks.equal(run.completion.code, mcs::kJobOk,
                         format("ABORT %llu cycles after the descriptor beat, before the extension arrived",
                                (unsigned long long)seen));
    } else if (seen >= span && seen != kForever) {
      bench.checks.equal(run.completion.code, mcs::kJobAborted,
                         format("ABORT %llu cycles after the descriptor beat, at or after the directory read",
                                (unsigned long long)seen));
    }
    if (run.completion.code == mcs::kJobAborted) {
      first_aborted = std::min(first_aborted, seen);
      if (marks.directory_read) {
        check_abort_anywhere(bench, host, run, mcs::kJobAborted);
      } else {
        std::printf("job %u aborted before its directory read\n", run.job.job_id);
        check_aborted_before_directory(bench, run);
        cover("pattern_abort_before_directory");
      }
      cover("pattern_abort_at_start_taken");
    } else {
      last_ok = std::max(last_ok, seen);
      check_run(host, run);
      if (seen > extension_offset) cover("pattern_abort_at_start_ignored_checking");
    }
  }
  bench.axi.on_read = nullptr;
  bench.axi.on_read_beat = nullptr;
  std::printf("last ignored ABORT at %llu, first taken at %llu cycles after the descriptor beat\n",
              (unsigned long long)last_ok, (unsigned long long)first_aborted);
  bench.checks.check(first_aborted == kForever || last_ok < first_aborted,
                     "an ABORT ignored after one that took effect");
  for (uint64_t offset = 0; offset <= span + 2; ++offset) {
    construction(bench, offsets.count(offset) == 1,
                 format("ABORT handshaken %llu cycles after the descriptor beat", (unsigned long long)offset));
  }
}

namespace {

// values of the throughput archive split into H, R and neither at two thresholds
struct ClassCounts {
  uint64_t samples = 0, hold = 0, recovery = 0, starts = 0, runs = 0;
};

ClassCounts count_classes(const mcs::Archive& archive, int32_t hold_low, int32_t recovery_high) {
  ClassCounts counts;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    const mcs::Header& header = archive.headers[k];
    std::vector<mcs::DecodedSample> samples =
        mcs::expand_segments(archive.segments[k], header.base_time, header.quality_low);
    int previous = 0;
    for (const mcs::DecodedSample& sample : samples) {
      int32_t value = int32_t(sample.value);
      int now = value >= hold_low ? 1 : value <= recovery_high ? 2 : 0;
      counts.hold += now == 1;
      counts.recovery += now == 2;
      if (now != 0 && now != previous) ++counts.starts;
      previous = now;
    }
    counts.samples += samples.size();
    for (const mcs::Segment& segment : archive.segments[k]) counts.runs += segment.kind == mcs::Segment::Run;
  }
  return counts;
}

void report_rate(const char* name, const PayloadMeter& meter, uint64_t cycles, const JobRun& run,
                 uint64_t archive_bytes) {
  double bytes_per_cycle = double(meter.counted()) / double(cycles);
  double rate = bytes_per_cycle * kClockGhz;
  std::printf("%s: %llu payload bytes of %llu and %llu directory bytes in %llu cycles, %.3f bytes per cycle, "
              "%.2f GB/s at 360 MHz\n",
              name, (unsigned long long)meter.bytes, (unsigned long long)archive_bytes,
              (unsigned long long)meter.directory_bytes, (unsigned long long)cycles, bytes_per_cycle, rate);
  std::printf("%s: %llu header bytes read by the directory and candidate passes, not counted in the figure\n",
              name, (unsigned long long)meter.header_bytes);
  std::printf("%s: episodes %u (%.2f per KiB), lanes %d\n", name, run.completion.records_written,
              meter.bytes ? 1024.0 * run.completion.records_written / meter.bytes : 0.0, MCS_TB_LANES);
}

// one pattern job timed from the doorbell's handshake to the completion interrupt
uint64_t timed_pattern_job(Bench& bench, Host& host, const mcs::Job& job, const mcs::PatternExtension& extension,
                           const mcs::Archive& archive, PayloadMeter& meter, LaneMeter& lanes, JobRun*& out) {
  host.poll_interval = 500;
  mcs::Job prepared = job;
  prepare_area(host, prepared);
  JobRun& run = host.submit_pattern(prepared, extension, mcs::Faults(), false);
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  meter = PayloadMeter();
  meter.attach(bench, archive);
  uint64_t irq_cycle = 0;
  bench.on_cycle = [&](uint64_t cycle) {
    if (!irq_cycle && bench.irq()) {
      irq_cycle = cycle;
      lanes.running = false;
    }
  };
  lanes.attach(bench);
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  host.wait_done(run, 80000000);
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  check_run(host, run);
  out = &run;
  return irq_cycle - doorbell->accept_cycle;
}

}  // namespace

TB_TEST(pattern_throughput) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;

  // the throughput test's archive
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

  // H from the median of the blocks' mid-values and R below it, so that every zone map admits the job;
  // a band of neither class opens around the median until the hold and recovery intervals start at
  // most once per 64 bytes
  std::vector<int64_t> mids;
  for (const mcs::Header& header : archive.headers) {
    mids.push_back((int64_t(int32_t(header.min_value)) + int64_t(int32_t(header.max_value))) / 2);
  }
  std::nth_element(mids.begin(), mids.begin() + mids.size() / 2, mids.end());
  int64_t middle = mids[mids.size() / 2];
  int64_t half = 0;
  auto upper = [&] { return int32_t(std::min<int64_t>(middle + half, INT32_MAX)); };
  auto lower = [&] { return int32_t(std::max<int64_t>(middle - half - 1, INT32_MIN)); };
  ClassCounts counts;
  for (;;) {
    counts = count_classes(archive, upper(), lower());
    if (counts.starts * 64 <= archive_bytes || half > (int64_t(1) << 30)) break;
    half = half ? 2 * half : 1;
  }
  int32_t hold_low = upper();
  int32_t recovery_high = lower();
  std::printf("pattern_throughput: H from %d, R up to %d; %llu samples, %.1f%% hold and %.1f%% recovery, %llu "
              "interval starts, one per %.0f payload bytes, %.2f payload bytes per run\n",
              hold_low, recovery_high, (unsigned long long)counts.samples, 100.0 * counts.hold / counts.samples,
              100.0 * counts.recovery / counts.samples, (unsigned long long)counts.starts,
              counts.starts ? double(archive_bytes) / counts.starts : 0.0,
              double(archive_bytes) / std::max<uint64_t>(1, counts.runs));
  construction(bench, counts.starts > 0 && counts.starts * 64 <= archive_bytes,
               "hold and recovery intervals start at most once per 64 payload bytes");

  mcs::Job job = band_job(archive, 0x6900, hold_low, recovery_high);
  LaneMeter lanes;
  PayloadMeter meter;
  JobRun* run = nullptr;
  uint64_t cycles = timed_pattern_job(bench, host, job, extension_of(0, kForever), archive, meter, lanes, run);
  report_rate("pattern_throughput", meter, cycles, *run, archive_bytes);
  lanes.print("pattern_throughput");
  uint64_t blocks_pruned = run->completion.blocks_pruned;
  std::printf("pattern_throughput: %llu of %zu blocks pruned\n", (unsigned long long)blocks_pruned,
              archive.headers.size());
  double rate = double(meter.counted()) / double(cycles) * kClockGhz;
  bench.checks.check(rate >= 10.0, format("pattern throughput %.2f GB/s below 10.0 GB/s", rate));
}

TB_TEST(pattern_dense) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;

  // runs of 1 to 40 samples whose class changes at every run, hold and recovery in turns with the
  // odd run of neither class between them, about 4 KiB per block
  uint32_t count = uint32_t(bench.plusarg("blocks", 200));
  Random& random = bench.random;
  std::vector<PatternBlockSpec> blocks;
  const int32_t holds[] = {410, 420, 433, 460, 1000};
  const int32_t recoveries[] = {379, 370, 351, 300, -40};
  unsigned turn = 0;
  for (uint32_t k = 0; k < count; ++k) {
    std::vector<PatternPiece> pieces;
    for (unsigned i = 0; i < 1100; ++i) {
      uint32_t samples = uint32_t(random.range(1, 40));
      uint64_t step = random.chance(0.05) ? random.range(1, 2000) : 0;
      int32_t value = turn % 3 == 2 && random.chance(0.3) ? 390 + int32_t(random.below(15))
                      : turn % 2 ? recoveries[random.below(5)]
                                 : holds[random.below(5)];
      ++turn;
      pieces.push_back(mcs::level_piece(bits(value), samples, step));
    }
    blocks.push_back(block_of(pieces, int64_t(random.below(3)) * 10));
  }
  mcs::Archive archive = pattern_archive(blocks, 1000000, 0x1000000);
  store_raw(bench, archive);
  uint64_t archive_bytes = archive_payload_bytes(archive);
  ClassCounts counts = count_classes(archive, 410, 379);
  std::printf("pattern_dense: %zu blocks, %llu payload bytes, %llu runs, %.2f bytes per run, %llu interval starts\n",
              archive.headers.size(), (unsigned long long)archive_bytes, (unsigned long long)counts.runs,
              double(archive_bytes) / std::max<uint64_t>(1, counts.runs), (unsigned long long)counts.starts);

  // every hold long with every recovery in time, then no hold long at all
  const struct {
    uint64_t min_hold, max_wait;
    const char* name;
  } jobs[] = {{0, kForever, "pattern_dense, T 0"}, {kForever, kForever, "pattern_dense, T of all ones"}};
  uint16_t job_id = 0x6a00;
  for (const auto& setting : jobs) {
    PayloadMeter meter;
    JobRun* run = nullptr;
    LaneMeter lanes;
    uint64_t cycles = timed_pattern_job(bench, host, band_job(archive, job_id++),
                                        extension_of(setting.min_hold, setting.max_wait), archive, meter, lanes, run);
    report_rate(setting.name, meter, cycles, *run, archive_bytes);
    lanes.print(setting.name);
  }
}
