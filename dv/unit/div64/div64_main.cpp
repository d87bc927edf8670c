#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_div64.h"
#include "verilated.h"

namespace {

constexpr int kRequesters = 4;
constexpr uint64_t kMaxLatency = 66;
// a quotient below 2^17 skips the upper 47 steps
constexpr int kShortBits = 17;
constexpr uint64_t kMaxShortLatency = 18;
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
  uint64_t granted_cycle = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_div64(context)), rng_(seed) {}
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

  // spreads corner cases over every requester
  void add_corner_cases() {
    const uint64_t ones = ~0ull;
    std::vector<Division> corners = {
        {0, 1},          {1, 1},          {ones, 1},        {ones, ones},       {ones - 1, ones},
        {ones, ones - 1}, {ones, 2},       {ones, 3},        {5, 7},             {7, 5},
        {1, ones},       {0, ones},       {1ull << 63, 1},  {1ull << 63, 2},    {1ull << 63, 1ull << 63},
        {(1ull << 63) - 1, 1ull << 63},   {ones, 1ull << 32}, {1ull << 32, (1ull << 32) + 1},
        {12345678901234567ull, 1000},    {0, 0},          {ones, 0},         {0x123456789abcdefull, 0},     {ones, 0x5555555555555555ull}, {ones, 0xAAAAAAAAAAAAAAAAull},
    };
    for (unsigned shift = 0; shift < 64; ++shift) {
      corners.push_back({ones, 1ull << shift});
      corners.push_back({1ull << shift, 1ull << (63 - shift)});
      corners.push_back({(1ull << shift) - 1 + (1ull << shift), 1ull << shift});
    }
    // quotients on both sides of 2^17, where the short division starts
    for (uint64_t divisor : {1ull, 2ull, 3ull, 1000ull, 0x7fffull, (1ull << 46) + 5, (1ull << 47) - 1}) {
      const uint64_t limit = divisor << kShortBits;
      corners.push_back({limit - 1, divisor});
      corners.push_back({limit, divisor});
      corners.push_back({limit + divisor - 1, divisor});
      corners.push_back({limit - divisor, divisor});
    }
    corners.push_back({ones, ones >> kShortBits});
    corners.push_back({ones, (ones >> kShortBits) + 1});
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

  // busy sets every gap to zero so all requesters contend
  void run(bool busy, uint64_t cycle_limit = ~0ull) {
    uint64_t quiet = 0;
    const uint64_t stop = cycle_limit == ~0ull ? ~0ull : cycle_ + cycle_limit;
    while (completed_ < queued_ && cycle_ < stop) {
      drive(busy);
      const uint32_t ready = top_->req_ready_o;
      const uint32_t valid = top_->req_valid_i;
      observe_grants(ready, valid);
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

  // drops every request in flight, as a reset of the requesters would
  void abandon() {
    for (Requester& requester : requesters_) {
      queued_ -= requester.queue.size() + (requester.phase != Phase::Idle ? 1 : 0);
      requester = Requester();
    }
  }

  int checks() const { return checks_; }
  uint64_t short_divisions() const { return short_divisions_; }
  int failed() const { return failed_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  void set_word(VlWide<8>& wide, int index, uint64_t value) {
    wide[2 * index] = static_cast<uint32_t>(value);
    wide[2 * index + 1] = static_cast<uint32_t>(value >> 32);
  }

  void drive(bool busy) {
    uint32_t valid = 0;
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
        }
      }
      if (requester.phase == Phase::Requesting) {
        valid |= 1u << i;
        set_word(top_->dividend_i, i, requester.current.dividend);
        set_word(top_->divisor_i, i, requester.current.divisor);
      } else {
        // idle inputs carry noise that must be ignored
        set_word(top_->dividend_i, i, rng_());
        set_word(top_->divisor_i, i, rng_());
      }
    }
    top_->req_valid_i = valid;
    top_->eval();
  }

  void observe_grants(uint32_t ready, uint32_t valid) {
    granted_this_cycle_ = ready != 0;
    check((ready & ~valid) == 0, "grant to a requester without a request", ready);
    check((ready & (ready - 1)) == 0, "more than one grant", ready);
    if (ready == 0) return;
    for (int i = 0; i < kRequesters; ++i) {
      Requester& requester = requesters_[i];
      if (ready & (1u << i)) {
        check(requester.grants_to_others <= kRequesters - 1, "requester starved beyond one round",
              requester.grants_to_others);
        requester.phase = Phase::Waiting;
        requester.granted_cycle = cycle_;
      } else if (requester.phase == Phase::Requesting) {
        ++requester.grants_to_others;
      }
    }
  }

  void observe_responses() {
    const uint32_t response = top_->rsp_valid_o;
    responded_this_cycle_ = response != 0;
    if (response == 0) return;
    check((response & (response - 1)) == 0, "more than one response", response);
    const uint64_t quotient = top_->quotient_o;
    const uint64_t remainder = top_->remainder_o;
    for (int i = 0; i < kRequesters; ++i) {
      if (!(response & (1u << i))) continue;
      Requester& requester = requesters_[i];
      check(requester.phase == Phase::Waiting, "response without a granted request", i);
      if (requester.phase != Phase::Waiting) continue;
      const Division& division = requester.current;
      // a zero divisor is answered with an all-ones quotient and the dividend as remainder
      const bool by_zero = division.divisor == 0;
      const uint64_t want_quotient = by_zero ? ~0ull : division.dividend / division.divisor;
      const uint64_t want_remainder = by_zero ? division.dividend : division.dividend % division.divisor;
      check(quotient == want_quotient, "quotient", division.dividend);
      check(remainder == want_remainder, "remainder", division.dividend);
      if (quotient != want_quotient || remainder != want_remainder) {
        if (failed_ <= 20) {
          std::printf("  %llu / %llu: want %llu r %llu, got %llu r %llu\n",
                      static_cast<unsigned long long>(division.dividend),
                      static_cast<unsigned long long>(division.divisor),
                      static_cast<unsigned long long>(want_quotient),
                      static_cast<unsigned long long>(want_remainder),
                      static_cast<unsigned long long>(quotient), static_cast<unsigned long long>(remainder));
        }
      }
      check(cycle_ - requester.granted_cycle <= kMaxLatency, "response latency",
            cycle_ - requester.granted_cycle);
      if (!by_zero && (division.dividend >> kShortBits) < division.divisor) {
        ++short_divisions_;
        check(cycle_ - requester.granted_cycle <= kMaxShortLatency, "short quotient latency",
              cycle_ - requester.granted_cycle);
      }
      requester.phase = Phase::Idle;
      requester.gap = static_cast<int>(rng_() % 8);
      ++completed_;
    }
  }

  Vtb_div64* top_;
  std::mt19937_64 rng_;
  Requester requesters_[kRequesters];
  uint64_t cycle_ = 0;
  uint64_t queued_ = 0;
  uint64_t completed_ = 0;
  uint64_t short_divisions_ = 0;
  bool granted_this_cycle_ = false;
  bool responded_this_cycle_ = false;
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

  // corners with every requester contending, then random pairs with and without gaps
  bench.add_corner_cases();
  bench.run(true);
  bench.add_random(divisions / 2);
  bench.run(true);
  bench.add_random(divisions / 2);
  bench.run(false);

  // reset in mid-division, then the corners again
  bench.add_random(64);
  bench.run(true, 45);
  bench.abandon();
  bench.reset();
  bench.add_corner_cases();
  bench.run(false);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  const bool passed = bench.failed() == 0 && bench.checks() > 0;
  std::printf("div64: %llu short quotients\n", static_cast<unsigned long long>(bench.short_divisions()));
  std::printf("div64: %d checks, %d failed\n", bench.checks(), bench.failed());
  return passed ? 0 : 1;
}
