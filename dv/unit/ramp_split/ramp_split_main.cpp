#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <vector>

#include "Vtb_ramp_split.h"
#include "verilated.h"

namespace {

constexpr int kMaxEdges = 16;
constexpr int kEdgeBits = 33;
constexpr uint8_t kKindRun = 0;
constexpr uint8_t kKindSamples = 1;
constexpr uint8_t kKindEnd = 2;
constexpr uint8_t kKindLinear = 3;
constexpr int64_t kInt32Min = INT32_MIN;
constexpr int64_t kInt32Max = INT32_MAX;
// from acceptance to the first word of a split segment, with room for the queue to fill
constexpr uint64_t kFillSlack = 24;
constexpr uint64_t kWatchdogCycles = 2000;

struct Elem {
  uint8_t kind = kKindRun;
  uint16_t count = 1;
  int32_t value0 = 0;
  int32_t value1 = 0;
  int32_t slope = 0;
  bool crossing = false;
  uint64_t time = 0;
  uint64_t step = 1;
  uint8_t quality = 0;
  uint8_t status = 0;
  uint32_t offset = 0;
  uint16_t bucket_pos = 0;
  uint64_t bucket_low = 0;
  uint8_t bucket_high = 0;
};

struct Piece {
  uint32_t count;
  int64_t first;
  int64_t last;
  int64_t sum;
  uint64_t time;
  bool operator==(const Piece& other) const {
    return count == other.count && first == other.first && last == other.last && sum == other.sum &&
           time == other.time;
  }
};

struct Outstanding {
  Elem elem;
  std::vector<Piece> pieces;
  std::vector<Piece> got;
  int crossed = 0;
  int words = 0;
  uint64_t first_word_cycle = 0;
};

// sorted distinct edges, the valid ones first
struct EdgeSet {
  std::vector<int64_t> value;
};

int64_t sample(const Elem& elem, uint32_t index) {
  return static_cast<int64_t>(elem.value0) + static_cast<int64_t>(index) * elem.slope;
}

int crossed_edges(const Elem& elem, const EdgeSet& edges) {
  const int64_t low = std::min<int64_t>(elem.value0, elem.value1);
  const int64_t high = std::max<int64_t>(elem.value0, elem.value1);
  int crossed = 0;
  for (int64_t edge : edges.value) {
    if (low < edge && edge <= high) ++crossed;
  }
  return crossed;
}

// sample by sample: a piece ends wherever any edge changes sides between two samples
std::vector<Piece> reference_pieces(const Elem& elem, const EdgeSet& edges) {
  std::vector<Piece> pieces;
  if (elem.kind != kKindLinear) return pieces;
  auto side = [&](int64_t value) {
    uint32_t at_or_above = 0;
    for (size_t j = 0; j < edges.value.size(); ++j) {
      if (value >= edges.value[j]) at_or_above |= 1u << j;
    }
    return at_or_above;
  };
  uint32_t start = 0;
  uint32_t start_side = side(sample(elem, 0));
  for (uint32_t index = 1; index <= elem.count; ++index) {
    bool cut = index == elem.count;
    uint32_t here = 0;
    if (!cut) {
      here = side(sample(elem, index));
      cut = here != start_side;
    }
    if (!cut) continue;
    Piece piece;
    piece.count = index - start;
    piece.first = sample(elem, start);
    piece.last = sample(elem, index - 1);
    piece.sum = piece.first + piece.last;
    piece.time = elem.time + elem.step * start;
    pieces.push_back(piece);
    start = index;
    start_side = here;
  }
  return pieces;
}

uint64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = 1ull << (bits - 1);
  value &= (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  return (value ^ sign) - sign;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_ramp_split(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, int64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 30) {
        std::printf("FAIL cycle %llu: %s (%lld)\n", static_cast<unsigned long long>(cycle_), what,
                    static_cast<long long>(detail));
      }
    }
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->flush_i = 0;
    top_->elem_valid_i = 0;
    top_->word_ready_i = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
    outstanding_.clear();
    pending_.clear();
  }

  uint64_t random(uint64_t limit) { return limit == 0 ? 0 : rng_() % limit; }
  int64_t random_range(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(random(static_cast<uint64_t>(high - low) + 1));
  }

  // a new job: one flush cycle, in which the edges change
  void new_job(const EdgeSet& edges) {
    edges_ = edges;
    top_->flush_i = 1;
    set_edges();
    top_->elem_valid_i = 0;
    top_->eval();
    check(!top_->word_valid_o, "word offered during a flush");
    if (top_->in_flight_o) ++flush_in_flight_;
    tick();
    top_->flush_i = 0;
    outstanding_.clear();
    ++flushes_;
  }

  EdgeSet random_edges() {
    EdgeSet edges;
    const int count = static_cast<int>(random(kMaxEdges + 1));
    const int scale = static_cast<int>(random(32));
    const int64_t centre = random_range(-2000, 2000) << random(20);
    std::set<int64_t> chosen;
    for (int i = 0; i < count; ++i) {
      int64_t edge;
      switch (random(10)) {
        case 0: edge = kInt32Min; break;
        case 1: edge = kInt32Max + 1; break;
        case 2: edge = kInt32Max; break;
        default:
          edge = centre + random_range(-(1ll << scale), 1ll << scale);
          edge = std::clamp<int64_t>(edge, kInt32Min, kInt32Max + 1);
      }
      chosen.insert(edge);
    }
    edges.value.assign(chosen.begin(), chosen.end());
    return edges;
  }

  Elem plain_elem() {
    Elem elem;
    const uint8_t kinds[] = {kKindRun, kKindSamples, kKindEnd};
    elem.kind = kinds[random(3)];
    elem.count = static_cast<uint16_t>(1 + random(65535));
    elem.value0 = static_cast<int32_t>(rng_());
    elem.value1 = static_cast<int32_t>(rng_());
    elem.slope = static_cast<int32_t>(rng_());
    elem.crossing = random(2);
    fill_common(elem);
    return elem;
  }

  void fill_common(Elem& elem) {
    elem.time = rng_();
    elem.step = random(4) == 0 ? rng_() : 1 + random(1000);
    elem.quality = static_cast<uint8_t>(rng_());
    elem.status = static_cast<uint8_t>(rng_());
    elem.offset = static_cast<uint32_t>(random(1u << 17));
    elem.bucket_pos = static_cast<uint16_t>(random(1u << 11));
    elem.bucket_low = rng_();
    elem.bucket_high = static_cast<uint8_t>(random(2));
  }

  // the first sample is placed so that the last one stays in range
  bool linear_elem(Elem& elem, int64_t first, int64_t slope, uint32_t count) {
    const int64_t last = first + slope * static_cast<int64_t>(count - 1);
    if (count < 1 || count > 65535 || first < kInt32Min || first > kInt32Max || last < kInt32Min ||
        last > kInt32Max || slope < kInt32Min || slope > kInt32Max) {
      return false;
    }
    elem.kind = kKindLinear;
    elem.count = static_cast<uint16_t>(count);
    elem.value0 = static_cast<int32_t>(first);
    elem.value1 = static_cast<int32_t>(last);
    elem.slope = static_cast<int32_t>(slope);
    fill_common(elem);
    elem.crossing = crossed_edges(elem, edges_) != 0;
    return true;
  }

  Elem random_linear() {
    for (;;) {
      Elem elem;
      uint32_t count;
      switch (random(16)) {
        case 0: count = 1; break;
        case 1: count = 2; break;
        case 2: count = static_cast<uint32_t>(1 + random(65535)); break;
        case 3: count = 65535; break;
        default: count = static_cast<uint32_t>(1 + random(300));
      }
      int64_t slope;
      switch (random(6)) {
        case 0: slope = 0; break;
        case 1: slope = random_range(kInt32Min, kInt32Max); break;
        case 2: slope = random_range(-1000000, 1000000); break;
        default: slope = random_range(-(1ll << random(20)), 1ll << random(20));
      }
      int64_t first;
      if (!edges_.value.empty() && random(4) != 0) {
        const int64_t edge = edges_.value[random(edges_.value.size())];
        const int64_t span = slope * static_cast<int64_t>(count - 1);
        first = edge - (span == 0 ? 0 : random_range(std::min<int64_t>(0, span), std::max<int64_t>(0, span)));
        first += random_range(-2, 2);
      } else {
        first = static_cast<int32_t>(rng_());
      }
      if (linear_elem(elem, first, slope, count)) return elem;
    }
  }

  void push(const Elem& elem) { pending_.push_back(elem); }

  // gap_percent: chance of an idle input cycle, ready_percent: chance the output is ready
  void run(int gap_percent, int ready_percent, int flush_per_mille = 0, bool refill = false) {
    uint64_t quiet = 0;
    while (!pending_.empty() || !outstanding_.empty()) {
      if (flush_per_mille != 0 && static_cast<int>(random(1000)) < flush_per_mille) {
        if (refill) {
          EdgeSet edges = random(3) == 0 ? random_edges() : edges_;
          new_job(edges);
          // elements made for the old edges carry the old crossing flags
          for (Elem& elem : pending_) {
            if (elem.kind == kKindLinear) elem.crossing = crossed_edges(elem, edges_) != 0;
          }
        } else {
          new_job(edges_);
        }
        continue;
      }
      const bool offer = !pending_.empty() && static_cast<int>(random(100)) >= gap_percent;
      const bool ready = static_cast<int>(random(100)) < ready_percent;
      if (step(offer, ready)) {
        quiet = 0;
      } else if (++quiet > kWatchdogCycles) {
        check(false, "watchdog: nothing moves", static_cast<int64_t>(outstanding_.size()));
        return;
      }
    }
  }

  // back-to-back segments with the output always ready; returns cycles from first to last word
  uint64_t run_stream(uint64_t& budget) {
    budget = 0;
    for (const Elem& elem : pending_) budget += std::max(1, crossed_edges(elem, edges_));
    const uint64_t start = cycle_;
    uint64_t quiet = 0;
    while (!pending_.empty() || !outstanding_.empty()) {
      if (step(!pending_.empty(), true)) {
        quiet = 0;
      } else if (++quiet > kWatchdogCycles) {
        check(false, "watchdog in stream", static_cast<int64_t>(outstanding_.size()));
        break;
      }
    }
    return cycle_ - start;
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }
  uint64_t segments() const { return segments_; }
  uint64_t pieces() const { return pieces_; }
  uint64_t bypassed() const { return bypassed_; }
  uint64_t flushes() const { return flushes_; }
  uint64_t queue_full_cycles() const { return queue_full_cycles_; }
  uint64_t two_piece_words() const { return two_piece_words_; }
  uint64_t repeated_cuts() const { return repeated_cuts_; }
  uint64_t flush_in_flight() const { return flush_in_flight_; }
  void set_always_ready(bool value) { always_ready_ = value; }
  const EdgeSet& edges() const { return edges_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  static void set_bits(uint32_t* words, int low, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      const int at = low + bit;
      const uint32_t mask = 1u << (at % 32);
      if ((value >> bit) & 1) {
        words[at / 32] |= mask;
      } else {
        words[at / 32] &= ~mask;
      }
    }
  }

  void set_edges() {
    uint32_t valid = 0;
    for (int j = 0; j < kMaxEdges; ++j) {
      uint64_t value = rng_();
      if (j < static_cast<int>(edges_.value.size())) {
        value = static_cast<uint64_t>(edges_.value[j]);
        valid |= 1u << j;
      }
      set_bits(top_->value_edge_i.data(), j * kEdgeBits, kEdgeBits, value);
    }
    top_->value_edge_valid_i = valid;
  }

  void drive(const Elem& elem) {
    top_->elem_kind_i = elem.kind;
    top_->elem_count_i = elem.count;
    top_->elem_value0_i = static_cast<uint32_t>(elem.value0);
    top_->elem_value1_i = static_cast<uint32_t>(elem.value1);
    top_->elem_slope_i = static_cast<uint32_t>(elem.slope);
    top_->elem_crossing_i = elem.crossing;
    top_->elem_time_i = elem.time;
    top_->elem_step_i = elem.step;
    top_->elem_quality_i = elem.quality;
    top_->elem_status_i = elem.status;
    top_->elem_offset_i = elem.offset;
    top_->elem_bucket_pos_i = elem.bucket_pos;
    top_->elem_bucket_edge_i[0] = static_cast<uint32_t>(elem.bucket_low);
    top_->elem_bucket_edge_i[1] = static_cast<uint32_t>(elem.bucket_low >> 32);
    top_->elem_bucket_edge_i[2] = elem.bucket_high;
  }

  void drive_noise() {
    Elem noise = plain_elem();
    noise.kind = static_cast<uint8_t>(random(4));
    drive(noise);
  }

  bool same_elem(const Elem& elem) {
    return top_->out_kind_o == elem.kind && top_->out_count_o == elem.count &&
           top_->out_value0_o == static_cast<uint32_t>(elem.value0) &&
           top_->out_value1_o == static_cast<uint32_t>(elem.value1) &&
           top_->out_slope_o == static_cast<uint32_t>(elem.slope) && top_->out_crossing_o == elem.crossing &&
           top_->out_time_o == elem.time && top_->out_step_o == elem.step &&
           top_->out_quality_o == elem.quality && top_->out_status_o == elem.status &&
           top_->out_offset_o == elem.offset && top_->out_bucket_pos_o == elem.bucket_pos &&
           top_->out_bucket_edge_o[0] == static_cast<uint32_t>(elem.bucket_low) &&
           top_->out_bucket_edge_o[1] == static_cast<uint32_t>(elem.bucket_low >> 32) &&
           top_->out_bucket_edge_o[2] == elem.bucket_high;
  }

  Piece read_piece(int index) {
    Piece piece;
    if (index == 0) {
      piece.count = top_->piece0_count_o;
      piece.first = static_cast<int32_t>(top_->piece0_first_o);
      piece.last = static_cast<int32_t>(top_->piece0_last_o);
      piece.sum = static_cast<int64_t>(sign_extend(top_->piece0_sum_o, 33));
      piece.time = top_->piece0_time_o;
    } else {
      piece.count = top_->piece1_count_o;
      piece.first = static_cast<int32_t>(top_->piece1_first_o);
      piece.last = static_cast<int32_t>(top_->piece1_last_o);
      piece.sum = static_cast<int64_t>(sign_extend(top_->piece1_sum_o, 33));
      piece.time = top_->piece1_time_o;
    }
    return piece;
  }

  void take_word() {
    check(!outstanding_.empty(), "word with no element outstanding");
    if (outstanding_.empty()) return;
    Outstanding& head = outstanding_.front();
    check(same_elem(head.elem), "element fields of the word", head.elem.kind);
    check(top_->first_word_o == (head.words == 0), "first word flag", head.words);
    if (head.words == 0) head.first_word_cycle = cycle_;
    ++head.words;
    if (head.elem.kind != kKindLinear) {
      check(top_->piece_valid_o == 0, "piece on a plain element", top_->piece_valid_o);
      check(top_->last_word_o, "plain element in one word");
      outstanding_.pop_front();
      return;
    }
    const uint32_t valid = top_->piece_valid_o;
    check(valid == 1 || valid == 3, "piece valid bits", valid);
    head.got.push_back(read_piece(0));
    if (valid == 3) {
      head.got.push_back(read_piece(1));
      ++two_piece_words_;
    }
    if (!top_->last_word_o) {
      check(head.got.size() < head.pieces.size(), "more pieces than the reference",
            static_cast<int64_t>(head.got.size()));
      return;
    }
    ++segments_;
    pieces_ += head.got.size();
    if (head.crossed + 1 > static_cast<int>(head.pieces.size())) ++repeated_cuts_;
    const bool same = head.got == head.pieces;
    check(same, "pieces differ from the sample-by-sample reference", head.elem.value0);
    if (!same && failed_ <= 30) {
      std::printf("  segment first %d slope %d count %u, %zu edges\n", head.elem.value0, head.elem.slope,
                  head.elem.count, edges_.value.size());
      for (size_t i = 0; i < std::max(head.got.size(), head.pieces.size()); ++i) {
        if (i < head.pieces.size()) {
          std::printf("  want %u [%lld, %lld] sum %lld\n", head.pieces[i].count,
                      static_cast<long long>(head.pieces[i].first), static_cast<long long>(head.pieces[i].last),
                      static_cast<long long>(head.pieces[i].sum));
        }
        if (i < head.got.size()) {
          std::printf("  got  %u [%lld, %lld] sum %lld\n", head.got[i].count,
                      static_cast<long long>(head.got[i].first), static_cast<long long>(head.got[i].last),
                      static_cast<long long>(head.got[i].sum));
        }
      }
    }
    const int budget = std::max(1, head.crossed);
    check(head.words <= budget, "more words than max(1, c)", head.words);
    if (always_ready_) {
      check(cycle_ - head.first_word_cycle + 1 <= static_cast<uint64_t>(budget),
            "segment took more than max(1, c) cycles", static_cast<int64_t>(cycle_ - head.first_word_cycle + 1));
    }
    outstanding_.pop_front();
  }

  // one cycle; returns whether anything moved
  bool step(bool offer, bool ready) {
    top_->flush_i = 0;
    top_->word_ready_i = ready || always_ready_;
    top_->elem_valid_i = offer;
    if (offer) {
      drive(pending_.front());
    } else {
      drive_noise();
    }
    top_->eval();
    if (top_->queue_full_o) ++queue_full_cycles_;

    const bool accepted = offer && top_->elem_ready_o;
    const bool taken = top_->word_valid_o && top_->word_ready_i;
    if (accepted) {
      const Elem& elem = pending_.front();
      const bool plain = elem.kind != kKindLinear || !elem.crossing;
      if (outstanding_.empty() && plain) {
        // with nothing in the splitter the element is offered in the cycle it arrives
        check(top_->word_valid_o && same_elem(elem), "no pass-through with the queue empty", elem.kind);
        ++bypassed_;
      }
      Outstanding entry;
      entry.elem = elem;
      entry.pieces = reference_pieces(elem, edges_);
      entry.crossed = elem.kind == kKindLinear ? crossed_edges(elem, edges_) : 0;
      outstanding_.push_back(entry);
      pending_.pop_front();
    }
    if (taken) take_word();
    tick();
    return accepted || taken;
  }

  Vtb_ramp_split* top_;
  std::mt19937_64 rng_;
  EdgeSet edges_;
  std::deque<Elem> pending_;
  std::deque<Outstanding> outstanding_;
  bool always_ready_ = false;
  uint64_t cycle_ = 0;
  uint64_t segments_ = 0;
  uint64_t pieces_ = 0;
  uint64_t bypassed_ = 0;
  uint64_t flushes_ = 0;
  uint64_t queue_full_cycles_ = 0;
  uint64_t two_piece_words_ = 0;
  uint64_t repeated_cuts_ = 0;
  uint64_t flush_in_flight_ = 0;
  int checks_ = 0;
  int failed_ = 0;
};

EdgeSet make_edges(std::vector<int64_t> values) {
  std::sort(values.begin(), values.end());
  values.erase(std::unique(values.begin(), values.end()), values.end());
  EdgeSet edges;
  edges.value = values;
  return edges;
}

void add_linear(Bench& bench, int64_t first, int64_t slope, uint32_t count) {
  Elem elem;
  if (!bench.linear_elem(elem, first, slope, count)) {
    std::printf("FAIL directed segment out of range: first %lld slope %lld count %u\n",
                static_cast<long long>(first), static_cast<long long>(slope), count);
    std::exit(1);
  }
  bench.push(elem);
}

void directed(Bench& bench) {
  // two bands, the second with a hole, and a steep segment that jumps three edges at once
  bench.new_job(make_edges({900, 1001, 1100, 1201}));
  add_linear(bench, 850, 300, 2);
  add_linear(bench, 1150, -300, 2);
  add_linear(bench, 550, 300, 4);
  add_linear(bench, 1500, -101, 7);
  add_linear(bench, 899, 1, 400);
  add_linear(bench, 1300, -1, 500);
  add_linear(bench, 900, 101, 4);
  add_linear(bench, 1201, -101, 4);
  add_linear(bench, 0, 0, 20);
  add_linear(bench, 1000, 0, 65535);
  add_linear(bench, 950, 7, 1);
  bench.run(0, 100);
  bench.run(30, 60);

  // a falling segment cut at two edges, which it takes in descending order
  bench.new_job(make_edges({40, 81}));
  add_linear(bench, 100, -10, 10);
  add_linear(bench, 10, 10, 10);
  bench.run(0, 100);

  // edges on samples, next to samples and at both ends of the segment
  bench.new_job(make_edges({10, 20, 21, 29, 30, 40, 41, 50}));
  for (int64_t slope : {1, 2, 3, 5, 10, 11, 19, 20, 21, 40, -1, -2, -3, -5, -10, -11, -20, -40}) {
    for (int64_t first : {9, 10, 11, 20, 21, 30, 41, 50, 51}) {
      for (uint32_t count : {1u, 2u, 3u, 5u, 9u}) {
        Elem elem;
        if (bench.linear_elem(elem, first, slope, count)) bench.push(elem);
      }
    }
  }
  bench.run(0, 100);
  bench.run(20, 50);

  // sixteen edges inside one segment, rising and falling, sparse and dense
  std::vector<int64_t> dense;
  for (int i = 0; i < 16; ++i) dense.push_back(1000 + 37 * i);
  bench.new_job(make_edges(dense));
  add_linear(bench, 990, 1, 700);
  add_linear(bench, 1700, -1, 700);
  add_linear(bench, 999, 37, 18);
  add_linear(bench, 1000, 37, 17);
  add_linear(bench, 1556, -37, 17);
  add_linear(bench, 995, 600, 2);
  add_linear(bench, 1600, -600, 2);
  add_linear(bench, 995, 5, 65535 / 5);
  add_linear(bench, 0, 1, 65535);
  bench.run(0, 100);
  bench.run(10, 70);

  // the ends of the value range and the largest slopes
  bench.new_job(make_edges({INT32_MIN, INT32_MIN + 1, -1, 0, 1, INT32_MAX, int64_t{INT32_MAX} + 1}));
  add_linear(bench, INT32_MIN, INT32_MAX, 2);
  add_linear(bench, INT32_MAX, INT32_MIN, 2);
  add_linear(bench, INT32_MAX, -65535, 65535);
  add_linear(bench, INT32_MIN, 65535, 65535);
  add_linear(bench, -1, int64_t{INT32_MAX} / 65534, 65535);
  add_linear(bench, INT32_MAX - 1, 1, 2);
  add_linear(bench, INT32_MIN + 1, -1, 2);
  add_linear(bench, -2, 1, 4);
  add_linear(bench, 2, -1, 5);
  add_linear(bench, INT32_MIN, 0, 65535);
  bench.run(0, 100);
  bench.run(25, 40);

  // no edges at all: every segment leaves whole
  bench.new_job(make_edges({}));
  for (int i = 0; i < 200; ++i) bench.push(bench.random_linear());
  bench.run(0, 100);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 200;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (arg[0]) jobs = std::atoi(arg + 6);
  }

  Bench bench(&context, seed);
  bench.reset();
  directed(bench);

  // random jobs with gaps, backpressure and flushes
  for (int job = 0; job < jobs; ++job) {
    bench.new_job(bench.random_edges());
    const int elements = 20 + static_cast<int>(bench.random(200));
    for (int i = 0; i < elements; ++i) {
      if (bench.random(3) == 0) {
        bench.push(bench.plain_elem());
      } else {
        bench.push(bench.random_linear());
      }
    }
    const int gap = static_cast<int>(bench.random(4)) * 20;
    const int ready = 100 - static_cast<int>(bench.random(4)) * 25;
    const int flush = bench.random(4) == 0 ? 5 : 0;
    bench.run(gap, ready, flush, true);
  }

  // back-to-back streams with the output always ready
  bench.set_always_ready(true);
  uint64_t worst_over = 0;
  for (int stream = 0; stream < 40; ++stream) {
    std::vector<int64_t> values;
    const int count = 1 + static_cast<int>(bench.random(16));
    for (int i = 0; i < count; ++i) values.push_back(100 * i);
    bench.new_job(make_edges(values));
    for (int i = 0; i < 200; ++i) {
      const int kind = static_cast<int>(bench.random(4));
      if (kind == 0) {
        bench.push(bench.plain_elem());
        continue;
      }
      Elem elem;
      const int64_t slope = (bench.random(2) ? 1 : -1) * (1 + static_cast<int64_t>(bench.random(kind == 1 ? 40 : 400)));
      const int64_t first = static_cast<int64_t>(bench.random(100 * count + 200)) - 100;
      const uint32_t samples = 1 + static_cast<uint32_t>(bench.random(12));
      if (bench.linear_elem(elem, first, slope, samples)) bench.push(elem);
    }
    uint64_t budget = 0;
    const uint64_t cycles = bench.run_stream(budget);
    bench.check(cycles <= budget + kFillSlack, "stream slower than max(1, c) per segment",
                static_cast<int64_t>(cycles - budget));
    worst_over = std::max<uint64_t>(worst_over, cycles > budget ? cycles - budget : 0);
  }

  // plain elements only: one per cycle straight through
  bench.new_job(make_edges({5, 6, 7}));
  for (int i = 0; i < 500; ++i) bench.push(bench.random(2) ? bench.plain_elem() : bench.random_linear());
  uint64_t budget = 0;
  const uint64_t cycles = bench.run_stream(budget);
  bench.check(cycles <= budget + kFillSlack, "mixed stream slower than max(1, c) per segment",
              static_cast<int64_t>(cycles - budget));
  bench.set_always_ready(false);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("ramp_split: %llu segments, %llu pieces, %llu passed straight through, %llu flushes\n",
              static_cast<unsigned long long>(bench.segments()), static_cast<unsigned long long>(bench.pieces()),
              static_cast<unsigned long long>(bench.bypassed()), static_cast<unsigned long long>(bench.flushes()));
  std::printf("ramp_split: streams took at most %llu cycles over the sum of max(1, c)\n",
              static_cast<unsigned long long>(worst_over));
  std::printf("ramp_split: %llu cycles with the queue full, %llu two-piece words, %llu segments with a repeated "
              "cut, %llu flushes with divisions in flight\n",
              static_cast<unsigned long long>(bench.queue_full_cycles()),
              static_cast<unsigned long long>(bench.two_piece_words()),
              static_cast<unsigned long long>(bench.repeated_cuts()),
              static_cast<unsigned long long>(bench.flush_in_flight()));
  // every cover point must be reached, or the run does not count
  bench.check(bench.queue_full_cycles() > 0, "queue never filled");
  bench.check(bench.two_piece_words() > 0, "no two-piece word");
  bench.check(bench.repeated_cuts() > 0, "no repeated cut");
  bench.check(bench.flush_in_flight() > 0, "no flush with divisions in flight");
  std::printf("ramp_split: %d checks, %d failed\n", bench.checks(), bench.failed());
  const bool passed = bench.failed() == 0 && bench.checks() > 0 && bench.segments() > 0;
  return passed ? 0 : 1;
}
