#include <algorithm>
#include <cmath>
#include <cstring>

#include "mcs_model.h"

namespace mcs {

namespace {

uint64_t round_up32(uint64_t value) { return (value + 31) & ~31ull; }


uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof(bits));
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof(value));
  return value;
}

// values an XOR group emits, from its codes when it has any
std::vector<uint32_t> xor_values(const Segment& segment, uint32_t value) {
  if (segment.codes.empty()) return segment.values;
  std::vector<uint32_t> values;
  uint8_t lead = 0;
  uint8_t len = 0;
  for (const XorCode& code : segment.codes) {
    if (code.kind == XorCode::NewWindow) {
      lead = code.lead;
      len = code.len;
    }
    value ^= xor_pattern(code, lead, code.kind == XorCode::Repeat ? len : code.len);
    values.push_back(value);
  }
  return values;
}

// a sample of a literal group that keeps the previous value, when XOR groups are on
constexpr double kHoldProbability = 0.3;

// block shapes make_archive asks for
enum class Shape { Normal, ManySamples, FullPayload };

class Generator {
 public:
  Generator(std::mt19937_64& rng, const ArchiveSpec& spec) : rng_(rng), spec_(spec) {}

  // next value as a bit pattern, a random walk with the odd special value
  uint32_t next_value(uint32_t current) {
    if (!spec_.value_int && chance(spec_.special_value_probability)) {
      static const uint32_t kSpecial[] = {0x7FC00000u, 0xFFC00001u, 0x7F800001u, 0x7F800000u,
                                          0xFF800000u, 0x80000000u, 0x00000000u, 0xFFFFFFFFu};
      return kSpecial[uniform(0, sizeof(kSpecial) / sizeof(kSpecial[0]) - 1)];
    }
    unsigned bits = static_cast<unsigned>(uniform(0, delta_bits()));
    int64_t magnitude = static_cast<int64_t>(uniform(0, (1ull << bits) - 1));
    if (spec_.value_int) {
      int64_t sign = chance(0.5) ? -1 : 1;
      return static_cast<uint32_t>(static_cast<int64_t>(static_cast<int32_t>(current)) + sign * magnitude);
    }
    float value = bits_float(current);
    if (std::isnan(value) || std::isinf(value) || std::fabs(value) > 1e30f) value = 0.0f;
    float change = static_cast<float>(magnitude) / 64.0f;
    value += chance(0.5) ? -change : change;
    return float_bits(value);
  }

  // a straight line from value with noise up to the deviation, kept inside the 32-bit range
  std::vector<int32_t> ramp(uint32_t value, uint32_t left) {
    double mean = std::max(1.0, 8.0 * spec_.mean_run_bytes);
    std::geometric_distribution<uint32_t> ramp_length(1.0 / mean);
    int64_t count = std::min<int64_t>(2 + ramp_length(rng_), left);
    int64_t start = static_cast<int32_t>(value);
    int64_t slope = static_cast<int64_t>(uniform(0, (1ull << uniform(0, delta_bits())) - 1));
    if (chance(0.5)) slope = -slope;
    int64_t end = start + count * slope;
    if (end < INT32_MIN || end > INT32_MAX) slope = -slope;
    end = start + count * slope;
    if (end < INT32_MIN || end > INT32_MAX) slope = 0;
    bool noisy = chance(0.5);
    int64_t deviation = spec_.linear_deviation;

    std::vector<int32_t> signal;
    for (int64_t k = 1; k <= count; ++k) {
      int64_t sample = start + k * slope;
      if (noisy) sample += static_cast<int64_t>(uniform(0, 2 * deviation)) - deviation;
      sample = std::min<int64_t>(INT32_MAX, std::max<int64_t>(INT32_MIN, sample));
      signal.push_back(static_cast<int32_t>(sample));
    }
    return signal;
  }

  std::vector<Segment> block(uint32_t sample_limit, size_t byte_limit, Shape shape, uint32_t& value) {
    xor_block_ = spec_.xor_groups && !spec_.value_int && chance(spec_.xor_block_probability);
    linear_block_ = spec_.linear_segments && spec_.value_int && chance(spec_.linear_block_probability);
    std::vector<Segment> segments;
    size_t bytes = 1;
    uint32_t samples = 0;

    // leave at least two bytes when padding to an exact length, because no filler is one byte long
    size_t fill_limit = shape == Shape::FullPayload ? byte_limit - 2 : byte_limit;
    auto add = [&](Segment segment) {
      if (chance(spec_.padding_probability)) segment.varint_padding = static_cast<uint8_t>(uniform(1, 9));
      size_t size = segment_bytes(segment, value);
      if (bytes + size > fill_limit) return false;
      bytes += size;
      segments.push_back(segment);
      return true;
    };

    auto advance = [&](const Segment& segment) {
      if (segment.kind == Segment::Literal) {
        for (int32_t delta : segment.deltas) value += static_cast<uint32_t>(delta);
        samples += segment.count;
      } else if (segment.kind == Segment::Xor) {
        value = xor_values(segment, value).back();
        samples += segment.count;
      } else if (segment.kind == Segment::Run) {
        value += static_cast<uint32_t>(segment.delta);
        samples += segment.count;
      } else if (segment.kind == Segment::Linear) {
        value += static_cast<uint32_t>(segment.slope) * segment.count;
        samples += segment.count;
      }
    };

    if (chance(0.5)) add(quality_segment(random_quality()));
    while (samples < sample_limit) {
      uint32_t left = sample_limit - samples;
      Segment segment;
      std::vector<int32_t> signal;
      double pick = uniform_real();
      if (pick < spec_.step_change_probability) {
        segment = step_segment(random_step());
      } else if (pick < spec_.step_change_probability + spec_.quality_change_probability) {
        segment = quality_segment(random_quality());
      } else if (linear_block_ && shape != Shape::FullPayload && chance(spec_.linear_probability)) {
        signal = ramp(value, left);
      } else if (shape == Shape::FullPayload || chance(spec_.literal_probability)) {
        uint32_t group = static_cast<uint32_t>(uniform(1, std::max<uint32_t>(1, spec_.max_literal_group)));
        group = std::min(group, left);
        bool xor_group = xor_block_;
        std::vector<int32_t> deltas;
        std::vector<uint32_t> values;
        uint32_t walk = value;
        for (uint32_t i = 0; i < group; ++i) {
          uint32_t next = xor_group && chance(kHoldProbability) ? walk : next_value(walk);
          deltas.push_back(static_cast<int32_t>(next - walk));
          values.push_back(next);
          walk = next;
        }
        segment = literal_segment(deltas);
        if (xor_group) {
          Segment coded = xor_code_segment(choose_xor_codes(value, values));
          if (segment_bytes(coded, value) < segment_bytes(segment, value)) segment = coded;
        }
      } else {
        uint32_t count;
        if (shape == Shape::ManySamples) {
          count = static_cast<uint32_t>(uniform(1000, 20000));
        } else {
          double mean = std::max(1.0, 4.0 * spec_.mean_run_bytes);
          std::geometric_distribution<uint32_t> run_length(1.0 / mean);
          count = 1 + run_length(rng_);
        }
        count = std::min(count, left);
        segment = run_segment(static_cast<int32_t>(next_value(value) - value), count);
      }

      // in a linear block every stretch of samples goes through the swinging-door encoder
      if (linear_block_ && signal.empty()) signal = stretch_signal(segment, value);
      if (signal.empty()) {
        if (!add(segment)) break;
        advance(segment);
        continue;
      }
      bool full = false;
      for (const Segment& coded : swinging_door_segments(static_cast<int32_t>(value), signal,
                                                         spec_.linear_deviation)) {
        full = !add(coded);
        if (full) break;
        advance(coded);
      }
      if (full) break;
    }

    // every block holds at least one sample
    if (samples == 0) {
      Segment first = run_segment(0, 1);
      segments.push_back(first);
      bytes += segment_bytes(first, value);
    }

    // step changes after the last sample change nothing, so they pad to an exact length
    if (shape == Shape::FullPayload) {
      while (bytes < byte_limit) {
        size_t gap = byte_limit - bytes;
        size_t size = std::min<size_t>(gap, 11);
        if (gap - size == 1) size = 10;
        Segment filler = step_segment(1);
        filler.varint_padding = static_cast<uint8_t>(size - 2);
        segments.push_back(filler);
        bytes += size;
      }
    }
    segments.push_back(end_segment());
    return segments;
  }

  uint64_t random_step() {
    if (chance(0.1)) return uniform(1, 3);
    if (chance(0.05)) return uniform(1ull << 20, 1ull << 24);
    return uniform(1, 2 * std::max<uint64_t>(1, spec_.mean_step));
  }

  uint8_t random_quality() { return static_cast<uint8_t>(uniform(spec_.quality_low, spec_.quality_high)); }

  bool chance(double probability) { return probability > 0 && uniform_real() < probability; }
  double uniform_real() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  uint64_t uniform(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng_);
  }

 private:
  unsigned delta_bits() {
    double bits = 7.0 * std::max(0.0, spec_.mean_run_bytes - 2.0);
    return static_cast<unsigned>(std::min(31.0, std::max(1.0, bits)));
  }

  // samples of a run or literal group, empty for any other segment
  static std::vector<int32_t> stretch_signal(const Segment& segment, uint32_t value) {
    std::vector<int32_t> signal;
    if (segment.kind == Segment::Run) {
      value += static_cast<uint32_t>(segment.delta);
      signal.assign(segment.count, static_cast<int32_t>(value));
    } else if (segment.kind == Segment::Literal) {
      for (int32_t delta : segment.deltas) {
        value += static_cast<uint32_t>(delta);
        signal.push_back(static_cast<int32_t>(value));
      }
    }
    return signal;
  }

  std::mt19937_64& rng_;
  const ArchiveSpec& spec_;
  bool xor_block_ = false;
  bool linear_block_ = false;
};

}  // namespace

std::vector<DecodedSample> expand_segments(const std::vector<Segment>& segments, uint64_t base_time,
                                           uint8_t start_quality) {
  std::vector<DecodedSample> samples;
  uint32_t value = 0;
  uint64_t time = base_time;
  uint64_t step = 1;
  uint8_t quality = start_quality;
  for (const Segment& segment : segments) {
    switch (segment.kind) {
      case Segment::Run:
        value += static_cast<uint32_t>(segment.delta);
        for (uint32_t i = 0; i < segment.count; ++i) {
          samples.push_back({time, value, quality, step});
          time += step;
        }
        break;
      case Segment::Literal:
        for (int32_t delta : segment.deltas) {
          value += static_cast<uint32_t>(delta);
          samples.push_back({time, value, quality, step});
          time += step;
        }
        break;
      case Segment::Xor:
        for (uint32_t next : xor_values(segment, value)) {
          value = next;
          samples.push_back({time, value, quality, step});
          time += step;
        }
        break;
      case Segment::Linear:
        for (uint32_t k = 1; k <= segment.count; ++k) {
          samples.push_back({time, value + static_cast<uint32_t>(segment.slope) * k, quality, step});
          time += step;
        }
        value += static_cast<uint32_t>(segment.slope) * segment.count;
        break;
      case Segment::Step: step = segment.step; break;
      case Segment::Quality: quality = segment.quality; break;
      case Segment::End: return samples;
    }
  }
  return samples;
}

Header summarize_block(const std::vector<Segment>& segments, uint64_t base_time, bool value_int,
                       uint8_t start_quality) {
  // lowest quality first, since samples ahead of any change take it
  bool early = false;
  bool changed = false;
  int lowest = 256;
  uint8_t current = 0;
  for (const Segment& segment : segments) {
    if (segment.kind == Segment::End) break;
    if (segment.kind == Segment::Quality) {
      changed = true;
      current = segment.quality;
    } else if (segment.kind == Segment::Run || segment.kind == Segment::Literal || segment.kind == Segment::Xor ||
               segment.kind == Segment::Linear) {
      bool emits = segment.kind == Segment::Run || segment.kind == Segment::Linear ? segment.count != 0
                   : segment.kind == Segment::Literal                              ? !segment.deltas.empty()
                                                      : !segment.codes.empty() || !segment.values.empty();
      if (!emits) continue;
      if (!changed) early = true;
      if (changed) lowest = std::min<int>(lowest, current);
    }
  }
  if (early) lowest = std::min<int>(lowest, start_quality);
  if (lowest > 255) lowest = start_quality;

  Header h;
  h.base_time = base_time;
  h.value_type = value_int ? 1 : 0;
  h.quality_low = static_cast<uint8_t>(lowest);
  h.quality_high = h.quality_low;
  std::vector<DecodedSample> samples = expand_segments(segments, base_time, h.quality_low);
  h.sample_count = static_cast<uint32_t>(samples.size());
  for (size_t i = 0; i < samples.size(); ++i) {
    const DecodedSample& sample = samples[i];
    uint32_t key = value_key(value_int, sample.value);
    if (i == 0 || key < value_key(value_int, h.min_value)) h.min_value = sample.value;
    if (i == 0 || key > value_key(value_int, h.max_value)) h.max_value = sample.value;
    h.quality_high = std::max(h.quality_high, sample.quality);
  }
  return h;
}

std::vector<Segment> random_segments(std::mt19937_64& rng, const ArchiveSpec& spec, uint32_t samples) {
  Generator generator(rng, spec);
  uint32_t value = 0;
  return generator.block(samples, ~size_t{0}, Shape::Normal, value);
}

void Archive::store(Memory& mem) const {
  for (size_t k = 0; k < headers.size(); ++k) {
    uint8_t bytes[kHeaderBytes];
    write_header(bytes, headers[k]);
    mem.write(directory_addr + 64 * k, kHeaderBytes, bytes);
  }
  for (size_t k = 0; k < payloads.size(); ++k) {
    mem.write(window_base + headers[k].payload_offset, payloads[k].size(), payloads[k].data());
  }
}

void Archive::repack() {
  uint64_t offset = round_up32(directory_addr + 64 * headers.size() - window_base);
  for (size_t k = 0; k < headers.size(); ++k) {
    headers[k].payload_offset = offset;
    headers[k].payload_length = static_cast<uint32_t>(payloads[k].size());
    offset = round_up32(offset + payloads[k].size());
    seal_header(headers[k], payloads[k].data(), headers[k].payload_length);
  }
  window_size = offset + window_slack;
}

void Archive::describe(Job& job) const {
  job.tag = tag;
  job.value_int = value_int;
  job.window_base = window_base;
  job.window_size = window_size;
  job.directory_addr = directory_addr;
  job.block_count = static_cast<uint32_t>(headers.size());
}

Archive make_archive(const ArchiveSpec& spec, uint64_t seed) {
  std::mt19937_64 rng(seed);
  Generator generator(rng, spec);
  Archive archive;
  archive.window_base = spec.window_base;
  archive.directory_addr = spec.directory_addr;
  archive.window_slack = spec.window_slack;
  archive.value_int = spec.value_int;
  archive.tag = spec.tag;

  uint32_t value = 0;
  uint64_t base = spec.first_base_time;
  for (uint32_t k = 0; k < spec.blocks; ++k) {
    Shape shape = Shape::Normal;
    uint32_t sample_limit = kMaxSamples;
    size_t byte_limit = static_cast<size_t>(generator.uniform(
        std::max<uint64_t>(8, spec.mean_payload_bytes / 2), std::max<uint64_t>(8, spec.mean_payload_bytes * 3 / 2)));
    byte_limit = std::min<size_t>(byte_limit, kMaxPayloadBytes);
    if (generator.chance(spec.large_block_probability)) {
      shape = generator.chance(0.5) ? Shape::ManySamples : Shape::FullPayload;
      byte_limit = kMaxPayloadBytes;
    }

    std::vector<Segment> segments = generator.block(sample_limit, byte_limit, shape, value);
    uint8_t start_quality = generator.random_quality();
    Header h = summarize_block(segments, base, spec.value_int, start_quality);
    h.tag = spec.tag;
    std::vector<DecodedSample> samples = expand_segments(segments, base, h.quality_low);

    archive.headers.push_back(h);
    archive.payloads.push_back(encode_segments(segments));
    archive.xor_blocks.push_back(holds_xor(segments));
    archive.linear_blocks.push_back(holds_linear(segments));
    archive.segments.push_back(std::move(segments));

    // next base: right after the last sample, inside its step, or after a gap
    const DecodedSample& last = samples.back();
    uint64_t after = last.time + last.step;
    double pick = generator.uniform_real();
    if (generator.chance(spec.long_gap_probability)) {
      base = after + generator.uniform(1ull << 20, 1ull << 40);
    } else if (pick < 0.6) {
      base = after;
    } else if (pick < 0.8 || last.step == 1) {
      base = after + generator.uniform(1, 1000);
    } else {
      base = last.time + generator.uniform(1, last.step - 1);
    }
  }
  archive.repack();
  return archive;
}

uint64_t archive_end(const Archive& archive) {
  size_t last = archive.headers.size() - 1;
  const Header& h = archive.headers[last];
  std::vector<DecodedSample> samples = expand_segments(archive.segments[last], h.base_time, h.quality_low);
  return samples.back().time + samples.back().step;
}

ArchivePair make_archive_pair(const PairSpec& spec, uint64_t seed) {
  ArchivePair pair;
  pair.a = make_archive(spec.a, seed);

  ArchiveSpec b_spec = spec.b;
  int64_t first = static_cast<int64_t>(pair.a.headers.front().base_time) + spec.b_shift;
  b_spec.first_base_time = static_cast<uint64_t>(std::max<int64_t>(0, first));
  std::mt19937_64 rng(seed ^ 0x5bd1e9955bd1e995ull);
  pair.b = make_archive(b_spec, rng());
  Archive& b = pair.b;

  // gaps move every later block by the same amount, so the archive stays in time order
  uint64_t moved = 0;
  std::uniform_real_distribution<double> share(0.0, 1.0);
  for (size_t k = 1; k < b.headers.size(); ++k) {
    if (spec.b_gap_probability > 0 && share(rng) < spec.b_gap_probability) {
      moved += std::uniform_int_distribution<uint64_t>(spec.b_gap_min, spec.b_gap_max)(rng);
    }
    b.headers[k].base_time += moved;
  }

  if (spec.b_fit_to_a) {
    uint64_t a_span = archive_end(pair.a) - pair.a.headers.front().base_time;
    uint64_t b_first = b.headers.front().base_time;
    uint64_t b_span = archive_end(b) - b_first;
    uint64_t scale = b_span >= a_span ? 1 : std::min<uint64_t>(a_span / b_span + 1, 1ull << 20);
    if (scale > 1) {
      for (size_t k = 0; k < b.headers.size(); ++k) {
        std::vector<Segment> segments = {step_segment(scale)};
        for (Segment segment : b.segments[k]) {
          if (segment.kind == Segment::Step) segment.step *= scale;
          segments.push_back(segment);
        }
        b.segments[k] = segments;
        b.payloads[k] = encode_segments(segments);
        b.headers[k].base_time = b_first + scale * (b.headers[k].base_time - b_first);
      }
    }
  }

  if (spec.b_cut_to_a) {
    uint64_t limit = archive_end(pair.a) + spec.b_tail;
    size_t keep = 1;
    while (keep < b.headers.size() && b.headers[keep].base_time <= limit) ++keep;
    b.headers.resize(keep);
    b.payloads.resize(keep);
    b.segments.resize(keep);
    b.xor_blocks.resize(keep);
    b.linear_blocks.resize(keep);
  }
  b.repack();
  return pair;
}

}  // namespace mcs

namespace mcs {

ArchiveSpec fuzz_corpus_spec(uint32_t blocks, bool xor_groups) {
  ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = 256;
  spec.value_int = !xor_groups;
  spec.xor_groups = xor_groups;
  if (xor_groups) {
    spec.special_value_probability = 0.02;
    spec.xor_block_probability = 0.5;
  } else {
    spec.linear_segments = true;
    spec.linear_block_probability = 0.5;
  }
  return spec;
}

}  // namespace mcs
