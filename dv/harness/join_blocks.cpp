#include "join_blocks.h"

#include <algorithm>

namespace tb {

void quick_memory(Bench& bench) {
  bench.axi.options.read_latency = 60;
  bench.axi.options.latency_jitter = 8;
}

BlockPlan plan_at(uint64_t base, const std::vector<mcs::Segment>& segments) {
  BlockPlan plan;
  plan.base_time = base;
  plan.segments = segments;
  return plan;
}

mcs::Archive archive_a(const std::vector<BlockPlan>& plans, bool value_int, uint64_t window) {
  return build_archive(plans, value_int, window);
}

mcs::Archive archive_b(const std::vector<BlockPlan>& plans, bool value_int, uint64_t window) {
  return build_archive(plans, value_int, window, kTagB);
}

mcs::JoinDescriptor b_equal(const mcs::Archive& b, int32_t value, uint64_t limit) {
  mcs::JoinDescriptor descriptor = join_descriptor_for(b);
  add_b_term(descriptor, mcs::kTermValue, uint32_t(value), uint32_t(value));
  descriptor.asof_limit = limit;
  return descriptor;
}

void b_middle_term(mcs::JoinDescriptor& b, const mcs::Archive& archive) {
  mcs::Job scratch;
  scratch.value_int = archive.value_int;
  middle_value_term(scratch, archive);
  add_b_term(b, mcs::kTermValue, scratch.terms[0].low, scratch.terms[0].high);
}

void break_block_crc(mcs::Archive& archive, uint32_t block) {
  mcs::Header& header = archive.headers[block];
  header.block_crc ^= 0x00010000u;
  uint8_t entry[mcs::kHeaderBytes];
  mcs::write_header(entry, header);
  header.header_crc = mcs::header_crc(entry);
}

mcs::PairSpec pair_spec(Random& random, bool b_int, uint32_t a_blocks, uint32_t a_payload) {
  mcs::PairSpec spec;
  spec.a.blocks = a_blocks;
  spec.a.mean_payload_bytes = a_payload;
  spec.a.value_int = true;
  spec.a.mean_step = 1000;
  spec.a.window_base = spec.a.directory_addr = kWindowA;
  spec.b.blocks = 4 * a_blocks + 8;
  spec.b.mean_payload_bytes = std::max<uint32_t>(64, a_payload / 3);
  spec.b.value_int = b_int;
  spec.b.mean_step = 700 + random.below(3000);
  spec.b.tag = kTagB;
  spec.b.window_base = spec.b.directory_addr = kWindowB;
  spec.b_shift = int64_t(random.below(40000)) - 30000;
  spec.b_gap_probability = 0.2;
  spec.b_gap_max = 200000;
  return spec;
}

EdgeCount count_edges(const mcs::Archive& a, const std::vector<mcs::Window>& windows) {
  std::vector<uint64_t> edges;
  for (const mcs::Window& window : windows) {
    edges.push_back(window.start);
    edges.push_back(window.end);
  }
  std::sort(edges.begin(), edges.end());
  EdgeCount count;
  for (size_t k = 0; k < a.headers.size(); ++k) {
    const mcs::Header& header = a.headers[k];
    std::vector<mcs::DecodedSample> samples = mcs::expand_segments(a.segments[k], header.base_time, header.quality_low);

    // samples come out segment by segment, so each sample is tied to the kind of its segment
    std::vector<mcs::Segment::Kind> kinds;
    std::vector<size_t> segment_of;
    for (size_t n = 0; n < a.segments[k].size(); ++n) {
      const mcs::Segment& segment = a.segments[k][n];
      size_t emitted = 0;
      if (segment.kind == mcs::Segment::Run || segment.kind == mcs::Segment::Linear) emitted = segment.count;
      if (segment.kind == mcs::Segment::Literal) emitted = segment.deltas.size();
      if (segment.kind == mcs::Segment::Xor) emitted = segment.codes.empty() ? segment.values.size() : segment.codes.size();
      for (size_t i = 0; i < emitted; ++i) {
        kinds.push_back(segment.kind);
        segment_of.push_back(n);
      }
    }

    size_t last_cut = ~size_t(0);
    for (size_t i = 0; i < samples.size(); ++i) {
      count.on_samples += std::binary_search(edges.begin(), edges.end(), samples[i].time);
      if (i + 1 >= samples.size()) continue;
      // an edge after a sample and at or before the next one puts the two on different sides
      auto inside = std::upper_bound(edges.begin(), edges.end(), samples[i].time);
      if (inside == edges.end() || *inside > samples[i + 1].time) continue;
      bool same = i + 1 < segment_of.size() && segment_of[i] == segment_of[i + 1];
      if (same && kinds[i] == mcs::Segment::Run) {
        ++count.in_runs;
        if (segment_of[i] != last_cut) ++count.runs_cut;
        last_cut = segment_of[i];
      } else if (same && kinds[i] == mcs::Segment::Linear) {
        ++count.in_lines;
      } else if (same && kinds[i] == mcs::Segment::Xor && samples[i].value == samples[i + 1].value) {
        ++count.in_strings;
      } else {
        ++count.between_samples;
      }
    }
  }
  return count;
}

std::vector<std::vector<mcs::DecodedSample>> ok_samples(Bench& bench, const mcs::Archive& archive,
                                                        uint64_t status_addr, bool value_int) {
  std::vector<std::vector<mcs::DecodedSample>> blocks(archive.headers.size());
  for (size_t k = 0; k < archive.headers.size(); ++k) {
    if (bench.memory.read_u8(status_addr + k) != mcs::kStatusOk) continue;
    const mcs::Header& header = archive.headers[k];
    mcs::BlockInfo info = block_info(header, value_int);
    blocks[k] = mcs::decode_block(archive.payloads[k].data(), header.payload_length, info, mcs::kNoBadOffset, true)
                    .samples;
  }
  return blocks;
}

}  // namespace tb
