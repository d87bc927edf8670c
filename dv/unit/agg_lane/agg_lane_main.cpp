#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_agg_lane.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;
using i128 = __int128;

constexpr uint8_t kRecordBucket = 1;
constexpr uint8_t kStatusOk = 0x01;
constexpr uint32_t kMaxBlockSamples = 65535;
constexpr uint32_t kMaxPieceCount = 65535;
constexpr int kMaxBuckets = 1024;
constexpr uint64_t kNoProgressCycles = 2000;
constexpr uint64_t kFailurePrintLimit = 8;
constexpr int32_t kIntMin = INT32_MIN;
constexpr int32_t kIntMax = INT32_MAX;

const uint8_t kStatusCodes[] = {0x01, 0x01, 0x01, 0x10, 0x15, 0x16, 0x30, 0x36, 0x38, 0x48};

const uint32_t kFloatPalette[] = {
    0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u, 0x7f800000u, 0xff800000u,
    0x7fc00000u, 0xffc00000u, 0x7f800001u, 0xff800001u, 0x00000001u, 0x80000001u,
    0x7fffffffu, 0xffffffffu, 0x7f7fffffu, 0xff7fffffu, 0x40490fdbu, 0xc2c80000u,
};

const int32_t kIntPalette[] = {0, 1, -1, kIntMin, kIntMax, 100, -100, kIntMin + 1, kIntMax - 1};

// value order of the interface specification, written from its text
uint32_t order_key(bool value_int, uint32_t bits) {
  if (value_int) return bits ^ 0x80000000u;
  if (bits == 0x80000000u) bits = 0;
  return (bits & 0x80000000u) ? ~bits : (bits | 0x80000000u);
}

// a stretch of samples, all matching or all failing: a run or literal piece keeps one value, a
// linear piece moves by slope from one sample to the next; in a pattern job a failing piece may
// be of class recovery, which counts nowhere
struct Piece {
  bool match = false;
  bool recovery = false;
  bool linear = false;
  uint64_t time_start = 0;
  uint64_t step = 1;
  uint32_t count = 1;
  uint32_t first = 0;
  int64_t slope = 0;
  uint16_t pos = 0;

  uint32_t value_at(uint32_t k) const {
    return static_cast<uint32_t>(static_cast<int64_t>(static_cast<int32_t>(first)) +
                                 static_cast<int64_t>(k) * slope);
  }
  uint32_t last() const { return value_at(count - 1); }
  uint64_t time_at(uint32_t k) const { return time_start + static_cast<uint64_t>(k) * step; }
};

struct Word {
  bool block_end = false;
  uint8_t status = kStatusOk;
  uint32_t offset = 0;
  int pieces = 0;
  Piece piece[2];
};

struct Summary {
  uint8_t status = kStatusOk;
  uint32_t offset = 0;
  uint32_t count = 0;
  uint64_t time_in_range = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
  uint64_t first_time = 0;
  uint32_t first_value = 0;
  uint64_t last_time = 0;
  uint32_t last_value = 0;
  uint64_t sum = 0;
  bool overflow = false;
};

struct Partial {
  uint16_t bucket = 0;
  uint32_t count = 0;
  uint64_t time = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
};

struct Block {
  std::vector<Piece> pieces;
  std::vector<Word> words;
  Summary summary;
  std::vector<Partial> partials;
};

struct Job {
  std::string name;
  bool value_int = true;
  bool pattern = false;
  uint16_t bucket_count = 0;
  uint64_t origin = 0;
  uint64_t width = 1;
  std::vector<Block> blocks;
  int valid_rate = 100;
  int sum_rate = 100;
  int part_rate = 100;
  // flush before this word of the whole job, or never
  long flush_at = -1;
  bool flush_by_abort = true;
  bool rate_check = false;
};

struct Tally {
  uint64_t jobs = 0;
  uint64_t blocks = 0;
  uint64_t words = 0;
  uint64_t pieces = 0;
  uint64_t linear_pieces = 0;
  uint64_t recovery_pieces = 0;
  uint64_t pattern_jobs = 0;
  uint64_t rising = 0;
  uint64_t falling = 0;
  uint64_t linear_pairs = 0;
  uint64_t summaries = 0;
  uint64_t partials = 0;
  uint64_t flushes = 0;
  uint64_t rate_words = 0;
  uint64_t rate_cycles = 0;
  uint64_t cycles = 0;
};

// bucket position of a timestamp as the interface specification defines the buckets
uint16_t position(const Job& job, uint64_t time) {
  if (time < job.origin) return 0;
  const u128 index = static_cast<u128>(time - job.origin) / job.width;
  if (index >= job.bucket_count) return static_cast<uint16_t>(job.bucket_count + 1);
  return static_cast<uint16_t>(index + 1);
}

// summary and partials of one block, sample by sample
void expect_block(const Job& job, Block& block, uint8_t status, uint32_t offset) {
  Summary s;
  s.status = status;
  s.offset = offset;
  i128 sum = 0;
  bool any = false;
  uint32_t min_key = 0, max_key = 0;
  std::vector<Partial>& parts = block.partials;
  parts.clear();
  for (const Piece& piece : block.pieces) {
    if (!piece.match) continue;
    for (uint32_t k = 0; k < piece.count; ++k) {
      const uint64_t time = piece.time_at(k);
      const uint32_t value = piece.value_at(k);
      const uint32_t key = order_key(job.value_int, value);
      if (!any) {
        s.first_time = time;
        s.first_value = value;
        s.min_value = s.max_value = value;
        min_key = max_key = key;
        any = true;
      } else {
        if (key < min_key) {
          min_key = key;
          s.min_value = value;
        }
        if (key > max_key) {
          max_key = key;
          s.max_value = value;
        }
      }
      s.last_time = time;
      s.last_value = value;
      ++s.count;
      s.time_in_range += piece.step;
      if (job.value_int) sum += static_cast<int32_t>(value);

      const uint16_t pos = position(job, time);
      if (pos == 0 || pos > job.bucket_count) continue;
      const uint16_t bucket = static_cast<uint16_t>(pos - 1);
      if (parts.empty() || parts.back().bucket != bucket) {
        Partial p;
        p.bucket = bucket;
        p.min_value = p.max_value = value;
        parts.push_back(p);
      }
      Partial& p = parts.back();
      ++p.count;
      p.time += piece.step;
      if (key < order_key(job.value_int, p.min_value)) p.min_value = value;
      if (key > order_key(job.value_int, p.max_value)) p.max_value = value;
    }
  }
  s.sum = static_cast<uint64_t>(sum);
  s.overflow = sum < static_cast<i128>(INT64_MIN) || sum > static_cast<i128>(INT64_MAX);
  block.summary = s;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_agg_lane(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void reseed(uint64_t seed) { rng_.seed(seed); }
  uint64_t bits() { return rng_(); }
  int random(int low, int high) {
    return low + static_cast<int>(rng_() % static_cast<uint64_t>(high - low + 1));
  }
  uint64_t random64(uint64_t low, uint64_t high) {
    if (low == 0 && high == UINT64_MAX) return rng_();
    return low + rng_() % (high - low + 1);
  }
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void check(bool condition, const char* what, uint64_t got, uint64_t want) {
    ++checks_;
    if (condition) return;
    ++failed_;
    ++case_failed_;
    if (case_failed_ <= kFailurePrintLimit) {
      std::printf("FAIL %s cycle %llu: %s got 0x%llx want 0x%llx\n",
                  job_ ? job_->name.c_str() : "-", static_cast<unsigned long long>(cycle_), what,
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    }
  }
  void expect_equal(const char* what, uint64_t got, uint64_t want) {
    check(got == want, what, got, want);
  }

  void reset();
  void run_job(const Job& job);

  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  Tally& tally() { return tally_; }

 private:
  void tick();
  void observe();
  void idle_inputs();
  void drive_word(const Word& word);
  void drive_garbage();
  void check_summary();
  void check_partial();

  Vtb_agg_lane* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t case_failed_ = 0;
  Tally tally_;

  // per job state
  const Job* job_ = nullptr;
  std::vector<const Word*> words_;
  std::vector<const Summary*> summaries_;
  std::vector<const Partial*> partials_;
  std::vector<size_t> partials_before_;
  size_t word_cursor_ = 0;
  size_t summary_cursor_ = 0;
  size_t partial_cursor_ = 0;
  bool quiet_ = false;
  bool offering_ = false;
  uint64_t last_progress_ = 0;
  uint64_t stall_cycles_ = 0;
  uint64_t first_take_ = 0;
  uint64_t last_take_ = 0;
};

void Bench::idle_inputs() {
  top_->job_start_i = 0;
  top_->abort_i = 0;
  top_->in_valid_i = 0;
  top_->sum_ready_i = 0;
  top_->part_ready_i = 0;
}

void Bench::reset() {
  idle_inputs();
  top_->rst_ni = 0;
  for (int i = 0; i < 4; ++i) tick();
  top_->rst_ni = 1;
  tick();
}

void Bench::tick() {
  top_->clk_i = 0;
  top_->eval();
  if (job_ != nullptr) observe();
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
  ++tally_.cycles;
}

// drives the fields of a piece, the span stage's sums for it, and random fields for an empty slot
void Bench::drive_word(const Word& word) {
  top_->block_end_i = word.block_end;
  top_->status_i = word.status;
  top_->offset_i = word.offset;
  Piece p[2];
  bool valid[2] = {false, false};
  for (int i = 0; i < 2; ++i) {
    if (i < word.pieces) {
      p[i] = word.piece[i];
      valid[i] = true;
    } else {
      p[i].match = chance(50);
      p[i].recovery = !p[i].match && chance(50);
      p[i].linear = chance(50);
      p[i].time_start = bits();
      p[i].step = bits();
      p[i].count = static_cast<uint32_t>(bits() & 0xffff);
      p[i].first = static_cast<uint32_t>(bits());
      p[i].slope = 0;
      p[i].pos = static_cast<uint16_t>(bits() & 0x7ff);
    }
  }
  const uint64_t span0 = static_cast<uint64_t>(p[0].count) * p[0].step;
  top_->span0_i = span0;
  top_->before0_i = p[0].time_start - p[0].step;
  top_->stop0_i = p[0].time_start + span0;
  const uint64_t span1 = static_cast<uint64_t>(p[1].count) * p[1].step;
  top_->span1_i = span1;
  top_->before1_i = p[1].time_start - p[1].step;
  top_->stop1_i = p[1].time_start + span1;

  auto sum_of_ends = [](const Piece& piece) -> uint64_t {
    const int64_t sum = static_cast<int64_t>(static_cast<int32_t>(piece.first)) +
                        static_cast<int64_t>(static_cast<int32_t>(piece.last()));
    return static_cast<uint64_t>(sum) & 0x1ffffffffull;
  };

  top_->p0_valid_i = valid[0];
  top_->p0_match_i = p[0].match;
  top_->p0_recovery_i = p[0].recovery;
  top_->p0_time_start_i = p[0].time_start;
  top_->p0_step_i = p[0].step;
  top_->p0_count_i = p[0].count;
  top_->p0_value_i = p[0].first;
  top_->p0_linear_i = p[0].linear;
  top_->p0_value_last_i = valid[0] ? p[0].last() : static_cast<uint32_t>(bits());
  top_->p0_value_sum_i = valid[0] ? sum_of_ends(p[0]) : (bits() & 0x1ffffffffull);
  top_->p0_bucket_pos_i = p[0].pos;
  top_->p1_valid_i = valid[1];
  top_->p1_match_i = p[1].match;
  top_->p1_recovery_i = p[1].recovery;
  top_->p1_time_start_i = p[1].time_start;
  top_->p1_step_i = p[1].step;
  top_->p1_count_i = p[1].count;
  top_->p1_value_i = p[1].first;
  top_->p1_linear_i = p[1].linear;
  top_->p1_value_last_i = valid[1] ? p[1].last() : static_cast<uint32_t>(bits());
  top_->p1_value_sum_i = valid[1] ? sum_of_ends(p[1]) : (bits() & 0x1ffffffffull);
  top_->p1_bucket_pos_i = p[1].pos;
}

// a word offered during a flush is taken and dropped, so its contents do not matter
void Bench::drive_garbage() {
  Word word;
  word.block_end = chance(20);
  word.status = static_cast<uint8_t>(bits());
  word.offset = static_cast<uint32_t>(bits() & 0x1ffff);
  word.pieces = word.block_end ? 0 : random(1, 2);
  for (int i = 0; i < word.pieces; ++i) {
    Piece& p = word.piece[i];
    p.match = true;
    p.linear = false;
    p.time_start = bits();
    p.step = bits();
    p.count = static_cast<uint32_t>(random(1, 65535));
    p.first = static_cast<uint32_t>(bits());
    p.pos = static_cast<uint16_t>(random(0, 3));
  }
  if (word.pieces == 2) word.piece[1].pos = word.piece[0].pos;
  drive_word(word);
}

void Bench::check_summary() {
  if (summary_cursor_ >= summaries_.size()) {
    check(false, "summary beyond the expected ones", summary_cursor_, summaries_.size());
    return;
  }
  const Summary& want = *summaries_[summary_cursor_];
  check(partial_cursor_ >= partials_before_[summary_cursor_ + 1],
        "summary ahead of a partial of its block", partial_cursor_,
        partials_before_[summary_cursor_ + 1]);
  expect_equal("status", top_->sum_status_o, want.status);
  expect_equal("offset", top_->sum_offset_o, want.offset);
  expect_equal("count", top_->sum_count_o, want.count);
  expect_equal("time in range", top_->sum_time_in_range_o, want.time_in_range);
  expect_equal("minimum", top_->sum_min_o, want.min_value);
  expect_equal("maximum", top_->sum_max_o, want.max_value);
  expect_equal("first time", top_->sum_first_time_o, want.first_time);
  expect_equal("first value", top_->sum_first_value_o, want.first_value);
  expect_equal("last time", top_->sum_last_time_o, want.last_time);
  expect_equal("last value", top_->sum_last_value_o, want.last_value);
  expect_equal("sum", top_->sum_sum_o, want.sum);
  expect_equal("sum overflow", top_->sum_overflow_o, want.overflow);
  ++summary_cursor_;
  ++tally_.summaries;
}

void Bench::check_partial() {
  if (partial_cursor_ >= partials_.size()) {
    check(false, "partial beyond the expected ones", partial_cursor_, partials_.size());
    return;
  }
  const Partial& want = *partials_[partial_cursor_];
  expect_equal("partial kind", top_->part_kind_o, kRecordBucket);
  expect_equal("partial bucket", top_->part_bucket_o, want.bucket);
  expect_equal("partial count", top_->part_count_o, want.count);
  expect_equal("partial time in range", top_->part_start_o, want.time);
  expect_equal("partial minimum", top_->part_end_o & 0xffffffffull, want.min_value);
  expect_equal("partial maximum", top_->part_end_o >> 32, want.max_value);
  expect_equal("partial flags", (top_->part_at_first_o << 1) | top_->part_at_last_o, 0);
  ++partial_cursor_;
  ++tally_.partials;
}

// sampled before the rising edge, with this cycle's inputs applied
void Bench::observe() {
  if (top_->job_start_i || top_->abort_i) return;
  if (quiet_) {
    check(!top_->sum_valid_o, "summary after the job ended or was flushed", 1, 0);
    check(!top_->part_valid_o, "partial after the job ended or was flushed", 1, 0);
    return;
  }
  if (top_->in_valid_i && top_->in_ready_o && offering_) {
    if (word_cursor_ == 0) first_take_ = cycle_;
    last_take_ = cycle_;
    ++word_cursor_;
    offering_ = false;
    last_progress_ = cycle_;
  } else if (top_->in_valid_i && offering_ && job_->rate_check &&
             !words_[word_cursor_]->block_end) {
    ++stall_cycles_;
  }
  if (top_->sum_valid_o && top_->sum_ready_i) {
    check_summary();
    last_progress_ = cycle_;
  }
  if (top_->part_valid_o && top_->part_ready_i) {
    check_partial();
    last_progress_ = cycle_;
  }
}

void Bench::run_job(const Job& job) {
  job_ = &job;
  case_failed_ = 0;
  words_.clear();
  summaries_.clear();
  partials_.clear();
  partials_before_.assign(1, 0);
  for (const Block& block : job.blocks) {
    for (const Word& word : block.words) words_.push_back(&word);
    for (const Partial& partial : block.partials) partials_.push_back(&partial);
    summaries_.push_back(&block.summary);
    partials_before_.push_back(partials_.size());
  }
  word_cursor_ = summary_cursor_ = partial_cursor_ = 0;
  offering_ = false;
  quiet_ = false;
  stall_cycles_ = 0;

  // job start, with a word offered that must be dropped
  idle_inputs();
  top_->value_int_i = job.value_int;
  top_->bucket_count_i = job.bucket_count;
  top_->pattern_job_i = job.pattern;
  top_->job_start_i = 1;
  top_->in_valid_i = chance(50);
  drive_garbage();
  tick();

  last_progress_ = cycle_;
  bool flushed = false;
  const size_t total_words = words_.size();
  while (true) {
    idle_inputs();
    top_->sum_ready_i = chance(job.sum_rate);
    top_->part_ready_i = chance(job.part_rate);
    if (!flushed && job.flush_at >= 0 && word_cursor_ == static_cast<size_t>(job.flush_at) &&
        !offering_) {
      // outputs offered in this cycle are dropped by the flush, like the queue behind the lane
      if (job.flush_by_abort)
        top_->abort_i = 1;
      else
        top_->job_start_i = 1;
      top_->in_valid_i = chance(50);
      drive_garbage();
      tick();
      flushed = true;
      ++tally_.flushes;
      break;
    }
    if (word_cursor_ < total_words) {
      if (!offering_) offering_ = chance(job.valid_rate);
      if (offering_) {
        top_->in_valid_i = 1;
        drive_word(*words_[word_cursor_]);
      }
    }
    tick();
    if (word_cursor_ >= total_words && summary_cursor_ >= summaries_.size() &&
        partial_cursor_ >= partials_.size())
      break;
    if (cycle_ - last_progress_ > kNoProgressCycles) {
      check(false, "no progress", word_cursor_, total_words);
      break;
    }
  }

  // nothing more may come out, whether the job ended or was flushed
  quiet_ = true;
  for (int i = 0; i < 24; ++i) {
    idle_inputs();
    top_->sum_ready_i = 1;
    top_->part_ready_i = 1;
    tick();
  }
  if (!flushed) {
    expect_equal("summaries", summary_cursor_, summaries_.size());
    expect_equal("partials", partial_cursor_, partials_.size());
  }
  check(summary_cursor_ <= summaries_.size() && partial_cursor_ <= partials_.size(),
        "outputs after the flush", summary_cursor_, summaries_.size());

  if (job.rate_check) {
    // every word before the block end is taken in the cycle it is offered
    expect_equal("stall cycles with two linear pieces a word", stall_cycles_, 0);
    tally_.rate_words += total_words;
    tally_.rate_cycles += last_take_ - first_take_ + 1;
  }

  ++tally_.jobs;
  if (job.pattern) ++tally_.pattern_jobs;
  tally_.blocks += job.blocks.size();
  for (const Block& block : job.blocks) {
    tally_.words += block.words.size();
    for (const Word& word : block.words) {
      if (word.pieces == 2) {
        if (word.piece[0].linear && word.piece[1].linear) ++tally_.linear_pairs;
      }
      for (int i = 0; i < word.pieces; ++i) {
        const Piece& p = word.piece[i];
        ++tally_.pieces;
        if (p.recovery) ++tally_.recovery_pieces;
        if (!p.linear) continue;
        ++tally_.linear_pieces;
        if (p.slope > 0 && p.count > 1) ++tally_.rising;
        if (p.slope < 0 && p.count > 1) ++tally_.falling;
      }
    }
  }
  if (case_failed_ != 0)
    std::printf("FAIL %s: %llu checks failed\n", job.name.c_str(),
                static_cast<unsigned long long>(case_failed_));
  job_ = nullptr;
}

// block construction

struct Segment {
  bool linear = false;
  uint32_t count = 1;
  uint32_t first = 0;
  int64_t slope = 0;
  uint64_t step = 1;
};

int32_t random_int(Bench& bench, int32_t center) {
  switch (bench.random(0, 4)) {
    case 4:
      return static_cast<int32_t>(std::clamp<int64_t>(
          static_cast<int64_t>(center) + bench.random(-2000, 2000), kIntMin, kIntMax));
    case 0:
      return kIntPalette[bench.random(0, sizeof(kIntPalette) / sizeof(kIntPalette[0]) - 1)];
    case 1:
      return bench.random(-1000, 1000);
    default:
      return static_cast<int32_t>(bench.bits());
  }
}

uint32_t random_float(Bench& bench) {
  if (bench.chance(60))
    return kFloatPalette[bench.random(0, sizeof(kFloatPalette) / sizeof(kFloatPalette[0]) - 1)];
  return static_cast<uint32_t>(bench.bits());
}

// the longest line from first with this slope that stays in the signed 32-bit range
uint32_t longest(int32_t first, int64_t slope, uint32_t limit) {
  if (slope == 0) return limit;
  const int64_t room = slope > 0 ? static_cast<int64_t>(kIntMax) - first
                                 : static_cast<int64_t>(first) - kIntMin;
  const int64_t reach = room / (slope > 0 ? slope : -slope) + 1;
  return static_cast<uint32_t>(std::min<int64_t>(reach, limit));
}

int64_t random_slope(Bench& bench) {
  switch (bench.random(0, 5)) {
    case 0:
      return 0;
    case 1:
      return bench.chance(50) ? 1 : -1;
    case 2:
      return bench.random(-50, 50);
    case 3:
      return bench.random(-100000, 100000);
    case 4:
      return bench.chance(50) ? kIntMax : -static_cast<int64_t>(kIntMax) - 1;
    default:
      return static_cast<int32_t>(bench.bits());
  }
}

uint64_t random_step(Bench& bench, int step_class) {
  switch (step_class) {
    case 0:
      return static_cast<uint64_t>(bench.random(1, 4));
    case 1:
      return static_cast<uint64_t>(bench.random(1, 1000));
    case 2:
      return bench.random64(1, 1ull << 40);
    default:
      return bench.random64(1ull << 50, 1ull << 54);
  }
}

// a segment list within the block sample limit
std::vector<Segment> random_segments(Bench& bench, bool value_int, uint32_t target) {
  std::vector<Segment> segments;
  uint32_t total = 0;
  const int step_class = bench.random(0, 3);
  uint64_t step = random_step(bench, step_class);
  const int linear_share = value_int ? bench.random(30, 90) : 0;
  const int32_t center = static_cast<int32_t>(bench.bits());
  while (total < target) {
    Segment seg;
    if (bench.chance(15)) step = random_step(bench, step_class);
    seg.step = step;
    const uint32_t room = std::min<uint32_t>(target - total, kMaxPieceCount);
    const uint32_t longest_piece = bench.chance(3) ? room : 300u;
    if (bench.chance(linear_share)) {
      seg.linear = true;
      const int32_t first = random_int(bench, center);
      seg.first = static_cast<uint32_t>(first);
      seg.slope = random_slope(bench);
      const uint32_t reach = longest(first, seg.slope, room);
      seg.count =
          static_cast<uint32_t>(bench.random(1, static_cast<int>(std::min(reach, longest_piece))));
    } else if (bench.chance(50)) {
      seg.first = value_int ? static_cast<uint32_t>(random_int(bench, center)) : random_float(bench);
      seg.count = static_cast<uint32_t>(bench.random(1, static_cast<int>(std::min(room, longest_piece))));
    } else {
      seg.first = value_int ? static_cast<uint32_t>(random_int(bench, center)) : random_float(bench);
      seg.count = 1;
    }
    segments.push_back(seg);
    total += seg.count;
  }
  return segments;
}

// pieces of a segment at times from start: value-edge cuts flip the match, and a matching piece
// is cut again wherever the bucket position changes
void cut_segment(Bench& bench, const Job& job, const Segment& seg, uint64_t start,
                 std::vector<Piece>& pieces) {
  std::vector<uint32_t> cuts = {0, seg.count};
  const int extra = seg.count > 1 ? bench.random(0, 3) : 0;
  for (int i = 0; i < extra; ++i) cuts.push_back(static_cast<uint32_t>(bench.random(1, seg.count - 1)));
  std::sort(cuts.begin(), cuts.end());
  cuts.erase(std::unique(cuts.begin(), cuts.end()), cuts.end());
  for (size_t c = 0; c + 1 < cuts.size(); ++c) {
    const bool match = bench.chance(70);
    const bool recovery = !match && job.pattern && bench.chance(60);
    uint32_t k = cuts[c];
    while (k < cuts[c + 1]) {
      uint32_t end = cuts[c + 1];
      const uint16_t pos = position(job, start + static_cast<uint64_t>(k) * seg.step);
      if (match) {
        uint32_t j = k + 1;
        while (j < end && position(job, start + static_cast<uint64_t>(j) * seg.step) == pos) ++j;
        end = j;
      }
      Piece p;
      p.match = match;
      p.recovery = recovery;
      p.linear = seg.linear;
      p.time_start = start + static_cast<uint64_t>(k) * seg.step;
      p.step = seg.step;
      p.count = end - k;
      p.first = static_cast<uint32_t>(static_cast<int64_t>(static_cast<int32_t>(seg.first)) +
                                      static_cast<int64_t>(k) * seg.slope);
      if (!seg.linear) p.first = seg.first;
      p.slope = seg.linear ? seg.slope : 0;
      p.pos = pos;
      pieces.push_back(p);
      k = end;
    }
  }
}

// two linear pieces, or a sample behind a run or sample piece, as the predicate lane pairs them
bool pairs_with(const Piece& first, const Piece& second) {
  return first.linear ? second.linear : (!second.linear && second.count == 1);
}

// two pieces share a word only when their matching pieces also share a position
void pack_words(Bench& bench, Block& block, uint8_t status, uint32_t offset, int pair_rate) {
  const std::vector<Piece>& pieces = block.pieces;
  for (size_t i = 0; i < pieces.size();) {
    Word word;
    word.pieces = 1;
    word.piece[0] = pieces[i];
    if (i + 1 < pieces.size()) {
      const Piece& next = pieces[i + 1];
      const bool same = !(pieces[i].match && next.match) || pieces[i].pos == next.pos;
      const bool kind = pairs_with(pieces[i], next);
      const int rate = (pieces[i].linear && next.linear) ? std::max(pair_rate, 90) : pair_rate;
      if (same && kind && bench.chance(rate)) {
        word.pieces = 2;
        word.piece[1] = next;
      }
    }
    i += static_cast<size_t>(word.pieces);
    block.words.push_back(word);
  }
  Word end;
  end.block_end = true;
  end.status = status;
  end.offset = offset;
  block.words.push_back(end);
}

// the time a segment list covers, with steps scaled down until it fits below 2^64
uint64_t duration(std::vector<Segment>& segments) {
  while (true) {
    u128 total = 0;
    for (const Segment& seg : segments) total += static_cast<u128>(seg.count) * seg.step;
    if (total <= static_cast<u128>(UINT64_MAX)) return static_cast<uint64_t>(total);
    for (Segment& seg : segments) seg.step = std::max<uint64_t>(1, seg.step >> 8);
  }
}

Block build_block(Bench& bench, const Job& job, std::vector<Segment> segments, uint64_t base,
                  int pair_rate) {
  Block block;
  uint64_t time = base;
  for (const Segment& seg : segments) {
    cut_segment(bench, job, seg, time, block.pieces);
    time += static_cast<uint64_t>(seg.count) * seg.step;
  }
  const uint8_t status = kStatusCodes[bench.random(0, sizeof(kStatusCodes) - 1)];
  const uint32_t offset = static_cast<uint32_t>(bench.bits() & 0x1ffff);
  pack_words(bench, block, status, offset, pair_rate);
  expect_block(job, block, status, offset);
  return block;
}

// a base that keeps the last sample below 2^64, often inside the bucket range
uint64_t random_base(Bench& bench, const Job& job, uint64_t span) {
  const uint64_t latest = UINT64_MAX - span + 1;
  if (bench.chance(15)) return latest;
  const uint64_t lead = std::min<uint64_t>(span / 4, job.origin);
  const uint64_t low = job.origin - lead;
  if (bench.chance(70) && low <= latest) {
    const u128 range = static_cast<u128>(job.bucket_count + 1) * job.width;
    const u128 high = std::min<u128>(static_cast<u128>(low) + range, latest);
    return low + static_cast<uint64_t>(bench.bits() % (high - low + 1));
  }
  return bench.random64(0, latest);
}

void random_buckets(Bench& bench, Job& job, uint64_t typical_span) {
  job.bucket_count = bench.chance(10) ? 0 : static_cast<uint16_t>(bench.random(1, kMaxBuckets));
  if (bench.chance(10)) job.bucket_count = kMaxBuckets;
  switch (bench.random(0, 3)) {
    case 0:
      job.width = 1;
      break;
    case 1:
      job.width = std::max<uint64_t>(1, typical_span / static_cast<uint64_t>(bench.random(1, 40)));
      break;
    case 2:
      job.width = bench.random64(1, 1ull << 20);
      break;
    default:
      job.width = bench.bits() | 1;
      break;
  }
  job.origin = bench.chance(20) ? 0 : bench.bits() >> bench.random(0, 8);
}

Job random_job(Bench& bench, int number) {
  Job job;
  job.value_int = bench.chance(80);
  job.pattern = bench.chance(30);
  job.valid_rate = bench.chance(30) ? 100 : bench.random(20, 100);
  job.sum_rate = bench.chance(30) ? 100 : bench.random(10, 100);
  job.part_rate = bench.chance(30) ? 100 : bench.random(10, 100);
  const int pair_rate = bench.random(0, 100);
  const int blocks = bench.random(1, 6);
  std::vector<std::vector<Segment>> plans;
  uint64_t typical = 1;
  for (int b = 0; b < blocks; ++b) {
    const uint32_t target = bench.chance(5) ? static_cast<uint32_t>(bench.random(1, 65535))
                                            : static_cast<uint32_t>(bench.random(1, 600));
    plans.push_back(random_segments(bench, job.value_int, target));
    typical = std::max(typical, duration(plans.back()));
  }
  random_buckets(bench, job, typical);
  size_t words = 0;
  for (auto& plan : plans) {
    const uint64_t span = duration(plan);
    job.blocks.push_back(build_block(bench, job, plan, random_base(bench, job, span), pair_rate));
    words += job.blocks.back().words.size();
  }
  if (bench.chance(15)) {
    job.flush_at = static_cast<long>(bench.random(0, static_cast<int>(words) - 1));
    job.flush_by_abort = bench.chance(50);
  }
  job.name = "random_" + std::to_string(number);
  return job;
}

// directed blocks

Segment line(int32_t first, int64_t slope, uint32_t count, uint64_t step = 1) {
  Segment seg;
  seg.linear = true;
  seg.first = static_cast<uint32_t>(first);
  seg.slope = slope;
  seg.count = count;
  seg.step = step;
  return seg;
}

Segment run(uint32_t value, uint32_t count, uint64_t step = 1) {
  Segment seg;
  seg.first = value;
  seg.count = count;
  seg.step = step;
  return seg;
}

// every piece matches and each segment is one piece, and pieces pair in order where they may
Block fixed_block(const Job& job, const std::vector<Segment>& segments, uint64_t base,
                  bool pair) {
  Block block;
  uint64_t time = base;
  for (const Segment& seg : segments) {
    Piece p;
    p.match = true;
    p.linear = seg.linear;
    p.time_start = time;
    p.step = seg.step;
    p.count = seg.count;
    p.first = seg.first;
    p.slope = seg.slope;
    p.pos = position(job, time);
    block.pieces.push_back(p);
    time += static_cast<uint64_t>(seg.count) * seg.step;
  }
  for (size_t i = 0; i < block.pieces.size();) {
    Word word;
    word.pieces =
        (pair && i + 1 < block.pieces.size() && pairs_with(block.pieces[i], block.pieces[i + 1]))
            ? 2
            : 1;
    for (int k = 0; k < word.pieces; ++k) word.piece[k] = block.pieces[i + k];
    i += static_cast<size_t>(word.pieces);
    block.words.push_back(word);
  }
  Word end;
  end.block_end = true;
  end.offset = 0x1abcd;
  block.words.push_back(end);
  expect_block(job, block, kStatusOk, end.offset);
  return block;
}

// both ends of the signed range, rising and falling in one word, flat lines at the extremes
void extreme_cases(Bench& bench) {
  const int64_t third = (static_cast<int64_t>(kIntMax) - kIntMin) / 3;
  Job job;
  job.name = "extremes";
  job.value_int = true;
  job.blocks.push_back(fixed_block(job, {line(kIntMin, third, 4), line(kIntMax, -third, 4)}, 10, true));
  job.blocks.push_back(fixed_block(job, {line(kIntMax, -third, 4), line(kIntMin, third, 4)}, 100, true));
  job.blocks.push_back(fixed_block(job, {line(kIntMin, 0, 32767), line(kIntMin, 0, 32768)}, 0, true));
  job.blocks.push_back(fixed_block(job, {line(kIntMax, 0, 65535)}, 5, true));
  job.blocks.push_back(
      fixed_block(job, {line(kIntMax, -1, 65535)}, UINT64_MAX - 65534, true));
  job.blocks.push_back(fixed_block(
      job, {line(kIntMin, kIntMax, 2), line(-1, -static_cast<int64_t>(kIntMax), 2)}, 7, true));
  job.blocks.push_back(fixed_block(job, {line(5, 7, 1), line(-3, 2, 1)}, 7, true));
  bench.run_job(job);

  // the same blocks again with every output stalled at random
  job.name = "extremes_backpressure";
  job.sum_rate = 20;
  job.part_rate = 20;
  job.valid_rate = 60;
  bench.run_job(job);
}

// extremes that meet on equal keys: the earliest sample wins
void tie_cases(Bench& bench) {
  Job job;
  job.name = "ties_int";
  job.value_int = true;
  job.bucket_count = 4;
  job.origin = 0;
  job.width = 1000;
  // a rising piece ends on the value where a falling one starts, and one line meets a run
  job.blocks.push_back(fixed_block(job, {line(-10, 5, 5), line(10, -5, 5), run(10, 3)}, 0, true));
  job.blocks.push_back(fixed_block(job, {run(kIntMin, 2), line(kIntMin, 0, 4), line(kIntMax, 0, 3),
                                         run(kIntMax, 1)},
                                   1990, true));
  bench.run_job(job);

  // +0 and -0 share a key, so the first one seen is kept in every position of a word
  Job floats;
  floats.name = "ties_float";
  floats.value_int = false;
  floats.bucket_count = 2;
  floats.origin = 0;
  floats.width = 4;
  floats.blocks.push_back(
      fixed_block(floats, {run(0x80000000u, 1), run(0x00000000u, 1), run(0x00000000u, 2)}, 0, true));
  floats.blocks.push_back(
      fixed_block(floats, {run(0x00000000u, 1), run(0x80000000u, 1), run(0x80000000u, 3)}, 2, true));
  floats.blocks.push_back(fixed_block(floats, {run(0x7fc00000u, 1), run(0xffc00000u, 1)}, 2, true));
  bench.run_job(floats);
}

// one word of two linear pieces per block, over every shape of each piece and every placement of
// the second piece's ends against the first's, with either piece alone matching as well
void pair_cases(Bench& bench) {
  const int32_t ends[] = {-50, 0, 50, 100, 150};
  const int32_t shapes[][2] = {{0, 100}, {100, 0}, {50, 50}, {0, 0}};
  for (int matching = 0; matching < 3; ++matching) {
    Job job;
    job.name = "pairs_" + std::to_string(matching);
    job.value_int = true;
    job.bucket_count = 3;
    job.origin = 0;
    job.width = 1ull << 32;
    for (const auto& shape : shapes) {
      for (int32_t first : ends) {
        for (int32_t last : ends) {
          Block block;
          Piece p[2];
          const bool single = shape[0] == shape[1] && shape[0] == 0;
          p[0].linear = true;
          p[0].first = static_cast<uint32_t>(shape[0]);
          p[0].count = single ? 1 : 2;
          p[0].slope = shape[1] - shape[0];
          p[0].time_start = static_cast<uint64_t>(bench.random(0, 1000));
          p[0].step = static_cast<uint64_t>(bench.random(1, 5));
          p[1].linear = true;
          p[1].first = static_cast<uint32_t>(first);
          p[1].count = 2;
          p[1].slope = last - first;
          p[1].time_start = p[0].time_start + p[0].count * p[0].step;
          p[1].step = static_cast<uint64_t>(bench.random(1, 5));
          p[0].match = matching != 2;
          p[1].match = matching != 1;
          for (Piece& piece : p) {
            piece.pos = position(job, piece.time_start);
            block.pieces.push_back(piece);
          }
          Word word;
          word.pieces = 2;
          word.piece[0] = p[0];
          word.piece[1] = p[1];
          block.words.push_back(word);
          Word end;
          end.block_end = true;
          end.offset = static_cast<uint32_t>(block.pieces.size());
          block.words.push_back(end);
          expect_block(job, block, kStatusOk, end.offset);
          job.blocks.push_back(block);
        }
      }
    }
    bench.run_job(job);
  }
}

// A pattern job whose class changes at every piece. Recovery pieces carry the ends of the range,
// long spans and bucket positions of their own, so any of them counted would move the count,
// extremes, sum, time in range or a partial. Pairs hold both orders of the two classes.
void pattern_cases(Bench& bench) {
  for (int variant = 0; variant < 2; ++variant) {
    Job job;
    job.name = variant == 0 ? "pattern_classes" : "pattern_classes_float";
    job.value_int = variant == 0;
    job.pattern = true;
    job.bucket_count = 16;
    job.origin = 1000;
    job.width = 50;
    for (int b = 0; b < 6; ++b) {
      Block block;
      uint64_t time = 900 + 7 * static_cast<uint64_t>(b);
      for (int i = 0; i < 24; ++i) {
        Piece p;
        const bool hold = ((i + b) % 2) == 0;
        p.match = hold;
        p.recovery = !hold;
        p.linear = job.value_int && (i % 3 == 0);
        p.time_start = time;
        p.step = hold ? 1 : 9;
        p.count = p.linear ? 2 : 1;
        if (!hold && !p.linear) p.count = 1 + static_cast<uint32_t>(i % 4 == 1 ? 60 : 0);
        if (job.value_int) {
          p.first = hold ? static_cast<uint32_t>(bench.random(-20, 20))
                         : (i % 4 == 1 ? static_cast<uint32_t>(kIntMin) : static_cast<uint32_t>(kIntMax));
          p.slope = p.linear ? (hold ? 3 : (i % 2 ? 1 : -1)) : 0;
          if (!hold && p.linear) p.first = p.slope > 0 ? static_cast<uint32_t>(kIntMax - 1) : static_cast<uint32_t>(kIntMin + 1);
        } else {
          p.first = hold ? 0x3f800000u : (i % 4 == 1 ? 0xff800000u : 0x7f800000u);
        }
        // a hold piece never crosses a bucket edge
        if (hold && position(job, time) != position(job, time + p.count - 1)) p.count = 1;
        p.pos = position(job, time);
        block.pieces.push_back(p);
        time += static_cast<uint64_t>(p.count) * p.step;
      }
      for (size_t i = 0; i < block.pieces.size();) {
        Word word;
        word.pieces = (i + 1 < block.pieces.size() && pairs_with(block.pieces[i], block.pieces[i + 1])) ? 2 : 1;
        for (int k = 0; k < word.pieces; ++k) word.piece[k] = block.pieces[i + k];
        i += static_cast<size_t>(word.pieces);
        block.words.push_back(word);
      }
      Word end;
      end.block_end = true;
      end.offset = static_cast<uint32_t>(b);
      block.words.push_back(end);
      expect_block(job, block, kStatusOk, end.offset);
      job.blocks.push_back(block);
    }
    bench.run_job(job);
  }
}

// each word of two linear pieces lands in a new bucket, and no output is ever held
void rate_cases(Bench& bench) {
  for (int variant = 0; variant < 2; ++variant) {
    Job job;
    job.name = variant == 0 ? "rate_one_bucket" : "rate_bucket_per_word";
    job.value_int = true;
    job.rate_check = true;
    job.bucket_count = kMaxBuckets;
    job.origin = 0;
    job.width = variant == 0 ? (1ull << 40) : 8;
    std::vector<Segment> segments;
    for (int i = 0; i < 2000; ++i)
      segments.push_back(line(bench.random(-100000, 100000), bench.random(-9, 9), 4));
    job.blocks.push_back(fixed_block(job, segments, 0, true));
    bench.run_job(job);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 300;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }

  Bench bench(context.get(), seed);
  bench.reset();
  extreme_cases(bench);
  tie_cases(bench);
  pair_cases(bench);
  rate_cases(bench);
  pattern_cases(bench);
  for (int number = 0; number < jobs; ++number) {
    Job job = random_job(bench, number);
    bench.run_job(job);
  }

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  const Tally& t = bench.tally();
  std::printf(
      "jobs %llu, blocks %llu, words %llu, pieces %llu (linear %llu: rising %llu, falling %llu), "
      "linear pairs %llu, summaries %llu, partials %llu, flushes %llu, "
      "cycles %llu\n",
      static_cast<unsigned long long>(t.jobs), static_cast<unsigned long long>(t.blocks),
      static_cast<unsigned long long>(t.words), static_cast<unsigned long long>(t.pieces),
      static_cast<unsigned long long>(t.linear_pieces), static_cast<unsigned long long>(t.rising),
      static_cast<unsigned long long>(t.falling), static_cast<unsigned long long>(t.linear_pairs),
      static_cast<unsigned long long>(t.summaries),
      static_cast<unsigned long long>(t.partials), static_cast<unsigned long long>(t.flushes),
      static_cast<unsigned long long>(t.cycles));
  std::printf("pattern jobs %llu, recovery pieces %llu\n", static_cast<unsigned long long>(t.pattern_jobs),
              static_cast<unsigned long long>(t.recovery_pieces));
  std::printf("rate: %llu words in %llu cycles\n", static_cast<unsigned long long>(t.rate_words),
              static_cast<unsigned long long>(t.rate_cycles));
  std::printf("agg_lane: %llu checks, %llu failed\n",
              static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return (bench.failed() == 0 && bench.checks() > 0) ? 0 : 1;
}
