#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_lane.h"
#include "mcs_model.h"
#include "verilated.h"

namespace {

constexpr uint32_t kBeatBytes = 32;
constexpr int kFifoLines = 128;
constexpr uint64_t kWatchdogCycles = 20000;
constexpr uint64_t kTimeMax = ~0ull;
constexpr uint32_t kNumbers = 16;  // block numbers count modulo 2^PayloadPosWidth
constexpr uint64_t kStarveLimit = 3000;
constexpr uint64_t kXorGroupCycles = 4;

enum ElemKind : uint8_t { kElemRun = 0, kElemSamples = 1, kElemEnd = 2, kElemLinear = 3 };

constexpr int kValueEdges = 16;
constexpr int kEdgeBits = 33;

// the job's value edges as the predicate lane's setup stage hands them over; the lane must
// not depend on their order or on the values of invalid entries
struct EdgeSet {
  int64_t value[kValueEdges] = {};
  bool valid[kValueEdges] = {};
};

// an edge b marks a linear element when min(first, last) < b <= max(first, last)
bool crosses(const EdgeSet& edges, int32_t first, int32_t last) {
  const int64_t low = std::min<int64_t>(first, last);
  const int64_t high = std::max<int64_t>(first, last);
  for (int i = 0; i < kValueEdges; ++i) {
    if (edges.valid[i] && low < edges.value[i] && edges.value[i] <= high) return true;
  }
  return false;
}

// edge values in a random order, with invalid entries of random values among them
EdgeSet shuffled_edges(std::mt19937_64& rng, std::vector<int64_t> values) {
  EdgeSet set;
  std::vector<int> slots(kValueEdges);
  for (int i = 0; i < kValueEdges; ++i) slots[i] = i;
  std::shuffle(slots.begin(), slots.end(), rng);
  for (int i = 0; i < kValueEdges; ++i) set.value[i] = static_cast<int32_t>(rng());
  for (size_t i = 0; i < values.size() && i < static_cast<size_t>(kValueEdges); ++i) {
    set.value[slots[i]] = values[i];
    set.valid[slots[i]] = true;
  }
  return set;
}

// A held block gets no beat from hold_beat on until the lane skips it. The line before the
// hold waits for its successor in predecode, so the lane parses every group that starts two
// lines before the hold and none after. held_found is the model's result with a read error
// two lines before the hold, which the lane always reaches, and held_reach has it one line
// before, which the lane may or may not reach. The bit decoder of an XOR group reads on to
// the hold itself, so a block with XOR groups may also end as held_far, with the read error
// at the hold.
struct BlockCase {
  std::string label;
  std::vector<uint8_t> payload;
  mcs::BlockInfo info;
  int bad_beat = -1;
  bool crc_ok = true;
  bool timeout = false;
  int hold_beat = -1;
  uint16_t bucket_pos = 0;
  uint64_t bucket_edge = 0;
  bool bucket_edge_top = false;
  bool bits = false;
  mcs::DecodeResult expect;
  mcs::DecodeResult held_found;
  mcs::DecodeResult held_reach;
  mcs::DecodeResult held_far;
  // crossing marks of the block's linear elements worked out by hand, when not empty
  std::vector<bool> crossings;
};

struct Traffic {
  int beat_gap_percent = 0;
  int ready_percent = 100;
  int verdict_delay_max = 0;
  bool early_beats = false;
  int timeout_delay_max = 300;
  unsigned held_blocks = 2;
  int wrong_timeout_per_mille = 0;
};

struct Stop {
  enum Kind { None, Abort, Reset } kind = None;
  uint64_t after_cycles = 0;
  int hold_cycles = 0;
};

// expected result, a read error taken at its first bad beat
void settle(BlockCase& block) {
  uint32_t first_bad = mcs::kNoBadOffset;
  if (block.bad_beat >= 0) {
    first_bad = kBeatBytes * static_cast<uint32_t>(block.bad_beat);
  }
  const uint32_t length = static_cast<uint32_t>(block.payload.size());
  block.expect = mcs::decode_block(block.payload.data(), length, block.info, first_bad, block.crc_ok);
  if (block.hold_beat >= 0) {
    const uint32_t hold = kBeatBytes * static_cast<uint32_t>(block.hold_beat);
    block.held_found = mcs::decode_block(block.payload.data(), length, block.info,
                                         hold >= 2 * kBeatBytes ? hold - 2 * kBeatBytes : 0, true);
    block.held_reach = mcs::decode_block(block.payload.data(), length, block.info,
                                         hold >= kBeatBytes ? hold - kBeatBytes : 0, true);
    block.held_far = mcs::decode_block(block.payload.data(), length, block.info, hold, true);
  }
}

bool is_read_error(const mcs::DecodeResult& result) {
  return result.status == mcs::kStatusPayloadReadError;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_lane(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  std::mt19937_64& rng() { return rng_; }
  // seed of the byte window's power-up values, set before the first clock
  void power_up(uint32_t seed) { top_->power_up_seed_i = seed; }
  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  uint64_t cycle() const { return cycle_; }

  bool check(bool condition, const std::string& what) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 30) {
        std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
      }
    }
    return condition;
  }

  void idle_inputs() {
    top_->job_start_i = 0;
    top_->abort_i = 0;
    top_->timeout_i = 0;
    top_->timeout_number_i = 0;
    top_->block_valid_i = 0;
    top_->beat_valid_i = 0;
    top_->verdict_valid_i = 0;
    top_->elem_ready_i = 0;
  }

  void reset(int cycles) {
    idle_inputs();
    set_edges(edges_);
    top_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) clock();
    top_->rst_ni = 1;
    clock();
    lines_ = kFifoLines;
    numbered_ = 0;
  }

  // the edges stay on the port for the whole job
  void set_edges(const EdgeSet& edges) {
    edges_ = edges;
    for (int w = 0; w < 17; ++w) top_->value_edge_i[w] = 0;
    uint32_t valid = 0;
    for (int i = 0; i < kValueEdges; ++i) {
      const uint64_t bits = static_cast<uint64_t>(edges.value[i]) & ((1ull << kEdgeBits) - 1);
      for (int b = 0; b < kEdgeBits; ++b) {
        if ((bits >> b) & 1) {
          const int at = i * kEdgeBits + b;
          top_->value_edge_i[at / 32] |= 1u << (at % 32);
        }
      }
      if (edges.valid[i]) valid |= 1u << i;
    }
    top_->value_edge_valid_i = valid;
  }

  void job_start(bool value_int, const EdgeSet& edges = EdgeSet()) {
    idle_inputs();
    set_edges(edges);
    top_->value_int_i = value_int;
    top_->job_start_i = 1;
    clock();
    top_->job_start_i = 0;
    // payload never follows job start this closely, because the directory pass comes first
    clock();
    lines_ = kFifoLines;
    numbered_ = 0;
  }

  void clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  // drives a list of blocks through the lane and checks every element; returns cycles used
  uint64_t run(std::vector<BlockCase>& blocks, const Traffic& traffic, const Stop& stop = Stop()) {
    const size_t count = blocks.size();
    const uint64_t first_number = numbered_;
    size_t offered = 0;
    size_t head = 0;
    size_t started = 0;
    size_t beat_block = 0;
    uint32_t beat_index = 0;
    size_t cursor = 0;
    std::deque<std::pair<uint64_t, bool>> verdicts;
    uint64_t last_verdict = 0;
    timeout_sent_.assign(count, false);
    skip_count_.assign(count, 0);
    skipped_.assign(count, false);
    int64_t timeout_countdown = -1;
    size_t armed_block = count;
    uint64_t starved_run = 0;
    uint64_t starve_wait = 0;
    uint64_t last_timeout = 0;
    size_t last_timeout_block = count;
    uint64_t start = cycle_;
    uint64_t last_progress = cycle_;
    uint64_t end_cycle = cycle_;
    size_t most_held = 0;
    auto number_of = [&](size_t k) { return static_cast<uint32_t>((first_number + k) % kNumbers); };

    while (head < count || beat_block < count || !verdicts.empty()) {
      idle_inputs();

      // block port, as many blocks held by the lane as the dispatcher has credits
      if (offered < count && offered - head < traffic.held_blocks) {
        const BlockCase& b = blocks[offered];
        top_->block_valid_i = 1;
        top_->block_index_i = static_cast<uint16_t>(offered);
        top_->block_base_time_i = b.info.base_time;
        top_->block_sample_count_i = static_cast<uint16_t>(b.info.sample_count);
        top_->block_min_value_i = b.info.min_value;
        top_->block_max_value_i = b.info.max_value;
        top_->block_quality_low_i = b.info.quality_low;
        top_->block_quality_high_i = b.info.quality_high;
        top_->block_payload_length_i = static_cast<uint32_t>(b.payload.size());
        top_->block_next_valid_i = b.info.has_next;
        top_->block_next_base_i = b.info.next_bound;
        top_->block_bucket_pos_i = b.bucket_pos;
        top_->block_bucket_edge_i[0] = static_cast<uint32_t>(b.bucket_edge);
        top_->block_bucket_edge_i[1] = static_cast<uint32_t>(b.bucket_edge >> 32);
        top_->block_bucket_edge_i[2] = b.bucket_edge_top;
      }

      // payload beats within the line credit; memory holds a held block's beats from its hold
      // beat on, and a skipped block drains fillers
      bool beat_sent = false;
      bool beat_last = false;
      size_t beat_limit = offered + ((traffic.early_beats && top_->block_valid_i) ? 1 : 0);
      bool gap = static_cast<int>(rng_() % 100) < traffic.beat_gap_percent;
      bool held = beat_block < count && blocks[beat_block].hold_beat >= 0 && !skipped_[beat_block] &&
                  static_cast<int>(beat_index) >= blocks[beat_block].hold_beat;
      if (beat_block < beat_limit && lines_ > 0 && !gap && !held) {
        beat_last = drive_beat(blocks[beat_block], beat_index, skipped_[beat_block]);
        beat_sent = true;
        if (skipped_[beat_block]) ++fillers_;
      }

      // verdicts in block order, one per cycle
      if (!verdicts.empty() && verdicts.front().first <= cycle_) {
        top_->verdict_valid_i = 1;
        top_->verdict_ok_i = verdicts.front().second;
        verdicts.pop_front();
      }

      // watchdog pulses. A timed-out head gets one at a random point while no element waits at
      // the output; a held head gets one once it has starved long enough for the check pipeline
      // to empty.
      bool pulse = false;
      const bool head_decoding = head < count && started == head + 1;
      if (head_decoding && blocks[head].timeout && !timeout_sent_[head]) {
        if (armed_block != head) {
          timeout_countdown = static_cast<int64_t>(rng_() % (traffic.timeout_delay_max + 1));
          armed_block = head;
        }
        if (timeout_countdown > 0) {
          --timeout_countdown;
        } else if (!top_->elem_valid_o) {
          pulse = true;
        }
      }
      if (head_decoding && blocks[head].hold_beat >= 0 && !timeout_sent_[head] && beat_block == head &&
          static_cast<int>(beat_index) >= blocks[head].hold_beat) {
        if (armed_block != head) {
          starve_wait = 16 + rng_() % 24;
          starved_run = 0;
          timeout_countdown = 0;
          armed_block = head;
        }
        starved_run = top_->starved_o ? starved_run + 1 : 0;
        if (++timeout_countdown > static_cast<int64_t>(kStarveLimit)) {
          check(false, blocks[head].label + ": held block never starved");
          pulse = true;
        } else if (starved_run >= starve_wait) {
          pulse = true;
        }
      }
      if (pulse) {
        top_->timeout_i = 1;
        top_->timeout_number_i = number_of(head);
        timeout_sent_[head] = true;
        last_timeout = cycle_;
        last_timeout_block = head;
      } else if (static_cast<int>(rng_() % 1000) < traffic.wrong_timeout_per_mille) {
        // a late or stray pulse for any other block number changes nothing
        const uint32_t current = started ? number_of(started - 1) : 0;
        top_->timeout_i = 1;
        top_->timeout_number_i = (current + 1 + rng_() % (kNumbers - 1)) % kNumbers;
        ++wrong_timeouts_;
      }

      top_->elem_ready_i = static_cast<int>(rng_() % 100) < traffic.ready_percent;

      if (stop.kind != Stop::None && cycle_ - start >= stop.after_cycles) {
        interrupt(stop);
        return cycle_ - start;
      }

      // sample the handshakes, then clock
      top_->clk_i = 0;
      top_->eval();
      const bool block_taken = top_->block_valid_i && top_->block_ready_o;
      const bool line_freed = top_->line_free_o;
      const bool elem_taken = top_->elem_valid_o && top_->elem_ready_i;
      Elem elem = sample_elem();
      if (block_taken || elem_taken || beat_sent) last_progress = cycle_;

      if (top_->block_start_o) {
        check(started < offered, "block started before it was taken");
        check(top_->block_number_o == number_of(started),
              "block " + std::to_string(started) + " started with number " + std::to_string(top_->block_number_o));
        ++started;
      }
      // starved only while the last beat of the block started last is still to come
      if (top_->starved_o) {
        check(started > 0 && beat_block + 1 >= started, "starved after the decoding block's last beat");
      }
      if (top_->skip_valid_o) {
        ++skips_;
        const size_t k = started - 1;
        if (check(started > 0 && k < count, "skip with no block decoding")) {
          check(top_->skip_pos_o == number_of(k), "skip position " + std::to_string(top_->skip_pos_o) +
                                                      " for block " + std::to_string(k));
          check(timeout_sent_[k] && last_timeout_block == k && cycle_ - last_timeout <= 2,
                "skip without a timeout for its block");
          check(++skip_count_[k] == 1, "second skip for block " + std::to_string(k));
          // a payload whose last beat is granted in or before the skip's cycle ignores it
          if (beat_block == k && !(beat_sent && beat_last)) skipped_[k] = true;
        }
      }

      top_->clk_i = 1;
      top_->eval();
      ++cycle_;

      if (block_taken) ++offered;
      most_held = std::max(most_held, offered - head);
      if (line_freed) ++lines_;
      if (beat_sent) {
        --lines_;
        if (lines_ == 0) ++fifo_full_;
        ++beat_index;
        if (beat_last) {
          int delay = traffic.verdict_delay_max ? static_cast<int>(rng_() % (traffic.verdict_delay_max + 1)) : 0;
          uint64_t when = std::max(cycle_ + delay, last_verdict + 1);
          last_verdict = when;
          verdicts.push_back({when, blocks[beat_block].crc_ok});
          ++beat_block;
          beat_index = 0;
        }
      }
      if (elem_taken) {
        if (!check(head < count, "element with no block outstanding")) break;
        if (consume(blocks[head], elem, cursor, head)) {
          ++head;
          end_cycle = cycle_;
          cursor = 0;
        }
      }
      check(lines_ >= 0 && lines_ <= kFifoLines, "line credit out of range");
      if (cycle_ - last_progress > kWatchdogCycles) {
        check(false, "watchdog, no progress with blocks outstanding (head " + std::to_string(head) + ")");
        return cycle_ - start;
      }
    }

    uint64_t used = end_cycle - start;
    for (int i = 0; i < 64 && top_->busy_o; ++i) {
      idle_inputs();
      top_->clk_i = 0;
      top_->eval();
      if (top_->line_free_o) ++lines_;
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
    }
    numbered_ += count;
    check(started == count, "started " + std::to_string(started) + " of " + std::to_string(count) + " blocks");
    check(!top_->busy_o, "busy after every block ended");
    check(!top_->elem_valid_o, "element left after every block ended");
    check(lines_ == kFifoLines, "line credit not returned, " + std::to_string(lines_));
    if (count >= traffic.held_blocks) {
      check(most_held == traffic.held_blocks,
            "lane held at most " + std::to_string(most_held) + " blocks");
    }
    return used;
  }

 private:
  struct Elem {
    uint8_t kind;
    uint32_t count;
    uint32_t value0, value1;
    uint32_t slope;
    bool crossing;
    uint64_t time_start, step, time_last;
    uint8_t quality, status;
    uint32_t offset;
    uint16_t bucket_pos;
    uint64_t bucket_edge;
    bool bucket_edge_top;
  };

  Elem sample_elem() {
    Elem e;
    e.kind = top_->elem_kind_o;
    e.count = top_->elem_count_o;
    e.value0 = top_->elem_value0_o;
    e.value1 = top_->elem_value1_o;
    e.slope = top_->elem_slope_o;
    e.crossing = top_->elem_crossing_o;
    e.time_start = top_->elem_time_start_o;
    e.step = top_->elem_step_o;
    e.time_last = top_->elem_last_o;
    e.quality = top_->elem_quality_o;
    e.status = top_->elem_status_o;
    e.offset = top_->elem_offset_o;
    e.bucket_pos = top_->elem_bucket_pos_o;
    e.bucket_edge = top_->elem_bucket_edge_o[0] | (static_cast<uint64_t>(top_->elem_bucket_edge_o[1]) << 32);
    e.bucket_edge_top = top_->elem_bucket_edge_o[2] & 1;
    return e;
  }

  // one beat of a block's payload, garbage past the payload end, or a zero filler beat of a
  // skipped payload; true on the last beat
  bool drive_beat(const BlockCase& block, uint32_t index, bool filler) {
    const uint32_t length = static_cast<uint32_t>(block.payload.size());
    const uint32_t beats = (length + kBeatBytes - 1) / kBeatBytes;
    const uint32_t begin = index * kBeatBytes;
    const uint32_t valid = std::min(kBeatBytes, length - begin);
    uint8_t bytes[kBeatBytes];
    for (uint32_t i = 0; i < kBeatBytes; ++i) {
      bytes[i] = filler ? 0 : i < valid ? block.payload[begin + i] : static_cast<uint8_t>(rng_());
    }
    for (int w = 0; w < 8; ++w) {
      uint32_t word;
      std::memcpy(&word, bytes + 4 * w, 4);
      top_->beat_data_i[w] = word;
    }
    top_->beat_valid_i = 1;
    top_->beat_bytes_i = valid;
    top_->beat_first_i = index == 0;
    top_->beat_last_i = index + 1 == beats;
    top_->beat_filler_i = filler;
    top_->beat_read_error_i = !filler && block.bad_beat >= 0 && static_cast<int>(index) >= block.bad_beat &&
                              (index / 32 == static_cast<uint32_t>(block.bad_beat) / 32);
    return index + 1 == beats;
  }

  bool sample_matches(const BlockCase& block, size_t index, uint64_t time, uint32_t value,
                      uint8_t quality, uint64_t step) {
    if (index >= block.expect.samples.size()) {
      return check(false, block.label + ": sample " + std::to_string(index) + " beyond the " +
                              std::to_string(block.expect.samples.size()) + " expected");
    }
    const mcs::DecodedSample& want = block.expect.samples[index];
    bool same = want.time == time && want.value == value && want.quality == quality && want.step == step;
    if (!same) {
      char text[256];
      std::snprintf(text, sizeof(text),
                    "%s: sample %zu got t=%llu v=0x%08x q=%u s=%llu, want t=%llu v=0x%08x q=%u s=%llu",
                    block.label.c_str(), index, static_cast<unsigned long long>(time), value, quality,
                    static_cast<unsigned long long>(step), static_cast<unsigned long long>(want.time),
                    want.value, want.quality, static_cast<unsigned long long>(want.step));
      return check(false, text);
    }
    ++checks_;
    return true;
  }

  // checks one element against the head block; true when it ended the block
  bool consume(const BlockCase& block, const Elem& e, size_t& cursor, size_t index) {
    check(e.bucket_pos == block.bucket_pos && e.bucket_edge == block.bucket_edge &&
              e.bucket_edge_top == block.bucket_edge_top,
          block.label + ": element without its block's bucket fields");
    if (e.kind != kElemLinear) {
      check(!e.crossing && e.slope == 0, block.label + ": slope or crossing on an element that is not linear");
    }
    if (cursor == 0) marks_.clear();
    check_last(block, e, cursor);
    switch (e.kind) {
      case kElemLinear:
        consume_linear(block, e, cursor);
        return false;
      case kElemRun:
        check(e.count >= 1, block.label + ": run of zero samples");
        for (uint32_t i = 0; i < e.count; ++i) {
          if (!sample_matches(block, cursor, e.time_start + i * e.step, e.value0, e.quality, e.step)) break;
          ++cursor;
        }
        return false;
      case kElemSamples:
        check(e.count == 1 || e.count == 2, block.label + ": literal element count " + std::to_string(e.count));
        if (sample_matches(block, cursor, e.time_start, e.value0, e.quality, e.step)) ++cursor;
        if (e.count == 2 && sample_matches(block, cursor, e.time_start + e.step, e.value1, e.quality, e.step)) {
          ++cursor;
        }
        return false;
      case kElemEnd: {
        ++ended_;
        const bool timed_out = timeout_sent_[index];
        const bool held = block.hold_beat >= 0;
        check(skip_count_[index] <= 1, block.label + ": more than one skip");
        if (e.status == mcs::kStatusWatchdog) {
          check(timed_out, block.label + ": watchdog end without a timeout");
          check(skip_count_[index] == 1, block.label + ": watchdog end without a payload skip");
          if (held) {
            // the parse waits in the second line before the hold
            const uint32_t hold = kBeatBytes * static_cast<uint32_t>(block.hold_beat);
            const uint32_t reach = block.bits ? hold : hold - kBeatBytes;
            const bool inside = hold < 2 * kBeatBytes
                                    ? e.offset == 0
                                    : (e.offset >= hold - 2 * kBeatBytes && e.offset < reach);
            check(inside, block.label + ": watchdog offset " + std::to_string(e.offset) +
                              " outside the lines before the hold at " + std::to_string(hold));
            check(is_read_error(block.held_found),
                  block.label + ": watchdog end after a fault the lane had reached");
          } else {
            check(e.offset <= block.payload.size(), block.label + ": watchdog offset past the payload");
          }
          ++watchdogs_;
          return true;
        }
        // a held block ends with the fault it can reach, or with the one at the hold if it got there
        const mcs::DecodeResult* pick = &block.expect;
        if (held) {
          pick = !is_read_error(block.held_found) ? &block.held_found
                 : (!is_read_error(block.held_reach) || !block.bits) ? &block.held_reach
                                                                     : &block.held_far;
        }
        const mcs::DecodeResult& want = *pick;
        if (held) check(timed_out, block.label + ": held block ended without a timeout");
        if (!timed_out) check(skip_count_[index] == 0, block.label + ": skip without a timeout");
        if (timed_out && skip_count_[index] == 1) ++kept_faults_;
        char text[256];
        std::snprintf(text, sizeof(text), "%s (block %zu): end 0x%02x at %u, want 0x%02x at %u",
                      block.label.c_str(), index, e.status, e.offset, want.status, want.offset);
        check(e.status == want.status && e.offset == want.offset, text);
        if (!block.crossings.empty()) {
          check(marks_ == block.crossings, block.label + ": crossing marks differ from the hand-worked ones");
        }
        check(cursor == want.samples.size(),
              block.label + ": " + std::to_string(cursor) + " samples, want " + std::to_string(want.samples.size()));
        ++status_seen_[e.status];
        return true;
      }
      default:
        check(false, "unknown element kind");
        return false;
    }
  }

  // the last timestamp is the model's time of the element's last sample, and 0 on an end
  void check_last(const BlockCase& block, const Elem& e, size_t cursor) {
    const std::vector<mcs::DecodedSample>& want = block.expect.samples;
    char text[256];
    if (e.kind == kElemEnd) {
      std::snprintf(text, sizeof(text), "%s: end element with last time %llu", block.label.c_str(),
                    static_cast<unsigned long long>(e.time_last));
      check(e.time_last == 0, text);
      return;
    }
    const size_t last = cursor + e.count - 1;
    if (!check(e.count >= 1 && last < want.size(),
               block.label + ": no model sample for the last time of the element at sample " +
                   std::to_string(cursor))) {
      return;
    }
    std::snprintf(text, sizeof(text), "%s: element at sample %zu of %u samples got last time %llu, want %llu",
                  block.label.c_str(), cursor, e.count, static_cast<unsigned long long>(e.time_last),
                  static_cast<unsigned long long>(want[last].time));
    check(e.time_last == want[last].time, text);
    ++last_checks_;
  }

  // A linear element against the model's samples: the first and last values, the slope as
  // the first value less the value before it, every sample in between, and the crossing mark
  // against the job's edges. The model must hold a linear element of the same samples.
  void consume_linear(const BlockCase& block, const Elem& e, size_t& cursor) {
    ++linear_elements_;
    const std::vector<mcs::DecodedSample>& want = block.expect.samples;
    if (!check(e.count >= 1 && cursor + e.count <= want.size(),
               block.label + ": linear element of " + std::to_string(e.count) + " samples at sample " +
                   std::to_string(cursor) + " of " + std::to_string(want.size()))) {
      cursor += e.count;
      return;
    }
    bool model_linear = false;
    for (const mcs::DecodedElement& element : block.expect.elements) {
      if (element.first == cursor) {
        model_linear = element.kind == mcs::DecodedElement::Linear && element.count == e.count;
        break;
      }
    }
    check(model_linear, block.label + ": no linear element of the model at sample " + std::to_string(cursor));
    const int32_t before = cursor ? static_cast<int32_t>(want[cursor - 1].value) : 0;
    const int32_t first = static_cast<int32_t>(want[cursor].value);
    const int32_t last = static_cast<int32_t>(want[cursor + e.count - 1].value);
    const uint32_t slope = static_cast<uint32_t>(static_cast<int64_t>(first) - before);
    char text[256];
    std::snprintf(text, sizeof(text), "%s: linear element at sample %zu got 0x%08x..0x%08x slope 0x%08x, want "
                  "0x%08x..0x%08x slope 0x%08x", block.label.c_str(), cursor, e.value0, e.value1, e.slope,
                  static_cast<uint32_t>(first), static_cast<uint32_t>(last), slope);
    check(e.value0 == static_cast<uint32_t>(first) && e.value1 == static_cast<uint32_t>(last) && e.slope == slope,
          text);
    const bool mark = crosses(edges_, first, last);
    check(e.crossing == mark, block.label + ": crossing mark " + std::to_string(e.crossing) + " at sample " +
                                  std::to_string(cursor) + ", want " + std::to_string(mark));
    marks_.push_back(e.crossing);
    crossing_marks_ += e.crossing;
    for (uint32_t k = 0; k < e.count; ++k) {
      const uint32_t value = e.value0 + k * e.slope;
      if (!sample_matches(block, cursor, e.time_start + k * e.step, value, e.quality, e.step)) {
        cursor += e.count - k;
        return;
      }
      ++cursor;
    }
  }

  // abort or reset in mid-traffic; nothing may come out afterwards
  void interrupt(const Stop& stop) {
    idle_inputs();
    if (stop.kind == Stop::Abort) {
      for (int i = 0; i < stop.hold_cycles; ++i) {
        idle_inputs();
        top_->abort_i = 1;
        top_->elem_ready_i = rng_() & 1;
        top_->block_valid_i = i < 2;
        clock();
        check(!top_->elem_valid_o, "element after abort");
        check(!top_->busy_o, "busy after abort");
        check(top_->block_ready_o, "block port refuses during abort");
      }
      job_start(top_->value_int_i);
    } else {
      reset(stop.hold_cycles);
      check(!top_->elem_valid_o && !top_->busy_o && !top_->line_free_o, "outputs after reset");
    }
    // first cycle after the abort or reset: the lane takes a block at once
    check(top_->block_ready_o, "block port not ready after recovery");
  }

 public:
  void report_statuses() const {
    std::printf("lane: %llu blocks ended, %llu by watchdog, %llu faults kept at a timeout, %llu skips, "
                "%llu filler beats, %llu timeouts for other blocks; statuses:",
                static_cast<unsigned long long>(ended_), static_cast<unsigned long long>(watchdogs_),
                static_cast<unsigned long long>(kept_faults_), static_cast<unsigned long long>(skips_),
                static_cast<unsigned long long>(fillers_), static_cast<unsigned long long>(wrong_timeouts_));
    for (int s = 0; s < 256; ++s) {
      if (status_seen_[s]) std::printf(" %s=%llu", mcs::status_name(static_cast<uint8_t>(s)),
                                       static_cast<unsigned long long>(status_seen_[s]));
    }
    std::printf("\n");
  }

  uint64_t status_seen(uint8_t status) const { return status_seen_[status]; }
  uint64_t watchdogs() const { return watchdogs_; }
  uint64_t kept_faults() const { return kept_faults_; }
  uint64_t skips() const { return skips_; }
  uint64_t wrong_timeouts() const { return wrong_timeouts_; }
  uint64_t fifo_full() const { return fifo_full_; }
  uint64_t linear_elements() const { return linear_elements_; }
  uint64_t crossing_marks() const { return crossing_marks_; }
  uint64_t last_checks() const { return last_checks_; }
  const EdgeSet& edges() const { return edges_; }

 private:
  Vtb_lane* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  int lines_ = kFifoLines;
  uint64_t numbered_ = 0;
  uint64_t ended_ = 0;
  uint64_t watchdogs_ = 0;
  uint64_t kept_faults_ = 0;
  uint64_t skips_ = 0;
  uint64_t fillers_ = 0;
  uint64_t wrong_timeouts_ = 0;
  uint64_t fifo_full_ = 0;
  uint64_t linear_elements_ = 0;
  uint64_t crossing_marks_ = 0;
  uint64_t last_checks_ = 0;
  EdgeSet edges_;
  std::vector<bool> marks_;
  std::vector<bool> timeout_sent_;
  std::vector<int> skip_count_;
  std::vector<bool> skipped_;
  uint64_t status_seen_[256] = {};
};

mcs::BlockInfo plain_info(uint64_t base, uint32_t samples, uint32_t min_value, uint32_t max_value) {
  mcs::BlockInfo info;
  info.base_time = base;
  info.sample_count = samples;
  info.min_value = min_value;
  info.max_value = max_value;
  info.quality_low = 0;
  info.quality_high = 0;
  info.value_int = true;
  return info;
}

struct Directed {
  std::string label;
  std::vector<uint8_t> payload;
  mcs::BlockInfo info;
  uint8_t status;
  uint32_t offset;
  std::vector<mcs::DecodedSample> samples;
};

// payloads worked out by hand from the payload and structural check rules
std::vector<Directed> directed_cases() {
  std::vector<Directed> cases;
  const uint64_t t0 = 5000;

  // run of three samples of +2: tag, zigzag(2) = 4, count 3
  cases.push_back({"run", {0x01, 0x04, 0x03, 0x0f}, plain_info(t0, 3, 2, 2), mcs::kStatusOk, 0,
                   {{t0, 2, 0, 1}, {t0 + 1, 2, 0, 1}, {t0 + 2, 2, 0, 1}}});

  // step 10, literal group of +1, -1, -2 (zigzag 2, 1, 3)
  cases.push_back({"step and literal",
                   {0x03, 0x0a, 0x02, 0x03, 0x02, 0x01, 0x03, 0x0f},
                   plain_info(t0, 3, 0xfffffffeu, 1),
                   mcs::kStatusOk,
                   0,
                   {{t0, 1, 0, 10}, {t0 + 10, 0, 0, 10}, {t0 + 20, 0xfffffffeu, 0, 10}}});

  // quality 7 then a run of one sample of -1 with a two-byte count (0x81 0x00 = 1)
  {
    Directed d{"quality and padded count", {0x04, 0x07, 0x01, 0x01, 0x81, 0x00, 0x0f},
               plain_info(t0, 1, 0xffffffffu, 0xffffffffu), mcs::kStatusOk, 0,
               {{t0, 0xffffffffu, 7, 1}}};
    d.info.quality_low = 0;
    d.info.quality_high = 7;
    cases.push_back(d);
  }

  // a ten-byte step of 2^63 and one sample: t0 + 2^63 + 2^63 passes 2^64 - 1 only at the second sample
  cases.push_back({"largest step",
                   {0x03, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x01, 0x01, 0x00, 0x02, 0x0f},
                   plain_info(t0, 2, 0, 0),
                   mcs::kStatusTimeOrder,
                   11,
                   {}});

  cases.push_back({"unknown tag", {0x05, 0x0f}, plain_info(t0, 1, 0, 0), mcs::kStatusUnknownSegment, 0, {}});
  cases.push_back({"delta cut by the end", {0x01, 0x80}, plain_info(t0, 1, 0, 0), mcs::kStatusTruncated, 0, {}});
  cases.push_back({"no end marker", {0x01, 0x00, 0x01}, plain_info(t0, 1, 0, 0), mcs::kStatusTruncated, 3,
                   {{t0, 0, 0, 1}}});
  cases.push_back({"trailing bytes", {0x01, 0x00, 0x01, 0x0f, 0x00}, plain_info(t0, 1, 0, 0),
                   mcs::kStatusTrailingBytes, 4, {{t0, 0, 0, 1}}});
  cases.push_back({"fifth delta byte above 0x0f", {0x01, 0x80, 0x80, 0x80, 0x80, 0x10, 0x01, 0x0f},
                   plain_info(t0, 1, 0, 0), mcs::kStatusBadVarint, 0, {}});
  cases.push_back({"third count byte with bit 7", {0x02, 0x80, 0x80, 0x80, 0x0f}, plain_info(t0, 1, 0, 0),
                   mcs::kStatusBadVarint, 0, {}});
  cases.push_back({"zero count", {0x01, 0x00, 0x00, 0x0f}, plain_info(t0, 1, 0, 0), mcs::kStatusZeroCount, 0, {}});
  cases.push_back({"count above header", {0x01, 0x00, 0x02, 0x0f}, plain_info(t0, 1, 0, 0),
                   mcs::kStatusCountOverflow, 0, {}});
  cases.push_back({"zero step", {0x03, 0x00, 0x01, 0x00, 0x01, 0x0f}, plain_info(t0, 1, 0, 0),
                   mcs::kStatusZeroStep, 0, {}});
  cases.push_back({"value above maximum", {0x01, 0x02, 0x01, 0x0f}, plain_info(t0, 1, 0, 0),
                   mcs::kStatusValueRange, 0, {}});
  {
    Directed d{"second literal out of range", {0x02, 0x02, 0x00, 0x02, 0x0f}, plain_info(t0, 2, 0, 0),
               mcs::kStatusValueRange, 3, {{t0, 0, 0, 1}}};
    cases.push_back(d);
  }
  {
    Directed d{"quality above summary", {0x04, 0x09, 0x01, 0x00, 0x01, 0x0f}, plain_info(t0, 1, 0, 0),
               mcs::kStatusQualityRange, 2, {}};
    d.info.quality_high = 8;
    cases.push_back(d);
  }
  {
    // second sample reaches the next block's base
    Directed d{"sample at next base", {0x01, 0x00, 0x02, 0x0f}, plain_info(t0, 2, 0, 0),
               mcs::kStatusTimeOrder, 0, {}};
    d.info.has_next = true;
    d.info.next_bound = t0 + 1;
    cases.push_back(d);
  }
  {
    // count 0x7f + 0x7f * 2^7 + 3 * 2^14 = 65,535, the largest allowed
    Directed d{"largest count", {0x01, 0x00, 0xff, 0xff, 0x03, 0x0f}, plain_info(t0, 65535, 0, 0),
               mcs::kStatusOk, 0, {}};
    for (uint64_t i = 0; i < 65535; ++i) d.samples.push_back({t0 + i, 0, 0, 1});
    cases.push_back(d);
  }
  cases.push_back({"count of 65,536", {0x01, 0x00, 0x80, 0x80, 0x04, 0x0f}, plain_info(t0, 65535, 0, 0),
                   mcs::kStatusCountOverflow, 0, {}});
  cases.push_back({"end before the header count", {0x01, 0x00, 0x01, 0x0f}, plain_info(t0, 2, 0, 0),
                   mcs::kStatusSampleCount, 3, {{t0, 0, 0, 1}}});
  return cases;
}

// payload bytes written directly, independent of the model's encoder
void put_varint(std::vector<uint8_t>& out, uint64_t value) {
  while (value >= 0x80) {
    out.push_back(static_cast<uint8_t>(0x80 | (value & 0x7f)));
    value >>= 7;
  }
  out.push_back(static_cast<uint8_t>(value));
}

uint32_t zigzag_of(int32_t delta) {
  return (static_cast<uint32_t>(delta) << 1) ^ static_cast<uint32_t>(delta >> 31);
}

// a block written segment by segment, with its samples expanded in exact arithmetic
struct LineBlock {
  std::vector<uint8_t> payload;
  std::vector<mcs::DecodedSample> samples;
  std::vector<uint32_t> offsets;  // of each linear segment
  int64_t value = 0;
  uint64_t time;
  uint64_t step = 1;
  uint8_t quality = 0;

  explicit LineBlock(uint64_t base, uint8_t quality_low = 0) : time(base), quality(quality_low) {}

  LineBlock& line(int32_t slope, uint32_t count) {
    offsets.push_back(static_cast<uint32_t>(payload.size()));
    payload.push_back(0x06);
    put_varint(payload, zigzag_of(slope));
    put_varint(payload, count);
    for (uint32_t k = 1; k <= count; ++k) {
      samples.push_back({time, static_cast<uint32_t>(value + static_cast<int64_t>(k) * slope), quality, step});
      time += step;
    }
    value += static_cast<int64_t>(count) * slope;
    return *this;
  }
  LineBlock& run(int32_t delta, uint32_t count) {
    payload.push_back(0x01);
    put_varint(payload, zigzag_of(delta));
    put_varint(payload, count);
    value = static_cast<int32_t>(static_cast<uint32_t>(value) + static_cast<uint32_t>(delta));
    for (uint32_t k = 0; k < count; ++k) {
      samples.push_back({time, static_cast<uint32_t>(value), quality, step});
      time += step;
    }
    return *this;
  }
  LineBlock& set_step(uint64_t new_step) {
    payload.push_back(0x03);
    put_varint(payload, new_step);
    step = new_step;
    return *this;
  }
  LineBlock& set_quality(uint8_t new_quality) {
    payload.push_back(0x04);
    payload.push_back(new_quality);
    quality = new_quality;
    return *this;
  }
  LineBlock& raw(const std::vector<uint8_t>& bytes) {
    payload.insert(payload.end(), bytes.begin(), bytes.end());
    return *this;
  }
  LineBlock& end() {
    payload.push_back(0x0f);
    return *this;
  }
  // the samples before sample n, for a case that faults there
  std::vector<mcs::DecodedSample> first(size_t n) const {
    return std::vector<mcs::DecodedSample>(samples.begin(), samples.begin() + std::min(n, samples.size()));
  }
};

// header limits that hold exactly the block's samples
mcs::BlockInfo tight_info(const LineBlock& block, uint64_t base) {
  mcs::BlockInfo info = plain_info(base, static_cast<uint32_t>(block.samples.size()), 0, 0);
  if (!block.samples.empty()) {
    int32_t low = INT32_MAX;
    int32_t high = INT32_MIN;
    for (const mcs::DecodedSample& sample : block.samples) {
      low = std::min(low, static_cast<int32_t>(sample.value));
      high = std::max(high, static_cast<int32_t>(sample.value));
    }
    info.min_value = static_cast<uint32_t>(low);
    info.max_value = static_cast<uint32_t>(high);
  }
  return info;
}

struct LinearDirected {
  Directed d;
  std::vector<bool> crossings;
  int bad_beat = -1;
};

// linear segments worked out by hand. The edges of the job are 40, 81, 5, -3, 10, 2^31 - 1
// and 2^31, with invalid entries between them.
std::vector<int64_t> directed_edges() { return {40, 81, 5, -3, 10, 2147483647ll, 2147483648ll}; }

std::vector<LinearDirected> linear_cases() {
  std::vector<LinearDirected> cases;
  const uint64_t t0 = 9000;
  const uint32_t full_low = 0x80000000u;
  const uint32_t full_high = 0x7fffffffu;

  // the format's example: 25, 50, 75, 100, then 70, 40, 10; both cross 40
  {
    std::vector<mcs::DecodedSample> samples;
    const uint32_t values[] = {25, 50, 75, 100, 70, 40, 10};
    for (uint64_t i = 0; i < 7; ++i) samples.push_back({t0 + i, values[i], 0, 1});
    cases.push_back({{"linear example", {0x06, 0x32, 0x04, 0x06, 0x3b, 0x03, 0x0f}, plain_info(t0, 7, 10, 100),
                      mcs::kStatusOk, 0, samples},
                     {true, true}});
  }
  // slope +1 from 1 to 5 crosses 5, slope -1 from 4 to 0 does not
  {
    LineBlock b(t0);
    b.line(1, 5).line(-1, 5).end();
    cases.push_back({{"linear slope +1 and -1", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples},
                     {true, false}});
  }
  // slope -1 below zero crosses -3 only
  {
    LineBlock b(t0);
    b.line(-1, 5).end();
    cases.push_back({{"linear slope -1", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples}, {true}});
  }
  // zero slope never crosses, even at an edge
  {
    LineBlock b(t0);
    b.run(40, 1).line(0, 3).end();
    cases.push_back({{"linear zero slope", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples}, {false}});
  }
  // an edge at the first value does not cross, one at the last value does: 5 to 9, a single
  // sample at 10, 13 to 40, then 33 down to 5
  {
    LineBlock b(t0);
    b.run(4, 1).line(1, 5).line(1, 1).line(3, 10).line(-7, 5).end();
    cases.push_back({{"linear ends on edges", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples},
                     {false, false, true, true}});
  }
  // slopes of 2^31 - 1, -2^31 and -(2^31 - 1) down to -2^31, each one sample, then
  // -1,073,741,823 and 1, which cross -3
  {
    LineBlock b(t0);
    b.line(INT32_MAX, 1).line(INT32_MIN, 1).line(-INT32_MAX, 1).run(2, 1).line(1073741823, 2).end();
    cases.push_back({{"linear slope extremes", b.payload, plain_info(t0, 6, full_low, full_high), mcs::kStatusOk, 0,
                      b.samples},
                     {false, false, false, true}});
  }
  // a 33-bit edge of 2^31 is never reached, 2^31 - 1 is
  {
    LineBlock b(t0);
    b.run(INT32_MAX - 100, 1).line(10, 10).end();
    cases.push_back({{"linear to the largest value", b.payload, plain_info(t0, 11, full_low, full_high),
                      mcs::kStatusOk, 0, b.samples},
                     {true}});
  }
  // 65,535 samples of slope 1, and of slope -32,768 down to -2,147,450,880
  {
    LineBlock b(t0);
    b.line(1, 65535).end();
    cases.push_back({{"linear count 65,535", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples}, {true}});
  }
  {
    LineBlock b(t0);
    b.line(-32768, 65535).end();
    cases.push_back({{"linear count 65,535 steep", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples},
                     {false}});
  }
  // first and last exactly at the header's minimum and maximum, rising and falling
  {
    LineBlock b(t0);
    b.line(2, 5).end();
    cases.push_back({{"linear at min and max", b.payload, plain_info(t0, 5, 2, 10), mcs::kStatusOk, 0, b.samples},
                     {true}});
    cases.push_back({{"linear first below min", b.payload, plain_info(t0, 5, 3, 10), mcs::kStatusValueRange, 0, {}},
                     {}});
    cases.push_back({{"linear last above max", b.payload, plain_info(t0, 5, 2, 9), mcs::kStatusValueRange, 0, {}},
                     {}});
  }
  {
    LineBlock b(t0);
    b.run(12, 1).line(-2, 5).end();
    cases.push_back({{"linear falling at max and min", b.payload, plain_info(t0, 6, 2, 12), mcs::kStatusOk, 0,
                      b.samples},
                     {true}});
    cases.push_back({{"linear falling last below min", b.payload, plain_info(t0, 6, 3, 12),
                      mcs::kStatusValueRange, 3, b.first(1)},
                     {}});
  }
  {
    LineBlock b(t0);
    b.line(-1, 5).end();
    cases.push_back({{"linear falling first above max", b.payload, plain_info(t0, 5, 0xfffffffbu, 0xfffffffeu),
                      mcs::kStatusValueRange, 0, {}},
                     {}});
  }
  // exact values beyond 32 bits, whose low 32 bits lie inside the full range
  {
    LineBlock b(t0);
    b.line(1 << 30, 4).end();
    cases.push_back({{"linear last at 2^32", b.payload, plain_info(t0, 4, full_low, full_high),
                      mcs::kStatusValueRange, 0, {}},
                     {}});
  }
  {
    LineBlock b(t0);
    b.run(INT32_MAX, 1).line(1, 1).end();
    cases.push_back({{"linear first at 2^31", b.payload, plain_info(t0, 2, full_low, full_high),
                      mcs::kStatusValueRange, 7, b.first(1)},
                     {}});
  }
  {
    LineBlock b(t0);
    b.run(INT32_MIN, 1).line(INT32_MIN, 65534).end();
    cases.push_back({{"linear last at -2^47", b.payload, plain_info(t0, 65535, full_low, full_high),
                      mcs::kStatusValueRange, 7, b.first(1)},
                     {}});
  }
  {
    LineBlock b(t0);
    b.run(INT32_MAX, 1).line(INT32_MAX, 65534).end();
    cases.push_back({{"linear last near 2^47", b.payload, plain_info(t0, 65535, full_low, full_high),
                      mcs::kStatusValueRange, 7, b.first(1)},
                     {}});
  }
  {
    // from -2^31 up to -65,536
    LineBlock b(t0);
    b.run(INT32_MIN, 1).line(32768, 65534).end();
    cases.push_back({{"linear from the smallest value", b.payload, plain_info(t0, 65535, full_low, full_high),
                      mcs::kStatusOk, 0, b.samples},
                     {false}});
  }

  // every fault on a linear segment behind a run of one sample, so at offset 3
  const std::vector<uint8_t> lead = {0x01, 0x00, 0x01};
  auto behind = [&](const std::vector<uint8_t>& tail) {
    std::vector<uint8_t> bytes = lead;
    bytes.insert(bytes.end(), tail.begin(), tail.end());
    return bytes;
  };
  const std::vector<mcs::DecodedSample> one = {{t0, 0, 0, 1}};
  cases.push_back({{"linear cut after the slope", behind({0x06, 0x02}), plain_info(t0, 2, 0, 9),
                    mcs::kStatusTruncated, 3, one},
                   {}});
  cases.push_back({{"linear cut in the slope", behind({0x06, 0x82}), plain_info(t0, 2, 0, 9), mcs::kStatusTruncated,
                    3, one},
                   {}});
  cases.push_back({{"linear cut in the count", behind({0x06, 0x02, 0x81}), plain_info(t0, 2, 0, 9),
                    mcs::kStatusTruncated, 3, one},
                   {}});
  cases.push_back({{"linear fifth slope byte above 0x0f", behind({0x06, 0x80, 0x80, 0x80, 0x80, 0x10, 0x01, 0x0f}),
                    plain_info(t0, 2, 0, 9), mcs::kStatusBadVarint, 3, one},
                   {}});
  cases.push_back({{"linear fifth slope byte with bit 7", behind({0x06, 0x80, 0x80, 0x80, 0x80, 0x81, 0x01, 0x0f}),
                    plain_info(t0, 2, 0, 9), mcs::kStatusBadVarint, 3, one},
                   {}});
  cases.push_back({{"linear third count byte with bit 7", behind({0x06, 0x02, 0x80, 0x80, 0x80, 0x0f}),
                    plain_info(t0, 2, 0, 9), mcs::kStatusBadVarint, 3, one},
                   {}});
  cases.push_back({{"linear zero count", behind({0x06, 0x02, 0x00, 0x0f}), plain_info(t0, 2, 0, 9),
                    mcs::kStatusZeroCount, 3, one},
                   {}});
  cases.push_back({{"linear count above header", behind({0x06, 0x02, 0x03, 0x0f}), plain_info(t0, 3, 0, 9),
                    mcs::kStatusCountOverflow, 3, one},
                   {}});
  cases.push_back({{"linear count of 65,536", behind({0x06, 0x00, 0x80, 0x80, 0x04, 0x0f}),
                    plain_info(t0, 65535, 0, 9), mcs::kStatusCountOverflow, 3, one},
                   {}});
  cases.push_back({{"linear value range", behind({0x06, 0x02, 0x0a, 0x0f}), plain_info(t0, 11, 0, 9),
                    mcs::kStatusValueRange, 3, one},
                   {}});
  {
    Directed d{"linear quality range", behind({0x04, 0x09, 0x06, 0x02, 0x01, 0x0f}), plain_info(t0, 2, 0, 9),
               mcs::kStatusQualityRange, 5, one};
    d.info.quality_high = 8;
    cases.push_back({d, {}});
  }
  {
    Directed d{"linear at next base", behind({0x06, 0x02, 0x03, 0x0f}), plain_info(t0, 4, 0, 9),
               mcs::kStatusTimeOrder, 3, one};
    d.info.has_next = true;
    d.info.next_bound = t0 + 3;
    cases.push_back({d, {}});
  }
  {
    // the last sample at 2^64 - 1 ends past the largest timestamp
    Directed d{"linear past the last timestamp", behind({0x06, 0x02, 0x02, 0x0f}), plain_info(kTimeMax - 2, 3, 0, 9),
               mcs::kStatusTimeOrder, 3, {{kTimeMax - 2, 0, 0, 1}}};
    cases.push_back({d, {}});
  }
  {
    // ten runs fill the first 30 bytes, and the segment at 30 reaches into the second beat
    LineBlock b(t0);
    for (int i = 0; i < 10; ++i) b.run(0, 1);
    b.line(-100, 5).end();
    cases.push_back({{"linear across a beat", b.payload, tight_info(b, t0), mcs::kStatusOk, 0, b.samples},
                     {false}});
    cases.push_back({{"linear across a bad beat", b.payload, tight_info(b, t0), mcs::kStatusPayloadReadError, 32,
                      b.first(10)},
                     {},
                     1});
  }
  return cases;
}

// header limits for a block, taken from its own samples
mcs::BlockInfo info_for(const mcs::Header& h, bool value_int, bool has_next, uint64_t next_bound) {
  mcs::BlockInfo info;
  info.base_time = h.base_time;
  info.sample_count = h.sample_count;
  info.min_value = h.min_value;
  info.max_value = h.max_value;
  info.quality_low = h.quality_low;
  info.quality_high = h.quality_high;
  info.value_int = value_int;
  info.has_next = has_next;
  info.next_bound = next_bound;
  return info;
}

// random blocks with every segment type, fuzzed payloads and headers, bad beats and crc verdicts
std::vector<BlockCase> random_blocks(std::mt19937_64& rng, size_t wanted, bool value_int, double fault_rate,
                                     int timeout_percent, int hold_percent = 0, bool xor_groups = false,
                                     size_t* xor_faults = nullptr, bool linear = false,
                                     size_t* linear_faults = nullptr) {
  std::vector<BlockCase> blocks;
  uint64_t archive_seed = rng();
  while (blocks.size() < wanted) {
    mcs::ArchiveSpec spec;
    spec.blocks = 16;
    spec.value_int = value_int;
    spec.mean_payload_bytes = 64 + static_cast<uint32_t>(rng() % 1500);
    spec.mean_run_bytes = 2.5 + static_cast<double>(rng() % 30) / 10.0;
    spec.literal_probability = static_cast<double>(rng() % 50) / 100.0;
    spec.max_literal_group = 1 + static_cast<uint32_t>(rng() % 40);
    spec.step_change_probability = static_cast<double>(rng() % 20) / 100.0;
    spec.quality_change_probability = static_cast<double>(rng() % 20) / 100.0;
    spec.special_value_probability = value_int ? 0.0 : 0.05;
    spec.padding_probability = (rng() % 3 == 0) ? 0.2 : 0.0;
    spec.large_block_probability = (rng() % 8 == 0) ? 0.1 : 0.0;
    spec.long_gap_probability = 0.05;
    spec.mean_step = 1 + rng() % 5000;
    spec.quality_low = static_cast<uint8_t>(rng() % 100);
    spec.quality_high = static_cast<uint8_t>(spec.quality_low + rng() % 100);
    spec.first_base_time = (rng() % 16 == 0) ? (kTimeMax - (1ull << 30)) : 1000 + rng() % 100000;
    spec.xor_groups = xor_groups;
    spec.linear_segments = linear;
    spec.linear_block_probability = 0.7;
    spec.linear_deviation = static_cast<uint32_t>(rng() % 4);
    mcs::Archive archive = mcs::make_archive(spec, archive_seed++);
    if (fault_rate > 0) {
      for (const mcs::FuzzCase& fault : mcs::fuzz_archive(archive, fault_rate, rng() & 1, rng())) {
        if (xor_faults && fault.kind.rfind("xor_", 0) == 0) ++*xor_faults;
        if (linear_faults && fault.kind.rfind("linear_", 0) == 0) ++*linear_faults;
      }
    }

    for (size_t k = 0; k < archive.headers.size() && blocks.size() < wanted; ++k) {
      const mcs::Header& h = archive.headers[k];
      bool has_next = k + 1 < archive.headers.size() && archive.headers[k + 1].base_time > h.base_time;
      uint64_t next_bound = has_next ? archive.headers[k + 1].base_time : 0;
      BlockCase block;
      block.label = "random " + std::to_string(blocks.size());
      block.payload = archive.payloads[k];
      block.info = info_for(h, value_int, has_next, next_bound);
      block.bits = k < archive.xor_blocks.size() && archive.xor_blocks[k];

      // header and beat faults on top of the payload fuzzing
      if (static_cast<double>(rng() % 1000) < fault_rate * 1000.0) {
        switch (rng() % 8) {
          case 0:
            block.info.sample_count = std::max<uint32_t>(1, block.info.sample_count - 1 - rng() % 3);
            break;
          case 1:
            block.info.sample_count = std::min<uint32_t>(65535, block.info.sample_count + 1);
            break;
          case 2:
            block.info.max_value = block.info.min_value;
            break;
          case 3:
            block.info.quality_high = block.info.quality_low;
            break;
          case 4:
            block.info.has_next = true;
            block.info.next_bound = h.base_time + 1 + rng() % 64;
            break;
          case 5:
            block.bad_beat = static_cast<int>(rng() % ((block.payload.size() + 31) / 32));
            break;
          case 6:
            block.payload.push_back(static_cast<uint8_t>(rng()));
            break;
          default:
            for (int i = 0; i < 3; ++i) block.payload[rng() % block.payload.size()] = static_cast<uint8_t>(rng());
            break;
        }
      }
      block.crc_ok = rng() % 10 != 0;
      block.timeout = static_cast<int>(rng() % 100) < timeout_percent;
      if (static_cast<int>(rng() % 100) < hold_percent) {
        block.timeout = false;
        block.bad_beat = -1;
        block.hold_beat = static_cast<int>(rng() % ((block.payload.size() + 31) / 32));
      }
      block.bucket_pos = static_cast<uint16_t>(rng() % 2048);
      block.bucket_edge = rng();
      block.bucket_edge_top = rng() & 1;
      settle(block);
      blocks.push_back(block);
    }
  }
  return blocks;
}

// short payloads of tags and varint-like bytes, most of them broken somewhere
std::vector<BlockCase> garbage_blocks(std::mt19937_64& rng, size_t wanted, bool value_int) {
  static const uint8_t kTags[] = {0x01, 0x02, 0x03, 0x04, 0x0f, 0x06, 0x00, 0x05, 0xff};
  std::vector<BlockCase> blocks;
  uint64_t base = 1000 + rng() % 1000;
  for (size_t k = 0; k < wanted; ++k) {
    BlockCase block;
    block.label = "garbage " + std::to_string(k);
    size_t length = 1 + rng() % 120;
    for (size_t i = 0; i < length; ++i) {
      uint8_t byte;
      switch (rng() % 5) {
        case 0: byte = kTags[rng() % 6]; break;
        case 1: byte = (rng() % 8) ? kTags[rng() % 6] : kTags[rng() % 9]; break;
        case 2: byte = static_cast<uint8_t>(0x80 | (rng() & 0x7f)); break;
        default: byte = static_cast<uint8_t>(rng() % 4); break;
      }
      block.payload.push_back(byte);
    }
    if (rng() % 2) block.payload.back() = 0x0f;
    block.info.base_time = (rng() % 8 == 0) ? kTimeMax - rng() % 64 : base;
    block.info.sample_count = 1 + static_cast<uint32_t>(rng() % 40);
    block.info.min_value = static_cast<uint32_t>(rng() % 3) - 1;
    block.info.max_value = block.info.min_value + static_cast<uint32_t>(rng() % 200);
    block.info.quality_low = static_cast<uint8_t>(rng() % 3);
    block.info.quality_high = static_cast<uint8_t>(block.info.quality_low + rng() % 3);
    block.info.value_int = value_int;
    block.info.has_next = rng() % 2;
    block.info.next_bound = base + rng() % 300;
    if (rng() % 10 == 0) block.bad_beat = static_cast<int>(rng() % ((length + 31) / 32));
    block.crc_ok = rng() % 4 != 0;
    settle(block);
    blocks.push_back(block);
    base += rng() % 500;
  }
  return blocks;
}

// XOR codes: repeat strings of any length, new windows and reuses. The first code that is not a
// repeat opens a window unless reuse_first asks for the BAD_XOR case.
struct CodeMix {
  int repeat_percent = 30;
  int long_string_percent = 3;
  int fresh_percent = 25;
  bool reuse_first = false;
  bool wide_window = false;
};

std::vector<mcs::XorCode> random_codes(std::mt19937_64& rng, size_t wanted, const CodeMix& mix) {
  std::vector<mcs::XorCode> codes;
  bool window = false;
  while (codes.size() < wanted) {
    const int roll = static_cast<int>(rng() % 100);
    if (roll < mix.repeat_percent) {
      size_t string = 1 + rng() % 4;
      if (static_cast<int>(rng() % 100) < mix.long_string_percent) string = 20 + rng() % 400;
      for (size_t i = 0; i < string && codes.size() < wanted; ++i) codes.push_back(mcs::xor_repeat());
      continue;
    }
    const uint32_t bits = static_cast<uint32_t>(rng());
    if ((!window && !mix.reuse_first) || static_cast<int>(rng() % 100) < mix.fresh_percent) {
      const uint8_t len = static_cast<uint8_t>(1 + rng() % 32);
      uint8_t lead = static_cast<uint8_t>(rng() % (33 - len));
      if (mix.wide_window && rng() % 4 == 0) lead = static_cast<uint8_t>(33 - len + rng() % (len < 2 ? 1 : len - 1));
      if (lead > 31) lead = 31;
      codes.push_back(mcs::xor_new_window(lead, len, bits));
      window = true;
    } else {
      // a reuse code writes the window's len bits; the encoder takes len from the code
      uint8_t len = 1 + rng() % 32;
      for (auto it = codes.rbegin(); it != codes.rend(); ++it) {
        if (it->kind == mcs::XorCode::NewWindow) {
          len = it->len;
          break;
        }
      }
      codes.push_back(mcs::xor_reuse(len, bits));
    }
  }
  return codes;
}

// filler of exactly n bytes (n >= 2) made of step changes to 1, each 2 to 11 bytes long
void pad_with_steps(std::vector<mcs::Segment>& segments, uint32_t n) {
  while (n > 0) {
    uint32_t take = std::min<uint32_t>(n, 11);
    if (n - take == 1) take -= 2;
    mcs::Segment step = mcs::step_segment(1);
    step.varint_padding = static_cast<uint8_t>(take - 2);
    segments.push_back(step);
    n -= take;
  }
}

struct XorShape {
  int xor_percent = 40;
  size_t max_codes = 200;
  CodeMix codes;
  int pad_fault_percent = 0;
  bool beat_ends = false;  // every group ends in the last three bytes of a beat, then a short segment
};

// binary32 block mixing XOR groups with the byte-coded segments
std::vector<mcs::Segment> xor_segments(std::mt19937_64& rng, const XorShape& shape, uint32_t samples_wanted,
                                       uint8_t quality_low, uint8_t quality_high) {
  std::vector<mcs::Segment> segments;
  uint32_t samples = 0;
  uint32_t value = 0;
  while (samples < samples_wanted) {
    const int roll = static_cast<int>(rng() % 100);
    if (roll < shape.xor_percent || shape.beat_ends) {
      const size_t wanted = 1 + rng() % shape.max_codes;
      mcs::Segment group = mcs::xor_code_segment(random_codes(rng, wanted, shape.codes));
      if (static_cast<int>(rng() % 100) < shape.pad_fault_percent) group.pad_bits = static_cast<uint8_t>(1u << (rng() % 8));
      if (shape.beat_ends) {
        const uint32_t at = static_cast<uint32_t>(mcs::encode_segments(segments).size());
        const uint32_t length = static_cast<uint32_t>(mcs::segment_bytes(group, value));
        const uint32_t end_in_beat = kBeatBytes - 1 - static_cast<uint32_t>(rng() % 3);
        uint32_t gap = (end_in_beat + 1 + 4 * kBeatBytes - (at + length) % kBeatBytes) % kBeatBytes;
        if (gap == 1) gap += kBeatBytes;
        if (gap) pad_with_steps(segments, gap);
      }
      segments.push_back(group);
      samples += group.count;
      if (shape.beat_ends) {
        // a short segment right after the group's byte boundary
        if (rng() % 2) {
          segments.push_back(mcs::quality_segment(static_cast<uint8_t>(quality_low + rng() % (quality_high - quality_low + 1))));
        } else {
          segments.push_back(mcs::run_segment(static_cast<int32_t>(rng() % 5) - 2, 1));
          ++samples;
        }
      }
    } else if (roll < shape.xor_percent + 25) {
      mcs::Segment run = mcs::run_segment(static_cast<int32_t>(rng() % 9) - 4, 1 + static_cast<uint32_t>(rng() % 20));
      samples += run.count;
      segments.push_back(run);
    } else if (roll < shape.xor_percent + 40) {
      std::vector<int32_t> deltas;
      const size_t n = 1 + rng() % 10;
      for (size_t i = 0; i < n; ++i) deltas.push_back(static_cast<int32_t>(rng()));
      samples += static_cast<uint32_t>(n);
      segments.push_back(mcs::literal_segment(deltas));
    } else if (roll < shape.xor_percent + 50) {
      segments.push_back(mcs::step_segment(1 + rng() % 3000));
    } else {
      segments.push_back(mcs::quality_segment(static_cast<uint8_t>(quality_low + rng() % (quality_high - quality_low + 1))));
    }
  }
  segments.push_back(mcs::end_segment());
  return segments;
}

std::vector<BlockCase> xor_blocks(std::mt19937_64& rng, size_t wanted, const XorShape& shape, double fault_rate,
                                  int timeout_percent, int hold_percent, uint32_t samples_max = 600) {
  std::vector<BlockCase> blocks;
  uint64_t base = (rng() % 16 == 0) ? (kTimeMax - (1ull << 24)) : 1000 + rng() % 100000;
  for (size_t k = 0; k < wanted; ++k) {
    BlockCase block;
    block.label = "xor " + std::to_string(k);
    const uint8_t quality_low = static_cast<uint8_t>(rng() % 100);
    const uint8_t quality_high = static_cast<uint8_t>(quality_low + rng() % 100);
    const uint32_t samples = 1 + static_cast<uint32_t>(rng() % samples_max);
    std::vector<mcs::Segment> segments = xor_segments(rng, shape, samples, quality_low, quality_high);
    block.payload = mcs::encode_segments(segments);
    block.bits = mcs::holds_xor(segments);
    mcs::Header h = mcs::summarize_block(segments, base, false, quality_low);
    const std::vector<mcs::DecodedSample> all = mcs::expand_segments(segments, base, quality_low);
    const uint64_t end = all.empty() ? base + 1 : all.back().time + all.back().step;
    const bool has_next = end > base && end < kTimeMax - 4096 && rng() % 4 != 0;
    block.info = info_for(h, false, has_next, has_next ? end + rng() % 3 : 0);
    block.info.sample_count = std::min<uint32_t>(65535, block.info.sample_count);

    if (static_cast<double>(rng() % 1000) < fault_rate * 1000.0) {
      switch (rng() % 8) {
        case 0:
          block.info.sample_count = std::max<uint32_t>(1, block.info.sample_count - 1 - rng() % 3);
          break;
        case 1:
          block.info.max_value = block.info.min_value;
          break;
        case 2:
          block.info.quality_high = block.info.quality_low;
          break;
        case 3:
          block.info.has_next = true;
          block.info.next_bound = base + 1 + rng() % 256;
          break;
        case 4:
          block.bad_beat = static_cast<int>(rng() % ((block.payload.size() + 31) / 32));
          break;
        case 5:
          block.payload.resize(1 + rng() % block.payload.size());
          break;
        default: {
          // flip bits anywhere, which often lands in a code stream
          for (int i = 0; i < 1 + static_cast<int>(rng() % 3); ++i) {
            block.payload[rng() % block.payload.size()] ^= static_cast<uint8_t>(1u << (rng() % 8));
          }
          break;
        }
      }
    }
    block.crc_ok = rng() % 10 != 0;
    block.timeout = static_cast<int>(rng() % 100) < timeout_percent;
    if (static_cast<int>(rng() % 100) < hold_percent) {
      block.timeout = false;
      block.bad_beat = -1;
      block.hold_beat = static_cast<int>(rng() % ((block.payload.size() + 31) / 32));
    }
    block.bucket_pos = static_cast<uint16_t>(rng() % 2048);
    block.bucket_edge = rng();
    block.bucket_edge_top = rng() & 1;
    settle(block);
    blocks.push_back(block);
    base = (end > base && end < kTimeMax - (1ull << 20)) ? end + rng() % 50 : 1000 + rng() % 1000;
  }
  return blocks;
}

// edges drawn from the blocks' own samples so that segments cross them, with the extremes
// of the 33-bit range now and then
EdgeSet edges_from(std::mt19937_64& rng, const std::vector<BlockCase>& blocks) {
  std::vector<int64_t> values;
  const size_t wanted = rng() % (kValueEdges + 1);
  for (size_t tries = 0; values.size() < wanted && tries < 200; ++tries) {
    const BlockCase& block = blocks[rng() % blocks.size()];
    int64_t value;
    switch (rng() % 8) {
      case 0: value = (rng() & 1) ? 2147483648ll : -2147483648ll; break;
      case 1: value = static_cast<int32_t>(rng()); break;
      default:
        if (block.expect.samples.empty()) continue;
        value = static_cast<int32_t>(block.expect.samples[rng() % block.expect.samples.size()].value) +
                static_cast<int64_t>(rng() % 3);
        break;
    }
    if (std::find(values.begin(), values.end(), value) == values.end()) values.push_back(value);
  }
  return shuffled_edges(rng, values);
}

// a stream of linear segments with a few step and quality changes, at most 65,535 samples
std::vector<BlockCase> linear_rate_blocks(std::mt19937_64& rng, size_t count, uint32_t bytes_wanted,
                                          uint64_t& segments, uint64_t& unpaired) {
  std::vector<BlockCase> blocks;
  uint64_t base = 100000;
  for (size_t k = 0; k < count; ++k) {
    LineBlock b(base, 10);
    bool change_before = false;
    while (b.payload.size() < bytes_wanted && b.samples.size() < 65000) {
      const int roll = static_cast<int>(rng() % 100);
      if (roll < 2 || roll >= 97) {
        if (change_before) ++unpaired;
        if (roll < 2) {
          b.set_step(1 + rng() % 1000);
        } else {
          b.set_quality(static_cast<uint8_t>(10 + rng() % 5));
        }
        change_before = true;
        continue;
      }
      // two-byte slopes mostly, kept within a million of zero
      int32_t slope = static_cast<int32_t>(64 + rng() % 8000);
      if (b.value > 0 || (b.value > -1000000 && (rng() & 1))) slope = -slope;
      b.line(slope, 1 + static_cast<uint32_t>(rng() % 16));
      ++segments;
      change_before = false;
    }
    if (change_before) ++unpaired;
    b.end();
    BlockCase block;
    block.label = "linear rate " + std::to_string(k);
    block.payload = b.payload;
    block.info = tight_info(b, base);
    block.info.quality_low = 10;
    block.info.quality_high = 14;
    block.info.has_next = k + 1 < count;
    block.info.next_bound = b.time + 1;
    settle(block);
    // the model's decode must agree with the samples expanded here
    bool same = block.expect.status == mcs::kStatusOk && block.expect.samples.size() == b.samples.size();
    for (size_t i = 0; same && i < b.samples.size(); ++i) {
      same = block.expect.samples[i].value == b.samples[i].value && block.expect.samples[i].time == b.samples[i].time;
    }
    if (!same) block.label += " (model disagrees)";
    blocks.push_back(block);
    base = b.time + 1;
  }
  return blocks;
}

// one-line payloads that end exactly on the beat boundary without an end marker: a literal
// group of 30 values, ten runs and a quality change, and an XOR group and two runs
std::vector<BlockCase> beat_end_blocks(std::mt19937_64& rng) {
  const uint64_t t0 = 3000 + rng() % 1000;
  std::vector<std::vector<mcs::Segment>> shapes(3);

  std::vector<int32_t> deltas;
  for (int i = 0; i < 30; ++i) deltas.push_back(static_cast<int32_t>(rng() % 127) - 63);
  shapes[0].push_back(mcs::literal_segment(deltas));

  for (int i = 0; i < 10; ++i) {
    shapes[1].push_back(mcs::run_segment(static_cast<int32_t>(rng() % 127) - 63, 1 + static_cast<uint32_t>(rng() % 127)));
  }
  shapes[1].push_back(mcs::quality_segment(static_cast<uint8_t>(rng() % 100)));

  // four new-window codes of 44 bits and 16 repeats fill 24 bytes with no pad bits
  std::vector<mcs::XorCode> codes;
  for (int i = 0; i < 4; ++i) codes.push_back(mcs::xor_new_window(0, 32, static_cast<uint32_t>(rng())));
  for (int i = 0; i < 16; ++i) codes.push_back(mcs::xor_repeat());
  shapes[2].push_back(mcs::xor_code_segment(codes));
  shapes[2].push_back(mcs::run_segment(0, 1 + static_cast<uint32_t>(rng() % 127)));
  shapes[2].push_back(mcs::run_segment(0, 1 + static_cast<uint32_t>(rng() % 127)));

  const char* labels[] = {"literal group", "runs and a quality change", "xor group and runs"};
  std::vector<BlockCase> blocks;
  for (size_t k = 0; k < shapes.size(); ++k) {
    const bool value_int = k != 2;
    BlockCase block;
    block.label = std::string("beat end, ") + labels[k];
    block.payload = mcs::encode_segments(shapes[k]);
    block.info = info_for(mcs::summarize_block(shapes[k], t0, value_int, 0), value_int, false, 0);
    block.bits = !value_int;
    block.bucket_pos = static_cast<uint16_t>(rng() % 2048);
    block.bucket_edge = rng();
    settle(block);
    blocks.push_back(block);
  }
  return blocks;
}

uint64_t arg_value(VerilatedContext& context, const char* name, uint64_t fallback) {
  std::string key = std::string(name) + "=";
  const char* arg = context.commandArgsPlusMatch(key.c_str());
  if (arg && std::strlen(arg) > key.size() + 1) return std::strtoull(arg + key.size() + 1, nullptr, 0);
  return fallback;
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  const uint64_t seed = arg_value(context, "seed", 1);
  uint64_t power_up_failures = 0;
  const size_t random_count = arg_value(context, "blocks", 400);

  // payloads that end on a beat boundary, each the first block of a fresh lane whose byte
  // window powers up with values drawn from the seed
  {
    constexpr int kPowerUps = 16;
    std::mt19937_64 local(seed + 5);
    uint64_t blocks_run = 0;
    uint64_t failures = 0;
    for (int round = 0; round < kPowerUps; ++round) {
      for (BlockCase& block : beat_end_blocks(local)) {
        Bench fresh(&context, seed * kPowerUps + static_cast<uint64_t>(round));
        fresh.power_up(static_cast<uint32_t>(local()) | 1u);
        fresh.reset(4);
        fresh.check(block.payload.size() == kBeatBytes, block.label + ": payload of one beat");
        fresh.check(block.expect.status == mcs::kStatusTruncated && block.expect.offset == kBeatBytes,
                    block.label + ": model truncates at the payload length");
        fresh.job_start(block.info.value_int);
        std::vector<BlockCase> one = {block};
        fresh.run(one, Traffic());
        failures += fresh.failed() != 0;
        ++blocks_run;
      }
    }
    std::printf("lane: beat-end payloads after power-up, %llu blocks, %llu failed\n",
                static_cast<unsigned long long>(blocks_run), static_cast<unsigned long long>(failures));
    power_up_failures = failures;
  }

  Bench bench(&context, seed);
  bench.check(power_up_failures == 0, "beat-end payloads after power-up");
  bench.reset(4);
  bench.job_start(true);

  // directed payloads, hand-worked expectations checked against the model as well
  std::vector<BlockCase> directed;
  for (const Directed& d : directed_cases()) {
    BlockCase block;
    block.label = d.label;
    block.payload = d.payload;
    block.info = d.info;
    settle(block);
    bool model_agrees = block.expect.status == d.status && block.expect.offset == d.offset &&
                        block.expect.samples.size() == d.samples.size();
    for (size_t i = 0; model_agrees && i < d.samples.size(); ++i) {
      const mcs::DecodedSample& a = block.expect.samples[i];
      const mcs::DecodedSample& b = d.samples[i];
      model_agrees = a.time == b.time && a.value == b.value && a.quality == b.quality && a.step == b.step;
    }
    bench.check(model_agrees, "model disagrees with the hand-worked case " + d.label);
    block.expect.status = d.status;
    block.expect.offset = d.offset;
    block.expect.samples = d.samples;
    directed.push_back(block);
  }
  bench.run(directed, Traffic());
  {
    // a crc mismatch on a clean payload
    std::vector<BlockCase> verdicts(directed.begin(), directed.begin() + 1);
    verdicts[0].crc_ok = false;
    for (BlockCase& b : verdicts) settle(b);
    bench.check(verdicts[0].expect.status == mcs::kStatusCrcMismatch && verdicts[0].expect.offset == 4,
                "crc mismatch expected at the payload length");
    bench.run(verdicts, Traffic());
  }

  // linear segments worked out by hand, each against the model, under a job with edges
  {
    bench.job_start(true, shuffled_edges(bench.rng(), directed_edges()));
    std::vector<BlockCase> blocks;
    for (const LinearDirected& c : linear_cases()) {
      const Directed& d = c.d;
      BlockCase block;
      block.label = d.label;
      block.payload = d.payload;
      block.info = d.info;
      block.bad_beat = c.bad_beat;
      block.crossings = c.crossings;
      settle(block);
      bool model_agrees = block.expect.status == d.status && block.expect.offset == d.offset &&
                          block.expect.samples.size() == d.samples.size();
      for (size_t i = 0; model_agrees && i < d.samples.size(); ++i) {
        const mcs::DecodedSample& a = block.expect.samples[i];
        const mcs::DecodedSample& b = d.samples[i];
        model_agrees = a.time == b.time && a.value == b.value && a.quality == b.quality && a.step == b.step;
      }
      bench.check(model_agrees, "model disagrees with the hand-worked case " + d.label);
      block.expect.status = d.status;
      block.expect.offset = d.offset;
      block.expect.samples = d.samples;
      blocks.push_back(block);
    }
    const uint64_t before = bench.failed();
    const uint64_t marks = bench.crossing_marks();
    bench.run(blocks, Traffic());
    std::printf("lane: linear hand-worked, %zu blocks, %llu crossing marks, %llu failures\n", blocks.size(),
                static_cast<unsigned long long>(bench.crossing_marks() - marks),
                static_cast<unsigned long long>(bench.failed() - before));

    // tag 0x06 in binary32 blocks is an unknown segment of one byte
    EdgeSet none;
    bench.job_start(false, none);
    std::vector<BlockCase> floats;
    const std::vector<std::pair<std::vector<uint8_t>, uint32_t>> payloads = {
        {{0x06, 0x02, 0x01, 0x0f}, 0}, {{0x01, 0x00, 0x01, 0x06, 0x02, 0x01, 0x0f}, 3}};
    for (const auto& payload : payloads) {
      BlockCase block;
      block.label = "linear tag in binary32 at " + std::to_string(payload.second);
      block.payload = payload.first;
      block.info = plain_info(9000, 2, 0, 0);
      block.info.value_int = false;
      settle(block);
      bench.check(block.expect.status == mcs::kStatusUnknownSegment && block.expect.offset == payload.second,
                  "model finds tag 0x06 unknown in a binary32 block");
      block.expect.status = mcs::kStatusUnknownSegment;
      block.expect.offset = payload.second;
      block.expect.samples.assign(payload.second ? 1 : 0, {9000, 0, 0, 1});
      floats.push_back(block);
    }
    bench.run(floats, Traffic());
  }

  // random blocks under random beat gaps, backpressure, verdict delays, timeouts and payloads
  // that memory holds until the lane skips them
  const struct {
    const char* name;
    bool value_int;
    double fault_rate;
    Traffic traffic;
    int timeout_percent;
    int hold_percent;
  } mixes[] = {
      {"clean int", true, 0.0, {0, 100, 0, false, 300}, 0, 0},
      {"clean float, backpressure", false, 0.0, {20, 40, 8, true, 300}, 0, 0},
      {"faults int", true, 0.5, {10, 70, 20, true, 300}, 0, 0},
      {"faults float", false, 0.5, {30, 90, 3, false, 300}, 0, 0},
      {"timeouts", true, 0.2, {15, 60, 10, true, 60, 2, 20}, 40, 0},
      {"three blocks held", true, 0.3, {10, 70, 10, true, 300, 3, 5}, 10, 0},
      {"four blocks held", true, 0.3, {10, 70, 10, true, 300, 4, 5}, 10, 0},
      {"memory holds", true, 0.5, {10, 80, 10, true, 300, 3, 5}, 0, 50},
      {"memory holds, clean", false, 0.0, {5, 90, 4, false, 300, 3, 0}, 0, 40},
  };
  for (const auto& mix : mixes) {
    size_t linear_faults = 0;
    std::vector<BlockCase> blocks =
        random_blocks(bench.rng(), random_count / 5, mix.value_int, mix.fault_rate, mix.timeout_percent,
                      mix.hold_percent, false, nullptr, mix.value_int, &linear_faults);
    bench.job_start(mix.value_int, mix.value_int ? edges_from(bench.rng(), blocks) : EdgeSet());
    uint64_t before = bench.failed();
    uint64_t linear_before = bench.linear_elements();
    uint64_t marks_before = bench.crossing_marks();
    bench.run(blocks, mix.traffic);
    std::printf("lane: mix '%s', %zu blocks, %llu linear elements, %llu crossing marks, %zu linear faults drawn, "
                "%llu failures\n",
                mix.name, blocks.size(), static_cast<unsigned long long>(bench.linear_elements() - linear_before),
                static_cast<unsigned long long>(bench.crossing_marks() - marks_before), linear_faults,
                static_cast<unsigned long long>(bench.failed() - before));
    if (mix.value_int) {
      bench.check(bench.linear_elements() > linear_before, std::string("linear elements in the mix ") + mix.name);
    }
  }
  bench.check(bench.crossing_marks() > 0, "crossing marks in the integer mixes");

  // xor groups, worked out by hand: the example of the format, a pad bit of one behind a value
  // out of range, a reuse code without a window, a window past 32 bits, bad counts and strings
  // cut by the payload length inside a beat and at its end. A clean block follows each.
  {
    bench.job_start(false);
    const uint64_t t0 = 7000;
    mcs::BlockInfo info = plain_info(t0, 1, 0x00080000u, 0x00080000u);
    info.value_int = false;
    mcs::BlockInfo one = info;
    one.min_value = one.max_value = 0x3f800000u;
    mcs::BlockInfo strings = info;
    strings.sample_count = 300;
    strings.min_value = strings.max_value = 0;
    mcs::BlockInfo strings_one = strings;
    strings_one.min_value = strings_one.max_value = 0x3f800000u;
    std::vector<uint8_t> beat_string = {0x05, 0xfa, 0x01};
    beat_string.resize(32, 0x00);
    std::vector<uint8_t> short_string = {0x05, 0xfa, 0x01};
    short_string.resize(20, 0x00);
    std::vector<mcs::DecodedSample> beat_samples;
    for (uint64_t i = 0; i < 232; ++i) beat_samples.push_back({t0 + i, 0, 0, 1});
    const std::vector<Directed> cases = {
        {"xor example", {0x05, 0x01, 0x33, 0x10, 0x0f}, info, mcs::kStatusOk, 0, {{t0, 0x00080000u, 0, 1}}},
        {"xor pad bit", {0x05, 0x01, 0x33, 0x30, 0x0f}, info, mcs::kStatusBadXor, 3, {{t0, 0x00080000u, 0, 1}}},
        {"xor reuse first", {0x05, 0x01, 0x01, 0x0f}, info, mcs::kStatusBadXor, 2, {}},
        {"xor wide window", {0x05, 0x01, 0xff, 0x00, 0x0f}, info, mcs::kStatusBadXor, 2, {}},
        {"xor cut", {0x05, 0x01, 0x33}, info, mcs::kStatusTruncated, 2, {}},
        {"xor zero count", {0x05, 0x00, 0x0f}, info, mcs::kStatusZeroCount, 0, {}},
        {"xor count above header", {0x05, 0x02, 0x33, 0x10, 0x0f}, info, mcs::kStatusCountOverflow, 0, {}},
        {"xor pad behind range", {0x05, 0x01, 0x07, 0x90, 0x0f}, one, mcs::kStatusValueRange, 2, {}},
        {"xor string to beat end, range", beat_string, strings_one, mcs::kStatusValueRange, 3, {}},
        {"xor string to beat end", beat_string, strings, mcs::kStatusTruncated, 32, beat_samples},
        {"xor string cut in beat", short_string, strings_one, mcs::kStatusTruncated, 3, {}},
    };
    std::vector<BlockCase> blocks;
    for (const Directed& d : cases) {
      BlockCase block;
      block.label = d.label;
      block.payload = d.payload;
      block.info = d.info;
      block.bits = true;
      settle(block);
      bool model_agrees = block.expect.status == d.status && block.expect.offset == d.offset &&
                          block.expect.samples.size() == d.samples.size();
      for (size_t i = 0; model_agrees && i < d.samples.size(); ++i) {
        model_agrees = block.expect.samples[i].value == d.samples[i].value &&
                       block.expect.samples[i].time == d.samples[i].time;
      }
      bench.check(model_agrees, "model disagrees with the hand-worked case " + d.label);
      block.expect.status = d.status;
      block.expect.offset = d.offset;
      block.expect.samples = d.samples;
      blocks.push_back(block);
      BlockCase clean = block;
      clean.label = "clean after " + d.label;
      clean.payload = cases[0].payload;
      clean.info = cases[0].info;
      settle(clean);
      blocks.push_back(clean);
    }
    {
      // a read error in the middle of a long group, then a clean block
      std::mt19937_64 local(seed);
      std::vector<mcs::Segment> segments = {mcs::xor_code_segment(random_codes(local, 900, CodeMix())),
                                            mcs::end_segment()};
      BlockCase block;
      block.label = "xor read error mid-group";
      block.payload = mcs::encode_segments(segments);
      block.info = info_for(mcs::summarize_block(segments, t0, false, 0), false, false, 0);
      block.bad_beat = 3;
      block.bits = true;
      settle(block);
      bench.check(block.expect.status == mcs::kStatusPayloadReadError && block.expect.offset == 96,
                  "model finds the read error in the middle of the group");
      blocks.push_back(block);
      BlockCase clean = blocks[1];
      settle(clean);
      blocks.push_back(clean);
    }
    uint64_t before = bench.failed();
    bench.run(blocks, Traffic());
    std::printf("lane: xor hand-worked, %zu blocks, %llu failures\n", blocks.size(),
                static_cast<unsigned long long>(bench.failed() - before));
  }

  // xor mixes in binary32 blocks
  {
    struct XorMix {
      const char* name;
      XorShape shape;
      double fault_rate;
      Traffic traffic;
      int timeout_percent;
      int hold_percent;
      uint32_t samples_max;
    };
    XorShape plain;
    XorShape strings;
    strings.codes.long_string_percent = 25;
    strings.codes.repeat_percent = 50;
    XorShape broken;
    broken.codes.wide_window = true;
    broken.pad_fault_percent = 6;
    XorShape reuse_first = broken;
    reuse_first.codes.reuse_first = true;
    XorShape beat_ends;
    beat_ends.beat_ends = true;
    beat_ends.max_codes = 120;
    const std::vector<XorMix> xor_mixes = {
        {"xor clean", plain, 0.0, {0, 100, 0, false, 300}, 0, 0, 600},
        {"xor strings, backpressure", strings, 0.0, {20, 40, 8, true, 300}, 0, 0, 2000},
        {"xor faults", broken, 0.5, {10, 70, 10, true, 300}, 0, 0, 600},
        {"xor reuse first", reuse_first, 0.3, {10, 90, 3, false, 300}, 0, 0, 300},
        {"xor timeouts", plain, 0.2, {15, 60, 10, true, 60, 2, 20}, 40, 0, 600},
        {"xor memory holds", strings, 0.3, {10, 80, 10, true, 300, 3, 5}, 0, 50, 1500},
        {"xor beat ends, fifo full", beat_ends, 0.0, {0, 30, 4, true, 300, 3, 0}, 0, 0, 4000},
    };
    for (const XorMix& mix : xor_mixes) {
      bench.job_start(false);
      const size_t count = mix.samples_max > 1000 ? random_count / 20 : random_count / 5;
      std::vector<BlockCase> blocks = xor_blocks(bench.rng(), count, mix.shape, mix.fault_rate,
                                                 mix.timeout_percent, mix.hold_percent, mix.samples_max);
      uint64_t before = bench.failed();
      uint64_t full_before = bench.fifo_full();
      bench.run(blocks, mix.traffic);
      std::printf("lane: mix '%s', %zu blocks, %llu beats into a full fifo, %llu failures\n", mix.name,
                  blocks.size(), static_cast<unsigned long long>(bench.fifo_full() - full_before),
                  static_cast<unsigned long long>(bench.failed() - before));
      if (mix.shape.beat_ends) bench.check(bench.fifo_full() > full_before, "input fifo filled in the beat-end mix");
    }
  }

  // the model's own float archives with XOR groups, and its fuzzer's faults
  {
    bench.job_start(false);
    size_t xor_faults = 0;
    std::vector<BlockCase> blocks =
        random_blocks(bench.rng(), random_count / 2, false, 0.5, 0, 0, true, &xor_faults);
    size_t with_bits = 0;
    for (const BlockCase& b : blocks) with_bits += b.bits;
    uint64_t before = bench.failed();
    bench.run(blocks, {10, 70, 10, true, 300});
    std::printf("lane: mix 'xor fuzzer', %zu blocks, %zu with XOR groups, %zu XOR faults drawn, %llu failures\n",
                blocks.size(), with_bits, xor_faults, static_cast<unsigned long long>(bench.failed() - before));
    bench.check(with_bits > 0 && xor_faults > 0, "the model's archives hold XOR groups and XOR faults");
  }

  // broken payloads in bulk, every structural check at many offsets
  {
    bench.job_start(true);
    std::vector<BlockCase> blocks = garbage_blocks(bench.rng(), random_count, true);
    uint64_t before = bench.failed();
    bench.run(blocks, {10, 70, 4, true, 300});
    std::printf("lane: mix 'garbage', %zu blocks, %llu failures\n", blocks.size(),
                static_cast<unsigned long long>(bench.failed() - before));
  }

  // abort and reset in mid-traffic, then clean traffic again
  for (int round = 0; round < 4; ++round) {
    bench.job_start(true);
    std::vector<BlockCase> blocks = random_blocks(bench.rng(), 12, true, 0.3, 0);
    Stop stop;
    stop.kind = (round & 1) ? Stop::Reset : Stop::Abort;
    stop.after_cycles = 50 + bench.rng()() % 2000;
    stop.hold_cycles = 2 + static_cast<int>(bench.rng()() % 20);
    bench.run(blocks, {10, 80, 5, true, 300}, stop);
    bench.job_start(true);
    std::vector<BlockCase> after = random_blocks(bench.rng(), 6, true, 0.3, 0);
    bench.run(after, {10, 80, 5, true, 300});
  }

  // sustained rate on a run-heavy payload, no backpressure
  {
    bench.job_start(true);
    mcs::ArchiveSpec spec;
    spec.blocks = 6;
    spec.value_int = true;
    spec.mean_payload_bytes = 12000;
    spec.mean_run_bytes = 5.2;
    spec.literal_probability = 0.0;
    spec.step_change_probability = 0.02;
    spec.quality_change_probability = 0.03;
    mcs::Archive archive = mcs::make_archive(spec, seed + 7);
    std::vector<BlockCase> blocks;
    uint64_t bytes = 0;
    uint64_t run_bytes = 0;
    uint64_t runs = 0;
    uint64_t others = 0;
    uint64_t unpaired = 0;
    for (size_t k = 0; k < archive.headers.size(); ++k) {
      const mcs::Header& h = archive.headers[k];
      bool has_next = k + 1 < archive.headers.size();
      BlockCase block;
      block.label = "rate " + std::to_string(k);
      block.payload = archive.payloads[k];
      block.info = info_for(h, true, has_next, has_next ? archive.headers[k + 1].base_time : 0);
      settle(block);
      bench.check(block.expect.status == mcs::kStatusOk, "rate payload decodes clean in the model");
      bytes += block.payload.size();
      const std::vector<mcs::Segment>& segments = archive.segments[k];
      for (size_t i = 0; i < segments.size(); ++i) {
        const mcs::Segment::Kind kind = segments[i].kind;
        if (kind == mcs::Segment::Run) {
          run_bytes += mcs::encode_segments({segments[i]}).size();
          ++runs;
        } else if (kind != mcs::Segment::End) {
          ++others;
          // a change followed by another change retires alone
          const mcs::Segment::Kind next = segments[i + 1].kind;
          if (next == mcs::Segment::Step || next == mcs::Segment::Quality) ++unpaired;
        }
      }
      blocks.push_back(block);
    }
    uint64_t cycles = bench.run(blocks, Traffic());
    double rate = static_cast<double>(bytes) / static_cast<double>(cycles);
    double mean_run = runs ? static_cast<double>(run_bytes) / static_cast<double>(runs) : 0.0;
    std::printf("lane: %llu payload bytes in %llu cycles, %.3f bytes per cycle "
                "(%llu runs of %.2f bytes mean, %llu other segments, %llu of them alone, %zu blocks)\n",
                static_cast<unsigned long long>(bytes), static_cast<unsigned long long>(cycles), rate,
                static_cast<unsigned long long>(runs), mean_run, static_cast<unsigned long long>(others),
                static_cast<unsigned long long>(unpaired), blocks.size());
    bench.check(mean_run >= 4.0, "rate payload has a mean run of at least 4 bytes");
    // step and quality changes retire with the run after them
    bench.check(cycles <= runs + unpaired + 20 * blocks.size(), "one run per cycle");
    bench.check(rate >= 4.0, "sustained rate of at least 4 bytes per cycle");
  }

  // linear segments only, with a few changes: one segment per cycle, as runs
  {
    uint64_t segments = 0;
    uint64_t unpaired = 0;
    std::vector<BlockCase> blocks = linear_rate_blocks(bench.rng(), 6, 12000, segments, unpaired);
    bench.job_start(true, edges_from(bench.rng(), blocks));
    uint64_t bytes = 0;
    for (const BlockCase& block : blocks) {
      bench.check(block.label.find("disagrees") == std::string::npos, block.label + ": model decode");
      bytes += block.payload.size();
    }
    uint64_t cycles = bench.run(blocks, Traffic());
    double rate = static_cast<double>(bytes) / static_cast<double>(cycles);
    std::printf("lane: %llu linear segments, %llu payload bytes in %llu cycles, %.3f segments and %.3f bytes per "
                "cycle (%llu changes alone, %zu blocks)\n",
                static_cast<unsigned long long>(segments), static_cast<unsigned long long>(bytes),
                static_cast<unsigned long long>(cycles), static_cast<double>(segments) / static_cast<double>(cycles),
                rate, static_cast<unsigned long long>(unpaired), blocks.size());
    bench.check(cycles <= segments + unpaired + 20 * blocks.size(), "one linear segment per cycle");
  }

  // literal groups only: two values per cycle, a header rides with its first values
  {
    bench.job_start(true);
    mcs::ArchiveSpec spec;
    spec.blocks = 6;
    spec.value_int = true;
    spec.mean_payload_bytes = 8000;
    spec.literal_probability = 1.0;
    spec.max_literal_group = 63;
    spec.step_change_probability = 0.0;
    spec.quality_change_probability = 0.0;
    mcs::Archive archive = mcs::make_archive(spec, seed + 11);
    std::vector<BlockCase> blocks;
    uint64_t samples = 0;
    uint64_t groups = 0;
    uint64_t ideal = 0;
    for (size_t k = 0; k < archive.headers.size(); ++k) {
      const mcs::Header& h = archive.headers[k];
      bool has_next = k + 1 < archive.headers.size();
      BlockCase block;
      block.label = "literal rate " + std::to_string(k);
      block.payload = archive.payloads[k];
      block.info = info_for(h, true, has_next, has_next ? archive.headers[k + 1].base_time : 0);
      settle(block);
      samples += block.expect.samples.size();
      for (const mcs::Segment& segment : archive.segments[k]) {
        if (segment.kind == mcs::Segment::Literal) {
          ++groups;
          ideal += (segment.deltas.size() + 1) / 2;
        }
      }
      blocks.push_back(block);
    }
    uint64_t cycles = bench.run(blocks, Traffic());
    double rate = static_cast<double>(samples) / static_cast<double>(cycles);
    double mean_group = groups ? static_cast<double>(samples) / static_cast<double>(groups) : 0.0;
    std::printf("lane: %llu literal samples in %llu cycles, %.3f samples per cycle "
                "(groups of %.1f values mean, %llu cycles at two values per cycle)\n",
                static_cast<unsigned long long>(samples), static_cast<unsigned long long>(cycles), rate,
                mean_group, static_cast<unsigned long long>(ideal));
    // a group of n values takes ceil(n / 2) cycles, plus the gap between blocks
    bench.check(cycles <= ideal + 20 * blocks.size(), "two literal values per cycle");
  }

  // xor groups only: one code, or up to 32 repeat codes of a string, per cycle
  {
    bench.job_start(false);
    XorShape shape;
    shape.xor_percent = 100;
    shape.max_codes = 1500;
    shape.codes.repeat_percent = 30;
    shape.codes.long_string_percent = 2;
    std::vector<BlockCase> blocks = xor_blocks(bench.rng(), 6, shape, 0.0, 0, 0, 6000);
    uint64_t samples = 0;
    uint64_t bytes = 0;
    uint64_t ideal = 0;
    uint64_t groups = 0;
    for (BlockCase& block : blocks) {
      block.info.has_next = false;
      block.crc_ok = true;
      settle(block);
      bench.check(block.expect.status == mcs::kStatusOk, "xor rate payload decodes clean in the model");
      samples += block.expect.samples.size();
      bytes += block.payload.size();
      for (const mcs::DecodedElement& e : block.expect.elements) {
        ideal += e.kind == mcs::DecodedElement::Run ? (e.count + 31) / 32 : 1;
      }
    }
    for (const BlockCase& block : blocks) {
      // count the groups from the payload: the model's elements do not hold headers
      size_t at = 0;
      while (at < block.payload.size() && block.payload[at] == mcs::kTagXor) {
        ++groups;
        uint32_t count = 0;
        unsigned shift = 0;
        ++at;
        while (block.payload[at] & 0x80) {
          count |= (block.payload[at++] & 0x7fu) << shift;
          shift += 7;
        }
        count |= static_cast<uint32_t>(block.payload[at++]) << shift;
        // skip the stream by decoding its code lengths
        uint64_t bit = 0;
        auto get = [&](uint64_t b) { return (block.payload[at + b / 8] >> (b % 8)) & 1u; };
        uint32_t window_len = 0;
        for (uint32_t c = 0; c < count; ++c) {
          if (!get(bit)) {
            bit += 1;
          } else if (!get(bit + 1)) {
            bit += 2 + window_len;
          } else {
            uint32_t len = 1;
            for (int j = 0; j < 5; ++j) len += get(bit + 7 + j) << j;
            window_len = len;
            bit += 12 + len;
          }
        }
        at += (bit + 7) / 8;
      }
    }
    uint64_t cycles = bench.run(blocks, Traffic());
    std::printf("lane: %llu xor samples in %llu cycles, %.3f samples per cycle, %.3f bytes per cycle "
                "(%llu groups, %llu codes and string parts, %.1f bits per sample)\n",
                static_cast<unsigned long long>(samples), static_cast<unsigned long long>(cycles),
                static_cast<double>(samples) / static_cast<double>(cycles),
                static_cast<double>(bytes) / static_cast<double>(cycles), static_cast<unsigned long long>(groups),
                static_cast<unsigned long long>(ideal), 8.0 * static_cast<double>(bytes) / static_cast<double>(samples));
    // a group costs its header, two cycles to fill the bit window and one for its pad bits
    bench.check(cycles <= ideal + kXorGroupCycles * groups + 20 * blocks.size(), "one xor code per cycle");
  }

  bench.check(bench.status_seen(mcs::kStatusUnknownSegment) > 0, "unknown segments seen");
  bench.check(bench.watchdogs() > 0 && bench.kept_faults() > 0 && bench.skips() > 0 &&
                  bench.wrong_timeouts() > 0,
              "watchdog ends, kept faults, skips and stray timeouts all occurred");
  bench.report_statuses();
  std::printf("lane: %llu last timestamps checked\n", static_cast<unsigned long long>(bench.last_checks()));
  bench.check(bench.last_checks() > 0, "last timestamps checked");
#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("lane: %llu checks, %llu failed\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
