#include <algorithm>

#include "mcs_model.h"

namespace mcs {

namespace {

class PieceDrawer {
 public:
  PieceDrawer(const PatternRandomSpec& spec, uint64_t seed) : spec_(spec), rng_(seed) {}

  uint64_t uniform(uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng_); }
  bool chance(double probability) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability; }

  uint32_t pick(const std::vector<uint32_t>& values) {
    if (values.empty()) model_fatal("pattern archive class without values");
    return values[uniform(0, values.size() - 1)];
  }

  const std::vector<uint32_t>& pool(unsigned kind) const {
    return kind == 0 ? spec_.hold_values : kind == 1 ? spec_.recovery_values : spec_.none_values;
  }

  PatternBlockSpec block() {
    PatternBlockSpec block;
    value_ = 0;
    step_ = 1;
    uint32_t samples = 0;
    while (samples < spec_.max_block_samples) {
      unsigned kind = static_cast<unsigned>(uniform(0, 2));
      uint32_t count = static_cast<uint32_t>(uniform(1, spec_.max_stretch));
      uint32_t value = pick(pool(kind));
      uint64_t step = chance(0.3) ? uniform(1, spec_.max_step) : 0;
      if (step != 0) step_ = step;

      PatternPiece piece;
      if (chance(spec_.pair_probability)) {
        unsigned other = (kind + static_cast<unsigned>(uniform(1, 2))) % 3;
        piece = pair_piece(value, pick(pool(other)), step);
        value_ = piece.second;
      } else if (spec_.value_int && count >= 2 && chance(spec_.ramp_probability)) {
        int64_t slope = (static_cast<int64_t>(static_cast<int32_t>(value)) - static_cast<int32_t>(value_)) / count;
        piece = ramp_piece(static_cast<int32_t>(slope), count, step);
        value_ += static_cast<uint32_t>(slope) * count;
      } else if (!spec_.value_int && chance(spec_.repeat_probability)) {
        piece = repeat_piece(value, count, step);
        value_ = value;
      } else {
        piece = level_piece(value, count, step);
        value_ = value;
      }
      block.pieces.push_back(piece);
      samples += piece.kind == PatternPiece::Pair ? 2 : piece.count;
    }
    return block;
  }

  // the block's last step, which decides how far the next block may start inside it
  uint64_t last_step() const { return step_; }

 private:
  const PatternRandomSpec& spec_;
  std::mt19937_64 rng_;
  uint32_t value_ = 0;
  uint64_t step_ = 1;
};

}  // namespace

PatternPiece level_piece(uint32_t value, uint32_t count, uint64_t step) {
  PatternPiece piece;
  piece.kind = PatternPiece::Level;
  piece.value = value;
  piece.count = count;
  piece.step = step;
  return piece;
}

PatternPiece pair_piece(uint32_t first, uint32_t second, uint64_t step) {
  PatternPiece piece;
  piece.kind = PatternPiece::Pair;
  piece.value = first;
  piece.second = second;
  piece.count = 2;
  piece.step = step;
  return piece;
}

PatternPiece ramp_piece(int32_t slope, uint32_t count, uint64_t step) {
  PatternPiece piece;
  piece.kind = PatternPiece::Ramp;
  piece.slope = slope;
  piece.count = count;
  piece.step = step;
  return piece;
}

PatternPiece repeat_piece(uint32_t value, uint32_t count, uint64_t step) {
  PatternPiece piece;
  piece.kind = PatternPiece::Repeat;
  piece.value = value;
  piece.count = count;
  piece.step = step;
  return piece;
}

std::vector<Segment> pattern_segments(const PatternBlockSpec& block, bool value_int) {
  std::vector<Segment> segments;
  uint32_t value = 0;
  uint64_t step = 1;
  for (const PatternPiece& piece : block.pieces) {
    if (piece.step != 0 && piece.step != step) {
      segments.push_back(step_segment(piece.step));
      step = piece.step;
    }
    switch (piece.kind) {
      case PatternPiece::Level:
        segments.push_back(run_segment(static_cast<int32_t>(piece.value - value), piece.count));
        value = piece.value;
        break;
      case PatternPiece::Pair:
        segments.push_back(literal_segment(
            {static_cast<int32_t>(piece.value - value), static_cast<int32_t>(piece.second - piece.value)}));
        value = piece.second;
        break;
      case PatternPiece::Ramp:
        if (!value_int) model_fatal("linear piece in a binary32 pattern block");
        segments.push_back(linear_segment(piece.slope, piece.count));
        value += static_cast<uint32_t>(piece.slope) * piece.count;
        break;
      case PatternPiece::Repeat:
        if (value_int) model_fatal("XOR piece in an integer pattern block");
        segments.push_back(xor_segment(std::vector<uint32_t>(piece.count, piece.value)));
        value = piece.value;
        break;
    }
  }
  segments.push_back(end_segment());
  return segments;
}

Archive make_pattern_archive(const PatternArchiveSpec& spec) {
  Archive archive;
  archive.window_base = spec.window_base;
  archive.directory_addr = spec.window_base;
  archive.value_int = spec.value_int;
  archive.tag = spec.tag;

  uint64_t base = spec.blocks.empty() || spec.blocks[0].base == 0 ? spec.first_base_time : spec.blocks[0].base;
  for (size_t k = 0; k < spec.blocks.size(); ++k) {
    const PatternBlockSpec& block = spec.blocks[k];
    std::vector<Segment> segments = pattern_segments(block, spec.value_int);
    std::vector<DecodedSample> samples = expand_segments(segments, base, 0);
    if (samples.empty()) model_fatal("pattern block without samples");
    Header h = summarize_block(segments, base, spec.value_int, 0);
    h.tag = spec.tag;
    archive.headers.push_back(h);
    archive.payloads.push_back(encode_segments(segments));
    archive.xor_blocks.push_back(holds_xor(segments));
    archive.linear_blocks.push_back(holds_linear(segments));
    archive.segments.push_back(std::move(segments));

    if (k + 1 < spec.blocks.size()) {
      const DecodedSample& last = samples.back();
      const PatternBlockSpec& next = spec.blocks[k + 1];
      base = last.time + last.step + static_cast<uint64_t>(next.gap);
      if (next.base != 0) {
        base = next.base;
      } else if (base <= last.time) {
        model_fatal("pattern block that starts at or before the previous last sample");
      }
    }
  }
  archive.repack();
  return archive;
}

PatternArchiveSpec random_pattern_spec(const PatternRandomSpec& spec, uint64_t seed) {
  PieceDrawer drawer(spec, seed);
  PatternArchiveSpec archive;
  archive.value_int = spec.value_int;
  archive.first_base_time = drawer.uniform(1000, 2000);
  for (uint32_t k = 0; k < spec.blocks; ++k) {
    uint64_t previous_step = drawer.last_step();
    PatternBlockSpec block = drawer.block();
    if (k > 0 && drawer.chance(spec.gap_probability)) {
      block.gap = static_cast<int64_t>(drawer.uniform(1, 3 * spec.max_step));
    } else if (k > 0 && previous_step > 1 && drawer.chance(spec.inside_probability)) {
      block.gap = -static_cast<int64_t>(drawer.uniform(1, previous_step - 1));
    }
    archive.blocks.push_back(std::move(block));
  }
  return archive;
}

}  // namespace mcs
