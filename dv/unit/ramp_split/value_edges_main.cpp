#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <vector>

#include "Vtb_value_edges.h"
#include "verilated.h"

namespace {

constexpr int kTerms = 8;
constexpr int kMaxEdges = 16;
constexpr int kEdgeBits = 33;
constexpr int kTermValue = 0;
// job start, the high bound bump, sixteen sort passes and the packing cycle
constexpr int kReadyCycles = 19;

struct Term {
  int kind = kTermValue;
  uint64_t low = 0;
  uint64_t high = 0;
};

struct Job {
  bool value_int = true;
  int term_count = 0;
  Term terms[kTerms];
};

// every value term below the count that is not empty gives low and high + 1, signed
std::vector<int64_t> reference_edges(const Job& job) {
  std::set<int64_t> edges;
  if (!job.value_int) return {};
  for (int t = 0; t < kTerms && t < job.term_count; ++t) {
    const Term& term = job.terms[t];
    const int64_t low = static_cast<int32_t>(static_cast<uint32_t>(term.low));
    const int64_t high = static_cast<int32_t>(static_cast<uint32_t>(term.high));
    if (term.kind != kTermValue || low > high) continue;
    edges.insert(low);
    edges.insert(high + 1);
  }
  return std::vector<int64_t>(edges.begin(), edges.end());
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_value_edges(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, int64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 20) {
        std::printf("FAIL cycle %llu: %s (%lld)\n", static_cast<unsigned long long>(cycle_), what,
                    static_cast<long long>(detail));
      }
    }
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->job_start_i = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  uint64_t random(uint64_t limit) { return rng_() % limit; }

  uint32_t random_bound(const std::vector<uint32_t>& seen) {
    switch (random(8)) {
      case 0: return 0x80000000u;
      case 1: return 0x7fffffffu;
      case 2: return seen.empty() ? 0u : seen[random(seen.size())];
      case 3: return seen.empty() ? 1u : seen[random(seen.size())] + static_cast<uint32_t>(random(3)) - 1;
      case 4: return static_cast<uint32_t>(rng_());
      default: return static_cast<uint32_t>(static_cast<int32_t>(random(200)) - 100);
    }
  }

  Job random_job() {
    Job job;
    job.value_int = random(8) != 0;
    job.term_count = random(6) == 0 ? static_cast<int>(random(16)) : static_cast<int>(random(kTerms + 1));
    std::vector<uint32_t> seen;
    for (Term& term : job.terms) {
      term.kind = random(4) == 0 ? static_cast<int>(random(4)) : kTermValue;
      uint32_t low = random_bound(seen);
      uint32_t high;
      switch (random(6)) {
        case 0: high = low; break;
        case 1: high = low - 1; break;
        case 2: high = random_bound(seen); break;
        default: high = low + static_cast<uint32_t>(random(1000));
      }
      if (static_cast<int32_t>(high) < static_cast<int32_t>(low) && random(2)) std::swap(low, high);
      seen.push_back(low);
      seen.push_back(high);
      // the upper halves are not part of a value bound
      term.low = (rng_() << 32) | low;
      term.high = (rng_() << 32) | high;
    }
    return job;
  }

  void drive(const Job& job) {
    top_->job_value_int_i = job.value_int;
    top_->job_term_count_i = job.term_count;
    uint32_t kinds = 0;
    for (int t = 0; t < kTerms; ++t) {
      kinds |= static_cast<uint32_t>(job.terms[t].kind & 3) << (2 * t);
      top_->term_low_i[2 * t] = static_cast<uint32_t>(job.terms[t].low);
      top_->term_low_i[2 * t + 1] = static_cast<uint32_t>(job.terms[t].low >> 32);
      top_->term_high_i[2 * t] = static_cast<uint32_t>(job.terms[t].high);
      top_->term_high_i[2 * t + 1] = static_cast<uint32_t>(job.terms[t].high >> 32);
    }
    top_->term_kind_i = kinds;
  }

  int64_t edge(int index) {
    int64_t value = 0;
    for (int bit = 0; bit < kEdgeBits; ++bit) {
      const int at = index * kEdgeBits + bit;
      if ((top_->value_edge_o[at / 32] >> (at % 32)) & 1) value |= int64_t{1} << bit;
    }
    const int64_t sign = int64_t{1} << (kEdgeBits - 1);
    return (value ^ sign) - sign;
  }

  // one job: the edges are compared once ready rises and must then hold until the next start
  void run_job(bool restart_early) {
    Job job = random_job();
    drive(job);
    top_->job_start_i = 1;
    tick();
    top_->job_start_i = 0;
    // the setup may read the job only in the start cycle
    drive(random_job());
    if (restart_early) {
      for (uint64_t wait = random(kReadyCycles); wait > 0; --wait) tick();
      job = random_job();
      drive(job);
      top_->job_start_i = 1;
      tick();
      top_->job_start_i = 0;
      drive(random_job());
    }
    int cycles = 1;
    top_->eval();
    while (!top_->ready_o && cycles < 4 * kReadyCycles) {
      tick();
      ++cycles;
    }
    check(cycles == kReadyCycles, "cycles from job start to ready", cycles);
    const std::vector<int64_t> want = reference_edges(job);
    ++jobs_;
    edges_ += want.size();
    if (want.size() == kMaxEdges) ++full_;
    if (want.empty()) ++empty_;
    for (int hold = static_cast<int>(random(4)); hold >= 0; --hold) {
      const uint32_t valid = top_->value_edge_valid_o;
      check(top_->ready_o, "ready held");
      check(valid == (1u << want.size()) - 1, "valid edges first and counted",
            valid);
      for (size_t j = 0; j < want.size() && j < kMaxEdges; ++j) {
        check(edge(static_cast<int>(j)) == want[j], "edge value against the reference",
              static_cast<int64_t>(j));
      }
      drive(random_job());
      tick();
      top_->eval();
    }
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }
  uint64_t jobs() const { return jobs_; }
  uint64_t edges() const { return edges_; }
  uint64_t full() const { return full_; }
  uint64_t empty() const { return empty_; }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  Vtb_value_edges* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t jobs_ = 0;
  uint64_t edges_ = 0;
  uint64_t full_ = 0;
  uint64_t empty_ = 0;
  int checks_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 20000;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (arg[0]) jobs = std::atoi(arg + 6);
  }

  Bench bench(&context, seed);
  bench.reset();
  for (int job = 0; job < jobs; ++job) bench.run_job(bench.random(10) == 0);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("value_edges: %llu jobs, %llu edges, %llu jobs with sixteen, %llu with none\n",
              static_cast<unsigned long long>(bench.jobs()), static_cast<unsigned long long>(bench.edges()),
              static_cast<unsigned long long>(bench.full()), static_cast<unsigned long long>(bench.empty()));
  std::printf("value_edges: %d checks, %d failed\n", bench.checks(), bench.failed());
  return bench.failed() == 0 && bench.checks() > 0 ? 0 : 1;
}
