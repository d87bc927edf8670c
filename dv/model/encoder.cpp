#include "mcs_model.h"

namespace mcs {

namespace {

constexpr unsigned kDeltaBytes = 5;
constexpr unsigned kCountBytes = 3;
constexpr unsigned kStepBytes = 10;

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

std::vector<uint8_t> encode_segments(const std::vector<Segment>& segments) {
  std::vector<uint8_t> out;
  for (const Segment& segment : segments) {
    unsigned padding = segment.varint_padding;
    switch (segment.kind) {
      case Segment::Run:
        out.push_back(kTagRun);
        append_varint(out, zigzag(segment.delta), padding, kDeltaBytes);
        append_varint(out, segment.count, padding, kCountBytes);
        break;
      case Segment::Literal:
        out.push_back(kTagLiteral);
        append_varint(out, segment.count, padding, kCountBytes);
        for (int32_t delta : segment.deltas) append_varint(out, zigzag(delta), padding, kDeltaBytes);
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

}  // namespace mcs
