#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_cross_div.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;

u128 ones(int bits) { return bits >= 128 ? ~static_cast<u128>(0) : (static_cast<u128>(1) << bits) - 1; }

std::string hex(u128 value) {
  char text[40];
  const uint64_t high = static_cast<uint64_t>(value >> 64);
  if (high != 0) {
    std::snprintf(text, sizeof text, "0x%llx%016llx", static_cast<unsigned long long>(high),
                  static_cast<unsigned long long>(static_cast<uint64_t>(value)));
  } else {
    std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(static_cast<uint64_t>(value)));
  }
  return text;
}

struct Shape {
  const char* name;
  int dividend_bits;
  int divisor_bits;
  int quotient_bits;
  int tag_bits;

  int stages() const { return quotient_bits / 2; }
  // a trial holds four times a partial remainder below the divisor
  int trial_bits() const { return divisor_bits + 2; }
  // largest dividend whose quotient still fits
  u128 top(u128 divisor) const {
    return std::min(ones(dividend_bits), (divisor << quotient_bits) - 1);
  }
  bool legal(u128 dividend, u128 divisor) const {
    return divisor != 0 && divisor <= ones(divisor_bits) && dividend <= top(divisor);
  }
  uint32_t packed() const {
    return static_cast<uint32_t>(dividend_bits) << 24 | static_cast<uint32_t>(divisor_bits) << 16 |
           static_cast<uint32_t>(quotient_bits) << 8 | static_cast<uint32_t>(tag_bits);
  }
};

struct Division {
  u128 dividend;
  u128 divisor;
};

// stimulus reach, counted over the divisions whose response was checked. The step model is the
// test's own radix-4 restoring divider, in which digit position i forms the trial
// floor(n / 4^i) - 4 * floor(n / (d * 4^(i+1))) * d and subtracts d, 2d and 3d from it.
class Reach {
 public:
  explicit Reach(const Shape& shape)
      : shape_(shape),
        stages_(shape.stages()),
        width_(shape.trial_bits()),
        digit_(stages_ * 4),
        exact_(stages_ * 3),
        below_(stages_ * 4),
        fault_(stages_ * 3 * width_ * 2),
        ones_(shape.divisor_bits + 1),
        single_(shape.divisor_bits),
        tiny_(4) {}

  void count(const Division& division) {
    const u128 n = division.dividend;
    const u128 d = division.divisor;
    const u128 mask = ones(width_);
    for (int i = stages_ - 1; i >= 0; --i) {
      const u128 trial = (n >> (2 * i)) - (((n >> (2 * i + 2)) / d) * d << 2);
      const int digit = static_cast<int>(trial / d);
      const u128 rest = trial - digit * d;
      ++digit_[i * 4 + digit];
      u128 sums[4];
      for (int k = 1; k <= 3; ++k) {
        const u128 multiple = d * k;
        sums[k] = trial + (mask - multiple) + 1;
        if (trial == multiple) ++exact_[i * 3 + k - 1];
        if (trial + 1 == multiple) ++below_[i * 4 + k - 1];
      }
      if (trial + 1 == 4 * d) ++below_[i * 4 + 3];

      // one carry flipped into bit b of trial k, as a carry-select segment taking the wrong
      // sum would give, and whether the step then chooses another digit or remainder
      for (int k = 1; k <= 3; ++k) {
        const u128 multiple = d * k;
        for (int b = 0; b < width_; ++b) {
          const bool carry = (trial & ones(b)) >= (multiple & ones(b));
          const u128 bit = static_cast<u128>(1) << b;
          const u128 faulty = carry ? sums[k] - bit : sums[k] + bit;
          int chosen = 0;
          u128 left = trial;
          for (int j = 3; j >= 1; --j) {
            const u128 sum = j == k ? faulty : sums[j];
            if ((sum >> width_) & 1) {
              chosen = j;
              left = sum & mask;
              break;
            }
          }
          if (chosen != digit || left != rest) ++fault_[((i * 3 + k - 1) * width_ + b) * 2 + (carry ? 0 : 1)];
        }
      }
    }

    const u128 quotient = n / d;
    const u128 remainder = n % d;
    if (remainder == 0) ++remainder_zero_;
    if (remainder == d - 1) ++remainder_last_;
    if (quotient == ones(shape_.quotient_bits)) ++quotient_top_;
    if (quotient == ones(shape_.quotient_bits) && remainder == d - 1) ++quotient_limit_;
    if (n == ones(shape_.dividend_bits)) ++dividend_ones_;
    if (d == ones(shape_.divisor_bits)) ++divisor_ones_;
    for (int bits = 1; bits <= shape_.divisor_bits; ++bits) {
      if (d == ones(bits)) ++ones_[bits];
    }
    for (int b = 0; b < shape_.divisor_bits; ++b) {
      if (d == static_cast<u128>(1) << b) ++single_[b];
    }
    const u128 fives = ones(shape_.divisor_bits) / 3;
    if (d == fives) ++alternate_low_;
    if (d == fives << 1 || d == (fives << 1 | 1)) ++alternate_high_;
    if (d <= 3 && quotient == ones(shape_.quotient_bits)) ++tiny_[static_cast<int>(d)];
  }

  // prints the bins reached in each group and the first ones missed, and is true when none was
  bool report() const {
    bool complete = true;
    auto list = [&](const char* what, const std::vector<uint64_t>& bins, auto&& name, auto&& exempt) {
      int hit = 0;
      int total = 0;
      std::string missed;
      int shown = 0;
      for (std::size_t index = 0; index < bins.size(); ++index) {
        if (exempt(static_cast<int>(index))) continue;
        ++total;
        if (bins[index] > 0) {
          ++hit;
        } else if (shown++ < 12) {
          missed += " " + name(static_cast<int>(index));
        }
      }
      std::printf("%s: %s %d of %d%s%s\n", shape_.name, what, hit, total, hit < total ? ", missed:" : "",
                  missed.c_str());
      if (hit < total) complete = false;
    };
    auto none = [](int) { return false; };
    list("digits by position", digit_,
         [](int index) { return "q" + std::to_string(index / 4) + "=" + std::to_string(index % 4); }, none);
    list("trials exactly k*d", exact_,
         [](int index) {
           return "q" + std::to_string(index / 3) + ":" + std::to_string(index % 3 + 1) + "d";
         },
         none);
    list("trials k*d-1", below_,
         [](int index) {
           return "q" + std::to_string(index / 4) + ":" + std::to_string(index % 4 + 1) + "d-1";
         },
         none);
    const int width = width_;
    // the carry into bit 0 of a subtraction is its +1, and 2d has a zero low bit, so the carry
    // into bit 1 of the 2d trial is always set. An extra carry cannot be seen at either bit.
    list("carry faults seen at the step", fault_,
         [width](int index) {
           const int kind = index % 2;
           const int b = index / 2 % width;
           const int k = index / 2 / width % 3 + 1;
           const int i = index / 2 / width / 3;
           return "q" + std::to_string(i) + ":" + std::to_string(k) + "d:bit" + std::to_string(b) +
                  (kind == 0 ? ":lost" : ":extra");
         },
         [width](int index) {
           const int b = index / 2 % width;
           const int k = index / 2 / width % 3 + 1;
           return index % 2 == 1 && (b == 0 || (b == 1 && k == 2));
         });
    list("all-ones divisors by length", ones_, [](int index) { return std::to_string(index); },
         [](int index) { return index == 0; });
    list("single-bit divisors by position", single_, [](int index) { return std::to_string(index); }, none);
    list("divisors 1 to 3 at the top quotient", tiny_, [](int index) { return std::to_string(index); },
         [](int index) { return index == 0; });
    const std::vector<uint64_t> singles = {remainder_zero_, remainder_last_, quotient_top_, quotient_limit_,
                                           dividend_ones_,  divisor_ones_,   alternate_low_, alternate_high_};
    static const char* const kSingleNames[] = {
        "remainder 0",       "remainder d-1",    "top quotient",   "dividend at the limit",
        "all-ones dividend", "all-ones divisor", "divisor 0x5..5", "divisor 0xa..a"};
    list("limit cases", singles, [](int index) { return std::string(kSingleNames[index]); }, none);
    return complete;
  }

 private:
  const Shape& shape_;
  int stages_;
  int width_;
  std::vector<uint64_t> digit_;
  std::vector<uint64_t> exact_;
  std::vector<uint64_t> below_;
  std::vector<uint64_t> fault_;
  std::vector<uint64_t> ones_;
  std::vector<uint64_t> single_;
  std::vector<uint64_t> tiny_;
  uint64_t remainder_zero_ = 0;
  uint64_t remainder_last_ = 0;
  uint64_t quotient_top_ = 0;
  uint64_t quotient_limit_ = 0;
  uint64_t dividend_ones_ = 0;
  uint64_t divisor_ones_ = 0;
  uint64_t alternate_low_ = 0;
  uint64_t alternate_high_ = 0;
};

class Stimulus {
 public:
  Stimulus(const Shape& shape, uint64_t seed) : shape_(shape), rng_(seed) {}

  u128 wide() { return static_cast<u128>(rng_()) << 64 | rng_(); }
  u128 below(u128 limit) { return limit == 0 ? 0 : wide() % limit; }
  u128 with_length(int bits) {
    if (bits <= 0) return 0;
    return (wide() & ones(bits - 1)) | static_cast<u128>(1) << (bits - 1);
  }
  u128 divisor() { return with_length(1 + static_cast<int>(rng_() % shape_.divisor_bits)); }

  void add(std::deque<Division>& queue, u128 dividend, u128 divisor) {
    if (shape_.legal(dividend, divisor)) queue.push_back({dividend, divisor});
  }

  // a trial of t at digit position i: the digits above it, t itself, then the low bits
  bool place(std::deque<Division>& queue, int stage, u128 divisor, u128 trial, int prefix_kind,
             int low_kind) {
    const u128 step = static_cast<u128>(1) << (2 * stage);
    const u128 top = shape_.top(divisor);
    if (trial >= 4 * divisor || trial > top / step) return false;
    u128 room = top - trial * step;
    u128 low = low_kind == 0 ? 0 : low_kind == 1 ? step - 1 : below(step);
    low = std::min(low, room);
    room -= low;
    const u128 prefix_top = std::min(ones(2 * (shape_.stages() - 1 - stage)), room / (4 * divisor * step));
    const u128 prefix = prefix_kind == 0 ? 0 : prefix_kind == 1 ? prefix_top : below(prefix_top + 1);
    add(queue, (4 * prefix * divisor + trial) * step + low, divisor);
    return true;
  }

  void directed(std::deque<Division>& queue) {
    const int bits = shape_.divisor_bits;
    std::vector<u128> divisors;
    for (int length = 1; length <= bits; ++length) divisors.push_back(ones(length));
    for (int b = 0; b < bits; ++b) divisors.push_back(static_cast<u128>(1) << b);
    for (int b = 1; b < bits; ++b) divisors.push_back(ones(bits) ^ ones(b));
    for (int b = 1; b < bits; ++b) divisors.push_back((static_cast<u128>(1) << b) + 1);
    const u128 fives = ones(bits) / 3;
    for (int length = 2; length <= bits; length += 7) {
      divisors.push_back(fives & ones(length));
      divisors.push_back((fives << 1) & ones(length));
    }
    divisors.push_back(fives);
    divisors.push_back((fives << 1) & ones(bits));
    for (u128 d = 1; d <= 7; ++d) divisors.push_back(d);

    for (const u128 d : divisors) {
      const u128 top = shape_.top(d);
      const u128 near[] = {0,         1,     d - 1,     d,   d + 1,         2 * d - 1, 2 * d,
                           3 * d - 1, 3 * d, 4 * d - 1, top, top - top % d, top - 1,   ones(shape_.dividend_bits)};
      for (const u128 n : near) {
        add(queue, n, d);
      }
      for (int stage = 0; stage < shape_.stages(); ++stage) {
        for (u128 k = 1; k <= 3; ++k) {
          place(queue, stage, d, k * d, 1, 0);
          place(queue, stage, d, k * d, 2, 2);
          place(queue, stage, d, k * d - 1, 2, 1);
        }
        place(queue, stage, d, 4 * d - 1, 1, 1);
      }
    }
  }

  Division random_division() {
    for (;;) {
      const u128 d = divisor();
      const u128 top = shape_.top(d);
      switch (rng_() % 6) {
        case 0:
        case 1: {
          const u128 quotient_top = top / d;
          const int quotient_length = static_cast<int>(rng_() % (shape_.quotient_bits + 1));
          const u128 q = below(std::min(quotient_top, ones(quotient_length)) + 1);
          const u128 r = rng_() % 3 == 0 ? 0 : rng_() % 2 ? d - 1 : below(d);
          const u128 n = q * d + r;
          if (n <= top) return {n, d};
          return {top - below(std::min(d, top + 1)), d};
        }
        case 2:
          return {top - below(std::min<u128>(top + 1, 1 + below(4 * d))), d};
        default: {
          std::deque<Division> one;
          const int stage = static_cast<int>(rng_() % shape_.stages());
          if (place(one, stage, d, trial(d), static_cast<int>(rng_() % 3), static_cast<int>(rng_() % 3)) &&
              !one.empty()) {
            return one.front();
          }
        }
      }
    }
  }

  // a trial near a multiple of the divisor, or one that sets or clears the carry into a
  // chosen bit of a chosen subtraction
  u128 trial(u128 d) {
    const u128 k = rng_() % 4;
    switch (rng_() % 6) {
      case 0: return k * d;
      case 1: return (k + 1) * d - 1;
      case 2: return k * d + below(4);
      case 3: return below(4 * d);
      default: {
        const u128 multiple = (1 + rng_() % 3) * d;
        const int b = static_cast<int>(rng_() % (shape_.trial_bits() + 1));
        const u128 high = multiple & ~ones(b);
        const u128 noise = below(static_cast<u128>(1) << b);
        u128 value = rng_() % 2 ? high | noise : high + (static_cast<u128>(1) << b) - 1 - noise;
        if (rng_() % 2) value ^= static_cast<u128>(1) << b;
        return value % (4 * d);
      }
    }
  }

 private:
  const Shape& shape_;
  std::mt19937_64 rng_;
};

enum class Choice { Unknown, Kept, Dropped };

const char* choice_name(Choice choice) {
  return choice == Choice::Kept ? "kept" : choice == Choice::Dropped ? "dropped" : "never met";
}

struct Expected {
  uint64_t due;
  Division division;
  std::vector<uint32_t> tag;
  // a request taken, or a result shown, in a flush cycle, which the ports leave open
  bool open_request;
  bool open_response;
};

// ports of one divider, reached through the testbench model's own signals
template <typename DividendT, typename DivisorT, typename QuotientT, std::size_t Words>
struct Pins {
  using Dividend = DividendT;
  using Divisor = DivisorT;
  static constexpr std::size_t kWords = Words;
  CData* flush;
  CData* req_valid;
  DividendT* dividend;
  DivisorT* divisor;
  VlWide<Words>* tag;
  CData* rsp_valid;
  QuotientT* quotient;
  DivisorT* remainder;
  DivisorT* divisor_out;
  VlWide<Words>* tag_out;
  IData* shape;
};

template <typename DividendT, typename DivisorT, typename QuotientT, std::size_t Words>
Pins<DividendT, DivisorT, QuotientT, Words> pins(CData* flush, CData* req_valid, DividendT* dividend,
                                                 DivisorT* divisor, VlWide<Words>* tag, CData* rsp_valid,
                                                 QuotientT* quotient, DivisorT* remainder,
                                                 DivisorT* divisor_out, VlWide<Words>* tag_out, IData* shape) {
  return {flush,    req_valid, dividend,    divisor, tag,  rsp_valid,
          quotient, remainder, divisor_out, tag_out, shape};
}

template <typename PinsT>
class Channel {
  static constexpr std::size_t kWords = PinsT::kWords;

 public:
  Channel(const Shape& shape, PinsT pins, uint64_t seed)
      : shape_(shape), pins_(pins), stimulus_(shape, seed), reach_(shape), rng_(seed ^ 0x5deece66dull) {}

  void check(bool condition, const char* what, uint64_t cycle, const std::string& detail) {
    ++checks_;
    if (condition) return;
    ++failed_;
    if (failed_ <= 20) {
      std::printf("FAIL %s cycle %llu: %s %s\n", shape_.name, static_cast<unsigned long long>(cycle), what,
                  detail.c_str());
    }
  }

  void prepare(int random_divisions) {
    stimulus_.directed(queue_);
    directed_ = queue_.size();
    for (int i = 0; i < random_divisions; ++i) queue_.push_back(stimulus_.random_division());
    // directed and random divisions mixed, so no phase of the traffic sees only one kind
    std::vector<Division> all(queue_.begin(), queue_.end());
    std::shuffle(all.begin(), all.end(), rng_);
    queue_.assign(all.begin(), all.end());
  }

  bool idle() const { return queue_.empty() && expected_.empty(); }
  bool width_matches() const {
    return *pins_.shape == shape_.packed() && shape_.tag_bits > 32 * static_cast<int>(kWords - 1) &&
           shape_.tag_bits <= 32 * static_cast<int>(kWords);
  }

  // inputs of one cycle: requests in bursts and gaps, flushes now and then, noise when idle
  void drive(bool quiet) {
    if (burst_ == 0 && gap_ == 0) {
      const unsigned mode = static_cast<unsigned>(rng_() % 8);
      burst_ = mode < 3 ? 1 + static_cast<int>(rng_() % 200) : 1 + static_cast<int>(rng_() % 8);
      gap_ = mode == 7 ? 9 + static_cast<int>(rng_() % 24) : static_cast<int>(rng_() % 3);
    }
    bool request = false;
    if (burst_ > 0) {
      --burst_;
      request = !queue_.empty() && !quiet;
    } else {
      --gap_;
    }
    if (flush_hold_ > 0) {
      --flush_hold_;
    } else if (!quiet && rng_() % 300 == 0) {
      flush_hold_ = rng_() % 4 == 0 ? 1 + static_cast<int>(rng_() % 3) : 0;
      flushing_ = true;
    } else {
      flushing_ = false;
    }
    if (flush_hold_ > 0) flushing_ = true;

    *pins_.flush = flushing_;
    *pins_.req_valid = request;
    tag_now_.assign(kWords, 0);
    for (std::size_t word = 0; word < kWords; ++word) {
      const int bits = shape_.tag_bits - static_cast<int>(word) * 32;
      tag_now_[word] = bits >= 32 ? static_cast<uint32_t>(rng_())
                       : bits > 0 ? static_cast<uint32_t>(rng_() & ones(bits))
                                  : 0;
      (*pins_.tag)[word] = tag_now_[word];
    }
    if (request) {
      current_ = queue_.front();
      queue_.pop_front();
    } else {
      current_ = {stimulus_.wide(), stimulus_.wide()};
    }
    *pins_.dividend = static_cast<typename PinsT::Dividend>(current_.dividend & ones(shape_.dividend_bits));
    *pins_.divisor = static_cast<typename PinsT::Divisor>(current_.divisor & ones(shape_.divisor_bits));
    requesting_ = request;
  }

  // outputs of the cycle just driven, then what the cycle's flush and request leave in flight
  void observe(uint64_t cycle) {
    const bool valid = *pins_.rsp_valid;
    Expected* due = !expected_.empty() && expected_.front().due == cycle ? &expected_.front() : nullptr;
    if (due != nullptr && flushing_) {
      due->open_response = true;
      ++flush_with_result_;
    }
    if (valid) {
      check(due != nullptr, "response without a request due", cycle, "");
      if (due != nullptr) {
        compare(*due, cycle);
        settle(*due, true);
      }
    } else if (due != nullptr) {
      const bool open = due->open_request || due->open_response;
      check(open, "no response for a request", cycle,
            hex(due->division.dividend) + " / " + hex(due->division.divisor));
      if (open) {
        settle(*due, false);
        ++killed_;
      }
      queue_.push_back(due->division);
    }
    if (due != nullptr) expected_.pop_front();

    if (flushing_) {
      ++flushes_;
      for (const Expected& entry : expected_) queue_.push_back(entry.division);
      if (!expected_.empty()) ++flush_in_flight_;
      killed_ += expected_.size();
      expected_.clear();
    }
    if (requesting_) {
      ++requests_;
      Expected entry{cycle + static_cast<uint64_t>(shape_.stages()), current_, tag_now_, flushing_, false};
      if (flushing_) ++flush_with_request_;
      expected_.push_back(entry);
    }
  }

  // an asynchronous reset drops everything in flight
  std::size_t reset_seen(uint64_t cycle) {
    check(*pins_.rsp_valid == 0, "response during reset", cycle, "");
    const std::size_t dropped = expected_.size();
    for (const Expected& entry : expected_) queue_.push_back(entry.division);
    killed_ += dropped;
    expected_.clear();
    return dropped;
  }

  bool finish() {
    check(idle(), "divisions left over", 0, std::to_string(queue_.size() + expected_.size()));
    check(flush_with_request_ > 0 && request_choice_ != Choice::Unknown, "no request in a flush cycle", 0,
          "");
    check(flush_with_result_ > 0 && response_choice_ != Choice::Unknown, "no result due in a flush cycle", 0,
          "");
    check(flush_in_flight_ > 0, "no flush with divisions in flight", 0, "");
    check(requests_ == responses_ + killed_, "requests neither answered nor dropped", 0,
          std::to_string(requests_ - responses_ - killed_));
    std::printf("%s: %d/%d/%d bits, %llu requests, %llu responses checked (%llu directed divisions), %llu "
                "dropped by flush or reset, %llu flushes\n",
                shape_.name, shape_.dividend_bits, shape_.divisor_bits, shape_.quotient_bits,
                static_cast<unsigned long long>(requests_), static_cast<unsigned long long>(responses_),
                static_cast<unsigned long long>(directed_), static_cast<unsigned long long>(killed_),
                static_cast<unsigned long long>(flushes_));
    std::printf("%s: a request in a flush cycle was %s (%llu times), a result due in a flush cycle was %s "
                "(%llu times)\n",
                shape_.name, choice_name(request_choice_), static_cast<unsigned long long>(flush_with_request_),
                choice_name(response_choice_), static_cast<unsigned long long>(flush_with_result_));
    const bool complete = reach_.report();
    check(complete, "stimulus did not reach every bin", 0, "");
    return failed_ == 0 && checks_ > 0;
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }

 private:
  // the open cases may go either way, but the same way every time
  void settle(const Expected& entry, bool shown) {
    const Choice seen = shown ? Choice::Kept : Choice::Dropped;
    if (entry.open_request && entry.open_response) return;
    if (entry.open_request) {
      if (request_choice_ == Choice::Unknown) request_choice_ = seen;
      check(request_choice_ == seen, "request in a flush cycle handled two ways", 0, "");
    } else if (entry.open_response) {
      if (response_choice_ == Choice::Unknown) response_choice_ = seen;
      check(response_choice_ == seen, "result in a flush cycle handled two ways", 0, "");
    }
  }

  void compare(const Expected& entry, uint64_t cycle) {
    const u128 n = entry.division.dividend;
    const u128 d = entry.division.divisor;
    const u128 want_quotient = n / d;
    const u128 want_remainder = n % d;
    const u128 quotient = static_cast<u128>(*pins_.quotient);
    const u128 remainder = static_cast<u128>(*pins_.remainder);
    const u128 divisor = static_cast<u128>(*pins_.divisor_out);
    bool tag_matches = true;
    for (std::size_t word = 0; word < kWords; ++word) tag_matches &= (*pins_.tag_out)[word] == entry.tag[word];
    const std::string detail = hex(n) + " / " + hex(d) + ": want " + hex(want_quotient) + " r " +
                               hex(want_remainder) + ", got " + hex(quotient) + " r " + hex(remainder);
    check(quotient == want_quotient, "quotient", cycle, detail);
    check(remainder == want_remainder, "remainder", cycle, detail);
    check(divisor == d, "divisor", cycle, detail + ", divisor " + hex(divisor));
    check(tag_matches, "tag", cycle, detail);
    ++responses_;
    reach_.count(entry.division);
  }

  const Shape& shape_;
  PinsT pins_;
  Stimulus stimulus_;
  Reach reach_;
  std::mt19937_64 rng_;
  std::deque<Division> queue_;
  std::deque<Expected> expected_;
  Division current_{0, 1};
  std::vector<uint32_t> tag_now_;
  bool requesting_ = false;
  bool flushing_ = false;
  int burst_ = 0;
  int gap_ = 0;
  int flush_hold_ = 0;
  Choice request_choice_ = Choice::Unknown;
  Choice response_choice_ = Choice::Unknown;
  uint64_t directed_ = 0;
  uint64_t requests_ = 0;
  uint64_t responses_ = 0;
  uint64_t killed_ = 0;
  uint64_t flushes_ = 0;
  uint64_t flush_with_request_ = 0;
  uint64_t flush_with_result_ = 0;
  uint64_t flush_in_flight_ = 0;
  int checks_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int divisions = 40000;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("divisions=")) {
    if (arg[0]) divisions = std::atoi(arg + 11);
  }

  Vtb_cross_div* top = new Vtb_cross_div(&context);

  // power up with the reset released, so that asserting it is an edge, and take the tag widths
  // from the testbench
  top->clk_i = 0;
  top->rst_ni = 1;
  top->eval();
  const Shape window_shape{"window", 64, 64, 16, static_cast<int>(top->window_shape_o & 0xff)};
  const Shape ramp_shape{"ramp", 33, 32, 16, static_cast<int>(top->ramp_shape_o & 0xff)};
  Channel window(window_shape,
                 pins(&top->window_flush_i, &top->window_req_valid_i, &top->window_dividend_i,
                      &top->window_divisor_i, &top->window_tag_i, &top->window_rsp_valid_o,
                      &top->window_quotient_o, &top->window_remainder_o, &top->window_divisor_o,
                      &top->window_tag_o, &top->window_shape_o),
                 seed * 2 + 1);
  Channel ramp(ramp_shape,
               pins(&top->ramp_flush_i, &top->ramp_req_valid_i, &top->ramp_dividend_i, &top->ramp_divisor_i,
                    &top->ramp_tag_i, &top->ramp_rsp_valid_o, &top->ramp_quotient_o, &top->ramp_remainder_o,
                    &top->ramp_divisor_o, &top->ramp_tag_o, &top->ramp_shape_o),
               seed * 2 + 2);
  std::mt19937_64 rng(seed);

  uint64_t cycle = 0;
  auto tick = [&]() {
    top->clk_i = 1;
    top->eval();
    ++cycle;
    top->clk_i = 0;
    top->eval();
  };
  auto hold_reset = [&](int cycles) {
    std::size_t dropped = 0;
    top->rst_ni = 0;
    top->eval();
    for (int i = 0; i < cycles; ++i) {
      window.drive(true);
      ramp.drive(true);
      top->eval();
      dropped += window.reset_seen(cycle) + ramp.reset_seen(cycle);
      tick();
    }
    top->rst_ni = 1;
    top->eval();
    return dropped;
  };

  hold_reset(3);
  window.check(window.width_matches(), "testbench widths differ from the C++ shape", 0, "");
  ramp.check(ramp.width_matches(), "testbench widths differ from the C++ shape", 0, "");

  window.prepare(divisions);
  ramp.prepare(divisions);

  // one reset in mid-traffic, between two clock edges
  const uint64_t reset_cycle = 2000 + rng() % 2000;
  const uint64_t cycle_limit = 40ull * static_cast<uint64_t>(divisions) + 400000;
  bool reset_done = false;
  while (!(window.idle() && ramp.idle()) && cycle < cycle_limit) {
    if (!reset_done && cycle == reset_cycle) {
      const std::size_t dropped = hold_reset(2);
      window.check(dropped > 0, "no division in flight at the reset", cycle, "");
      std::printf("cross_div: reset at cycle %llu dropped %zu divisions in flight\n",
                  static_cast<unsigned long long>(cycle), dropped);
      reset_done = true;
    }
    window.drive(false);
    ramp.drive(false);
    top->eval();
    window.observe(cycle);
    ramp.observe(cycle);
    tick();
  }
  window.check(cycle < cycle_limit, "cycle limit reached", cycle, "");

  // nothing may follow once the last result is out
  for (int i = 0; i < 24; ++i) {
    window.drive(true);
    ramp.drive(true);
    top->eval();
    window.observe(cycle);
    ramp.observe(cycle);
    tick();
  }

  const bool window_passed = window.finish();
  const bool ramp_passed = ramp.finish();
  top->final();
  delete top;
#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("cross_div: %llu cycles, %d checks, %d failed\n", static_cast<unsigned long long>(cycle),
              window.checks() + ramp.checks(), window.failed() + ramp.failed());
  return window_passed && ramp_passed && reset_done ? 0 : 1;
}
