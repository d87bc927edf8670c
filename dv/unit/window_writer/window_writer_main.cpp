#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <unordered_map>
#include <vector>

#include "Vtb_window_writer.h"
#include "verilated.h"

namespace {

constexpr uint64_t kWindowBytes = 16;
constexpr uint64_t kBeatBytes = 32;
constexpr uint64_t kMaxWindows = 0xffffffffull;
constexpr uint32_t kLowerStrobes = 0x0000ffffu;
constexpr uint32_t kUpperStrobes = 0xffff0000u;
constexpr int kMaxAckDelay = 40;
constexpr uint64_t kNoProgressCycles = 5000;
constexpr uint64_t kFailurePrintLimit = 20;
constexpr uint64_t kRoomWindows = 8;

struct Window {
  uint64_t start = 0;
  uint64_t end = 0;
};

// the writer's rules, written from the join's text
class WriterModel {
 public:
  enum class Outcome { kWrite, kDrop, kSpill, kIgnored };

  void start(uint64_t size) {
    capacity_ = std::min<uint64_t>(size / kWindowBytes, kMaxWindows);
    slots_.clear();
    spec_ = commit_ = Place{};
    final_overflow_ = false;
  }

  Outcome take(Window window, uint64_t* index, Window* written) {
    if (window.start < spec_.last_end) {
      window.start = spec_.last_end;
    }
    if (window.start >= window.end) {
      return Outcome::kDrop;
    }
    if (spec_.count >= capacity_) {
      spec_.overflow = true;
      return Outcome::kSpill;
    }
    if (final_overflow_) {
      return Outcome::kIgnored;
    }
    *index = spec_.count;
    *written = window;
    slots_.resize(spec_.count);
    slots_.push_back(window);
    ++spec_.count;
    spec_.last_end = window.end;
    return Outcome::kWrite;
  }

  void commit() {
    commit_ = spec_;
    if (spec_.overflow) {
      final_overflow_ = true;
    }
  }

  void rewind() { spec_ = commit_; }

  uint64_t committed() const { return commit_.count; }
  uint64_t room() const { return capacity_ - spec_.count; }
  uint64_t last_end() const { return spec_.last_end; }
  bool overflow() const { return final_overflow_; }
  const Window& slot(uint64_t index) const { return slots_[index]; }

 private:
  struct Place {
    uint64_t count = 0;
    uint64_t last_end = 0;
    bool overflow = false;
  };

  uint64_t capacity_ = 0;
  std::vector<Window> slots_;
  Place spec_;
  Place commit_;
  bool final_overflow_ = false;
};

struct Expected {
  uint64_t addr;
  uint32_t strb;
  Window window;
};

struct Step {
  enum Kind { kWindow, kCommit, kRewind } kind;
  Window window;
};

struct Job {
  bool phase_b = true;
  uint64_t base = 0;
  uint64_t size = 0;
  std::deque<Step> steps;
};

struct Traffic {
  int offer_percent = 70;
  int ready_percent = 60;
  int pulse_percent = 50;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(std::make_unique<Vtb_window_writer>(context)), rng_(seed) {}
  ~Bench() { top_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t windows_taken() const { return windows_taken_; }
  uint64_t last_take_cycle() const { return last_take_cycle_; }
  uint64_t spills() const { return spills_; }
  uint64_t clips() const { return clips_; }
  uint64_t drops() const { return drops_; }
  uint64_t final_overflows() const { return final_overflows_; }
  uint64_t rewinds() const { return rewinds_; }
  uint64_t commits_reported() const { return commits_reported_; }
  uint64_t commits_with_overflow() const { return commits_with_overflow_; }
  uint64_t room_reported() const { return room_reported_; }
  Vtb_window_writer* top() { return top_.get(); }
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
    top_->rst_ni = 0;
    quiet();
    for (int i = 0; i < 4; ++i) {
      clock();
    }
    top_->rst_ni = 1;
    acks_.clear();
    expected_.clear();
    last_ack_due_ = 0;
    clock();
  }

  // the front end starts a phase only once every write of the last one has its response
  void start_job(const Job& job) {
    ++job_number_;
    job_ = job;
    model_.start(job.size);
    memory_.clear();
    expected_.clear();
    res_held_ = false;
    pulse_ = Step::kWindow;
    top_->join_phase_b_i = job.phase_b;
    top_->join_base_i = job.base;
    top_->join_size_i = job.size;
    top_->job_start_i = 1;
    room_cleared_ = true;
    step();
    top_->job_start_i = 0;
    check(top_->windows_written_o == 0, "count cleared at job start", top_->windows_written_o);
    check(!top_->join_overflow_o, "overflow cleared at job start");
  }

  void add(const Step& step) { job_.steps.push_back(step); }

  bool run_to_idle(uint64_t limit) {
    const uint64_t start = cycle_;
    last_progress_ = cycle_;
    while (cycle_ - start < limit) {
      step();
      if (job_.steps.empty() && acks_.empty() && expected_.empty() && top_->idle_o) {
        finish_checks();
        return true;
      }
      if (cycle_ - last_progress_ > kNoProgressCycles) {
        check(false, "no progress", cycle_ - last_progress_);
        return false;
      }
    }
    check(false, "did not reach idle", limit);
    return false;
  }

  // runs a number of cycles without draining, for a job start under traffic
  void run_cycles(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      step();
    }
  }

  void step() {
    drive();
    top_->clk_i = 0;
    top_->eval();
    sample();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    check_state();
  }

 private:
  int percent() { return static_cast<int>(rng_() % 100); }

  void quiet() {
    top_->job_start_i = 0;
    top_->res_valid_i = 0;
    top_->res_commit_i = 0;
    top_->res_rewind_i = 0;
    top_->wr_ready_i = 0;
    top_->ack_valid_i = 0;
  }

  void clock() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void drive() {
    top_->res_valid_i = 0;
    top_->res_commit_i = 0;
    top_->res_rewind_i = 0;
    if (!job_.steps.empty()) {
      const Step& next = job_.steps.front();
      if (next.kind == Step::kWindow) {
        if (res_held_ || percent() < traffic_.offer_percent) {
          res_held_ = true;
          top_->res_valid_i = 1;
          top_->res_start_i = next.window.start;
          top_->res_end_i = next.window.end;
          top_->res_count_i = static_cast<uint32_t>(rng_());
        }
      } else if (percent() < traffic_.pulse_percent) {
        if (next.kind == Step::kCommit) {
          top_->res_commit_i = 1;
        } else {
          top_->res_rewind_i = 1;
        }
      }
    }
    top_->wr_ready_i = percent() < traffic_.ready_percent;
    top_->ack_valid_i = !acks_.empty() && acks_.front() <= cycle_;
  }

  void sample() {
    // command held while the client register is busy
    if (held_valid_) {
      check(top_->wr_valid_o, "command dropped before taken");
      if (top_->wr_valid_o) {
        bool same = top_->wr_addr_o == held_addr_ && top_->wr_strb_o == held_strb_;
        for (int w = 0; w < 8; ++w) {
          same = same && top_->wr_data_o[w] == held_data_[w];
        }
        check(same, "command changed before taken", top_->wr_addr_o);
      }
    }
    held_valid_ = top_->wr_valid_o && !top_->wr_ready_i;
    held_addr_ = top_->wr_addr_o;
    held_strb_ = top_->wr_strb_o;
    std::memcpy(held_data_, top_->wr_data_o.data(), sizeof(held_data_));

    // The writer acts on a pulse a cycle after it, before any later window, and reports the
    // commit to the reorder unit in that cycle with the overflow it leaves.
    check(top_->commit_done_o == (pulse_ == Step::kCommit), "commit reported as it is applied",
          top_->commit_done_o);
    if (pulse_ == Step::kCommit) {
      const bool was_final = model_.overflow();
      model_.commit();
      if (model_.overflow() && !was_final) {
        ++final_overflows_;
      }
      check(top_->commit_overflow_o == model_.overflow(), "overflow reported with the commit",
            top_->commit_overflow_o);
      ++commits_reported_;
      commits_with_overflow_ += model_.overflow() ? 1 : 0;
    } else if (pulse_ == Step::kRewind) {
      model_.rewind();
      ++rewinds_;
    }
    pulse_ = Step::kWindow;
    wrote_ = false;
    const bool window_offered = top_->res_valid_i && top_->res_ready_o;
    const bool pulse_offered = top_->res_commit_i || top_->res_rewind_i;
    quiet_cycles_ = (window_offered || pulse_offered) ? 0 : quiet_cycles_ + 1;

    if (top_->ack_valid_i) {
      acks_.pop_front();
      last_progress_ = cycle_;
    }

    if (top_->wr_valid_o && top_->wr_ready_i) {
      take_write();
    }

    // outside the b phase the merge's windows go to the result ring
    if (!job_.phase_b) {
      check(!top_->res_ready_o, "window taken outside the b phase");
    }
    if (top_->res_valid_i && (top_->res_ready_o || !job_.phase_b)) {
      check(!top_->res_commit_i && !top_->res_rewind_i, "bench drove a pulse with a window");
      take_window(job_.steps.front().window);
      job_.steps.pop_front();
      res_held_ = false;
      last_progress_ = cycle_;
    } else if (top_->res_commit_i || top_->res_rewind_i) {
      if (job_.phase_b) {
        pulse_ = top_->res_commit_i ? Step::kCommit : Step::kRewind;
      }
      job_.steps.pop_front();
      last_progress_ = cycle_;
    }

    // the room as the placing stage holds it, before the window taken now
    room_before_ = room_now_;
    room_now_ = model_.room() + (wrote_ ? 1 : 0);
  }

  void take_window(const Window& window) {
    ++windows_taken_;
    last_take_cycle_ = cycle_;
    if (!job_.phase_b) {
      return;
    }
    uint64_t index = 0;
    Window written;
    const bool clipped = window.start < model_.last_end();
    switch (model_.take(window, &index, &written)) {
      case WriterModel::Outcome::kWrite: {
        clips_ += clipped ? 1 : 0;
        const uint64_t addr = job_.base + index * kWindowBytes;
        expected_.push_back({addr & ~(kBeatBytes - 1),
                             (addr & kWindowBytes) ? kUpperStrobes : kLowerStrobes, written});
        wrote_ = true;
        break;
      }
      case WriterModel::Outcome::kDrop:
        ++drops_;
        break;
      case WriterModel::Outcome::kSpill:
        ++spills_;
        break;
      default:
        break;
    }
  }

  void take_write() {
    last_progress_ = cycle_;
    const uint64_t due = std::max<uint64_t>(last_ack_due_ + 1,
                                            cycle_ + 1 + rng_() % kMaxAckDelay);
    acks_.push_back(due);
    last_ack_due_ = due;
    check(!expected_.empty(), "window write not expected", top_->wr_addr_o);
    if (expected_.empty()) {
      return;
    }
    const Expected want = expected_.front();
    expected_.pop_front();
    check(top_->wr_addr_o == want.addr, "window write address", top_->wr_addr_o);
    check(top_->wr_strb_o == want.strb, "window write strobes", top_->wr_strb_o);
    const int word = want.strb == kUpperStrobes ? 4 : 0;
    const uint64_t start = static_cast<uint64_t>(top_->wr_data_o[word]) |
                           (static_cast<uint64_t>(top_->wr_data_o[word + 1]) << 32);
    const uint64_t end = static_cast<uint64_t>(top_->wr_data_o[word + 2]) |
                         (static_cast<uint64_t>(top_->wr_data_o[word + 3]) << 32);
    check(start == want.window.start && end == want.window.end, "window write data", start);
    // bytes of the beat as memory sees them
    for (int byte = 0; byte < 32; ++byte) {
      if ((top_->wr_strb_o >> byte) & 1u) {
        const uint32_t word_bits = top_->wr_data_o[byte / 4];
        memory_[top_->wr_addr_o + static_cast<uint64_t>(byte)] =
            static_cast<uint8_t>(word_bits >> (8 * (byte % 4)));
      }
    }
  }

  void check_state() {
    check(top_->windows_written_o == static_cast<uint32_t>(model_.committed()), "windows written",
          top_->windows_written_o);
    check(top_->join_overflow_o == model_.overflow(), "join overflow", top_->join_overflow_o);
    // room is registered from the placing stage, which acts a cycle after a window is taken
    if (room_cleared_) {
      check(!top_->room_o, "room cleared at job start");
      room_cleared_ = false;
    } else {
      check(top_->room_o == (room_before_ >= kRoomWindows), "room", room_before_);
      room_reported_ += top_->room_o ? 1 : 0;
    }
    if (top_->idle_o) {
      check(acks_.empty() && !top_->wr_valid_o, "idle with a write outstanding", acks_.size());
    }
    // with no window or pulse in the last two cycles nothing waits for the placing stage
    if (quiet_cycles_ >= 2 && acks_.empty() && !top_->wr_valid_o) {
      check(top_->idle_o, "not idle with nothing pending", quiet_cycles_);
    }
  }

  uint64_t read64(uint64_t addr) const {
    uint64_t value = 0;
    for (int byte = 7; byte >= 0; --byte) {
      const auto found = memory_.find(addr + static_cast<uint64_t>(byte));
      value = (value << 8) | (found == memory_.end() ? 0xeeu : found->second);
    }
    return value;
  }

  // what software reads back, the committed windows in order at their places
  void finish_checks() {
    if (!job_.phase_b) {
      check(memory_.empty(), "window written outside the b phase", memory_.size());
      return;
    }
    const uint64_t count = model_.committed();
    for (uint64_t i = 0; i < count; ++i) {
      const uint64_t addr = job_.base + i * kWindowBytes;
      const Window& want = model_.slot(i);
      check(read64(addr) == want.start && read64(addr + 8) == want.end,
            "committed window in memory", i);
    }
    for (const auto& entry : memory_) {
      check(entry.first >= job_.base && entry.first - job_.base < job_.size,
            "write outside the join area", entry.first);
    }
  }

  std::unique_ptr<Vtb_window_writer> top_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  Job job_;
  WriterModel model_;
  std::deque<Expected> expected_;
  std::deque<uint64_t> acks_;
  std::unordered_map<uint64_t, uint8_t> memory_;
  uint64_t last_ack_due_ = 0;
  bool res_held_ = false;
  Step::Kind pulse_ = Step::kWindow;
  bool held_valid_ = false;
  uint64_t held_addr_ = 0;
  uint32_t held_strb_ = 0;
  uint32_t held_data_[8] = {};
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t job_number_ = 0;
  uint64_t windows_taken_ = 0;
  uint64_t last_take_cycle_ = 0;
  uint64_t spills_ = 0;
  uint64_t clips_ = 0;
  uint64_t drops_ = 0;
  uint64_t final_overflows_ = 0;
  uint64_t rewinds_ = 0;
  uint64_t commits_reported_ = 0;
  uint64_t commits_with_overflow_ = 0;
  bool wrote_ = false;
  bool room_cleared_ = false;
  uint64_t quiet_cycles_ = 0;
  uint64_t room_now_ = 0;
  uint64_t room_before_ = 0;
  uint64_t room_reported_ = 0;
};

Step window(uint64_t start, uint64_t end) { return {Step::kWindow, {start, end}}; }
Step commit() { return {Step::kCommit, {}}; }
Step rewind() { return {Step::kRewind, {}}; }

Job area(uint64_t base, uint64_t windows) {
  Job job;
  job.base = base;
  job.size = windows * kWindowBytes;
  return job;
}

void run(Bench& bench, const Job& job, const std::vector<Step>& steps) {
  bench.start_job(job);
  for (const Step& step : steps) {
    bench.add(step);
  }
  bench.run_to_idle(200'000);
}

void directed_cases(Bench& bench) {
  const uint64_t base = 0x0000'0040'0000'0000ull;

  // an overlapping window is clipped to the previous end, one inside it is dropped
  run(bench, area(base, 8),
      {window(10, 20), window(15, 30), window(22, 28), window(30, 30), window(40, 35), commit()});
  bench.check(bench.top()->windows_written_o == 2, "clip and drop count",
              bench.top()->windows_written_o);

  // a rewind restores the previous end used for the clip
  run(bench, area(base, 8),
      {window(10, 20), commit(), window(30, 40), rewind(), window(15, 35), commit()});
  bench.check(bench.top()->windows_written_o == 2, "rewound window replaced",
              bench.top()->windows_written_o);

  // with room for four, a flagged block's fifth window must not end the job
  run(bench, area(base + 0x100, 4),
      {window(0, 10), window(20, 30), window(40, 50), commit(), window(60, 70), window(80, 90),
       rewind(), window(100, 110), commit()});
  bench.check(bench.top()->windows_written_o == 4 && !bench.top()->join_overflow_o,
              "rewound overflow cleared", bench.top()->windows_written_o);

  // the same fifth window in a block that commits is final, and nothing more is written
  run(bench, area(base + 0x100, 4),
      {window(0, 10), window(20, 30), window(40, 50), window(60, 70), commit(), window(80, 90),
       commit(), window(100, 110), rewind(), window(120, 130), commit()});
  bench.check(bench.top()->windows_written_o == 4 && bench.top()->join_overflow_o,
              "final overflow", bench.top()->windows_written_o);

  // an empty area overflows on its first window, a dropped one does not count
  run(bench, area(base, 0), {window(5, 5), commit()});
  bench.check(!bench.top()->join_overflow_o, "dropped window into an empty area");
  run(bench, area(base, 0), {window(5, 6), commit()});
  bench.check(bench.top()->join_overflow_o, "window into an empty area");

  // the end of time and an area beyond the count's reach
  Job wide = area(0x7fff'fff0'0000'0000ull, 0);
  wide.size = 0x0000'0100'0000'0000ull;
  run(bench, wide, {window(0xfffffffffffffff0ull, ~0ull), window(1, ~0ull), commit()});
  bench.check(bench.top()->windows_written_o == 1 && !bench.top()->join_overflow_o,
              "wide area", bench.top()->windows_written_o);

  // a plain job writes nothing, whatever the merge sends
  Job plain = area(base, 8);
  plain.phase_b = false;
  run(bench, plain, {window(10, 20), commit(), window(30, 40), rewind()});
  bench.check(bench.top()->windows_written_o == 0, "plain job count",
              bench.top()->windows_written_o);
}

// sorted windows with the steps back that an ORDER block or a bad header allows
std::vector<Step> random_stream(Bench& bench, int blocks) {
  auto& rng = bench.rng();
  std::vector<Step> steps;
  uint64_t time = rng() % 4 == 0 ? ~0ull - (rng() % 100000) : rng() % 1000;
  for (int block = 0; block < blocks; ++block) {
    const int windows = static_cast<int>(rng() % 5);
    for (int i = 0; i < windows; ++i) {
      const int kind = static_cast<int>(rng() % 100);
      uint64_t start;
      uint64_t end;
      if (kind < 12) {
        start = time - std::min<uint64_t>(time, rng() % 60);
        end = start + rng() % 80;
      } else if (kind < 16) {
        start = time + rng() % 20;
        end = start - std::min<uint64_t>(start, rng() % 3);
      } else {
        start = time + 1 + rng() % 50;
        end = start + 1 + rng() % 50;
      }
      if (end < start && kind >= 16) {
        end = ~0ull;
      }
      if (start < time && rng() % 2 == 0) {
        time = std::max(time, end);
      } else if (end > time) {
        time = end;
      }
      steps.push_back(window(start, end));
    }
    steps.push_back(rng() % 100 < 78 ? commit() : rewind());
  }
  return steps;
}

void random_jobs(Bench& bench, int jobs) {
  auto& rng = bench.rng();
  for (int number = 0; number < jobs; ++number) {
    Traffic traffic;
    traffic.offer_percent = 20 + static_cast<int>(rng() % 81);
    traffic.ready_percent = 10 + static_cast<int>(rng() % 91);
    traffic.pulse_percent = 20 + static_cast<int>(rng() % 81);
    bench.set_traffic(traffic);
    Job job;
    job.phase_b = rng() % 16 != 0;
    job.base = rng() & 0x0000'0fff'ffff'ffe0ull;
    if (rng() % 4 == 0) {
      job.base |= 0xffff'0000'0000'0000ull;
    }
    const int size_kind = static_cast<int>(rng() % 10);
    uint64_t windows;
    if (size_kind < 6) {
      windows = rng() % 24;
    } else if (size_kind < 9) {
      windows = rng() % 400;
    } else {
      windows = 1ull << (32 + rng() % 8);
    }
    job.size = windows * kWindowBytes;
    const std::vector<Step> steps = random_stream(bench, 5 + static_cast<int>(rng() % 60));
    bench.start_job(job);
    for (const Step& step : steps) {
      bench.add(step);
    }
    bench.run_to_idle(400'000);
  }
}

// one window per cycle when the dma client is always free
void rate_case(Bench& bench) {
  Traffic traffic;
  traffic.offer_percent = 100;
  traffic.ready_percent = 100;
  traffic.pulse_percent = 100;
  bench.set_traffic(traffic);
  Job job = area(0x0000'0050'0000'0000ull, 5000);
  bench.start_job(job);
  for (int i = 0; i < 4000; ++i) {
    bench.add(window(100ull * i, 100ull * i + 50));
  }
  bench.add(commit());
  const uint64_t start = bench.cycle();
  const uint64_t taken = bench.windows_taken();
  bench.run_to_idle(100'000);
  const double cycles = static_cast<double>(bench.last_take_cycle() - start + 1);
  const double rate = static_cast<double>(bench.windows_taken() - taken) / cycles;
  std::printf("rate: %.3f windows per cycle\n", rate);
  bench.check(rate >= 0.99, "window rate below one per cycle", static_cast<uint64_t>(rate * 1000));
}

// an abort rolls back the head block's windows, and the next phase starts once all is written
void abort_case(Bench& bench) {
  Traffic traffic;
  bench.set_traffic(traffic);
  for (int round = 0; round < 20; ++round) {
    Job job = area(0x0000'0060'0000'0000ull, 6);
    bench.start_job(job);
    bench.add(window(10, 20));
    bench.add(window(30, 40));
    bench.add(commit());
    bench.add(window(50, 60));
    bench.add(window(70, 80));
    bench.add(window(90, 100));
    bench.add(window(110, 120));
    bench.add(window(130, 140));
    bench.run_cycles(5 + round);
    bench.add(rewind());
    bench.run_to_idle(10'000);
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
  directed_cases(bench);
  abort_case(bench);
  random_jobs(bench, jobs);
  rate_case(bench);

  std::printf("window writer: %llu windows, %llu clipped, %llu dropped, %llu past the area, "
              "%llu final overflows, %llu rewinds\n",
              static_cast<unsigned long long>(bench.windows_taken()),
              static_cast<unsigned long long>(bench.clips()),
              static_cast<unsigned long long>(bench.drops()),
              static_cast<unsigned long long>(bench.spills()),
              static_cast<unsigned long long>(bench.final_overflows()),
              static_cast<unsigned long long>(bench.rewinds()));
  std::printf("window writer: %llu commits reported, %llu of them with a final overflow, room in %llu "
              "cycles\n",
              static_cast<unsigned long long>(bench.commits_reported()),
              static_cast<unsigned long long>(bench.commits_with_overflow()),
              static_cast<unsigned long long>(bench.room_reported()));
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  std::printf("window_writer: %llu checks, %llu failed\n",
              static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
