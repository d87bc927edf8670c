#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_agg.h"
#include "verilated.h"

namespace {

constexpr uint8_t kCommitStart = 0;
constexpr uint8_t kCommitRecord = 1;
constexpr uint8_t kCommitEnd = 2;
constexpr uint8_t kRecordInterval = 0;
constexpr uint8_t kRecordBucket = 1;
constexpr uint8_t kStatusOk = 0x01;
constexpr uint8_t kStatusAborted = 0x03;
constexpr uint8_t kStatusOrder = 0x16;
constexpr int kRingEntries = 1024;
constexpr int kMaxBuckets = 1024;
constexpr int kBeatBytes = 32;
constexpr int kAreaBeats = 2;
constexpr uint32_t kMaxBlockSamples = 65535;
constexpr uint64_t kNoProgressCycles = 6000;
constexpr uint64_t kStallLimit = kRingEntries + 64;
// a committed partial may take this long to start draining after its commit is taken
constexpr uint64_t kDrainSlack = 8;
constexpr uint64_t kWriteOutGap = 4;
constexpr uint64_t kFailurePrintLimit = 8;

const uint8_t kFlagCodes[] = {0x10, 0x11, 0x12, 0x15, 0x16, 0x20, 0x21, 0x28,
                              0x30, 0x31, 0x35, 0x38, 0x3a, 0x40, 0x48};

const uint32_t kFloatPalette[] = {
    0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u, 0x7f800000u, 0xff800000u,
    0x7fc00000u, 0xffc00000u, 0x7f800001u, 0xff800001u, 0x00000001u, 0x80000001u,
    0x7fffffffu, 0xffffffffu, 0x7f7fffffu, 0xff7fffffu, 0x40490fdbu, 0xc2c80000u,
};

const uint32_t kIntPalette[] = {
    0x00000000u, 0x00000001u, 0xffffffffu, 0x80000000u, 0x7fffffffu,
    0x00000064u, 0xffffff9cu, 0x80000001u, 0x7ffffffeu,
};

// value order of the interface specification, written from its text
uint32_t order_key(bool value_int, uint32_t bits) {
  if (value_int) return bits ^ 0x80000000u;
  if (bits == 0x80000000u) bits = 0;
  return (bits & 0x80000000u) ? ~bits : (bits | 0x80000000u);
}

struct Partial {
  uint16_t bucket = 0;
  uint32_t count = 1;
  uint64_t time = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
};

struct Interval {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t count = 1;
  bool at_first = false;
  bool at_last = false;
};

struct Record {
  bool is_bucket = false;
  Partial partial;
  Interval interval;
};

struct Summary {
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

struct Block {
  uint16_t index = 0;
  uint8_t status = kStatusOk;
  std::vector<Record> records;
  Summary summary;
};

struct Job {
  std::string name;
  uint16_t id = 0;
  bool value_int = false;
  bool nan_ordered = true;
  uint16_t bucket_count = 0;
  uint64_t origin = 0;
  uint64_t width = 1;
  uint64_t addr = 0;
  std::vector<Block> blocks;
  int valid_rate = 100;
  int merge_rate = 100;
  int write_rate = 100;
  int finish_delay = 0;
  int idle_after = 6;
  long reset_after = -1;
};

// one commit beat as the reorder unit offers it
struct Beat {
  uint8_t kind = kCommitStart;
  const Block* block = nullptr;
  const Record* record = nullptr;
};

struct Entry {
  bool written = false;
  uint64_t count = 0;
  uint64_t time = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
};

using Bytes = std::array<uint8_t, kBeatBytes>;

void put(uint8_t* bytes, uint64_t value, int size) {
  for (int b = 0; b < size; ++b) bytes[b] = static_cast<uint8_t>(value >> (8 * b));
}

// every beat of the write-out, from the blocks that ended OK in block order
std::vector<Bytes> expected_beats(const Job& job) {
  uint64_t count = 0, time_in_range = 0, first_time = 0, last_time = 0;
  uint32_t min_value = 0, max_value = 0, first_value = 0, last_value = 0;
  __int128 sum = 0;
  bool overflow = false, any = false;
  std::vector<Entry> table(job.bucket_count);
  for (const Block& block : job.blocks) {
    if (block.status != kStatusOk) continue;
    const Summary& s = block.summary;
    if (s.count != 0) {
      count += s.count;
      time_in_range += s.time_in_range;
      if (!any || order_key(job.value_int, s.min_value) < order_key(job.value_int, min_value))
        min_value = s.min_value;
      if (!any || order_key(job.value_int, s.max_value) > order_key(job.value_int, max_value))
        max_value = s.max_value;
      if (!any) {
        first_time = s.first_time;
        first_value = s.first_value;
      }
      last_time = s.last_time;
      last_value = s.last_value;
      if (job.value_int) {
        sum += static_cast<int64_t>(s.sum);
        overflow = overflow || s.overflow;
      }
      any = true;
    }
    for (const Record& record : block.records) {
      if (!record.is_bucket) continue;
      const Partial& p = record.partial;
      Entry& entry = table.at(p.bucket);
      if (!entry.written ||
          order_key(job.value_int, p.min_value) < order_key(job.value_int, entry.min_value))
        entry.min_value = p.min_value;
      if (!entry.written ||
          order_key(job.value_int, p.max_value) > order_key(job.value_int, entry.max_value))
        entry.max_value = p.max_value;
      entry.count += p.count;
      entry.time += p.time;
      entry.written = true;
    }
  }
  overflow =
      overflow || sum > static_cast<__int128>(INT64_MAX) || sum < static_cast<__int128>(INT64_MIN);

  std::vector<Bytes> beats(kAreaBeats + job.bucket_count);
  for (Bytes& beat : beats) beat.fill(0);
  uint8_t area[kAreaBeats * kBeatBytes] = {};
  put(area + 0x00, count, 8);
  put(area + 0x08, time_in_range, 8);
  put(area + 0x10, min_value, 4);
  put(area + 0x14, max_value, 4);
  put(area + 0x18, first_time, 8);
  put(area + 0x20, first_value, 4);
  put(area + 0x24, last_value, 4);
  put(area + 0x28, last_time, 8);
  put(area + 0x30, static_cast<uint64_t>(sum), 8);
  put(area + 0x38, (overflow ? 1u : 0u) | (any ? 2u : 0u), 4);
  std::memcpy(beats[0].data(), area, kBeatBytes);
  std::memcpy(beats[1].data(), area + kBeatBytes, kBeatBytes);
  for (size_t b = 0; b < table.size(); ++b) {
    const Entry& entry = table[b];
    if (!entry.written) continue;
    uint8_t* bytes = beats[kAreaBeats + b].data();
    put(bytes + 0x00, entry.count, 8);
    put(bytes + 0x08, entry.time, 8);
    put(bytes + 0x10, entry.min_value, 4);
    put(bytes + 0x14, entry.max_value, 4);
  }
  return beats;
}

void print_partials(const Job& job, int bucket);

struct Tally {
  uint64_t jobs = 0;
  uint64_t blocks = 0;
  uint64_t partials = 0;
  uint64_t committed_partials = 0;
  uint64_t dropped_partials = 0;
  uint64_t bucket_beats = 0;
  uint64_t stall_cycles = 0;
  uint64_t adjacent_same = 0;
  uint64_t hangs = 0;
  uint64_t cycles = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_agg(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void reseed(uint64_t seed) { rng_.seed(seed); }
  std::mt19937_64& rng() { return rng_; }

  int random(int low, int high) {
    return low + static_cast<int>(rng_() % static_cast<uint64_t>(high - low + 1));
  }
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }

  void check(bool condition, const char* what, uint64_t detail = 0) {
    ++checks_;
    if (condition) return;
    ++failed_;
    ++case_failed_;
    if (case_failed_ <= kFailurePrintLimit) {
      std::printf("FAIL %s cycle %llu: %s (0x%llx)\n", job_ ? job_->name.c_str() : "-",
                  static_cast<unsigned long long>(cycle_), what,
                  static_cast<unsigned long long>(detail));
    }
  }

  void reset() {
    idle_inputs();
    top_->rst_ni = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  void run_job(const Job& job);

  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  const Tally& tally() const { return tally_; }

  uint32_t random_value(bool value_int) {
    if (chance(20)) return static_cast<uint32_t>(rng_());
    if (value_int) return kIntPalette[rng_() % (sizeof(kIntPalette) / sizeof(kIntPalette[0]))];
    return kFloatPalette[rng_() % (sizeof(kFloatPalette) / sizeof(kFloatPalette[0]))];
  }

  uint64_t random_time() {
    switch (random(0, 5)) {
      case 0: return rng_();
      case 1: return ~0ull - static_cast<uint64_t>(random(0, 1000));
      case 2: return static_cast<uint64_t>(random(1, 100));
      default: return rng_() & ((1ull << 40) - 1);
    }
  }

  // a partial with its extremes in order
  Partial random_partial(bool value_int, uint16_t bucket, uint32_t most) {
    Partial p;
    p.bucket = bucket;
    p.count = static_cast<uint32_t>(random(1, static_cast<int>(std::max<uint32_t>(1, most))));
    p.time = random_time();
    uint32_t a = random_value(value_int);
    uint32_t b = p.count == 1 ? a : random_value(value_int);
    if (order_key(value_int, a) > order_key(value_int, b)) std::swap(a, b);
    p.min_value = a;
    p.max_value = b;
    return p;
  }

  Interval random_interval() {
    Interval i;
    i.start = rng_();
    i.end = i.start + static_cast<uint64_t>(random(1, 1000));
    i.count = static_cast<uint32_t>(random(1, 100));
    i.at_first = chance(30);
    i.at_last = chance(30);
    return i;
  }

  // summary consistent with the block's partials, plus samples outside every bucket
  void fill_summary(bool value_int, Block& block, bool empty) {
    Summary& s = block.summary;
    s = Summary();
    if (empty) return;
    bool any = false;
    uint64_t count = 0;
    for (const Record& record : block.records) {
      if (!record.is_bucket) continue;
      const Partial& p = record.partial;
      count += p.count;
      s.time_in_range += p.time;
      if (!any || order_key(value_int, p.min_value) < order_key(value_int, s.min_value))
        s.min_value = p.min_value;
      if (!any || order_key(value_int, p.max_value) > order_key(value_int, s.max_value))
        s.max_value = p.max_value;
      any = true;
    }
    if (!any || chance(50)) {
      const uint32_t extra = static_cast<uint32_t>(random(1, 500));
      count += extra;
      s.time_in_range += random_time();
      const uint32_t value = random_value(value_int);
      if (!any || order_key(value_int, value) < order_key(value_int, s.min_value))
        s.min_value = value;
      if (!any || order_key(value_int, value) > order_key(value_int, s.max_value))
        s.max_value = value;
    }
    s.count = static_cast<uint32_t>(std::min<uint64_t>(count, kMaxBlockSamples));
    s.first_time = rng_();
    s.first_value = random_value(value_int);
    s.last_time = rng_();
    s.last_value = random_value(value_int);
    s.offset = static_cast<uint32_t>(random(0, 0x1ffff));
    if (value_int) {
      const int shape = random(0, 9);
      if (shape == 0)
        s.sum = 0x7ff0000000000000ull + (rng_() & 0xffffffffull);
      else if (shape == 1)
        s.sum = 0x8010000000000000ull - (rng_() & 0xffffffffull);
      else
        s.sum = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(rng_())) *
                                      static_cast<int64_t>(random(1, 65535)));
      s.overflow = chance(2);
    } else {
      // the block sum of a binary32 job is not used, so it carries noise
      s.sum = rng_();
    }
  }

 private:
  void tick();
  void observe();
  void reset_in_job();
  void idle_inputs();
  void drive_beat(const Beat& beat);
  void drive_noise();

  Vtb_agg* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t case_failed_ = 0;
  Tally tally_;

  // per job state
  const Job* job_ = nullptr;
  std::vector<Beat> beats_;
  size_t cursor_ = 0;
  bool offering_ = false;
  bool fired_ = false;
  bool finish_sent_ = false;
  bool done_seen_ = false;
  uint64_t last_progress_ = 0;
  uint64_t last_fire_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  uint64_t first_beat_cycle_ = 0;
  uint64_t speculative_ = 0;
  uint64_t drain_clear_ = 0;
  uint64_t stall_run_ = 0;
  bool wr_held_ = false;
  uint64_t held_addr_ = 0;
  std::array<uint32_t, 8> held_data_{};
  std::vector<std::pair<uint64_t, Bytes>> written_;
};

void Bench::idle_inputs() {
  top_->job_start_i = 0;
  top_->finish_i = 0;
  top_->commit_valid_i = 0;
  top_->merge_ready_i = 1;
  top_->wr_ready_i = 0;
  drive_noise();
}

// fields without valid carry random content, so none may be used without it
void Bench::drive_noise() {
  top_->commit_kind_i = static_cast<uint8_t>(rng_() % 3);
  top_->commit_index_i = static_cast<uint16_t>(rng_());
  top_->rec_kind_i = kRecordBucket;
  top_->rec_start_i = rng_();
  top_->rec_end_i = rng_();
  top_->rec_count_i = static_cast<uint32_t>(rng_() & 0x1ffff);
  top_->rec_at_first_i = rng_() & 1;
  top_->rec_at_last_i = rng_() & 1;
  top_->rec_bucket_i = static_cast<uint16_t>(rng_() & 0x3ff);
  top_->sum_status_i = kStatusOk;
  top_->sum_offset_i = static_cast<uint32_t>(rng_() & 0x1ffff);
  top_->sum_count_i = static_cast<uint32_t>(rng_() & 0x1ffff);
  top_->sum_time_in_range_i = rng_();
  top_->sum_min_i = static_cast<uint32_t>(rng_());
  top_->sum_max_i = static_cast<uint32_t>(rng_());
  top_->sum_first_time_i = rng_();
  top_->sum_first_value_i = static_cast<uint32_t>(rng_());
  top_->sum_last_time_i = rng_();
  top_->sum_last_value_i = static_cast<uint32_t>(rng_());
  top_->sum_sum_i = rng_();
  top_->sum_overflow_i = rng_() & 1;
}

void Bench::drive_beat(const Beat& beat) {
  drive_noise();
  top_->commit_kind_i = beat.kind;
  top_->commit_index_i = beat.block->index;
  if (beat.kind == kCommitRecord) {
    const Record& record = *beat.record;
    if (record.is_bucket) {
      const Partial& p = record.partial;
      top_->rec_kind_i = kRecordBucket;
      top_->rec_bucket_i = p.bucket;
      top_->rec_count_i = p.count;
      top_->rec_start_i = p.time;
      top_->rec_end_i = (static_cast<uint64_t>(p.max_value) << 32) | p.min_value;
      top_->rec_at_first_i = 0;
      top_->rec_at_last_i = 0;
    } else {
      const Interval& i = record.interval;
      top_->rec_kind_i = kRecordInterval;
      top_->rec_start_i = i.start;
      top_->rec_end_i = i.end;
      top_->rec_count_i = i.count;
      top_->rec_at_first_i = i.at_first;
      top_->rec_at_last_i = i.at_last;
    }
  } else if (beat.kind == kCommitEnd) {
    const Summary& s = beat.block->summary;
    top_->sum_status_i = beat.block->status;
    top_->sum_offset_i = s.offset;
    top_->sum_count_i = s.count;
    top_->sum_time_in_range_i = s.time_in_range;
    top_->sum_min_i = s.min_value;
    top_->sum_max_i = s.max_value;
    top_->sum_first_time_i = s.first_time;
    top_->sum_first_value_i = s.first_value;
    top_->sum_last_time_i = s.last_time;
    top_->sum_last_value_i = s.last_value;
    top_->sum_sum_i = s.sum;
    top_->sum_overflow_i = s.overflow;
  }
}

void Bench::tick() {
  top_->clk_i = 0;
  top_->eval();
  if (job_ != nullptr) observe();
  top_->clk_i = 1;
  top_->eval();
  ++cycle_;
}

// sampled before the rising edge, with this cycle's inputs applied
void Bench::observe() {
  const Job& job = *job_;
  const bool offered = offering_ && top_->commit_valid_i && top_->merge_ready_i;
  const bool bucket_beat =
      offered && beats_[cursor_].kind == kCommitRecord && beats_[cursor_].record->is_bucket;

  // ready falls only on a bucket record while the ring holds 1,024 partials
  if (offered && !top_->commit_ready_o) {
    check(bucket_beat, "commit_ready low on a beat that is not a bucket record",
          beats_[cursor_].kind);
    const uint64_t committed_left = drain_clear_ > cycle_ ? drain_clear_ - cycle_ : 0;
    check(speculative_ + committed_left >= kRingEntries,
          "bucket record refused with room in the ring", speculative_ + committed_left);
    ++stall_run_;
    ++tally_.stall_cycles;
    if (stall_run_ == kStallLimit + 1)
      check(false, "bucket record refused for too long", stall_run_);
  } else {
    stall_run_ = 0;
  }
  // and never on a beat of another kind, whether or not it is valid
  const bool bucket_input =
      top_->commit_kind_i == kCommitRecord && top_->rec_kind_i == kRecordBucket;
  check(bucket_input || top_->commit_ready_o,
        "commit_ready low on a beat that is not a bucket record", top_->commit_kind_i);
  check(top_->commit_fire_o == (offered && top_->commit_ready_o), "fire output", cursor_);

  fired_ = top_->commit_fire_o;
  if (fired_) {
    const Beat& beat = beats_[cursor_];
    check(!finish_sent_, "commit taken after finish");
    if (beat.kind == kCommitStart) {
      speculative_ = 0;
    } else if (beat.kind == kCommitRecord && beat.record->is_bucket) {
      ++speculative_;
      ++tally_.partials;
      check(speculative_ <= kRingEntries,
            "harness: block pushes more partials than the ring holds");
    } else if (beat.kind == kCommitEnd) {
      if (beat.block->status == kStatusOk) {
        drain_clear_ = std::max(drain_clear_, cycle_ + kDrainSlack) + speculative_;
        tally_.committed_partials += speculative_;
      } else {
        tally_.dropped_partials += speculative_;
      }
      speculative_ = 0;
    }
    last_progress_ = cycle_;
    last_fire_cycle_ = cycle_;
  }

  // write client: nothing before finish, payload held while waiting
  if (top_->wr_valid_o) {
    check(finish_sent_, "write before finish", top_->wr_addr_o);
    check(!done_seen_, "write after finish_done", top_->wr_addr_o);
    check(top_->wr_strb_o == 0xffffffffu, "write strobes", top_->wr_strb_o);
    if (wr_held_) {
      bool same = top_->wr_addr_o == held_addr_;
      for (int w = 0; w < 8; ++w) same = same && top_->wr_data_o[w] == held_data_[w];
      check(same, "write beat changed while waiting for ready", top_->wr_addr_o);
    }
    if (top_->wr_ready_i) {
      Bytes bytes;
      for (int w = 0; w < 8; ++w) put(bytes.data() + 4 * w, top_->wr_data_o[w], 4);
      if (written_.empty()) first_beat_cycle_ = cycle_;
      written_.emplace_back(top_->wr_addr_o, bytes);
      last_progress_ = cycle_;
      last_beat_cycle_ = cycle_;
      wr_held_ = false;
    } else {
      wr_held_ = true;
      held_addr_ = top_->wr_addr_o;
      for (int w = 0; w < 8; ++w) held_data_[w] = top_->wr_data_o[w];
    }
  } else {
    check(!wr_held_, "write valid dropped before ready", held_addr_);
    wr_held_ = false;
  }

  // finish_done rises the cycle after the last beat and holds until job start
  const size_t want_beats = kAreaBeats + job.bucket_count;
  if (top_->finish_done_o) {
    check(finish_sent_, "finish_done before finish");
    check(written_.size() == want_beats, "finish_done with beats missing", written_.size());
    if (!done_seen_) {
      check(cycle_ == last_beat_cycle_ + 1, "finish_done not in the cycle after the last beat",
            cycle_ - last_beat_cycle_);
    }
    done_seen_ = true;
  } else {
    check(!done_seen_, "finish_done fell before job start");
  }
}

// a reset abandons the job with the ring and the pipeline busy, and every output goes quiet
void Bench::reset_in_job() {
  const std::string name = job_->name;
  job_ = nullptr;
  idle_inputs();
  top_->rst_ni = 0;
  for (int i = 0; i < 3; ++i) {
    top_->wr_ready_i = chance(50);
    top_->clk_i = 0;
    top_->eval();
    check(!top_->wr_valid_o && !top_->finish_done_o, "output during reset");
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }
  top_->rst_ni = 1;
  tick();
  top_->eval();
  check(!top_->wr_valid_o && !top_->finish_done_o, "output after reset");
  std::printf("%s %s: reset after %zu beats\n", case_failed_ ? "FAIL" : "pass", name.c_str(),
              cursor_);
}

void Bench::run_job(const Job& job) {
  case_failed_ = 0;
  ++tally_.jobs;
  tally_.blocks += job.blocks.size();
  beats_.clear();
  for (const Block& block : job.blocks) {
    beats_.push_back({kCommitStart, &block, nullptr});
    for (const Record& record : block.records) beats_.push_back({kCommitRecord, &block, &record});
    beats_.push_back({kCommitEnd, &block, nullptr});
  }
  // adjacent partials of one bucket across a block boundary, as the drain sees them
  const Partial* previous = nullptr;
  for (const Block& block : job.blocks) {
    if (block.status != kStatusOk) continue;
    for (const Record& record : block.records) {
      if (!record.is_bucket) continue;
      if (previous != nullptr && previous->bucket == record.partial.bucket) ++tally_.adjacent_same;
      previous = &record.partial;
    }
  }
  cursor_ = 0;
  offering_ = false;
  fired_ = false;
  finish_sent_ = false;
  done_seen_ = false;
  speculative_ = 0;
  drain_clear_ = 0;
  stall_run_ = 0;
  wr_held_ = false;
  written_.clear();

  // job start with the job fields from this cycle on
  idle_inputs();
  top_->job_id_i = job.id;
  top_->value_int_i = job.value_int;
  top_->nan_ordered_i = job.nan_ordered;
  top_->bucket_count_i = job.bucket_count;
  top_->bucket_origin_i = job.origin;
  top_->bucket_width_i = job.width;
  top_->aggregate_addr_i = job.addr;
  top_->job_start_i = 1;
  tick();
  top_->job_start_i = 0;
  job_ = &job;
  last_progress_ = cycle_;
  bool hung = false;

  // commit stream
  while (cursor_ < beats_.size()) {
    top_->wr_ready_i = chance(job.write_rate);
    if (!offering_ && chance(job.valid_rate)) {
      offering_ = true;
      drive_beat(beats_[cursor_]);
    }
    if (!offering_) drive_noise();
    top_->commit_valid_i = offering_;
    top_->merge_ready_i = chance(job.merge_rate);
    tick();
    if (fired_) {
      ++cursor_;
      offering_ = false;
    }
    if (job.reset_after >= 0 && cursor_ == static_cast<size_t>(job.reset_after)) {
      reset_in_job();
      return;
    }
    if (cycle_ - last_progress_ > kNoProgressCycles) {
      check(false, "hang in the commit stream", cursor_);
      hung = true;
      break;
    }
  }
  top_->commit_valid_i = 0;

  // finish, the given number of cycles after the last beat was taken
  if (!hung) {
    drive_noise();
    for (int i = 0; i < job.finish_delay; ++i) {
      top_->wr_ready_i = chance(job.write_rate);
      tick();
    }
    finish_sent_ = true;
    top_->finish_i = 1;
    top_->wr_ready_i = chance(job.write_rate);
    tick();
    top_->finish_i = 0;
    last_progress_ = cycle_;
    while (!done_seen_) {
      top_->wr_ready_i = chance(job.write_rate);
      tick();
      if (cycle_ - last_progress_ > kNoProgressCycles) {
        check(false, "hang in the write-out", written_.size());
        hung = true;
        break;
      }
    }
  }
  if (!hung) {
    for (int i = 0; i < job.idle_after; ++i) {
      top_->wr_ready_i = chance(50);
      drive_noise();
      tick();
    }
  }

  // every beat against the model
  const std::vector<Bytes> want = expected_beats(job);
  check(written_.size() == want.size(), "write-out beat count", written_.size());
  int mismatches = 0;
  for (size_t beat = 0; beat < std::min(written_.size(), want.size()); ++beat) {
    check(written_[beat].first == job.addr + kBeatBytes * beat, "write-out address",
          written_[beat].first);
    const bool same = written_[beat].second == want[beat];
    check(same, beat < kAreaBeats ? "aggregate area beat" : "bucket beat", beat);
    if (!same && ++mismatches <= 4) {
      std::printf("  %s beat %zu:\n    want", job.name.c_str(), beat);
      for (int b = kBeatBytes - 1; b >= 0; --b) std::printf("%02x", want[beat][b]);
      std::printf("\n    got ");
      for (int b = kBeatBytes - 1; b >= 0; --b) std::printf("%02x", written_[beat].second[b]);
      std::printf("\n");
      if (beat >= kAreaBeats) print_partials(job, static_cast<int>(beat - kAreaBeats));
    }
  }
  // with the write port always ready the beats leave one per cycle, but for a short gap after
  // the area beats while the first table reads return
  if (job.write_rate == 100 && written_.size() == want.size()) {
    check(last_beat_cycle_ - first_beat_cycle_ + 1 <= want.size() + kWriteOutGap,
          "write-out slower than one beat per cycle", last_beat_cycle_ - first_beat_cycle_ + 1);
  }
  if (mismatches > 4) std::printf("  %s: %d beats differ\n", job.name.c_str(), mismatches);
  tally_.bucket_beats += job.bucket_count;
  std::printf("%s %s: %zu blocks, %u buckets, %zu beats\n", case_failed_ ? "FAIL" : "pass",
              job.name.c_str(), job.blocks.size(), job.bucket_count, written_.size());

  tally_.cycles = cycle_;
  job_ = nullptr;
  if (hung) {
    ++tally_.hangs;
    reset();
  }
}

// the stream position of every partial of one bucket, for a failure report
void print_partials(const Job& job, int bucket) {
  size_t position = 0;
  for (const Block& block : job.blocks) {
    ++position;
    for (const Record& record : block.records) {
      ++position;
      if (!record.is_bucket || record.partial.bucket != bucket) continue;
      const Partial& p = record.partial;
      std::printf(
          "    beat %zu block %u status 0x%02x: count %u time 0x%llx min 0x%08x max 0x%08x\n",
          position - 1, block.index, block.status, p.count, static_cast<unsigned long long>(p.time),
          p.min_value, p.max_value);
    }
    ++position;
  }
}

// job builders

Job new_job(Bench& bench, const std::string& name, bool value_int, uint16_t bucket_count) {
  Job job;
  job.name = name;
  job.id = static_cast<uint16_t>(bench.rng()());
  job.value_int = value_int;
  job.nan_ordered = true;
  job.bucket_count = bucket_count;
  job.origin = bench.rng()();
  job.width = 1 + (bench.rng()() & 0xffff);
  job.addr = bench.rng()() & 0x0000ffffffffffe0ull;
  return job;
}

Block& add_block(Job& job, uint8_t status) {
  Block block;
  block.index = static_cast<uint16_t>(job.blocks.empty() ? 0 : job.blocks.back().index + 1);
  block.status = status;
  job.blocks.push_back(block);
  return job.blocks.back();
}

// bucket partials on the given buckets, intervals spread among them
void add_partials(Bench& bench, Job& job, Block& block, const std::vector<int>& buckets,
                  int interval_percent) {
  const uint32_t most =
      buckets.empty() ? 1 : std::max<uint32_t>(1, kMaxBlockSamples / buckets.size());
  for (int bucket : buckets) {
    if (bench.chance(interval_percent)) {
      Record interval;
      interval.interval = bench.random_interval();
      block.records.push_back(interval);
    }
    Record record;
    record.is_bucket = true;
    record.partial = bench.random_partial(job.value_int, static_cast<uint16_t>(bucket), most);
    block.records.push_back(record);
  }
  if (bench.chance(interval_percent)) {
    Record interval;
    interval.interval = bench.random_interval();
    block.records.push_back(interval);
  }
}

void finish_block(Bench& bench, Job& job, Block& block) {
  if (block.status == kStatusAborted) {
    block.summary = Summary();
    return;
  }
  bench.fill_summary(job.value_int, block, false);
}

std::vector<int> range_of(int first, int last) {
  std::vector<int> out;
  for (int b = first; b <= last; ++b) out.push_back(b);
  return out;
}

std::vector<int> random_buckets(Bench& bench, int bucket_count, int wanted) {
  std::vector<int> out;
  for (int b = 0; b < bucket_count && wanted > 0; ++b) {
    if (bench.random(0, bucket_count - b - 1) >= wanted) continue;
    out.push_back(b);
    --wanted;
  }
  return out;
}

void push_block(Bench& bench, Job& job, uint8_t status, const std::vector<int>& buckets,
                int interval_percent = 20) {
  Block& block = add_block(job, status);
  add_partials(bench, job, block, buckets, interval_percent);
  finish_block(bench, job, block);
}

uint8_t random_flag(Bench& bench) { return kFlagCodes[bench.random(0, sizeof(kFlagCodes) - 1)]; }

// bucket counts 0, 1 and 1,024
void counts_cases(Bench& bench) {
  {
    Job job = new_job(bench, "count_zero", true, 0);
    for (int i = 0; i < 6; ++i)
      push_block(bench, job, i == 3 ? random_flag(bench) : kStatusOk, {}, 80);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "count_zero_no_match", false, 0);
    Block& block = add_block(job, kStatusOk);
    bench.fill_summary(false, block, true);
    push_block(bench, job, kStatusOrder, {});
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "count_one", false, 1);
    for (int i = 0; i < 12; ++i)
      push_block(bench, job, i % 4 == 2 ? random_flag(bench) : kStatusOk, {0});
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "count_one_empty", true, 1);
    push_block(bench, job, kStatusOk, {});
    push_block(bench, job, kStatusOrder, {0});
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "count_full", true, kMaxBuckets);
    for (int i = 0; i < 20; ++i) {
      push_block(bench, job, i % 5 == 4 ? random_flag(bench) : kStatusOk,
                 random_buckets(bench, kMaxBuckets, bench.random(1, 100)));
    }
    bench.run_job(job);
  }
}

// runs of one bucket across blocks, with and without a backlog in the ring, so the drain
// feeds them into the pipeline 1, 2, 3 and 4 apart
void same_bucket_cases(Bench& bench) {
  for (int backlog = 0; backlog < 2; ++backlog) {
    for (int value_int = 0; value_int < 2; ++value_int) {
      Job job = new_job(bench,
                        std::string("same_bucket_runs") + (backlog ? "_backlog" : "") +
                            (value_int ? "_int" : "_float"),
                        value_int != 0, backlog ? kMaxBuckets : 64);
      // the drain keeps pace with the stream, so only one large block leaves a backlog, and
      // the blocks after it reach the pipeline with their partials back to back
      if (backlog) push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
      // two, three and four in a row
      for (int run = 2; run <= 4; ++run) {
        const int bucket = 10 * run;
        push_block(bench, job, kStatusOk, {bucket - 1, bucket}, 0);
        for (int k = 1; k < run; ++k) push_block(bench, job, kStatusOk, {bucket}, 0);
      }
      // the same bucket 2 and 3 apart
      push_block(bench, job, kStatusOk, {50}, 0);
      push_block(bench, job, kStatusOk, {49, 50}, 0);
      push_block(bench, job, kStatusOk, {48, 49, 50}, 0);
      push_block(bench, job, kStatusOk, {50, 51}, 0);
      // a flagged block between two partials of one bucket
      push_block(bench, job, kStatusOk, {55}, 0);
      push_block(bench, job, kStatusOrder, {55}, 0);
      push_block(bench, job, kStatusOk, {55}, 0);
      // bucket 0 of every block, and the last bucket
      for (int k = 0; k < 4; ++k) push_block(bench, job, kStatusOk, {0, job.bucket_count - 1}, 0);
      bench.run_job(job);
    }
  }
  // one-bucket job with the stream at full rate
  Job job = new_job(bench, "same_bucket_count_one", false, 1);
  for (int k = 0; k < 40; ++k)
    push_block(bench, job, k % 7 == 6 ? kStatusOrder : kStatusOk, {0}, 0);
  bench.run_job(job);
}

// a flagged block that touches buckets already committed, and an aborted one after it
void rollback_cases(Bench& bench) {
  for (int backlog = 0; backlog < 2; ++backlog) {
    Job job = new_job(bench, backlog ? "rollback_backlog" : "rollback", false,
                      backlog ? kMaxBuckets : 16);
    if (backlog) push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
    push_block(bench, job, kStatusOk, {2, 3, 4});
    push_block(bench, job, kStatusOrder, {0, 3, 4, 15});
    push_block(bench, job, kStatusOk, {4});
    push_block(bench, job, 0x38, {5, 6});
    push_block(bench, job, kStatusOk, {6});
    push_block(bench, job, 0x40, {3, 4, 5, 6, 7, 8});
    push_block(bench, job, kStatusOk, {});
    push_block(bench, job, kStatusAborted, {2, 3, 9});
    bench.run_job(job);
  }
  // the time of a flagged block goes back, so its partials reach buckets behind the committed ones
  Job job = new_job(bench, "rollback_order_back", true, 32);
  push_block(bench, job, kStatusOk, range_of(20, 23));
  push_block(bench, job, kStatusOrder, range_of(0, 31));
  push_block(bench, job, kStatusOk, range_of(23, 25));
  push_block(bench, job, kStatusOrder, range_of(5, 24));
  push_block(bench, job, kStatusOk, {25});
  bench.run_job(job);
}

// blocks that push 1,024 partials: the ring exactly full of one block's own partials
void ring_full_cases(Bench& bench) {
  const std::vector<int> all = range_of(0, kMaxBuckets - 1);
  {
    Job job = new_job(bench, "ring_full_ok", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, all, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "ring_full_twice", true, kMaxBuckets);
    push_block(bench, job, kStatusOk, all, 5);
    push_block(bench, job, kStatusOk, all, 5);
    push_block(bench, job, kStatusOk, {1023}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "ring_full_flagged", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(0, 99), 0);
    push_block(bench, job, kStatusOrder, all, 0);
    push_block(bench, job, kStatusOk, all, 0);
    push_block(bench, job, 0x30, all, 0);
    push_block(bench, job, kStatusOk, {0, 512, 1023}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "ring_full_aborted", true, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(500, 1023), 0);
    push_block(bench, job, kStatusAborted, all, 0);
    bench.run_job(job);
  }
  // a small block between two full ones, so the third streams while the first still drains
  for (int last_flagged = 0; last_flagged < 2; ++last_flagged) {
    Job job = new_job(bench, last_flagged ? "ring_full_stall_flagged" : "ring_full_stall",
                      last_flagged != 0, kMaxBuckets);
    push_block(bench, job, kStatusOk, all, 0);
    push_block(bench, job, kStatusOk, range_of(0, 15), 0);
    push_block(bench, job, last_flagged ? kStatusOrder : kStatusOk, all, 0);
    push_block(bench, job, kStatusOk, range_of(1000, 1023), 0);
    push_block(bench, job, kStatusOk, all, 0);
    push_block(bench, job, kStatusOk, range_of(0, 40), 0);
    push_block(bench, job, kStatusAborted, all, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "ring_full_slow", false, kMaxBuckets);
    job.valid_rate = 60;
    job.merge_rate = 70;
    job.write_rate = 40;
    push_block(bench, job, kStatusOk, all, 10);
    push_block(bench, job, kStatusOk, all, 10);
    bench.run_job(job);
  }
}

// finish in the cycle after the last commit, with the last partial still in the pipeline
void finish_cases(Bench& bench) {
  for (int delay = 0; delay < 4; ++delay) {
    Job job = new_job(bench, "finish_after_commit_" + std::to_string(delay), delay & 1, 1);
    job.finish_delay = delay;
    for (int k = 0; k < 5; ++k) push_block(bench, job, kStatusOk, {0}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "finish_after_full_ring", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "finish_after_bucket0_run", true, 8);
    push_block(bench, job, kStatusOk, range_of(0, 7), 0);
    for (int k = 0; k < 3; ++k) push_block(bench, job, kStatusOk, {0}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "finish_after_flag", false, 8);
    push_block(bench, job, kStatusOk, {0, 1}, 0);
    push_block(bench, job, kStatusOrder, {0, 1, 2}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "finish_after_abort", true, 8);
    push_block(bench, job, kStatusOk, {0, 7}, 0);
    push_block(bench, job, kStatusAborted, {0, 7}, 0);
    bench.run_job(job);
  }
}

// an area that ends exactly at 2^64
void address_cases(Bench& bench) {
  const uint16_t counts[] = {0, 1, 3, kMaxBuckets};
  for (uint16_t count : counts) {
    Job job = new_job(bench, "area_at_top_" + std::to_string(count), count & 1, count);
    job.addr = 0 - (static_cast<uint64_t>(kAreaBeats + count) * kBeatBytes);
    if (count != 0) push_block(bench, job, kStatusOk, range_of(0, count - 1), 0);
    push_block(bench, job, kStatusOk, {}, 0);
    bench.run_job(job);
  }
  // the low 32 bits of the address carry into the high half within the bucket array
  Job job = new_job(bench, "area_across_4g", false, kMaxBuckets);
  job.addr = 0x00000012ffffc000ull;
  push_block(bench, job, kStatusOk, random_buckets(bench, kMaxBuckets, 200), 0);
  bench.run_job(job);
}

// a job with many written buckets, then jobs with fewer that must read none of them
void job_start_cases(Bench& bench) {
  {
    Job job = new_job(bench, "clear_job_a", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
    push_block(bench, job, kStatusOk, random_buckets(bench, kMaxBuckets, 300), 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "clear_job_b", true, 100);
    push_block(bench, job, kStatusOk, {7, 50}, 0);
    push_block(bench, job, kStatusOrder, {8, 9, 10}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "clear_job_c_no_partials", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, {}, 50);
    push_block(bench, job, 0x48, range_of(0, 1023), 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "clear_job_d_zero_buckets", true, 0);
    push_block(bench, job, kStatusOk, {}, 50);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "clear_job_e", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, {0, 1023}, 0);
    bench.run_job(job);
  }
  // a reset leaves the table RAM as it was
  {
    Job job = new_job(bench, "clear_before_reset", true, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
    bench.run_job(job);
  }
  bench.reset();
  {
    Job job = new_job(bench, "clear_after_reset", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, {512}, 0);
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "reset_mid_drain", true, kMaxBuckets);
    push_block(bench, job, kStatusOk, range_of(0, kMaxBuckets - 1), 0);
    push_block(bench, job, kStatusOk, range_of(0, 99), 0);
    job.reset_after = kMaxBuckets + 2 + 50;
    bench.run_job(job);
  }
  {
    Job job = new_job(bench, "clear_after_reset_mid_drain", false, kMaxBuckets);
    push_block(bench, job, kStatusOk, {512}, 0);
    bench.run_job(job);
  }
}

// extremes by key: both zeros tie, NaNs and infinities order by their keys
void order_cases(Bench& bench) {
  struct Sequence {
    bool value_int;
    std::vector<uint32_t> values;
  };
  const Sequence sequences[] = {
      {false, {0x00000000u, 0x80000000u}},
      {false, {0x80000000u, 0x00000000u}},
      {false, {0x3f800000u, 0x80000000u, 0x00000000u, 0xbf800000u}},
      {false, {0x7f800000u, 0xff800000u, 0x7fc00000u, 0xffc00000u}},
      {false, {0x7f800001u, 0x7f800000u, 0xff800001u, 0xff800000u}},
      {false, {0xffc00000u, 0xffffffffu, 0xff800001u}},
      {false, {0x7fc00000u, 0x7fffffffu, 0x7f800001u}},
      {false, {0x00000001u, 0x80000001u, 0x80000000u, 0x00000000u}},
      {false, {0xff7fffffu, 0xff800000u, 0x7f7fffffu, 0x7f800000u}},
      {true, {0x80000000u, 0x7fffffffu, 0xffffffffu, 0x00000000u}},
      {true, {0x00000001u, 0xffffffffu, 0x80000001u, 0x80000000u}},
      {true, {0x7ffffffeu, 0x7fffffffu, 0x00000000u}},
  };
  for (int value_int = 0; value_int < 2; ++value_int) {
    Job job = new_job(bench, value_int ? "order_int" : "order_float", value_int != 0, 16);
    int bucket = 0;
    // each sequence goes into one bucket, one value per block
    size_t longest = 0;
    std::vector<const Sequence*> chosen;
    for (const Sequence& sequence : sequences) {
      if (sequence.value_int != (value_int != 0)) continue;
      chosen.push_back(&sequence);
      longest = std::max(longest, sequence.values.size());
    }
    for (size_t step = 0; step < longest; ++step) {
      Block& block = add_block(job, kStatusOk);
      bucket = 0;
      for (const Sequence* sequence : chosen) {
        if (step < sequence->values.size()) {
          Record record;
          record.is_bucket = true;
          record.partial.bucket = static_cast<uint16_t>(bucket);
          record.partial.count = 1;
          record.partial.time = 1000 + step;
          record.partial.min_value = sequence->values[step];
          record.partial.max_value = sequence->values[step];
          block.records.push_back(record);
        }
        ++bucket;
      }
      // one partial holding a wide range, to check both ends of one entry
      Record wide;
      wide.is_bucket = true;
      wide.partial.bucket = 15;
      wide.partial.count = 2;
      wide.partial.time = 7;
      const uint32_t low = value_int ? 0x80000000u : 0xffffffffu;
      const uint32_t high = value_int ? 0x7fffffffu : 0x7fffffffu;
      wide.partial.min_value = step % 2 ? low : chosen[0]->values[0];
      wide.partial.max_value = step % 2 ? high : chosen[0]->values[0];
      block.records.push_back(wide);
      bench.fill_summary(job.value_int, block, false);
      // the area extremes follow the same order and tie rule
      const Sequence& first = *chosen[step % chosen.size()];
      block.summary.min_value = first.values[step % first.values.size()];
      block.summary.max_value = first.values[step % first.values.size()];
    }
    bench.run_job(job);
  }
}

Job random_job(Bench& bench, int number) {
  const bool value_int = bench.chance(50);
  int bucket_count;
  const int shape = bench.random(0, 99);
  if (shape < 10)
    bucket_count = 0;
  else if (shape < 25)
    bucket_count = 1;
  else if (shape < 55)
    bucket_count = bench.random(2, 6);
  else if (shape < 75)
    bucket_count = bench.random(7, 200);
  else if (shape < 88)
    bucket_count = bench.random(201, 1023);
  else
    bucket_count = kMaxBuckets;
  Job job = new_job(bench, "random_" + std::to_string(number), value_int,
                    static_cast<uint16_t>(bucket_count));
  job.valid_rate = bench.chance(40) ? 100 : bench.random(20, 100);
  job.merge_rate = bench.chance(60) ? 100 : bench.random(30, 100);
  job.write_rate = bench.chance(20) ? 100 : bench.random(10, 95);
  job.finish_delay = bench.chance(50) ? 0 : bench.random(1, 20);
  job.idle_after = bench.chance(50) ? 0 : bench.random(1, 6);
  const int blocks = bench.random(0, bench.chance(20) ? 120 : 30);
  const bool ends_aborted = bench.chance(15);
  for (int k = 0; k < blocks; ++k) {
    uint8_t status = kStatusOk;
    if (ends_aborted && k == blocks - 1)
      status = kStatusAborted;
    else if (bench.chance(20))
      status = random_flag(bench);
    std::vector<int> buckets;
    if (bucket_count > 0) {
      const int size_shape = bench.random(0, 99);
      int wanted;
      if (size_shape < 15)
        wanted = 0;
      else if (size_shape < 75)
        wanted = bench.random(1, std::min(bucket_count, 4));
      else if (size_shape < 95)
        wanted = bench.random(1, std::min(bucket_count, 64));
      else
        wanted = bench.random(1, bucket_count);
      // narrow windows make the blocks share buckets
      if (bucket_count > 8 && bench.chance(50)) {
        const int low = bench.random(0, bucket_count - 1);
        const int high = std::min(bucket_count - 1, low + bench.random(0, 6));
        for (int b = low; b <= high; ++b) {
          if (bench.chance(70)) buckets.push_back(b);
        }
      } else {
        buckets = random_buckets(bench, bucket_count, wanted);
      }
    }
    push_block(bench, job, status, buckets, bench.random(0, 40));
    if (bench.chance(5)) {
      Block& empty = job.blocks.back();
      if (empty.records.empty() && empty.status == kStatusOk)
        bench.fill_summary(value_int, empty, true);
    }
  }
  return job;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 100;
  int seeds = 4;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }
  if (const char* arg = context->commandArgsPlusMatch("seeds=")) {
    if (std::strlen(arg) > 7) seeds = std::max(1, std::atoi(arg + 7));
  }

  Bench bench(context.get(), seed);
  bench.reset();
  counts_cases(bench);
  same_bucket_cases(bench);
  rollback_cases(bench);
  ring_full_cases(bench);
  finish_cases(bench);
  job_start_cases(bench);
  order_cases(bench);
  address_cases(bench);
  // random jobs on several seeds derived from the given one
  for (int s = 0; s < seeds; ++s) {
    const uint64_t run_seed = seed * 1000 + static_cast<uint64_t>(s);
    bench.reseed(run_seed);
    std::printf("random jobs on seed %llu\n", static_cast<unsigned long long>(run_seed));
    for (int number = 0; number < jobs; ++number) {
      Job job = random_job(bench, number);
      job.name = "random_s" + std::to_string(run_seed) + "_" + std::to_string(number);
      bench.run_job(job);
    }
  }

#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  const Tally& tally = bench.tally();
  std::printf(
      "jobs %llu, blocks %llu, partials %llu (committed %llu, dropped %llu), bucket beats %llu, "
      "same bucket adjacent %llu, ring stall cycles %llu, hangs %llu, cycles %llu\n",
      static_cast<unsigned long long>(tally.jobs), static_cast<unsigned long long>(tally.blocks),
      static_cast<unsigned long long>(tally.partials),
      static_cast<unsigned long long>(tally.committed_partials),
      static_cast<unsigned long long>(tally.dropped_partials),
      static_cast<unsigned long long>(tally.bucket_beats),
      static_cast<unsigned long long>(tally.adjacent_same),
      static_cast<unsigned long long>(tally.stall_cycles),
      static_cast<unsigned long long>(tally.hangs), static_cast<unsigned long long>(tally.cycles));
  std::printf("agg: %llu checks, %llu failed\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return (bench.failed() == 0 && bench.checks() > 0) ? 0 : 1;
}
