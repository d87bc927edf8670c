#include <algorithm>

#include "mcs_model.h"

namespace mcs {

namespace {

constexpr unsigned kDeltaBytes = 5;
constexpr unsigned kCountBytes = 3;
constexpr unsigned kStepBytes = 10;
constexpr uint32_t kMaxCount = 65535;
constexpr int64_t kIntMin = INT32_MIN;
constexpr int64_t kIntMax = INT32_MAX;

}  // namespace

Segment run_segment(int32_t delta, uint32_t count) {
  Segment segment;
  segment.kind = Segment::Run;
  segment.delta = delta;
  segment.count = count;
  return segment;
}

Segment literal_segment(const std::vector<int32_t>& deltas) {
  Segment segment;
  segment.kind = Segment::Literal;
  segment.deltas = deltas;
  segment.count = static_cast<uint32_t>(deltas.size());
  return segment;
}

Segment step_segment(uint64_t step) {
  Segment segment;
  segment.kind = Segment::Step;
  segment.step = step;
  return segment;
}

Segment quality_segment(uint8_t quality) {
  Segment segment;
  segment.kind = Segment::Quality;
  segment.quality = quality;
  return segment;
}

Segment end_segment() { return Segment(); }

Segment xor_segment(const std::vector<uint32_t>& values) {
  Segment segment;
  segment.kind = Segment::Xor;
  segment.values = values;
  segment.count = static_cast<uint32_t>(values.size());
  return segment;
}

Segment xor_code_segment(const std::vector<XorCode>& codes) {
  Segment segment;
  segment.kind = Segment::Xor;
  segment.codes = codes;
  segment.count = static_cast<uint32_t>(codes.size());
  return segment;
}

bool holds_xor(const std::vector<Segment>& segments) {
  for (const Segment& segment : segments) {
    if (segment.kind == Segment::Xor) return true;
  }
  return false;
}

Segment linear_segment(int32_t slope, uint32_t count) {
  Segment segment;
  segment.kind = Segment::Linear;
  segment.slope = slope;
  segment.count = count;
  return segment;
}

bool holds_linear(const std::vector<Segment>& segments) {
  for (const Segment& segment : segments) {
    if (segment.kind == Segment::Linear) return true;
  }
  return false;
}

XorCode xor_repeat() { return XorCode(); }

XorCode xor_reuse(uint8_t len, uint32_t bits) {
  XorCode code;
  code.kind = XorCode::Reuse;
  code.len = len;
  code.bits = bits;
  return code;
}

XorCode xor_new_window(uint8_t lead, uint8_t len, uint32_t bits) {
  XorCode code;
  code.kind = XorCode::NewWindow;
  code.lead = lead;
  code.len = len;
  code.bits = bits;
  return code;
}

uint32_t xor_pattern(const XorCode& code, uint8_t lead, uint8_t len) {
  if (code.kind == XorCode::Repeat || len == 0 || len > 32 || lead + len > 32) return 0;
  uint32_t mask = len == 32 ? 0xFFFFFFFFu : (1u << len) - 1;
  return (code.bits & mask) << (32 - lead - len);
}

// a pattern that fits the window is reused unless a new, tighter window is shorter, since a
// reuse costs 2 + len bits against 12 + len for a new window
std::vector<XorCode> choose_xor_codes(uint32_t start, const std::vector<uint32_t>& values) {
  std::vector<XorCode> codes;
  uint32_t current = start;
  bool windowed = false;
  unsigned window_lead = 0;
  unsigned window_len = 0;
  for (uint32_t value : values) {
    uint32_t pattern = value ^ current;
    current = value;
    if (pattern == 0) {
      codes.push_back(xor_repeat());
      continue;
    }
    unsigned lead = static_cast<unsigned>(__builtin_clz(pattern));
    unsigned trail = static_cast<unsigned>(__builtin_ctz(pattern));
    unsigned len = 32 - lead - trail;
    if (windowed && lead >= window_lead && trail >= 32 - window_lead - window_len &&
        2 + window_len <= 12 + len) {
      codes.push_back(xor_reuse(static_cast<uint8_t>(window_len), pattern >> (32 - window_lead - window_len)));
      continue;
    }
    codes.push_back(xor_new_window(static_cast<uint8_t>(lead), static_cast<uint8_t>(len), pattern >> trail));
    windowed = true;
    window_lead = lead;
    window_len = len;
  }
  return codes;
}

uint32_t xor_stream_bits(const std::vector<XorCode>& codes) {
  uint32_t bits = 0;
  for (const XorCode& code : codes) {
    switch (code.kind) {
      case XorCode::Repeat: bits += 1; break;
      case XorCode::Reuse: bits += 2 + code.len; break;
      case XorCode::NewWindow: bits += 12 + code.len; break;
    }
  }
  return bits;
}

uint32_t zigzag(int32_t delta) {
  uint32_t bits = static_cast<uint32_t>(delta);
  uint32_t sign = delta < 0 ? 0xFFFFFFFFu : 0u;
  return (bits << 1) ^ sign;
}

// values too wide for max_bytes are still written in full, which tests use to break a limit
void append_varint(std::vector<uint8_t>& out, uint64_t value, unsigned padding, unsigned max_bytes) {
  unsigned needed = 1;
  while (needed < 10 && (value >> (7 * needed)) != 0) ++needed;
  unsigned total = needed + padding;
  if (total > max_bytes) total = needed > max_bytes ? needed : max_bytes;

  for (unsigned i = 0; i < total; ++i) {
    uint8_t group = i < 10 ? static_cast<uint8_t>((value >> (7 * i)) & 0x7Fu) : 0;
    if (i + 1 < total) group |= 0x80u;
    out.push_back(group);
  }
}

namespace {

class BitWriter {
 public:
  explicit BitWriter(std::vector<uint8_t>& out) : out_(out) {}

  void put(uint32_t value, unsigned bits) {
    for (unsigned j = 0; j < bits; ++j) {
      if (used_ % 8 == 0) out_.push_back(0);
      if ((value >> j) & 1u) out_.back() |= static_cast<uint8_t>(1u << (used_ % 8));
      ++used_;
    }
  }

  // pad bits fill the last byte from the first unused bit
  void pad(uint8_t bits) {
    unsigned index = 0;
    while (used_ % 8 != 0) {
      if ((bits >> index) & 1u) out_.back() |= static_cast<uint8_t>(1u << (used_ % 8));
      ++used_;
      ++index;
    }
  }

 private:
  std::vector<uint8_t>& out_;
  unsigned used_ = 0;
};

void append_xor_group(std::vector<uint8_t>& out, const Segment& segment, uint32_t& value) {
  std::vector<XorCode> chosen;
  const std::vector<XorCode>* codes = &segment.codes;
  if (segment.codes.empty() && !segment.values.empty()) {
    chosen = choose_xor_codes(value, segment.values);
    codes = &chosen;
  }
  out.push_back(kTagXor);
  append_varint(out, segment.count, segment.varint_padding, kCountBytes);

  BitWriter writer(out);
  uint8_t lead = 0;
  uint8_t len = 0;
  for (const XorCode& code : *codes) {
    switch (code.kind) {
      case XorCode::Repeat: writer.put(0, 1); break;
      case XorCode::Reuse:
        writer.put(1, 2);
        writer.put(code.bits, code.len);
        break;
      case XorCode::NewWindow:
        writer.put(3, 2);
        writer.put(code.lead, 5);
        writer.put(static_cast<uint32_t>(code.len - 1), 5);
        writer.put(code.bits, code.len);
        lead = code.lead;
        len = code.len;
        break;
    }
    value ^= xor_pattern(code, code.kind == XorCode::NewWindow ? code.lead : lead,
                         code.kind == XorCode::Repeat ? len : code.len);
  }
  writer.pad(segment.pad_bits);
}

}  // namespace

size_t segment_bytes(const Segment& segment, uint32_t start) {
  if (segment.kind != Segment::Xor) return encode_segments({segment}).size();
  std::vector<uint8_t> out;
  append_xor_group(out, segment, start);
  return out.size();
}

std::vector<uint8_t> encode_segments(const std::vector<Segment>& segments) {
  std::vector<uint8_t> out;
  uint32_t value = 0;
  for (const Segment& segment : segments) {
    unsigned padding = segment.varint_padding;
    switch (segment.kind) {
      case Segment::Run:
        out.push_back(kTagRun);
        append_varint(out, zigzag(segment.delta), padding, kDeltaBytes);
        append_varint(out, segment.count, padding, kCountBytes);
        value += static_cast<uint32_t>(segment.delta);
        break;
      case Segment::Literal:
        out.push_back(kTagLiteral);
        append_varint(out, segment.count, padding, kCountBytes);
        for (int32_t delta : segment.deltas) {
          append_varint(out, zigzag(delta), padding, kDeltaBytes);
          value += static_cast<uint32_t>(delta);
        }
        break;
      case Segment::Xor: append_xor_group(out, segment, value); break;
      case Segment::Linear:
        out.push_back(kTagLinear);
        append_varint(out, zigzag(segment.slope), padding, kDeltaBytes);
        append_varint(out, segment.count, padding, kCountBytes);
        value += static_cast<uint32_t>(segment.slope) * segment.count;
        break;
      case Segment::Step:
        out.push_back(kTagStep);
        append_varint(out, segment.step, padding, kStepBytes);
        break;
      case Segment::Quality:
        out.push_back(kTagQuality);
        out.push_back(segment.quality);
        break;
      case Segment::End:
        out.push_back(kTagEnd);
        break;
    }
  }
  return out;
}

namespace {

int64_t floor_div(int64_t dividend, int64_t divisor) {
  int64_t quotient = dividend / divisor;
  if (dividend % divisor != 0 && (dividend < 0) != (divisor < 0)) --quotient;
  return quotient;
}

int64_t ceil_div(int64_t dividend, int64_t divisor) { return -floor_div(-dividend, divisor); }

// samples coded exactly: runs of two or more equal values, literal groups for the rest
std::vector<Segment> exact_segments(int32_t start, const int32_t* signal, size_t count) {
  std::vector<Segment> segments;
  std::vector<int32_t> deltas;
  uint32_t value = static_cast<uint32_t>(start);
  auto flush = [&]() {
    if (!deltas.empty()) segments.push_back(literal_segment(deltas));
    deltas.clear();
  };

  size_t i = 0;
  while (i < count) {
    size_t run = 1;
    while (i + run < count && run < kMaxCount && signal[i + run] == signal[i]) ++run;
    int32_t delta = static_cast<int32_t>(static_cast<uint32_t>(signal[i]) - value);
    value = static_cast<uint32_t>(signal[i]);
    if (run >= 2) {
      flush();
      segments.push_back(run_segment(delta, static_cast<uint32_t>(run)));
    } else {
      deltas.push_back(delta);
      if (deltas.size() == kMaxCount) flush();
    }
    i += run;
  }
  flush();
  return segments;
}

size_t exact_bytes(int32_t start, const int32_t* signal, size_t count) {
  size_t bytes = 0;
  for (const Segment& segment : exact_segments(start, signal, count)) bytes += segment_bytes(segment, 0);
  return bytes;
}

}  // namespace

// every line is anchored at the current value, so the door is the range of integer slopes that keep
// each sample so far within deviation, and it only narrows as the line grows
std::vector<Segment> swinging_door_segments(int32_t start, const std::vector<int32_t>& signal,
                                            uint32_t deviation) {
  std::vector<Segment> segments;
  std::vector<int32_t> pending;
  int32_t pending_start = start;
  int64_t value = start;
  auto flush = [&]() {
    std::vector<Segment> exact = exact_segments(pending_start, pending.data(), pending.size());
    segments.insert(segments.end(), exact.begin(), exact.end());
    pending.clear();
  };

  size_t position = 0;
  while (position < signal.size()) {
    // widest door
    int64_t low = kIntMin;
    int64_t high = kIntMax;
    size_t length = 0;
    for (size_t k = 1; position + k <= signal.size() && k <= kMaxCount; ++k) {
      int64_t sample = signal[position + k - 1];
      int64_t top = std::min(kIntMax, sample + static_cast<int64_t>(deviation));
      int64_t bottom = std::max(kIntMin, sample - static_cast<int64_t>(deviation));
      int64_t next_low = std::max(low, ceil_div(bottom - value, static_cast<int64_t>(k)));
      int64_t next_high = std::min(high, floor_div(top - value, static_cast<int64_t>(k)));
      if (next_low > next_high) break;
      low = next_low;
      high = next_high;
      length = k;
    }

    // slope that ends nearest the signal, kept only when shorter than the exact code
    if (length > 0) {
      int64_t span = static_cast<int64_t>(length);
      int64_t rise = signal[position + length - 1] - value;
      int64_t slope = std::clamp(floor_div(2 * rise + span, 2 * span), low, high);
      Segment line = linear_segment(static_cast<int32_t>(slope), static_cast<uint32_t>(length));
      if (segment_bytes(line, 0) < exact_bytes(static_cast<int32_t>(value), &signal[position], length)) {
        flush();
        segments.push_back(line);
        value += span * slope;
        pending_start = static_cast<int32_t>(value);
        position += length;
        continue;
      }
    }

    // no line pays, so the equal samples here go out exactly
    size_t run = 1;
    while (position + run < signal.size() && run < kMaxCount && signal[position + run] == signal[position]) ++run;
    if (pending.empty()) pending_start = static_cast<int32_t>(value);
    pending.insert(pending.end(), signal.begin() + position, signal.begin() + position + run);
    value = signal[position];
    position += run;
  }
  flush();
  return segments;
}

}  // namespace mcs
