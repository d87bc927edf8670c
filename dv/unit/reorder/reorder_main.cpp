#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_reorder.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 8;
constexpr int kLaneCredits = 4;
constexpr int kSeqModulo = 128;
constexpr uint64_t kWatchdogCycles = 20000;
constexpr uint8_t kStatusNone = 0x00;
constexpr uint8_t kStatusOk = 0x01;
constexpr uint8_t kStatusAborted = 0x03;
constexpr uint8_t kFlagThreshold = 0x10;
constexpr uint8_t kRecordInterval = 0;
constexpr uint8_t kRecordBucket = 1;
constexpr uint8_t kRecordBlockEnd = 2;
constexpr uint8_t kCommitStart = 0;
constexpr uint8_t kCommitRecord = 1;
constexpr uint8_t kCommitEnd = 2;
constexpr uint64_t kBeatBytes = 32;
constexpr int kAreaBeats = 2;
constexpr uint16_t kFlagEpisode = 0x1;
constexpr uint16_t kFlagJoined = 0x2;

using wide = unsigned __int128;
constexpr wide kTimeTop = static_cast<wide>(1) << 64;

struct Record {
  uint8_t kind = kRecordInterval;
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t count = 0;
  bool at_first = false;
  bool at_last = false;
  bool recovery = false;
  uint16_t bucket = 0;
};

// a bucket record keeps time in range in start and the maximum and minimum in end
struct BucketEntry {
  bool written = false;
  uint64_t count = 0;
  uint64_t time_in_range = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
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
  bool sum_overflow = false;
};

enum class EndSeen { kNone, kReal, kAborted };

struct Block {
  uint16_t index = 0;
  uint8_t final_status = kStatusNone;
  uint64_t base = 0;
  uint64_t addr = 0;
  uint32_t length = 0;
  uint32_t first_window = 0;
  uint32_t window_count = 0;
  std::vector<Record> records;  // intervals and bucket partials, the block end is implied
  Summary summary;

  // progress seen at the ports
  int position = -1;  // place in the candidate stream
  int lane = -1;
  bool lane_taken = false;
  bool integ_taken = false;
  bool pay_taken = false;
  bool win_taken = false;
  int win_commands = 0;
  size_t records_pushed = 0;  // includes the block end
  size_t partials_end = 0;    // records up to and including the last partial
  bool summary_pushed = false;
  bool started = false;
  size_t records_committed = 0;
  EndSeen end = EndSeen::kNone;
  int statuses = 0;
  uint8_t status_code = 0;
  uint32_t status_offset = 0;
  bool credited = false;
};

struct Job {
  uint16_t job_id = 0;
  bool abort_on_error = false;
  bool value_int = false;
  uint16_t bucket_count = 0;
  uint64_t bucket_origin = 0;
  uint64_t bucket_width = 0;
  uint64_t aggregate_addr = 0;
  int64_t host_abort_cycle = -1;  // relative to job start, -1 for none
  int64_t reset_cycle = -1;       // reset in the middle of the job, -1 for none
  int cand_rate = 80;             // percent of cycles a candidate is offered
  int ready_rate = 70;            // percent for the lane, integrity and payload ports
  int res_rate = 80;
  int status_rate = 70;
  int push_rate = 80;
  // the stand-in lanes push nothing until every lane has held all its credits for a while
  bool fill = false;
  // join phases: an A phase fetches the windows of its blocks, and the walk in front of the
  // dispatcher hands over the candidates it holds under abort
  bool a_phase = false;
  bool phase_b = false;
  uint64_t join_base = 0;
  int win_rate = 100;
  int handover = 0;
  // the window writer's answer to each commit of the B phase: the commit, counted from zero,
  // whose answer first reports a final overflow (-1 for none), the longest answer delay, and
  // the commit from which the writer reports too little room to go on without its answer
  int overflow_commit = -1;
  int answer_delay = 1;
  int room_until = 0;
  // duration pattern: shortest hold T and longest wait U
  bool pattern = false;
  uint64_t hold_min = 0;
  uint64_t recovery_wait = 0;
  std::vector<Block> blocks;
};

struct Interval {
  uint64_t start;
  uint64_t end;
  uint32_t first_block;
  uint32_t last_block;
  uint32_t count;
  bool at_last;
  bool recovery = false;
  uint16_t flags = 0;
};

uint32_t value_key(bool value_int, uint32_t bits) {
  if (value_int) return bits ^ 0x80000000u;
  if (bits == 0x80000000u) bits = 0;
  return (bits & 0x80000000u) ? ~bits : (bits | 0x80000000u);
}

class Bench {
 public:
  // the join draws come from a generator of their own, so the other draws of a plain job stay
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vtb_reorder(context)),
        rng_(seed),
        join_rng_(seed * 7919 + 17),
        pattern_rng_(seed * 104729 + 29) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  struct Tally {
    uint64_t jobs = 0;
    uint64_t host_aborts = 0;
    uint64_t policy_aborts = 0;
    uint64_t blocks = 0;
    uint64_t aborted_ends = 0;
    uint64_t flagged = 0;
    uint64_t records = 0;
    uint64_t rewinds = 0;
    uint64_t joins = 0;
    uint64_t full_queue_cycles = 0;
    uint64_t full_order_cycles = 0;
    uint64_t resets = 0;
    uint64_t before_origin = 0;
    uint64_t past_end = 0;
    uint64_t held_edges = 0;
    uint64_t back_walks = 0;
    uint64_t back_steps = 0;
    uint64_t partials = 0;
    uint64_t bucket_beats = 0;
    uint64_t written_buckets = 0;
    uint64_t bucket_jobs[3] = {};  // counts of 1, 1,024 and others
    uint64_t fine_width_jobs = 0;
    uint64_t fill_jobs = 0;
    uint64_t all_full_cycles = 0;  // every lane holding kLaneCredits blocks
    uint64_t a_jobs = 0;
    uint64_t b_jobs = 0;
    uint64_t window_commands = 0;
    uint64_t handovers = 0;
    uint64_t window_waits = 0;
    uint64_t window_wait_cycles = 0;
    uint64_t overflow_stops = 0;
    uint64_t overflow_aborted = 0;
    uint64_t overflow_final_next = 0;
    uint64_t stray_answers = 0;
    uint64_t room_passes = 0;
    uint64_t pattern_jobs = 0;
    uint64_t hold_joins = 0;
    uint64_t recovery_joins = 0;
    uint64_t class_closes = 0;
    uint64_t episodes = 0;
    uint64_t joined_episodes = 0;
    uint64_t early_recoveries = 0;
    uint64_t late_recoveries = 0;
  };

  const Tally& tally() const { return tally_; }
  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }

  void check(bool condition, const char* what, uint64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 30) {
        std::printf("FAIL job %d cycle %llu: %s (0x%llx)\n", job_number_,
                    static_cast<unsigned long long>(cycle_), what,
                    static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset() {
    top_->rst_ni = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  int random(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  uint64_t random64() { return std::uniform_int_distribution<uint64_t>()(rng_); }
  bool chance(int percent) { return random(0, 99) < percent; }
  int join_random(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(join_rng_);
  }
  bool join_chance(int percent) { return join_random(0, 99) < percent; }
  int pattern_random(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(pattern_rng_);
  }
  bool pattern_chance(int percent) { return pattern_random(0, 99) < percent; }
  void make_pattern(Job& job);

  Job make_job(int number);
  Job make_fill_job(int number);
  Job make_b_job(int number);
  uint32_t pick_value();
  void run_job(Job& job);

 private:
  void idle_inputs();
  void tick();
  void drive();
  void observe();
  void verify_job();
  std::vector<Interval> episodes(const std::vector<Interval>& intervals);
  void reset_in_job();
  void bucket_reference(uint64_t base, uint16_t* position, wide* edge) const;
  void tally_bucket(uint16_t position, wide edge);
  bool lane_is_best(int lane, size_t snapshot) const;
  Block* working_block(int lane) const;

  Vtb_reorder* top_;
  std::mt19937_64 rng_;
  std::mt19937_64 join_rng_;
  std::mt19937_64 pattern_rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  int job_number_ = 0;

  // per job state
  Job* job_ = nullptr;
  uint64_t job_cycle_ = 0;
  uint64_t last_progress_ = 0;
  size_t next_cand_ = 0;
  bool cand_offered_ = false;
  int handover_left_ = 0;
  bool abort_ = false;
  int abort_delay_ = -1;
  std::vector<Block*> taken_;
  size_t commit_cursor_ = 0;
  size_t status_cursor_ = 0;
  Block* offer_ = nullptr;
  std::deque<Block*> lanes_[kLanes];
  int lane_outstanding_[kLanes] = {};
  uint64_t lane_bytes_[kLanes] = {};
  struct Snapshot {
    int outstanding[kLanes];
    uint64_t bytes[kLanes];
    uint8_t level[kLanes];
  };
  std::vector<Snapshot> history_;
  std::vector<std::pair<int, uint32_t>> returned_;
  int policy_pulses_ = 0;
  std::vector<Interval> speculative_;
  std::vector<Interval> committed_;
  std::vector<std::pair<uint64_t, std::vector<uint32_t>>> beats_;
  bool finishing_ = false;
  Tally tally_;
  bool narrow_values_ = false;
  int narrow_side_ = 0;
  int last_position_ = -1;
  Block* rec_offer_ = nullptr;
  Block* sum_offer_ = nullptr;
  bool fill_held_ = false;
  int full_run_ = 0;
  // window writer stand-in
  struct Answer {
    uint64_t due;
    bool overflow;
  };
  std::deque<Answer> answers_;
  int commits_answered_ = 0;
  int pending_commit_ = 0;
  Block* window_pending_ = nullptr;
  Block* overflow_block_ = nullptr;
};

// values that tie or sit at the edges of both orders
uint32_t Bench::pick_value() {
  static const uint32_t kPool[] = {0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u, 0x7f800000u,
                                   0xff800000u, 0x7fc00000u, 0xffc00001u, 0x00000001u, 0xffffffffu};
  static const uint32_t kZeros[] = {0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u};
  if (narrow_values_) return kZeros[chance(60) ? random(0, 1) : 2 + narrow_side_];
  if (chance(30)) return static_cast<uint32_t>(random64());
  return kPool[random(0, static_cast<int>(sizeof(kPool) / sizeof(kPool[0])) - 1)];
}

Job Bench::make_job(int number) {
  Job job;
  job.job_id = static_cast<uint16_t>(0x100 + number);
  job.abort_on_error = chance(30);
  job.value_int = chance(50);
  job.aggregate_addr = (random64() & 0x0000ffffffffffe0ull);
  job.cand_rate = random(20, 100);
  job.ready_rate = random(30, 100);
  job.res_rate = chance(20) ? random(5, 30) : random(60, 100);
  job.status_rate = random(30, 100);
  job.push_rate = random(30, 100);

  const int count = chance(10) ? random(150, 400) : random(1, 80);
  const bool high_time = chance(15);
  // fine jobs have short blocks, so narrow buckets hold several of them
  const bool fine = !high_time && chance(15);
  // wandering jobs jump back in time, as after a block flagged for order
  const bool wander = chance(25);
  const int flag_rate = chance(30) ? 0 : random(2, 20);
  const int final_rate = chance(30) ? 0 : (chance(15) ? random(60, 90) : random(2, 20));
  const bool dense = chance(15);
  const bool aligned = !high_time && !fine && chance(30);
  narrow_values_ = chance(25);
  narrow_side_ = random(0, 1);
  const uint64_t aligned_width = static_cast<uint64_t>(random(64, 1 << 16));
  uint64_t time = high_time ? (~0ull - (1ull << 44)) : (random64() >> 20);
  const uint64_t first = time;
  uint64_t reach = time;
  uint16_t index = static_cast<uint16_t>(random(0, 50));

  for (int i = 0; i < count; ++i) {
    Block block;
    block.index = index;
    index = static_cast<uint16_t>(index + (chance(70) ? 1 : random(2, 4)));
    if (wander && i > 0 && chance(30)) time = first + random64() % (time - first + 1);
    block.base = time;
    uint64_t span =
        high_time ? (1ull << random(20, 33)) : static_cast<uint64_t>(random(64, 1 << 22));
    if (aligned)
      span = aligned_width * static_cast<uint64_t>(random(0, 3)) + (chance(50) ? 0 : random(1, 3));
    if (aligned && span == 0) span = aligned_width;
    if (fine) span = static_cast<uint64_t>(random(1, 8));
    time += span;
    reach = std::max(reach, time);
    block.addr = (random64() & 0x0000ffffffffffe0ull);
    block.length = static_cast<uint32_t>(random(1, 65536));
    if (chance(final_rate)) {
      block.final_status = chance(50) ? 0x20 : 0x21;
    }

    int intervals = dense ? random(0, 200) : (chance(10) ? random(20, 140) : random(0, 5));
    uint64_t cursor = block.base;
    const uint64_t slot = std::max<uint64_t>(span / (2 * static_cast<uint64_t>(intervals) + 2), 1);
    intervals = static_cast<int>(std::min<uint64_t>(intervals, span / 2));
    Summary& summary = block.summary;
    for (int k = 0; k < intervals; ++k) {
      Record record;
      const int reach_in = static_cast<int>(std::min<uint64_t>(slot, chance(50) ? 8 : 1000));
      record.start =
          cursor + ((k == 0 && chance(50)) ? 0 : static_cast<uint64_t>(random(1, reach_in)));
      record.end = record.start + static_cast<uint64_t>(
                                      random(1, static_cast<int>(std::min<uint64_t>(slot, 1000))));
      record.count = static_cast<uint32_t>(random(1, 65535 / intervals));
      record.at_first = (record.start == block.base);
      cursor = record.end;
      if (k == intervals - 1 && chance(50)) {
        record.at_last = true;
        const int shape = random(0, 3);
        record.end = shape == 0 ? time - 1 : (shape == 1 ? time + 7 : time);
      }
      block.records.push_back(record);
      summary.count += record.count;
    }
    if (chance(flag_rate)) {
      summary.status = static_cast<uint8_t>(chance(50) ? 0x31 : 0x40);
      summary.offset = static_cast<uint32_t>(random(0, 65535));
    }
    if (summary.count != 0) {
      summary.time_in_range = random64() >> 24;
      summary.min_value = pick_value();
      summary.max_value = pick_value();
      summary.first_time = block.records.front().start;
      summary.first_value = static_cast<uint32_t>(random64());
      summary.last_time = block.records.back().end - 1;
      summary.last_value = static_cast<uint32_t>(random64());
      summary.sum = job.value_int ? random64() >> random(0, 63) : 0;
      if (job.value_int && chance(50)) summary.sum = ~summary.sum;
      summary.sum_overflow = job.value_int && chance(2);
    }
    job.blocks.push_back(block);
  }

  const int join_kind = join_random(0, 5);
  job.a_phase = join_kind < 2;
  job.phase_b = join_kind == 2;
  job.join_base = join_rng_() & 0x0000ffffffffffe0ull;
  job.win_rate = join_chance(50) ? 100 : join_random(20, 100);
  job.handover = join_random(0, 3);
  if (job.phase_b && join_chance(40)) job.overflow_commit = join_random(0, count);
  job.answer_delay = join_random(1, 6);
  job.room_until = job.overflow_commit >= 0 ? std::max(0, job.overflow_commit - join_random(0, 3))
                   : join_chance(50)        ? count + 1
                                            : join_random(0, count);
  // plain jobs and B phases carry ranges too, which the dispatcher must ignore
  for (Block& block : job.blocks) {
    block.first_window = static_cast<uint32_t>(join_rng_());
    block.window_count = join_chance(10) ? 0 : static_cast<uint32_t>(join_random(1, 5000));
  }

  const int bucket_shape = random(0, 99);
  if (bucket_shape < 35) {
    job.bucket_count = 0;
    // the width is not checked without buckets
    job.bucket_origin = random64();
    job.bucket_width = chance(50) ? 0 : random64();
  } else {
    job.bucket_count =
        static_cast<uint16_t>(bucket_shape < 45 ? 1 : (bucket_shape < 57 ? 1024 : random(2, 60)));
    const uint64_t total = reach - first;
    job.bucket_origin =
        chance(30) ? first + total / 4 : (first > 5000 ? first - random(0, 5000) : first);
    job.bucket_width = std::max<uint64_t>(
        1, total / std::max<uint64_t>(1, job.bucket_count / static_cast<uint64_t>(random(1, 3))));
    if (high_time && chance(50)) job.bucket_width = 1ull << 39;
    if (aligned) {
      job.bucket_origin = first - aligned_width * static_cast<uint64_t>(random(0, 2));
      job.bucket_width = aligned_width;
    }
    if (fine || chance(5)) {
      job.bucket_width = static_cast<uint64_t>(chance(60) ? 1 : random(2, 5));
      job.bucket_origin = first > 40 ? first - random(0, 40) : first;
    }
    // the bucket of a block near the top ends past 2^64, so its edge is held at 2^64
    if (high_time && chance(50)) {
      const Block& target = job.blocks[random(0, count - 1)];
      const wide gap = kTimeTop - target.base;
      const wide width = gap + 1 + static_cast<wide>(random64() % static_cast<uint64_t>(3 * gap));
      const wide below = static_cast<wide>(random(0, job.bucket_count - 1)) * width +
                         static_cast<wide>(random64()) % (width - gap);
      job.bucket_width = static_cast<uint64_t>(width);
      job.bucket_origin = below > target.base ? 0 : static_cast<uint64_t>(target.base - below);
    }
  }

  // the front end gives the B phase no buckets
  if (job.bucket_count != 0) job.phase_b = false;

  if (!job.a_phase && !job.phase_b && pattern_chance(35)) make_pattern(job);

  // bucket partials, strictly increasing within a block, spread among the intervals
  if (job.bucket_count != 0) {
    const int partial_rate = random(20, 90);
    // a block with many partials holds the drain back, so the short blocks after it drain
    // back to back, and a narrow window makes them hit one bucket in consecutive cycles
    const int flood_rate = job.bucket_count >= 16 ? random(0, 8) : 0;
    const bool hot = chance(40);
    const int window = random(1, 3);
    const int window_low = random(0, std::max(0, job.bucket_count - window));
    for (Block& block : job.blocks) {
      if (!chance(partial_rate)) continue;
      const bool flood = chance(flood_rate);
      int low = 0;
      int high = job.bucket_count;
      if (hot && !flood) {
        low = window_low;
        high = std::min<int>(job.bucket_count, window_low + window);
      }
      const int most = flood ? high - low : std::min(8, high - low);
      // a flood over every bucket fills the partial ring with one block's partials
      int wanted = (flood && chance(30)) ? most : random(flood ? most / 2 + 1 : 1, most);
      std::vector<Record> partials;
      for (int bucket = low; bucket < high && wanted > 0; ++bucket) {
        if (random(0, high - bucket - 1) >= wanted) continue;
        --wanted;
        Record record;
        record.kind = kRecordBucket;
        record.bucket = static_cast<uint16_t>(bucket);
        record.count = static_cast<uint32_t>(chance(10) ? 65535 : random(1, 65535));
        record.start = random64() >> random(0, 40);
        record.end = (static_cast<uint64_t>(pick_value()) << 32) | pick_value();
        partials.push_back(record);
      }
      std::vector<Record> merged;
      size_t interval = 0;
      size_t partial = 0;
      while (interval < block.records.size() || partial < partials.size()) {
        const bool take_partial = partial < partials.size() &&
                                  (interval == block.records.size() || chance(50));
        merged.push_back(take_partial ? partials[partial++] : block.records[interval++]);
      }
      block.records.swap(merged);
      for (size_t at = 0; at < block.records.size(); ++at) {
        if (block.records[at].kind == kRecordBucket) block.partials_end = at + 1;
      }
    }
  }

  if (chance(25)) {
    job.host_abort_cycle = random(1, 200 + 30 * count);
  }
  if (chance(8)) {
    job.reset_cycle = random(1, 100 + 20 * count);
  }
  return job;
}

// Every lane fills all its credits: more candidates than credits, ports always ready, and
// the stand-in lanes hold their records until each lane has held kLaneCredits blocks for
// kFillHold cycles. Most payloads have the largest length, so a full lane holds 4 x 65,536
// bytes. The dispatcher must offer nothing while every lane is full.
constexpr int kFillHold = 50;

Job Bench::make_fill_job(int number) {
  Job job = make_job(number);
  job.fill = true;
  job.a_phase = false;
  job.phase_b = false;
  job.host_abort_cycle = -1;
  job.reset_cycle = -1;
  job.abort_on_error = false;
  job.cand_rate = 100;
  job.ready_rate = 100;
  job.push_rate = random(60, 100);
  while (job.blocks.size() < static_cast<size_t>(kLanes * kLaneCredits + 16)) {
    job.blocks.push_back(job.blocks.back());
    job.blocks.back().index = static_cast<uint16_t>(job.blocks.back().index + 1);
  }
  for (Block& block : job.blocks) {
    block.final_status = kStatusNone;
    block.summary.status = kStatusOk;
    block.summary.offset = 0;
    block.length = chance(80) ? 65536 : static_cast<uint32_t>(random(1, 65536));
  }
  ++tally_.fill_jobs;
  return job;
}

// A B phase of a join, whose window writer makes the overflow final at the commit of a block
// chosen at random in most of them, often with a final-status block right after it. The phase
// has no buckets, so bucket partials are dropped.
Job Bench::make_b_job(int number) {
  Job job = make_job(number);
  job.a_phase = false;
  job.phase_b = true;
  job.bucket_count = 0;
  job.pattern = false;
  for (Block& block : job.blocks) {
    std::vector<Record> intervals;
    for (Record record : block.records) {
      record.recovery = false;
      if (record.kind == kRecordInterval) intervals.push_back(record);
    }
    block.records.swap(intervals);
    block.partials_end = 0;
  }
  std::vector<size_t> lane_blocks;
  for (size_t at = 0; at < job.blocks.size(); ++at) {
    if (job.blocks[at].final_status == kStatusNone) lane_blocks.push_back(at);
  }
  job.overflow_commit = -1;
  if (!lane_blocks.empty() && join_chance(70)) {
    job.overflow_commit = join_random(0, static_cast<int>(lane_blocks.size()) - 1);
    const size_t next = lane_blocks[static_cast<size_t>(job.overflow_commit)] + 1;
    if (next < job.blocks.size() && join_chance(50)) job.blocks[next].final_status = 0x21;
  }
  // the room runs out a few commits before the one that makes the overflow final
  job.room_until = job.overflow_commit >= 0 ? std::max(0, job.overflow_commit - join_random(0, 3))
                                            : join_random(0, static_cast<int>(lane_blocks.size()) + 1);
  if (join_chance(60)) {
    job.host_abort_cycle = -1;
    job.reset_cycle = -1;
  }
  return job;
}

// A pattern job gives every interval record a class and draws T and U around the lengths
// and gaps of its records. Its draws come from a generator of their own, so the other jobs
// keep theirs.
void Bench::make_pattern(Job& job) {
  job.pattern = true;
  const int recovery_rate = pattern_random(15, 60);
  const int hold_shape = pattern_random(0, 99);
  if (hold_shape < 10)
    job.hold_min = 0;
  else if (hold_shape < 20)
    job.hold_min = 1;
  else if (hold_shape < 50)
    job.hold_min = static_cast<uint64_t>(pattern_random(1, 64));
  else if (hold_shape < 85)
    job.hold_min = static_cast<uint64_t>(pattern_random(1, 2000));
  else if (hold_shape < 95)
    job.hold_min = 1ull << pattern_random(10, 40);
  else
    job.hold_min = ~0ull;
  const int wait_shape = pattern_random(0, 99);
  if (wait_shape < 15)
    job.recovery_wait = 0;
  else if (wait_shape < 35)
    job.recovery_wait = static_cast<uint64_t>(pattern_random(0, 16));
  else if (wait_shape < 70)
    job.recovery_wait = static_cast<uint64_t>(pattern_random(0, 3000));
  else if (wait_shape < 85)
    job.recovery_wait = ~0ull;
  else if (wait_shape < 95)
    job.recovery_wait = ~0ull - static_cast<uint64_t>(pattern_random(0, 1000));
  else
    job.recovery_wait = pattern_rng_();

  // A block whose base lies below an earlier record start does not continue the interval
  // before it, because its time stepped back, so its first record is not at the first sample.
  // Without this a join would end below its start, which consecutive OK blocks never give.
  uint64_t latest = 0;
  for (Block& block : job.blocks) {
    const bool behind = block.base < latest;
    latest = std::max(latest, block.base);
    for (Record& record : block.records) {
      if (record.kind != kRecordInterval) continue;
      record.recovery = pattern_chance(recovery_rate);
      if (record.end <= record.start) record.end = record.start + 1;
      if (behind) record.at_first = false;
      latest = std::max(latest, record.start);
    }
  }
}

void Bench::idle_inputs() {
  top_->job_start_i = 0;
  top_->abort_i = 0;
  top_->finish_i = 0;
  top_->cand_valid_i = 0;
  top_->lane_ready_i = 0;
  top_->integ_ready_i = 0;
  top_->pay_ready_i = 0;
  top_->win_ready_i = 0;
  top_->rec_push_valid_i = 0;
  top_->sum_push_valid_i = 0;
  top_->status_ready_i = 0;
  top_->res_ready_i = 0;
  top_->wr_ready_i = 0;
  top_->window_commit_done_i = 0;
  top_->window_overflow_i = 0;
  top_->window_room_i = 0;
}

// position 0 lies before the origin, b + 1 is bucket b, count + 1 lies past the last bucket
void Bench::bucket_reference(uint64_t base, uint16_t* position, wide* edge) const {
  const wide origin = job_->bucket_origin;
  const wide width = job_->bucket_width;
  const wide count = job_->bucket_count;
  if (count == 0) {
    *position = 1;
    *edge = kTimeTop;
    return;
  }
  if (base < origin) {
    *position = 0;
    *edge = origin;
    return;
  }
  const wide bucket = (static_cast<wide>(base) - origin) / width;
  if (bucket >= count) {
    *position = static_cast<uint16_t>(count + 1);
    *edge = kTimeTop;
    return;
  }
  *position = static_cast<uint16_t>(bucket + 1);
  *edge = std::min<wide>(origin + (bucket + 1) * width, kTimeTop);
}

void Bench::tally_bucket(uint16_t position, wide edge) {
  if (job_->bucket_count == 0) return;
  if (position == 0) ++tally_.before_origin;
  if (position == job_->bucket_count + 1) ++tally_.past_end;
  if (position != 0 && position <= job_->bucket_count && edge == kTimeTop) ++tally_.held_edges;
  if (last_position_ >= 0 && position < last_position_) {
    ++tally_.back_walks;
    tally_.back_steps += static_cast<uint64_t>(last_position_ - position);
  }
  last_position_ = position;
}

// the oldest block of the lane whose block end is not yet in its queue
Block* Bench::working_block(int lane) const {
  for (Block* block : lanes_[lane]) {
    if (!block->lane_taken) return nullptr;
    if (block->records_pushed <= block->records.size()) return block;
  }
  return nullptr;
}

bool Bench::lane_is_best(int lane, size_t snapshot) const {
  const Snapshot& view = history_[snapshot];
  if (view.outstanding[lane] >= kLaneCredits) return false;
  for (int other = 0; other < kLanes; ++other) {
    if (other == lane || view.outstanding[other] >= kLaneCredits) continue;
    const uint64_t mine = (view.bytes[lane] << 8) | view.level[lane];
    const uint64_t theirs = (view.bytes[other] << 8) | view.level[other];
    if (theirs < mine || (theirs == mine && other < lane)) return false;
  }
  return true;
}

// inputs for the coming clock edge, from the outputs of the last one
void Bench::drive() {
  Job& job = *job_;

  if (job.host_abort_cycle >= 0 && job_cycle_ == static_cast<uint64_t>(job.host_abort_cycle))
    abort_ = true;
  if (abort_delay_ > 0 && --abort_delay_ == 0) abort_ = true;
  top_->abort_i = abort_;

  const bool handing_over = abort_ && job.a_phase && handover_left_ > 0;
  if (!cand_offered_ && next_cand_ < job.blocks.size() && (!abort_ || handing_over) &&
      chance(job.cand_rate)) {
    cand_offered_ = true;
  }
  if (abort_ && !handing_over) cand_offered_ = false;
  top_->cand_valid_i = cand_offered_;
  if (cand_offered_) {
    const Block& block = job.blocks[next_cand_];
    top_->cand_index_i = block.index;
    top_->cand_status_i = abort_ ? kStatusAborted : block.final_status;
    top_->cand_first_window_i = block.first_window;
    top_->cand_window_count_i = block.window_count;
    top_->cand_base_time_i = block.base;
    top_->cand_payload_addr_i = block.addr;
    top_->cand_payload_length_i = block.length & 0x1ffff;
  }

  uint8_t lane_ready = 0;
  uint8_t integ_ready = 0;
  uint8_t pay_ready = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (chance(job.ready_rate)) lane_ready |= 1u << lane;
    if (chance(job.ready_rate)) integ_ready |= 1u << lane;
    if (chance(job.ready_rate)) pay_ready |= 1u << lane;
  }
  top_->lane_ready_i = lane_ready;
  top_->integ_ready_i = integ_ready;
  top_->pay_ready_i = pay_ready;
  uint8_t win_ready = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (join_chance(job.win_rate)) win_ready |= 1u << lane;
  }
  top_->win_ready_i = win_ready;

  // stand-in lanes, each works through its own blocks in order and offers only into room
  rec_offer_ = nullptr;
  sum_offer_ = nullptr;
  if (!abort_ && !fill_held_) {
    std::vector<Block*> record_work;
    std::vector<Block*> summary_work;
    for (int lane = 0; lane < kLanes; ++lane) {
      Block* block = working_block(lane);
      if (block != nullptr && ((top_->rec_push_ready_o >> lane) & 1u)) record_work.push_back(block);
      // a summary follows the block's last partial, before or after its block end
      for (Block* waiting : lanes_[lane]) {
        if (!waiting->lane_taken) break;
        if (waiting->summary_pushed) continue;
        if (waiting->records_pushed >= waiting->partials_end &&
            ((top_->sum_push_ready_o >> lane) & 1u)) {
          summary_work.push_back(waiting);
        }
        break;
      }
    }
    auto pick = [this](std::vector<Block*>& work) {
      return work[random(0, static_cast<int>(work.size()) - 1)];
    };
    if (!record_work.empty() && chance(job.push_rate)) {
      rec_offer_ = pick(record_work);
    }
    if (!summary_work.empty() && chance(job.push_rate)) {
      sum_offer_ = pick(summary_work);
    }
  }

  top_->rec_push_valid_i = rec_offer_ != nullptr;
  if (rec_offer_ != nullptr) {
    Record record;
    if (rec_offer_->records_pushed == rec_offer_->records.size()) {
      record.kind = kRecordBlockEnd;
    } else {
      record = rec_offer_->records[rec_offer_->records_pushed];
    }
    top_->rec_push_lane_i = rec_offer_->lane;
    top_->rec_kind_i = record.kind;
    top_->rec_start_i = record.start;
    top_->rec_end_i = record.end;
    top_->rec_count_i = record.count;
    top_->rec_at_first_i = record.at_first;
    top_->rec_at_last_i = record.at_last;
    top_->rec_recovery_i = record.recovery;
    top_->rec_bucket_i = record.bucket;
  }
  top_->sum_push_valid_i = sum_offer_ != nullptr;
  if (sum_offer_ != nullptr) {
    const Summary& summary = sum_offer_->summary;
    top_->sum_push_lane_i = sum_offer_->lane;
    top_->sum_status_i = summary.status;
    top_->sum_offset_i = summary.offset;
    top_->sum_count_i = summary.count;
    top_->sum_time_in_range_i = summary.time_in_range;
    top_->sum_min_i = summary.min_value;
    top_->sum_max_i = summary.max_value;
    top_->sum_first_time_i = summary.first_time;
    top_->sum_first_value_i = summary.first_value;
    top_->sum_last_time_i = summary.last_time;
    top_->sum_last_value_i = summary.last_value;
    top_->sum_sum_i = summary.sum;
    top_->sum_overflow_i = summary.sum_overflow;
  }

  top_->status_ready_i = chance(job.status_rate);
  top_->res_ready_i = chance(job.res_rate);
  top_->wr_ready_i = chance(70);

  // The window writer answers every commit of the B phase in order and reports room up to a
  // chosen commit. Other jobs get stray answers and room, which the reorder unit must ignore
  // because the writer takes no part in them.
  top_->window_commit_done_i = 0;
  top_->window_overflow_i = 0;
  top_->window_room_i = job.phase_b ? commits_answered_ < job.room_until : join_chance(50);
  if (!answers_.empty() && answers_.front().due <= cycle_) {
    top_->window_commit_done_i = 1;
    top_->window_overflow_i = answers_.front().overflow;
    answers_.pop_front();
  } else if (!job.phase_b && join_chance(3)) {
    top_->window_commit_done_i = 1;
    top_->window_overflow_i = join_chance(50);
    ++tally_.stray_answers;
  }
}

// handshakes of the current cycle, before the clock edge
void Bench::observe() {
  Job& job = *job_;
  check(!(abort_ && top_->cand_ready_o) || job.a_phase, "candidate accepted under abort");
  if (top_->cand_valid_i && top_->cand_ready_o) {
    Block& block = job.blocks[next_cand_];
    if (abort_) {
      block.final_status = kStatusAborted;
      --handover_left_;
      ++tally_.handovers;
    }
    block.position = static_cast<int>(taken_.size());
    taken_.push_back(&block);
    ++next_cand_;
    cand_offered_ = false;
    last_progress_ = cycle_;
  }

  // a new offer shows on all three ports at once
  const uint8_t offered =
      top_->lane_valid_o | top_->integ_valid_o | top_->pay_valid_o | top_->win_valid_o;
  if (!abort_ && offered != 0 && offer_ == nullptr) {
    int lane = -1;
    for (int candidate = 0; candidate < kLanes; ++candidate) {
      if ((top_->lane_valid_o >> candidate) & 1u) lane = candidate;
    }
    check(lane >= 0 && top_->lane_valid_o == (1u << lane) &&
              top_->integ_valid_o == top_->lane_valid_o && top_->pay_valid_o == top_->lane_valid_o,
          "offer not on one lane of all three ports", offered);
    Block* block = nullptr;
    for (Block* candidate : taken_) {
      if (candidate->final_status == kStatusNone && candidate->lane < 0) {
        block = candidate;
        break;
      }
    }
    check(block != nullptr && lane >= 0, "offer without a waiting candidate", top_->offer_index_o);
    if (block != nullptr && lane >= 0) {
      offer_ = block;
      block->lane = lane;
      check(top_->offer_index_o == block->index, "offered index", top_->offer_index_o);
      check(top_->offer_seq_o == static_cast<uint32_t>(block->position % kSeqModulo),
            "offered sequence number", top_->offer_seq_o);
      check(top_->offer_base_time_o == block->base, "offered base time", top_->offer_base_time_o);
      uint16_t position = 0;
      wide edge = 0;
      bucket_reference(block->base, &position, &edge);
      const wide got_edge = (static_cast<wide>(top_->offer_bucket_edge_o[2] & 1u) << 64) |
                            (static_cast<wide>(top_->offer_bucket_edge_o[1]) << 32) |
                            top_->offer_bucket_edge_o[0];
      check(top_->offer_bucket_pos_o == position, "bucket position", top_->offer_bucket_pos_o);
      check(got_edge == edge, "bucket edge", static_cast<uint64_t>(got_edge));
      check((top_->offer_bucket_edge_o[2] >> 1) == 0, "bucket edge above 65 bits");
      tally_bucket(position, edge);
      check(top_->pay_addr_o == block->addr, "payload address", top_->pay_addr_o);
      check(top_->pay_length_o == (block->length & 0x1ffff), "payload length", top_->pay_length_o);
      if (job.a_phase && block->window_count != 0) {
        check(top_->win_valid_o == top_->lane_valid_o, "window command beside the payload",
              top_->win_valid_o);
        check(top_->win_addr_o == job.join_base + 16ull * block->first_window, "window address",
              top_->win_addr_o);
        check(top_->win_count_o == block->window_count, "window count", top_->win_count_o);
      } else {
        check(top_->win_valid_o == 0, "window command without windows or outside the A phase",
              top_->win_valid_o);
      }
      check(lane_outstanding_[lane] < kLaneCredits, "lane chosen without credit", lane);
      // the choice was registered two cycles before the offer shows
      check(history_.size() >= 2 && lane_is_best(lane, history_.size() - 2), "lane choice", lane);
      lane_outstanding_[lane] += 1;
      lane_bytes_[lane] += block->length;
      lanes_[lane].push_back(block);
    }
  }
  // what the dispatcher holds in this cycle: offers launched and credits returned before it
  Snapshot view;
  for (int lane = 0; lane < kLanes; ++lane) {
    view.outstanding[lane] = lane_outstanding_[lane];
    view.bytes[lane] = lane_bytes_[lane];
    view.level[lane] = static_cast<uint8_t>(top_->queue_level_o >> (8 * lane));
  }
  history_.push_back(view);

  // every lane holding all its credits, so no offer may start
  bool all_full = true;
  for (int lane = 0; lane < kLanes; ++lane) {
    check(lane_outstanding_[lane] <= kLaneCredits, "lane holds more blocks than credits", lane);
    all_full = all_full && lane_outstanding_[lane] == kLaneCredits;
  }
  if (all_full) {
    ++tally_.all_full_cycles;
    if (offer_ == nullptr) {
      check((top_->lane_valid_o | top_->integ_valid_o | top_->pay_valid_o | top_->win_valid_o) == 0,
            "offer while every lane holds all its credits");
    }
  }
  full_run_ = all_full ? full_run_ + 1 : 0;
  if (fill_held_ && full_run_ >= kFillHold) {
    fill_held_ = false;
    last_progress_ = cycle_;
  }

  // the dispatcher applies a credit one cycle after it arrives
  for (const auto& returned : returned_) {
    lane_outstanding_[returned.first] -= 1;
    lane_bytes_[returned.first] -= returned.second;
  }
  returned_.clear();

  if (!abort_) {
    const bool due = offer_ != nullptr && job.a_phase && offer_->window_count != 0 && !offer_->win_taken;
    const uint8_t allowed = due ? static_cast<uint8_t>(1u << offer_->lane) : 0;
    check((top_->win_valid_o & ~allowed) == 0, "window command with no block owing one",
          top_->win_valid_o);
  }
  if (offer_ != nullptr && !abort_) {
    const uint8_t bit = static_cast<uint8_t>(1u << offer_->lane);
    const bool win_due = job.a_phase && offer_->window_count != 0;
    if ((top_->lane_valid_o & bit) && (top_->lane_ready_i & bit)) offer_->lane_taken = true;
    if ((top_->integ_valid_o & bit) && (top_->integ_ready_i & bit)) offer_->integ_taken = true;
    if ((top_->pay_valid_o & bit) && (top_->pay_ready_i & bit)) offer_->pay_taken = true;
    if ((top_->win_valid_o & bit) && (top_->win_ready_i & bit)) {
      offer_->win_taken = true;
      ++offer_->win_commands;
      ++tally_.window_commands;
    }
    if (offer_->lane_taken && offer_->integ_taken && offer_->pay_taken &&
        (offer_->win_taken || !win_due)) {
      offer_ = nullptr;
      last_progress_ = cycle_;
    }
  }

  // stand-in lane pushes
  if (rec_offer_ != nullptr && ((top_->rec_push_ready_o >> rec_offer_->lane) & 1u)) {
    ++rec_offer_->records_pushed;
    rec_offer_ = nullptr;
    last_progress_ = cycle_;
  }
  if (sum_offer_ != nullptr && ((top_->sum_push_ready_o >> sum_offer_->lane) & 1u)) {
    sum_offer_->summary_pushed = true;
    sum_offer_ = nullptr;
    last_progress_ = cycle_;
  }

  // commit stream
  if (top_->commit_fire_o) {
    last_progress_ = cycle_;
    while (commit_cursor_ < taken_.size() && taken_[commit_cursor_]->final_status != kStatusNone)
      ++commit_cursor_;
    Block* block = commit_cursor_ < taken_.size() ? taken_[commit_cursor_] : nullptr;
    check(block != nullptr, "commit with no block dispatched", top_->commit_index_o);
    if (block != nullptr) {
      check(top_->commit_index_o == block->index, "commit index out of sequence",
            top_->commit_index_o);
      switch (top_->commit_kind_o) {
        case kCommitStart:
          check(!block->started, "second start for a block", block->index);
          block->started = true;
          break;
        case kCommitRecord: {
          ++tally_.records;
          check(block->started && block->lane_taken, "record before start", block->index);
          const size_t at = block->records_committed;
          check(at < block->records.size(), "more records than the block has", block->index);
          if (at < block->records.size()) {
            const Record& record = block->records[at];
            check(top_->commit_rec_kind_o == record.kind &&
                      top_->commit_rec_start_o == record.start &&
                      top_->commit_rec_end_o == record.end &&
                      top_->commit_rec_count_o == record.count &&
                      top_->commit_rec_at_first_o == record.at_first &&
                      top_->commit_rec_at_last_o == record.at_last &&
                      top_->commit_rec_bucket_o == record.bucket,
                  "committed record differs", at);
          }
          ++block->records_committed;
          break;
        }
        case kCommitEnd:
          check(block->started, "end before start", block->index);
          if (top_->commit_sum_status_o == kStatusAborted) {
            check(abort_, "aborted end without abort", block->index);
            ++tally_.aborted_ends;
            block->end = EndSeen::kAborted;
          } else {
            check(block->records_committed == block->records.size(), "end before every record",
                  block->index);
            check(top_->commit_sum_status_o == block->summary.status &&
                      top_->commit_sum_count_o == block->summary.count,
                  "committed summary differs", block->index);
            block->end = EndSeen::kReal;
          }
          ++commit_cursor_;
          break;
        default:
          check(false, "unknown commit kind", top_->commit_kind_o);
      }
    }
  }

  // status events, in candidate order
  if (top_->status_valid_o && top_->status_ready_i) {
    last_progress_ = cycle_;
    Block* block = status_cursor_ < taken_.size() ? taken_[status_cursor_] : nullptr;
    check(block != nullptr, "status with no block dispatched", top_->status_index_o);
    if (block != nullptr) {
      check(top_->status_index_o == block->index, "status out of order", top_->status_index_o);
      ++block->statuses;
      block->status_code = top_->status_code_o;
      block->status_offset = top_->status_offset_o;
      ++status_cursor_;
    }
  }

  // credits come back in commit order per lane
  if (top_->credit_valid_o) {
    const int lane = top_->credit_lane_o;
    check(!lanes_[lane].empty(), "credit for an idle lane", lane);
    if (!lanes_[lane].empty()) {
      Block* block = lanes_[lane].front();
      check(block->started, "credit before the block started", block->index);
      check(block->records_pushed > block->records.size() && block->summary_pushed,
            "credit before the lane finished", block->index);
      block->credited = true;
      returned_.push_back({lane, block->length});
      lanes_[lane].pop_front();
    }
  }

  if (top_->policy_abort_o) {
    ++policy_pulses_;
    check(job.abort_on_error, "policy abort under the skip policy");
    if (abort_delay_ < 0 && !abort_) abort_delay_ = random(1, 3);
  }

  // result ring as the write DMA keeps it
  const bool taken = top_->res_valid_o && top_->res_ready_i;
  check(!(taken && (top_->res_commit_o || top_->res_rewind_o)),
        "record taken with a commit or rewind pulse");
  check(!(top_->res_commit_o && top_->res_rewind_o), "commit and rewind together");
  if (taken) {
    check(top_->res_job_id_o == job.job_id, "result job ID", top_->res_job_id_o);
    speculative_.push_back(Interval{top_->res_start_o, top_->res_end_o, top_->res_first_block_o,
                                    top_->res_last_block_o, top_->res_count_o, false, false,
                                    top_->res_flags_o});
    last_progress_ = cycle_;
  }
  if (top_->res_commit_o) {
    committed_.insert(committed_.end(), speculative_.begin(), speculative_.end());
    speculative_.clear();
    if (job.phase_b) {
      // A commit that the reorder unit may have passed on room is answered in the next cycle,
      // as the writer does, because the merge takes the next block's start in that cycle.
      const int delay = commits_answered_ < job.room_until ? 1 : join_random(1, job.answer_delay);
      uint64_t due = cycle_ + static_cast<uint64_t>(delay);
      if (!answers_.empty()) due = std::max(due, answers_.back().due + 1);
      const bool overflow = job.overflow_commit >= 0 && commits_answered_ >= job.overflow_commit;
      answers_.push_back(Answer{due, overflow});
      ++commits_answered_;
    }
  }

  // In the B phase no block may start and no later block may get its status between a
  // CommitEnd and the writer's answer to its commit, and a final overflow holds the stream
  // until the abort.
  if (job.phase_b && !abort_) {
    if (window_pending_ == nullptr && top_->commit_valid_o && top_->commit_kind_o == kCommitEnd) {
      for (size_t at = 0; at < taken_.size(); ++at) {
        if (taken_[at]->index == top_->commit_index_o && taken_[at]->final_status == kStatusNone) {
          window_pending_ = taken_[at];
          pending_commit_ = commits_answered_;
          ++tally_.window_waits;
          break;
        }
      }
    }
    // with room the reorder unit may go on before the answer
    const bool room_seen = window_pending_ != nullptr && pending_commit_ < job.room_until;
    if (room_seen && overflow_block_ == nullptr &&
        ((top_->commit_fire_o && top_->commit_kind_o == kCommitStart) ||
         (top_->status_valid_o && top_->status_index_o > window_pending_->index))) {
      ++tally_.room_passes;
    }
    if ((window_pending_ != nullptr && !room_seen) || overflow_block_ != nullptr) {
      const Block* holder = overflow_block_ != nullptr ? overflow_block_ : window_pending_;
      ++tally_.window_wait_cycles;
      check(!(top_->commit_fire_o && top_->commit_kind_o == kCommitStart),
            "block started before the window commit", top_->commit_index_o);
      // block indices rise with the candidate order
      check(!top_->status_valid_o || top_->status_index_o <= holder->index,
            "status of a later block before the window commit", top_->status_index_o);
      check(!top_->reorder_idle_o, "reorder idle while it waits for the window writer",
            holder->index);
    }
  }
  if (top_->window_commit_done_i && window_pending_ != nullptr) {
    if (top_->window_overflow_i && overflow_block_ == nullptr) {
      overflow_block_ = window_pending_;
      ++tally_.overflow_stops;
      if (abort_delay_ < 0 && !abort_) abort_delay_ = join_random(1, 3);
    }
    window_pending_ = nullptr;
  }
  if (top_->res_rewind_o) {
    speculative_.clear();
    ++tally_.rewinds;
  }
  if (top_->rec_push_ready_o != 0xff) ++tally_.full_queue_cycles;
  check(top_->queue_stall_o == static_cast<uint8_t>(~top_->rec_push_ready_o),
        "stall is a full record queue", top_->queue_stall_o);
  // taken but without a status: the order queue plus the held candidate and the status register,
  // and in a join the dispatcher's candidate queue of 8
  const uint64_t in_flight = taken_.size() - status_cursor_;
  check(in_flight <= ((job.a_phase || job.phase_b) ? 74u : 66u), "blocks in flight", in_flight);
  if (in_flight >= 64) ++tally_.full_order_cycles;

  if (top_->wr_valid_o && top_->wr_ready_i) {
    std::vector<uint32_t> words(8);
    for (int word = 0; word < 8; ++word) words[word] = top_->wr_data_o[word];
    check(top_->wr_strb_o == 0xffffffffu, "aggregate strobes", top_->wr_strb_o);
    beats_.emplace_back(top_->wr_addr_o, words);
    last_progress_ = cycle_;
  }
}

void Bench::tick() {
  top_->clk_i = 0;
  top_->eval();
  if (job_ != nullptr) observe();
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
  ++job_cycle_;
}

void Bench::run_job(Job& job) {
  ++job_number_;
  job_ = nullptr;
  idle_inputs();
  top_->job_id_i = job.job_id;
  top_->abort_on_error_i = job.abort_on_error;
  top_->value_int_i = job.value_int;
  top_->bucket_count_i = job.bucket_count;
  top_->bucket_origin_i = job.bucket_origin;
  top_->bucket_width_i = job.bucket_width;
  top_->aggregate_addr_i = job.aggregate_addr;
  top_->join_job_i = job.a_phase || job.phase_b;
  top_->join_phase_b_i = job.phase_b;
  top_->join_base_i = job.join_base;
  top_->pattern_job_i = job.pattern;
  top_->hold_min_i = job.hold_min;
  top_->recovery_wait_i = job.recovery_wait;
  top_->job_start_i = 1;
  tick();
  top_->job_start_i = 0;

  job_ = &job;
  job_cycle_ = 0;
  last_progress_ = cycle_;
  next_cand_ = 0;
  cand_offered_ = false;
  handover_left_ = job.a_phase ? job.handover : 0;
  abort_ = false;
  abort_delay_ = -1;
  taken_.clear();
  commit_cursor_ = 0;
  status_cursor_ = 0;
  offer_ = nullptr;
  for (int lane = 0; lane < kLanes; ++lane) {
    lanes_[lane].clear();
    lane_outstanding_[lane] = 0;
    lane_bytes_[lane] = 0;
  }
  history_.clear();
  returned_.clear();
  policy_pulses_ = 0;
  speculative_.clear();
  committed_.clear();
  beats_.clear();
  finishing_ = false;
  last_position_ = -1;
  rec_offer_ = nullptr;
  sum_offer_ = nullptr;
  fill_held_ = job.fill;
  full_run_ = 0;
  answers_.clear();
  commits_answered_ = 0;
  window_pending_ = nullptr;
  overflow_block_ = nullptr;

  // query phase
  while (true) {
    drive();
    const bool fed = (next_cand_ == job.blocks.size()) || (abort_ && handover_left_ <= 0);
    if (fed && !cand_offered_ && top_->dispatch_idle_o && top_->reorder_idle_o &&
        status_cursor_ == taken_.size() && !top_->status_valid_o && abort_delay_ <= 0) {
      break;
    }
    tick();
    if (cycle_ - last_progress_ > kWatchdogCycles) {
      check(false, fill_held_ ? "lanes never all held their credits" : "no progress in the query phase",
            status_cursor_);
      return;
    }
    if (job.reset_cycle >= 0 && job_cycle_ == static_cast<uint64_t>(job.reset_cycle)) {
      reset_in_job();
      return;
    }
  }

  // finish
  idle_inputs();
  top_->abort_i = abort_;
  top_->finish_i = 1;
  top_->res_ready_i = 1;
  tick();
  top_->finish_i = 0;
  last_progress_ = cycle_;
  while (!(top_->merge_done_o && top_->agg_done_o)) {
    top_->res_ready_i = chance(job.res_rate);
    top_->wr_ready_i = chance(70);
    tick();
    if (cycle_ - last_progress_ > kWatchdogCycles) {
      check(false, "no progress after finish");
      return;
    }
  }
  top_->res_ready_i = 0;
  top_->wr_ready_i = 0;
  for (int i = 0; i < 4; ++i) tick();
  verify_job();
  job_ = nullptr;
}

// a reset abandons the job, every output goes quiet and both units come back idle
void Bench::reset_in_job() {
  job_ = nullptr;
  ++tally_.resets;
  top_->rst_ni = 0;
  idle_inputs();
  for (int i = 0; i < 3; ++i) {
    top_->clk_i = 0;
    top_->eval();
    check(top_->lane_valid_o == 0 && top_->integ_valid_o == 0 && top_->pay_valid_o == 0,
          "offer during reset");
    check(!top_->commit_fire_o && !top_->status_valid_o && !top_->credit_valid_o &&
              !top_->policy_abort_o,
          "reorder output during reset");
    check(!top_->res_valid_o && !top_->res_commit_o && !top_->res_rewind_o && !top_->wr_valid_o,
          "merge or aggregator output during reset");
    tick();
  }
  top_->rst_ni = 1;
  tick();
  check(top_->dispatch_idle_o && top_->reorder_idle_o && !top_->merge_done_o && !top_->agg_done_o,
        "units not idle after reset");
}

// episodes from the class intervals of the kept blocks, by the rules of the specification
std::vector<Interval> Bench::episodes(const std::vector<Interval>& intervals) {
  std::vector<Interval> found;
  bool waiting = false;
  Interval hold{};
  for (const Interval& interval : intervals) {
    if (!interval.recovery) {
      const wide length = static_cast<wide>(interval.end) - interval.start;
      waiting = interval.end > interval.start && length >= job_->hold_min;
      hold = interval;
      continue;
    }
    if (!waiting) continue;
    waiting = false;
    const wide deadline =
        std::min<wide>(static_cast<wide>(hold.end) + job_->recovery_wait, kTimeTop - 1);
    if (interval.start > deadline) {
      ++tally_.late_recoveries;
      continue;
    }
    const bool joined = hold.first_block != hold.last_block;
    found.push_back(Interval{hold.start, hold.end, static_cast<uint32_t>(interval.start),
                             static_cast<uint32_t>(interval.start >> 32), hold.count, false,
                             false, static_cast<uint16_t>(kFlagEpisode | (joined ? kFlagJoined : 0))});
    if (joined) ++tally_.joined_episodes;
    if (interval.start < hold.end) ++tally_.early_recoveries;
  }
  tally_.episodes += found.size();
  return found;
}

void Bench::verify_job() {
  Job& job = *job_;

  ++tally_.jobs;
  tally_.blocks += taken_.size();
  if (job.a_phase) ++tally_.a_jobs;
  if (job.phase_b) ++tally_.b_jobs;
  if (job.pattern) ++tally_.pattern_jobs;
  for (Block* block : taken_) {
    const bool owed = job.a_phase && block->window_count != 0 && block->lane >= 0 &&
                      block->final_status == kStatusNone;
    check(block->win_commands <= 1, "one window command per block", block->index);
    check(block->win_commands == (owed ? 1 : 0) || (abort_ && block->win_commands == 0),
          "window command for every A-phase block with windows", block->index);
  }
  if (policy_pulses_ > 0)
    ++tally_.policy_aborts;
  else if (abort_)
    ++tally_.host_aborts;
  for (Block* block : taken_) {
    if (block->status_code >= kFlagThreshold) ++tally_.flagged;
  }

  // one status per dispatched block, real until the abort and aborted after it
  bool aborted_seen = false;
  bool flagged_seen = false;
  for (Block* block : taken_) {
    check(block->statuses == 1, "status count per block", block->index);
    uint8_t expected = block->final_status;
    uint32_t offset = 0;
    if (block->final_status == kStatusNone) {
      if (block->end == EndSeen::kReal) {
        expected = block->summary.status;
        offset = block->summary.offset;
      } else {
        expected = kStatusAborted;
      }
    }
    if (block->status_code == kStatusAborted) {
      check(abort_ && block->end != EndSeen::kReal, "aborted status without abort or after commit",
            block->index);
      aborted_seen = true;
    } else {
      check(block->status_code == expected && block->status_offset == offset, "status code",
            block->index);
      check(!aborted_seen, "real status after an aborted one", block->index);
    }
    check(!(job.abort_on_error && flagged_seen && block->status_code != kStatusAborted),
          "block after a flagged one under the abort policy", block->index);
    if (block->status_code >= kFlagThreshold) flagged_seen = true;
    if (block->end == EndSeen::kNone && block->final_status == kStatusNone) {
      check(abort_ && !block->started, "lane block neither committed nor aborted", block->index);
    }
  }
  if (job.abort_on_error && !job.blocks.empty()) {
    bool flagged_before_abort = false;
    for (Block* block : taken_) {
      if (block->status_code == kStatusAborted) break;
      if (block->status_code >= kFlagThreshold) flagged_before_abort = true;
    }
    check(policy_pulses_ == (flagged_before_abort ? 1 : 0), "policy abort pulses", policy_pulses_);
  }
  // every block after the one whose commit made the overflow final is aborted
  if (overflow_block_ != nullptr) {
    check(overflow_block_->end == EndSeen::kReal, "overflow on a block that did not commit",
          overflow_block_->index);
    const size_t at = static_cast<size_t>(overflow_block_->position);
    if (at + 1 < taken_.size() && taken_[at + 1]->final_status != kStatusNone &&
        taken_[at + 1]->final_status != kStatusAborted) {
      ++tally_.overflow_final_next;
    }
    for (size_t later = at + 1; later < taken_.size(); ++later) {
      check(taken_[later]->status_code == kStatusAborted, "block after a final overflow not aborted",
            taken_[later]->index);
      ++tally_.overflow_aborted;
    }
  }
  if (!abort_) check(taken_.size() == job.blocks.size(), "every candidate taken", taken_.size());
  for (int lane = 0; lane < kLanes; ++lane) {
    check(abort_ || lanes_[lane].empty(), "credits still owed at the end", lane);
  }

  // intervals joined over the blocks that ended OK
  std::vector<Interval> expected;
  for (Block* block : taken_) {
    if (block->status_code != kStatusOk) continue;
    bool first_interval = true;
    for (const Record& record : block->records) {
      if (record.kind != kRecordInterval) continue;
      const bool joinable = first_interval;
      first_interval = false;
      if (joinable && !expected.empty()) {
        Interval& last = expected.back();
        if (last.last_block + 1 == block->index && last.at_last && record.at_first &&
            last.end >= record.start) {
          if (last.recovery == record.recovery) {
            last.end = record.end;
            last.last_block = block->index;
            last.count += record.count;
            last.at_last = record.at_last;
            ++tally_.joins;
            if (job.pattern) ++(record.recovery ? tally_.recovery_joins : tally_.hold_joins);
            continue;
          }
          ++tally_.class_closes;
        }
      }
      expected.push_back(Interval{record.start, record.end, block->index, block->index,
                                  record.count, record.at_last, record.recovery});
    }
  }
  if (job.pattern) expected = episodes(expected);
  check(speculative_.empty(), "records left uncommitted after finish", speculative_.size());
  check(committed_.size() == expected.size(), "interval count", committed_.size());
  for (size_t i = 0; i < std::min(expected.size(), committed_.size()); ++i) {
    const Interval& want = expected[i];
    const Interval& got = committed_[i];
    check(got.start == want.start && got.end == want.end && got.first_block == want.first_block &&
              got.last_block == want.last_block && got.count == want.count &&
              got.flags == want.flags,
          "interval differs", i);
  }

  // aggregate area over the blocks that ended OK
  uint64_t count = 0;
  uint64_t time_in_range = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
  uint64_t first_time = 0;
  uint32_t first_value = 0;
  uint64_t last_time = 0;
  uint32_t last_value = 0;
  __int128 sum = 0;
  bool overflow = false;
  bool any = false;
  for (Block* block : taken_) {
    if (block->status_code != kStatusOk || block->summary.count == 0) continue;
    const Summary& summary = block->summary;
    count += summary.count;
    time_in_range += summary.time_in_range;
    if (!any || value_key(job.value_int, summary.min_value) < value_key(job.value_int, min_value)) {
      min_value = summary.min_value;
    }
    if (!any || value_key(job.value_int, summary.max_value) > value_key(job.value_int, max_value)) {
      max_value = summary.max_value;
    }
    if (!any) {
      first_time = summary.first_time;
      first_value = summary.first_value;
    }
    last_time = summary.last_time;
    last_value = summary.last_value;
    if (job.value_int) {
      sum += static_cast<int64_t>(summary.sum);
      overflow = overflow || summary.sum_overflow;
    }
    any = true;
  }
  overflow =
      overflow || sum > static_cast<__int128>(INT64_MAX) || sum < static_cast<__int128>(INT64_MIN);

  std::vector<uint8_t> area(64, 0);
  auto put = [&area](size_t offset, uint64_t value, int bytes) {
    for (int b = 0; b < bytes; ++b) area[offset + b] = static_cast<uint8_t>(value >> (8 * b));
  };
  put(0x00, count, 8);
  put(0x08, time_in_range, 8);
  put(0x10, min_value, 4);
  put(0x14, max_value, 4);
  put(0x18, first_time, 8);
  put(0x20, first_value, 4);
  put(0x24, last_value, 4);
  put(0x28, last_time, 8);
  put(0x30, static_cast<uint64_t>(sum), 8);
  put(0x38, (overflow ? 1u : 0u) | (any ? 2u : 0u), 4);

  // bucket table over the partials of the blocks that ended OK, in block order
  std::vector<BucketEntry> table(job.bucket_count);
  for (Block* block : taken_) {
    if (block->status_code != kStatusOk) continue;
    for (const Record& record : block->records) {
      if (record.kind != kRecordBucket) continue;
      ++tally_.partials;
      BucketEntry& entry = table[record.bucket];
      const uint32_t min_value = static_cast<uint32_t>(record.end);
      const uint32_t max_value = static_cast<uint32_t>(record.end >> 32);
      if (!entry.written ||
          value_key(job.value_int, min_value) < value_key(job.value_int, entry.min_value)) {
        entry.min_value = min_value;
      }
      if (!entry.written ||
          value_key(job.value_int, max_value) > value_key(job.value_int, entry.max_value)) {
        entry.max_value = max_value;
      }
      entry.count += record.count;
      entry.time_in_range += record.start;
      entry.written = true;
    }
  }
  std::vector<uint8_t> buckets(kBeatBytes * job.bucket_count, 0);
  for (size_t bucket = 0; bucket < table.size(); ++bucket) {
    const BucketEntry& entry = table[bucket];
    if (!entry.written) continue;
    ++tally_.written_buckets;
    for (int b = 0; b < 8; ++b) {
      buckets[kBeatBytes * bucket + b] = static_cast<uint8_t>(entry.count >> (8 * b));
      buckets[kBeatBytes * bucket + 8 + b] = static_cast<uint8_t>(entry.time_in_range >> (8 * b));
    }
    for (int b = 0; b < 4; ++b) {
      buckets[kBeatBytes * bucket + 16 + b] = static_cast<uint8_t>(entry.min_value >> (8 * b));
      buckets[kBeatBytes * bucket + 20 + b] = static_cast<uint8_t>(entry.max_value >> (8 * b));
    }
  }
  tally_.bucket_beats += job.bucket_count;
  if (job.bucket_count == 1)
    ++tally_.bucket_jobs[0];
  else if (job.bucket_count == 1024)
    ++tally_.bucket_jobs[1];
  else if (job.bucket_count != 0)
    ++tally_.bucket_jobs[2];
  if (job.bucket_count != 0 && job.bucket_width == 1) ++tally_.fine_width_jobs;

  // the aggregator answers the B phase's finish without writing
  if (job.phase_b) {
    check(beats_.empty(), "aggregate beats in the B phase", beats_.size());
    return;
  }
  check(beats_.size() == kAreaBeats + job.bucket_count, "aggregate beat count", beats_.size());
  for (size_t beat = 0; beat < beats_.size(); ++beat) {
    check(beats_[beat].first == job.aggregate_addr + kBeatBytes * beat, "aggregate address",
          beats_[beat].first);
    const uint8_t* want_bytes = beat < kAreaBeats
                                    ? &area[kBeatBytes * beat]
                                    : &buckets[kBeatBytes * (beat - kAreaBeats)];
    bool same = true;
    for (int word = 0; word < 8; ++word) {
      uint32_t want = 0;
      for (int b = 0; b < 4; ++b) {
        want |= static_cast<uint32_t>(want_bytes[word * 4 + b]) << (8 * b);
      }
      same = same && beats_[beat].second[word] == want;
    }
    check(same, beat < kAreaBeats ? "aggregate data" : "bucket data", beat);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 60;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }

  Bench bench(context.get(), seed);
  bench.reset();
  for (int number = 0; number < jobs; ++number) {
    Job job = (number % 15 == 1)   ? bench.make_fill_job(number)
              : (number % 15 == 8 || number % 15 == 14) ? bench.make_b_job(number)
                                   : bench.make_job(number);
    bench.run_job(job);
  }

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  const auto& tally = bench.tally();
  std::printf(
      "jobs %llu, blocks %llu, records %llu, flagged %llu, joins %llu, rewinds %llu\n",
      static_cast<unsigned long long>(tally.jobs), static_cast<unsigned long long>(tally.blocks),
      static_cast<unsigned long long>(tally.records),
      static_cast<unsigned long long>(tally.flagged), static_cast<unsigned long long>(tally.joins),
      static_cast<unsigned long long>(tally.rewinds));
  std::printf(
      "host aborts %llu, policy aborts %llu, aborted ends %llu, full queue cycles %llu, full order "
      "cycles %llu\n",
      static_cast<unsigned long long>(tally.host_aborts),
      static_cast<unsigned long long>(tally.policy_aborts),
      static_cast<unsigned long long>(tally.aborted_ends),
      static_cast<unsigned long long>(tally.full_queue_cycles),
      static_cast<unsigned long long>(tally.full_order_cycles));
  std::printf("resets in a job %llu\n", static_cast<unsigned long long>(tally.resets));
  std::printf(
      "bucket jobs: count 1 %llu, count 1024 %llu, other %llu, width 1 %llu; offers before the "
      "origin %llu, past the end %llu, edge held at 2^64 %llu, backward walks %llu (%llu "
      "positions)\n",
      static_cast<unsigned long long>(tally.bucket_jobs[0]),
      static_cast<unsigned long long>(tally.bucket_jobs[1]),
      static_cast<unsigned long long>(tally.bucket_jobs[2]),
      static_cast<unsigned long long>(tally.fine_width_jobs),
      static_cast<unsigned long long>(tally.before_origin),
      static_cast<unsigned long long>(tally.past_end),
      static_cast<unsigned long long>(tally.held_edges),
      static_cast<unsigned long long>(tally.back_walks),
      static_cast<unsigned long long>(tally.back_steps));
  std::printf("committed partials %llu, bucket beats %llu, written buckets %llu\n",
              static_cast<unsigned long long>(tally.partials),
              static_cast<unsigned long long>(tally.bucket_beats),
              static_cast<unsigned long long>(tally.written_buckets));
  std::printf("A phases %llu, B phases %llu, window commands %llu, candidates handed over under abort %llu\n",
              static_cast<unsigned long long>(tally.a_jobs), static_cast<unsigned long long>(tally.b_jobs),
              static_cast<unsigned long long>(tally.window_commands),
              static_cast<unsigned long long>(tally.handovers));
  std::printf(
      "B-phase window commit waits %llu (%llu cycles), overflow stops %llu, blocks aborted after "
      "them %llu, final-status blocks next to them %llu, stray answers ignored %llu, entries passed on "
      "room %llu\n",
      static_cast<unsigned long long>(tally.window_waits),
      static_cast<unsigned long long>(tally.window_wait_cycles),
      static_cast<unsigned long long>(tally.overflow_stops),
      static_cast<unsigned long long>(tally.overflow_aborted),
      static_cast<unsigned long long>(tally.overflow_final_next),
      static_cast<unsigned long long>(tally.stray_answers),
      static_cast<unsigned long long>(tally.room_passes));
  std::printf(
      "pattern jobs %llu, hold joins %llu, recovery joins %llu, joins refused by class %llu, "
      "episodes %llu (%llu joined, %llu with the recovery before the hold's end), recoveries "
      "past the deadline %llu\n",
      static_cast<unsigned long long>(tally.pattern_jobs),
      static_cast<unsigned long long>(tally.hold_joins),
      static_cast<unsigned long long>(tally.recovery_joins),
      static_cast<unsigned long long>(tally.class_closes),
      static_cast<unsigned long long>(tally.episodes),
      static_cast<unsigned long long>(tally.joined_episodes),
      static_cast<unsigned long long>(tally.early_recoveries),
      static_cast<unsigned long long>(tally.late_recoveries));
  std::printf("fill jobs %llu, cycles with every lane holding %d blocks %llu\n",
              static_cast<unsigned long long>(tally.fill_jobs), kLaneCredits,
              static_cast<unsigned long long>(tally.all_full_cycles));
  bench.check(jobs < 2 || (tally.fill_jobs > 0 && tally.all_full_cycles >= kFillHold),
              "every lane held all its credits", tally.all_full_cycles);
  bench.check(jobs < 30 || (tally.pattern_jobs > 0 && tally.episodes > 0),
              "pattern jobs with episodes", tally.episodes);
  std::printf("reorder: %llu checks, %llu failed\n",
              static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return (bench.failed() == 0 && bench.checks() > 0) ? 0 : 1;
}
