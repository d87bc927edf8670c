#include <cstdio>
#include <cstring>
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

}  // namespace

int main() {
  test_crc();
  test_encoding();
  test_decode();
  std::printf("model-selftest: %u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
