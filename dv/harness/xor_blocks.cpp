#include "xor_blocks.h"

#include <algorithm>
#include <cmath>
#include <cstring>

#include "cover.h"
#include "scenario.h"

namespace tb {

namespace {

constexpr uint32_t kBeatBits = 8 * mcs::kBeatBytes;

uint32_t low_mask(unsigned bits) { return bits >= 32 ? ~0u : (1u << bits) - 1; }

class BitWriter {
 public:
  explicit BitWriter(std::vector<uint8_t>& out) : out_(out), bit_(8 * uint32_t(out.size())) {}

  // bit j of the field is bit j of value
  void field(uint32_t value, unsigned bits) {
    for (unsigned j = 0; j < bits; ++j) put((value >> j) & 1);
  }

  void put(unsigned bit) {
    if (bit_ % 8 == 0) out_.push_back(0);
    if (bit) out_.back() |= uint8_t(1u << (bit_ % 8));
    ++bit_;
  }

  uint32_t position() const { return bit_; }

 private:
  std::vector<uint8_t>& out_;
  uint32_t bit_;
};

uint32_t float_pattern(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float pattern_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

// a slowly moving float in steps of 1/16, with the odd special value
uint32_t walk_float(Random& random, uint32_t current, double special) {
  static const uint32_t kSpecial[] = {0x7fc00000u, 0xffc00001u, 0x7f800000u, 0xff800000u,
                                      0x80000000u, 0x00000000u, 0x00000001u, 0x807fffffu};
  if (random.chance(special)) return kSpecial[random.below(8)];
  float value = pattern_float(current);
  if (!std::isfinite(value) || std::fabs(value) > 1e6f || std::fabs(value) < 1.0f) value = 20.0f;
  float change = float(random.range(1, 16)) / 16.0f;
  value += random.chance(0.5) ? change : -change;
  return float_pattern(value);
}

}  // namespace

XorCode repeat_code() { return XorCode(); }

XorCode reuse_code(uint8_t len, uint32_t bits) {
  XorCode code;
  code.kind = XorCode::Reuse;
  code.len = len;
  code.bits = bits & low_mask(len);
  return code;
}

XorCode window_code(uint8_t lead, uint8_t len, uint32_t bits) {
  XorCode code;
  code.kind = XorCode::Window;
  code.lead = lead;
  code.len = len;
  code.bits = bits & low_mask(len);
  return code;
}

unsigned code_bits(const XorCode& code) {
  switch (code.kind) {
    case XorCode::Repeat: return 1;
    case XorCode::Reuse: return 2 + code.len;
    default: return 12 + (code.raw_len ? code.len + 1u : code.len);
  }
}

uint32_t code_pattern(const XorCode& code, uint8_t lead, uint8_t len) {
  if (code.kind == XorCode::Repeat) return 0;
  return (code.bits & low_mask(len)) << (32 - lead - len);
}

Piece piece(const mcs::Segment& segment) {
  Piece out;
  out.kind = Piece::Segment;
  out.segment = segment;
  return out;
}

Piece piece(const XorGroup& group) {
  Piece out;
  out.kind = Piece::Group;
  out.group = group;
  return out;
}

Piece raw_piece(const std::vector<uint8_t>& bytes) {
  Piece out;
  out.kind = Piece::Raw;
  out.raw = bytes;
  return out;
}

EncodedBlock encode_plan(const XorPlan& plan, bool value_int) {
  EncodedBlock block;
  std::vector<uint8_t>& out = block.payload;

  // intended samples, those ahead of the first quality change marked early
  bool tracking = true;
  bool changed = false;
  uint32_t value = 0;
  uint64_t time = plan.base_time;
  uint64_t step = 1;
  uint8_t quality = plan.start_quality;
  std::vector<bool> early;
  auto emit = [&](uint64_t count) {
    for (uint64_t i = 0; i < count; ++i) {
      block.samples.push_back({time, value, quality, step});
      early.push_back(!changed);
      time += step;
    }
  };

  // codes of the group in which tracking stopped, which the header's count must still cover
  uint64_t untracked = 0;
  uint32_t group_index = 0;
  for (const Piece& part : plan.pieces) {
    if (part.kind == Piece::Raw) {
      out.insert(out.end(), part.raw.begin(), part.raw.end());
      continue;
    }
    if (part.kind == Piece::Segment) {
      std::vector<uint8_t> bytes = mcs::encode_segments({part.segment});
      out.insert(out.end(), bytes.begin(), bytes.end());
      if (!tracking) continue;
      const mcs::Segment& segment = part.segment;
      switch (segment.kind) {
        case mcs::Segment::Run:
          value += uint32_t(segment.delta);
          emit(segment.count);
          break;
        case mcs::Segment::Literal:
          for (int32_t delta : segment.deltas) {
            value += uint32_t(delta);
            emit(1);
          }
          break;
        case mcs::Segment::Step: step = segment.step; break;
        case mcs::Segment::Quality:
          quality = segment.quality;
          changed = true;
          break;
        case mcs::Segment::End: tracking = false; break;
      }
      continue;
    }

    // xor group
    const XorGroup& group = part.group;
    GroupSite site;
    site.offset = uint32_t(out.size());
    out.push_back(mcs::kTagXor);
    uint64_t count = group.count < 0 ? group.codes.size() : uint64_t(group.count);
    mcs::append_varint(out, count, group.count_padding, 3);
    BitWriter writer(out);
    site.first_bit = writer.position();
    bool has_window = false;
    uint8_t lead = 0;
    uint8_t len = 0;
    bool string_open = false;
    RepeatString string{RepeatString::Code, 0, 0, group_index, 0};
    uint64_t coded = 0;
    bool tracked_group = tracking;
    for (const XorCode& code : group.codes) {
      uint32_t at = writer.position();
      block.codes.push_back({at, code_bits(code), code.kind, group_index});
      if (code.kind == XorCode::Repeat) {
        if (string_open && at / kBeatBits != string.first_bit / kBeatBits) {
          string.end = RepeatString::Beat;
          block.strings.push_back(string);
          string_open = false;
        }
        if (!string_open) {
          string = {RepeatString::Code, at, 0, group_index, uint32_t(block.samples.size())};
          string_open = true;
        }
        ++string.codes;
        writer.put(0);
      } else {
        if (string_open) {
          string.end = RepeatString::Code;
          block.strings.push_back(string);
          string_open = false;
        }
        writer.put(1);
        if (code.kind == XorCode::Reuse) {
          writer.put(0);
          writer.field(code.bits, code.len);
          if (!has_window) tracking = false;
        } else {
          writer.put(1);
          writer.field(code.lead, 5);
          writer.field(code.raw_len ? code.len : uint32_t(code.len - 1), 5);
          unsigned meaningful = code.raw_len ? code.len + 1u : code.len;
          writer.field(code.bits, std::min(meaningful, 32u));
          has_window = true;
          lead = code.lead;
          len = code.raw_len ? uint8_t(code.len + 1) : code.len;
          if (lead + len > 32) tracking = false;
        }
      }
      if (tracking) {
        value ^= code_pattern(code, lead, len);
        emit(1);
        ++coded;
      }
    }
    if (tracked_group && !tracking && count > coded) untracked = count - coded;
    if (string_open) {
      string.end = RepeatString::Count;
      block.strings.push_back(string);
    }
    site.end_bit = writer.position();
    for (unsigned j = 0; writer.position() % 8 != 0; ++j) writer.put((group.pad >> j) & 1);
    site.end_offset = uint32_t(out.size());
    block.groups.push_back(site);
    ++group_index;
  }

  // header fields that follow from the samples
  int lowest = 256;
  bool any_early = false;
  for (size_t i = 0; i < block.samples.size(); ++i) {
    if (early[i]) {
      any_early = true;
    } else {
      lowest = std::min<int>(lowest, block.samples[i].quality);
    }
  }
  if (any_early || lowest > 255) lowest = std::min<int>(lowest, plan.start_quality);
  mcs::Header& header = block.header;
  header.base_time = plan.base_time;
  header.value_type = value_int ? 1 : 0;
  header.quality_low = uint8_t(lowest);
  header.quality_high = uint8_t(lowest);
  header.sample_count = uint32_t(std::min<uint64_t>(block.samples.size() + untracked, mcs::kMaxSamples));
  for (size_t i = 0; i < block.samples.size(); ++i) {
    mcs::DecodedSample& sample = block.samples[i];
    if (early[i]) sample.quality = uint8_t(lowest);
    uint32_t key = mcs::value_key(value_int, sample.value);
    if (i == 0 || key < mcs::value_key(value_int, header.min_value)) header.min_value = sample.value;
    if (i == 0 || key > mcs::value_key(value_int, header.max_value)) header.max_value = sample.value;
    header.quality_high = std::max(header.quality_high, sample.quality);
  }
  header.payload_length = uint32_t(out.size());
  return block;
}

uint64_t plan_end(const XorPlan& plan) {
  EncodedBlock block = encode_plan(plan);
  if (block.samples.empty()) return plan.base_time + 1;
  return block.samples.back().time + block.samples.back().step;
}

void chain_plans(std::vector<XorPlan>& plans, uint64_t first, uint64_t gap) {
  uint64_t base = first;
  for (XorPlan& plan : plans) {
    plan.base_time = base;
    base = plan_end(plan) + gap;
  }
}

mcs::Archive xor_archive(const std::vector<XorPlan>& plans, std::vector<EncodedBlock>& blocks,
                         uint64_t window_base, bool value_int, uint32_t tag) {
  mcs::Archive archive;
  archive.value_int = value_int;
  archive.tag = tag;
  archive.window_base = window_base;
  archive.directory_addr = window_base;
  blocks.clear();
  for (const XorPlan& plan : plans) {
    EncodedBlock block = encode_plan(plan, value_int);
    mcs::Header header = block.header;
    header.magic = mcs::kBlockMagic;
    header.tag = tag;
    archive.headers.push_back(header);
    archive.payloads.push_back(block.payload);
    blocks.push_back(std::move(block));
  }
  archive.repack();
  return archive;
}

XorCode XorWriter::next(uint32_t target) {
  uint32_t pattern = value_ ^ target;
  value_ = target;
  if (pattern == 0) return repeat_code();
  uint8_t lead = uint8_t(__builtin_clz(pattern));
  uint8_t trail = uint8_t(__builtin_ctz(pattern));
  uint8_t need = uint8_t(32 - lead - trail);
  if (has_window_ && lead_ <= lead && lead_ + len_ >= 32 - trail) {
    return reuse_code(len_, pattern >> (32 - lead_ - len_));
  }
  has_window_ = true;
  lead_ = lead;
  len_ = need;
  return window_code(lead, need, pattern >> trail);
}

XorGroup XorWriter::group(const std::vector<uint32_t>& targets) {
  start_group();
  XorGroup out;
  for (uint32_t target : targets) out.codes.push_back(next(target));
  return out;
}

XorPlan random_xor_plan(Random& random, const XorMix& mix, uint32_t& level) {
  XorPlan plan;
  XorWriter writer(0);
  uint32_t samples = 0;
  uint64_t step = random.range(1, 2000);
  plan.pieces.push_back(piece(mcs::step_segment(step)));
  if (random.chance(0.5)) plan.pieces.push_back(piece(mcs::quality_segment(uint8_t(random.below(256)))));
  while (samples < mix.target_samples) {
    uint32_t left = mix.target_samples - samples;
    double pick = double(random.below(1000000)) / 1000000.0;
    if (pick < mix.step_probability) {
      plan.pieces.push_back(piece(mcs::step_segment(random.range(1, 2000))));
      continue;
    }
    pick -= mix.step_probability;
    if (pick < mix.quality_probability) {
      plan.pieces.push_back(piece(mcs::quality_segment(uint8_t(random.below(256)))));
      continue;
    }
    pick -= mix.quality_probability;
    uint32_t value = writer.value();
    if (pick < mix.xor_probability) {
      uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, mix.max_group)));
      std::vector<uint32_t> targets;
      for (uint32_t i = 0; i < count; ++i) {
        if (!random.chance(mix.repeat_probability)) level = walk_float(random, level, mix.special_probability);
        targets.push_back(level);
      }
      plan.pieces.push_back(piece(writer.group(targets)));
      samples += count;
      continue;
    }
    pick -= mix.xor_probability;
    if (pick < mix.literal_probability) {
      uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, 32)));
      std::vector<int32_t> deltas;
      for (uint32_t i = 0; i < count; ++i) {
        level = walk_float(random, level, mix.special_probability);
        deltas.push_back(int32_t(level - value));
        value = level;
      }
      plan.pieces.push_back(piece(mcs::literal_segment(deltas)));
      writer.set_value(value);
      samples += count;
      continue;
    }
    uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, 50)));
    level = walk_float(random, level, mix.special_probability);
    plan.pieces.push_back(piece(mcs::run_segment(int32_t(level - value), count)));
    writer.set_value(level);
    samples += count;
  }
  plan.pieces.push_back(piece(mcs::end_segment()));
  return plan;
}

void XorStats::add(const EncodedBlock& block) {
  groups += block.groups.size();
  for (const CodeSite& code : block.codes) {
    ++codes[code.kind];
    code_bits += code.bits;
    ++length_histogram[std::min<uint32_t>(code.bits, 44)];
  }
  for (const RepeatString& string : block.strings) {
    ++strings;
    string_codes += string.codes;
    ++strings_by_end[string.end];
    longest_string = std::max<uint64_t>(longest_string, string.codes);
  }
}

void cover_block(const EncodedBlock& block) {
  static const char* const kKinds[] = {"xor_code_repeat", "xor_code_reuse", "xor_code_window"};
  static const char* const kEnds[] = {"xor_repeat_end_code", "xor_repeat_end_count",
                                      "xor_repeat_end_beat"};
  for (const CodeSite& code : block.codes) cover(kKinds[code.kind]);
  for (const RepeatString& string : block.strings) {
    cover(kEnds[string.end]);
    if (string.codes > 32) cover("xor_repeat_over_32");
  }
}

void check_model_samples(Checks& checks, const mcs::Archive& archive,
                         const std::vector<EncodedBlock>& blocks,
                         const std::vector<uint32_t>& indices) {
  for (uint32_t k : indices) {
    const mcs::Header& header = archive.headers[k];
    mcs::BlockInfo info = block_info(header, archive.value_int);
    if (k + 1 < archive.headers.size() && archive.headers[k + 1].base_time > header.base_time) {
      info.has_next = true;
      info.next_bound = archive.headers[k + 1].base_time;
    }
    mcs::DecodeResult result = mcs::decode_block(archive.payloads[k].data(), header.payload_length,
                                                 info, mcs::kNoBadOffset, true);
    const std::vector<mcs::DecodedSample>& want = blocks[k].samples;
    bool same = result.samples.size() == want.size();
    for (size_t i = 0; same && i < want.size(); ++i) {
      const mcs::DecodedSample& a = result.samples[i];
      const mcs::DecodedSample& b = want[i];
      same = a.time == b.time && a.value == b.value && a.quality == b.quality && a.step == b.step;
    }
    checks.check(result.status == mcs::kStatusOk && same,
                 format("model decode of block %u: %s at %u, %zu samples, planned %zu (test "
                        "construction)",
                        k, mcs::status_name(result.status), result.offset, result.samples.size(),
                        want.size()));
  }
}

}  // namespace tb
