#include <algorithm>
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
    if (kind == "bit_flip") {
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
  return cases;
}

}  // namespace mcs
