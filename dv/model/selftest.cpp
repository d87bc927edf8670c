#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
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

BlockInfo int_block(uint64_t base, uint32_t samples, int32_t min_value, int32_t max_value) {
  BlockInfo info;
  info.base_time = base;
  info.sample_count = samples;
  info.min_value = static_cast<uint32_t>(min_value);
  info.max_value = static_cast<uint32_t>(max_value);
  info.quality_low = 0;
  info.quality_high = 255;
  info.value_int = true;
  return info;
}

void check_status(const std::vector<uint8_t>& payload, const BlockInfo& info, uint8_t status,
                  uint32_t offset, const std::string& what, uint32_t bad = kNoBadOffset, bool crc_ok = true) {
  DecodeResult result = decode_block(payload.data(), static_cast<uint32_t>(payload.size()), info, bad, crc_ok);
  check_equal<unsigned>(result.status, status, what + " status");
  check_equal<unsigned>(result.offset, offset, what + " offset");
}


// hand-built archives
struct HandBlock {
  uint64_t base;
  std::vector<Segment> segments;
};

Archive hand_archive(bool value_int, const std::vector<HandBlock>& blocks, uint64_t window_base = 0x10000,
                     uint32_t tag = 0x1234) {
  Archive archive;
  archive.window_base = window_base;
  archive.directory_addr = window_base;
  archive.tag = tag;
  archive.value_int = value_int;
  for (const HandBlock& block : blocks) {
    Header h = summarize_block(block.segments, block.base, value_int, 0);
    h.tag = archive.tag;
    archive.headers.push_back(h);
    archive.payloads.push_back(encode_segments(block.segments));
    archive.segments.push_back(block.segments);
  }
  archive.repack();
  return archive;
}

Job match_all_job(const Archive& archive) {
  Job job;
  job.job_id = 7;
  archive.describe(job);
  job.status_addr = 0x900000;
  job.aggregate_addr = 0x910000;
  job.product_count = 1;
  return job;
}

RegConfig default_regs() {
  RegConfig regs;
  regs.result_base = 0x800000;
  regs.result_size = kMinResultRecords;
  regs.qlog_base = 0x700000;
  regs.qlog_size = 64;
  return regs;
}

Expected run_archive(const Archive& archive, const Job& job, const Faults& faults = Faults()) {
  Memory mem;
  archive.store(mem);
  return run_reference(mem, job, default_regs(), faults);
}

void check_intervals(const Expected& got, const std::vector<Interval>& want, const std::string& what) {
  check_equal<size_t>(got.intervals.size(), want.size(), what + " interval count");
  for (size_t i = 0; i < want.size() && i < got.intervals.size(); ++i) {
    const Interval& a = got.intervals[i];
    const Interval& b = want[i];
    bool same = a.start_time == b.start_time && a.end_time == b.end_time && a.first_block == b.first_block &&
                a.last_block == b.last_block && a.count == b.count;
    if (!same) {
      std::printf("  interval %zu: got [%llu, %llu) blocks %u..%u count %u\n", i,
                  static_cast<unsigned long long>(a.start_time), static_cast<unsigned long long>(a.end_time),
                  a.first_block, a.last_block, a.count);
    }
    check(same, what + " interval " + std::to_string(i));
  }
}

void check_statuses(const Expected& got, const std::vector<uint8_t>& want, const std::string& what) {
  check_equal<size_t>(got.status.size(), want.size(), what + " status count");
  for (size_t k = 0; k < want.size() && k < got.status.size(); ++k) {
    check_equal<unsigned>(got.status[k], want[k], what + " block " + std::to_string(k));
  }
}

Term value_term(uint32_t low, uint32_t high) { return {kTermValue, low, high}; }
Term time_term(uint64_t low, uint64_t high) { return {kTermTime, low, high}; }

// crc
void test_crc() {
  const char* text = "123456789";
  const uint8_t* bytes = reinterpret_cast<const uint8_t*>(text);
  check_equal(crc32c(bytes, 9), 0xE3069283u, "crc32c check value");
  check_equal(crc32c_update(0xFFFFFFFFu, bytes, 9) ^ 0xFFFFFFFFu, 0xE3069283u, "crc32c register");
  uint32_t split = crc32c_update(crc32c_update(0xFFFFFFFFu, bytes, 4), bytes + 4, 5);
  check_equal(split ^ 0xFFFFFFFFu, 0xE3069283u, "crc32c split update");
  check_equal(crc32c(bytes, 0), 0u, "crc32c empty");
}

// keys and varints
void test_encoding() {
  check_equal(float_key(0x00000000u), 0x80000000u, "key +0");
  check_equal(float_key(0x80000000u), 0x80000000u, "key -0");
  check_equal(float_key(0x3F800000u), 0xBF800000u, "key 1.0");
  check_equal(float_key(0xBF800000u), 0x407FFFFFu, "key -1.0");
  check_equal(float_key(0x7F800000u), 0xFF800000u, "key +inf");
  check_equal(float_key(0xFF800000u), 0x007FFFFFu, "key -inf");
  check_equal(float_key(0x7FC00000u), 0xFFC00000u, "key +nan");
  check_equal(float_key(0xFFC00000u), 0x003FFFFFu, "key -nan");
  check_equal(float_key(0x80000001u), 0x7FFFFFFEu, "key smallest negative denormal");
  check_equal(value_key(true, 0x80000000u), 0x00000000u, "key int minimum");
  check_equal(value_key(true, 0xFFFFFFFFu), 0x7FFFFFFFu, "key int -1");
  check_equal(value_key(true, 0x00000000u), 0x80000000u, "key int 0");

  const uint32_t ordered[] = {0xFFFFFFFFu, 0xFFC00000u, 0xFF800001u, 0xFF800000u, 0xC0000000u, 0xBF800000u,
                              0x80000001u, 0x00000000u, 0x00000001u, 0x3F800000u, 0x7F800000u, 0x7F800001u,
                              0x7FC00000u, 0x7FFFFFFFu};
  for (size_t i = 0; i + 1 < sizeof(ordered) / sizeof(ordered[0]); ++i) {
    check(float_key(ordered[i]) < float_key(ordered[i + 1]), "float order step " + std::to_string(i));
  }
  check(is_nan(0x7FC00000u) && is_nan(0xFF800001u) && !is_nan(0x7F800000u) && !is_nan(0x80000000u), "nan test");

  check_equal(zigzag(0), 0u, "zigzag 0");
  check_equal(zigzag(-1), 1u, "zigzag -1");
  check_equal(zigzag(1), 2u, "zigzag 1");
  check_equal(zigzag(-2147483647 - 1), 0xFFFFFFFFu, "zigzag minimum");
  check_equal(zigzag(2147483647), 0xFFFFFFFEu, "zigzag maximum");

  std::vector<uint8_t> bytes;
  append_varint(bytes, 300);
  check(bytes == std::vector<uint8_t>{0xAC, 0x02}, "varint 300");
  bytes.clear();
  append_varint(bytes, 1, 4, 5);
  check(bytes == std::vector<uint8_t>{0x81, 0x80, 0x80, 0x80, 0x00}, "varint padded to five bytes");
  bytes.clear();
  append_varint(bytes, 1, 9, 3);
  check(bytes == std::vector<uint8_t>{0x81, 0x80, 0x00}, "varint padding clipped at the limit");

  std::vector<Segment> segments = {run_segment(5, 3), step_segment(10), literal_segment({1, 0}),
                                   quality_segment(7), end_segment()};
  std::vector<uint8_t> want = {0x01, 0x0A, 0x03, 0x03, 0x0A, 0x02, 0x02, 0x02, 0x00, 0x04, 0x07, 0x0F};
  check(encode_segments(segments) == want, "segment encoding");
}

// decoding, one case per status
void test_decode() {
  BlockInfo info = int_block(1000, 5, 5, 6);
  std::vector<uint8_t> payload = {0x01, 0x0A, 0x03, 0x03, 0x0A, 0x02, 0x02, 0x02, 0x00, 0x0F};
  DecodeResult result = decode_block(payload.data(), 10, info, kNoBadOffset, true);
  check_equal<unsigned>(result.status, kStatusOk, "decode ok status");
  const DecodedSample want[] = {{1000, 5, 0, 1}, {1001, 5, 0, 1}, {1002, 5, 0, 1}, {1003, 6, 0, 10},
                                {1013, 6, 0, 10}};
  check_equal<size_t>(result.samples.size(), 5, "decode ok sample count");
  for (size_t i = 0; i < 5 && i < result.samples.size(); ++i) {
    const DecodedSample& got = result.samples[i];
    check(got.time == want[i].time && got.value == want[i].value && got.quality == want[i].quality &&
              got.step == want[i].step,
          "decode ok sample " + std::to_string(i));
  }
  check_status(payload, info, kStatusCrcMismatch, 10, "crc mismatch", kNoBadOffset, false);

  BlockInfo one = int_block(1000, 1, 0, 0);
  check_status({0x01, 0x00, 0x01, 0x07}, one, kStatusUnknownSegment, 3, "unknown segment");
  check_status({0x01, 0x00}, one, kStatusTruncated, 0, "truncated inside a run");
  check_status({0x01, 0x00, 0x01}, one, kStatusTruncated, 3, "no end marker");
  check_status({0x02, 0x01}, one, kStatusTruncated, 2, "truncated before a literal delta");
  check_status({0x01, 0x80, 0x80, 0x80, 0x80, 0x10, 0x01, 0x0F}, one, kStatusBadVarint, 0, "delta fifth byte 0x10");
  check_status({0x01, 0x80, 0x80, 0x80, 0x80, 0x80, 0x01, 0x0F}, one, kStatusBadVarint, 0, "delta fifth byte 0x80");
  check_status({0x01, 0x00, 0x81, 0x80, 0x80, 0x0F}, one, kStatusBadVarint, 0, "count third byte 0x80");
  check_status({0x01, 0x00, 0x81, 0x80, 0x00, 0x0F}, one, kStatusOk, 0, "count padded to three bytes");
  check_status({0x03, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x02}, one, kStatusBadVarint, 0,
               "step tenth byte 0x02");
  check_status({0x01, 0x00, 0x00, 0x0F}, one, kStatusZeroCount, 0, "zero run count");
  check_status({0x02, 0x00, 0x0F}, one, kStatusZeroCount, 0, "zero literal count");
  check_status({0x01, 0x00, 0x02, 0x0F}, one, kStatusCountOverflow, 0, "count above the header");
  check_status({0x01, 0x00, 0x80, 0x80, 0x04, 0x0F}, int_block(1000, 65535, 0, 0), kStatusCountOverflow, 0,
               "count 65,536");
  check_status({0x03, 0x00, 0x01, 0x00, 0x01, 0x0F}, one, kStatusZeroStep, 0, "zero step");
  check_status({0x01, 0x02, 0x01, 0x0F}, one, kStatusValueRange, 0, "run value above maximum");
  check_status({0x02, 0x03, 0x00, 0x00, 0x02, 0x0F}, int_block(1000, 3, 0, 0), kStatusValueRange, 4,
               "third literal delta out of range");

  BlockInfo quality = int_block(1000, 1, 0, 0);
  quality.quality_high = 5;
  check_status({0x04, 0x06, 0x04, 0x05, 0x01, 0x00, 0x01, 0x0F}, quality, kStatusOk, 0,
               "quality change alone never faults");
  check_status({0x04, 0x06, 0x01, 0x00, 0x01, 0x0F}, quality, kStatusQualityRange, 2, "quality above highest");

  BlockInfo bounded = int_block(1000, 4, 0, 0);
  bounded.has_next = true;
  bounded.next_bound = 1003;
  check_status({0x01, 0x00, 0x03, 0x01, 0x00, 0x01, 0x0F}, bounded, kStatusTimeOrder, 3,
               "sample at the next bound");
  check_status({0x01, 0x00, 0x03, 0x0F}, int_block(1000, 3, 0, 0), kStatusOk, 0, "last sample below the bound");
  BlockInfo late = int_block(0xFFFFFFFFFFFFFFFEull, 2, 0, 0);
  check_status({0x01, 0x00, 0x02, 0x0F}, late, kStatusTimeOrder, 0, "end time beyond 2^64 - 1");
  late.sample_count = 1;
  check_status({0x01, 0x00, 0x01, 0x0F}, late, kStatusOk, 0, "end time exactly 2^64 - 1");

  check_status({0x01, 0x00, 0x02, 0x0F}, int_block(1000, 3, 0, 0), kStatusSampleCount, 3, "too few samples");
  check_status({0x01, 0x00, 0x01, 0x0F, 0x00}, one, kStatusTrailingBytes, 4, "trailing bytes");

  std::vector<uint8_t> literal = {0x02, 0x24};
  literal.resize(2 + 36, 0x00);
  literal.push_back(0x0F);
  BlockInfo wide = int_block(1000, 36, 0, 0);
  check_status(literal, wide, kStatusOk, 0, "36 literal samples");
  check_status(literal, wide, kStatusPayloadReadError, 32, "read error in the second beat", 32);
  check_status(literal, wide, kStatusPayloadReadError, 0, "read error in the first beat", 0);
  check_status(literal, wide, kStatusPayloadReadError, 32, "read error before a crc mismatch", 32, false);

  std::vector<uint8_t> trailing = {0x01, 0x00, 0x01, 0x0F};
  trailing.resize(40, 0x00);
  check_status(trailing, one, kStatusTrailingBytes, 4, "read error after the marker", 32);

  check_status({0x01, 0x82, 0x80, 0x00, 0x81, 0x00, 0x0F}, int_block(1000, 1, 1, 1), kStatusOk, 0,
               "non-minimal varints");
}


// interval joins, the gap rule and a run straddling a time edge
void test_intervals() {
  std::vector<HandBlock> blocks = {
      {100, {run_segment(5, 4), step_segment(3), run_segment(1, 3), end_segment()}},
      {113, {run_segment(6, 2), run_segment(-6, 2), end_segment()}},
      {120, {run_segment(6, 2), end_segment()}}};
  Archive archive = hand_archive(true, blocks);
  Job job = match_all_job(archive);
  job.term_count = 1;
  job.terms[0] = value_term(6, 6);
  job.products[0].use_mask = 1;
  Expected joined = run_archive(archive, job);
  check_statuses(joined, {kStatusOk, kStatusOk, kStatusOk}, "join");
  check_intervals(joined, {{104, 115, 0, 1, 5}, {120, 122, 2, 2, 2}}, "join");
  const Aggregates& a = joined.aggregates;
  check_equal<uint64_t>(a.count, 7, "join aggregate count");
  check_equal<uint64_t>(a.time_in_range, 13, "join time in range");
  check_equal<uint32_t>(a.min_value, 6, "join minimum");
  check_equal<uint32_t>(a.max_value, 6, "join maximum");
  check_equal<uint64_t>(a.first_time, 104, "join first time");
  check_equal<uint64_t>(a.last_time, 121, "join last time");
  check_equal<int64_t>(a.sum, 42, "join sum");
  check(a.any_match && !a.sum_overflow, "join flags");
  check_equal<uint64_t>(joined.payload_bytes, 96, "join payload bytes");

  blocks[1].base = 114;
  Archive gap = hand_archive(true, blocks);
  check_intervals(run_archive(gap, job), {{104, 113, 0, 0, 3}, {114, 116, 1, 1, 2}, {120, 122, 2, 2, 2}},
                  "gap");

  // the second block starts inside the last step of the first, and the joined end is its own
  blocks[1].base = 112;
  Archive overlap = hand_archive(true, blocks);
  check_intervals(run_archive(overlap, job), {{104, 114, 0, 1, 5}, {120, 122, 2, 2, 2}}, "overlap");

  // a pruned block between two matching blocks breaks the join
  blocks[1] = {113, {run_segment(9, 2), end_segment()}};
  blocks[2] = {115, {run_segment(6, 2), end_segment()}};
  Archive pruned = hand_archive(true, blocks);
  Expected split = run_archive(pruned, job);
  check_statuses(split, {kStatusOk, kStatusPruned, kStatusOk}, "pruned join");
  check_intervals(split, {{104, 113, 0, 0, 3}, {115, 117, 2, 2, 2}}, "pruned join");

  Archive straddle = hand_archive(true, {{1000, {step_segment(7), run_segment(1, 10), end_segment()}}});
  Job timed = match_all_job(straddle);
  timed.term_count = 1;
  timed.terms[0] = time_term(1010, 1040);
  timed.products[0].use_mask = 1;
  Expected inside = run_archive(straddle, timed);
  check_intervals(inside, {{1014, 1042, 0, 0, 4}}, "time edge");
  check_equal<uint64_t>(inside.aggregates.time_in_range, 28, "time edge time in range");
  timed.products[0].negate_mask = 1;
  check_intervals(run_archive(straddle, timed), {{1000, 1014, 0, 0, 2}, {1042, 1070, 0, 0, 4}}, "negated edge");

  // a match through the last sample of the last block
  Job all = match_all_job(straddle);
  Expected whole = run_archive(straddle, all);
  check_intervals(whole, {{1000, 1070, 0, 0, 10}}, "match to the end");
  check_equal<uint64_t>(whole.aggregates.last_time, 1063, "match to the end last time");
}

// float keys in the predicate, the NaN policies and the aggregates
void test_float() {
  std::vector<int32_t> deltas;
  const uint32_t values[] = {0x80000000u, 0x00000000u, 0x7FC00000u, 0xFF800000u, 0x3F800000u};
  uint32_t current = 0;
  for (uint32_t value : values) {
    deltas.push_back(static_cast<int32_t>(value - current));
    current = value;
  }
  Archive archive = hand_archive(false, {{0, {literal_segment(deltas), end_segment()}}});
  check_equal(archive.headers[0].min_value, 0xFF800000u, "float header minimum");
  check_equal(archive.headers[0].max_value, 0x7FC00000u, "float header maximum");

  Job job = match_all_job(archive);
  job.term_count = 1;
  job.products[0].use_mask = 1;

  job.terms[0] = value_term(0x80000000u, 0x3F800000u);
  Expected zeros = run_archive(archive, job);
  check_equal<uint64_t>(zeros.aggregates.count, 3, "zeros and one match");
  check_equal(zeros.aggregates.min_value, 0x80000000u, "earliest zero gives the minimum");
  check_equal(zeros.aggregates.max_value, 0x3F800000u, "float maximum");
  check_equal(zeros.aggregates.first_value, 0x80000000u, "float first value");
  check_equal(zeros.aggregates.last_value, 0x3F800000u, "float last value");
  check_equal<int64_t>(zeros.aggregates.sum, 0, "float sum is zero");
  check_intervals(zeros, {{0, 2, 0, 0, 2}, {4, 5, 0, 0, 1}}, "zeros and one");

  job.terms[0] = value_term(0xFF800000u, 0x7FFFFFFFu);
  check_equal<uint64_t>(run_archive(archive, job).aggregates.count, 4, "nan policy 0 excludes nan");
  job.nan_ordered = true;
  Expected ordered = run_archive(archive, job);
  check_equal<uint64_t>(ordered.aggregates.count, 5, "nan policy 1 orders nan");
  check_equal(ordered.aggregates.max_value, 0x7FC00000u, "nan is the maximum under policy 1");
  check_equal(ordered.aggregates.min_value, 0xFF800000u, "negative infinity is the minimum");

  job.nan_ordered = false;
  job.terms[0] = value_term(0xFF800000u, 0x7F800000u);
  job.products[0].negate_mask = 1;
  Expected negated = run_archive(archive, job);
  check_equal<uint64_t>(negated.aggregates.count, 1, "negated term matches only nan");
  check_equal(negated.aggregates.first_value, 0x7FC00000u, "negated term value");
  check_equal<uint64_t>(negated.aggregates.first_time, 2, "negated term time");

  // zone map on a block that reaches a nan key
  ZoneRange zone = {0xFF800000u, 0x7FC00000u, 0, 0, 0, 4};
  Job zoned = match_all_job(archive);
  zoned.term_count = 1;
  zoned.products[0].use_mask = 1;
  zoned.terms[0] = value_term(0xFF800000u, 0x7FFFFFFFu);
  check_equal<unsigned>(zone_predicate(zoned, zone), kUnknown, "zone true becomes unknown under policy 0");
  zoned.nan_ordered = true;
  check_equal<unsigned>(zone_predicate(zoned, zone), kTrue, "zone true under policy 1");
  zoned.terms[0] = value_term(0x40000000u, 0x40400000u);
  check_equal<unsigned>(zone_predicate(zoned, zone), kUnknown, "zone overlap");
  ZoneRange small = {0x00000000u, 0x3F800000u, 0, 0, 0, 4};
  check_equal<unsigned>(zone_predicate(zoned, small), kFalse, "zone disjoint");
  zoned.products[0].negate_mask = 1;
  check_equal<unsigned>(zone_predicate(zoned, small), kTrue, "zone disjoint negated");
  zoned.terms[0] = value_term(0x40400000u, 0x40000000u);
  zoned.products[0].negate_mask = 0;
  check_equal<unsigned>(zone_predicate(zoned, zone), kFalse, "zone empty term range");
}

// every directory and candidate pass status, with offsets
void test_directory() {
  ArchiveSpec spec;
  spec.blocks = 6;
  spec.mean_payload_bytes = 200;
  spec.window_slack = 64;
  Archive base = make_archive(spec, 11);
  Job job = match_all_job(base);
  const std::vector<uint8_t> all_ok(6, kStatusOk);
  check_statuses(run_archive(base, job), all_ok, "clean archive");

  auto reseal = [](Archive& archive, size_t k) {
    seal_header(archive.headers[k], archive.payloads[k].data(), static_cast<uint32_t>(archive.payloads[k].size()));
  };
  struct Case {
    const char* name;
    void (*apply)(Archive&, size_t);
    uint8_t status;
  };

  Archive a = base;
  a.headers[1].magic ^= 1;
  a.headers[2].tag ^= 1;
  reseal(a, 2);
  a.headers[3].header_crc ^= 1;
  a.headers[4].value_type = 1;
  reseal(a, 4);
  a.headers[5].quality_low = 200;
  a.headers[5].quality_high = 100;
  reseal(a, 5);
  Faults faults;
  faults.bad_beats.insert(a.directory_addr + 32);
  Expected got = run_archive(a, job, faults);
  check_statuses(got, {kStatusDirReadError, kStatusBadMagic, kStatusWrongTag, kStatusHeaderCrc,
                       kStatusBadValueType, kStatusBounds}, "header checks");
  check_equal<uint32_t>(got.blocks_flagged, 6, "header checks flagged");
  check_equal<size_t>(got.qlog.size(), 6, "header checks quarantine entries");
  check_equal<uint64_t>(got.payload_bytes, 0, "header checks fetch nothing");

  // bounds and window
  a = base;
  a.headers[0].sample_count = 0;
  reseal(a, 0);
  a.headers[1].payload_length = 65537;
  reseal(a, 1);
  a.headers[2].min_value = 0x7F800000u;
  a.headers[2].max_value = 0x3F800000u;
  reseal(a, 2);
  Job narrow = job;
  narrow.window_size = a.headers[5].payload_offset + 32;
  check_statuses(run_archive(a, narrow),
                 {kStatusBounds, kStatusBounds, kStatusBounds, kStatusOk, kStatusOk, kStatusWindow},
                 "bounds and window");

  // order against the nearest header-valid block, and the layout neighbour rule
  a = base;
  a.headers[2].base_time = a.headers[1].base_time;
  reseal(a, 2);
  check_statuses(run_archive(a, job), {kStatusOk, kStatusOk, kStatusOrder, kStatusOk, kStatusOk, kStatusOk},
                 "order");
  a = base;
  a.headers[2].base_time = a.headers[0].base_time;
  reseal(a, 2);
  a.headers[1].magic = 0;
  check_statuses(run_archive(a, job), {kStatusOk, kStatusBadMagic, kStatusOrder, kStatusOk, kStatusOk, kStatusOk},
                 "order skips an invalid block");

  a = base;
  a.headers[2].payload_offset += 32;
  reseal(a, 2);
  check_statuses(run_archive(a, job),
                 {kStatusOk, kStatusOk, kStatusLayout, kStatusLayout, kStatusOk, kStatusOk}, "layout chain");
  a.headers[2].magic = 0;
  for (size_t k = 3; k < 6; ++k) {
    a.headers[k].payload_offset += 32;
    reseal(a, k);
  }
  check_statuses(run_archive(a, job), {kStatusOk, kStatusOk, kStatusBadMagic, kStatusOk, kStatusOk, kStatusOk},
                 "layout gap after an invalid block");

  // payload read error, block crc and the candidate pass
  a = base;
  uint64_t payload_addr = a.window_base + a.headers[1].payload_offset;
  faults = Faults();
  faults.bad_beats.insert(payload_addr + 64);
  a.headers[2].block_crc ^= 1;
  Expected payload = run_archive(a, job, faults);
  check_statuses(payload, {kStatusOk, kStatusPayloadReadError, kStatusCrcMismatch, kStatusOk, kStatusOk, kStatusOk},
                 "payload faults");
  check_equal<uint32_t>(payload.offset[1], 64, "payload read error offset");
  check_equal<uint32_t>(payload.offset[2], a.headers[2].payload_length, "crc mismatch offset");
  check_equal<size_t>(payload.qlog.size(), 2, "payload faults quarantine entries");

  faults = Faults();
  faults.reread_bad_beats.insert(a.directory_addr + 64 * 3);
  Memory changed;
  Archive c = base;
  c.headers[4].tag ^= 1;
  reseal(c, 4);
  c.store(changed);
  faults.reread_memory = &changed;
  check_statuses(run_archive(base, job, faults),
                 {kStatusOk, kStatusOk, kStatusOk, kStatusHeaderReadError, kStatusHeaderChanged, kStatusOk},
                 "candidate pass");

  // abort policy and host abort
  a = base;
  a.headers[3].magic = 0;
  Job strict = job;
  strict.abort_on_error = true;
  Expected policy = run_archive(a, strict);
  check_statuses(policy, {kStatusOk, kStatusOk, kStatusOk, kStatusBadMagic, kStatusAborted, kStatusAborted},
                 "policy abort on a directory flag");
  check_equal<unsigned>(policy.completion_code, kJobPolicyAborted, "policy abort code");
  check_equal<uint32_t>(policy.blocks_aborted, 2, "policy abort count");

  a = base;
  a.headers[1].block_crc ^= 1;
  Expected late = run_archive(a, strict);
  check_statuses(late, {kStatusOk, kStatusCrcMismatch, kStatusAborted, kStatusAborted, kStatusAborted,
                        kStatusAborted}, "policy abort on a decode flag");
  check(late.payload_bytes_max > late.payload_bytes, "fetch-ahead bound under a policy abort");

  Memory mem;
  base.store(mem);
  Expected host = run_reference_aborted(mem, job, default_regs(), Faults(), 2);
  check_statuses(host, {kStatusOk, kStatusOk, kStatusAborted, kStatusAborted, kStatusAborted, kStatusAborted},
                 "host abort");
  check_equal<unsigned>(host.completion_code, kJobAborted, "host abort code");

  // quarantine log full or disabled
  a = base;
  a.headers[0].magic = 0;
  a.headers[1].magic = 0;
  a.headers[2].magic = 0;
  Memory full;
  a.store(full);
  RegConfig regs = default_regs();
  regs.qlog_size = 4;
  regs.qlog_tail_index = 2;
  Expected dropped = run_reference(full, job, regs, Faults());
  check_equal<uint32_t>(dropped.qlog_written, 2, "quarantine log room");
  check_equal<uint32_t>(dropped.qlog_dropped, 1, "quarantine log drop");
  regs.qlog_size = 0;
  check_equal<uint32_t>(run_reference(full, job, regs, Faults()).qlog_dropped, 3, "quarantine log disabled");
}

// descriptor validation and the ring size check
void test_descriptor() {
  Archive archive = hand_archive(true, {{0, {run_segment(1, 1), end_segment()}}});
  Job good = match_all_job(archive);
  check(descriptor_valid(good), "valid descriptor");

  uint8_t bytes[256];
  write_descriptor(bytes, good);
  Job back = read_descriptor(bytes);
  uint8_t again[256];
  write_descriptor(again, back);
  check(std::memcmp(bytes, again, 256) == 0, "descriptor round trip");
  check_equal<unsigned>(bytes[0x02], 0x01, "descriptor flags");
  check_equal<unsigned>(bytes[0x03], 0x01, "descriptor version");

  struct Broken {
    const char* name;
    Job job;
  };
  std::vector<Broken> broken;
  Job j = good;
  j.version = 2;
  broken.push_back({"version", j});
  j = good;
  j.reserved_flags = 1;
  broken.push_back({"reserved flag", j});
  j = good;
  j.block_count = 0;
  broken.push_back({"zero blocks", j});
  j = good;
  j.bucket_count = 1;
  broken.push_back({"bucket width zero", j});
  j = good;
  j.bucket_count = 1025;
  j.bucket_width = 1;
  broken.push_back({"too many buckets", j});
  j = good;
  j.product_count = 0;
  broken.push_back({"no products", j});
  j = good;
  j.products[0].negate_mask = 1;
  broken.push_back({"negate beyond term count", j});
  j = good;
  j.term_count = 1;
  j.terms[0] = {kTermQuality, 0, 256};
  j.products[0].use_mask = 1;
  broken.push_back({"quality bound", j});
  j = good;
  j.term_count = 1;
  j.terms[0] = {3, 0, 0};
  j.products[0].use_mask = 1;
  broken.push_back({"term kind", j});
  j = good;
  j.window_base += 16;
  broken.push_back({"window alignment", j});
  j = good;
  j.directory_addr += 32;
  broken.push_back({"directory alignment", j});
  j = good;
  j.window_size = 32;
  broken.push_back({"directory outside window", j});
  j = good;
  j.aggregate_addr += 16;
  broken.push_back({"aggregate alignment", j});
  j = good;
  j.window_base = 0xFFFFFFFFFFFF0000ull;
  j.directory_addr = j.window_base;
  j.window_size = 0x10020;
  broken.push_back({"window past 2^64", j});
  for (const Broken& b : broken) {
    check(!descriptor_valid(b.job), std::string("invalid descriptor: ") + b.name);
    Memory mem;
    Expected result = run_reference(mem, b.job, default_regs(), Faults());
    check(result.completion_code == kJobDescriptorError && result.status.empty() && !result.aggregates_written,
          std::string("descriptor error: ") + b.name);
  }

  j = good;
  j.term_count = 1;
  j.terms[0] = {3, 0, 0};
  check(descriptor_valid(j), "unused term may have any kind");
  j = good;
  j.window_base = 0xFFFFFFFFFFFF0000ull;
  j.directory_addr = j.window_base;
  j.window_size = 0x10000;
  check(descriptor_valid(j), "window ending at 2^64");

  Memory mem;
  archive.store(mem);
  RegConfig small = default_regs();
  small.result_size = kMinResultRecords - 1;
  Expected config = run_reference(mem, good, small, Faults());
  check(config.completion_code == kJobConfigError && config.status.empty(), "ring below 32,769 records");
}

// generated archives decode back to their segments, and faults are found
void test_round_trip() {
  struct Mix {
    const char* name;
    ArchiveSpec spec;
  };
  std::vector<Mix> mixes;
  ArchiveSpec spec;
  spec.blocks = 40;
  mixes.push_back({"default float", spec});
  spec.value_int = true;
  spec.padding_probability = 0.3;
  spec.long_gap_probability = 0.2;
  mixes.push_back({"integer padded", spec});
  spec.value_int = false;
  spec.special_value_probability = 0.2;
  spec.literal_probability = 0.6;
  spec.max_literal_group = 2000;
  spec.step_change_probability = 0.2;
  spec.quality_change_probability = 0.2;
  mixes.push_back({"specials and long groups", spec});
  ArchiveSpec large;
  large.blocks = 6;
  large.large_block_probability = 1.0;
  mixes.push_back({"large blocks", large});

  for (size_t m = 0; m < mixes.size(); ++m) {
    const Mix& mix = mixes[m];
    Archive archive = make_archive(mix.spec, 100 + m);
    Job job = match_all_job(archive);
    Expected result = run_archive(archive, job);
    check_statuses(result, std::vector<uint8_t>(mix.spec.blocks, kStatusOk), std::string(mix.name) + " statuses");

    uint64_t samples = 0;
    bool same = true;
    for (size_t k = 0; k < archive.headers.size(); ++k) {
      const Header& h = archive.headers[k];
      samples += h.sample_count;
      std::vector<DecodedSample> want = expand_segments(archive.segments[k], h.base_time, h.quality_low);
      BlockInfo info = {h.base_time, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high,
                        archive.value_int, false, 0};
      DecodeResult got = decode_block(archive.payloads[k].data(), h.payload_length, info, kNoBadOffset, true);
      same = same && got.samples.size() == want.size();
      for (size_t i = 0; same && i < want.size(); ++i) {
        same = got.samples[i].time == want[i].time && got.samples[i].value == want[i].value &&
               got.samples[i].quality == want[i].quality && got.samples[i].step == want[i].step;
      }
    }
    check(same, std::string(mix.name) + " decode matches segments");
    check_equal<uint64_t>(result.aggregates.count, samples, std::string(mix.name) + " every sample matches");

    uint64_t interval_samples = 0;
    for (const Interval& interval : result.intervals) interval_samples += interval.count;
    check_equal<uint64_t>(interval_samples, samples, std::string(mix.name) + " interval samples");
  }

  Archive large_archive = make_archive(large, 103);
  bool many_samples = false;
  bool full_payload = false;
  for (const Header& h : large_archive.headers) {
    many_samples = many_samples || h.sample_count == kMaxSamples;
    full_payload = full_payload || h.payload_length == kMaxPayloadBytes;
  }
  check(many_samples, "a block of 65,535 samples");
  check(full_payload, "a payload of 65,536 bytes");

  // stale crcs catch every fault, recomputed ones leave it to the structural checks
  ArchiveSpec fuzz_spec;
  fuzz_spec.blocks = 400;
  fuzz_spec.mean_payload_bytes = 300;
  fuzz_spec.literal_probability = 0.4;
  for (int recompute = 0; recompute < 2; ++recompute) {
    Archive archive = make_archive(fuzz_spec, 7);
    std::vector<FuzzCase> cases = fuzz_archive(archive, 0.25, recompute != 0, 8 + recompute);
    Job job = match_all_job(archive);
    Expected result = run_archive(archive, job);
    unsigned caught = 0;
    for (const FuzzCase& fuzz : cases) caught += status_flags(result.status[fuzz.block]) ? 1 : 0;
    std::printf("fuzz %s crcs: %u of %zu faults flagged\n", recompute ? "recomputed" : "stale", caught,
                cases.size());
    check(cases.size() == 100, "fuzz case count");
    if (!recompute) check_equal<size_t>(caught, cases.size(), "stale crcs flag every fault");
  }
}

// zone maps never prune a block with a match, and a true zone map means every sample matches
void test_zone_soundness() {
  std::mt19937_64 rng(21);
  unsigned pruned = 0;
  unsigned certain = 0;
  bool sound = true;
  for (int round = 0; round < 40 && sound; ++round) {
    ArchiveSpec spec;
    spec.blocks = 12;
    spec.mean_payload_bytes = 120;
    spec.value_int = round % 2 == 0;
    spec.special_value_probability = 0.1;
    spec.quality_change_probability = 0.2;
    spec.quality_low = 10;
    spec.quality_high = 40;
    Archive archive = make_archive(spec, 300 + round);
    Job job = match_all_job(archive);
    job.nan_ordered = (rng() & 1) != 0;
    job.term_count = static_cast<uint8_t>(1 + rng() % 3);
    job.product_count = static_cast<uint8_t>(1 + rng() % 2);
    const Header& first = archive.headers.front();
    const Header& last = archive.headers.back();
    for (unsigned t = 0; t < job.term_count; ++t) {
      Term& term = job.terms[t];
      term.kind = static_cast<uint8_t>(rng() % 3);
      if (term.kind == kTermTime) {
        uint64_t span = last.base_time - first.base_time + 1;
        term.low = first.base_time + rng() % span;
        term.high = term.low + rng() % span;
      } else if (term.kind == kTermQuality) {
        term.low = 5 + rng() % 40;
        term.high = term.low + rng() % 20;
      } else {
        const Header& h = archive.headers[rng() % archive.headers.size()];
        term.low = (rng() & 1) ? h.min_value : static_cast<uint32_t>(rng());
        term.high = (rng() & 1) ? h.max_value : static_cast<uint32_t>(rng());
      }
    }
    for (unsigned p = 0; p < job.product_count; ++p) {
      job.products[p].use_mask = static_cast<uint8_t>(1 + rng() % ((1u << job.term_count) - 1));
      job.products[p].negate_mask = static_cast<uint8_t>(rng() % (1u << job.term_count));
    }

    Expected result = run_archive(archive, job);
    for (size_t k = 0; k < archive.headers.size(); ++k) {
      const Header& h = archive.headers[k];
      bool has_next = k + 1 < archive.headers.size();
      uint64_t next_bound = has_next ? archive.headers[k + 1].base_time : 0;
      ZoneRange zone = {h.min_value, h.max_value, h.quality_low, h.quality_high, h.base_time,
                        has_next ? next_bound - 1 : ~0ull};
      Tristate verdict = zone_predicate(job, zone);
      unsigned matches = 0;
      std::vector<DecodedSample> samples = expand_segments(archive.segments[k], h.base_time, h.quality_low);
      for (const DecodedSample& sample : samples) {
        matches += sample_matches(job, sample.value, sample.time, sample.quality) ? 1 : 0;
      }
      if (verdict == kFalse) {
        ++pruned;
        sound = sound && matches == 0 && result.status[k] == kStatusPruned;
      } else {
        sound = sound && result.status[k] == kStatusOk;
      }
      if (verdict == kTrue) {
        ++certain;
        sound = sound && matches == samples.size();
      }
      if (!sound) std::printf("  zone soundness broken in round %d block %zu\n", round, k);
    }
  }
  check(sound, "zone map soundness");
  check(pruned > 0 && certain > 0, "zone map reaches false and true");
  std::printf("zone maps: %u pruned, %u certain\n", pruned, certain);
}

// time buckets, every expected entry worked out by hand
void check_bucket(const Expected& got, uint32_t b, uint64_t count, uint64_t time, uint32_t min_value,
                  uint32_t max_value, const std::string& what) {
  std::string name = what + " bucket " + std::to_string(b);
  if (b >= got.buckets.size()) {
    check(false, name + " missing");
    return;
  }
  const Bucket& bucket = got.buckets[b];
  check_equal<uint64_t>(bucket.count, count, name + " count");
  check_equal<uint64_t>(bucket.time_in_range, time, name + " time in range");
  check_equal<uint32_t>(bucket.min_value, min_value, name + " minimum");
  check_equal<uint32_t>(bucket.max_value, max_value, name + " maximum");
}

void check_empty_buckets(const Expected& got, uint32_t from, uint32_t to, const std::string& what) {
  for (uint32_t b = from; b < to; ++b) check_bucket(got, b, 0, 0, 0, 0, what);
}

std::vector<int32_t> deltas_of(const std::vector<uint32_t>& values) {
  std::vector<int32_t> deltas;
  uint32_t current = 0;
  for (uint32_t value : values) {
    deltas.push_back(static_cast<int32_t>(value - current));
    current = value;
  }
  return deltas;
}

void test_buckets() {
  // step 7 against width 10 from origin 1005: samples at 1000 to 1063
  Archive edge = hand_archive(true, {{1000, {step_segment(7), literal_segment(deltas_of({3, 1, 4, 1, 5, 9, 2, 6, 5, 3})),
                                             end_segment()}}});
  Job job = match_all_job(edge);
  job.bucket_count = 4;
  job.bucket_origin = 1005;
  job.bucket_width = 10;
  Expected straddle = run_archive(edge, job);
  check_equal<size_t>(straddle.buckets.size(), 4, "edge bucket entries");
  check_bucket(straddle, 0, 2, 14, 1, 4, "edge");
  check_bucket(straddle, 1, 1, 7, 1, 1, "edge");
  check_bucket(straddle, 2, 1, 7, 5, 5, "edge");
  check_bucket(straddle, 3, 2, 14, 2, 9, "edge");
  check_equal<uint64_t>(straddle.aggregates.count, 10, "samples outside the buckets still aggregate");
  std::vector<uint8_t> bytes = bucket_bytes(straddle.buckets);
  check_equal<size_t>(bytes.size(), 128, "bucket array size");
  if (bytes.size() == 128) {
    check_equal<uint64_t>(load_u64(bytes.data() + 96), 2, "bucket 3 count bytes");
    check_equal<uint64_t>(load_u64(bytes.data() + 104), 14, "bucket 3 time bytes");
    check_equal<uint32_t>(load_u32(bytes.data() + 112), 2, "bucket 3 minimum bytes");
    check_equal<uint32_t>(load_u32(bytes.data() + 116), 9, "bucket 3 maximum bytes");
    check_equal<uint64_t>(load_u64(bytes.data() + 120), 0, "bucket 3 zero bytes");
  }
  uint64_t first = 0;
  uint64_t last = 0;
  check(bucket_bounds(job, 3, first, last) && first == 1035 && last == 1044, "bucket 3 bounds");
  check_equal(bucket_index(job, 1004), kNoBucket, "before the origin");
  check_equal(bucket_index(job, 1045), kNoBucket, "past the last bucket");
  check_equal(bucket_index(job, 1044), 3u, "last timestamp of the last bucket");

  job.term_count = 1;
  job.terms[0] = time_term(1014, 1035);
  job.products[0].use_mask = 1;
  Expected timed = run_archive(edge, job);
  check_bucket(timed, 0, 1, 7, 4, 4, "timed");
  check_bucket(timed, 1, 1, 7, 1, 1, "timed");
  check_bucket(timed, 2, 1, 7, 5, 5, "timed");
  check_bucket(timed, 3, 1, 7, 9, 9, "timed");

  Job none = match_all_job(edge);
  Expected no_buckets = run_archive(edge, none);
  check(no_buckets.buckets.empty() && bucket_bytes(no_buckets.buckets).empty(), "bucket count 0");
  none.bucket_count = 3;
  check(run_archive(edge, none).buckets.empty(), "no buckets for an invalid descriptor");

  // edges that pass 2^64 - 1: samples at 2^64 - 50 (step 48) and 2^64 - 2 (step 1)
  const uint64_t top = ~0ull;
  Archive high = hand_archive(true, {{top - 49, {step_segment(48), run_segment(1, 1), step_segment(1),
                                                 run_segment(1, 1), end_segment()}}});
  Job saturate = match_all_job(high);
  saturate.bucket_count = 4;
  saturate.bucket_origin = top - 99;
  saturate.bucket_width = 60;
  Expected clipped = run_archive(high, saturate);
  check_statuses(clipped, {kStatusOk}, "saturated");
  check_bucket(clipped, 0, 1, 48, 1, 1, "saturated");
  check_bucket(clipped, 1, 1, 1, 2, 2, "saturated");
  check_empty_buckets(clipped, 2, 4, "saturated");
  check(bucket_bounds(saturate, 1, first, last) && first == top - 39 && last == top, "clipped bucket bounds");
  check(!bucket_bounds(saturate, 2, first, last), "bucket past 2^64 - 1 is empty");

  saturate.bucket_count = 1024;
  saturate.bucket_origin = 5;
  saturate.bucket_width = top;
  Expected widest = run_archive(high, saturate);
  check_bucket(widest, 0, 2, 49, 1, 2, "width 2^64 - 1");
  check_empty_buckets(widest, 1, 1024, "width 2^64 - 1");

  saturate.bucket_origin = top - 48;
  saturate.bucket_width = 1;
  Expected narrow = run_archive(high, saturate);
  check_bucket(narrow, 47, 1, 1, 2, 2, "width 1");
  check_empty_buckets(narrow, 0, 47, "width 1");
  check_equal<uint64_t>(narrow.aggregates.count, 2, "width 1 aggregates");

  // binary32 ties, NaNs and infinities, one value per ns from 0
  const uint32_t nan = 0x7FC00000u;
  Archive floats = hand_archive(false, {{0, {literal_segment(deltas_of({0x80000000u, 0x00000000u, nan, 0xFF800000u,
                                                                        0x7F800000u, 0x00000000u, 0x80000000u})),
                                             end_segment()}}});
  Job fjob = match_all_job(floats);
  fjob.bucket_count = 4;
  fjob.bucket_width = 2;
  Expected all = run_archive(floats, fjob);
  check_bucket(all, 0, 2, 2, 0x80000000u, 0x80000000u, "float ties");
  check_bucket(all, 1, 2, 2, 0xFF800000u, nan, "float nan without value term");
  check_bucket(all, 2, 2, 2, 0x00000000u, 0x7F800000u, "float infinity");
  check_bucket(all, 3, 1, 1, 0x80000000u, 0x80000000u, "float negative zero");
  fjob.term_count = 1;
  fjob.products[0].use_mask = 1;
  fjob.terms[0] = value_term(0xFF800000u, 0x7FFFFFFFu);
  check_bucket(run_archive(floats, fjob), 1, 1, 1, 0xFF800000u, 0xFF800000u, "float nan policy 0");
  fjob.nan_ordered = true;
  check_bucket(run_archive(floats, fjob), 1, 2, 2, 0xFF800000u, nan, "float nan policy 1");

  // three blocks of ten samples at 0, 10 and 20, buckets of five
  std::vector<HandBlock> blocks = {{0, {run_segment(1, 10), end_segment()}},
                                   {10, {run_segment(2, 10), end_segment()}},
                                   {20, {run_segment(3, 10), end_segment()}}};
  Archive three = hand_archive(true, blocks);
  Job tjob = match_all_job(three);
  tjob.bucket_count = 6;
  tjob.bucket_width = 5;
  Expected clean = run_archive(three, tjob);
  for (uint32_t b = 0; b < 6; ++b) check_bucket(clean, b, 5, 5, 1 + b / 2, 1 + b / 2, "three blocks");

  Archive flagged = three;
  flagged.headers[1].block_crc ^= 1;
  Expected skipped = run_archive(flagged, tjob);
  check_statuses(skipped, {kStatusOk, kStatusCrcMismatch, kStatusOk}, "flagged middle");
  check_bucket(skipped, 1, 5, 5, 1, 1, "flagged middle");
  check_empty_buckets(skipped, 2, 4, "flagged middle");
  check_bucket(skipped, 4, 5, 5, 3, 3, "flagged middle");

  Job strict = tjob;
  strict.abort_on_error = true;
  Expected policy = run_archive(flagged, strict);
  check_equal<unsigned>(policy.completion_code, kJobPolicyAborted, "bucket policy abort code");
  check_bucket(policy, 1, 5, 5, 1, 1, "policy abort");
  check_empty_buckets(policy, 2, 6, "policy abort");

  Memory mem;
  three.store(mem);
  Expected host = run_reference_aborted(mem, tjob, default_regs(), Faults(), 1);
  check_bucket(host, 0, 5, 5, 1, 1, "host abort");
  check_empty_buckets(host, 2, 6, "host abort");

  // time steps back across an ORDER block, then a CRC-flagged block streams into block 0's bucket
  std::vector<HandBlock> back = {{10000, {step_segment(100), run_segment(7, 10), end_segment()}},
                                 {100, {run_segment(8, 1), end_segment()}},
                                 {200, {step_segment(100), run_segment(3, 5), end_segment()}},
                                 {5000, {step_segment(500), literal_segment(deltas_of({1, 2, 3, 4, 5, 6, 7, 8, 9,
                                                                                       10, 11, 12})),
                                         end_segment()}}};
  Archive review = hand_archive(true, back);
  review.headers[3].block_crc ^= 1;
  Job rjob = match_all_job(review);
  rjob.bucket_count = 16;
  rjob.bucket_width = 1000;
  Expected stepped = run_archive(review, rjob);
  check_statuses(stepped, {kStatusOk, kStatusOrder, kStatusOk, kStatusCrcMismatch}, "step back");
  check_bucket(stepped, 0, 5, 500, 3, 3, "step back");
  check_bucket(stepped, 10, 10, 1000, 7, 7, "step back");
  check_empty_buckets(stepped, 1, 10, "step back");
  check_empty_buckets(stepped, 11, 16, "step back");
  // steps above 2^63 from both sides of an ORDER block wrap the time in range modulo 2^64
  Archive wrap = hand_archive(true, {{10, {step_segment(1ull << 63), run_segment(1, 1), end_segment()}},
                                     {5, {run_segment(1, 1), end_segment()}},
                                     {6, {step_segment((1ull << 63) + 5), run_segment(2, 1), end_segment()}}});
  Job wjob = match_all_job(wrap);
  wjob.bucket_count = 1;
  wjob.bucket_width = 1000;
  Expected wrapped = run_archive(wrap, wjob);
  check_statuses(wrapped, {kStatusOk, kStatusOrder, kStatusOk}, "time wrap");
  check_bucket(wrapped, 0, 2, 5, 1, 2, "time wrap");
  check_equal<uint64_t>(wrapped.aggregates.time_in_range, 5, "time wrap aggregate");

  review.headers[3].block_crc ^= 1;
  Expected healthy = run_archive(review, rjob);
  check_bucket(healthy, 5, 2, 1000, 1, 2, "step back with a healthy last block");
  check_bucket(healthy, 10, 12, 2000, 7, 12, "step back with a healthy last block");
}

// xor groups
BlockInfo float_block(uint64_t base, uint32_t samples) {
  BlockInfo info;
  info.base_time = base;
  info.sample_count = samples;
  info.min_value = 0xFFFFFFFFu;
  info.max_value = 0x7FFFFFFFu;
  info.quality_low = 0;
  info.quality_high = 255;
  return info;
}

DecodeResult decode(const std::vector<uint8_t>& payload, const BlockInfo& info, uint32_t bad = kNoBadOffset) {
  return decode_block(payload.data(), static_cast<uint32_t>(payload.size()), info, bad, true);
}

void check_values(const DecodeResult& result, const std::vector<uint32_t>& values, const std::string& what) {
  check_equal<size_t>(result.samples.size(), values.size(), what + " sample count");
  for (size_t i = 0; i < values.size() && i < result.samples.size(); ++i) {
    check_equal(result.samples[i].value, values[i], what + " value " + std::to_string(i));
  }
}

struct ElementWant {
  DecodedElement::Kind kind;
  uint32_t offset, count;
};

void check_elements(const DecodeResult& result, const std::vector<ElementWant>& want, const std::string& what) {
  check_equal<size_t>(result.elements.size(), want.size(), what + " element count");
  uint32_t first = 0;
  for (size_t i = 0; i < want.size() && i < result.elements.size(); ++i) {
    const DecodedElement& got = result.elements[i];
    check(got.kind == want[i].kind && got.offset == want[i].offset && got.count == want[i].count &&
              got.first == first,
          what + " element " + std::to_string(i));
    first += want[i].count;
  }
}

bool same_codes(const std::vector<XorCode>& got, const std::vector<XorCode>& want) {
  if (got.size() != want.size()) return false;
  for (size_t i = 0; i < got.size(); ++i) {
    bool window = got[i].kind == XorCode::NewWindow;
    if (got[i].kind != want[i].kind || got[i].len != want[i].len || got[i].bits != want[i].bits ||
        (window && got[i].lead != want[i].lead)) {
      return false;
    }
  }
  return true;
}

// repeat string of count codes from value 0, then the end marker
std::vector<uint8_t> repeat_payload(uint32_t count) {
  std::vector<uint8_t> payload = {kTagXor};
  append_varint(payload, count);
  payload.resize(payload.size() + (count + 7) / 8, 0x00);
  payload.push_back(kTagEnd);
  return payload;
}

void test_xor_codes() {
  // the specification's example, after a run to 0x41200000
  check(encode_segments({xor_code_segment({xor_new_window(12, 1, 1)})}) ==
            std::vector<uint8_t>{0x05, 0x01, 0x33, 0x10},
        "example group bytes");
  check(same_codes(choose_xor_codes(0x41200000u, {0x41280000u}), {xor_new_window(12, 1, 1)}), "example chooser");
  std::vector<uint8_t> example = {0x01, 0x80, 0x80, 0x80, 0x92, 0x08, 0x01, 0x05, 0x01, 0x33, 0x10, 0x0F};
  std::vector<Segment> segments = {run_segment(0x41200000, 1), xor_segment({0x41280000u}), end_segment()};
  check(encode_segments(segments) == example, "example payload from values");
  DecodeResult result = decode(example, float_block(500, 2));
  check_equal<unsigned>(result.status, kStatusOk, "example status");
  check_values(result, {0x41200000u, 0x41280000u}, "example");
  check_elements(result, {{DecodedElement::Run, 0, 1}, {DecodedElement::Sample, 9, 1}}, "example");
  check_equal<uint64_t>(result.samples[1].time, 501, "example second time");

  // new window, repeat, reuse, new window
  std::vector<XorCode> codes = {xor_new_window(1, 8, 0x7F), xor_repeat(), xor_reuse(8, 0x01),
                                xor_new_window(9, 2, 0x3)};
  std::vector<uint8_t> kinds = {0x05, 0x04, 0x87, 0xF3, 0xA7, 0x80, 0x53, 0x18, 0x0F};
  check(encode_segments({xor_code_segment(codes), end_segment()}) == kinds, "code kinds bytes");
  result = decode(kinds, float_block(0, 4));
  check_equal<unsigned>(result.status, kStatusOk, "code kinds status");
  check_values(result, {0x3F800000u, 0x3F800000u, 0x3F000000u, 0x3F600000u}, "code kinds");
  check_elements(result,
                 {{DecodedElement::Sample, 2, 1}, {DecodedElement::Run, 4, 1}, {DecodedElement::Sample, 4, 1},
                  {DecodedElement::Sample, 5, 1}},
                 "code kinds");
  check(same_codes(choose_xor_codes(0, {0x3F800000u, 0x3F800000u, 0x3F000000u, 0x3F600000u}),
                   {xor_new_window(2, 7, 0x7F), xor_repeat(), xor_reuse(7, 0x01), xor_new_window(9, 2, 0x3)}),
        "chooser on the code kinds");
  // a fitting pattern takes a new window when 12 + len is below 2 + window len
  check(same_codes(choose_xor_codes(0, {0xFFFFFFFFu, 0xFFFFFFFEu}),
                   {xor_new_window(0, 32, 0xFFFFFFFFu), xor_new_window(31, 1, 1)}),
        "chooser narrows a wide window");
  check(same_codes(choose_xor_codes(0, {0xFFFFFFFFu, 0xFFFFFF7Fu}),
                   {xor_new_window(0, 32, 0xFFFFFFFFu), xor_new_window(24, 1, 1)}),
        "chooser narrows at 12 + len below 2 + 32");
  check(same_codes(choose_xor_codes(0, {0x000007FFu, 0x000007FEu}),
                   {xor_new_window(21, 11, 0x7FF), xor_reuse(11, 1)}),
        "chooser reuses at equal cost");
  check(same_codes(choose_xor_codes(0, {0x00000FFFu, 0x00000FFEu}),
                   {xor_new_window(20, 12, 0xFFF), xor_new_window(31, 1, 1)}),
        "chooser narrows one bit past equal cost");

  // windows at their limits
  std::vector<uint8_t> wide = {0x05, 0x02, 0x83, 0xFF, 0xFF, 0xFF, 0xFF, 0x5F, 0x00, 0x00, 0x00, 0x20, 0x0F};
  check(encode_segments({xor_code_segment({xor_new_window(0, 32, 0xFFFFFFFFu), xor_reuse(32, 0x80000001u)}),
                         end_segment()}) == wide,
        "lead 0 len 32 bytes");
  result = decode(wide, float_block(0, 2));
  check_equal<unsigned>(result.status, kStatusOk, "lead 0 len 32 status");
  check_values(result, {0xFFFFFFFFu, 0x7FFFFFFEu}, "lead 0 len 32");
  std::vector<uint8_t> narrow = {0x05, 0x01, 0x7F, 0x10, 0x0F};
  check(encode_segments({xor_code_segment({xor_new_window(31, 1, 1)}), end_segment()}) == narrow,
        "lead 31 len 1 bytes");
  result = decode(narrow, float_block(0, 1));
  check_equal<unsigned>(result.status, kStatusOk, "lead 31 len 1 status");
  check_values(result, {0x00000001u}, "lead 31 len 1");

  // repeat strings, split at every beat of the payload
  struct Strings {
    uint32_t count;
    std::vector<ElementWant> elements;
  };
  std::vector<Strings> strings = {{1, {{DecodedElement::Run, 2, 1}}},
                                  {31, {{DecodedElement::Run, 2, 31}}},
                                  {32, {{DecodedElement::Run, 2, 32}}},
                                  {33, {{DecodedElement::Run, 2, 33}}},
                                  {1000,
                                   {{DecodedElement::Run, 3, 232},
                                    {DecodedElement::Run, 32, 256},
                                    {DecodedElement::Run, 64, 256},
                                    {DecodedElement::Run, 96, 256}}}};
  Strings longest = {65535, {{DecodedElement::Run, 4, 224}}};
  for (uint32_t beat = 1; beat < 256; ++beat) longest.elements.push_back({DecodedElement::Run, 32 * beat, 256});
  longest.elements.push_back({DecodedElement::Run, 8192, 31});
  strings.push_back(longest);
  for (const Strings& string : strings) {
    std::string what = "string of " + std::to_string(string.count);
    std::vector<uint8_t> payload = repeat_payload(string.count);
    result = decode(payload, float_block(0, string.count));
    check_equal<unsigned>(result.status, kStatusOk, what + " status");
    check_equal<size_t>(result.samples.size(), string.count, what + " samples");
    check_elements(result, string.elements, what);
    check_equal<uint64_t>(result.samples.back().time, string.count - 1, what + " last time");
  }
  check_equal<size_t>(repeat_payload(65535).size(), 8197, "string of 65535 payload length");
  check(encode_segments({xor_segment(std::vector<uint32_t>(65535, 0)), end_segment()}) == repeat_payload(65535),
        "encoder repeats");
}

void test_xor_faults() {
  std::vector<uint8_t> example = {0x01, 0x80, 0x80, 0x80, 0x92, 0x08, 0x01, 0x05, 0x01, 0x33, 0x10, 0x0F};
  BlockInfo two = float_block(500, 2);
  check_status(example, two, kStatusOk, 0, "example");

  // pad bits, after the last element's checks
  std::vector<uint8_t> pad = example;
  pad[10] = 0x30;
  check_status(pad, two, kStatusBadXor, 10, "first pad bit");
  check_equal<size_t>(decode(pad, two).samples.size(), 2, "pad fault keeps the group's samples");
  pad[10] = 0x90;
  check_status(pad, two, kStatusBadXor, 10, "last pad bit");
  BlockInfo low = two;
  low.max_value = 0x41200000u;
  check_status(pad, low, kStatusValueRange, 9, "value range ahead of a pad bit");
  BlockInfo bounded = two;
  bounded.has_next = true;
  bounded.next_bound = 501;
  check_status(pad, bounded, kStatusTimeOrder, 9, "time order ahead of a pad bit");

  // the group's first element
  check_status({0x01, 0x80, 0x80, 0x80, 0x92, 0x08, 0x01, 0x05, 0x00, 0x0F}, two, kStatusZeroCount, 7,
               "zero xor count");
  check_status(example, float_block(500, 1), kStatusCountOverflow, 7, "xor count above the header");
  check_status({0x05, 0x80, 0x80, 0x04, 0x0F}, float_block(0, 65535), kStatusCountOverflow, 0, "xor count 65,536");
  check_status({0x05, 0x81, 0x80, 0x80, 0x0F}, float_block(0, 1), kStatusBadVarint, 0, "xor count third byte 0x80");
  BlockInfo integer = int_block(500, 2, -2147483647 - 1, 2147483647);
  check_status(example, integer, kStatusUnknownSegment, 7, "xor tag in an integer block");
  std::vector<uint8_t> quality = {0x01, 0x80, 0x80, 0x80, 0x92, 0x08, 0x01, 0x04, 0x06,
                                  0x05, 0x01, 0x33, 0x10, 0x0F};
  BlockInfo dull = two;
  dull.quality_high = 5;
  check_status(quality, dull, kStatusQualityRange, 11, "quality range on a code");

  // length cuts
  check_status(std::vector<uint8_t>(example.begin(), example.begin() + 10), two, kStatusTruncated, 9,
               "code cut in its second byte");
  check_status(std::vector<uint8_t>(example.begin(), example.begin() + 9), two, kStatusTruncated, 9,
               "code cut before its first bit");
  check_status(std::vector<uint8_t>(example.begin(), example.begin() + 11), two, kStatusTruncated, 11,
               "group without an end marker");

  // reuse before the first window, at once and with no later bit examined
  check_status({0x05, 0x01, 0x01}, float_block(0, 1), kStatusBadXor, 2, "reuse without a window");
  std::vector<uint8_t> late_reuse = {0x05, 0x09, 0x00, 0x01};
  check_status(late_reuse, float_block(0, 9), kStatusBadXor, 3, "reuse without a window after a string");
  check_equal<size_t>(decode(late_reuse, float_block(0, 9)).samples.size(), 8, "string ahead of a bad reuse");
  check_status({0x05, 0x01, 0x7F, 0x10, 0x05, 0x01, 0x01}, float_block(0, 2), kStatusBadXor, 6,
               "reuse after a window in an earlier group");

  // lead + len above 32, found once the len field is read
  check_status({0x05, 0x05, 0xF0, 0x0F}, float_block(0, 5), kStatusBadXor, 2, "lead 31 len 2");
  check_status({0x05, 0x05, 0xF0}, float_block(0, 5), kStatusTruncated, 2, "window cut in its lead");
  check_status({0x05, 0x01, 0x87}, float_block(0, 1), kStatusTruncated, 2, "window cut in its len");
  check_status({0x05, 0x01, 0x87, 0x0F}, float_block(0, 1), kStatusBadXor, 2, "lead 1 len 32");
  check_status({0x05, 0x01, 0x83, 0x0F, 0x00, 0x00, 0x00, 0x10, 0x0F}, float_block(0, 1), kStatusBadXor, 7,
               "lead 0 len 32 with a pad bit");
  check_status({0x05, 0x01, 0x83, 0x0F, 0x00, 0x00, 0x00, 0x00, 0x0F}, float_block(0, 1), kStatusOk, 0,
               "lead 0 len 32 of zeros");

  // strings, codes and beats
  std::vector<uint8_t> split = repeat_payload(300);
  BlockInfo three = float_block(0, 300);
  check_status(split, three, kStatusOk, 0, "string of 300");
  check_elements(decode(split, three), {{DecodedElement::Run, 3, 232}, {DecodedElement::Run, 32, 68}},
                 "string of 300");
  check_status(split, three, kStatusPayloadReadError, 32, "string before a bad beat", 32);
  check_equal<size_t>(decode(split, three, 32).samples.size(), 232, "string before a bad beat samples");
  check_status(std::vector<uint8_t>(split.begin(), split.begin() + 35), three, kStatusTruncated, 32,
               "string cut inside its beat");
  check_equal<size_t>(decode(std::vector<uint8_t>(split.begin(), split.begin() + 35), three).samples.size(), 232,
                      "string cut inside its beat samples");
  check_status(std::vector<uint8_t>(split.begin(), split.begin() + 20), three, kStatusTruncated, 3,
               "string cut at the string's offset");
  check_status(std::vector<uint8_t>(split.begin(), split.begin() + 32), three, kStatusTruncated, 32,
               "payload ending at a beat boundary inside a group");
  check_equal<size_t>(decode(std::vector<uint8_t>(split.begin(), split.begin() + 32), three).samples.size(), 232,
                      "payload ending at a beat boundary samples");
  BlockInfo bound = three;
  bound.has_next = true;
  bound.next_bound = 242;
  check_status(split, bound, kStatusTimeOrder, 32, "time order on the second string");
  check_equal<size_t>(decode(split, bound).samples.size(), 232, "time order keeps the first string");
  BlockInfo positive = three;
  positive.min_value = positive.max_value = 0x3F800000u;
  check_status(split, positive, kStatusValueRange, 3, "string of the starting zero out of range");

  // a window code across a beat boundary
  std::vector<XorCode> codes(229, xor_repeat());
  codes.push_back(xor_new_window(0, 32, 0x12345678u));
  std::vector<uint8_t> across = encode_segments({xor_code_segment(codes), end_segment()});
  check_equal<size_t>(across.size(), 39, "code across a beat length");
  check_equal<unsigned>(across[1], 0xE6, "code across a beat count");
  BlockInfo straddle = float_block(0, 230);
  DecodeResult result = decode(across, straddle);
  check_equal<unsigned>(result.status, kStatusOk, "code across a beat status");
  check_elements(result, {{DecodedElement::Run, 3, 229}, {DecodedElement::Sample, 31, 1}}, "code across a beat");
  check_equal(result.samples.back().value, 0x12345678u, "code across a beat value");
  check_status(across, straddle, kStatusPayloadReadError, 32, "code into a bad beat", 32);
  check_equal<size_t>(decode(across, straddle, 32).samples.size(), 229, "code into a bad beat samples");
  check_status(std::vector<uint8_t>(across.begin(), across.begin() + 33), straddle, kStatusTruncated, 31,
               "code cut after a beat boundary");
  check_status(across, straddle, kStatusPayloadReadError, 0, "bad first beat", 0);
}

// round trips of random binary32 data with every special class
void test_xor_round_trip() {
  std::mt19937_64 rng(31);
  static const uint32_t kSpecial[] = {0x7FC00000u, 0xFFC00001u, 0x7F800001u, 0x7F800000u, 0xFF800000u,
                                      0x80000000u, 0x00000000u, 0x00000001u, 0x807FFFFFu, 0x00400000u};
  unsigned failed_blocks = 0;
  unsigned blocks = 0;
  uint64_t xor_bytes = 0;
  uint64_t literal_bytes = 0;
  for (unsigned block = 0; block < 300; ++block) {
    std::vector<Segment> segments;
    std::vector<uint32_t> want;
    uint32_t value = 0;
    unsigned groups = 1 + rng() % 6;
    for (unsigned g = 0; g < groups; ++g) {
      if (rng() % 3 == 0) {
        int32_t delta = static_cast<int32_t>(rng());
        uint32_t count = 1 + rng() % 40;
        segments.push_back(run_segment(delta, count));
        value += static_cast<uint32_t>(delta);
        want.insert(want.end(), count, value);
        continue;
      }
      std::vector<uint32_t> values;
      uint32_t count = 1 + rng() % (rng() % 4 == 0 ? 600 : 40);
      uint32_t walk = value;
      for (uint32_t i = 0; i < count; ++i) {
        switch (rng() % 5) {
          case 0: break;
          case 1: walk = kSpecial[rng() % 10]; break;
          case 2: walk ^= static_cast<uint32_t>(rng()) & (0xFFu << (rng() % 24)); break;
          case 3: walk = static_cast<uint32_t>(rng()); break;
          default: walk ^= 1u << (rng() % 32); break;
        }
        values.push_back(walk);
      }
      Segment group = xor_segment(values);
      xor_bytes += segment_bytes(group, value);
      std::vector<int32_t> deltas;
      for (uint32_t next : values) {
        deltas.push_back(static_cast<int32_t>(next - value));
        value = next;
      }
      literal_bytes += segment_bytes(literal_segment(deltas), 0);
      segments.push_back(group);
      want.insert(want.end(), values.begin(), values.end());
    }
    segments.push_back(end_segment());

    Header h = summarize_block(segments, 1000, false, 0);
    std::vector<uint8_t> payload = encode_segments(segments);
    BlockInfo info = {h.base_time, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high,
                      false, false, 0};
    DecodeResult result = decode(payload, info);
    std::vector<DecodedSample> expanded = expand_segments(segments, 1000, 0);
    bool same = result.status == kStatusOk && result.samples.size() == want.size() && expanded.size() == want.size();
    for (size_t i = 0; same && i < want.size(); ++i) {
      same = result.samples[i].value == want[i] && expanded[i].value == want[i] &&
             result.samples[i].time == 1000 + i;
    }
    ++blocks;
    if (!same) ++failed_blocks;
  }
  check_equal(failed_blocks, 0u, "xor round trip blocks");
  std::printf("xor round trip: %u blocks, XOR groups %llu bytes against %llu as literal groups\n", blocks,
              static_cast<unsigned long long>(xor_bytes), static_cast<unsigned long long>(literal_bytes));
}

// generated XOR archives, the corpus share and the XOR faults
void test_xor_fuzz() {
  Archive corpus = make_archive(fuzz_corpus_spec(20000, true), 1);
  size_t holding = 0;
  for (bool flag : corpus.xor_blocks) holding += flag ? 1 : 0;
  std::printf("xor corpus: %zu of %zu binary32 blocks hold an XOR group\n", holding, corpus.headers.size());
  check(!corpus.value_int && 4 * holding >= corpus.headers.size(), "a quarter of the corpus holds XOR groups");
  Archive integer = make_archive(fuzz_corpus_spec(2000, false), 1);
  check(integer.value_int, "integer corpus");
  for (bool flag : integer.xor_blocks) check(!flag, "no XOR group in the integer corpus");

  ArchiveSpec spec = fuzz_corpus_spec(1000, true);
  spec.special_value_probability = 0.2;
  Archive archive = make_archive(spec, 2);
  Job job = match_all_job(archive);
  Expected clean = run_archive(archive, job);
  check_statuses(clean, std::vector<uint8_t>(spec.blocks, kStatusOk), "xor archive statuses");
  bool same = true;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    const Header& h = archive.headers[k];
    check_equal(holds_xor(archive.segments[k]), static_cast<bool>(archive.xor_blocks[k]), "xor block flag");
    std::vector<DecodedSample> want = expand_segments(archive.segments[k], h.base_time, h.quality_low);
    BlockInfo info = {h.base_time, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high,
                      false, false, 0};
    DecodeResult got = decode_block(archive.payloads[k].data(), h.payload_length, info, kNoBadOffset, true);
    same = same && got.samples.size() == want.size();
    for (size_t i = 0; same && i < want.size(); ++i) same = got.samples[i].value == want[i].value;
  }
  check(same, "xor archive decode matches segments");

  for (int recompute = 0; recompute < 2; ++recompute) {
    Archive fuzzed = make_archive(spec, 3);
    std::vector<FuzzCase> cases = fuzz_archive(fuzzed, 0.5, recompute != 0, 4);
    Expected result = run_archive(fuzzed, match_all_job(fuzzed));
    std::map<std::string, std::map<uint8_t, unsigned>> kinds;
    unsigned flagged = 0;
    unsigned xor_cases = 0;
    unsigned agreed = 0;
    for (const FuzzCase& fuzz : cases) {
      uint8_t status = result.status[fuzz.block];
      flagged += status_flags(status) ? 1 : 0;
      ++kinds[fuzz.kind][status];
      if (fuzz.kind.compare(0, 4, "xor_") != 0) continue;
      ++xor_cases;
      check(fuzzed.xor_blocks[fuzz.block], "xor fault in a block with an XOR group");
      bool agree = fuzz.status == status && fuzz.offset == result.offset[fuzz.block];
      agreed += agree ? 1 : 0;
      if (!agree && recompute) {
        std::printf("FAIL %s %s: predicted %s at %u, reference %s at %u\n", fuzz.kind.c_str(), fuzz.detail.c_str(),
                    status_name(fuzz.status), fuzz.offset, status_name(status), result.offset[fuzz.block]);
      }
    }
    std::printf("xor fuzz %s crcs: %u of %zu faults flagged, %u XOR faults", recompute ? "recomputed" : "stale",
                flagged, cases.size(), xor_cases);
    if (recompute) std::printf(", %u predictions agree", agreed);
    std::printf("\n");
    // the stale crc of a shortened payload fails the header crc, which the decoder never sees
    if (recompute) check_equal(agreed, xor_cases, "xor fault predictions agree with the reference");
    if (!recompute) check_equal<size_t>(flagged, cases.size(), "stale crcs flag every xor fault");
    if (recompute) {
      for (const char* kind : {"xor_control", "xor_window", "xor_count", "xor_pad", "xor_truncation"}) {
        check(kinds.count(kind) != 0, std::string("fault kind ") + kind);
      }
      check(kinds["xor_pad"][kStatusBadXor] > 0, "xor_pad gives BAD_XOR");
      check(kinds["xor_window"][kStatusBadXor] > 0, "xor_window gives BAD_XOR");
      check(kinds["xor_truncation"][kStatusTruncated] > 0, "xor_truncation gives TRUNCATED");
      for (const auto& kind : kinds) {
        std::printf("  %s:", kind.first.c_str());
        for (const auto& status : kind.second) std::printf(" %s %u", status_name(status.first), status.second);
        std::printf("\n");
      }
    }
  }
}

// linear segments
constexpr int32_t kIntMin = -2147483647 - 1;
constexpr int32_t kIntMax = 2147483647;

uint32_t image_crc(const Archive& archive) {
  uint32_t state = 0xFFFFFFFFu;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    uint8_t bytes[kHeaderBytes];
    write_header(bytes, archive.headers[k]);
    state = crc32c_update(state, bytes, kHeaderBytes);
    state = crc32c_update(state, archive.payloads[k].data(), archive.payloads[k].size());
  }
  return state ^ 0xFFFFFFFFu;
}

std::vector<uint8_t> with_end(std::vector<Segment> segments) {
  segments.push_back(end_segment());
  return encode_segments(segments);
}

void test_linear_example() {
  std::vector<Segment> segments = {linear_segment(25, 4), linear_segment(-30, 3), end_segment()};
  std::vector<uint8_t> bytes = {0x06, 0x32, 0x04, 0x06, 0x3B, 0x03, 0x0F};
  check(encode_segments(segments) == bytes, "linear example bytes");
  check_equal<size_t>(segment_bytes(segments[0], 0), 3, "linear example segment bytes");

  BlockInfo info = int_block(1000, 7, 10, 100);
  DecodeResult result = decode(bytes, info);
  check_equal<unsigned>(result.status, kStatusOk, "linear example status");
  check_values(result, {25, 50, 75, 100, 70, 40, 10}, "linear example");
  for (size_t i = 0; i < result.samples.size(); ++i) {
    check_equal<uint64_t>(result.samples[i].time, 1000 + i, "linear example time " + std::to_string(i));
  }
  check_elements(result, {{DecodedElement::Linear, 0, 4}, {DecodedElement::Linear, 3, 3}}, "linear example");

  std::vector<DecodedSample> expanded = expand_segments(segments, 1000, 0);
  bool same = expanded.size() == result.samples.size();
  for (size_t i = 0; same && i < expanded.size(); ++i) {
    same = expanded[i].value == result.samples[i].value && expanded[i].time == result.samples[i].time;
  }
  check(same, "linear example expands as it decodes");
  Header h = summarize_block(segments, 1000, true, 0);
  check_equal<uint32_t>(h.sample_count, 7, "linear example header count");
  check_equal<uint32_t>(h.min_value, 10, "linear example header minimum");
  check_equal<uint32_t>(h.max_value, 100, "linear example header maximum");
  check(holds_linear(segments) && !holds_linear({run_segment(1, 2), end_segment()}), "holds_linear");

  Archive archive = hand_archive(true, {{1000, segments}});
  Job job = match_all_job(archive);
  job.term_count = 1;
  job.terms[0] = value_term(40, 80);
  job.products[0].use_mask = 1;
  Expected expected = run_archive(archive, job);
  check_statuses(expected, {kStatusOk}, "linear example");
  check_intervals(expected, {{1001, 1003, 0, 0, 2}, {1004, 1006, 0, 0, 2}}, "linear example");
  const Aggregates& a = expected.aggregates;
  check_equal<uint64_t>(a.count, 4, "linear example count");
  check_equal<int64_t>(a.sum, 235, "linear example sum");
  check_equal<uint64_t>(a.time_in_range, 4, "linear example time in range");
  check_equal<uint32_t>(a.min_value, 40, "linear example minimum");
  check_equal<uint32_t>(a.max_value, 75, "linear example maximum");
  check_equal<uint32_t>(a.first_value, 50, "linear example first value");
  check_equal<uint32_t>(a.last_value, 40, "linear example last value");
  check_equal<uint64_t>(a.first_time, 1001, "linear example first time");
  check_equal<uint64_t>(a.last_time, 1005, "linear example last time");
}

void test_linear_decode() {
  const uint32_t umin = static_cast<uint32_t>(kIntMin);

  // slope extremes, and the current value after a segment
  BlockInfo full = int_block(0, 1, kIntMin, kIntMax);
  std::vector<uint8_t> lowest = {0x06, 0xFF, 0xFF, 0xFF, 0xFF, 0x0F, 0x01, 0x0F};
  check(with_end({linear_segment(kIntMin, 1)}) == lowest, "slope minimum bytes");
  check_status(lowest, full, kStatusOk, 0, "slope minimum");
  check_values(decode(lowest, full), {umin}, "slope minimum");
  check_status(with_end({linear_segment(kIntMax, 1)}), full, kStatusOk, 0, "slope maximum");
  full.sample_count = 3;
  DecodeResult rising = decode(with_end({run_segment(kIntMin, 1), linear_segment(kIntMax, 2)}), full);
  check_equal<unsigned>(rising.status, kStatusOk, "slope maximum from the minimum");
  check_values(rising, {umin, 0xFFFFFFFFu, 0x7FFFFFFEu}, "slope maximum from the minimum");
  full.sample_count = 4;
  DecodeResult after = decode(with_end({run_segment(kIntMax, 1), linear_segment(kIntMin, 1), run_segment(-5, 2)}),
                              full);
  check_equal<unsigned>(after.status, kStatusOk, "run after a linear segment");
  check_values(after, {0x7FFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFAu, 0xFFFFFFFAu}, "run after a linear segment");
  BlockInfo wide = int_block(0, 65535, -65535, 0);
  DecodeResult longest = decode(with_end({linear_segment(-1, 65535)}), wide);
  check_equal<unsigned>(longest.status, kStatusOk, "65,535 samples of slope -1");
  check(longest.samples.size() == 65535 && longest.samples.back().value == static_cast<uint32_t>(-65535) &&
            longest.samples.back().time == 65534,
        "65,535 samples of slope -1 end");
  check_elements(longest, {{DecodedElement::Linear, 0, 65535}}, "one element for 65,535 samples");
  BlockInfo flat = int_block(0, 3, 7, 7);
  check_status(with_end({run_segment(7, 1), linear_segment(0, 2)}), flat, kStatusOk, 0, "zero slope");
  Segment padded = linear_segment(-3, 2);
  padded.varint_padding = 9;
  std::vector<uint8_t> padded_bytes = with_end({padded});
  check_equal<size_t>(padded_bytes.size(), 10, "linear varints padded to their limits");
  check_status(padded_bytes, int_block(0, 2, -6, -3), kStatusOk, 0, "padded linear segment");

  // exact values beyond 32 bits
  full.sample_count = 2;
  check_status(with_end({linear_segment(kIntMax, 2)}), full, kStatusValueRange, 0, "v + n * s above 2^31 - 1");
  check_status(with_end({run_segment(kIntMin, 1), linear_segment(-1, 1)}), full, kStatusValueRange, 7,
               "v + s below -2^31");
  full.sample_count = 3;
  check_status(with_end({run_segment(-2, 1), linear_segment(kIntMin, 2)}), full, kStatusValueRange, 3,
               "v + n * s below -2^31 with the first in range");

  // range on the first and on the last sample
  check_status(with_end({linear_segment(1, 5)}), int_block(0, 5, 2, 10), kStatusValueRange, 0, "first below minimum");
  check_status(with_end({linear_segment(1, 5)}), int_block(0, 5, 0, 4), kStatusValueRange, 0, "last above maximum");
  check_status(with_end({run_segment(3, 2), linear_segment(-1, 4)}), int_block(0, 6, 0, 3), kStatusValueRange, 3,
               "falling below minimum");
  check_status(with_end({run_segment(3, 2), linear_segment(-1, 3)}), int_block(0, 5, 0, 3), kStatusOk, 0,
               "falling to the minimum");

  // tags, varints and counts
  BlockInfo one = int_block(1000, 1, kIntMin, kIntMax);
  check_status({0x06, 0x02, 0x01, 0x0F}, float_block(0, 1), kStatusUnknownSegment, 0, "linear tag in a binary32 block");
  check_status({0x01, 0x00, 0x01, 0x06, 0x02, 0x01, 0x0F}, float_block(0, 2), kStatusUnknownSegment, 3,
               "linear tag after a run in a binary32 block");
  check_status({0x06, 0x80, 0x80, 0x80, 0x80, 0x10, 0x01, 0x0F}, one, kStatusBadVarint, 0, "slope fifth byte 0x10");
  check_status({0x01, 0x00, 0x01, 0x06, 0x80, 0x80, 0x80, 0x80, 0x80, 0x01, 0x0F}, int_block(0, 2, 0, 0),
               kStatusBadVarint, 3, "slope fifth byte 0x80");
  check_status({0x06, 0x02, 0x81, 0x80, 0x80, 0x0F}, one, kStatusBadVarint, 0, "linear count third byte 0x80");
  check_status({0x06, 0x00, 0x00, 0x0F}, one, kStatusZeroCount, 0, "zero linear count");
  check_status({0x06, 0x02, 0x02, 0x0F}, one, kStatusCountOverflow, 0, "linear count above the header");
  check_status({0x06, 0x00, 0x80, 0x80, 0x04, 0x0F}, int_block(0, 65535, 0, 0), kStatusCountOverflow, 0,
               "linear count 65,536");
  check_status({0x06, 0x80}, one, kStatusTruncated, 0, "truncated inside the slope");
  check_status({0x01, 0x00, 0x01, 0x06, 0x02}, int_block(0, 2, 0, 1), kStatusTruncated, 3,
               "truncated before the count");
  check_status({0x06, 0x02, 0x01}, one, kStatusTruncated, 3, "no end marker after a linear segment");

  // quality and time
  BlockInfo quality = int_block(0, 1, 0, 1);
  quality.quality_high = 5;
  check_status({0x04, 0x06, 0x06, 0x02, 0x01, 0x0F}, quality, kStatusQualityRange, 2, "linear quality above highest");
  BlockInfo bounded = int_block(1000, 4, 0, 4);
  bounded.has_next = true;
  bounded.next_bound = 1003;
  check_status(with_end({run_segment(0, 1), linear_segment(1, 3)}), bounded, kStatusTimeOrder, 3,
               "linear sample at the next bound");
  bounded.next_bound = 1004;
  check_status(with_end({run_segment(0, 1), linear_segment(1, 3)}), bounded, kStatusOk, 0,
               "linear sample below the next bound");
  BlockInfo late = int_block(0xFFFFFFFFFFFFFFFCull, 4, 0, 4);
  check_status(with_end({linear_segment(1, 4)}), late, kStatusTimeOrder, 0, "linear end time beyond 2^64 - 1");
  late.base_time = 0xFFFFFFFFFFFFFFFBull;
  check_status(with_end({linear_segment(1, 4)}), late, kStatusOk, 0, "linear end time exactly 2^64 - 1");
  BlockInfo stepped = int_block(100, 3, 0, 9);
  DecodeResult steps = decode(with_end({step_segment(10), linear_segment(3, 3)}), stepped);
  check(steps.status == kStatusOk && steps.samples.size() == 3 && steps.samples[2].time == 120 &&
            steps.samples[2].value == 9 && steps.samples[2].step == 10,
        "linear samples one step apart");

  // a segment across the first beat boundary, offsets of elements
  std::vector<uint8_t> crossing = {0x02, 0x1C};
  crossing.resize(30, 0x00);
  std::vector<uint8_t> tail = {0x06, 0x02, 0x01, 0x0F};
  crossing.insert(crossing.end(), tail.begin(), tail.end());
  BlockInfo beats = int_block(0, 29, 0, 1);
  check_status(crossing, beats, kStatusOk, 0, "linear segment across a beat");
  check_status(crossing, beats, kStatusPayloadReadError, 32, "read error inside a linear segment", 32);
  DecodeResult elements = decode({0x01, 0x00, 0x02, 0x06, 0x02, 0x03, 0x02, 0x01, 0x02, 0x0F}, int_block(0, 6, 0, 4));
  check_elements(elements, {{DecodedElement::Run, 0, 2}, {DecodedElement::Linear, 3, 3}, {DecodedElement::Sample, 8, 1}},
                 "linear element offsets");
  check_values(elements, {0, 0, 1, 2, 3, 4}, "linear element values");
}

// random segment lists against an independent walk in 64-bit integers
void test_linear_round_trip() {
  std::mt19937_64 rng(41);
  unsigned failed = 0;
  unsigned blocks = 0;
  for (unsigned block = 0; block < 400; ++block) {
    std::vector<Segment> segments;
    std::vector<int64_t> want;
    int64_t value = 0;
    unsigned pieces = 1 + rng() % 8;
    for (unsigned p = 0; p < pieces; ++p) {
      if (rng() % 3 == 0) {
        int64_t target = static_cast<int32_t>(rng());
        uint32_t count = 1 + rng() % 20;
        segments.push_back(run_segment(static_cast<int32_t>(static_cast<uint32_t>(target - value)), count));
        value = target;
        want.insert(want.end(), count, value);
        continue;
      }
      uint32_t count = 1 + static_cast<uint32_t>(rng() % (rng() % 4 == 0 ? 3000 : 40));
      int64_t limit = (int64_t(1) << (rng() % 32)) - 1;
      int64_t slope = static_cast<int64_t>(rng() % (limit + 1));
      if (rng() & 1) slope = -slope - (limit == kIntMax && (rng() & 1) ? 1 : 0);
      int64_t end = value + slope * count;
      if (end < kIntMin || end > kIntMax) slope = -slope;
      end = value + slope * count;
      if (end < kIntMin || end > kIntMax) slope = (kIntMax - value) / count;
      if (slope < kIntMin || slope > kIntMax) slope = 0;
      Segment line = linear_segment(static_cast<int32_t>(slope), count);
      if (rng() % 5 == 0) line.varint_padding = static_cast<uint8_t>(1 + rng() % 4);
      segments.push_back(line);
      for (uint32_t k = 1; k <= count; ++k) want.push_back(value + slope * k);
      value += slope * count;
    }
    segments.push_back(end_segment());

    Header h = summarize_block(segments, 5000, true, 0);
    std::vector<uint8_t> payload = encode_segments(segments);
    BlockInfo info = {h.base_time, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high,
                      true, false, 0};
    DecodeResult result = decode(payload, info);
    std::vector<DecodedSample> expanded = expand_segments(segments, 5000, 0);
    bool same = result.status == kStatusOk && result.samples.size() == want.size() && expanded.size() == want.size();
    for (size_t i = 0; same && i < want.size(); ++i) {
      uint32_t bits = static_cast<uint32_t>(want[i]);
      same = result.samples[i].value == bits && expanded[i].value == bits && result.samples[i].time == 5000 + i;
    }
    ++blocks;
    if (!same) ++failed;
  }
  check_equal(failed, 0u, "linear round trip blocks");
}

// count and sum of a value term over linear segments, worked out piece by piece in closed form
void test_linear_sums() {
  std::mt19937_64 rng(43);
  unsigned failed = 0;
  for (unsigned trial = 0; trial < 300; ++trial) {
    std::vector<Segment> segments;
    std::vector<int64_t> starts;
    int64_t value = static_cast<int64_t>(rng() % 2001) - 1000;
    segments.push_back(run_segment(static_cast<int32_t>(value), 1));
    unsigned lines = 1 + rng() % 6;
    for (unsigned l = 0; l < lines; ++l) {
      int64_t slope = static_cast<int64_t>(rng() % 2001) - 1000;
      uint32_t count = 1 + static_cast<uint32_t>(rng() % 500);
      starts.push_back(value);
      segments.push_back(linear_segment(static_cast<int32_t>(slope), count));
      value += slope * count;
    }
    segments.push_back(end_segment());
    int64_t low = static_cast<int64_t>(rng() % 400001) - 200000;
    int64_t high = low + static_cast<int64_t>(rng() % 200000);

    uint64_t count = 0;
    int64_t sum = 0;
    bool even = true;
    int64_t first_value = segments[0].delta;
    if (first_value >= low && first_value <= high) {
      count = 1;
      sum = first_value;
    }
    for (size_t l = 0; l < starts.size(); ++l) {
      const Segment& line = segments[l + 1];
      int64_t v = starts[l];
      int64_t s = line.slope;
      int64_t n = line.count;
      int64_t k_low = 1;
      int64_t k_high = n;
      if (s > 0) {
        k_low = std::max<int64_t>(k_low, low - v <= 0 ? 1 : (low - v + s - 1) / s);
        k_high = std::min<int64_t>(k_high, high - v < 0 ? 0 : (high - v) / s);
      } else if (s < 0) {
        k_low = std::max<int64_t>(k_low, v - high <= 0 ? 1 : (v - high - s - 1) / -s);
        k_high = std::min<int64_t>(k_high, v - low < 0 ? 0 : (v - low) / -s);
      } else if (v < low || v > high) {
        k_high = 0;
      }
      if (k_low > k_high) continue;
      int64_t pieces = k_high - k_low + 1;
      int64_t a = v + k_low * s;
      int64_t b = v + k_high * s;
      even = even && (pieces * (a + b)) % 2 == 0;
      count += static_cast<uint64_t>(pieces);
      sum += pieces * (a + b) / 2;
    }

    Archive archive = hand_archive(true, {{100, segments}});
    Job job = match_all_job(archive);
    job.term_count = 1;
    job.terms[0] = value_term(static_cast<uint32_t>(low), static_cast<uint32_t>(high));
    job.products[0].use_mask = 1;
    Expected expected = run_archive(archive, job);
    bool pruned = expected.status.size() == 1 && expected.status[0] == kStatusPruned;
    bool same = even && expected.aggregates.count == count && expected.aggregates.sum == sum &&
                expected.aggregates.time_in_range == count && (pruned ? count == 0 : expected.status[0] == kStatusOk);
    if (!same && failed < 5) {
      std::printf("  linear sum trial %u: got count %llu sum %lld, closed form %llu and %lld\n", trial,
                  static_cast<unsigned long long>(expected.aggregates.count),
                  static_cast<long long>(expected.aggregates.sum), static_cast<unsigned long long>(count),
                  static_cast<long long>(sum));
    }
    if (!same) ++failed;
  }
  check_equal(failed, 0u, "linear stretches sum to n * (a + b) / 2");
}

bool within(const std::vector<Segment>& segments, int32_t start, const std::vector<int32_t>& signal,
            uint32_t deviation) {
  std::vector<Segment> block = {run_segment(start, 1)};
  block.insert(block.end(), segments.begin(), segments.end());
  block.push_back(end_segment());
  std::vector<DecodedSample> samples = expand_segments(block, 0, 0);
  if (samples.size() != signal.size() + 1) return false;
  for (size_t i = 0; i < signal.size(); ++i) {
    int64_t error = static_cast<int64_t>(static_cast<int32_t>(samples[i + 1].value)) - signal[i];
    if (error > static_cast<int64_t>(deviation) || -error > static_cast<int64_t>(deviation)) return false;
  }
  for (const Segment& segment : segments) {
    if (segment.count == 0 || segment.count > 65535) return false;
  }

  // the block must also decode cleanly with its exact 32-bit values
  Header h = summarize_block(block, 0, true, 0);
  BlockInfo info = {0, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high, true, false, 0};
  std::vector<uint8_t> payload = encode_segments(block);
  return decode_block(payload.data(), static_cast<uint32_t>(payload.size()), info, kNoBadOffset, true).status ==
         kStatusOk;
}

size_t count_kind(const std::vector<Segment>& segments, Segment::Kind kind) {
  size_t count = 0;
  for (const Segment& segment : segments) count += segment.kind == kind ? 1 : 0;
  return count;
}

void test_swinging_door() {
  // an exact ramp is one segment
  std::vector<int32_t> ramp;
  for (int k = 1; k <= 100; ++k) ramp.push_back(10 + 7 * k);
  std::vector<Segment> exact = swinging_door_segments(10, ramp, 0);
  check(exact.size() == 1 && exact[0].kind == Segment::Linear && exact[0].slope == 7 && exact[0].count == 100,
        "exact ramp gives one linear segment");
  check(within(exact, 10, ramp, 0), "exact ramp within deviation 0");

  // a bend gives two lines
  std::vector<int32_t> bend = ramp;
  for (int k = 1; k <= 50; ++k) bend.push_back(710 - 11 * k);
  std::vector<Segment> two = swinging_door_segments(10, bend, 0);
  check(two.size() == 2 && two[0].slope == 7 && two[1].slope == -11 && two[1].count == 50, "bend gives two lines");

  // ties go to the exact code
  std::vector<int32_t> constant(5000, 42);
  std::vector<Segment> flat = swinging_door_segments(40, constant, 2);
  check(flat.size() == 1 && flat[0].kind == Segment::Run && flat[0].count == 5000 && flat[0].delta == 2,
        "constant signal gives a run");
  check(swinging_door_segments(0, {}, 2).empty(), "empty signal");

  // the 32-bit edges
  std::vector<int32_t> top(300, kIntMax);
  for (int k = 0; k < 300; k += 2) top[k] = kIntMax - 3;
  check(within(swinging_door_segments(kIntMax - 1, top, 2), kIntMax - 1, top, 2), "signal at the maximum");
  std::vector<int32_t> jump = {kIntMax, kIntMin, kIntMax, kIntMin + 1, kIntMin + 2, kIntMin + 3};
  check(within(swinging_door_segments(kIntMin, jump, 1), kIntMin, jump, 1), "full-range jumps");

  // noisy ramps, walks and mixes
  std::mt19937_64 rng(47);
  unsigned failed = 0;
  uint64_t lines = 0;
  uint64_t ramp_signals = 0;
  uint64_t ramp_lines = 0;
  uint64_t door_bytes = 0;
  uint64_t exact_bytes = 0;
  for (unsigned trial = 0; trial < 600; ++trial) {
    uint32_t deviation = static_cast<uint32_t>(rng() % 5);
    if (trial % 50 == 0) deviation = 1000000;
    int32_t start = static_cast<int32_t>(rng());
    std::vector<int32_t> signal;
    int64_t value = start;
    bool ramps_only = trial % 2 == 0;
    unsigned stretches = 1 + rng() % 5;
    for (unsigned p = 0; p < stretches; ++p) {
      unsigned length = 1 + rng() % 200;
      int64_t slope = static_cast<int64_t>(rng() % 2001) - 1000;
      unsigned kind = ramps_only ? 0 : rng() % 3;
      for (unsigned k = 1; k <= length; ++k) {
        if (kind == 0) {
          value += slope;
        } else if (kind == 1) {
          value += static_cast<int64_t>(rng() % 200001) - 100000;
        }
        int64_t noise = deviation ? static_cast<int64_t>(rng() % (2 * std::min<uint32_t>(deviation, 8) + 1)) -
                                        std::min<uint32_t>(deviation, 8)
                                  : 0;
        int64_t sample = std::min<int64_t>(kIntMax, std::max<int64_t>(kIntMin, value + noise));
        value = std::min<int64_t>(kIntMax, std::max<int64_t>(kIntMin, value));
        signal.push_back(static_cast<int32_t>(sample));
      }
    }
    std::vector<Segment> segments = swinging_door_segments(start, signal, deviation);
    if (!within(segments, start, signal, deviation)) ++failed;
    size_t linear = count_kind(segments, Segment::Linear);
    lines += linear;
    if (ramps_only && signal.size() >= 20) {
      ++ramp_signals;
      ramp_lines += linear > 0 ? 1 : 0;
    }
    for (const Segment& segment : segments) door_bytes += segment_bytes(segment, 0);
    std::vector<int32_t> deltas;
    uint32_t previous = static_cast<uint32_t>(start);
    for (int32_t sample : signal) {
      deltas.push_back(static_cast<int32_t>(static_cast<uint32_t>(sample) - previous));
      previous = static_cast<uint32_t>(sample);
    }
    exact_bytes += segment_bytes(literal_segment(deltas), 0);
  }
  check_equal(failed, 0u, "swinging door within its deviation");
  check(ramp_lines == ramp_signals && lines > 0, "every ramp signal gets a linear segment");
  check(door_bytes < exact_bytes, "swinging door shorter than literal groups");
  std::printf("swinging door: %llu linear segments, %llu bytes against %llu as literal groups\n",
              static_cast<unsigned long long>(lines), static_cast<unsigned long long>(door_bytes),
              static_cast<unsigned long long>(exact_bytes));
}

// generated archives: unchanged without the option, the corpus share with it
void test_linear_archives() {
  // image crcs of archives from before linear segments existed
  struct Golden {
    uint64_t seed;
    uint32_t binary32, integer, xor_groups, large, fuzzed, xor_fuzzed;
  };
  const Golden golden[] = {
      {1u, 0xFD13C5A5u, 0xFCDF3139u, 0x0C73ACD1u, 0x02BA2540u, 0xBA3197DEu, 0x9B0FBB98u},
      {2u, 0x5D3039EEu, 0x6B537240u, 0xC4544B58u, 0x880FAC32u, 0x0F5CC6C7u, 0x1E676D29u},
      {3u, 0xFFA087AFu, 0x61D3E37Cu, 0xC0ECAC91u, 0x43B825A7u, 0x3DB2D18Cu, 0x031A72D7u},
  };
  for (const Golden& g : golden) {
    ArchiveSpec binary32;
    binary32.blocks = 64;
    ArchiveSpec integer = binary32;
    integer.value_int = true;
    integer.padding_probability = 0.2;
    integer.long_gap_probability = 0.1;
    ArchiveSpec xor_groups = binary32;
    xor_groups.xor_groups = true;
    xor_groups.special_value_probability = 0.05;
    ArchiveSpec large = integer;
    large.large_block_probability = 0.3;
    large.blocks = 8;
    std::string seed = " seed " + std::to_string(g.seed);
    check_equal(image_crc(make_archive(binary32, g.seed)), g.binary32, "unchanged binary32 archive" + seed);
    check_equal(image_crc(make_archive(integer, g.seed)), g.integer, "unchanged integer archive" + seed);
    check_equal(image_crc(make_archive(xor_groups, g.seed)), g.xor_groups, "unchanged XOR archive" + seed);
    check_equal(image_crc(make_archive(large, g.seed)), g.large, "unchanged large archive" + seed);
    Archive fuzzed = make_archive(integer, g.seed);
    fuzz_archive(fuzzed, 0.4, g.seed & 1, g.seed + 10);
    check_equal(image_crc(fuzzed), g.fuzzed, "unchanged fuzzed integer archive" + seed);
    Archive xor_fuzzed = make_archive(xor_groups, g.seed);
    fuzz_archive(xor_fuzzed, 0.4, true, g.seed + 20);
    check_equal(image_crc(xor_fuzzed), g.xor_fuzzed, "unchanged fuzzed XOR archive" + seed);
    Archive plain = make_archive(integer, g.seed);
    for (bool flag : plain.linear_blocks) check(!flag, "no linear segment without the option" + seed);
  }

  ArchiveSpec floats;
  floats.blocks = 50;
  floats.linear_segments = true;
  Archive float_archive = make_archive(floats, 5);
  check_equal(image_crc(float_archive), image_crc(make_archive(ArchiveSpec{floats.blocks}, 5)),
              "linear option ignored in binary32 archives");
  for (bool flag : float_archive.linear_blocks) check(!flag, "no linear segment in a binary32 archive");

  Archive corpus = make_archive(fuzz_corpus_spec(20000, false), 1);
  size_t holding = 0;
  for (bool flag : corpus.linear_blocks) holding += flag ? 1 : 0;
  std::printf("linear corpus: %zu of %zu integer blocks hold a linear segment\n", holding, corpus.headers.size());
  check(corpus.value_int && 4 * holding >= corpus.headers.size(), "a quarter of the corpus holds linear segments");

  ArchiveSpec spec = fuzz_corpus_spec(1000, false);
  spec.padding_probability = 0.1;
  spec.large_block_probability = 0.01;
  Archive archive = make_archive(spec, 2);
  Expected clean = run_archive(archive, match_all_job(archive));
  check_statuses(clean, std::vector<uint8_t>(spec.blocks, kStatusOk), "linear archive statuses");
  bool same = true;
  uint64_t samples = 0;
  uint64_t linear_samples = 0;
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    const Header& h = archive.headers[k];
    check_equal(holds_linear(archive.segments[k]), static_cast<bool>(archive.linear_blocks[k]), "linear block flag");
    std::vector<DecodedSample> want = expand_segments(archive.segments[k], h.base_time, h.quality_low);
    BlockInfo info = {h.base_time, h.sample_count, h.min_value, h.max_value, h.quality_low, h.quality_high,
                      true, false, 0};
    DecodeResult got = decode_block(archive.payloads[k].data(), h.payload_length, info, kNoBadOffset, true);
    same = same && got.samples.size() == want.size();
    for (size_t i = 0; same && i < want.size(); ++i) {
      same = got.samples[i].value == want[i].value && got.samples[i].time == want[i].time;
    }
    for (const DecodedElement& element : got.elements) {
      if (element.kind == DecodedElement::Linear) linear_samples += element.count;
    }
    samples += got.samples.size();
  }
  check(same, "linear archive decode matches segments");
  check_equal<uint64_t>(clean.aggregates.count, samples, "linear archive every sample matches");
  std::printf("linear archive: %llu of %llu samples in linear segments\n",
              static_cast<unsigned long long>(linear_samples), static_cast<unsigned long long>(samples));
}

// the linear faults against the reference, and their rules
void test_linear_fuzz() {
  ArchiveSpec spec = fuzz_corpus_spec(1000, false);
  for (int recompute = 0; recompute < 2; ++recompute) {
    Archive fuzzed = make_archive(spec, 3);
    std::vector<FuzzCase> cases = fuzz_archive(fuzzed, 0.5, recompute != 0, 5);
    Expected result = run_archive(fuzzed, match_all_job(fuzzed));
    std::map<std::string, std::map<uint8_t, unsigned>> kinds;
    unsigned flagged = 0;
    unsigned linear_cases = 0;
    unsigned agreed = 0;
    unsigned broken = 0;
    for (const FuzzCase& fuzz : cases) {
      uint8_t status = result.status[fuzz.block];
      uint32_t offset = result.offset[fuzz.block];
      flagged += status_flags(status) ? 1 : 0;
      ++kinds[fuzz.kind][status];
      if (fuzz.kind.compare(0, 7, "linear_") != 0) continue;
      ++linear_cases;
      check(fuzzed.linear_blocks[fuzz.block], "linear fault in a block with a linear segment");
      bool agree = fuzz.status == status && fuzz.offset == offset;
      agreed += agree ? 1 : 0;
      if (!recompute) continue;
      if (!agree) {
        std::printf("FAIL %s %s: predicted %s at %u, reference %s at %u\n", fuzz.kind.c_str(), fuzz.detail.c_str(),
                    status_name(fuzz.status), fuzz.offset, status_name(status), offset);
      }

      // rules that follow from the specification alone
      unsigned segment = 0;
      unsigned tag = 0;
      long long from = 0;
      long long to = 0;
      bool ruled = true;
      if (fuzz.kind == "linear_range") {
        ruled = status == kStatusValueRange && std::sscanf(fuzz.detail.c_str(), "segment %u at byte %u", &segment, &tag) == 2 &&
                offset == tag;
      } else if (fuzz.kind == "linear_count" &&
                 std::sscanf(fuzz.detail.c_str(), "segment %u at byte %u count %lld to %lld", &segment, &tag, &from,
                             &to) == 4) {
        // samples ahead of the segment decide whether a larger count overflows at once
        const std::vector<Segment>& before = fuzzed.segments[fuzz.block];
        std::vector<Segment> prefix(before.begin(), before.begin() + std::min<size_t>(segment, before.size()));
        uint64_t ahead = expand_segments(prefix, 0, 0).size();
        uint64_t header = fuzzed.headers[fuzz.block].sample_count;
        if (to == 0) {
          ruled = status == kStatusZeroCount && offset == tag;
        } else if (to > from && ahead + static_cast<uint64_t>(to) > header) {
          ruled = status == kStatusCountOverflow && offset == tag;
        } else {
          ruled = status_flags(status) && offset >= tag;
        }
      } else if (fuzz.kind == "linear_tag" &&
                 std::sscanf(fuzz.detail.c_str(), "segment %u at byte %u tag to 0x%llx", &segment, &tag, &to) == 3) {
        if (to != kTagRun && to != kTagLiteral) ruled = status == kStatusUnknownSegment && offset == tag;
      }
      if (!ruled) {
        ++broken;
        std::printf("FAIL %s %s: reference %s at %u\n", fuzz.kind.c_str(), fuzz.detail.c_str(), status_name(status),
                    offset);
      }
    }
    std::printf("linear fuzz %s crcs: %u of %zu faults flagged, %u linear faults", recompute ? "recomputed" : "stale",
                flagged, cases.size(), linear_cases);
    if (recompute) std::printf(", %u predictions agree", agreed);
    std::printf("\n");
    if (!recompute) check_equal<size_t>(flagged, cases.size(), "stale crcs flag every linear fault");
    if (recompute) {
      check_equal(agreed, linear_cases, "linear fault predictions agree with the reference");
      check_equal(broken, 0u, "linear faults give their specified codes");
      for (const char* kind : {"linear_slope", "linear_count", "linear_tag", "linear_range"}) {
        check(kinds.count(kind) != 0, std::string("fault kind ") + kind);
      }
      check(kinds["linear_count"][kStatusZeroCount] > 0, "linear_count gives ZERO_COUNT");
      check(kinds["linear_count"][kStatusCountOverflow] > 0, "linear_count gives COUNT_OVERFLOW");
      check(kinds["linear_tag"][kStatusUnknownSegment] > 0, "linear_tag gives UNKNOWN_SEGMENT");
      for (const auto& kind : kinds) {
        std::printf("  %s:", kind.first.c_str());
        for (const auto& status : kind.second) std::printf(" %s %u", status_name(status.first), status.second);
        std::printf("\n");
      }
    }
  }
}

// cases from the design review of linear segments
void test_linear_review_cases() {
  Archive falling = hand_archive(true, {{2000, {run_segment(110, 1), linear_segment(-10, 10), end_segment()}}});
  Job job = match_all_job(falling);
  job.term_count = 1;
  job.terms[0] = value_term(40, 80);
  job.products[0].use_mask = 1;
  Expected expected = run_archive(falling, job);
  check_intervals(expected, {{2003, 2008, 0, 0, 5}}, "falling segment across two edges");
  check_equal<uint64_t>(expected.aggregates.count, 5, "falling segment count");
  check_equal<int64_t>(expected.aggregates.sum, 300, "falling segment sum");
  check_equal<uint32_t>(expected.aggregates.first_value, 80, "falling segment first value");
  check_equal<uint32_t>(expected.aggregates.last_value, 40, "falling segment last value");

  Archive rising = hand_archive(true, {{3000, {linear_segment(1, 8), end_segment()}}});
  job = match_all_job(rising);
  job.term_count = 1;
  job.terms[0] = value_term(3, 100);
  job.products[0].use_mask = 1;
  expected = run_archive(rising, job);
  check_intervals(expected, {{3002, 3008, 0, 0, 6}}, "second piece of a word");
  check_equal<uint64_t>(expected.aggregates.count, 6, "second piece count");
  check_equal<int64_t>(expected.aggregates.sum, 33, "second piece sum");
  check_equal<uint64_t>(expected.aggregates.last_time, 3007, "second piece last time");

  Archive pair = hand_archive(true, {{0, {linear_segment(1, 8), end_segment()}}});
  job = match_all_job(pair);
  job.term_count = 2;
  job.terms[0] = value_term(1, 4);
  job.terms[1] = value_term(5, 8);
  job.product_count = 2;
  job.products[0].use_mask = 1;
  job.products[1].use_mask = 2;
  job.bucket_count = 3;
  job.bucket_origin = 0;
  job.bucket_width = 4;
  expected = run_archive(pair, job);
  check_intervals(expected, {{0, 8, 0, 0, 8}}, "bucket edge between pieces");
  check_bucket(expected, 0, 4, 4, 1, 4, "bucket edge between pieces");
  check_bucket(expected, 1, 4, 4, 5, 8, "bucket edge between pieces");
  check_empty_buckets(expected, 2, 3, "bucket edge between pieces");
  check_equal<int64_t>(expected.aggregates.sum, 36, "bucket edge between pieces sum");

  Archive bands = hand_archive(true, {{500, {run_segment(550, 1), linear_segment(300, 2), end_segment()}}});
  job = match_all_job(bands);
  job.term_count = 2;
  job.terms[0] = value_term(900, 1000);
  job.terms[1] = value_term(1100, 1200);
  job.product_count = 2;
  job.products[0].use_mask = 1;
  job.products[1].use_mask = 2;
  expected = run_archive(bands, job);
  check_intervals(expected, {{502, 503, 0, 0, 1}}, "three edges between two samples");
  check_equal<uint64_t>(expected.aggregates.count, 1, "three edges count");
  check_equal<uint32_t>(expected.aggregates.min_value, 1150, "three edges minimum");
  check_equal<int64_t>(expected.aggregates.sum, 1150, "three edges sum");
}

// as-of join
constexpr uint64_t kJoinDescriptor = 0x940000;
constexpr uint64_t kJoinArea = 0x930000;
constexpr uint64_t kBStatus = 0x920000;
constexpr uint64_t kNoLimit = ~0ull;

Archive b_archive(bool value_int, const std::vector<HandBlock>& blocks) {
  return hand_archive(value_int, blocks, 0x200000, 0x4242);
}

JoinDescriptor b_descriptor(const Archive& b, uint64_t limit, uint32_t value_low, uint32_t value_high) {
  JoinDescriptor d;
  d.value_int = b.value_int;
  d.tag = b.tag;
  d.window_base = b.window_base;
  d.window_size = b.window_size;
  d.directory_addr = b.directory_addr;
  d.block_count = static_cast<uint32_t>(b.headers.size());
  d.status_addr = kBStatus;
  d.join_base = kJoinArea;
  d.join_size = 16 * 256;
  d.asof_limit = limit;
  d.term_count = 1;
  d.terms[0] = value_term(value_low, value_high);
  d.products[0].use_mask = 1;
  return d;
}

Expected run_join(const Archive& a, const Archive& b, Job job, const JoinDescriptor& d,
                  const Faults& faults = Faults(), Memory* image = nullptr, const RegConfig& regs = default_regs()) {
  Memory own;
  Memory& mem = image ? *image : own;
  a.store(mem);
  b.store(mem);
  uint8_t bytes[kDescriptorBytes];
  write_join_descriptor(bytes, d);
  mem.write(kJoinDescriptor, kDescriptorBytes, bytes);
  job.join = true;
  job.join_addr = kJoinDescriptor;
  return run_reference(mem, job, regs, faults);
}

void check_windows(const Expected& got, const std::vector<Window>& want, const std::string& what) {
  check_equal<size_t>(got.windows.size(), want.size(), what + " window count");
  check_equal<uint32_t>(got.windows_written, static_cast<uint32_t>(want.size()), what + " windows written");
  for (size_t i = 0; i < want.size() && i < got.windows.size(); ++i) {
    bool same = got.windows[i] == want[i];
    if (!same) {
      std::printf("  window %zu: got [%llu, %llu)\n", i, static_cast<unsigned long long>(got.windows[i].start),
                  static_cast<unsigned long long>(got.windows[i].end));
    }
    check(same, what + " window " + std::to_string(i));
  }
}

void check_b_statuses(const Expected& got, const std::vector<uint8_t>& want, const std::string& what) {
  check_equal<size_t>(got.b_status.size(), want.size(), what + " B status count");
  for (size_t k = 0; k < want.size() && k < got.b_status.size(); ++k) {
    check_equal<unsigned>(got.b_status[k], want[k], what + " B block " + std::to_string(k));
  }
}

void check_matches(const Expected& got, uint64_t count, int64_t sum, const std::string& what) {
  check_equal<uint64_t>(got.aggregates.count, count, what + " matching samples");
  check_equal<int64_t>(got.aggregates.sum, sum, what + " sum");
}

void test_join_descriptor() {
  Archive a = hand_archive(true, {{1000, {run_segment(1, 10), end_segment()}}});
  Archive b = b_archive(true, {{1000, {run_segment(1, 10), end_segment()}}});
  Job job = match_all_job(a);
  JoinDescriptor good = b_descriptor(b, kNoLimit, 1, 1);
  Expected fine = run_join(a, b, job, good);
  check_equal<unsigned>(fine.completion_code, kJobOk, "join descriptor: valid pair runs");
  check(fine.join && fine.b_status.size() == 1, "join descriptor: B status expected");

  uint8_t bytes[kDescriptorBytes];
  write_join_descriptor(bytes, good);
  JoinDescriptor back = read_join_descriptor(bytes);
  uint8_t again[kDescriptorBytes];
  write_join_descriptor(again, back);
  check(std::memcmp(bytes, again, kDescriptorBytes) == 0, "B descriptor round trip");
  check_equal<uint64_t>(load_u64(bytes + 0x40), kNoLimit, "B descriptor limit at 0x40");
  check_equal<uint64_t>(load_u64(bytes + 0x28), kJoinArea, "B descriptor join base at 0x28");

  Job joined = job;
  joined.join = true;
  joined.join_addr = kJoinDescriptor;
  uint8_t job_bytes[kDescriptorBytes];
  write_descriptor(job_bytes, joined);
  check_equal<unsigned>(job_bytes[0x02], 0x09, "join flag in bit 3");
  check_equal<uint64_t>(load_u64(job_bytes + 0x48), kJoinDescriptor, "B descriptor address at 0x48");
  Job read_back = read_descriptor(job_bytes);
  check(read_back.join && read_back.reserved_flags == 0 && read_back.join_addr == kJoinDescriptor,
        "job descriptor with the join flag read back");

  struct Broken {
    const char* name;
    void (*edit)(JoinDescriptor&);
  };
  const Broken broken[] = {
      {"bytes 0x00-0x01", [](JoinDescriptor& d) { d.zero0 = 0x100; }},
      {"bytes 0x24-0x25", [](JoinDescriptor& d) { d.zero24 = 1; }},
      {"bytes 0x48-0x4f", [](JoinDescriptor& d) { d.zero48 = 1ull << 63; }},
      {"flag bit 2", [](JoinDescriptor& d) { d.reserved_flags = 1; }},
      {"flag bit 7", [](JoinDescriptor& d) { d.reserved_flags = 0x20; }},
      {"version", [](JoinDescriptor& d) { d.version = 0; }},
      {"block count 0", [](JoinDescriptor& d) { d.block_count = 0; }},
      {"block count 65537", [](JoinDescriptor& d) { d.block_count = 65537; }},
      {"term count 9", [](JoinDescriptor& d) { d.term_count = 9; }},
      {"product count 0", [](JoinDescriptor& d) { d.product_count = 0; }},
      {"product count 9", [](JoinDescriptor& d) { d.product_count = 9; }},
      {"term kind 3", [](JoinDescriptor& d) { d.terms[0].kind = 3; }},
      {"quality bound 256", [](JoinDescriptor& d) { d.terms[0] = {kTermQuality, 0, 256}; }},
      {"term past the count", [](JoinDescriptor& d) { d.products[0].use_mask = 2; }},
      {"negate past the count", [](JoinDescriptor& d) { d.products[0].negate_mask = 0x80; }},
      {"window base", [](JoinDescriptor& d) { d.window_base += 16; }},
      {"window size 0", [](JoinDescriptor& d) { d.window_size = 0; }},
      {"window past 2^64", [](JoinDescriptor& d) { d.window_size = ~0ull; }},
      {"directory alignment", [](JoinDescriptor& d) { d.directory_addr += 32; }},
      {"directory past the window", [](JoinDescriptor& d) { d.window_size = 32; }},
      {"join base alignment", [](JoinDescriptor& d) { d.join_base += 16; }},
      {"join size 0", [](JoinDescriptor& d) { d.join_size = 0; }},
      {"join size 24", [](JoinDescriptor& d) { d.join_size = 24; }},
      {"join area past 2^64", [](JoinDescriptor& d) { d.join_base = 0xFFFFFFFFFFFFFFE0ull; d.join_size = 48; }},
  };
  for (const Broken& rule : broken) {
    JoinDescriptor d = good;
    rule.edit(d);
    check(!join_descriptor_valid(d), std::string("B descriptor invalid: ") + rule.name);
    Expected result = run_join(a, b, job, d);
    check(result.completion_code == kJobDescriptorError && result.status.empty() && result.b_status.empty() &&
              result.windows_written == 0 && result.join,
          std::string("B descriptor error: ") + rule.name);
  }

  JoinDescriptor edge = good;
  edge.join_base = 0xFFFFFFFFFFFFFFE0ull;
  edge.join_size = 32;
  check(join_descriptor_valid(edge), "join area ending at 2^64");
  edge = good;
  edge.join_size = 16;
  check(join_descriptor_valid(edge), "join area of one window");

  // the second descriptor's address, and a read error on it
  for (uint64_t address : {uint64_t(0), kJoinDescriptor + 128}) {
    Job bad = job;
    bad.join = true;
    bad.join_addr = address;
    check(!descriptor_valid(bad), "B descriptor address rule");
    Memory mem;
    check_equal<unsigned>(run_reference(mem, bad, default_regs(), Faults()).completion_code, kJobDescriptorError,
                          "B descriptor address completion");
  }
  Faults unreadable;
  unreadable.bad_beats.insert(kJoinDescriptor + 0xE0);
  Expected read_error = run_join(a, b, job, good, unreadable);
  check(read_error.completion_code == kJobReadError && read_error.status.empty() && read_error.b_status.empty(),
        "B descriptor read error");
  RegConfig small = default_regs();
  small.result_size = kMinResultRecords - 1;
  Expected config = run_join(a, b, job, good, Faults(), nullptr, small);
  check(config.completion_code == kJobConfigError && config.b_status.empty(), "join job below 32,769 records");
  JoinDescriptor broken_b = good;
  broken_b.version = 2;
  check_equal<unsigned>(run_join(a, b, job, broken_b, Faults(), nullptr, small).completion_code,
                        kJobDescriptorError, "B descriptor checked before the ring size");
}

void test_join_review_cases() {
  // J-1: windows [0, 10) and [12, 20); A samples at 8 and 12 join across the gap
  Archive b = b_archive(true, {{0, {run_segment(1, 10), run_segment(-1, 2), run_segment(1, 8), run_segment(-1, 1),
                                     end_segment()}}});
  Archive a = hand_archive(true, {{8, {step_segment(4), literal_segment({5, 1}), end_segment()}}});
  Expected pair = run_join(a, b, match_all_job(a), b_descriptor(b, kNoLimit, 1, 1));
  check_windows(pair, {{0, 10}, {12, 20}}, "J-1 pair");
  check_statuses(pair, {kStatusOk}, "J-1 pair");
  check_intervals(pair, {{8, 16, 0, 0, 2}}, "J-1 pair");
  check_matches(pair, 2, 11, "J-1 pair");
  check_equal<uint64_t>(pair.aggregates.time_in_range, 8, "J-1 pair time in range");

  // a run at 0, 10 and 20 against [3, 7): no timestamp inside, though the first sample's step covers it
  Archive b_short = b_archive(true, {{0, {run_segment(0, 3), run_segment(1, 4), run_segment(-1, 1), end_segment()}}});
  Archive a_run = hand_archive(true, {{0, {step_segment(10), run_segment(4, 3), end_segment()}}});
  Expected run = run_join(a_run, b_short, match_all_job(a_run), b_descriptor(b_short, 0, 1, 1));
  check_windows(run, {{3, 7}}, "J-1 run");
  check_statuses(run, {kStatusOk}, "J-1 run");
  check_intervals(run, {}, "J-1 run");
  check(!run.aggregates.any_match, "J-1 run has no match");

  // J-2: B block 0's last sample at 995 with step 10 matches, block 1's trusted base is 1000
  Archive b_next = b_archive(true, {{975, {step_segment(10), run_segment(1, 3), end_segment()}},
                                    {1000, {run_segment(0, 5), end_segment()}}});
  Archive a_edge = hand_archive(true, {{990, {step_segment(5), run_segment(7, 4), end_segment()}}});
  for (uint64_t limit : {uint64_t(0), uint64_t(3), uint64_t(100), kNoLimit}) {
    std::string what = "J-2 limit " + std::to_string(limit);
    Expected edge = run_join(a_edge, b_next, match_all_job(a_edge), b_descriptor(b_next, limit, 1, 1));
    check_b_statuses(edge, {kStatusOk, kStatusPruned}, what);
    check_windows(edge, {{975, 1000}}, what);
    check_intervals(edge, {{990, 1000, 0, 0, 2}}, what);
  }

  // J-6: the specification's linear example, and the first part of the same segment
  Archive line = hand_archive(true, {{100, {linear_segment(10, 5), end_segment()}}});
  Job value = match_all_job(line);
  value.term_count = 1;
  value.terms[0] = value_term(0, 100);
  value.products[0].use_mask = 1;
  Archive b_late = b_archive(true, {{102, {run_segment(1, 98), end_segment()}}});
  Expected second = run_join(line, b_late, value, b_descriptor(b_late, 0, 1, 1));
  check_windows(second, {{102, 200}}, "J-6 second part");
  check_intervals(second, {{102, 105, 0, 0, 3}}, "J-6 second part");
  check_matches(second, 3, 120, "J-6 second part");
  check_equal<uint32_t>(second.aggregates.min_value, 30, "J-6 second part minimum");
  check_equal<uint32_t>(second.aggregates.max_value, 50, "J-6 second part maximum");
  check_equal<uint32_t>(second.aggregates.first_value, 30, "J-6 second part first value");
  check_equal<uint64_t>(second.aggregates.first_time, 102, "J-6 second part first time");
  check_equal<uint64_t>(second.aggregates.last_time, 104, "J-6 second part last time");
  Archive b_early = b_archive(true, {{100, {run_segment(1, 2), end_segment()}}});
  Expected first = run_join(line, b_early, value, b_descriptor(b_early, 0, 1, 1));
  check_windows(first, {{100, 102}}, "J-6 first part");
  check_intervals(first, {{100, 102, 0, 0, 2}}, "J-6 first part");
  check_matches(first, 2, 30, "J-6 first part");
  check_equal<uint32_t>(first.aggregates.max_value, 20, "J-6 first part maximum");
  check_equal<uint32_t>(first.aggregates.last_value, 20, "J-6 first part last value");
}

void test_join_limits() {
  // one B block of two matching samples at 1000 and 1010, step 10; A every 25 ns from 1000
  Archive b = b_archive(true, {{1000, {step_segment(10), run_segment(1, 2), end_segment()}}});
  Archive a = hand_archive(true, {{1000, {step_segment(25), run_segment(3, 20), end_segment()}}});
  Job job = match_all_job(a);
  const std::pair<uint64_t, uint64_t> last_block[] = {{0, 1}, {1, 1}, {100, 5}, {kNoLimit, 20}};
  for (const auto& limit : last_block) {
    std::string what = "limit " + std::to_string(limit.first) + " on the last block";
    Expected result = run_join(a, b, job, b_descriptor(b, limit.first, 1, 1));
    uint64_t end = limit.first == kNoLimit ? kTimeMax : 1020 + limit.first;
    check_windows(result, {{1000, end}}, what);
    check_equal<uint64_t>(result.aggregates.count, limit.second, what + " matches");
  }

  // a trusted next base at 1050 whose block fails B's predicate
  Archive b_next = b_archive(true, {{1000, {step_segment(10), run_segment(1, 2), end_segment()}},
                                    {1050, {run_segment(2, 4), end_segment()}}});
  const std::pair<uint64_t, uint64_t> trusted[] = {{0, 1020}, {10, 1030}, {29, 1049}, {30, 1050}, {kNoLimit, 1050}};
  for (const auto& limit : trusted) {
    std::string what = "limit " + std::to_string(limit.first) + " before a trusted base";
    Expected result = run_join(a, b_next, job, b_descriptor(b_next, limit.first, 1, 1));
    check_windows(result, {{1000, limit.second}}, what);
    check_equal<uint64_t>(result.aggregates.count, (limit.second - 1000 + 24) / 25, what + " matches");
  }

  // a base that is not trusted: the hold ends at the sample's own end whatever the limit
  for (uint64_t limit : {uint64_t(0), uint64_t(500), kNoLimit}) {
    Memory mem;
    JoinDescriptor d = b_descriptor(b_next, limit, 1, 1);
    Faults faults;
    faults.bad_beats.insert(b_next.directory_addr + 64);
    Expected result = run_join(a, b_next, job, d, faults, &mem);
    std::string what = "limit " + std::to_string(limit) + " before an unreadable header";
    check_b_statuses(result, {kStatusOk, kStatusDirReadError}, what);
    check_windows(result, {{1000, 1020}}, what);
    check_equal<uint64_t>(result.aggregates.count, 1, what + " matches");
    check(result.qlog.size() == 1 && result.qlog[0].tag_b && result.qlog[0].block_index == 1,
          what + " quarantine entry of tag B");
    check_equal<uint32_t>(result.b_blocks_flagged, 1, what + " B blocks flagged");
    check_equal<uint32_t>(result.blocks_flagged, 0, what + " A blocks flagged");
  }

  // the hold saturates at 2^64 - 1
  Archive b_top = b_archive(true, {{kTimeMax - 100, {run_segment(1, 10), end_segment()}}});
  Archive a_top = hand_archive(true, {{kTimeMax - 100, {step_segment(20), run_segment(1, 5), end_segment()}}});
  Expected top = run_join(a_top, b_top, match_all_job(a_top), b_descriptor(b_top, 1000, 1, 1));
  check_windows(top, {{kTimeMax - 100, kTimeMax}}, "saturated hold");
  check_equal<uint64_t>(top.aggregates.count, 5, "saturated hold matches");
}

void test_join_neighbours() {
  // B blocks 0 and 2 match throughout; block 1 is pruned, flagged by its crc, or has a bad magic
  std::vector<HandBlock> blocks = {{1000, {step_segment(10), run_segment(1, 10), end_segment()}},
                                   {1200, {step_segment(10), run_segment(5, 10), end_segment()}},
                                   {1300, {step_segment(10), run_segment(1, 10), end_segment()}}};
  Archive a = hand_archive(true, {{1000, {step_segment(50), run_segment(9, 12), end_segment()}}});
  Job job = match_all_job(a);

  Archive pruned = b_archive(true, blocks);
  Expected p = run_join(a, pruned, job, b_descriptor(pruned, kNoLimit, 1, 1));
  check_b_statuses(p, {kStatusOk, kStatusPruned, kStatusOk}, "pruned B neighbour");
  check_windows(p, {{1000, 1200}, {1300, kTimeMax}}, "pruned B neighbour");
  check_equal<uint64_t>(p.aggregates.count, 10, "pruned B neighbour matches");
  check_intervals(p, {{1000, 1200, 0, 0, 4}, {1300, 1600, 0, 0, 6}}, "pruned B neighbour");
  check_equal<uint64_t>(p.b_payload_bytes, 64, "pruned B neighbour B payload bytes");

  // the flagged block matches everywhere, yet leaves B absent inside its span
  blocks[1].segments = {step_segment(10), run_segment(1, 10), end_segment()};
  Archive flagged = b_archive(true, blocks);
  flagged.headers[1].block_crc ^= 0x10000;
  uint8_t entry[kHeaderBytes];
  write_header(entry, flagged.headers[1]);
  flagged.headers[1].header_crc = header_crc(entry);
  Expected f = run_join(a, flagged, job, b_descriptor(flagged, kNoLimit, 1, 1));
  check_b_statuses(f, {kStatusOk, kStatusCrcMismatch, kStatusOk}, "flagged B neighbour");
  check_windows(f, {{1000, 1200}, {1300, kTimeMax}}, "flagged B neighbour");
  check_equal<uint64_t>(f.aggregates.count, 10, "flagged B neighbour matches");
  check(f.qlog.size() == 1 && f.qlog[0].tag_b && f.qlog[0].status == kStatusCrcMismatch, "flagged B quarantine");

  // a bad magic leaves block 0's base untrusted, so its hold ends at its own end
  Memory mem;
  Archive magic = b_archive(true, blocks);
  Job a_job = job;
  a_job.join = true;
  a_job.join_addr = kJoinDescriptor;
  a.store(mem);
  magic.store(mem);
  mem.write_u32(magic.directory_addr + 64, 0);
  uint8_t bytes[kDescriptorBytes];
  write_join_descriptor(bytes, b_descriptor(magic, kNoLimit, 1, 1));
  mem.write(kJoinDescriptor, kDescriptorBytes, bytes);
  Expected m = run_reference(mem, a_job, default_regs(), Faults());
  check_b_statuses(m, {kStatusOk, kStatusBadMagic, kStatusOk}, "bad magic B neighbour");
  check_windows(m, {{1000, 1100}, {1300, kTimeMax}}, "bad magic B neighbour");
  check_equal<uint64_t>(m.aggregates.count, 8, "bad magic B neighbour matches");

  // B blocks that meet join their windows, and a pruned A candidate holds no window
  Archive touching = b_archive(true, {{1000, {step_segment(10), run_segment(1, 10), end_segment()}},
                                      {1100, {step_segment(10), run_segment(1, 5), run_segment(-1, 5), end_segment()}}});
  Archive a_two = hand_archive(true, {{1000, {step_segment(50), run_segment(9, 6), end_segment()}},
                                      {1400, {step_segment(50), run_segment(9, 4), end_segment()}}});
  Expected t = run_join(a_two, touching, match_all_job(a_two), b_descriptor(touching, 0, 1, 1));
  check_windows(t, {{1000, 1150}}, "touching B blocks");
  check_statuses(t, {kStatusOk, kStatusPruned}, "A block without a window");
  check_intervals(t, {{1000, 1150, 0, 0, 3}}, "touching B blocks");
}

void test_join_step_back() {
  // block 1 steps back to 900 and is flagged ORDER; block 2 at 950 passes against it, so its
  // windows start before the end of block 0's window and are clipped or dropped
  Archive b = b_archive(true, {{1000, {step_segment(10), run_segment(1, 5), run_segment(-1, 5), end_segment()}},
                               {900, {run_segment(1, 1), end_segment()}},
                               {950, {step_segment(10), run_segment(1, 3), run_segment(-1, 1), run_segment(1, 10),
                                      end_segment()}}});
  Archive a = hand_archive(true, {{940, {step_segment(10), run_segment(2, 17), end_segment()}}});
  Expected back = run_join(a, b, match_all_job(a), b_descriptor(b, 0, 1, 1));
  check_b_statuses(back, {kStatusOk, kStatusOrder, kStatusOk}, "step back");
  check_windows(back, {{1000, 1050}, {1050, 1090}}, "step back");
  // 950 to 990 have a matching latest sample in block 2, but the clip leaves them outside
  check_intervals(back, {{1000, 1090, 0, 0, 9}}, "step back");
  check_equal<uint64_t>(back.aggregates.first_time, 1000, "step back first time");

  check(clip_windows({{10, 20}, {15, 30}, {5, 12}, {30, 31}}) == std::vector<Window>({{10, 20}, {20, 30}, {30, 31}}),
        "clip rule");
}

void test_join_phases() {
  // six windows in three beats; A block 0 spans windows 0 and 1, block 1 the others
  std::vector<Segment> pulses = {step_segment(10)};
  for (int i = 0; i < 6; ++i) {
    pulses.push_back(run_segment(1, 2));
    pulses.push_back(run_segment(-1, 2));
  }
  pulses.push_back(end_segment());
  Archive b = b_archive(true, {{1000, pulses}});
  Archive a = hand_archive(true, {{1000, {step_segment(10), run_segment(1, 8), end_segment()}},
                                  {1080, {step_segment(10), run_segment(1, 16), end_segment()}}});
  Job job = match_all_job(a);
  JoinDescriptor d = b_descriptor(b, 0, 1, 1);
  Expected plain = run_join(a, b, job, d);
  check_windows(plain, {{1000, 1020}, {1040, 1060}, {1080, 1100}, {1120, 1140}, {1160, 1180}, {1200, 1220}},
                "phases");
  check_intervals(plain, {{1000, 1020, 0, 0, 2}, {1040, 1060, 0, 0, 2}, {1080, 1100, 1, 1, 2}, {1120, 1140, 1, 1, 2},
                          {1160, 1180, 1, 1, 2}, {1200, 1220, 1, 1, 2}},
                  "phases");
  check_equal<uint64_t>(plain.payload_bytes, plain.a_payload_bytes + plain.b_payload_bytes, "phases payload bytes");
  check_equal<uint64_t>(plain.directory_bytes, 64 * 3, "phases directory bytes");

  // a bad third beat: block 0 is settled by window 2, which starts at its bound, and block 1, which
  // has no next bound, by window 2 as its first; block 1 then uses windows 4 and 5 in the bad beat
  Faults walk;
  walk.bad_beats.insert(kJoinArea + 64);
  Expected settled = run_join(a, b, job, d, walk);
  check_equal<unsigned>(settled.completion_code, kJobOk, "list read error after the last first window code");
  check_statuses(settled, {kStatusOk, kStatusJoinWindows}, "list read error after the last first window");
  check_equal<uint64_t>(settled.aggregates.count, 4, "list read error after the last first window matches");
  // a bad second beat leaves block 0 unsettled, since window 2 is bad
  Faults early;
  early.bad_beats.insert(kJoinArea + 32);
  Expected first = run_join(a, b, job, d, early);
  check_equal<unsigned>(first.completion_code, kJobWindowReadError, "list read error at the second beat");
  check_statuses(first, {kStatusAborted, kStatusAborted}, "list read error at the second beat");
  check(first.aggregates_written && !first.aggregates.any_match, "list read error at the second beat aggregates");
  // a bad beat past the list is never met
  Faults past;
  past.bad_beats.insert(kJoinArea + 96);
  check_equal<unsigned>(run_join(a, b, job, d, past).completion_code, kJobOk, "bad beat past the list");

  // a lane's own read of its windows
  Faults lane;
  lane.reread_bad_beats.insert(kJoinArea + 32);
  Expected windows = run_join(a, b, job, d, lane);
  check_equal<unsigned>(windows.completion_code, kJobOk, "lane window read error code");
  check_statuses(windows, {kStatusOk, kStatusJoinWindows}, "lane window read error");
  check(windows.qlog.size() == 1 && windows.qlog[0].status == kStatusJoinWindows && windows.qlog[0].offset == 0 &&
            !windows.qlog[0].tag_b,
        "lane window read error quarantine");
  check_equal<uint64_t>(windows.payload_bytes, plain.payload_bytes, "JOIN_WINDOWS block still fetched");

  // a host write into the join area between the phases, seen by the lane's read
  Memory image;
  run_join(a, b, job, d, Faults(), &image);
  Memory changed = image;
  for (size_t i = 0; i < plain.windows.size(); ++i) {
    changed.write_u64(kJoinArea + 16 * i, plain.windows[i].start);
    changed.write_u64(kJoinArea + 16 * i + 8, plain.windows[i].end);
  }
  Faults edited;
  edited.reread_memory = &changed;
  check_statuses(run_join(a, b, job, d, edited, &image), {kStatusOk, kStatusOk}, "list read back unchanged");
  changed.write_u64(kJoinArea + 16 * 4, 1130);
  check_statuses(run_join(a, b, job, d, edited, &image), {kStatusOk, kStatusJoinWindows}, "window out of order");
  changed.write_u64(kJoinArea + 16 * 4, 1180);
  check_statuses(run_join(a, b, job, d, edited, &image), {kStatusOk, kStatusJoinWindows}, "empty window");

  // six windows in an area of five: the B phase ends with JOIN_OVERFLOW
  JoinDescriptor tight = d;
  tight.join_size = 80;
  Expected overflow = run_join(a, b, job, tight);
  check_equal<unsigned>(overflow.completion_code, kJobJoinOverflow, "overflow code");
  check_windows(overflow, {{1000, 1020}, {1040, 1060}, {1080, 1100}, {1120, 1140}, {1160, 1180}}, "overflow");
  check_statuses(overflow, {kStatusAborted, kStatusAborted}, "overflow");
  check(overflow.aggregates_written && !overflow.aggregates.any_match && overflow.intervals.empty(),
        "overflow aggregates");
  check_b_statuses(overflow, {kStatusOk}, "overflow");
  tight.join_size = 96;
  check_equal<unsigned>(run_join(a, b, job, tight).completion_code, kJobOk, "an area of exactly six windows");

  // a seventh window that stays open to the end of the B phase; in an area of five the overflow is
  // final at block 1's commit, since block 1's record writes block 0's last window, and in an area
  // of six only at the end
  Archive b_open = b_archive(true, {{1000, pulses}, {1300, {step_segment(10), run_segment(1, 5), end_segment()}}});
  JoinDescriptor five = b_descriptor(b_open, 0, 1, 1);
  five.join_size = 80;
  Expected at_commit = run_join(a, b_open, job, five);
  check_equal<unsigned>(at_commit.completion_code, kJobJoinOverflow, "overflow at a commit");
  check_b_statuses(at_commit, {kStatusOk, kStatusOk}, "overflow at a commit");
  check_equal<uint32_t>(at_commit.windows_written, 5, "overflow at a commit windows");
  check_equal<uint32_t>(at_commit.overflow_block, 1, "overflow at a commit block");
  JoinDescriptor six = five;
  six.join_size = 96;
  Expected at_end = run_join(a, b_open, job, six);
  check_equal<unsigned>(at_end.completion_code, kJobJoinOverflow, "overflow at the end");
  check_b_statuses(at_end, {kStatusOk, kStatusOk}, "overflow at the end");
  check_equal<uint32_t>(at_end.windows_written, 6, "overflow at the end windows");
  check_equal<unsigned>(at_end.overflow_block, 0xFFFFFFFFu, "overflow at the end block");

  // the same block flagged: its window never counts, so an area of six is enough
  Archive b_spec = b_open;
  b_spec.headers[1].block_crc ^= 1;
  uint8_t sealed[kHeaderBytes];
  write_header(sealed, b_spec.headers[1]);
  b_spec.headers[1].header_crc = header_crc(sealed);
  Expected speculative = run_join(a, b_spec, job, six);
  check_equal<unsigned>(speculative.completion_code, kJobOk, "flagged last B block");
  check_b_statuses(speculative, {kStatusOk, kStatusCrcMismatch}, "flagged last B block");
  check_equal<uint32_t>(speculative.windows_written, 6, "flagged last B block windows");

  // a flagged B block under the abort policy ends the job before the A phase
  Archive b_bad = b_archive(true, {{1000, {step_segment(10), run_segment(1, 2), run_segment(-1, 2), end_segment()}},
                                   {1040, {step_segment(10), run_segment(1, 4), end_segment()}}});
  b_bad.headers[1].block_crc ^= 1;
  uint8_t entry[kHeaderBytes];
  write_header(entry, b_bad.headers[1]);
  b_bad.headers[1].header_crc = header_crc(entry);
  Job strict = job;
  strict.abort_on_error = true;
  Expected policy = run_join(a, b_bad, strict, b_descriptor(b_bad, 0, 1, 1));
  check_equal<unsigned>(policy.completion_code, kJobPolicyAborted, "B policy abort code");
  check_b_statuses(policy, {kStatusOk, kStatusCrcMismatch}, "B policy abort");
  check_statuses(policy, {kStatusAborted, kStatusAborted}, "B policy abort");
  check_windows(policy, {{1000, 1020}}, "B policy abort");

  // host aborts in either phase and between them
  Memory mem;
  run_join(a, b, job, d, Faults(), &mem);
  Job joined = job;
  joined.join = true;
  joined.join_addr = kJoinDescriptor;
  Expected between = run_reference_aborted_b(mem, joined, default_regs(), Faults(), 1);
  check_equal<unsigned>(between.completion_code, kJobAborted, "abort between the phases");
  check_b_statuses(between, {kStatusOk}, "abort between the phases");
  check_statuses(between, {kStatusAborted, kStatusAborted}, "abort between the phases");
  check_equal<uint32_t>(between.windows_written, 6, "abort between the phases windows");
  Expected in_b = run_reference_aborted_b(mem, joined, default_regs(), Faults(), 0);
  check_b_statuses(in_b, {kStatusAborted}, "abort in the B phase");
  check_equal<uint32_t>(in_b.windows_written, 0, "abort in the B phase windows");
  Expected in_a = run_reference_aborted(mem, joined, default_regs(), Faults(), 1);
  check_statuses(in_a, {kStatusOk, kStatusAborted}, "abort in the A phase");
  check_equal<uint64_t>(in_a.aggregates.count, 4, "abort in the A phase matches");
}

// a B block's header sealed again after an edit, so only the edited check fails
void reseal(Archive& archive, uint32_t block) {
  uint8_t entry[kHeaderBytes];
  write_header(entry, archive.headers[block]);
  archive.headers[block].header_crc = header_crc(entry);
}

// JR-1 and JR-2 of the join review: a window is written while a later B block streams, and the
// overflow is final when that block gets its status
void test_join_overflow_point() {
  Archive a = hand_archive(true, {{1000, {step_segment(10), run_segment(1, 12), end_segment()}}});
  Job job = match_all_job(a);

  // block 0 holds two intervals, the second open at its last sample; block 1 follows at its hold end
  // with a first sample that fails and a later one that matches
  std::vector<HandBlock> open = {
      {1000, {step_segment(10), run_segment(1, 2), run_segment(-1, 2), run_segment(1, 2), end_segment()}},
      {1060, {step_segment(10), run_segment(0, 2), run_segment(1, 2), end_segment()}}};
  Archive b_open = b_archive(true, open);
  JoinDescriptor one = b_descriptor(b_open, 0, 1, 1);
  one.join_size = 16;
  Expected skip = run_join(a, b_open, job, one);
  check_equal<unsigned>(skip.completion_code, kJobJoinOverflow, "open window overflow code");
  check_b_statuses(skip, {kStatusOk, kStatusOk}, "open window overflow");
  check_windows(skip, {{1000, 1020}}, "open window overflow");
  check_equal<uint32_t>(skip.overflow_block, 1, "open window overflow writing block");
  check_statuses(skip, {kStatusAborted}, "open window overflow");

  // the same with block 1 flagged under the abort policy: the rewind writes the window all the same
  Archive b_flagged = b_open;
  b_flagged.headers[1].block_crc ^= 1;
  reseal(b_flagged, 1);
  Job strict = job;
  strict.abort_on_error = true;
  JoinDescriptor one_flagged = b_descriptor(b_flagged, 0, 1, 1);
  one_flagged.join_size = 16;
  Expected policy = run_join(a, b_flagged, strict, one_flagged);
  check_equal<unsigned>(policy.completion_code, kJobPolicyAborted, "open window before a flagged block code");
  check_b_statuses(policy, {kStatusOk, kStatusCrcMismatch}, "open window before a flagged block");
  check_equal<uint32_t>(policy.windows_written, 1, "open window before a flagged block windows");
  check_equal<uint32_t>(policy.overflow_block, 1, "open window before a flagged block writing block");

  // one interval inside each block: each window is written by the next block's record, so the
  // second window's overflow is final at block 2, and only block 3 is ABORTED
  std::vector<HandBlock> inner;
  for (uint64_t k = 0; k < 4; ++k) {
    inner.push_back({1000 + 30 * k, {step_segment(10), run_segment(0, 1), run_segment(1, 1), run_segment(-1, 1),
                                     end_segment()}});
  }
  Archive b_inner = b_archive(true, inner);
  JoinDescriptor inner_one = b_descriptor(b_inner, 0, 1, 1);
  inner_one.join_size = 16;
  Expected closed = run_join(a, b_inner, job, inner_one);
  check_equal<unsigned>(closed.completion_code, kJobJoinOverflow, "inner windows overflow code");
  check_b_statuses(closed, {kStatusOk, kStatusOk, kStatusOk, kStatusAborted}, "inner windows overflow");
  check_windows(closed, {{1010, 1020}}, "inner windows overflow");
  check_equal<uint32_t>(closed.overflow_block, 2, "inner windows overflow writing block");

  // a block without a record passes the open window on to the next block
  Archive b_quiet = b_archive(true, {{1000, {step_segment(10), run_segment(1, 1), run_segment(-1, 1), run_segment(1, 1),
                                            end_segment()}},
                                     {1030, {step_segment(10), run_segment(0, 2), run_segment(2, 1), end_segment()}},
                                     {1060, {step_segment(10), run_segment(1, 1), end_segment()}},
                                     {1070, {step_segment(10), run_segment(1, 1), end_segment()}}});
  JoinDescriptor quiet_one = b_descriptor(b_quiet, 0, 1, 1);
  quiet_one.join_size = 16;
  Expected quiet = run_join(a, b_quiet, job, quiet_one);
  check_b_statuses(quiet, {kStatusOk, kStatusOk, kStatusOk, kStatusAborted}, "block without a record");
  check_equal<uint32_t>(quiet.overflow_block, 2, "block without a record writing block");
  check_windows(quiet, {{1000, 1010}}, "block without a record");

  // JR-2: the writing block is followed by a candidate that fails the candidate pass and by a block
  // without a record, and both are ABORTED
  std::vector<HandBlock> next_final = inner;
  next_final.push_back({1120, {step_segment(10), run_segment(0, 2), run_segment(2, 1), end_segment()}});
  Archive b_final = b_archive(true, next_final);
  JoinDescriptor final_one = b_descriptor(b_final, 0, 1, 1);
  final_one.join_size = 16;
  Memory image;
  Expected clean = run_join(a, b_final, job, final_one, Faults(), &image);
  check_b_statuses(clean, {kStatusOk, kStatusOk, kStatusOk, kStatusAborted, kStatusAborted}, "next final clean");
  Memory changed = image;
  Archive b_changed = b_final;
  b_changed.headers[3].min_value = b_changed.headers[3].max_value = 5;
  reseal(b_changed, 3);
  uint8_t entry[kHeaderBytes];
  write_header(entry, b_changed.headers[3]);
  changed.write(b_final.directory_addr + 3 * kHeaderBytes, kHeaderBytes, entry);
  Faults edited;
  edited.reread_memory = &changed;
  JoinDescriptor wide = final_one;
  wide.join_size = 16 * 8;
  check_b_statuses(run_join(a, b_final, job, wide, edited, &image),
                   {kStatusOk, kStatusOk, kStatusOk, kStatusHeaderChanged, kStatusOk}, "header changed without overflow");
  Expected next = run_join(a, b_final, job, final_one, edited, &image);
  check_equal<unsigned>(next.completion_code, kJobJoinOverflow, "next final code");
  check_b_statuses(next, {kStatusOk, kStatusOk, kStatusOk, kStatusAborted, kStatusAborted}, "next final");
  check(next.b_unspecified_blocks.empty(), "next final leaves nothing open");

  // a failed candidate between the window's block and the next one is passed over
  JoinDescriptor two = wide;
  two.join_size = 32;
  Expected skipped = run_join(a, b_final, job, two, edited, &image);
  check_b_statuses(skipped, {kStatusOk, kStatusOk, kStatusOk, kStatusHeaderChanged, kStatusOk},
                   "failed candidate passed over");
  check_equal<unsigned>(skipped.completion_code, kJobJoinOverflow, "failed candidate passed over code");
  check_equal<uint32_t>(skipped.overflow_block, 4, "failed candidate passed over writing block");
}

// JR-4 of the join review: a block uses its windows up to the first that starts at or after the end
// of its last sample, and a candidate without a next bound is settled by its first window
void test_join_window_use() {
  std::vector<Segment> pulses = {step_segment(10)};
  for (int i = 0; i < 10; ++i) {
    pulses.push_back(run_segment(1, 2));
    pulses.push_back(run_segment(-1, 2));
  }
  pulses.push_back(end_segment());
  Archive b = b_archive(true, {{1000, pulses}});
  // A block 1 ends at 1240; it has no next bound, so its range is windows 2 to 9, of which it uses
  // 2 to 6, window 6 at [1240, 1260) being the first at or after its end
  Archive a = hand_archive(true, {{1000, {step_segment(10), run_segment(1, 8), end_segment()}},
                                  {1080, {step_segment(10), run_segment(1, 16), end_segment()}}});
  Job job = match_all_job(a);
  JoinDescriptor d = b_descriptor(b, 0, 1, 1);
  Expected plain = run_join(a, b, job, d);
  check_equal<uint32_t>(plain.windows_written, 10, "window use list");
  check_statuses(plain, {kStatusOk, kStatusOk}, "window use");

  Faults beyond;
  beyond.reread_bad_beats.insert(kJoinArea + 32 * 4);
  check_statuses(run_join(a, b, job, d, beyond), {kStatusOk, kStatusOk}, "bad beat past the windows used");
  Faults used;
  used.reread_bad_beats.insert(kJoinArea + 32 * 3);
  check_statuses(run_join(a, b, job, d, used), {kStatusOk, kStatusJoinWindows}, "bad beat on the last window used");

  // the walk's own read fails past the first window of block 1, which is settled all the same
  Faults walk;
  walk.bad_beats.insert(kJoinArea + 32 * 4);
  Expected far = run_join(a, b, job, d, walk);
  check_equal<unsigned>(far.completion_code, kJobOk, "walk error past the windows used code");
  check_statuses(far, {kStatusOk, kStatusOk}, "walk error past the windows used");
  check_equal<uint64_t>(far.aggregates.count, plain.aggregates.count, "walk error past the windows used matches");
  // and a bad first window leaves it unsettled
  Faults first;
  first.bad_beats.insert(kJoinArea + 32);
  Expected unsettled = run_join(a, b, job, d, first);
  check_equal<unsigned>(unsettled.completion_code, kJobWindowReadError, "bad first window code");
  check_statuses(unsettled, {kStatusAborted, kStatusAborted}, "bad first window");

  // a payload fault: the block's last sample is the last before the fault, here at 1150 after the
  // maximum is lowered below the second run, so it uses windows 2 to 4 only
  Archive a_runs = hand_archive(true, {{1000, {step_segment(10), run_segment(1, 8), end_segment()}},
                                       {1080, {step_segment(10), run_segment(1, 8), run_segment(1, 8), end_segment()}}});
  a_runs.headers[1].max_value = 1;
  reseal(a_runs, 1);
  Job runs_job = match_all_job(a_runs);
  Expected range = run_join(a_runs, b, runs_job, d);
  check_statuses(range, {kStatusOk, kStatusValueRange}, "payload fault");
  Faults late;
  late.reread_bad_beats.insert(kJoinArea + 32 * 3);
  check_statuses(run_join(a_runs, b, runs_job, d, late), {kStatusOk, kStatusValueRange},
                 "window fault past the last sample before the payload fault");
  Faults early;
  early.reread_bad_beats.insert(kJoinArea + 32 * 2);
  Expected hidden = run_join(a_runs, b, runs_job, d, early);
  check_statuses(hidden, {kStatusOk, kStatusJoinWindows}, "window fault before the payload fault");
  check_equal<uint32_t>(hidden.offset[1], 0, "window fault offset");
}

// JR-5 of the join review: an overflow found at the end of the B phase comes after a host abort in
// the B phase and before one between the phases
void test_join_abort_precedence() {
  std::vector<Segment> pulses = {step_segment(10)};
  for (int i = 0; i < 6; ++i) {
    pulses.push_back(run_segment(1, 2));
    pulses.push_back(run_segment(-1, 2));
  }
  pulses.push_back(run_segment(1, 2));
  pulses.push_back(end_segment());
  // block 0's seventh window is open at its last sample, and block 1 holds no record
  Archive b = b_archive(true, {{1000, pulses}, {1260, {step_segment(10), run_segment(0, 4), run_segment(2, 1), end_segment()}}});
  Archive a = hand_archive(true, {{1000, {step_segment(10), run_segment(1, 30), end_segment()}}});
  Job job = match_all_job(a);
  JoinDescriptor six = b_descriptor(b, 0, 1, 1);
  six.join_size = 16 * 6;
  Memory mem;
  Expected at_end = run_join(a, b, job, six, Faults(), &mem);
  check_equal<unsigned>(at_end.completion_code, kJobJoinOverflow, "overflow at the end code");
  check_b_statuses(at_end, {kStatusOk, kStatusOk}, "overflow at the end");
  check_equal<uint32_t>(at_end.overflow_block, 0xFFFFFFFFu, "overflow at the end block");

  Job joined = job;
  joined.join = true;
  joined.join_addr = kJoinDescriptor;
  Expected between = run_reference_aborted_b(mem, joined, default_regs(), Faults(), 2);
  check_equal<unsigned>(between.completion_code, kJobJoinOverflow, "abort between the phases after an overflow");
  check_b_statuses(between, {kStatusOk, kStatusOk}, "abort between the phases after an overflow");
  check_statuses(between, {kStatusAborted}, "abort between the phases after an overflow");
  check_equal<uint32_t>(between.windows_written, 6, "abort between the phases after an overflow windows");

  Expected in_b = run_reference_aborted_b(mem, joined, default_regs(), Faults(), 1);
  check_equal<unsigned>(in_b.completion_code, kJobAborted, "abort in the B phase before an overflow at the end");
  check_b_statuses(in_b, {kStatusOk, kStatusAborted}, "abort in the B phase before an overflow at the end");
  check_equal<uint32_t>(in_b.windows_written, 6, "abort in the B phase before an overflow at the end windows");

  // an overflow at block 0's commit comes before an abort anywhere after it
  JoinDescriptor five = six;
  five.join_size = 16 * 5;
  run_join(a, b, job, five, Faults(), &mem);
  Expected first = run_reference_aborted_b(mem, joined, default_regs(), Faults(), 1);
  check_equal<unsigned>(first.completion_code, kJobJoinOverflow, "overflow at a commit before an abort");
  check_b_statuses(first, {kStatusOk, kStatusAborted}, "overflow at a commit before an abort");
}

// JR-6 of the join review: a last sample holds its own step before an untrusted base, and where OK
// blocks overlap any holding sample that matches will do
void test_join_overlap() {
  // block 7's last sample at 995 with step 10 matches, and block 8 at 1000 is flagged LAYOUT
  std::vector<HandBlock> blocks;
  for (uint64_t k = 0; k < 7; ++k) blocks.push_back({100 + 100 * k, {step_segment(10), run_segment(0, 5), end_segment()}});
  blocks.push_back({975, {step_segment(10), run_segment(1, 3), end_segment()}});
  blocks.push_back({1000, {run_segment(0, 5), end_segment()}});
  Archive b = b_archive(true, blocks);
  b.window_size += 64;
  b.headers[8].payload_offset += 32;
  reseal(b, 8);
  Archive a = hand_archive(true, {{990, {step_segment(5), run_segment(7, 4), end_segment()}}});
  Job job = match_all_job(a);
  Expected layout = run_join(a, b, job, b_descriptor(b, kNoLimit, 1, 1));
  check_equal<unsigned>(layout.b_status[8], kStatusLayout, "untrusted base status");
  check_windows(layout, {{975, 1005}}, "untrusted base");
  check_equal<uint64_t>(layout.aggregates.count, 3, "untrusted base matches");

  // block 1 has a bad magic, so block 0's matching last sample at 1090 holds to 1100 while block 2's
  // first samples from 1095 fail; B's predicate holds to 1100 all the same
  Memory mem;
  Archive overlap = b_archive(true, {{1000, {step_segment(10), run_segment(1, 10), end_segment()}},
                                     {1200, {run_segment(1, 1), end_segment()}},
                                     {1095, {step_segment(1), run_segment(0, 3), run_segment(1, 10), end_segment()}}});
  Archive a_fine = hand_archive(true, {{1085, {step_segment(1), run_segment(3, 30), end_segment()}}});
  Job fine_job = match_all_job(a_fine);
  JoinDescriptor od = b_descriptor(overlap, 0, 1, 1);
  a_fine.store(mem);
  overlap.store(mem);
  mem.write_u32(overlap.directory_addr + 64, 0);
  uint8_t bytes[kDescriptorBytes];
  write_join_descriptor(bytes, od);
  mem.write(kJoinDescriptor, kDescriptorBytes, bytes);
  Job joined = fine_job;
  joined.join = true;
  joined.join_addr = kJoinDescriptor;
  Expected both = run_reference(mem, joined, default_regs(), Faults());
  check_b_statuses(both, {kStatusOk, kStatusBadMagic, kStatusOk}, "overlapping B blocks");
  check_windows(both, {{1000, 1100}, {1100, 1108}}, "overlapping B blocks");
  check_equal<uint64_t>(both.aggregates.count, 23, "overlapping B blocks matches");

  // the definition gives the same at every A sample
  Job b_job = join_b_job(joined, od);
  std::vector<AsOfBlock> held;
  for (uint32_t k : {0u, 2u}) {
    const Header& h = overlap.headers[k];
    AsOfBlock block;
    block.index = k;
    block.samples = expand_segments(overlap.segments[k], h.base_time, h.quality_low);
    const DecodedSample& last = block.samples.back();
    block.hold_end = asof_hold_end(last.time + last.step, 0, k == 2, false, 0);
    held.push_back(std::move(block));
  }
  unsigned differ = 0;
  for (uint64_t t = 1085; t < 1115; ++t) differ += asof_match(b_job, held, t) != in_windows(both.windows, t);
  check_equal<unsigned>(differ, 0, "overlapping B blocks against the definition");
  check(asof_match(b_job, held, 1097) && in_windows(both.windows, 1097), "1097 held by block 0's last sample");
}

// the next bound skips entries that are not header-valid
void test_next_base() {
  // block 0 runs to 1000, block 1 has a bad magic and block 2 at 500 fails its crc
  auto review = [](uint32_t samples, bool tag_b = false) {
    std::vector<HandBlock> blocks = {{0, {step_segment(10), run_segment(5, samples), end_segment()}},
                                     {300, {run_segment(5, 4), end_segment()}},
                                     {500, {step_segment(10), run_segment(5, 20), end_segment()}}};
    Archive archive = tag_b ? b_archive(true, blocks) : hand_archive(true, blocks);
    archive.headers[1].magic = 0;
    archive.headers[2].block_crc ^= 1;
    return archive;
  };
  Archive late = review(101);
  Job job = match_all_job(late);
  job.bucket_count = 12;
  job.bucket_width = 100;
  Expected bounded = run_archive(late, job);
  check_statuses(bounded, {kStatusTimeOrder, kStatusBadMagic, kStatusCrcMismatch}, "bad header between");
  check_equal<size_t>(bounded.intervals.size(), 0, "bad header between intervals");
  check_equal<uint64_t>(bounded.aggregates.count, 0, "bad header between matches");
  check_empty_buckets(bounded, 0, 12, "bad header between");

  Archive early = review(50);
  Expected inside = run_archive(early, job);
  check_statuses(inside, {kStatusOk, kStatusBadMagic, kStatusCrcMismatch}, "below the far bound");
  check_intervals(inside, {{0, 500, 0, 0, 50}}, "below the far bound");
  check_bucket(inside, 4, 10, 100, 5, 5, "below the far bound");
  check_empty_buckets(inside, 5, 12, "below the far bound");

  // a time term false only below the far bound: the directory pass keeps block 0, the candidate pass
  // prunes it without a fetch
  Job timed = match_all_job(early);
  timed.term_count = 1;
  timed.terms[0] = time_term(600, 700);
  timed.products[0].use_mask = 1;
  Expected pruned = run_archive(early, timed);
  check_statuses(pruned, {kStatusPruned, kStatusBadMagic, kStatusCrcMismatch}, "far bound prunes");
  check_equal<size_t>(pruned.bound_pruned.size(), 1, "far bound prunes in the candidate pass");
  check_equal<uint64_t>(pruned.payload_bytes, (early.headers[2].payload_length + 31) & ~31u,
                        "far bound fetches only block 2");
  Memory mem;
  early.store(mem);
  Expected aborted = run_reference_aborted(mem, timed, default_regs(), Faults(), 0);
  check_statuses(aborted, {kStatusAborted, kStatusBadMagic, kStatusAborted}, "host abort before the far bound");
  Archive near = hand_archive(true, {{0, {step_segment(10), run_segment(5, 50), end_segment()}},
                                     {500, {step_segment(10), run_segment(5, 20), end_segment()}}});
  Job near_job = timed;
  near.describe(near_job);
  Expected direct = run_archive(near, near_job);
  check_statuses(direct, {kStatusPruned, kStatusOk}, "near bound prunes");
  check_equal<size_t>(direct.bound_pruned.size(), 0, "near bound prunes in the directory pass");

  // the far bound lies above the abort policy's limit and still bounds block 0
  Job strict = match_all_job(late);
  strict.abort_on_error = true;
  Expected policy = run_archive(late, strict);
  check_statuses(policy, {kStatusTimeOrder, kStatusBadMagic, kStatusAborted}, "far bound under the abort policy");
  check_equal<unsigned>(policy.completion_code, kJobPolicyAborted, "far bound under the abort policy code");

  // the nearest header-valid block fails ORDER, so block 0 has no bound and runs past block 3's base
  Archive stepped = hand_archive(true, {{1000, {step_segment(10), run_segment(5, 60), end_segment()}},
                                        {1100, {run_segment(5, 4), end_segment()}},
                                        {900, {run_segment(5, 4), end_segment()}},
                                        {1700, {step_segment(10), run_segment(5, 10), end_segment()}}});
  stepped.headers[1].magic = 0;
  Expected order = run_archive(stepped, match_all_job(stepped));
  check_statuses(order, {kStatusOk, kStatusBadMagic, kStatusOrder, kStatusOk}, "bound block fails ORDER");

  // several bad entries in a row, the last one bad too
  Archive run = hand_archive(true, {{0, {step_segment(10), run_segment(5, 30), end_segment()}},
                                    {200, {run_segment(5, 4), end_segment()}},
                                    {250, {run_segment(5, 4), end_segment()}},
                                    {280, {run_segment(5, 4), end_segment()}},
                                    {400, {step_segment(10), run_segment(5, 10), end_segment()}},
                                    {600, {run_segment(5, 4), end_segment()}}});
  run.headers[1].magic = 0;
  run.headers[2].tag ^= 1;
  run.headers[3].header_crc ^= 1;
  run.headers[5].magic = 0;
  Faults read_fault;
  read_fault.bad_beats.insert(run.directory_addr + 64 * 2 + 32);
  Expected several = run_archive(run, match_all_job(run), read_fault);
  check_statuses(several, {kStatusOk, kStatusBadMagic, kStatusDirReadError, kStatusHeaderCrc, kStatusOk,
                           kStatusBadMagic}, "a run of bad entries");
  Archive crossing = run;
  crossing.headers[4].base_time = 250;
  seal_header(crossing.headers[4], crossing.payloads[4].data(), crossing.headers[4].payload_length);
  check_statuses(run_archive(crossing, match_all_job(crossing), read_fault),
                 {kStatusTimeOrder, kStatusBadMagic, kStatusDirReadError, kStatusHeaderCrc, kStatusOk,
                  kStatusBadMagic}, "a run of bad entries under a low bound");

  // a read error on the entry that gives the bound in the candidate pass leaves block 0 unbounded
  Faults reread;
  reread.reread_bad_beats.insert(late.directory_addr + 64 * 2);
  check_statuses(run_archive(late, match_all_job(late), reread), {kStatusOk, kStatusBadMagic, kStatusHeaderReadError},
                 "bound entry read error");

  // as B of a join: block 0 of B past the far bound is flagged and gives no window
  Archive b = review(101, true);
  Archive a = hand_archive(true, {{0, {step_segment(10), run_segment(7, 100), end_segment()}}});
  Expected joined = run_join(a, b, match_all_job(a), b_descriptor(b, kNoLimit, 5, 5));
  check_b_statuses(joined, {kStatusTimeOrder, kStatusBadMagic, kStatusCrcMismatch}, "far bound in B");
  check_windows(joined, {}, "far bound in B");
  Archive b_early = review(50, true);
  Expected held = run_join(a, b_early, match_all_job(a), b_descriptor(b_early, 1000, 5, 5));
  check_b_statuses(held, {kStatusOk, kStatusBadMagic, kStatusCrcMismatch}, "far bound in B, below it");
  // block 1 is not trusted, so the last sample holds for its own step and no limit
  check_windows(held, {{0, 500}}, "far bound in B, below it");
  check_matches(held, 50, 350, "far bound in B, below it");
}

// the window list against B's as-of value worked out per timestamp, on generated pairs that never
// step back in time
void test_join_definition() {
  unsigned compared = 0;
  unsigned inside = 0;
  for (uint64_t seed = 1; seed <= 40; ++seed) {
    std::mt19937_64 rng(seed);
    PairSpec spec;
    spec.a.blocks = 6;
    spec.a.mean_payload_bytes = 160;
    spec.a.value_int = true;
    spec.a.mean_step = 700;
    spec.b.blocks = 40;
    spec.b.mean_payload_bytes = 96;
    spec.b.value_int = seed % 2 == 0;
    spec.b.mean_step = 300 + rng() % 3000;
    spec.b.window_base = spec.b.directory_addr = 0x400000;
    spec.b.tag = 0x4242;
    spec.b_shift = static_cast<int64_t>(rng() % 40000) - 20000;
    spec.b_gap_probability = 0.3;
    spec.b_gap_max = 20000;
    ArchivePair pair = make_archive_pair(spec, seed);

    // B's predicate from a key range around the middle of its values
    std::vector<uint32_t> keys;
    for (const Header& h : pair.b.headers) {
      keys.push_back(value_key(pair.b.value_int, h.min_value));
      keys.push_back(value_key(pair.b.value_int, h.max_value));
    }
    std::sort(keys.begin(), keys.end());
    auto pattern = [&](uint32_t key) -> uint32_t {
      if (pair.b.value_int) return key ^ 0x80000000u;
      return (key & 0x80000000u) ? (key & 0x7fffffffu) : ~key;
    };
    const uint64_t limits[] = {0, rng() % 5000, kNoLimit};
    uint64_t limit = limits[seed % 3];
    JoinDescriptor d = b_descriptor(pair.b, limit, pattern(keys[keys.size() / 3]), pattern(keys[2 * keys.size() / 3]));
    d.nan_ordered = true;
    Job job = match_all_job(pair.a);
    Expected result = run_join(pair.a, pair.b, job, d);
    check_equal<unsigned>(result.completion_code, kJobOk, "definition seed " + std::to_string(seed) + " code");

    // every B block decoded straight from its segments, each last sample held by the rule
    Job b_job = join_b_job(job, d);
    std::vector<AsOfBlock> blocks;
    for (size_t k = 0; k < pair.b.headers.size(); ++k) {
      const Header& h = pair.b.headers[k];
      AsOfBlock block;
      block.index = static_cast<uint32_t>(k);
      block.samples = expand_segments(pair.b.segments[k], h.base_time, h.quality_low);
      const DecodedSample& last = block.samples.back();
      bool directory_last = k + 1 == pair.b.headers.size();
      uint64_t next = directory_last ? 0 : pair.b.headers[k + 1].base_time;
      block.hold_end = asof_hold_end(last.time + last.step, limit, directory_last, !directory_last, next);
      blocks.push_back(std::move(block));
    }
    check(join_windows(b_job, blocks) == result.windows, "definition seed " + std::to_string(seed) + " windows");

    uint64_t matches = 0;
    unsigned differ = 0;
    for (size_t k = 0; k < pair.a.headers.size(); ++k) {
      const Header& h = pair.a.headers[k];
      for (const DecodedSample& sample : expand_segments(pair.a.segments[k], h.base_time, h.quality_low)) {
        bool want = asof_match(b_job, blocks, sample.time);
        matches += want;
        differ += want != in_windows(result.windows, sample.time);
        ++compared;
      }
    }
    inside += static_cast<unsigned>(matches);
    check_equal<unsigned>(differ, 0, "definition seed " + std::to_string(seed) + " A samples against the windows");
    check_equal<uint64_t>(result.aggregates.count, matches, "definition seed " + std::to_string(seed) + " matches");
  }
  std::printf("join definition: %u A samples compared, %u inside windows\n", compared, inside);
  check(inside > compared / 10 && inside < compared * 9 / 10, "the generated pairs both match and miss");
}

// on fuzzed B archives, A's matches against B's as-of value worked out from the blocks the model ended
// OK, decoded from their stored bytes; the same count over every B block must differ somewhere, so that
// the check can tell a flagged block's samples apart
void test_join_definition_fuzzed() {
  unsigned sensitive = 0;
  unsigned flagged = 0;
  for (uint64_t seed = 1; seed <= 24; ++seed) {
    std::mt19937_64 rng(seed + 1000);
    PairSpec spec;
    spec.a.blocks = 6;
    spec.a.mean_payload_bytes = 160;
    spec.a.value_int = true;
    spec.a.mean_step = 700;
    spec.b.blocks = 40;
    spec.b.mean_payload_bytes = 96;
    spec.b.value_int = seed % 2 == 1;
    spec.b.mean_step = 300 + rng() % 3000;
    spec.b.window_base = spec.b.directory_addr = 0x400000;
    spec.b.tag = 0x4242;
    spec.b_shift = static_cast<int64_t>(rng() % 40000) - 20000;
    spec.b_gap_probability = 0.3;
    spec.b_gap_max = 20000;
    ArchivePair pair = make_archive_pair(spec, seed);
    fuzz_archive(pair.b, 0.3, seed % 3 != 0, rng());

    std::vector<uint32_t> keys;
    for (const Header& h : pair.b.headers) {
      keys.push_back(value_key(pair.b.value_int, h.min_value));
      keys.push_back(value_key(pair.b.value_int, h.max_value));
    }
    std::sort(keys.begin(), keys.end());
    auto pattern = [&](uint32_t key) -> uint32_t {
      if (pair.b.value_int) return key ^ 0x80000000u;
      return (key & 0x80000000u) ? (key & 0x7fffffffu) : ~key;
    };
    const uint64_t limits[] = {0, 1 + rng() % 5000, kNoLimit};
    uint64_t limit = limits[seed % 3];
    JoinDescriptor d = b_descriptor(pair.b, limit, pattern(keys[keys.size() / 4]), pattern(keys[3 * keys.size() / 4]));
    d.nan_ordered = true;
    Job job = match_all_job(pair.a);
    Expected result = run_join(pair.a, pair.b, job, d);
    std::string name = "fuzzed definition seed " + std::to_string(seed);
    check_equal<unsigned>(result.completion_code, kJobOk, name + " code");
    flagged += result.b_blocks_flagged;

    // a next base is trusted when that block passed every directory-pass check and lies above
    Job b_job = join_b_job(job, d);
    size_t count = pair.b.headers.size();
    std::vector<AsOfBlock> ok_blocks;
    std::vector<AsOfBlock> all_blocks;
    for (size_t k = 0; k < count; ++k) {
      const Header& h = pair.b.headers[k];
      BlockInfo info;
      info.base_time = h.base_time;
      info.sample_count = h.sample_count;
      info.min_value = h.min_value;
      info.max_value = h.max_value;
      info.quality_low = h.quality_low;
      info.quality_high = h.quality_high;
      info.value_int = pair.b.value_int;
      AsOfBlock block;
      block.index = static_cast<uint32_t>(k);
      block.samples = decode_block(pair.b.payloads[k].data(), h.payload_length, info, kNoBadOffset, true).samples;
      if (block.samples.empty()) continue;
      bool directory_last = k + 1 == count;
      uint8_t next = directory_last ? 0 : result.b_status[k + 1];
      bool trusted = !directory_last && (next < kStatusDirReadError || next >= kStatusHeaderReadError) &&
                     pair.b.headers[k + 1].base_time > h.base_time;
      uint64_t next_base = directory_last ? 0 : pair.b.headers[k + 1].base_time;
      const DecodedSample& last = block.samples.back();
      block.hold_end = asof_hold_end(last.time + last.step, limit, directory_last, trusted, next_base);
      all_blocks.push_back(block);
      if (result.b_status[k] == kStatusOk) ok_blocks.push_back(std::move(block));
    }

    uint64_t want = 0;
    uint64_t with_flagged = 0;
    for (size_t k = 0; k < pair.a.headers.size(); ++k) {
      const Header& h = pair.a.headers[k];
      for (const DecodedSample& sample : expand_segments(pair.a.segments[k], h.base_time, h.quality_low)) {
        want += asof_match(b_job, ok_blocks, sample.time);
        with_flagged += asof_match(b_job, all_blocks, sample.time);
      }
    }
    check_equal<uint64_t>(result.aggregates.count, want, name + " matches from OK blocks alone");
    sensitive += with_flagged != want;
  }
  std::printf("fuzzed join definition: %u flagged B blocks, %u of 24 seeds where they would have matched\n", flagged,
              sensitive);
  check(sensitive >= 3, "flagged B blocks that would add matches");
}

}  // namespace

int main() {
  test_crc();
  test_encoding();
  test_decode();
  test_intervals();
  test_float();
  test_directory();
  test_buckets();
  test_descriptor();
  test_zone_soundness();
  test_round_trip();
  test_xor_codes();
  test_xor_faults();
  test_xor_round_trip();
  test_xor_fuzz();
  test_linear_example();
  test_linear_decode();
  test_linear_round_trip();
  test_linear_sums();
  test_swinging_door();
  test_linear_archives();
  test_linear_fuzz();
  test_linear_review_cases();
  test_join_descriptor();
  test_join_review_cases();
  test_join_limits();
  test_join_neighbours();
  test_join_step_back();
  test_join_phases();
  test_join_overflow_point();
  test_join_window_use();
  test_join_abort_precedence();
  test_join_overlap();
  test_next_base();
  test_join_definition();
  test_join_definition_fuzzed();
  std::printf("model-selftest: %u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
