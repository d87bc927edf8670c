#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "mcs_model.h"

using namespace mcs;

namespace {

unsigned checks = 0;
unsigned failures = 0;

void check(bool ok, const std::string& what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

template <typename T>
void check_equal(T got, T want, const std::string& what) {
  ++checks;
  if (got != want) {
    ++failures;
    std::printf("FAIL %s: got 0x%llx, want 0x%llx\n", what.c_str(), static_cast<unsigned long long>(got),
                static_cast<unsigned long long>(want));
  }
}

constexpr uint64_t kExtensionAddr = 0x600040;
constexpr uint64_t kNoLimit = kTimeMax;
constexpr int32_t kHold = 420;
constexpr int32_t kAbove = 400;  // neither class in the standard job
constexpr int32_t kRecovery = 370;

uint32_t bits(int32_t value) { return static_cast<uint32_t>(value); }

uint32_t float_bits(float value) {
  uint32_t out;
  std::memcpy(&out, &value, 4);
  return out;
}

float bits_float(uint32_t value) {
  float out;
  std::memcpy(&out, &value, 4);
  return out;
}

// one product per band, each with a value term of its own
struct Band {
  double low, high;
  bool recovery;
};

Job band_job(const Archive& archive, const std::vector<Band>& bands) {
  Job job;
  job.job_id = 0x0123;
  archive.describe(job);
  job.status_addr = 0x900000;
  job.aggregate_addr = 0x910000;
  job.term_count = static_cast<uint8_t>(bands.size());
  job.product_count = static_cast<uint8_t>(bands.size());
  for (size_t p = 0; p < bands.size(); ++p) {
    const Band& band = bands[p];
    uint32_t low = archive.value_int ? bits(static_cast<int32_t>(band.low)) : float_bits(static_cast<float>(band.low));
    uint32_t high =
        archive.value_int ? bits(static_cast<int32_t>(band.high)) : float_bits(static_cast<float>(band.high));
    job.terms[p] = {kTermValue, low, high};
    job.products[p].use_mask = static_cast<uint8_t>(1u << p);
  }
  return job;
}

uint8_t recovery_mask(const std::vector<Band>& bands) {
  uint8_t mask = 0;
  for (size_t p = 0; p < bands.size(); ++p) {
    if (bands[p].recovery) mask |= static_cast<uint8_t>(1u << p);
  }
  return mask;
}

// product 0 from 410 up is H, product 1 up to 379 is R
const std::vector<Band> kStandard = {{410, INT32_MAX, false}, {INT32_MIN, 379, true}};

RegConfig default_regs() {
  RegConfig regs;
  regs.result_base = 0x800000;
  regs.result_size = kMinResultRecords;
  regs.qlog_base = 0x700000;
  regs.qlog_size = 64;
  return regs;
}

PatternExtension extension_of(uint64_t min_hold, uint64_t max_wait, uint8_t mask) {
  PatternExtension extension;
  extension.min_hold = min_hold;
  extension.max_wait = max_wait;
  extension.recovery_mask = mask;
  return extension;
}

struct PatternRun {
  Faults faults;
  RegConfig regs = default_regs();
  uint32_t abort_from = 0xFFFFFFFFu;
};

Expected run_pattern(const Archive& archive, Job job, const PatternExtension& extension,
                     const PatternRun& options = PatternRun()) {
  Memory mem;
  archive.store(mem);
  uint8_t bytes[kPatternExtensionBytes];
  write_pattern_extension(bytes, extension);
  mem.write(kExtensionAddr, kPatternExtensionBytes, bytes);
  set_pattern(job, kExtensionAddr);
  if (options.abort_from != 0xFFFFFFFFu) {
    return run_reference_aborted(mem, job, options.regs, options.faults, options.abort_from);
  }
  return run_reference(mem, job, options.regs, options.faults);
}

Expected run_standard(const Archive& archive, uint64_t min_hold, uint64_t max_wait,
                      const PatternRun& options = PatternRun()) {
  return run_pattern(archive, band_job(archive, kStandard), extension_of(min_hold, max_wait, 0x02), options);
}

struct EpisodeWant {
  uint64_t start, end, recovery;
  uint32_t count;
  bool joined;
};

void check_episodes(const Expected& got, const std::vector<EpisodeWant>& want, const std::string& what) {
  check(got.pattern && got.intervals.empty(), what + " writes episodes only");
  check_equal<size_t>(got.episodes.size(), want.size(), what + " episode count");
  for (size_t i = 0; i < want.size() && i < got.episodes.size(); ++i) {
    const Episode& a = got.episodes[i];
    const EpisodeWant& b = want[i];
    bool same = a.hold_start == b.start && a.hold_end == b.end && a.recovery_start == b.recovery &&
                a.hold_count == b.count && a.joined == b.joined;
    if (!same) {
      std::printf("  episode %zu: got [%llu, %llu) r %llu count %u joined %d\n", i,
                  static_cast<unsigned long long>(a.hold_start), static_cast<unsigned long long>(a.hold_end),
                  static_cast<unsigned long long>(a.recovery_start), a.hold_count, a.joined);
    }
    check(same, what + " episode " + std::to_string(i));
  }
}

void check_statuses(const Expected& got, const std::vector<uint8_t>& want, const std::string& what) {
  check_equal<size_t>(got.status.size(), want.size(), what + " status count");
  for (size_t k = 0; k < want.size() && k < got.status.size(); ++k) {
    check_equal<unsigned>(got.status[k], want[k], what + " block " + std::to_string(k));
  }
}

Archive int_archive(const std::vector<PatternBlockSpec>& blocks, uint64_t first_base = 1000) {
  PatternArchiveSpec spec;
  spec.first_base_time = first_base;
  spec.blocks = blocks;
  return make_pattern_archive(spec);
}

PatternBlockSpec block_of(std::vector<PatternPiece> pieces, int64_t gap = 0) {
  PatternBlockSpec block;
  block.pieces = std::move(pieces);
  block.gap = gap;
  return block;
}

uint64_t payload_beat(const Archive& archive, uint32_t block) {
  return archive.window_base + archive.headers[block].payload_offset;
}

// a block whose CRC no longer matches its payload, with a header that still passes its own
void break_block_crc(Archive& archive, uint32_t block) {
  Header& h = archive.headers[block];
  h.block_crc ^= 1;
  uint8_t bytes[kHeaderBytes];
  write_header(bytes, h);
  h.header_crc = header_crc(bytes);
}

// extension and record layout, and the descriptor rules
void test_formats() {
  PatternExtension extension = extension_of(0x0102030405060708ull, 0x1112131415161718ull, 0x06);
  uint8_t bytes[kPatternExtensionBytes];
  write_pattern_extension(bytes, extension);
  check_equal<uint64_t>(load_u64(bytes), 0x0102030405060708ull, "extension T");
  check_equal<uint64_t>(load_u64(bytes + 8), 0x1112131415161718ull, "extension U");
  check_equal<unsigned>(bytes[0x10], 0x06, "extension mask");
  PatternExtension back = read_pattern_extension(bytes);
  check(back.min_hold == extension.min_hold && back.max_wait == extension.max_wait && back.recovery_mask == 0x06,
        "extension round trip");

  Episode episode;
  episode.hold_start = 0x1000;
  episode.hold_end = 0x2000;
  episode.recovery_start = 0x2010;
  episode.hold_count = 77;
  episode.joined = true;
  uint8_t record[kResultRecordBytes];
  write_episode(record, episode, 0xBEEF);
  check_equal<uint64_t>(load_u64(record + 0x00), 0x1000, "record s");
  check_equal<uint64_t>(load_u64(record + 0x08), 0x2000, "record e");
  check_equal<uint64_t>(load_u64(record + 0x10), 0x2010, "record r");
  check_equal<uint32_t>(load_u32(record + 0x18), 77, "record count");
  check_equal<uint16_t>(load_u16(record + 0x1C), 0xBEEF, "record job ID");
  check_equal<uint16_t>(load_u16(record + 0x1E), 0x0003, "record flags joined");
  episode.joined = false;
  write_episode(record, episode, 0xBEEF);
  check_equal<uint16_t>(load_u16(record + 0x1E), 0x0001, "record flags");

  Archive archive = int_archive({block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kRecovery), 5)})});
  Job good = band_job(archive, kStandard);
  set_pattern(good, kExtensionAddr);
  check(descriptor_valid(good), "pattern descriptor valid");
  uint8_t descriptor[kDescriptorBytes];
  write_descriptor(descriptor, good);
  check_equal<unsigned>(descriptor[0x02], 0x11, "pattern flag is bit 4");
  check_equal<uint64_t>(load_u64(descriptor + 0x48), kExtensionAddr, "extension address at 0x48");
  check(is_pattern(read_descriptor(descriptor)) && !is_join(read_descriptor(descriptor)), "pattern flag read back");

  struct Broken {
    const char* name;
    Job job;
    PatternExtension extension;
  };
  PatternExtension fine = extension_of(300, 20, 0x02);
  std::vector<Broken> broken;
  Job j = good;
  j.join = true;
  broken.push_back({"pattern and join", j, fine});
  j = good;
  j.join_addr = 0;
  broken.push_back({"extension address zero", j, fine});
  j = good;
  j.join_addr = kExtensionAddr + 32;
  broken.push_back({"extension address 32-byte aligned", j, fine});
  j = good;
  j.reserved_flags |= 0x04;
  broken.push_back({"flag bit 5", j, fine});
  broken.push_back({"empty R", good, extension_of(300, 20, 0x00)});
  broken.push_back({"R of every product", good, extension_of(300, 20, 0x03)});
  broken.push_back({"mask bit at the product count", good, extension_of(300, 20, 0x06)});
  broken.push_back({"mask bit 7 only", good, extension_of(300, 20, 0x80)});
  PatternExtension dirty = fine;
  dirty.zero[0] = 1;
  broken.push_back({"byte 0x11", good, dirty});
  dirty = fine;
  dirty.zero[14] = 0x80;
  broken.push_back({"byte 0x1F", good, dirty});

  for (const Broken& b : broken) {
    Memory mem;
    archive.store(mem);
    uint8_t raw[kPatternExtensionBytes];
    write_pattern_extension(raw, b.extension);
    mem.write(kExtensionAddr, kPatternExtensionBytes, raw);
    mem.write(kExtensionAddr + 32, kPatternExtensionBytes, raw);
    Expected result = run_reference(mem, b.job, default_regs(), Faults());
    check(result.completion_code == kJobDescriptorError && result.status.empty() && !result.aggregates_written &&
              result.episodes.empty(),
          std::string("descriptor error: ") + b.name);
  }

  // a read error on the extension, and the order of the three checks
  Memory mem;
  archive.store(mem);
  write_pattern_extension(bytes, fine);
  mem.write(kExtensionAddr, kPatternExtensionBytes, bytes);
  Faults bad;
  bad.bad_beats.insert(kExtensionAddr);
  Expected read_error = run_reference(mem, good, default_regs(), bad);
  check(read_error.completion_code == kJobReadError && read_error.status.empty() && !read_error.aggregates_written,
        "read error on the extension");
  Job invalid = good;
  invalid.version = 2;
  check_equal<unsigned>(run_reference(mem, invalid, default_regs(), bad).completion_code, kJobDescriptorError,
                        "extension not read after a failed descriptor");
  RegConfig small = default_regs();
  small.result_size = kMinResultRecords - 1;
  check_equal<unsigned>(run_reference(mem, good, small, Faults()).completion_code, kJobConfigError,
                        "ring size checked after the extension");
  check_equal<unsigned>(run_reference(mem, good, small, bad).completion_code, kJobReadError,
                        "extension read before the ring size check");
  write_pattern_extension(bytes, extension_of(300, 20, 0));
  mem.write(kExtensionAddr, kPatternExtensionBytes, bytes);
  check_equal<unsigned>(run_reference(mem, good, small, Faults()).completion_code, kJobDescriptorError,
                        "extension validated before the ring size check");

  // the same job without the flag is an ordinary job
  Job plain_job = band_job(archive, kStandard);
  Expected ordinary = run_reference(mem, plain_job, default_regs(), Faults());
  check(!ordinary.pattern && ordinary.episodes.empty() && ordinary.intervals.size() == 1,
        "job without the flag keeps its intervals");
}

// the worked examples of the specification, with their aggregates and buckets
void test_examples() {
  Archive archive = int_archive(
      {block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kAbove), 2), level_piece(bits(kRecovery), 5)})});
  Expected met = run_standard(archive, 300, 20);
  check_equal<unsigned>(met.completion_code, kJobOk, "example code");
  check_episodes(met, {{1000, 1300, 1320, 30, false}}, "T and U met exactly");
  check_episodes(run_standard(archive, 301, 20), {}, "T missed by 1 ns");
  check_episodes(run_standard(archive, 300, 19), {}, "U missed by 1 ns");
  check_episodes(run_standard(archive, 300, 0), {}, "U of 0 before a gap of none samples");

  Archive direct = int_archive({block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kRecovery), 5)})});
  check_episodes(run_standard(direct, 300, 0), {{1000, 1300, 1300, 30, false}}, "U of 0 at the hold's end");

  // aggregates and buckets count the hold samples alone
  Job job = band_job(archive, kStandard);
  job.bucket_count = 4;
  job.bucket_origin = 1000;
  job.bucket_width = 100;
  Expected area = run_pattern(archive, job, extension_of(300, 20, 0x02));
  const Aggregates& a = area.aggregates;
  check(area.aggregates_written && a.any_match, "aggregates written");
  check_equal<uint64_t>(a.count, 30, "hold sample count");
  check_equal<uint64_t>(a.time_in_range, 300, "hold time in range");
  check_equal<int64_t>(a.sum, 30 * kHold, "hold sum");
  check_equal<uint32_t>(a.min_value, bits(kHold), "hold minimum");
  check_equal<uint32_t>(a.max_value, bits(kHold), "hold maximum");
  check_equal<uint64_t>(a.first_time, 1000, "first hold sample");
  check_equal<uint64_t>(a.last_time, 1290, "last hold sample");
  check_equal<size_t>(area.buckets.size(), 4, "bucket entries");
  for (uint32_t b = 0; b < 3 && area.buckets.size() == 4; ++b) {
    check_equal<uint64_t>(area.buckets[b].count, 10, "bucket " + std::to_string(b) + " count");
    check_equal<uint64_t>(area.buckets[b].time_in_range, 100, "bucket " + std::to_string(b) + " time");
  }
  if (area.buckets.size() == 4) check_equal<uint64_t>(area.buckets[3].count, 0, "recovery samples in no bucket");

  // T of 0 takes a single hold sample
  Archive single = int_archive(
      {block_of({level_piece(bits(kAbove), 1, 10), level_piece(bits(kHold), 1), level_piece(bits(kRecovery), 1)})});
  check_episodes(run_standard(single, 0, 0), {{1010, 1020, 1020, 1, false}}, "T of 0");
  check_episodes(run_standard(single, 10, 0), {{1010, 1020, 1020, 1, false}}, "T of one step");
  check_episodes(run_standard(single, 11, 0), {}, "T one above one step");

  // a recovery 10,000 ns after the hold
  Archive late = int_archive({block_of(
      {level_piece(bits(kHold), 5, 10), level_piece(bits(kAbove), 1000), level_piece(bits(kRecovery), 3)})});
  check_episodes(run_standard(late, 50, kNoLimit), {{1000, 1050, 11050, 5, false}}, "U of no limit");
  check_episodes(run_standard(late, 50, 10000), {{1000, 1050, 11050, 5, false}}, "U met exactly");
  check_episodes(run_standard(late, 50, 9999), {}, "U missed by 1 ns");
}

void test_joins() {
  // block 1 ends with six holds at 940 to 990, block 2 starts with six more
  auto pair_of = [](int64_t gap) {
    return int_archive(
        {block_of({level_piece(bits(kAbove), 4, 10), level_piece(bits(kHold), 6)}),
         block_of({level_piece(bits(kHold), 6, 10), level_piece(bits(kRecovery), 3)}, gap)},
        900);
  };
  check_episodes(run_standard(pair_of(100), 100, 0), {}, "gap of 100 splits the hold");
  check_episodes(run_standard(pair_of(100), 60, 0), {{1100, 1160, 1160, 6, false}},
                 "later long hold replaces the waiting one");
  check_episodes(run_standard(pair_of(0), 100, 0), {{940, 1060, 1060, 12, true}}, "hold joined across two blocks");
  check_episodes(run_standard(pair_of(1), 100, kNoLimit), {}, "gap of 1 ns splits the hold");
  check_episodes(run_standard(pair_of(-5), 115, 0), {{940, 1055, 1055, 12, true}},
                 "block starting inside the last step joins");

  // three blocks, the middle one all hold
  Archive three = int_archive({block_of({level_piece(bits(kAbove), 4, 10), level_piece(bits(kHold), 6)}),
                               block_of({level_piece(bits(kHold), 10, 10)}),
                               block_of({level_piece(bits(kHold), 3, 10), level_piece(bits(kRecovery), 2)})},
                              900);
  Expected joined = run_standard(three, 190, 0);
  check_episodes(joined, {{940, 1130, 1130, 19, true}}, "hold joined across three blocks");
  check_equal<uint32_t>(joined.episodes.empty() ? 0 : joined.episodes[0].first_block, 0, "first hold block");
  check_equal<uint32_t>(joined.episodes.empty() ? 0 : joined.episodes[0].last_block, 2, "last hold block");
  check_episodes(run_standard(three, 191, 0), {}, "three-block hold 1 ns short");

  // the middle block flagged: its holds split the interval
  PatternRun flagged;
  flagged.faults.bad_beats.insert(payload_beat(three, 1));
  Expected split = run_standard(three, 30, 0, flagged);
  check_statuses(split, {kStatusOk, kStatusPayloadReadError, kStatusOk}, "flagged middle block");
  check_episodes(split, {{1100, 1130, 1130, 3, false}}, "flagged block splits the hold");
  check_episodes(run_standard(three, 31, 0, flagged), {}, "both halves short");
  check_equal<uint64_t>(split.aggregates.count, 9, "hold samples without the flagged block");

  // a class change at a block edge
  auto edge = [](int64_t gap) {
    return int_archive(
        {block_of({level_piece(bits(kHold), 30, 10)}), block_of({level_piece(bits(kRecovery), 2, 10)}, gap)});
  };
  check_episodes(run_standard(edge(0), 300, 0), {{1000, 1300, 1300, 30, false}}, "recovery at the next block's base");
  check_episodes(run_standard(edge(1), 300, 0), {}, "recovery 1 ns past U of 0");
  check_episodes(run_standard(edge(1), 300, 1), {{1000, 1300, 1301, 30, false}}, "recovery at U of 1");
}

void test_flagged_and_aborts() {
  // long hold, recovery in block 1, a later recovery in block 2
  auto archive_of = [](uint64_t gap) {
    return int_archive({block_of({level_piece(bits(kHold), 30, 10)}), block_of({level_piece(bits(kRecovery), 5, 10)}),
                        block_of({level_piece(bits(kRecovery), 3, 10)}, static_cast<int64_t>(gap))});
  };
  Archive clean = archive_of(0);
  check_episodes(run_standard(clean, 300, 0), {{1000, 1300, 1300, 30, false}}, "recovery in block 1");

  Archive broken = archive_of(0);
  break_block_crc(broken, 1);
  Expected crc = run_standard(broken, 300, 50);
  check_statuses(crc, {kStatusOk, kStatusCrcMismatch, kStatusOk}, "CRC-flagged recovery block");
  check_episodes(crc, {{1000, 1300, 1350, 30, false}}, "hold waits across a flagged block");
  check_episodes(run_standard(broken, 300, 49), {}, "flagged block's recovery does not count");
  Archive far = archive_of(100);
  break_block_crc(far, 1);
  check_episodes(run_standard(far, 300, 150), {{1000, 1300, 1450, 30, false}}, "recovery after a gap by the deadline");
  check_episodes(run_standard(far, 300, 149), {}, "recovery after a gap past the deadline");

  // under the abort policy the hold is still waiting when the job ends
  Archive policy = archive_of(0);
  PatternRun faults;
  faults.faults.bad_beats.insert(payload_beat(policy, 1));
  Job job = band_job(policy, kStandard);
  job.abort_on_error = true;
  Expected aborted = run_pattern(policy, job, extension_of(300, kNoLimit, 0x02), faults);
  check_equal<unsigned>(aborted.completion_code, kJobPolicyAborted, "abort policy code");
  check_statuses(aborted, {kStatusOk, kStatusPayloadReadError, kStatusAborted}, "abort policy");
  check_episodes(aborted, {}, "waiting hold dropped by the abort policy");
  check_equal<uint64_t>(aborted.aggregates.count, 30, "hold samples before the abort");
  check_episodes(run_standard(policy, 300, kNoLimit, faults), {{1000, 1300, 1350, 30, false}},
                 "same archive under the skip policy");

  // host aborts: the open recovery interval closes at job end and completes the episode
  PatternRun host;
  host.abort_from = 1;
  Expected early = run_standard(clean, 300, kNoLimit, host);
  check_statuses(early, {kStatusOk, kStatusAborted, kStatusAborted}, "host abort from block 1");
  check_episodes(early, {}, "waiting hold dropped by a host abort");
  host.abort_from = 2;
  Expected later = run_standard(clean, 300, 0, host);
  check_equal<unsigned>(later.completion_code, kJobAborted, "host abort code");
  check_episodes(later, {{1000, 1300, 1300, 30, false}}, "open recovery completes at job end");

  // pruned blocks: only a block of none samples is pruned
  Archive pruned = int_archive({block_of({level_piece(bits(kHold), 30, 10)}), block_of({level_piece(bits(kAbove), 5, 10)}),
                                block_of({level_piece(bits(kRecovery), 3, 10)})});
  Expected zone = run_standard(pruned, 300, 50);
  check_statuses(zone, {kStatusOk, kStatusPruned, kStatusOk}, "zone map over H or R");
  check_episodes(zone, {{1000, 1300, 1350, 30, false}}, "hold waits across a pruned block");
  check_episodes(run_standard(pruned, 300, 49), {}, "pruned block's span counts toward U");
}

void test_matching() {
  // a short hold between a waiting hold and its recovery cancels it
  Archive cancel = int_archive({block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kAbove), 2),
                                          level_piece(bits(kHold), 1), level_piece(bits(kAbove), 1),
                                          level_piece(bits(kRecovery), 3)})});
  check_episodes(run_standard(cancel, 300, kNoLimit), {}, "short hold cancels the waiting hold");
  check_episodes(run_standard(cancel, 10, kNoLimit), {{1320, 1330, 1340, 1, false}}, "short hold long under T of 10");

  Archive replace = int_archive({block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kAbove), 2),
                                           level_piece(bits(kHold), 30), level_piece(bits(kRecovery), 3)})});
  check_episodes(run_standard(replace, 300, 0), {{1320, 1620, 1620, 30, false}}, "second long hold replaces the first");

  // only the first recovery interval after the hold
  Archive twice = int_archive({block_of({level_piece(bits(kHold), 30, 10), level_piece(bits(kAbove), 1),
                                         level_piece(bits(kRecovery), 1), level_piece(bits(kAbove), 1),
                                         level_piece(bits(kRecovery), 1)})});
  check_episodes(run_standard(twice, 300, 20), {{1000, 1300, 1310, 30, false}}, "first recovery completes");
  check_episodes(run_standard(twice, 300, 9), {}, "first recovery late, second never counts");

  // overlapping H and R, with literal pairs of two classes: H is [400, 500], R is [390, 420]
  std::vector<Band> overlap = {{400, 500, false}, {390, 420, true}};
  Archive pairs = int_archive({block_of({level_piece(410, 3, 10), pair_piece(450, 395), pair_piece(380, 410),
                                         level_piece(395, 1)})});
  Expected both = run_pattern(pairs, band_job(pairs, overlap), extension_of(40, 0, 0x02));
  check_episodes(both, {{1000, 1040, 1040, 4, false}}, "H wins where H and R overlap");
  check_equal<uint64_t>(both.aggregates.count, 5, "hold samples with H over R");
  check_equal<int64_t>(both.aggregates.sum, 3 * 410 + 450 + 410, "hold sum with H over R");

  // the same products with the mask the other way: H is [390, 420], R is [400, 500]
  Expected swapped = run_pattern(pairs, band_job(pairs, overlap), extension_of(30, 0, 0x01));
  check_episodes(swapped, {{1000, 1030, 1030, 3, false}}, "mask 0x01");
  check_equal<uint64_t>(swapped.aggregates.count, 6, "hold samples under mask 0x01");
  check_equal<int64_t>(swapped.aggregates.sum, 3 * 410 + 395 + 410 + 395, "hold sum under mask 0x01");

  // lines that cross both edges of the none band, up and back down
  Archive lines = int_archive(
      {block_of({level_piece(350, 1, 10), ramp_piece(10, 9), ramp_piece(-20, 4), level_piece(bits(kAbove), 1)})});
  check(holds_linear(lines.segments[0]), "line archive holds linear segments");
  check_episodes(run_pattern(lines, band_job(lines, kStandard), extension_of(50, 20, 0x02)),
                 {{1060, 1110, 1130, 5, false}}, "lines through both edges");
  check_episodes(run_pattern(lines, band_job(lines, kStandard), extension_of(50, 19, 0x02)), {}, "lines, U 1 short");
  check_episodes(run_pattern(lines, band_job(lines, kStandard), extension_of(51, 20, 0x02)), {}, "lines, T 1 short");

  // XOR strings in a binary32 block
  PatternArchiveSpec floats;
  floats.value_int = false;
  floats.blocks = {block_of({repeat_piece(float_bits(420.0f), 30, 10), repeat_piece(float_bits(400.0f), 2),
                             repeat_piece(float_bits(370.0f), 5)})};
  Archive xor_archive = make_pattern_archive(floats);
  check(holds_xor(xor_archive.segments[0]), "binary32 archive holds XOR groups");
  std::vector<Band> float_bands = {{410.0, INFINITY, false}, {-INFINITY, 379.0, true}};
  Expected xor_result = run_pattern(xor_archive, band_job(xor_archive, float_bands), extension_of(300, 20, 0x02));
  check_episodes(xor_result, {{1000, 1300, 1320, 30, false}}, "XOR strings");
  check_equal<uint64_t>(xor_result.aggregates.count, 30, "XOR hold samples");
  check_episodes(run_pattern(xor_archive, band_job(xor_archive, float_bands), extension_of(300, 19, 0x02)), {},
                 "XOR strings, U 1 short");
}

// a hold of T - 1 ending at 2^64 - 1, then time steps back across an ORDER block
void test_time_limit() {
  auto archive_of = [](int32_t top_value) {
    std::vector<PatternBlockSpec> blocks;
    blocks.push_back(block_of({level_piece(bits(kHold), 30, 10)}));
    PatternBlockSpec top = block_of({level_piece(bits(top_value), 99, 1)});
    top.base = kTimeMax - 99;
    blocks.push_back(top);
    PatternBlockSpec back = block_of({level_piece(bits(kAbove), 3, 10)});
    back.base = 5000;
    blocks.push_back(back);
    PatternBlockSpec after = block_of({level_piece(bits(kRecovery), 3, 10)});
    after.base = 6000;
    blocks.push_back(after);
    return int_archive(blocks);
  };
  Archive high = archive_of(kHold);
  Expected cancelled = run_standard(high, 200, kNoLimit);
  check_statuses(cancelled, {kStatusOk, kStatusOk, kStatusOrder, kStatusOk}, "step back across ORDER");
  check_episodes(cancelled, {}, "hold of T - 1 at 2^64 - 1 cancels");
  check_episodes(run_standard(archive_of(kAbove), 200, kNoLimit), {{1000, 1300, 6000, 30, false}},
                 "without it the first hold completes");
  check_episodes(run_standard(high, 99, kNoLimit - 1), {{kTimeMax - 99, kTimeMax, 6000, 99, false}},
                 "long hold at 2^64 - 1, deadline held at 2^64 - 1");
  check_episodes(run_standard(high, 99, 0), {{kTimeMax - 99, kTimeMax, 6000, 99, false}},
                 "recovery before the hold's end under U of 0");
  check_episodes(run_standard(high, 100, 0), {}, "hold of T - 1 ending at 2^64 - 1");
}

// a deliberately plain reading of the definition: classed samples in, episodes out
struct PlainSample {
  uint64_t time, step;
  int kind;  // 0 none, 1 hold, 2 recovery
};

struct PlainBlock {
  uint32_t index;
  bool ok;
  std::vector<PlainSample> samples;
};

struct PlainRun {
  int kind;
  uint64_t start, end;
  uint32_t count, first_block, last_block;
};

std::vector<PlainRun> plain_runs(const std::vector<PlainBlock>& blocks) {
  struct Kept {
    PlainSample sample;
    uint32_t block;
    bool first, last;
  };
  std::vector<Kept> kept;
  for (const PlainBlock& block : blocks) {
    if (!block.ok) continue;
    for (size_t i = 0; i < block.samples.size(); ++i) {
      kept.push_back({block.samples[i], block.index, i == 0, i + 1 == block.samples.size()});
    }
  }
  std::vector<PlainRun> runs;
  for (size_t j = 0; j < kept.size(); ++j) {
    const Kept& x = kept[j];
    bool joins = false;
    if (j > 0 && kept[j - 1].sample.kind == x.sample.kind) {
      const Kept& p = kept[j - 1];
      joins = p.block == x.block || (x.block == p.block + 1 && p.last && x.first &&
                                     p.sample.time + p.sample.step >= x.sample.time);
    }
    if (joins) {
      runs.back().end = x.sample.time + x.sample.step;
      runs.back().count += 1;
      runs.back().last_block = x.block;
    } else {
      runs.push_back({x.sample.kind, x.sample.time, x.sample.time + x.sample.step, 1, x.block, x.block});
    }
  }
  return runs;
}

std::vector<EpisodeWant> plain_episodes(const std::vector<PlainBlock>& blocks, uint64_t min_hold, uint64_t max_wait) {
  std::vector<PlainRun> runs = plain_runs(blocks);
  std::vector<EpisodeWant> episodes;
  for (size_t i = 0; i < runs.size(); ++i) {
    const PlainRun& hold = runs[i];
    if (hold.kind != 1) continue;
    __int128 length = static_cast<__int128>(hold.end) - static_cast<__int128>(hold.start);
    if (length < static_cast<__int128>(min_hold)) continue;
    size_t j = i + 1;
    while (j < runs.size() && runs[j].kind == 0) ++j;
    if (j == runs.size() || runs[j].kind != 2) continue;
    unsigned __int128 deadline = static_cast<unsigned __int128>(hold.end) + max_wait;
    if (runs[j].start > deadline) continue;
    episodes.push_back({hold.start, hold.end, runs[j].start, hold.count, hold.first_block != hold.last_block});
  }
  return episodes;
}

double plain_value(bool value_int, uint32_t value) {
  return value_int ? static_cast<double>(static_cast<int32_t>(value)) : static_cast<double>(bits_float(value));
}

int plain_kind(const std::vector<Band>& bands, double value) {
  bool hold = false;
  bool recovery = false;
  for (const Band& band : bands) {
    bool in = band.low <= value && value <= band.high;
    if (band.recovery) {
      recovery = recovery || in;
    } else {
      hold = hold || in;
    }
  }
  return hold ? 1 : recovery ? 2 : 0;
}

std::string seed_name(const char* what, uint64_t seed) { return std::string(what) + " seed " + std::to_string(seed); }

// the model's episode rule against the plain one on sample lists made up directly
void test_random_lists() {
  const std::vector<std::vector<Band>> variants = {
      kStandard,
      {{400, 500, false}, {390, 420, true}, {600, 700, true}},
      {{INT32_MIN, 379, true}, {410, 450, false}, {470, INT32_MAX, false}},
  };
  const int32_t pool[] = {300, 370, 379, 380, 395, 400, 405, 409, 410, 415, 430, 450, 460, 470, 480, 550, 650, 800};
  unsigned episodes = 0;
  unsigned joined = 0;
  unsigned backwards = 0;
  for (uint64_t seed = 1; seed <= 3000; ++seed) {
    std::mt19937_64 rng(seed);
    auto uniform = [&](uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng); };
    const std::vector<Band>& bands = variants[seed % variants.size()];
    Archive shape;
    shape.value_int = true;
    Job job = band_job(shape, bands);

    // blocks abut, start inside the last step, or leave a gap; a flagged block may step back in time
    std::vector<PlainBlock> plain;
    std::vector<OkBlock> ok;
    uint64_t time = uniform(0, 1) ? uniform(1000, 5000) : kTimeMax - uniform(2000, 4000);
    uint32_t blocks = static_cast<uint32_t>(uniform(1, 7));
    bool previous_ok = true;
    for (uint32_t k = 0; k < blocks && time < kTimeMax - 100; ++k) {
      bool block_ok = uniform(0, 4) != 0;
      if (k > 0 && !previous_ok && uniform(0, 3) == 0 && time > 3000) {
        time -= uniform(1, 2000);
        ++backwards;
      }
      PlainBlock block{k, block_ok, {}};
      OkBlock model{k, {}};
      uint32_t samples = static_cast<uint32_t>(uniform(1, 30));
      uint64_t step = uniform(1, 20);
      int32_t value = pool[uniform(0, sizeof pool / sizeof pool[0] - 1)];
      for (uint32_t i = 0; i < samples && time + step < kTimeMax; ++i) {
        if (uniform(0, 3) == 0) value = pool[uniform(0, sizeof pool / sizeof pool[0] - 1)];
        if (uniform(0, 9) == 0) step = uniform(1, 20);
        block.samples.push_back({time, step, plain_kind(bands, value)});
        model.samples.push_back({time, bits(value), 0, step});
        time += step;
      }
      if (block.samples.empty()) break;
      uint64_t last_step = block.samples.back().step;
      uint64_t pick = uniform(0, 9);
      if (pick < 5) {
        // abutting
      } else if (pick < 8) {
        time += uniform(1, 40);
      } else if (last_step > 1) {
        time -= uniform(1, last_step - 1);
      }
      plain.push_back(block);
      if (block_ok) ok.push_back(std::move(model));
      previous_ok = block_ok;
    }

    // T and U at, above and below the lengths and waits that occur
    std::vector<PlainRun> runs = plain_runs(plain);
    std::vector<uint64_t> lengths = {0, uniform(0, 400)};
    std::vector<uint64_t> waits = {0, kNoLimit, kNoLimit - 1, uniform(0, 200)};
    for (size_t i = 0; i < runs.size(); ++i) {
      if (runs[i].kind == 1) lengths.push_back(runs[i].end - runs[i].start);
      if (runs[i].kind == 2 && i > 0) waits.push_back(runs[i].start - runs[i - 1].end);
    }
    uint64_t min_hold = lengths[uniform(0, lengths.size() - 1)];
    uint64_t max_wait = waits[uniform(0, waits.size() - 1)];
    if (min_hold > 0 && uniform(0, 2) == 0) min_hold += uniform(0, 1) ? 1 : -1;
    if (max_wait > 0 && max_wait < kNoLimit - 1 && uniform(0, 2) == 0) max_wait += uniform(0, 1) ? 1 : -1;

    PatternSetup setup = pattern_setup_of(job, extension_of(min_hold, max_wait, recovery_mask(bands)));
    Expected got;
    got.pattern = true;
    got.episodes = pattern_episodes(setup, ok);
    std::vector<EpisodeWant> want = plain_episodes(plain, min_hold, max_wait);
    check_episodes(got, want, seed_name("sample lists", seed));
    episodes += static_cast<unsigned>(want.size());
    for (const EpisodeWant& episode : want) joined += episode.joined;
  }
  std::printf("pattern sample lists: 3000 seeds, %u episodes, %u joined, %u steps back\n", episodes, joined, backwards);
  check(episodes > 1000 && joined > 50, "sample lists reach joined episodes");
}

// whole jobs on random pattern archives, against the plain rule and an ordinary job whose predicate is H
void test_random_archives() {
  struct Variant {
    bool value_int;
    std::vector<Band> bands;
    std::vector<double> values;
  };
  const std::vector<Variant> variants = {
      {true, kStandard, {300, 370, 379, 380, 400, 409, 410, 420, 500}},
      {true, {{400, 500, false}, {390, 420, true}, {600, 700, true}}, {300, 390, 399, 400, 420, 421, 501, 650, 800}},
      {false, {{410.0, INFINITY, false}, {-INFINITY, 379.0, true}}, {-5, 0, 370, 379, 379.5, 380, 409.5, 410, 1e6}},
      {false, {{400.0, 500.0, false}, {390.0, 420.0, true}}, {380, 390, 395, 400, 410, 420.5, 500, 501}},
  };
  unsigned episodes = 0;
  unsigned flagged = 0;
  unsigned pruned = 0;
  unsigned aborts = 0;
  for (uint64_t seed = 1; seed <= 600; ++seed) {
    std::mt19937_64 rng(seed * 7919);
    auto uniform = [&](uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng); };
    const Variant& variant = variants[seed % variants.size()];

    PatternRandomSpec spec;
    spec.value_int = variant.value_int;
    spec.blocks = static_cast<uint32_t>(uniform(2, 8));
    for (double value : variant.values) {
      uint32_t raw = variant.value_int ? bits(static_cast<int32_t>(value)) : float_bits(static_cast<float>(value));
      int kind = plain_kind(variant.bands, value);
      (kind == 1 ? spec.hold_values : kind == 2 ? spec.recovery_values : spec.none_values).push_back(raw);
    }
    // some blocks of one class only, so the zone map prunes blocks of none samples
    if (seed % 5 == 0) spec.max_block_samples = 1;
    Archive archive = make_pattern_archive(random_pattern_spec(spec, seed));
    const uint32_t count = static_cast<uint32_t>(archive.headers.size());

    std::vector<std::vector<DecodedSample>> samples(count);
    std::vector<bool> candidate(count);
    for (uint32_t k = 0; k < count; ++k) {
      const Header& h = archive.headers[k];
      samples[k] = expand_segments(archive.segments[k], h.base_time, h.quality_low);
      double low = INFINITY;
      double high = -INFINITY;
      for (const DecodedSample& sample : samples[k]) {
        low = std::min(low, plain_value(archive.value_int, sample.value));
        high = std::max(high, plain_value(archive.value_int, sample.value));
      }
      for (const Band& band : variant.bands) {
        if (!(high < band.low || low > band.high)) candidate[k] = true;
      }
    }

    // faults, the abort policy or a host abort
    PatternRun options;
    Job job = band_job(archive, variant.bands);
    std::vector<bool> faulty(count);
    for (uint32_t k = 0; k < count; ++k) {
      if (uniform(0, 5) == 0) {
        faulty[k] = true;
        options.faults.bad_beats.insert(payload_beat(archive, k));
      }
    }
    uint32_t pick = static_cast<uint32_t>(uniform(0, 3));
    if (pick == 0) job.abort_on_error = true;
    if (pick == 1) options.abort_from = static_cast<uint32_t>(uniform(0, count));

    std::vector<uint8_t> want_status(count);
    std::vector<PlainBlock> plain;
    bool stopped = false;
    for (uint32_t k = 0; k < count; ++k) {
      uint8_t status = kStatusOk;
      if (!candidate[k]) {
        status = kStatusPruned;
      } else if (stopped || k >= options.abort_from) {
        status = kStatusAborted;
      } else if (faulty[k]) {
        status = kStatusPayloadReadError;
        stopped = job.abort_on_error;
      }
      want_status[k] = status;
      PlainBlock block{k, status == kStatusOk, {}};
      for (const DecodedSample& sample : samples[k]) {
        block.samples.push_back({sample.time, sample.step, plain_kind(variant.bands, plain_value(archive.value_int,
                                                                                                  sample.value))});
      }
      plain.push_back(std::move(block));
    }

    std::vector<PlainRun> runs = plain_runs(plain);
    std::vector<uint64_t> lengths = {0, uniform(0, 300)};
    std::vector<uint64_t> waits = {0, kNoLimit, uniform(0, 100)};
    for (size_t i = 0; i < runs.size(); ++i) {
      if (runs[i].kind == 1) lengths.push_back(runs[i].end - runs[i].start + uniform(0, 2) - 1);
      if (runs[i].kind == 2 && i > 0 && runs[i].start >= runs[i - 1].end) {
        waits.push_back(runs[i].start - runs[i - 1].end + uniform(0, 1));
      }
    }
    uint64_t min_hold = lengths[uniform(0, lengths.size() - 1)];
    uint64_t max_wait = waits[uniform(0, waits.size() - 1)];
    PatternExtension extension = extension_of(min_hold, max_wait, recovery_mask(variant.bands));

    std::string name = seed_name("pattern archive", seed);
    Expected got = run_pattern(archive, job, extension, options);
    check_statuses(got, want_status, name);
    check_episodes(got, plain_episodes(plain, min_hold, max_wait), name);

    // aggregates and buckets equal those of an ordinary job whose products are H's, except under the
    // abort policy, where a flagged block of R alone stops one job and is pruned in the other
    Job bucketed = job;
    bucketed.bucket_count = 8;
    bucketed.bucket_origin = archive.headers[0].base_time;
    bucketed.bucket_width = 64;
    Job ordinary = bucketed;
    uint8_t products = 0;
    for (size_t p = 0; p < variant.bands.size(); ++p) {
      if (!variant.bands[p].recovery) ordinary.products[products++] = job.products[p];
    }
    for (size_t p = products; p < 8; ++p) ordinary.products[p] = Product();
    ordinary.product_count = products;
    Expected with_buckets = run_pattern(archive, bucketed, extension, options);
    Memory mem;
    archive.store(mem);
    Expected h = options.abort_from != 0xFFFFFFFFu
                     ? run_reference_aborted(mem, ordinary, options.regs, options.faults, options.abort_from)
                     : run_reference(mem, ordinary, options.regs, options.faults);
    uint8_t got_area[kAggregateBytes];
    uint8_t want_area[kAggregateBytes];
    write_aggregates(got_area, with_buckets.aggregates);
    write_aggregates(want_area, h.aggregates);
    if (!job.abort_on_error) {
      check(std::memcmp(got_area, want_area, kAggregateBytes) == 0, name + " aggregates of H");
      check(bucket_bytes(with_buckets.buckets) == bucket_bytes(h.buckets), name + " buckets of H");
    }
    uint64_t hold_samples = 0;
    for (const PlainBlock& block : plain) {
      for (const PlainSample& sample : block.samples) hold_samples += block.ok && sample.kind == 1;
    }
    check_equal<uint64_t>(got.aggregates.count, hold_samples, name + " hold sample count");

    episodes += static_cast<unsigned>(got.episodes.size());
    for (uint8_t status : want_status) {
      flagged += status == kStatusPayloadReadError;
      pruned += status == kStatusPruned;
      aborts += status == kStatusAborted;
    }
  }
  std::printf("pattern archives: 600 seeds, %u episodes, %u flagged, %u pruned, %u aborted blocks\n", episodes, flagged,
              pruned, aborts);
  check(episodes > 200 && flagged > 100 && pruned > 20 && aborts > 100, "pattern archives reach every outcome");
}

}  // namespace

int main() {
  test_formats();
  test_examples();
  test_joins();
  test_flagged_and_aborts();
  test_matching();
  test_time_limit();
  test_random_lists();
  test_random_archives();
  std::printf("pattern-selftest: %u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
