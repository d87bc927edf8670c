#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_crc32c.h"
#include "verilated.h"

namespace {

constexpr int kContexts = 4;
constexpr int kBeatBytes = 32;
constexpr uint32_t kStandardSeed = 0xffffffffu;
constexpr uint64_t kWatchdogCycles = 200;

// bit-serial reference, reflected castagnoli polynomial, no final inversion
uint32_t reference_update(uint32_t state, const std::vector<uint8_t>& bytes) {
  for (uint8_t byte : bytes) {
    state ^= byte;
    for (int bit = 0; bit < 8; ++bit) {
      state = (state & 1u) ? ((state >> 1) ^ 0x82f63b78u) : (state >> 1);
    }
  }
  return state;
}

struct Message {
  std::vector<uint8_t> bytes;
  uint32_t seed = kStandardSeed;
  uint16_t tag = 0;
  size_t next_byte = 0;
};

struct Expected {
  uint16_t tag;
  uint32_t state;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_crc32c(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, uint64_t detail) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 20) {
        std::printf("FAIL cycle %llu: %s (0x%llx)\n", static_cast<unsigned long long>(cycle_),
                    what, static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset(int cycles) {
    top_->rst_ni = 0;
    idle_inputs();
    for (int i = 0; i < cycles; ++i) {
      tick();
    }
    top_->rst_ni = 1;
    tick();
  }

  // one clock with the inputs already applied, then the outputs are compared
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    if (top_->out_valid_o) {
      if (expected_.empty()) {
        check(false, "result with nothing outstanding", top_->out_tag_o);
      } else {
        const Expected want = expected_.front();
        expected_.pop_front();
        check(top_->out_tag_o == want.tag, "result tag", top_->out_tag_o);
        check(top_->out_state_o == want.state, "result state", top_->out_state_o);
        if (top_->out_state_o != want.state) {
          std::printf("  tag %u want 0x%08x got 0x%08x\n", want.tag, want.state,
                      top_->out_state_o);
        }
      }
      last_progress_ = cycle_;
    }
    if (!expected_.empty() && cycle_ - last_progress_ > kWatchdogCycles) {
      check(false, "watchdog, results stopped", expected_.size());
      expected_.clear();
    }
  }

  void idle_inputs() {
    top_->in_valid_i = 0;
    top_->in_first_i = 0;
    top_->in_last_i = 0;
  }

  // drive the next beat of a message on a context; true when it was the last
  bool drive_beat(int context, Message& message) {
    const size_t remaining = message.bytes.size() - message.next_byte;
    const int count = remaining > kBeatBytes ? kBeatBytes : static_cast<int>(remaining);
    const bool first = message.next_byte == 0;
    const bool last = remaining <= kBeatBytes;
    uint32_t words[8];
    for (int w = 0; w < 8; ++w) {
      words[w] = static_cast<uint32_t>(rng_());
    }
    uint8_t* beat = reinterpret_cast<uint8_t*>(words);
    std::memcpy(beat, message.bytes.data() + message.next_byte, count);
    for (int w = 0; w < 8; ++w) {
      top_->in_data_i[w] = words[w];
    }
    top_->in_valid_i = 1;
    top_->in_context_i = context;
    top_->in_first_i = first;
    top_->in_last_i = last;
    top_->in_seed_i = message.seed;
    top_->in_bytes_i = count;
    top_->in_tag_i = message.tag;
    message.next_byte += count;
    if (last) {
      if (expected_.empty()) {
        last_progress_ = cycle_;
      }
      expected_.push_back({message.tag, reference_update(message.seed, message.bytes)});
    }
    return last;
  }

  // run a list of messages over the contexts; gap_percent of cycles stay idle
  void run(std::vector<Message> messages, int contexts, int gap_percent) {
    std::vector<Message> active(contexts);
    std::vector<bool> busy(contexts, false);
    size_t next = 0;
    size_t done = 0;
    while (done < messages.size()) {
      for (int c = 0; c < contexts; ++c) {
        if (!busy[c] && next < messages.size()) {
          active[c] = messages[next++];
          busy[c] = true;
        }
      }
      const bool gap = static_cast<int>(rng_() % 100) < gap_percent;
      std::vector<int> ready;
      for (int c = 0; c < contexts; ++c) {
        if (busy[c]) {
          ready.push_back(c);
        }
      }
      if (!gap && !ready.empty()) {
        const int c = ready[rng_() % ready.size()];
        if (drive_beat(c, active[c])) {
          busy[c] = false;
          ++done;
        }
      } else {
        idle_inputs();
      }
      tick();
    }
    idle_inputs();
    drain();
  }

  void drain() {
    for (uint64_t i = 0; i < kWatchdogCycles && !expected_.empty(); ++i) {
      tick();
    }
    check(expected_.empty(), "results missing after drain", expected_.size());
    expected_.clear();
  }

  // a reset in mid-message must discard everything in flight
  void reset_in_traffic() {
    Message message = random_message(1000, 2048);
    for (int beat = 0; beat < 20; ++beat) {
      drive_beat(0, message);
      tick();
    }
    Message short_message = random_message(1, 64);
    while (!drive_beat(1, short_message)) {
      tick();
    }
    tick();
    expected_.clear();
    reset(3);
    for (int i = 0; i < 16; ++i) {
      tick();
    }
  }

  Message random_message(size_t min_length, size_t max_length) {
    Message message;
    const size_t length = min_length + rng_() % (max_length - min_length + 1);
    message.bytes.resize(length);
    for (auto& byte : message.bytes) {
      byte = static_cast<uint8_t>(rng_());
    }
    message.seed = (rng_() & 1) ? kStandardSeed : static_cast<uint32_t>(rng_());
    message.tag = next_tag_++;
    return message;
  }

  Message text_message(const std::string& text) {
    Message message;
    message.bytes.assign(text.begin(), text.end());
    message.tag = next_tag_++;
    return message;
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }

 private:
  Vtb_crc32c* top_;
  std::mt19937_64 rng_;
  std::deque<Expected> expected_;
  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint16_t next_tag_ = 1;
  int checks_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int random_count = 2000;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) {
      seed = std::strtoull(arg + 6, nullptr, 0);
    }
  }
  if (const char* arg = context.commandArgsPlusMatch("messages=")) {
    if (std::strlen(arg) > 10) {
      random_count = std::atoi(arg + 10);
    }
  }

  Bench bench(&context, seed);
  bench.reset(4);

  // standard check value
  bench.check(~reference_update(kStandardSeed, {'1', '2', '3', '4', '5', '6', '7', '8', '9'}) ==
                  0xe3069283u,
              "reference check value", 0);
  bench.run({bench.text_message("123456789")}, 1, 0);

  // every short last beat, one to three beats long, back to back
  std::vector<Message> directed;
  for (int beats = 1; beats <= 3; ++beats) {
    for (int last_bytes = 1; last_bytes <= kBeatBytes; ++last_bytes) {
      directed.push_back(bench.random_message(kBeatBytes * (beats - 1) + last_bytes,
                                              kBeatBytes * (beats - 1) + last_bytes));
    }
  }
  bench.run(directed, 1, 0);

  // random lengths, back to back on one context
  std::vector<Message> random_messages;
  for (int i = 0; i < random_count / 2; ++i) {
    random_messages.push_back(bench.random_message(1, 2048));
  }
  bench.run(random_messages, 1, 0);

  bench.reset_in_traffic();

  // random lengths, interleaved over every context with idle cycles
  random_messages.clear();
  for (int i = 0; i < random_count - random_count / 2; ++i) {
    random_messages.push_back(bench.random_message(1, 2048));
  }
  bench.run(random_messages, kContexts, 20);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("crc32c: %d checks, %d failed\n", bench.checks(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
