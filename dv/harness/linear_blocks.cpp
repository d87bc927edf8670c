#include "linear_blocks.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "cover.h"
#include "scenario.h"

namespace tb {

namespace {

int64_t signed_value(uint32_t bits) { return int64_t(int32_t(bits)); }

int32_t wrapped(int64_t value) { return int32_t(uint32_t(uint64_t(value))); }

}  // namespace

LinearBuilder::LinearBuilder(uint64_t step) {
  if (step) this->step(step);
}

LinearBuilder& LinearBuilder::run(int32_t target, uint32_t count) {
  int32_t delta = int32_t(uint32_t(target) - uint32_t(wrapped(value)));
  plan.parts.push_back({false, mcs::run_segment(delta, count), {}});
  value = target;
  return *this;
}

LinearBuilder& LinearBuilder::literal(const std::vector<int32_t>& targets) {
  std::vector<int32_t> deltas;
  for (int32_t target : targets) {
    deltas.push_back(int32_t(uint32_t(target) - uint32_t(wrapped(value))));
    value = target;
  }
  plan.parts.push_back({false, mcs::literal_segment(deltas), {}});
  return *this;
}

LinearBuilder& LinearBuilder::line(int32_t slope, uint32_t count, uint8_t padding) {
  mcs::Segment segment = mcs::linear_segment(slope, count);
  segment.varint_padding = padding;
  plan.parts.push_back({false, segment, {}});
  value += int64_t(slope) * count;
  return *this;
}

LinearBuilder& LinearBuilder::ramp(int32_t target, uint32_t count) {
  int64_t distance = int64_t(target) - value;
  return line(int32_t(distance / int64_t(count)), count);
}

LinearBuilder& LinearBuilder::step(uint64_t step) {
  plan.parts.push_back({false, mcs::step_segment(step), {}});
  return *this;
}

LinearBuilder& LinearBuilder::quality(uint8_t quality) {
  plan.parts.push_back({false, mcs::quality_segment(quality), {}});
  return *this;
}

LinearBuilder& LinearBuilder::segment(const mcs::Segment& segment) {
  plan.parts.push_back({false, segment, {}});
  switch (segment.kind) {
    case mcs::Segment::Run: value = int32_t(uint32_t(wrapped(value)) + uint32_t(segment.delta)); break;
    case mcs::Segment::Literal:
      for (int32_t delta : segment.deltas) value = int32_t(uint32_t(wrapped(value)) + uint32_t(delta));
      break;
    case mcs::Segment::Linear: value += int64_t(segment.slope) * segment.count; break;
    default: break;
  }
  return *this;
}

LinearBuilder& LinearBuilder::raw(const std::vector<uint8_t>& bytes) {
  plan.parts.push_back({true, mcs::Segment(), bytes});
  return *this;
}

LinearPlan LinearBuilder::end() {
  plan.parts.push_back({false, mcs::end_segment(), {}});
  return plan;
}

std::vector<uint8_t> linear_bytes(int32_t slope, uint32_t count, uint8_t padding) {
  std::vector<uint8_t> out;
  out.push_back(0x06);
  uint32_t bits = uint32_t(slope);
  uint32_t zigzag = (bits << 1) ^ (slope < 0 ? 0xffffffffu : 0u);
  mcs::append_varint(out, zigzag, padding, 5);
  mcs::append_varint(out, count, padding, 3);
  return out;
}

LinearBlock encode_linear(const LinearPlan& plan) {
  LinearBlock block;
  std::vector<uint8_t>& out = block.payload;

  bool tracking = true;
  bool changed = false;
  int64_t value = 0;
  uint64_t time = plan.base_time;
  uint64_t step = 1;
  uint8_t quality = plan.start_quality;
  std::vector<bool> early;
  bool other_elements = false;
  auto emit = [&](int64_t sample) {
    block.samples.push_back({time, uint32_t(uint64_t(sample)), quality, step});
    early.push_back(!changed);
    time += step;
  };

  for (const LinearPart& part : plan.parts) {
    block.offsets.push_back(uint32_t(out.size()));
    if (part.raw) {
      out.insert(out.end(), part.bytes.begin(), part.bytes.end());
      block.raw = true;
      tracking = false;
      continue;
    }
    const mcs::Segment& segment = part.segment;
    uint32_t offset = uint32_t(out.size());
    std::vector<uint8_t> bytes;
    if (segment.kind == mcs::Segment::Linear) {
      bytes = linear_bytes(segment.slope, segment.count, segment.varint_padding);
    } else {
      bytes = mcs::encode_segments({segment});
    }
    out.insert(out.end(), bytes.begin(), bytes.end());
    if (!tracking) continue;
    switch (segment.kind) {
      case mcs::Segment::Run:
        value = int32_t(uint32_t(wrapped(value)) + uint32_t(segment.delta));
        for (uint32_t i = 0; i < segment.count; ++i) emit(value);
        block.elements += segment.count != 0;
        other_elements = true;
        break;
      case mcs::Segment::Literal:
        for (int32_t delta : segment.deltas) {
          value = int32_t(uint32_t(wrapped(value)) + uint32_t(delta));
          emit(value);
        }
        block.elements += uint32_t(segment.deltas.size());
        other_elements = true;
        break;
      case mcs::Segment::Linear: {
        LineSite site;
        site.offset = offset;
        site.bytes = uint32_t(bytes.size());
        site.slope = segment.slope;
        site.count = segment.count;
        site.first_sample = uint32_t(block.samples.size());
        site.first = value + segment.slope;
        site.last = value + int64_t(segment.slope) * segment.count;
        site.first_time = time;
        site.step = step;
        for (uint32_t k = 1; k <= segment.count; ++k) emit(value + int64_t(k) * segment.slope);
        value = site.last;
        if (segment.count) {
          block.lines.push_back(site);
          ++block.elements;
        }
        break;
      }
      case mcs::Segment::Step: step = segment.step; break;
      case mcs::Segment::Quality:
        quality = segment.quality;
        changed = true;
        break;
      case mcs::Segment::End: tracking = false; break;
      default: other_elements = true; break;
    }
  }
  block.only_linear = !block.lines.empty() && !other_elements && !block.raw;

  // header fields that follow from the samples, the early ones taking the lowest quality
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
  header.value_type = 1;
  header.quality_low = uint8_t(lowest);
  header.quality_high = uint8_t(lowest);
  header.sample_count = uint32_t(std::min<uint64_t>(block.samples.size(), mcs::kMaxSamples));
  for (size_t i = 0; i < block.samples.size(); ++i) {
    mcs::DecodedSample& sample = block.samples[i];
    if (early[i]) sample.quality = uint8_t(lowest);
    int32_t v = int32_t(sample.value);
    if (i == 0 || v < int32_t(header.min_value)) header.min_value = uint32_t(v);
    if (i == 0 || v > int32_t(header.max_value)) header.max_value = uint32_t(v);
    header.quality_high = std::max(header.quality_high, sample.quality);
  }
  header.payload_length = uint32_t(out.size());
  return block;
}

uint64_t linear_end(const LinearPlan& plan) {
  LinearBlock block = encode_linear(plan);
  if (block.samples.empty()) return plan.base_time + 1;
  return block.samples.back().time + block.samples.back().step;
}

void chain_linear(std::vector<LinearPlan>& plans, uint64_t first, uint64_t gap) {
  uint64_t base = first;
  for (LinearPlan& plan : plans) {
    plan.base_time = base;
    base = linear_end(plan) + gap;
  }
}

mcs::Archive linear_archive(const std::vector<LinearPlan>& plans, std::vector<LinearBlock>& blocks,
                            uint64_t window_base, bool value_int, uint32_t tag) {
  mcs::Archive archive;
  archive.value_int = value_int;
  archive.tag = tag;
  archive.window_base = window_base;
  archive.directory_addr = window_base;
  blocks.clear();
  for (const LinearPlan& plan : plans) {
    LinearBlock block = encode_linear(plan);
    mcs::Header header = block.header;
    header.magic = mcs::kBlockMagic;
    header.tag = tag;
    header.value_type = value_int ? 1 : 0;
    if (!value_int) {
      // a binary32 block orders its range by key
      for (size_t i = 0; i < block.samples.size(); ++i) {
        uint32_t value = block.samples[i].value;
        if (i == 0 || mcs::float_key(value) < mcs::float_key(header.min_value)) header.min_value = value;
        if (i == 0 || mcs::float_key(value) > mcs::float_key(header.max_value)) header.max_value = value;
      }
    }
    archive.headers.push_back(header);
    archive.payloads.push_back(block.payload);
    blocks.push_back(std::move(block));
  }
  archive.repack();
  return archive;
}

namespace {

// the model's decode of one block against the planned samples
bool same_decode(const mcs::Header& header, const std::vector<uint8_t>& payload, bool value_int,
                 bool has_next, uint64_t next_bound, const LinearBlock& block,
                 mcs::DecodeResult& result) {
  mcs::BlockInfo info = block_info(header, value_int);
  info.has_next = has_next && next_bound > header.base_time;
  info.next_bound = next_bound;
  result = mcs::decode_block(payload.data(), header.payload_length, info, mcs::kNoBadOffset, true);
  const std::vector<mcs::DecodedSample>& want = block.samples;
  bool same = result.samples.size() == want.size();
  for (size_t i = 0; same && i < want.size(); ++i) {
    const mcs::DecodedSample& a = result.samples[i];
    const mcs::DecodedSample& b = want[i];
    same = a.time == b.time && a.value == b.value && a.quality == b.quality && a.step == b.step;
  }
  return result.status == mcs::kStatusOk && same;
}

}  // namespace

mcs::Archive checked_linear_archive(Checks& checks, const std::vector<LinearPlan>& plans,
                                    std::vector<LinearBlock>& blocks, uint64_t window_base) {
  mcs::Archive archive;
  archive.value_int = true;
  archive.tag = 0x54534554u;
  archive.window_base = window_base;
  archive.directory_addr = window_base;
  blocks.clear();
  unsigned wrong = 0;
  for (size_t k = 0; k < plans.size(); ++k) {
    LinearBlock block = encode_linear(plans[k]);
    mcs::Header header = block.header;
    header.magic = mcs::kBlockMagic;
    header.tag = archive.tag;
    bool has_next = k + 1 < plans.size();
    mcs::DecodeResult result;
    bool ok = same_decode(header, block.payload, true, has_next,
                          has_next ? plans[k + 1].base_time : 0, block, result);
    if (!ok && ++wrong <= 8) {
      checks.fail(format("model decode of block %zu: %s at %u, %zu samples, planned %zu (test "
                         "construction)",
                         k, mcs::status_name(result.status), result.offset, result.samples.size(),
                         block.samples.size()));
    }
    std::vector<mcs::DecodedSample>().swap(block.samples);
    archive.headers.push_back(header);
    archive.payloads.push_back(block.payload);
    blocks.push_back(std::move(block));
  }
  checks.equal(wrong, 0, "blocks the model decodes otherwise (test construction)");
  archive.repack();
  return archive;
}

void check_linear_samples(Checks& checks, const mcs::Archive& archive,
                          const std::vector<LinearBlock>& blocks,
                          const std::vector<uint32_t>& indices) {
  std::vector<uint32_t> chosen = indices;
  if (chosen.empty()) {
    for (uint32_t k = 0; k < blocks.size(); ++k) {
      if (!blocks[k].raw) chosen.push_back(k);
    }
  }
  unsigned wrong = 0;
  for (uint32_t k : chosen) {
    const mcs::Header& header = archive.headers[k];
    bool has_next = k + 1 < archive.headers.size();
    mcs::DecodeResult result;
    bool ok = same_decode(header, archive.payloads[k], archive.value_int, has_next,
                          has_next ? archive.headers[k + 1].base_time : 0, blocks[k], result);
    if (!ok && ++wrong > 8) continue;
    checks.check(ok, format("model decode of block %u: %s at %u, %zu samples, planned %zu (test "
                            "construction)",
                            k, mcs::status_name(result.status), result.offset,
                            result.samples.size(), blocks[k].samples.size()));
  }
  if (wrong > 8) checks.fail(format("%u blocks decode otherwise in the model", wrong));
}

JobEdges job_edges(const mcs::Job& job) {
  JobEdges edges;
  std::set<int64_t> values;
  std::set<uint64_t> times;
  for (unsigned t = 0; t < job.term_count && t < 8; ++t) {
    const mcs::Term& term = job.terms[t];
    if (term.kind == mcs::kTermValue) {
      values.insert(signed_value(uint32_t(term.low)));
      values.insert(signed_value(uint32_t(term.high)) + 1);
    } else if (term.kind == mcs::kTermTime) {
      if (term.low != 0) times.insert(term.low);
      if (term.high != ~uint64_t(0)) times.insert(term.high + 1);
    }
  }
  edges.values.assign(values.begin(), values.end());
  edges.times.assign(times.begin(), times.end());
  if (job.bucket_count != 0 && job.bucket_width != 0) {
    edges.buckets = true;
    edges.origin = job.bucket_origin;
    edges.width = job.bucket_width;
    edges.count = job.bucket_count;
  }
  return edges;
}

void LinearStats::add(const LinearBlock& block, const JobEdges& edges) {
  ++blocks;
  only_linear_blocks += block.only_linear;
  elements += block.elements;
  for (const LineSite& site : block.lines) {
    ++lines;
    line_bytes += site.bytes;
    line_samples += site.count;
    if (site.offset / 32 != (site.offset + site.bytes - 1) / 32) ++beat_straddles;
    uint32_t n = site.count;
    auto value_at = [&](uint32_t k) { return site.first + int64_t(k) * site.slope; };
    auto time_at = [&](uint32_t k) { return site.first_time + uint64_t(k) * site.step; };

    // value cuts: the first sample on the other side of each edge
    std::set<uint32_t> cuts;
    unsigned crossed = 0;
    if (site.slope != 0) {
      for (int64_t edge : edges.values) {
        bool rising = site.slope > 0;
        uint32_t low = 0;
        uint32_t high = n;
        while (low < high) {
          uint32_t middle = (low + high) / 2;
          bool past = rising ? value_at(middle) >= edge : value_at(middle) < edge;
          if (past) {
            high = middle;
          } else {
            low = middle + 1;
          }
        }
        if (low > 0 && low < n) {
          ++crossed;
          cuts.insert(low);
        }
      }
    }
    crossings += crossed;
    most_crossings = std::max<uint64_t>(most_crossings, crossed);
    multiple_crossing_lines += crossed >= 2;
    value_cuts += cuts.size();
    crossing_lines += !cuts.empty();
    ++by_cuts[std::min<size_t>(cuts.size(), 3)];
    if (crossed > cuts.size()) ++shared_cuts;

    // time and bucket edges strictly inside the segment
    uint64_t start = time_at(0);
    uint64_t stop = time_at(n - 1);
    auto cut_at = [&](uint64_t edge) {
      uint32_t low = 0;
      uint32_t high = n;
      while (low < high) {
        uint32_t middle = (low + high) / 2;
        if (time_at(middle) >= edge) {
          high = middle;
        } else {
          low = middle + 1;
        }
      }
      return low;
    };
    for (uint64_t edge : edges.times) {
      if (edge > start && edge <= stop) {
        ++time_cuts;
        if (cuts.count(cut_at(edge))) ++time_value_same;
      }
    }
    if (edges.buckets) {
      uint64_t index = start < edges.origin ? 0 : (start - edges.origin) / edges.width + 1;
      while (index <= edges.count) {
        unsigned __int128 edge = (unsigned __int128)edges.origin + (unsigned __int128)index * edges.width;
        if (edge > stop) break;
        ++bucket_cuts;
        if (cuts.count(cut_at(uint64_t(edge)))) ++bucket_value_same;
        ++index;
      }
    }
  }
}

LinearStats linear_stats(const std::vector<LinearBlock>& blocks, const mcs::Job& job,
                         uint32_t first_block, uint32_t count) {
  LinearStats stats;
  JobEdges edges = job_edges(job);
  for (uint32_t k = first_block; k < blocks.size() && k - first_block < count; ++k) {
    if (blocks[k].raw) continue;
    stats.add(blocks[k], edges);
  }
  return stats;
}

void cover_linear(const LinearStats& stats) {
  static const char* const kCuts[] = {"linear_cuts_0", "linear_cuts_1", "linear_cuts_2",
                                      "linear_cuts_3_up"};
  for (unsigned c = 0; c < 4; ++c) {
    if (stats.by_cuts[c]) cover(kCuts[c]);
  }
  if (stats.shared_cuts) cover("linear_cut_shared");
  if (stats.time_cuts) cover("linear_time_cut");
  if (stats.bucket_cuts) cover("linear_bucket_cut");
  if (stats.time_value_same) cover("linear_time_value_same_cut");
  if (stats.bucket_value_same) cover("linear_bucket_value_same_cut");
  if (stats.only_linear_blocks) cover("linear_only_block");
  if (stats.beat_straddles) cover("linear_beat_straddle");
}

void print_linear(const char* name, const LinearStats& stats) {
  std::printf("%s: %llu blocks (%llu only linear), %llu lines of %llu samples in %llu bytes, "
              "cuts by line 0:%llu 1:%llu 2:%llu 3+:%llu, %llu value cuts from %llu crossings "
              "(%llu lines with a shared cut), %llu time and %llu bucket cuts (%llu and %llu at a "
              "value cut), %llu lines across a beat, %llu pieces\n",
              name, (unsigned long long)stats.blocks, (unsigned long long)stats.only_linear_blocks,
              (unsigned long long)stats.lines, (unsigned long long)stats.line_samples,
              (unsigned long long)stats.line_bytes, (unsigned long long)stats.by_cuts[0],
              (unsigned long long)stats.by_cuts[1], (unsigned long long)stats.by_cuts[2],
              (unsigned long long)stats.by_cuts[3], (unsigned long long)stats.value_cuts,
              (unsigned long long)stats.crossings, (unsigned long long)stats.shared_cuts,
              (unsigned long long)stats.time_cuts, (unsigned long long)stats.bucket_cuts,
              (unsigned long long)stats.time_value_same, (unsigned long long)stats.bucket_value_same,
              (unsigned long long)stats.beat_straddles, (unsigned long long)stats.pieces());
}

LinearPlan random_linear_plan(Random& random, const LinearMix& mix) {
  LinearBuilder block;
  block.step(random.range(1, 2000));
  if (random.chance(0.5)) block.quality(uint8_t(random.below(256)));
  int64_t low = int64_t(mix.centre) - mix.spread;
  int64_t high = int64_t(mix.centre) + mix.spread;
  auto pick = [&] { return int32_t(low + int64_t(random.below(uint64_t(high - low + 1)))); };
  block.run(pick(), uint32_t(random.range(1, 3)));
  uint32_t samples = 0;
  while (samples < mix.target_samples) {
    uint32_t left = mix.target_samples - samples;
    double choice = double(random.below(1000000)) / 1000000.0;
    if (choice < mix.step_probability) {
      block.step(random.range(1, 2000));
      continue;
    }
    choice -= mix.step_probability;
    if (choice < mix.quality_probability) {
      block.quality(uint8_t(random.below(256)));
      continue;
    }
    choice -= mix.quality_probability;
    if (choice < mix.line_probability) {
      uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, mix.max_count)));
      // a slope that keeps the end inside the band
      int64_t room_up = (high - block.value) / count;
      int64_t room_down = (block.value - low) / count;
      int64_t top = std::min<int64_t>(room_up, mix.max_slope);
      int64_t bottom = -std::min<int64_t>(room_down, mix.max_slope);
      int32_t slope = bottom >= top ? 0 : int32_t(bottom + int64_t(random.below(uint64_t(top - bottom + 1))));
      block.line(slope, count);
      samples += count;
      continue;
    }
    choice -= mix.line_probability;
    if (choice < mix.literal_probability) {
      uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, 16)));
      std::vector<int32_t> targets;
      for (uint32_t i = 0; i < count; ++i) targets.push_back(pick());
      block.literal(targets);
      samples += count;
      continue;
    }
    uint32_t count = std::min<uint32_t>(left, uint32_t(random.range(1, 50)));
    block.run(pick(), count);
    samples += count;
  }
  return block.end();
}

}  // namespace tb
