#include <algorithm>
#include <cstdio>
#include <numeric>

#include "mcs_model.h"

namespace mcs {

namespace {

std::vector<DecodedSample> block_samples(const Archive& archive, size_t k) {
  const Header& h = archive.headers[k];
  if (k < archive.segments.size()) return expand_segments(archive.segments[k], h.base_time, h.quality_low);
  BlockInfo info;
  info.base_time = h.base_time;
  info.sample_count = h.sample_count;
  info.min_value = h.min_value;
  info.max_value = h.max_value;
  info.quality_low = h.quality_low;
  info.quality_high = h.quality_high;
  info.value_int = archive.value_int;
  return decode_block(archive.payloads[k].data(), h.payload_length, info, kNoBadOffset, true).samples;
}

// one run or literal count changed, or the header count when the segments are unknown
bool bad_count(Archive& archive, size_t k, std::mt19937_64& rng, std::string& detail) {
  if (k >= archive.segments.size()) {
    Header& h = archive.headers[k];
    uint32_t count = h.sample_count;
    h.sample_count = count > 1 && (rng() & 1) ? count - 1 : std::min<uint32_t>(count + 1, kMaxSamples);
    detail = "header count " + std::to_string(count) + " to " + std::to_string(h.sample_count);
    return h.sample_count != count;
  }
  std::vector<Segment> segments = archive.segments[k];
  std::vector<size_t> counted;
  for (size_t i = 0; i < segments.size(); ++i) {
    if (segments[i].kind == Segment::Run || segments[i].kind == Segment::Literal) counted.push_back(i);
  }
  if (counted.empty()) return false;
  size_t chosen = counted[rng() % counted.size()];
  Segment& segment = segments[chosen];
  uint32_t count = segment.count;
  switch (rng() % 4) {
    case 0: segment.count = 0; break;
    case 1: segment.count = count > 1 ? 1 + static_cast<uint32_t>(rng() % (count - 1)) : count + 1; break;
    case 2: segment.count = count + 1 + static_cast<uint32_t>(rng() % 16); break;
    default: segment.count = 65536 + static_cast<uint32_t>(rng() % 1024); break;
  }
  archive.payloads[k] = encode_segments(segments);
  detail = "segment " + std::to_string(chosen) + " count " + std::to_string(count) + " to " +
           std::to_string(segment.count);
  return true;
}

// moves the base so that samples reach the next block, leave the time range or fall behind the previous block
bool time_reversal(Archive& archive, size_t k, std::mt19937_64& rng, std::string& detail) {
  Header& h = archive.headers[k];
  detail = "base " + std::to_string(h.base_time) + " to ";
  std::vector<DecodedSample> samples = block_samples(archive, k);
  if (samples.empty()) return false;
  uint64_t span = samples.back().time - h.base_time;
  uint64_t last_step = samples.back().step;

  if (k + 1 < archive.headers.size() && span > 0) {
    uint64_t next = archive.headers[k + 1].base_time;
    uint64_t low = next - samples.back().time;
    uint64_t high = next - h.base_time - 1;
    if (low <= high) {
      h.base_time += low + rng() % (high - low + 1);
      detail += std::to_string(h.base_time);
      return true;
    }
  }
  if (k > 0) {
    uint64_t previous = archive.headers[k - 1].base_time;
    h.base_time = previous - std::min<uint64_t>(previous, rng() % 1000);
    detail += std::to_string(h.base_time);
    return true;
  }
  uint64_t end_room = ~0ull - span;
  h.base_time = end_room - std::min<uint64_t>(end_room, rng() % last_step);
  detail += std::to_string(h.base_time);
  return true;
}

// where an XOR group of a block lies in its payload
struct XorLayout {
  size_t segment = 0;
  uint32_t tag = 0;
  uint32_t stream = 0;  // first byte of the bit stream
  std::vector<XorCode> codes;
  std::vector<uint32_t> starts;  // payload bit of each code
  uint32_t end = 0;              // payload bit after the last code
};

// a random XOR group of block k, false when the block holds none or its payload no longer
// follows from its segments
bool xor_layout(const Archive& archive, size_t k, std::mt19937_64& rng, XorLayout& layout) {
  if (k >= archive.xor_blocks.size() || !archive.xor_blocks[k] || k >= archive.segments.size()) return false;
  const std::vector<Segment>& segments = archive.segments[k];
  if (encode_segments(segments) != archive.payloads[k]) return false;
  std::vector<size_t> groups;
  for (size_t i = 0; i < segments.size(); ++i) {
    if (segments[i].kind == Segment::Xor) groups.push_back(i);
  }
  if (groups.empty()) return false;
  layout.segment = groups[rng() % groups.size()];

  std::vector<Segment> prefix(segments.begin(), segments.begin() + layout.segment);
  uint32_t offset = static_cast<uint32_t>(encode_segments(prefix).size());
  std::vector<DecodedSample> samples = expand_segments(prefix, 0, 0);
  uint32_t value = samples.empty() ? 0 : samples.back().value;
  const Segment& group = segments[layout.segment];
  std::vector<uint8_t> count;
  append_varint(count, group.count, group.varint_padding, 3);
  layout.tag = offset;
  layout.stream = offset + 1 + static_cast<uint32_t>(count.size());
  layout.codes = group.codes.empty() ? choose_xor_codes(value, group.values) : group.codes;
  uint32_t bit = 8 * layout.stream;
  for (const XorCode& code : layout.codes) {
    layout.starts.push_back(bit);
    bit += xor_stream_bits({code});
  }
  layout.end = bit;
  return !layout.codes.empty();
}

void flip_bit(std::vector<uint8_t>& payload, uint32_t bit) {
  payload[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
}

void write_bits(std::vector<uint8_t>& payload, uint32_t bit, unsigned width, uint32_t value) {
  for (unsigned j = 0; j < width; ++j) {
    uint8_t mask = static_cast<uint8_t>(1u << ((bit + j) % 8));
    if ((value >> j) & 1u) {
      payload[(bit + j) / 8] |= mask;
    } else {
      payload[(bit + j) / 8] &= static_cast<uint8_t>(~mask);
    }
  }
}

// one XOR fault of the given kind; a kind that does not fit the group falls back to xor_control
bool xor_fault(Archive& archive, size_t k, const XorLayout& layout, std::string& kind, std::mt19937_64& rng,
               std::string& detail) {
  std::vector<uint8_t>& payload = archive.payloads[k];
  std::vector<size_t> windows;
  for (size_t i = 0; i < layout.codes.size(); ++i) {
    if (layout.codes[i].kind == XorCode::NewWindow) windows.push_back(i);
  }
  if (kind == "xor_window" && windows.empty()) kind = "xor_control";
  if (kind == "xor_pad" && layout.end % 8 == 0) kind = "xor_control";

  if (kind == "xor_control") {
    size_t code = rng() % layout.codes.size();
    bool second = layout.codes[code].kind != XorCode::Repeat && (rng() & 1);
    uint32_t bit = layout.starts[code] + (second ? 1 : 0);
    flip_bit(payload, bit);
    detail = "code " + std::to_string(code) + (second ? " second" : " first") + " bit, byte " +
             std::to_string(bit / 8);
  } else if (kind == "xor_window") {
    size_t code = windows[rng() % windows.size()];
    const XorCode& window = layout.codes[code];
    uint32_t fields = layout.starts[code] + 2;
    if (rng() & 1) {
      unsigned bit = static_cast<unsigned>(rng() % 10);
      flip_bit(payload, fields + bit);
      detail = "code " + std::to_string(code) + (bit < 5 ? " lead" : " len") + " bit " + std::to_string(bit % 5);
    } else {
      // lead + len above 32
      uint32_t lead = window.len >= 2 || window.lead == 0 ? 31 : window.lead;
      uint32_t len = window.len >= 2 ? window.len : 32;
      write_bits(payload, fields, 5, lead);
      write_bits(payload, fields + 5, 5, len - 1);
      detail = "code " + std::to_string(code) + " window " + std::to_string(window.lead) + "/" +
               std::to_string(window.len) + " to " + std::to_string(lead) + "/" + std::to_string(len);
    }
  } else if (kind == "xor_count") {
    std::vector<Segment> segments = archive.segments[k];
    Segment& group = segments[layout.segment];
    if (group.codes.empty()) group.codes = layout.codes;
    uint32_t count = group.count;
    switch (rng() % 4) {
      case 0: group.count = 0; break;
      case 1: group.count = count > 1 ? 1 + static_cast<uint32_t>(rng() % (count - 1)) : count + 1; break;
      case 2: group.count = count + 1 + static_cast<uint32_t>(rng() % 16); break;
      default: group.count = 65536 + static_cast<uint32_t>(rng() % 1024); break;
    }
    payload = encode_segments(segments);
    detail = "segment " + std::to_string(layout.segment) + " count " + std::to_string(count) + " to " +
             std::to_string(group.count);
  } else if (kind == "xor_pad") {
    uint32_t pad = layout.end + static_cast<uint32_t>(rng() % (8 - layout.end % 8));
    flip_bit(payload, pad);
    detail = "pad bit " + std::to_string(pad % 8) + " of byte " + std::to_string(pad / 8);
  } else {
    uint32_t stream_bytes = (layout.end + 7) / 8 - layout.stream;
    uint32_t length = layout.stream + static_cast<uint32_t>(rng() % stream_bytes);
    detail = "length " + std::to_string(payload.size()) + " to " + std::to_string(length) + " in the stream at " +
             std::to_string(layout.stream);
    payload.resize(length);
  }
  return true;
}

// where a linear segment of a block lies in its payload
struct LinearLayout {
  size_t segment = 0;
  uint32_t tag = 0;
  int64_t start = 0;  // current value before the segment
};

bool linear_layout(const Archive& archive, size_t k, std::mt19937_64& rng, LinearLayout& layout) {
  if (k >= archive.linear_blocks.size() || !archive.linear_blocks[k] || k >= archive.segments.size()) return false;
  const std::vector<Segment>& segments = archive.segments[k];
  if (encode_segments(segments) != archive.payloads[k]) return false;
  std::vector<size_t> lines;
  for (size_t i = 0; i < segments.size(); ++i) {
    if (segments[i].kind == Segment::Linear) lines.push_back(i);
  }
  if (lines.empty()) return false;
  layout.segment = lines[rng() % lines.size()];

  std::vector<Segment> prefix(segments.begin(), segments.begin() + layout.segment);
  layout.tag = static_cast<uint32_t>(encode_segments(prefix).size());
  std::vector<DecodedSample> samples = expand_segments(prefix, 0, 0);
  layout.start = samples.empty() ? 0 : static_cast<int32_t>(samples.back().value);
  return true;
}

// slope whose last sample leaves the header range, above or below; false when no 32-bit slope does
bool slope_out_of_range(const Header& h, int64_t start, uint32_t count, bool above, std::mt19937_64& rng,
                        int32_t& slope) {
  int64_t n = count;
  int64_t extra = static_cast<int64_t>(rng() % 4);
  int64_t chosen;
  if (above) {
    int64_t room = static_cast<int32_t>(h.max_value) - start;
    chosen = (room >= 0 ? room / n : -((-room + n - 1) / n)) + 1 + extra;
  } else {
    int64_t room = start - static_cast<int32_t>(h.min_value);
    chosen = -((room >= 0 ? room / n : -((-room + n - 1) / n)) + 1 + extra);
  }
  if (chosen < INT32_MIN || chosen > INT32_MAX) return false;
  slope = static_cast<int32_t>(chosen);
  return true;
}

// one linear fault of the given kind; a range fault that no slope reaches falls back to linear_slope
void linear_fault(Archive& archive, size_t k, const LinearLayout& layout, std::string& kind, std::mt19937_64& rng,
                  std::string& detail) {
  std::vector<Segment> segments = archive.segments[k];
  Segment& line = segments[layout.segment];
  std::string where = "segment " + std::to_string(layout.segment) + " at byte " + std::to_string(layout.tag);

  if (kind == "linear_range") {
    bool above = (rng() & 1) != 0;
    int32_t slope;
    if (slope_out_of_range(archive.headers[k], layout.start, line.count, above, rng, slope) ||
        slope_out_of_range(archive.headers[k], layout.start, line.count, !above, rng, slope)) {
      detail = where + " slope " + std::to_string(line.slope) + " to " + std::to_string(slope);
      line.slope = slope;
      archive.payloads[k] = encode_segments(segments);
      return;
    }
    kind = "linear_slope";
  }

  if (kind == "linear_slope") {
    int64_t change = rng() & 1 ? 1 + static_cast<int64_t>(rng() % 4) : 1 + static_cast<int64_t>(rng() % 0x7FFFFFFF);
    if (rng() & 1) change = -change;
    int64_t slope = static_cast<int64_t>(line.slope) + change;
    if (slope < INT32_MIN || slope > INT32_MAX) slope = static_cast<int64_t>(line.slope) - change;
    detail = where + " slope " + std::to_string(line.slope) + " to " + std::to_string(slope);
    line.slope = static_cast<int32_t>(slope);
    archive.payloads[k] = encode_segments(segments);
  } else if (kind == "linear_count") {
    uint32_t count = line.count;
    switch (rng() % 3) {
      case 0: line.count = 0; break;
      case 1: line.count = count + 1 + static_cast<uint32_t>(rng() % 16); break;
      default: line.count = count > 1 ? 1 + static_cast<uint32_t>(rng() % (count - 1)) : count + 1; break;
    }
    detail = where + " count " + std::to_string(count) + " to " + std::to_string(line.count);
    archive.payloads[k] = encode_segments(segments);
  } else {
    // an unknown tag, the XOR tag, or a run or literal group that reads the slope and count as its own
    static const uint8_t kTags[] = {0x00, 0x07, 0x08, 0x0E, 0x10, 0x16, 0x86, 0xFF, kTagXor, kTagRun, kTagLiteral};
    uint8_t tag = kTags[rng() % sizeof(kTags)];
    archive.payloads[k][layout.tag] = tag;
    char text[8];
    std::snprintf(text, sizeof(text), "0x%02X", tag);
    detail = where + " tag to " + text;
  }
}

// the decoder's reading of block k alone
void predict(const Archive& archive, size_t k, FuzzCase& fuzz) {
  const Header& h = archive.headers[k];
  BlockInfo info;
  info.base_time = h.base_time;
  info.sample_count = h.sample_count;
  info.min_value = h.min_value;
  info.max_value = h.max_value;
  info.quality_low = h.quality_low;
  info.quality_high = h.quality_high;
  info.value_int = archive.value_int;
  if (k + 1 < archive.headers.size() && archive.headers[k + 1].base_time > h.base_time) {
    info.has_next = true;
    info.next_bound = archive.headers[k + 1].base_time;
  }
  uint8_t bytes[kHeaderBytes];
  write_header(bytes, h);
  const std::vector<uint8_t>& payload = archive.payloads[k];
  bool crc_ok = block_crc(bytes, payload.data(), h.payload_length) == h.block_crc;
  DecodeResult result = decode_block(payload.data(), h.payload_length, info, kNoBadOffset, crc_ok);
  fuzz.status = result.status;
  fuzz.offset = result.offset;
}

}  // namespace

std::vector<FuzzCase> fuzz_archive(Archive& archive, double fraction, bool recompute_crc, uint64_t seed) {
  std::mt19937_64 rng(seed);
  size_t blocks = archive.headers.size();
  std::vector<size_t> order(blocks);
  std::iota(order.begin(), order.end(), 0);
  std::shuffle(order.begin(), order.end(), rng);
  size_t faults = static_cast<size_t>(fraction * static_cast<double>(blocks) + 0.5);
  order.resize(std::min(faults, blocks));
  std::sort(order.begin(), order.end());

  // blocks keep their pre-fault header and payload for crcs that are not recomputed
  std::vector<Header> original = archive.headers;
  std::vector<std::vector<uint8_t>> original_payload = archive.payloads;
  std::vector<bool> stale(blocks, false);

  static const char* const kKinds[] = {"bit_flip", "truncation", "bad_count", "time_reversal"};
  std::vector<FuzzCase> cases;
  for (size_t k : order) {
    std::vector<uint8_t>& payload = archive.payloads[k];
    std::string kind = kKinds[rng() % 4];
    bool applied = false;
    std::string detail;
    if (kind == "truncation" && payload.size() < 2) kind = "bit_flip";

    // blocks without an XOR group draw nothing more, so their faults stay as they were
    XorLayout layout;
    LinearLayout linear;
    if (k < archive.xor_blocks.size() && archive.xor_blocks[k] && (rng() & 1) && xor_layout(archive, k, rng, layout)) {
      static const char* const kXorKinds[] = {"xor_control", "xor_window", "xor_count", "xor_pad",
                                              "xor_truncation"};
      kind = kXorKinds[rng() % 5];
      applied = xor_fault(archive, k, layout, kind, rng, detail);
    } else if (k < archive.linear_blocks.size() && archive.linear_blocks[k] && (rng() & 1) &&
               linear_layout(archive, k, rng, linear)) {
      static const char* const kLinearKinds[] = {"linear_slope", "linear_count", "linear_tag", "linear_range"};
      kind = kLinearKinds[rng() % 4];
      linear_fault(archive, k, linear, kind, rng, detail);
      applied = true;
    } else if (kind == "bit_flip") {
      size_t bit = rng() % (payload.size() * 8);
      payload[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      detail = "byte " + std::to_string(bit / 8) + " bit " + std::to_string(bit % 8);
      applied = true;
    } else if (kind == "truncation") {
      size_t length = payload.size();
      payload.resize(1 + rng() % (length - 1));
      detail = "length " + std::to_string(length) + " to " + std::to_string(payload.size());
      applied = true;
    } else if (kind == "bad_count") {
      applied = bad_count(archive, k, rng, detail);
    } else {
      applied = time_reversal(archive, k, rng, detail);
    }
    if (!applied) continue;
    stale[k] = !recompute_crc;
    cases.push_back({static_cast<uint32_t>(k), kind, detail});
  }

  archive.repack();
  for (size_t k = 0; k < blocks; ++k) {
    if (!stale[k]) continue;
    Header before = original[k];
    before.payload_offset = archive.headers[k].payload_offset;
    seal_header(before, original_payload[k].data(), static_cast<uint32_t>(original_payload[k].size()));
    archive.headers[k].header_crc = before.header_crc;
    archive.headers[k].block_crc = before.block_crc;
  }
  for (FuzzCase& fuzz : cases) predict(archive, fuzz.block, fuzz);
  return cases;
}

}  // namespace mcs
