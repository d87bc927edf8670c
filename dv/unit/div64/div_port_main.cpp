#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_div_port.h"
#include "verilated.h"

namespace {

constexpr int kRequesters = 8;
// transfer to response with the divider free: held request, divider, response register
constexpr uint64_t kLoneLatency = 67;
constexpr uint64_t kLoneShortLatency = 20;
constexpr uint64_t kLoneSmallLatency = 11;
// request and grant registers ahead of the transfer
constexpr uint64_t kLoneGrantLatency = 2;
// a transfer can wait behind one full division of another requester
constexpr uint64_t kMaxLatency = kLoneLatency + 65;
// divider cycles per short division, start cycle included
constexpr uint64_t kShortOccupancy = 18;
constexpr int kShortBits = 17;
constexpr int kSmallBits = 8;
constexpr uint64_t kWatchdogCycles = 400;

struct Division {
  uint64_t dividend;
  uint64_t divisor;
};

enum class Phase { Idle, Requesting, Waiting };

struct Requester {
  std::deque<Division> queue;
  Phase phase = Phase::Idle;
  Division current{0, 1};
  int gap = 0;
  int grants_to_others = 0;
  uint64_t requested_cycle = 0;
  uint64_t granted_cycle = 0;
  bool alone = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_div_port(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, uint64_t detail) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 20) {
        std::printf("FAIL cycle %llu: %s (0x%llx)\n", static_cast<unsigned long long>(cycle_), what,
                    static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->req_valid_i = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  void enqueue(int requester, uint64_t dividend, uint64_t divisor) {
    requesters_[requester].queue.push_back({dividend, divisor});
    ++queued_;
  }

  void add_corner_cases() {
    const uint64_t ones = ~0ull;
    std::vector<Division> corners = {
        {0, 1},     {1, 1},          {ones, 1},       {ones, ones},     {ones - 1, ones},
        {ones, 2},  {5, 7},          {7, 5},          {1, ones},        {1ull << 63, 1},
        {0, 0},     {ones, 0},       {ones, 1ull << 32}, {12345678901234567ull, 1000},
    };
    // quotients on both sides of 2^8 and 2^17, where the shorter divisions start
    for (uint64_t divisor : {1ull, 3ull, 1000ull, (1ull << 47) - 1}) {
      for (int bits : {kSmallBits, kShortBits}) {
        const uint64_t limit = divisor << bits;
        corners.push_back({limit - 1, divisor});
        corners.push_back({limit, divisor});
        corners.push_back({limit + divisor - 1, divisor});
      }
    }
    int next = 0;
    for (const Division& division : corners) {
      enqueue(next, division.dividend, division.divisor);
      next = (next + 1) % kRequesters;
    }
  }

  uint64_t random_operand() {
    const unsigned bits = 1 + static_cast<unsigned>(rng_() % 64);
    uint64_t value = rng_();
    if (bits < 64) value &= (1ull << bits) - 1;
    return value;
  }

  void add_random(int count) {
    for (int i = 0; i < count; ++i) {
      uint64_t divisor = random_operand();
      if (divisor == 0) divisor = 1;
      enqueue(static_cast<int>(rng_() % kRequesters), random_operand(), divisor);
    }
  }

  // one requester at a time, so every division finds the divider free
  void add_lone(int count) {
    const int requester = static_cast<int>(rng_() % kRequesters);
    for (int i = 0; i < count; ++i) {
      const uint64_t divisor = 1 + (rng_() >> 20);
      switch (i % 3) {
        case 0: enqueue(requester, divisor * (rng_() % 256) + rng_() % divisor, divisor); break;
        case 1: enqueue(requester, divisor * (rng_() % 4096) + rng_() % divisor, divisor); break;
        default: enqueue(requester, random_operand(), random_operand() | 1); break;
      }
    }
  }

  // quotients from 2^8 to 2^12, each taking the 17-step division
  void add_short(int count) {
    for (int i = 0; i < count; ++i) {
      const uint64_t divisor = 1 + (rng_() >> 20);
      enqueue(i % kRequesters, divisor * (256 + rng_() % 3840) + rng_() % divisor, divisor);
    }
  }

  // busy sets every gap to zero so all requesters contend; withdraw lets a waiting request
  // drop, as a lane does on an abort
  void run(bool busy, bool withdraw = false, uint64_t cycle_limit = ~0ull) {
    uint64_t quiet = 0;
    const uint64_t stop = cycle_limit == ~0ull ? ~0ull : cycle_ + cycle_limit;
    while (completed_ < queued_ && cycle_ < stop) {
      drive(busy, withdraw);
      observe_grants(top_->req_ready_o, top_->req_valid_i);
      tick();
      observe_responses();
      if (granted_this_cycle_ || responded_this_cycle_) {
        quiet = 0;
      } else if (++quiet > kWatchdogCycles) {
        check(false, "watchdog: no grant or response", quiet);
        return;
      }
    }
  }

  void abandon() {
    for (Requester& requester : requesters_) {
      queued_ -= requester.queue.size() + (requester.phase != Phase::Idle ? 1 : 0);
      requester = Requester();
    }
  }

  // a batch of short divisions from every requester keeps the divider busy back to back
  void measure_saturation(int count) {
    const uint64_t start = cycle_;
    const uint64_t done = completed_;
    add_short(count);
    run(true);
    const uint64_t cycles = cycle_ - start;
    std::printf("div_port: %llu short divisions in %llu cycles\n",
                static_cast<unsigned long long>(completed_ - done),
                static_cast<unsigned long long>(cycles));
    check(cycles <= kShortOccupancy * static_cast<uint64_t>(count) + kLoneShortLatency + 4,
          "saturated divider left idle", cycles);
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }
  uint64_t withdrawn() const { return withdrawn_; }
  uint64_t lone() const { return lone_; }
  uint64_t lone_small() const { return lone_small_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  void set_word(VlWide<16>& wide, int index, uint64_t value) {
    wide[2 * index] = static_cast<uint32_t>(value);
    wide[2 * index + 1] = static_cast<uint32_t>(value >> 32);
  }

  void drive(bool busy, bool withdraw) {
    uint32_t valid = 0;
    int active = 0;
    for (const Requester& requester : requesters_) {
      if (requester.phase != Phase::Idle || !requester.queue.empty()) ++active;
    }
    for (int i = 0; i < kRequesters; ++i) {
      Requester& requester = requesters_[i];
      if (requester.phase == Phase::Idle && !requester.queue.empty()) {
        if (requester.gap > 0 && !busy) {
          --requester.gap;
        } else {
          requester.current = requester.queue.front();
          requester.queue.pop_front();
          requester.phase = Phase::Requesting;
          requester.grants_to_others = 0;
          requester.requested_cycle = cycle_;
          requester.alone = false;
        }
      }
      if (requester.phase == Phase::Requesting && withdraw && rng_() % 512 == 0) {
        requester.phase = Phase::Idle;
        ++completed_;
        ++withdrawn_;
      }
      if (requester.phase == Phase::Requesting) {
        valid |= 1u << i;
        set_word(top_->dividend_i, i, requester.current.dividend);
        set_word(top_->divisor_i, i, requester.current.divisor);
      } else {
        set_word(top_->dividend_i, i, rng_());
        set_word(top_->divisor_i, i, rng_());
      }
    }
    divider_free_ = active <= 1 && !divider_busy_;
    top_->req_valid_i = valid;
    top_->eval();
  }

  void observe_grants(uint32_t ready, uint32_t valid) {
    granted_this_cycle_ = (ready & valid) != 0;
    check((ready & (ready - 1)) == 0, "more than one grant", ready);
    for (int i = 0; i < kRequesters; ++i) {
      Requester& requester = requesters_[i];
      if (requester.phase != Phase::Requesting) continue;
      if (ready & (1u << i)) {
        check(requester.grants_to_others <= kRequesters - 1, "requester starved beyond one round",
              requester.grants_to_others);
        requester.phase = Phase::Waiting;
        requester.granted_cycle = cycle_;
        requester.alone = divider_free_;
        if (requester.alone) {
          check(cycle_ - requester.requested_cycle <= kLoneGrantLatency, "lone grant latency",
                cycle_ - requester.requested_cycle);
        }
        divider_busy_ = true;
      } else if (ready != 0 && (ready & valid) != 0) {
        ++requester.grants_to_others;
      }
    }
  }

  void observe_responses() {
    const uint32_t response = top_->rsp_valid_o;
    responded_this_cycle_ = response != 0;
    if (response == 0) return;
    divider_busy_ = false;
    for (const Requester& requester : requesters_) {
      if (requester.phase == Phase::Waiting) divider_busy_ = true;
    }
    check((response & (response - 1)) == 0, "more than one response", response);
    const uint64_t quotient = top_->quotient_o;
    const uint64_t remainder = top_->remainder_o;
    for (int i = 0; i < kRequesters; ++i) {
      if (!(response & (1u << i))) continue;
      Requester& requester = requesters_[i];
      check(requester.phase == Phase::Waiting, "response without a transfer", i);
      if (requester.phase != Phase::Waiting) continue;
      const Division& division = requester.current;
      const bool by_zero = division.divisor == 0;
      const uint64_t want_quotient = by_zero ? ~0ull : division.dividend / division.divisor;
      const uint64_t want_remainder = by_zero ? division.dividend : division.dividend % division.divisor;
      check(quotient == want_quotient, "quotient", division.dividend);
      check(remainder == want_remainder, "remainder", division.dividend);
      const uint64_t latency = cycle_ - requester.granted_cycle;
      check(latency <= kMaxLatency, "response latency", latency);
      const bool short_quotient = !by_zero && (division.dividend >> kShortBits) < division.divisor;
      const bool small_quotient = !by_zero && (division.dividend >> kSmallBits) < division.divisor;
      if (requester.alone) {
        ++lone_;
        const uint64_t bound =
            small_quotient ? kLoneSmallLatency : short_quotient ? kLoneShortLatency : kLoneLatency;
        check(latency <= bound, "lone division latency", latency);
        if (small_quotient) ++lone_small_;
      }
      requester.phase = Phase::Idle;
      requester.gap = static_cast<int>(rng_() % 8);
      ++completed_;
    }
    // the remaining waiter, if any, keeps the divider busy
    divider_busy_ = false;
    for (const Requester& requester : requesters_) {
      if (requester.phase == Phase::Waiting) divider_busy_ = true;
    }
  }

  Vtb_div_port* top_;
  std::mt19937_64 rng_;
  Requester requesters_[kRequesters];
  uint64_t cycle_ = 0;
  uint64_t queued_ = 0;
  uint64_t completed_ = 0;
  uint64_t withdrawn_ = 0;
  uint64_t lone_ = 0;
  uint64_t lone_small_ = 0;
  bool granted_this_cycle_ = false;
  bool responded_this_cycle_ = false;
  bool divider_free_ = false;
  bool divider_busy_ = false;
  int checks_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int divisions = 20000;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("divisions=")) {
    if (arg[0]) divisions = std::atoi(arg + 11);
  }

  Bench bench(&context, seed);
  bench.reset();

  // corners, lone divisions, then all requesters contending, then gaps and withdrawals
  bench.add_corner_cases();
  bench.run(false);
  bench.add_lone(200);
  bench.run(false);
  bench.add_random(divisions / 2);
  bench.run(true);
  bench.add_random(divisions / 2);
  bench.run(false, true);
  bench.measure_saturation(800);

  // reset in mid-division, then the corners again
  bench.add_random(64);
  bench.run(true, false, 45);
  bench.abandon();
  bench.reset();
  bench.add_corner_cases();
  bench.run(false);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  const bool passed = bench.failed() == 0 && bench.checks() > 0 && bench.lone_small() > 0;
  std::printf("div_port: %llu requests withdrawn, %llu divisions timed alone, %llu of them below 2^8\n",
              static_cast<unsigned long long>(bench.withdrawn()), static_cast<unsigned long long>(bench.lone()),
              static_cast<unsigned long long>(bench.lone_small()));
  std::printf("div_port: %d checks, %d failed\n", bench.checks(), bench.failed());
  return passed ? 0 : 1;
}
