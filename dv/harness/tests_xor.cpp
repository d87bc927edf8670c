#include <algorithm>
#include <functional>

#include "cover.h"
#include "host.h"
#include "registry.h"
#include "scenario.h"
#include "xor_blocks.h"

using namespace tb;

namespace {

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr double kClockGhz = 0.36;

uint32_t f(float value) { return float_bits(value); }

std::vector<uint32_t> repeated(uint32_t value, uint32_t count) {
  return std::vector<uint32_t>(count, value);
}

// a block written piece by piece, with the value tracked for the next piece
class Builder {
 public:
  explicit Builder(uint64_t step = 0) {
    if (step) this->step(step);
  }

  Builder& run(uint32_t target, uint32_t count) {
    plan.pieces.push_back(piece(mcs::run_segment(int32_t(target - value), count)));
    value = target;
    return *this;
  }
  Builder& literal(const std::vector<uint32_t>& targets) {
    std::vector<int32_t> deltas;
    for (uint32_t target : targets) {
      deltas.push_back(int32_t(target - value));
      value = target;
    }
    plan.pieces.push_back(piece(mcs::literal_segment(deltas)));
    return *this;
  }
  Builder& group(const std::vector<uint32_t>& targets) {
    XorWriter writer(value);
    plan.pieces.push_back(piece(writer.group(targets)));
    value = writer.value();
    return *this;
  }
  // codes written as given, which must be valid for the value to follow them
  Builder& codes(const XorGroup& group) {
    uint8_t lead = 0;
    uint8_t len = 0;
    for (const XorCode& code : group.codes) {
      if (code.kind == XorCode::Window) {
        lead = code.lead;
        len = code.len;
      }
      value ^= code_pattern(code, lead, len);
    }
    plan.pieces.push_back(piece(group));
    return *this;
  }
  Builder& step(uint64_t step) {
    plan.pieces.push_back(piece(mcs::step_segment(step)));
    return *this;
  }
  Builder& quality(uint8_t quality) {
    plan.pieces.push_back(piece(mcs::quality_segment(quality)));
    return *this;
  }
  Builder& raw(const std::vector<uint8_t>& bytes) {
    plan.pieces.push_back(raw_piece(bytes));
    return *this;
  }
  XorPlan end() {
    plan.pieces.push_back(piece(mcs::end_segment()));
    return plan;
  }

  XorPlan plan;
  uint32_t value = 0;
};

std::vector<uint32_t> all_blocks(const mcs::Archive& archive) {
  std::vector<uint32_t> out;
  for (uint32_t k = 0; k < archive.headers.size(); ++k) out.push_back(k);
  return out;
}

void cover_all(const std::vector<EncodedBlock>& blocks) {
  for (const EncodedBlock& block : blocks) cover_block(block);
}

uint64_t payload_addr(const mcs::Archive& archive, uint32_t block) {
  return archive.window_base + archive.headers[block].payload_offset;
}

void spread_buckets(mcs::Job& job, const std::vector<XorPlan>& plans, uint32_t count) {
  uint64_t first = plans.front().base_time;
  uint64_t end = plan_end(plans.back());
  job.bucket_count = uint16_t(count);
  job.bucket_origin = first;
  job.bucket_width = std::max<uint64_t>(1, (end - first + count - 1) / count);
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

// random float blocks with long XOR groups
std::vector<XorPlan> stream_plans(Random& random, uint32_t blocks, uint32_t samples,
                                  uint64_t first_base) {
  XorMix mix;
  mix.xor_probability = 0.85;
  mix.literal_probability = 0.05;
  mix.max_group = 2000;
  mix.repeat_probability = 0.3;
  std::vector<XorPlan> plans;
  uint32_t level = f(20.0f);
  for (uint32_t k = 0; k < blocks; ++k) {
    mix.target_samples = uint32_t(random.range(samples / 2, samples * 3 / 2));
    plans.push_back(random_xor_plan(random, mix, level));
  }
  chain_plans(plans, first_base, 0);
  return plans;
}

}  // namespace

TB_TEST(xor_mixed) {
  Host host(bench);
  start(bench, host);

  // the worked example of the specification
  {
    Builder example;
    example.value = 0x41200000u;
    example.group({0x41280000u});
    EncodedBlock block = encode_plan(example.plan);
    bench.checks.check(block.payload == std::vector<uint8_t>({0x05, 0x01, 0x33, 0x10}),
                       "encoder against the specification's example (test construction)");
  }

  std::vector<XorPlan> plans;
  std::vector<uint32_t> walk;
  for (int i = 0; i < 40; ++i) walk.push_back(f(20.0f + float((i * 7) % 13) / 16.0f));

  plans.push_back(Builder(1000)
                      .run(f(20.0f), 10)
                      .group({f(20.0625f), f(20.0625f), f(20.0625f), f(20.125f), f(19.5f),
                              f(19.5f), f(21.0f), f(-21.0f), f(21.0f)})
                      .literal({f(22.0f), f(22.5f)})
                      .step(7)
                      .quality(200)
                      .group(walk)
                      .run(f(23.0f), 5)
                      .end());

  std::vector<uint32_t> holds;
  for (int i = 0; i < 100; ++i) holds.push_back(f(18.0f + float(i / 9) / 8.0f));
  plans.push_back(Builder().group(holds).end());

  plans.push_back(Builder(3)
                      .run(f(1.5f), 4)
                      .group({f(1.75f), f(1.75f), f(2.0f)})
                      .quality(10)
                      .group({f(2.0f), f(2.25f), f(2.25f), f(-2.25f)})
                      .step(1u << 20)
                      .literal({f(3.0f)})
                      .group(walk)
                      .end());

  // a group that ends on a byte boundary, eight repeat codes
  plans.push_back(Builder(11).run(f(5.0f), 2).group(repeated(f(5.0f), 8)).end());

  XorMix mix;
  uint32_t level = f(20.0f);
  for (int k = 0; k < 8; ++k) {
    mix.target_samples = uint32_t(bench.random.range(200, 3000));
    mix.special_probability = k % 2 ? 0.05 : 0.0;
    plans.push_back(random_xor_plan(bench.random, mix, level));
  }

  // the last block ends in an XOR group
  plans.push_back(Builder(50).run(f(19.0f), 3).quality(100).group(walk).end());
  chain_plans(plans, 9000000, 0);
  for (size_t k = 6; k < plans.size(); ++k) plans[k].base_time += 12345;

  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, blocks, all_blocks(archive));
  cover_all(blocks);

  mcs::Job everything = job_for(archive, 0x5001);
  spread_buckets(everything, plans, 16);
  run_compared(bench, host, everything);

  mcs::Job ranged = job_for(archive, 0x5002);
  add_term(ranged, mcs::kTermValue, f(19.5f), f(20.5f));
  add_term(ranged, mcs::kTermTime, plans[1].base_time + 17, plan_end(plans[9]) - 5);
  spread_buckets(ranged, plans, 100);
  run_compared(bench, host, ranged);

  mcs::Job negated = job_for(archive, 0x5003);
  negated.nan_ordered = true;
  add_term(negated, mcs::kTermValue, f(18.0f), f(21.0f), 0, true);
  add_term(negated, mcs::kTermQuality, 100, 220, 1);
  add_term(negated, mcs::kTermValue, f(2.0f), f(2.0f), 1);
  spread_buckets(negated, plans, 1024);
  run_compared(bench, host, negated);

  mcs::Job middle = job_for(archive, 0x5004);
  middle_value_term(middle, archive);
  run_compared(bench, host, middle);
}

TB_TEST(xor_repeat_strings) {
  Host host(bench);
  start(bench, host);

  std::vector<XorPlan> plans;

  // strings of 1, 31, 32, 33 and 1,000 codes, each behind a new window
  {
    Builder block(5);
    XorGroup group;
    XorWriter writer(0);
    uint32_t value = f(20.0f);
    for (uint32_t length : {1u, 31u, 32u, 33u, 1000u}) {
      value ^= 0x00010000u;
      group.codes.push_back(writer.next(value));
      for (uint32_t i = 0; i < length; ++i) group.codes.push_back(writer.next(value));
    }
    block.codes(group);
    plans.push_back(block.end());
  }

  // the longest group, 65,535 repeat codes
  {
    XorGroup group;
    group.codes.assign(mcs::kMaxSamples, repeat_code());
    plans.push_back(Builder(2).codes(group).end());
  }

  // strings that cross beat boundaries
  {
    Builder block(9);
    block.run(f(7.0f), 1);
    for (uint32_t shift = 0; shift < 16; ++shift) {
      XorGroup group;
      XorWriter writer(block.value);
      uint32_t target = block.value ^ (1u << (shift % 8 + 4));
      group.codes.push_back(writer.next(target));
      for (uint32_t i = 0; i < 200 + 37 * shift; ++i) group.codes.push_back(writer.next(target));
      block.codes(group);
      if (shift % 3 == 0) block.quality(uint8_t(150 + shift));
    }
    plans.push_back(block.end());
  }

  // strings that end at the count, with 7 down to 0 zero pad bits after them
  {
    Builder block(13);
    block.run(f(-3.0f), 2);
    for (uint32_t length = 1; length <= 16; ++length) {
      XorGroup group;
      group.codes.push_back(window_code(31, 1, 1));
      group.codes.insert(group.codes.end(), length, repeat_code());
      block.codes(group);
    }
    plans.push_back(block.end());
  }
  chain_plans(plans, 40000000, 0);

  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, blocks, all_blocks(archive));
  cover_all(blocks);

  // construction: every length and end is present
  std::vector<uint32_t> lengths;
  unsigned ends[3] = {0, 0, 0};
  unsigned pads[8] = {};
  for (const EncodedBlock& block : blocks) {
    for (const RepeatString& string : block.strings) {
      lengths.push_back(string.codes);
      ++ends[string.end];
    }
    for (const GroupSite& group : block.groups) ++pads[(8 - group.end_bit % 8) % 8];
  }
  for (uint32_t length : {1u, 31u, 32u, 33u}) {
    bench.checks.check(std::count(lengths.begin(), lengths.end(), length) > 0,
                       format("a string of %u codes (test construction)", length));
  }
  bench.checks.check(ends[RepeatString::Beat] >= 16 && ends[RepeatString::Count] >= 16,
                     format("strings ended by a beat %u, by the count %u (test construction)",
                            ends[RepeatString::Beat], ends[RepeatString::Count]));
  for (unsigned pad = 0; pad < 8; ++pad) {
    bench.checks.check(pads[pad] > 0, format("a group with %u pad bits (test construction)", pad));
  }
  std::printf("strings: %zu, ended by another code %u, by the count %u, by a beat %u\n",
              lengths.size(), ends[0], ends[1], ends[2]);

  mcs::Job everything = job_for(archive, 0x5101);
  spread_buckets(everything, plans, 64);
  run_compared(bench, host, everything);

  mcs::Job ranged = job_for(archive, 0x5102);
  add_term(ranged, mcs::kTermValue, f(-4.0f), f(7.5f));
  add_term(ranged, mcs::kTermTime, plans[1].base_time + 1000, plans[2].base_time + 30000);
  spread_buckets(ranged, plans, 1000);
  run_compared(bench, host, ranged);
}

TB_TEST(xor_windows) {
  Host host(bench);
  start(bench, host);
  std::vector<XorPlan> plans;

  // lead 0 with len 32 and a chain of full-width reuse codes
  {
    XorGroup group;
    group.codes.push_back(window_code(0, 32, f(20.0f)));
    for (int i = 0; i < 12; ++i) group.codes.push_back(reuse_code(32, uint32_t(bench.random.next())));
    group.codes.push_back(reuse_code(32, 0));
    plans.push_back(Builder(3).codes(group).end());
  }

  // lead 31 with len 1, the lowest bit, toggled by a chain of one-bit reuse codes
  {
    XorGroup group;
    group.codes.push_back(window_code(31, 1, 1));
    for (int i = 0; i < 40; ++i) group.codes.push_back(reuse_code(1, i % 3 ? 1 : 0));
    group.codes.push_back(repeat_code());
    group.codes.push_back(window_code(0, 1, 1));
    for (int i = 0; i < 5; ++i) group.codes.push_back(reuse_code(1, 1));
    plans.push_back(Builder(1).run(f(2.5f), 3).codes(group).end());
  }

  // a window wider than the patterns, reused for the mantissa walk
  {
    XorGroup group;
    group.codes.push_back(window_code(9, 23, 0x400000));
    for (int i = 0; i < 30; ++i) group.codes.push_back(reuse_code(23, uint32_t(bench.random.next())));
    for (int lead = 0; lead < 32; ++lead) {
      uint8_t len = uint8_t(32 - lead);
      group.codes.push_back(window_code(uint8_t(lead), len, uint32_t(bench.random.next()) | 1));
      group.codes.push_back(reuse_code(len, 1));
    }
    plans.push_back(Builder(17).run(f(100.0f), 1).codes(group).end());
  }

  // special values
  const std::vector<uint32_t> specials = {
      0x00000000u,      kQuietNan,     kNegativeZero, 0x00000000u,       kPositiveInfinity,
      kNegativeInfinity, 0x00000001u,  0x807fffffu,   0x80000001u,       kNegativeNan,
      0x7f800001u,      f(1.0f),       f(-1.0f),      0x00400000u,       kNegativeZero,
      kNegativeZero,    0xffffffffu,   0x7fffffffu,   f(0.5f),           0x00000000u};
  plans.push_back(Builder(5).group(specials).end());
  plans.push_back(Builder(5).run(kNegativeZero, 2).group({0, kNegativeZero, 0x00000001u}).end());
  plans.push_back(Builder(5).run(kPositiveInfinity, 1).group({kNegativeInfinity, kQuietNan}).end());
  plans.push_back(Builder(5).run(f(4.0f), 1).group({f(5.0f), f(6.0f), 0x00000003u}).end());
  chain_plans(plans, 70000000, 0);

  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, blocks, all_blocks(archive));
  cover_all(blocks);

  struct Range {
    uint32_t low, high;
    bool negate;
  };
  const Range ranges[] = {{f(-1.0f), f(1.0f), false},
                          {kNegativeInfinity, kPositiveInfinity, false},
                          {0xffffffffu, 0x7fffffffu, false},
                          {kNegativeZero, 0x00000000u, true},
                          {0x00000001u, 0x007fffffu, false},
                          {kPositiveInfinity, kQuietNan, false}};
  uint16_t job_id = 0x5201;
  for (bool nan_ordered : {false, true}) {
    for (const Range& range : ranges) {
      mcs::Job job = job_for(archive, job_id++);
      job.nan_ordered = nan_ordered;
      add_term(job, mcs::kTermValue, range.low, range.high, 0, range.negate);
      spread_buckets(job, plans, 8);
      run_compared(bench, host, job);
    }
  }
}

namespace {

struct FaultCase {
  uint32_t block;
  uint8_t status;
  uint32_t offset;
  const char* point;
};

// the archive of the fault tests: each fault in its own block between good blocks
struct FaultArchive {
  mcs::Archive archive;
  std::vector<EncodedBlock> blocks;
  std::vector<FaultCase> cases;
  mcs::Faults faults;
  mcs::Archive integers;
  FaultCase integer_case;
};

// the beat holding a payload byte, moved to one whose error is SLVERR (address bit 5 clear)
uint64_t slverr_beat(const mcs::Archive& archive, uint32_t block, uint32_t offset,
                     uint32_t low_offset) {
  uint64_t beat = (payload_addr(archive, block) + offset) & ~uint64_t(31);
  if (beat & 32) {
    beat -= 32;
    if (beat < payload_addr(archive, block) + low_offset) beat += 64;
  }
  return beat;
}

FaultArchive build_faults(Bench& bench) {
  FaultArchive out;
  std::vector<XorPlan> plans;
  // planned faults: block, status, offset, edit after packing
  struct Planned {
    uint32_t block;
    uint8_t status;
    const char* point;
    std::function<uint32_t(FaultArchive&, uint32_t)> edit;
  };
  std::vector<Planned> planned;
  XorMix mix;
  mix.target_samples = 300;
  uint32_t level = f(20.0f);
  auto good = [&] { plans.push_back(random_xor_plan(bench.random, mix, level)); };
  auto add = [&](XorPlan plan, uint8_t status, const char* point,
                 std::function<uint32_t(FaultArchive&, uint32_t)> edit) {
    good();
    planned.push_back({uint32_t(plans.size()), status, point, edit});
    plans.push_back(plan);
  };
  auto group_offset = [](uint32_t index) {
    return [index](FaultArchive& archive, uint32_t block) {
      return archive.blocks[block].groups[index].offset;
    };
  };

  // zero count, a count above the header's samples and a count above 65,535
  {
    XorGroup empty;
    empty.count = 0;
    add(Builder(4).run(f(20.0f), 5).codes(empty).end(), mcs::kStatusZeroCount,
        "xor_fault_zero_count", group_offset(0));
    XorGroup over;
    over.codes = XorWriter(f(20.0f)).group({f(21.0f), f(21.0f), f(22.0f)}).codes;
    over.count = 8;
    add(Builder(4).run(f(20.0f), 5).codes(over).end(), mcs::kStatusCountOverflow,
        "xor_fault_count_overflow", group_offset(0));
    XorGroup huge;
    huge.codes = over.codes;
    huge.count = 65536;
    add(Builder(4).run(f(20.0f), 5).codes(huge).end(), mcs::kStatusCountOverflow,
        "xor_fault_count_overflow", group_offset(0));
    add(Builder(4).run(f(20.0f), 5).raw({mcs::kTagXor, 0x81, 0x80, 0x80, 0x00}).end(),
        mcs::kStatusBadVarint, "xor_fault_count_varint", [](FaultArchive& archive, uint32_t block) {
          const std::vector<uint8_t>& payload = archive.archive.payloads[block];
          const uint8_t bad[] = {mcs::kTagXor, 0x81, 0x80, 0x80};
          return uint32_t(std::search(payload.begin(), payload.end(), bad, bad + 4) -
                          payload.begin());
        });
  }

  // a new-window code whose first bit is each bit of the last byte, cut by the length
  for (uint32_t bit = 0; bit < 8; ++bit) {
    XorGroup group;
    group.codes.assign(bit + 8, repeat_code());
    group.codes.push_back(window_code(9, 6, 0x2b));
    group.codes.push_back(repeat_code());
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusTruncated,
        "xor_fault_truncated_code", [](FaultArchive& archive, uint32_t block) {
          const CodeSite& code = archive.blocks[block].codes[archive.blocks[block].codes.size() - 2];
          uint32_t offset = code.bit / 8;
          archive.archive.payloads[block].resize(offset + 1);
          return offset;
        });
  }

  // a reuse code cut in its meaningful bits, from each bit of the byte before the last
  for (uint32_t bit = 0; bit < 8; ++bit) {
    XorGroup group;
    group.codes.push_back(window_code(8, 20, 0x81234));
    group.codes.insert(group.codes.end(), 8 + bit, repeat_code());
    group.codes.push_back(reuse_code(20, 0x5a5a5));
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusTruncated,
        "xor_fault_truncated_code", [](FaultArchive& archive, uint32_t block) {
          const CodeSite& code = archive.blocks[block].codes.back();
          uint32_t offset = code.bit / 8;
          archive.archive.payloads[block].resize(offset + 2);
          return offset;
        });
  }

  // a repeat string cut by the length, reported at the string's offset
  {
    XorGroup group;
    group.codes.push_back(window_code(9, 3, 5));
    group.codes.insert(group.codes.end(), 60, repeat_code());
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusTruncated,
        "xor_fault_truncated_string", [](FaultArchive& archive, uint32_t block) {
          // the first element of the string that the cut reaches
          const EncodedBlock& encoded = archive.blocks[block];
          uint32_t length = encoded.strings.front().first_bit / 8 + 3;
          archive.archive.payloads[block].resize(length);
          for (const RepeatString& string : encoded.strings) {
            if ((string.first_bit + string.codes - 1) / 8 >= length) return string.first_bit / 8;
          }
          return 0u;
        });
  }

  // lead + len above 32
  for (auto window : {std::pair<uint8_t, uint8_t>{20, 12}, {31, 1}, {1, 31}}) {
    XorGroup group = XorWriter(f(20.0f)).group({f(21.0f), f(21.0f)});
    XorCode bad = window_code(window.first, window.second, 0);
    bad.raw_len = true;
    group.codes.push_back(bad);
    group.codes.push_back(repeat_code());
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusBadXor, "xor_fault_lead_len",
        [](FaultArchive& archive, uint32_t block) {
          return archive.blocks[block].codes[archive.blocks[block].codes.size() - 2].bit / 8;
        });
  }

  // a reuse code before the group's first window, first, after repeats, and in a second group
  {
    XorGroup first;
    first.codes = {reuse_code(3, 5), repeat_code()};
    add(Builder(6).run(f(20.0f), 2).codes(first).end(), mcs::kStatusBadXor, "xor_fault_reuse_first",
        [](FaultArchive& archive, uint32_t block) {
          return archive.blocks[block].codes.front().bit / 8;
        });
    XorGroup later;
    later.codes = {repeat_code(), repeat_code(), repeat_code(), reuse_code(3, 5)};
    add(Builder(6).run(f(20.0f), 2).codes(later).end(), mcs::kStatusBadXor, "xor_fault_reuse_first",
        [](FaultArchive& archive, uint32_t block) {
          return archive.blocks[block].codes.back().bit / 8;
        });
    XorGroup windowed = XorWriter(f(20.0f)).group({f(20.5f), f(20.25f)});
    XorGroup second;
    second.codes = {reuse_code(windowed.codes[0].len, 1)};
    add(Builder(6).run(f(20.0f), 2).codes(windowed).codes(second).end(), mcs::kStatusBadXor,
        "xor_fault_reuse_first", [](FaultArchive& archive, uint32_t block) {
          return archive.blocks[block].codes.back().bit / 8;
        });
  }

  // a pad bit of one, the first and the last of seven
  for (uint8_t pad : {uint8_t(0x01), uint8_t(0x40), uint8_t(0x04)}) {
    XorGroup group = XorWriter(f(20.0f)).group({f(20.0f), f(20.5f), f(20.5f)});
    group.codes.insert(group.codes.begin(), repeat_code());
    // seven pad bits
    XorGroup filled = group;
    uint32_t bits = 0;
    for (const XorCode& code : filled.codes) bits += code_bits(code);
    for (; bits % 8 != 1; ++bits) filled.codes.push_back(repeat_code());
    filled.pad = pad;
    add(Builder(6).run(f(20.0f), 2).codes(filled).run(f(20.0f), 1).end(), mcs::kStatusBadXor,
        "xor_fault_pad_bit", [](FaultArchive& archive, uint32_t block) {
          return archive.blocks[block].groups[0].end_offset - 1;
        });
  }

  // a read error in the middle of a long group and in the middle of a repeat string
  {
    std::vector<uint32_t> targets;
    for (int i = 0; i < 400; ++i) targets.push_back(f(20.0f + float(i % 17) / 32.0f));
    add(Builder(6).run(f(20.0f), 2).group(targets).end(), mcs::kStatusPayloadReadError,
        "xor_fault_read_error_group", [&bench](FaultArchive& archive, uint32_t block) {
          const GroupSite& group = archive.blocks[block].groups[0];
          uint64_t beat = slverr_beat(archive.archive, block, (group.first_bit + group.end_bit) / 16,
                                      group.first_bit / 8 + 32);
          archive.faults.bad_beats.insert(beat);
          bench.axi.options.read_errors.insert(beat);
          return uint32_t(beat - payload_addr(archive.archive, block));
        });
    XorGroup group;
    group.codes.push_back(window_code(9, 3, 5));
    group.codes.insert(group.codes.end(), 3000, repeat_code());
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusPayloadReadError,
        "xor_fault_read_error_string", [&bench](FaultArchive& archive, uint32_t block) {
          const GroupSite& site = archive.blocks[block].groups[0];
          uint64_t beat = slverr_beat(archive.archive, block, (site.first_bit + site.end_bit) / 16,
                                      site.first_bit / 8 + 32);
          archive.faults.bad_beats.insert(beat);
          bench.axi.options.read_errors.insert(beat);
          return uint32_t(beat - payload_addr(archive.archive, block));
        });
  }

  // a sample above the header's maximum, from a new-window code
  {
    XorGroup group = XorWriter(f(20.0f)).group({f(20.0f), f(20.0f), f(21.0f), f(20.0f)});
    add(Builder(6).run(f(20.0f), 2).codes(group).end(), mcs::kStatusValueRange,
        "xor_fault_value_range", [](FaultArchive& archive, uint32_t block) {
          archive.archive.headers[block].max_value = f(20.5f);
          return archive.blocks[block].codes[2].bit / 8;
        });
  }

  // a repeat string whose samples reach the next block's base
  {
    XorGroup group;
    group.codes.push_back(window_code(9, 3, 5));
    group.codes.insert(group.codes.end(), 150, repeat_code());
    add(Builder(10).run(f(20.0f), 2).codes(group).end(), mcs::kStatusTimeOrder,
        "xor_fault_string_next_base", [](FaultArchive& archive, uint32_t block) {
          // the string's first element holds samples 3 on, and its 100th code's time is the bound
          const EncodedBlock& encoded = archive.blocks[block];
          uint64_t bound = encoded.samples[3 + 99].time;
          archive.archive.headers[block + 1].base_time = bound;
          for (const RepeatString& string : encoded.strings) {
            if (encoded.samples[string.first_sample + string.codes - 1].time >= bound) {
              return string.first_bit / 8;
            }
          }
          return 0u;
        });
  }
  good();
  chain_plans(plans, 100000000, 0);

  out.archive = xor_archive(plans, out.blocks, 0x100000);
  for (const Planned& fault : planned) {
    uint32_t offset = fault.edit(out, fault.block);
    out.cases.push_back({fault.block, fault.status, offset, fault.point});
  }
  // the moved base must stay below the block after it
  out.archive.repack();
  fit_window(out.archive);

  // tag 0x05 in a scaled-integer block
  std::vector<XorPlan> integer_plans = {
      Builder(2).run(40, 3).end(), Builder(2).run(41, 2).raw({mcs::kTagXor, 0x01, 0x33, 0x10}).end(),
      Builder(2).run(42, 3).end()};
  chain_plans(integer_plans, 200000000, 0);
  std::vector<EncodedBlock> integer_blocks;
  out.integers = xor_archive(integer_plans, integer_blocks, 0x4000000, true);
  out.integer_case = {1, mcs::kStatusUnknownSegment, 5, "xor_fault_integer_tag"};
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

TB_TEST(xor_faults) {
  Host host(bench);
  start(bench, host);
  FaultArchive faults = build_faults(bench);
  store_raw(bench, faults.archive);
  store_raw(bench, faults.integers);
  cover_all(faults.blocks);
  std::printf("%zu faults in %zu blocks\n", faults.cases.size(), faults.archive.headers.size());

  mcs::Job job = job_for(faults.archive, 0x5301);
  middle_value_term(job, faults.archive);
  JobRun& run = run_compared(bench, host, job, faults.faults);
  check_cases(bench, run, faults.cases);

  mcs::Job everything = job_for(faults.archive, 0x5302);
  JobRun& all = run_compared(bench, host, everything, faults.faults);
  check_cases(bench, all, faults.cases);

  mcs::Job integers = job_for(faults.integers, 0x5303);
  JobRun& integer_run = run_compared(bench, host, integers);
  check_cases(bench, integer_run, {faults.integer_case});
}

TB_TEST(xor_faults_abort) {
  Host host(bench);
  start(bench, host);
  FaultArchive faults = build_faults(bench);
  store_raw(bench, faults.archive);
  store_raw(bench, faults.integers);

  // one job per fault over the good block before it, the fault and the block after it
  uint16_t job_id = 0x5400;
  for (const FaultCase& fault : faults.cases) {
    mcs::Job job = job_for(faults.archive, job_id++);
    job.abort_on_error = true;
    job.directory_addr = faults.archive.directory_addr + uint64_t(fault.block - 1) * 64;
    job.block_count = 3;
    JobRun& run = run_compared(bench, host, job, faults.faults);
    bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted,
                       format("model code of the job over block %u (test construction)",
                              fault.block));
    check_cases(bench, run, {fault}, fault.block - 1);
  }

  // every fault in one job, which commits the blocks before the first
  mcs::Job whole = job_for(faults.archive, job_id++);
  whole.abort_on_error = true;
  middle_value_term(whole, faults.archive);
  run_compared(bench, host, whole, faults.faults);

  mcs::Job integers = job_for(faults.integers, job_id++);
  integers.abort_on_error = true;
  JobRun& integer_run = run_compared(bench, host, integers);
  check_cases(bench, integer_run, {faults.integer_case});
}

namespace {

// filler step changes of 2 to 11 bytes that keep the step
void fill(Builder& block, uint64_t step, uint32_t bytes) {
  while (bytes > 0) {
    uint32_t size = std::min<uint32_t>(bytes, 11);
    if (bytes - size == 1) size = 10;
    mcs::Segment filler = mcs::step_segment(step);
    filler.varint_padding = uint8_t(size - 2);
    block.plan.pieces.push_back(piece(filler));
    bytes -= size;
  }
}

}  // namespace

TB_TEST(xor_beat_end) {
  Host host(bench);
  start(bench, host);
  bench.set_watchdog(40000);

  // slow result path and random read backpressure
  MemoryOptions& options = bench.axi.options;
  options.ar_ready = 0.7;
  options.r_valid = 0.6;
  options.w_ready = 0.3;
  options.b_valid = 0.4;
  options.aw_ready = 0.5;
  options.write_latency_max = 60;
  options.latency_jitter = 100;

  uint32_t blocks = uint32_t(bench.plusarg("blocks", 240));
  std::vector<XorPlan> plans;
  unsigned groups = 0;
  unsigned ends[2] = {0, 0};
  uint32_t level = f(20.0f);
  for (uint32_t k = 0; k < blocks; ++k) {
    uint64_t step = bench.random.range(1, 100);
    Builder block(step);
    block.run(level, 1);
    unsigned count = unsigned(bench.random.range(3, 12));
    for (unsigned g = 0; g < count; ++g) {
      std::vector<uint32_t> targets;
      uint32_t length = uint32_t(bench.random.range(1, 120));
      for (uint32_t i = 0; i < length; ++i) {
        if (bench.random.chance(0.6)) level ^= uint32_t(bench.random.range(1, 255)) << 8;
        targets.push_back(level);
      }
      XorWriter writer(block.value);
      XorGroup group = writer.group(targets);
      XorPlan alone;
      alone.pieces.push_back(piece(group));
      uint32_t size = uint32_t(encode_plan(alone).payload.size());
      uint32_t here = uint32_t(encode_plan(block.plan).payload.size());
      // last byte of the group at byte 30 or 31 of a beat
      uint32_t last = bench.random.chance(0.5) ? 31 : 30;
      uint32_t gap = (last + 64 - (here + size - 1) % 32) % 32;
      if (gap == 1) gap += 32;
      fill(block, step, gap);
      block.plan.pieces.push_back(piece(group));
      block.value = writer.value();
      ++groups;
      ++ends[last - 30];

      // a short segment after it
      switch (bench.random.below(4)) {
        case 0: block.quality(uint8_t(bench.random.below(256))); break;
        case 1: block.run(block.value, uint32_t(bench.random.range(1, 100))); break;
        case 2: block.step(step); break;
        default: break;
      }
    }
    plans.push_back(block.end());
  }
  chain_plans(plans, 300000000, 0);

  std::vector<EncodedBlock> encoded;
  mcs::Archive archive = xor_archive(plans, encoded, 0x1000000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, encoded, all_blocks(archive));
  cover_all(encoded);

  // construction: the groups end where planned
  unsigned placed = 0;
  for (const EncodedBlock& block : encoded) {
    for (const GroupSite& group : block.groups) placed += (group.end_offset - 1) % 32 >= 30;
  }
  bench.checks.equal(placed, groups, "groups ending in byte 30 or 31 of a beat (test construction)");
  std::printf("%u groups, %u ending in byte 30 and %u in byte 31 of a beat, %u blocks\n", groups,
              ends[0], ends[1], blocks);

  mcs::Job job = job_for(archive, 0x5501);
  add_term(job, mcs::kTermValue, f(20.0f), 0x41a07fffu);
  add_term(job, mcs::kTermQuality, 0, 200);
  spread_buckets(job, plans, 512);
  JobRun& run = run_compared(bench, host, job);
  std::printf("records %zu in the model\n", run.expected.intervals.size());

  mcs::Job everything = job_for(archive, 0x5502);
  run_compared(bench, host, everything);
}

TB_TEST(xor_watchdog_slow) {
  // the smallest limit a healthy block passes under the memory model: the read latency plus
  // the beats of the other fifteen bursts, which may be sent ahead of the block's own beat
  MemoryOptions& options = bench.axi.options;
  options.read_latency = 200;
  options.latency_jitter = 0;
  uint32_t limit = options.read_latency + options.latency_jitter + 16 * 32;
  Host host(bench);
  host.layout.watchdog = limit;
  start(bench, host);
  bench.set_watchdog(400000);

  std::vector<XorPlan> plans;
  plans.push_back(Builder(3).run(0, 2).end());
  {
    XorGroup group;
    group.codes.push_back(window_code(31, 1, 1));
    for (uint32_t i = 1; i < mcs::kMaxSamples; ++i) group.codes.push_back(reuse_code(1, 1));
    plans.push_back(Builder(3).codes(group).end());
  }
  {
    XorGroup group;
    group.codes.assign(mcs::kMaxSamples, repeat_code());
    plans.push_back(Builder(5).codes(group).end());
  }
  plans.push_back(Builder(3).run(0, 2).end());
  chain_plans(plans, 500000000, 0);

  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, blocks, all_blocks(archive));
  cover_all(blocks);
  std::printf("WATCHDOG %u, payloads of %u and %u bytes\n", limit,
              archive.headers[1].payload_length, archive.headers[2].payload_length);

  mcs::Job job = job_for(archive, 0x5601);
  add_term(job, mcs::kTermValue, 0x00000000u, 0x00000000u);
  JobRun& run = run_compared(bench, host, job);
  for (uint32_t k = 0; k < archive.headers.size(); ++k) {
    bench.checks.equal(run.expected.status[k], mcs::kStatusOk,
                       format("model status of block %u (test construction)", k));
  }
  bench.checks.equal(bench.read(reg::kWatchdog), limit, "WATCHDOG as written");
}

TB_TEST(xor_abort) {
  Host host(bench);
  start(bench, host);
  std::vector<XorPlan> plans = stream_plans(bench.random, 30, 3000, 600000000);
  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  check_model_samples(bench.checks, archive, blocks, all_blocks(archive));
  cover_all(blocks);

  uint64_t payload_reads = 0;
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low) ++payload_reads;
  };

  uint16_t job_id = 0x5701;
  // after the first payload reads, then once 3 and 12 candidates have their status
  for (unsigned depth : {0u, 3u, 12u}) {
    mcs::Job job = job_for(archive, job_id++);
    middle_value_term(job, archive);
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
  middle_value_term(after, archive);
  run_compared(bench, host, after);
}

TB_TEST(xor_job_start) {
  Host host(bench);
  start(bench, host);
  std::vector<XorPlan> plans = stream_plans(bench.random, 24, 3000, 700000000);
  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  cover_all(blocks);

  // the next job opens with groups that must not inherit a window or a stream position
  std::vector<XorPlan> next_plans;
  {
    XorGroup reuse_first;
    reuse_first.codes = {reuse_code(1, 1), repeat_code()};
    next_plans.push_back(Builder(2).run(f(3.0f), 1).codes(reuse_first).end());
    next_plans.push_back(Builder(2).group({f(3.0f), f(3.0f), f(3.5f)}).end());
    XorGroup repeats;
    repeats.codes.assign(500, repeat_code());
    next_plans.push_back(Builder(2).codes(repeats).run(f(1.0f), 1).end());
  }
  XorMix mix;
  uint32_t level = f(20.0f);
  for (int k = 0; k < 6; ++k) next_plans.push_back(random_xor_plan(bench.random, mix, level));
  chain_plans(next_plans, 800000000, 0);
  std::vector<EncodedBlock> next_blocks;
  mcs::Archive next_archive = xor_archive(next_plans, next_blocks, 0x2000000);
  store_raw(bench, next_archive);
  cover_all(next_blocks);

  uint64_t payload_reads = 0;
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  uint64_t payload_high = archive.window_base + archive.window_size;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low && addr < payload_high) ++payload_reads;
  };

  uint16_t job_id = 0x5801;
  for (uint64_t depth : {4u, 150u}) {
    mcs::Job first = job_for(archive, job_id++);
    middle_value_term(first, archive);
    mcs::Job second = job_for(next_archive, job_id++);
    spread_buckets(second, next_plans, 32);
    prepare_area(host, second);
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
    bench.checks.equal(next.expected.status[0], mcs::kStatusBadXor,
                       "model status of the reuse-first block (test construction)");
  }
  bench.axi.on_read = nullptr;

  mcs::Job after = job_for(archive, job_id++);
  run_compared(bench, host, after);
}

TB_TEST(xor_reset) {
  std::vector<XorPlan> plans = stream_plans(bench.random, 24, 3000, 900000000);
  std::vector<EncodedBlock> blocks;
  mcs::Archive archive = xor_archive(plans, blocks, 0x100000);
  store_raw(bench, archive);
  cover_all(blocks);
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;

  for (unsigned round = 0; round < 3; ++round) {
    // reset while the lanes are inside bit-stream groups
    unsigned depth = 4 + 48 * round;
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
      mcs::Job job = job_for(archive, uint16_t(0x5901 + 2 * round));
      middle_value_term(job, archive);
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
    mcs::Job again = job_for(archive, uint16_t(0x5902 + 2 * round));
    middle_value_term(again, archive);
    spread_buckets(again, plans, 128);
    run_compared(bench, fresh, again);
    std::printf("reset after %u payload reads, then a clean job\n", depth);
  }
}

TB_TEST(xor_rate) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;
  bench.axi.options.read_latency = 200;

  // a slowly moving float in steps of 1/16, 40% of samples repeating the one before
  XorMix mix;
  mix.xor_probability = 0.9;
  mix.literal_probability = 0.02;
  mix.step_probability = 0.02;
  mix.quality_probability = 0.02;
  mix.repeat_probability = 0.4;
  mix.special_probability = 0.0;
  mix.max_group = 400;
  uint32_t blocks = uint32_t(bench.plusarg("blocks", 2000));
  std::vector<XorPlan> plans;
  uint32_t level = f(20.0f);
  for (uint32_t k = 0; k < blocks; ++k) {
    mix.target_samples = uint32_t(bench.random.range(500, 1500));
    plans.push_back(random_xor_plan(bench.random, mix, level));
  }
  chain_plans(plans, 1000000000, 0);
  std::vector<EncodedBlock> encoded;
  mcs::Archive archive = xor_archive(plans, encoded, 0x1000000);
  store_raw(bench, archive);
  cover_all(encoded);

  XorStats stats;
  uint64_t samples = 0;
  for (const EncodedBlock& block : encoded) {
    stats.add(block);
    samples += block.samples.size();
  }
  uint64_t codes = stats.codes[0] + stats.codes[1] + stats.codes[2];

  // a value term and a time term that every zone map admits
  mcs::Job job = job_for(archive, 0x5a01);
  uint32_t low = archive.headers.front().min_value;
  uint32_t high = archive.headers.front().max_value;
  for (const mcs::Header& header : archive.headers) {
    if (mcs::float_key(header.min_value) < mcs::float_key(low)) low = header.min_value;
    if (mcs::float_key(header.max_value) > mcs::float_key(high)) high = header.max_value;
  }
  add_term(job, mcs::kTermValue, low, high);
  add_term(job, mcs::kTermTime, archive.headers.front().base_time, ~uint64_t(0));

  uint64_t irq_cycle = 0;
  bench.on_cycle = [&](uint64_t cycle) {
    if (!irq_cycle && bench.irq()) irq_cycle = cycle;
  };
  host.poll_interval = 500;
  JobRun& run = host.submit(job, mcs::Faults(), false);
  bench.checks.equal(run.expected.blocks_ok, blocks, "model: every block a candidate and OK");
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  host.wait_done(run, 40000000);
  bench.on_cycle = nullptr;
  host.check(run);

  uint64_t cycles = irq_cycle - doorbell->accept_cycle;
  double rate = double(samples) / double(cycles);
  uint64_t bytes = archive_payload_bytes(archive);
  std::printf("xor rate: %llu samples in %u blocks in %llu cycles, %.3f samples per cycle, "
              "%.2f payload bytes per cycle, lanes %d\n",
              (unsigned long long)samples, blocks, (unsigned long long)cycles, rate,
              double(bytes) / double(cycles), MCS_TB_LANES);
  std::printf("codes: %llu repeat, %llu reuse, %llu new window; repeat fraction %.3f of codes; "
              "%llu strings, mean %.1f codes, longest %llu; %.2f bits per code\n",
              (unsigned long long)stats.codes[0], (unsigned long long)stats.codes[1],
              (unsigned long long)stats.codes[2], double(stats.codes[0]) / double(codes),
              (unsigned long long)stats.strings,
              double(stats.string_codes) / double(std::max<uint64_t>(1, stats.strings)),
              (unsigned long long)stats.longest_string, double(stats.code_bits) / double(codes));
  std::printf("code length distribution (bits: share of codes):");
  for (unsigned bits = 1; bits <= 44; ++bits) {
    if (stats.length_histogram[bits] == 0) continue;
    std::printf(" %u:%.4f", bits, double(stats.length_histogram[bits]) / double(codes));
  }
  std::printf("\n");
  bench.checks.check(rate >= 7.0, format("%.3f samples per cycle below 7.0", rate));
}
