#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_pattern.h"
#include "verilated.h"

namespace {

constexpr uint64_t kEndOfTime = ~0ull;
constexpr uint64_t kNoProgressCycles = 2000;
constexpr uint64_t kFailurePrintLimit = 20;
constexpr int kPlainLatency = 1;
constexpr int kPatternLatency = 4;

enum Kind : uint8_t { kInterval = 0, kStart = 1, kCommit = 2, kRewind = 3 };
enum EventType : uint8_t { kRecord, kCommitPulse, kRewindPulse };

struct Record {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t first = 0;
  uint32_t last = 0;
  uint32_t count = 0;
  uint16_t job_id = 0;
  uint16_t flags = 0;
  bool operator==(const Record& other) const {
    return start == other.start && end == other.end && first == other.first &&
           last == other.last && count == other.count && job_id == other.job_id &&
           flags == other.flags;
  }
};

struct Item {
  Kind kind = kInterval;
  bool recovery = false;
  Record record;
};

struct Event {
  EventType type = kRecord;
  Record record;
  uint64_t take_cycle = 0;
};

struct Job {
  bool pattern = true;
  bool phase_b = false;
  uint64_t hold_min = 0;
  uint64_t recovery_wait = 0;
  uint16_t id = 0;
  std::vector<Item> items;
};

struct Traffic {
  int offer_percent = 100;
  int ready_percent = 100;
};

uint64_t deadline_of(uint64_t end, uint64_t wait) {
  return end > kEndOfTime - wait ? kEndOfTime : end + wait;
}

Record episode_of(const Job& job, const Record& hold, uint64_t recovery) {
  Record episode;
  episode.start = hold.start;
  episode.end = hold.end;
  episode.first = static_cast<uint32_t>(recovery);
  episode.last = static_cast<uint32_t>(recovery >> 32);
  episode.count = hold.count;
  episode.job_id = job.id;
  episode.flags = 1 | (hold.first != hold.last ? 2 : 0);
  return episode;
}

// the waiting state of the design chapter, with its copy for the head block
class TableModel {
 public:
  explicit TableModel(const Job& job) : job_(job) {}

  // output of one item, if any
  bool step(const Item& item, Event& event) {
    if (!job_.pattern) {
      switch (item.kind) {
        case kInterval: event.type = kRecord; event.record = item.record; return true;
        case kCommit: event.type = kCommitPulse; return true;
        case kRewind: event.type = kRewindPulse; return true;
        default: return false;
      }
    }
    switch (item.kind) {
      case kInterval:
        if (!item.recovery) {
          const bool long_hold = item.record.end - item.record.start >= job_.hold_min;
          waiting_.valid = long_hold;
          if (long_hold) {
            waiting_.hold = item.record;
            waiting_.deadline = deadline_of(item.record.end, job_.recovery_wait);
          }
          return false;
        } else {
          const bool found = waiting_.valid && item.record.start <= waiting_.deadline;
          if (found) {
            event.type = kRecord;
            event.record = episode_of(job_, waiting_.hold, item.record.start);
          }
          waiting_.valid = false;
          return found;
        }
      case kStart: copy_ = waiting_; return false;
      case kCommit: event.type = kCommitPulse; return true;
      case kRewind: waiting_ = copy_; event.type = kRewindPulse; return true;
    }
    return false;
  }

 private:
  struct Waiting {
    bool valid = false;
    Record hold;
    uint64_t deadline = 0;
  };
  const Job& job_;
  Waiting waiting_;
  Waiting copy_;
};

// episodes or intervals of the blocks that were kept, from the specification's episode rules on
// the stream in which no rewound block appeared
std::vector<Record> committed_reference(const Job& job) {
  std::vector<Item> kept;
  std::vector<Item> block;
  bool in_block = false;
  for (const Item& item : job.items) {
    if (item.kind == kStart) {
      in_block = true;
      block.clear();
    } else if (item.kind == kRewind) {
      in_block = false;
      block.clear();
    } else if (item.kind == kCommit) {
      kept.insert(kept.end(), block.begin(), block.end());
      block.clear();
      in_block = false;
    } else if (in_block) {
      block.push_back(item);
    } else {
      kept.push_back(item);
    }
  }
  std::vector<Record> out;
  if (!job.pattern) {
    for (const Item& item : kept) {
      out.push_back(item.record);
    }
    return out;
  }
  bool waiting = false;
  Record hold;
  for (const Item& item : kept) {
    if (!item.recovery) {
      waiting = item.record.end - item.record.start >= job.hold_min;
      hold = item.record;
    } else {
      if (waiting && item.record.start <= deadline_of(hold.end, job.recovery_wait)) {
        out.push_back(episode_of(job, hold, item.record.start));
      }
      waiting = false;
    }
  }
  return out;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(std::make_unique<Vtb_pattern>(context)), rng_(seed) {}
  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  uint64_t episodes() const { return episodes_; }
  uint64_t records() const { return records_; }
  uint64_t commits() const { return commits_; }
  uint64_t rewinds() const { return rewinds_; }
  uint64_t stalled_records() const { return stalled_records_; }
  uint64_t busy_cycles() const { return busy_cycles_; }
  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }

  void check(bool condition, const char* what, uint64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= kFailurePrintLimit) {
        std::printf("FAIL cycle %llu job %llu: %s (0x%llx)\n",
                    static_cast<unsigned long long>(cycle_),
                    static_cast<unsigned long long>(job_number_), what,
                    static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset() {
    quiet();
    top_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) {
      clock();
    }
    top_->rst_ni = 1;
    clock();
  }

  // one job to its finish; with full traffic every output must follow its item by the latency
  void run(const Job& job) {
    ++job_number_;
    start(job);
    TableModel model(job);
    const bool timed = traffic_.offer_percent == 100 && traffic_.ready_percent == 100;
    const int latency = job.pattern ? kPatternLatency : kPlainLatency;
    std::deque<Event> expected;
    std::vector<Record> speculative;
    std::vector<Record> committed;
    size_t next = 0;
    bool offer_held = false;
    int finish_delay = static_cast<int>(rng_() % 3);
    uint64_t last_progress = cycle_;
    bool finished = false;
    while (!finished) {
      const bool offer = next < job.items.size() &&
                         (offer_held || percent() < traffic_.offer_percent);
      top_->item_valid_i = offer;
      if (offer) {
        drive_item(job.items[next]);
      } else {
        drive_item(random_item());
      }
      top_->res_ready_i = percent() < traffic_.ready_percent;
      if (next == job.items.size() && finish_delay > 0) {
        --finish_delay;
      }
      top_->finish_done_i = next == job.items.size() && finish_delay == 0;

      top_->clk_i = 0;
      top_->eval();

      if (timed && next < job.items.size()) {
        check(top_->item_ready_o, "item refused with the write side always ready");
      }
      const bool record_taken = top_->res_valid_o && top_->res_ready_i;
      check(!(top_->res_commit_o && top_->res_rewind_o), "commit and rewind together");
      check(!((top_->res_commit_o || top_->res_rewind_o) && record_taken),
            "pulse in the cycle of a taken record");
      if (top_->res_valid_o && !top_->res_ready_i) {
        ++stalled_records_;
      }
      if (record_taken) {
        const Record got = output_record();
        observe(expected, kRecord, &got, timed, latency);
        speculative.push_back(got);
        ++records_;
        if (job.pattern) {
          ++episodes_;
        }
        last_progress = cycle_;
      }
      if (top_->res_commit_o) {
        observe(expected, kCommitPulse, nullptr, timed, latency);
        committed.insert(committed.end(), speculative.begin(), speculative.end());
        speculative.clear();
        ++commits_;
        last_progress = cycle_;
      }
      if (top_->res_rewind_o) {
        observe(expected, kRewindPulse, nullptr, timed, latency);
        speculative.clear();
        ++rewinds_;
        last_progress = cycle_;
      }
      if (top_->finish_done_o) {
        check(top_->finish_done_i, "finish done without the merge's");
        check(expected.empty(), "finish done with outputs owed", expected.size());
        check(next == job.items.size(), "finish done with items left", job.items.size() - next);
        finished = true;
      }
      if (offer && top_->item_ready_o) {
        Event event;
        if (model.step(job.items[next], event)) {
          event.take_cycle = cycle_;
          expected.push_back(event);
        }
        ++next;
        offer_held = false;
        last_progress = cycle_;
      } else {
        offer_held = offer;
      }
      if (next < job.items.size() || !expected.empty()) {
        ++busy_cycles_;
      }

      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
      if (cycle_ - last_progress > kNoProgressCycles) {
        check(false, "no progress", expected.size());
        return;
      }
    }

    check(speculative.empty(), "records left after the last commit", speculative.size());
    const std::vector<Record> want = committed_reference(job);
    check(committed.size() == want.size(), "committed record count", committed.size());
    for (size_t i = 0; i < committed.size() && i < want.size(); ++i) {
      check(committed[i] == want[i], "committed record differs from the episode rules", i);
    }
    quiet();
    for (int i = 0; i < 4; ++i) {
      top_->res_ready_i = 1;
      clock();
      check(!top_->res_valid_o && !top_->res_commit_o && !top_->res_rewind_o,
            "output after the finish");
    }
  }

  // the b phase of a join sends nothing to the unit
  void run_phase_b() {
    ++job_number_;
    Job job;
    job.phase_b = true;
    job.pattern = false;
    start(job);
    for (int i = 0; i < 8; ++i) {
      top_->res_ready_i = rng_() & 1;
      top_->finish_done_i = i >= 4;
      top_->clk_i = 0;
      top_->eval();
      check(!top_->res_valid_o && !top_->res_commit_o && !top_->res_rewind_o,
            "output in the b phase");
      check(top_->finish_done_o == (i >= 4), "finish done in the b phase", i);
      top_->clk_i = 1;
      top_->eval();
      ++cycle_;
    }
    quiet();
  }

 private:
  int percent() { return static_cast<int>(rng_() % 100); }

  void observe(std::deque<Event>& expected, EventType type, const Record* got, bool timed,
               int latency) {
    check(!expected.empty(), "output not expected", type);
    if (expected.empty()) {
      return;
    }
    const Event& want = expected.front();
    check(want.type == type, "output kind", type);
    if (want.type == type && got != nullptr) {
      check(got->start == want.record.start, "record start", got->start);
      check(got->end == want.record.end, "record end", got->end);
      check(got->first == want.record.first, "record first block", got->first);
      check(got->last == want.record.last, "record last block", got->last);
      check(got->count == want.record.count, "record count", got->count);
      check(got->job_id == want.record.job_id, "record job ID", got->job_id);
      check(got->flags == want.record.flags, "record flags", got->flags);
    }
    if (timed) {
      check(cycle_ == want.take_cycle + static_cast<uint64_t>(latency), "output latency",
            cycle_ - want.take_cycle);
    }
    expected.pop_front();
  }

  Record output_record() const {
    Record record;
    record.start = top_->res_start_o;
    record.end = top_->res_end_o;
    record.first = top_->res_first_o;
    record.last = top_->res_last_o;
    record.count = top_->res_count_o;
    record.job_id = top_->res_job_id_o;
    record.flags = top_->res_flags_o;
    return record;
  }

  // an idle item bus carries noise
  Item random_item() {
    Item item;
    item.kind = static_cast<Kind>(rng_() & 3);
    item.recovery = rng_() & 1;
    item.record.start = rng_();
    item.record.end = rng_();
    item.record.first = static_cast<uint32_t>(rng_());
    item.record.last = static_cast<uint32_t>(rng_());
    item.record.count = static_cast<uint32_t>(rng_());
    return item;
  }

  void quiet() {
    top_->job_start_i = 0;
    top_->item_valid_i = 0;
    top_->res_ready_i = 0;
    top_->finish_done_i = 0;
  }

  void clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void start(const Job& job) {
    quiet();
    top_->pattern_job_i = job.pattern;
    top_->join_phase_b_i = job.phase_b;
    top_->hold_min_i = job.hold_min;
    top_->recovery_wait_i = job.recovery_wait;
    top_->job_id_i = job.id;
    top_->job_start_i = 1;
    clock();
    top_->job_start_i = 0;
    clock();
    check(!top_->res_valid_o && !top_->res_commit_o && !top_->res_rewind_o,
          "output after job start");
    check(!top_->finish_done_o, "finish done after job start");
  }

  void drive_item(const Item& item) {
    top_->item_kind_i = item.kind;
    top_->item_recovery_i = item.recovery;
    top_->item_start_i = item.record.start;
    top_->item_end_i = item.record.end;
    top_->item_first_i = item.record.first;
    top_->item_last_i = item.record.last;
    top_->item_count_i = item.record.count;
    top_->item_job_id_i = item.record.job_id;
  }

  std::unique_ptr<Vtb_pattern> top_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t job_number_ = 0;
  uint64_t episodes_ = 0;
  uint64_t records_ = 0;
  uint64_t commits_ = 0;
  uint64_t rewinds_ = 0;
  uint64_t stalled_records_ = 0;
  uint64_t busy_cycles_ = 0;
};

// builds a merge-like stream: blocks framed by a start and a commit, or by a start, a rewind,
// the restored interval and a commit, with the close at finish last
class StreamBuilder {
 public:
  StreamBuilder(Job& job, std::mt19937_64& rng) : job_(job), rng_(rng) {}

  void start() { add_marker(kStart); ++block_; }
  void commit() { add_marker(kCommit); }
  void rewind() { add_marker(kRewind); }

  void interval(bool recovery, uint64_t start, uint64_t end, bool joined = false) {
    Item item;
    item.kind = kInterval;
    item.recovery = recovery;
    item.record.start = start;
    item.record.end = end;
    item.record.last = block_;
    item.record.first = joined && block_ > 0 ? block_ - 1 : block_;
    item.record.count = 1 + static_cast<uint32_t>(rng_() % 100000);
    item.record.job_id = job_.id;
    job_.items.push_back(item);
  }

 private:
  void add_marker(Kind kind) {
    Item item;
    item.kind = kind;
    job_.items.push_back(item);
  }

  Job& job_;
  std::mt19937_64& rng_;
  uint32_t block_ = 0;
};

uint64_t pick_hold_min(std::mt19937_64& rng) {
  switch (rng() % 7) {
    case 0: return 0;
    case 1: return 1 + rng() % 10;
    case 2: return rng() % 1000;
    case 3: return rng() % 100000;
    case 4: return kEndOfTime - rng() % 1000;
    case 5: return 1ull << (rng() % 64);
    default: return rng();
  }
}

uint64_t pick_recovery_wait(std::mt19937_64& rng) {
  switch (rng() % 7) {
    case 0: return 0;
    case 1: return kEndOfTime;
    case 2: return rng() % 100;
    case 3: return rng() % 100000;
    case 4: return kEndOfTime - rng() % 1000;
    case 5: return 1ull << (rng() % 64);
    default: return rng();
  }
}

// an interval of one class aimed at the job's limits, placed after the cursor or at the end of time
struct IntervalDraw {
  uint64_t start = 0;
  uint64_t end = 0;
};

IntervalDraw draw_interval(std::mt19937_64& rng, const Job& job, bool recovery, uint64_t cursor,
                           uint64_t last_hold_end, bool high) {
  uint64_t length = 0;
  if (!recovery && rng() % 3 != 0) {
    const uint64_t around[] = {job.hold_min - 1, job.hold_min, job.hold_min + 1};
    length = around[rng() % 3];
  } else {
    length = rng() % 4 == 0 ? 1 + rng() % 1000000 : 1 + rng() % 200;
  }
  if (length == 0) {
    length = 1;
  }
  uint64_t start = 0;
  if (recovery && rng() % 2 == 0) {
    // just around the deadline of the last hold, or before its end
    const uint64_t deadline = deadline_of(last_hold_end, job.recovery_wait);
    switch (rng() % 4) {
      case 0: start = deadline; break;
      case 1: start = deadline == kEndOfTime ? deadline : deadline + 1; break;
      case 2: start = deadline == 0 ? 0 : deadline - 1; break;
      default: start = last_hold_end - std::min<uint64_t>(last_hold_end, rng() % 20); break;
    }
  } else if (high && rng() % 2 == 0) {
    start = kEndOfTime - std::min(length, kEndOfTime) - rng() % 3;
  } else {
    start = cursor + (rng() % 3 == 0 ? rng() % 50 : 0);
  }
  if (start > kEndOfTime - length) {
    if (start == kEndOfTime || rng() % 2 == 0) {
      start = kEndOfTime - length;
    } else {
      length = kEndOfTime - start;
    }
  }
  if (length == 0) {
    length = 1;
    start = kEndOfTime - 1;
  }
  return IntervalDraw{start, start + length};
}

Job random_job(std::mt19937_64& rng, uint16_t id) {
  Job job;
  job.id = id;
  job.pattern = rng() % 4 != 0;
  job.hold_min = pick_hold_min(rng);
  job.recovery_wait = pick_recovery_wait(rng);
  StreamBuilder stream(job, rng);
  const bool high = rng() % 4 == 0;
  uint64_t cursor = high ? kEndOfTime - (1ull << 30) - rng() % (1ull << 30) : rng() % 100000;
  uint64_t last_hold_end = cursor;
  const int blocks = 1 + static_cast<int>(rng() % 40);
  const int flag_percent = static_cast<int>(rng() % 60);
  const int recovery_percent = 20 + static_cast<int>(rng() % 60);
  int flag_run = 0;
  auto add_interval = [&](bool joined) {
    const bool recovery = static_cast<int>(rng() % 100) < recovery_percent;
    const IntervalDraw draw = draw_interval(rng, job, recovery, cursor, last_hold_end, high);
    stream.interval(recovery, draw.start, draw.end, joined);
    if (!recovery) {
      last_hold_end = draw.end;
    }
    cursor = draw.end;
  };
  for (int b = 0; b < blocks; ++b) {
    stream.start();
    const int intervals = static_cast<int>(rng() % 6);
    for (int i = 0; i < intervals; ++i) {
      add_interval(i == 0 && rng() % 4 == 0);
    }
    // flagged head blocks come in runs
    if (flag_run == 0 && static_cast<int>(rng() % 100) < flag_percent) {
      flag_run = 1 + static_cast<int>(rng() % 4);
    }
    if (flag_run > 0) {
      --flag_run;
      stream.rewind();
      if (rng() % 2 == 0) {
        add_interval(rng() % 3 == 0);
      }
    }
    stream.commit();
  }
  if (rng() % 2 == 0) {
    add_interval(rng() % 3 == 0);
  }
  stream.commit();
  return job;
}

Job directed_job(uint16_t id, bool pattern, uint64_t hold_min, uint64_t recovery_wait) {
  Job job;
  job.id = id;
  job.pattern = pattern;
  job.hold_min = hold_min;
  job.recovery_wait = recovery_wait;
  return job;
}

void directed_cases(Bench& bench) {
  std::mt19937_64 rng(11);
  Traffic full;
  bench.set_traffic(full);

  // the hold's last sample lasts past the next base, r below e
  {
    Job job = directed_job(1, true, 100, 0);
    StreamBuilder stream(job, rng);
    stream.start();
    stream.interval(false, 905, 1005);
    stream.commit();
    stream.start();
    stream.interval(true, 1000, 1050);
    stream.commit();
    stream.commit();
    bench.run(job);
  }

  // a short hold between a long hold and its recovery cancels it
  {
    Job job = directed_job(2, true, 100, 1000);
    StreamBuilder stream(job, rng);
    stream.start();
    stream.interval(false, 0, 200);
    stream.interval(false, 300, 310);
    stream.interval(true, 320, 330);
    stream.commit();
    stream.commit();
    bench.run(job);
  }

  // holds of T - 1 and T ending at the end of time, recovery across an order step-back
  for (const uint64_t hold_min : {uint64_t{200}, uint64_t{1}, kEndOfTime}) {
    for (const uint64_t length : {hold_min - 1, hold_min}) {
      if (length == 0) {
        continue;
      }
      for (const uint64_t wait : {uint64_t{0}, uint64_t{5}, kEndOfTime}) {
        Job job = directed_job(3, true, hold_min, wait);
        StreamBuilder stream(job, rng);
        stream.start();
        stream.interval(false, kEndOfTime - length, kEndOfTime);
        stream.commit();
        stream.start();
        stream.interval(true, kEndOfTime - length / 2 - 1, kEndOfTime - length / 2);
        stream.commit();
        stream.commit();
        bench.run(job);
      }
    }
  }

  // T of 0 makes every hold long, U of 0 needs the recovery by the hold's end
  {
    Job job = directed_job(4, true, 0, 0);
    StreamBuilder stream(job, rng);
    stream.start();
    stream.interval(false, 10, 11);
    stream.interval(true, 11, 12);
    stream.interval(false, 20, 21);
    stream.interval(true, 22, 23);
    stream.commit();
    stream.commit();
    bench.run(job);
  }

  // a long hold committed, a recovery restored and closed by the first flagged head, then a
  // second flagged head that must not take the episode back
  {
    Job job = directed_job(5, true, 50, 1000);
    StreamBuilder stream(job, rng);
    stream.start();
    stream.interval(false, 100, 200);
    stream.commit();
    stream.start();
    stream.interval(false, 300, 400);
    stream.rewind();
    stream.interval(true, 210, 300);
    stream.commit();
    stream.start();
    stream.interval(true, 500, 600);
    stream.rewind();
    stream.commit();
    stream.start();
    stream.interval(false, 700, 900, true);
    stream.rewind();
    stream.commit();
    stream.commit();
    bench.run(job);
  }

  // back-to-back markers, episodes and pulses, one item in and one output out per cycle
  for (const bool pattern : {true, false}) {
    Job job = directed_job(6, pattern, 10, kEndOfTime);
    StreamBuilder stream(job, rng);
    uint64_t time = 1000;
    for (int b = 0; b < 40; ++b) {
      stream.start();
      stream.interval(false, time, time + 20, b % 3 == 0);
      stream.interval(true, time + 20, time + 25);
      stream.interval(false, time + 25, time + 40);
      stream.interval(true, time + 40, time + 45);
      if (b % 4 == 3) {
        stream.rewind();
        stream.interval(true, time - 5, time);
      }
      stream.commit();
      time += 100;
    }
    stream.commit();
    bench.run(job);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 200;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 10);
  }
  if (const char* arg = context->commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }

  Bench bench(context.get(), seed);
  bench.reset();
  directed_cases(bench);
  for (int number = 0; number < jobs; ++number) {
    Traffic traffic;
    if (bench.rng()() % 5 != 0) {
      traffic.offer_percent = 10 + static_cast<int>(bench.rng()() % 91);
      traffic.ready_percent = 10 + static_cast<int>(bench.rng()() % 91);
    }
    bench.set_traffic(traffic);
    if (bench.rng()() % 20 == 0) {
      bench.run_phase_b();
    }
    bench.run(random_job(bench.rng(), static_cast<uint16_t>(bench.rng()())));
  }

  std::printf("pattern: %llu records (%llu episodes), %llu commits, %llu rewinds, "
              "%llu cycles with a record held back\n",
              static_cast<unsigned long long>(bench.records()),
              static_cast<unsigned long long>(bench.episodes()),
              static_cast<unsigned long long>(bench.commits()),
              static_cast<unsigned long long>(bench.rewinds()),
              static_cast<unsigned long long>(bench.stalled_records()));
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("pattern: %llu checks, %llu failed\n",
              static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
