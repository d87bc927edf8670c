#include "bench.h"

#include <cstdlib>

#include "Vmcs_tb.h"
#include "cover.h"
#include "verilated.h"

namespace tb {

Bench::Bench(uint64_t seed, int argc, char** argv)
    : random(seed), axi(memory, checks, random), lite(checks, random), writes(checks, axi) {
  arguments_.assign(argv, argv + argc);
  context_ = std::make_unique<VerilatedContext>();
  context_->randSeed(static_cast<int>(seed & 0x7fffffff));
  context_->commandArgs(argc, argv);
  // design assertions are reported as test failures instead of stopping the process
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vmcs_tb>(context_.get(), "top");
  axi.on_write = [this](const WriteBeat& beat, uint64_t cycle) {
    writes.observe(beat, cycle);
  };
  // start with reset high so the asynchronous reset sees a falling edge
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  rst_n_ = false;
}

Bench::~Bench() {
  dut_->final();
#if VM_COVERAGE
  // the coverage build writes its counts where +coverage= names
  std::string file = "coverage.dat";
  const std::string prefix = "+coverage=";
  for (const std::string& argument : arguments_) {
    if (argument.compare(0, prefix.size(), prefix) == 0) file = argument.substr(prefix.size());
  }
  context_->coveragep()->write(file.c_str());
#endif
}

uint64_t Bench::plusarg(const char* name, uint64_t fallback) const {
  std::string prefix = std::string("+") + name + "=";
  for (const std::string& argument : arguments_) {
    if (argument.compare(0, prefix.size(), prefix) == 0) {
      return std::strtoull(argument.c_str() + prefix.size(), nullptr, 0);
    }
  }
  return fallback;
}

bool Bench::irq() const { return dut_->irq_o; }
uint32_t Bench::lanes_busy() const { return dut_->probe_lane_busy_o; }
uint32_t Bench::lanes_full() const { return dut_->probe_lane_full_o; }
bool Bench::credit_wait() const { return dut_->probe_credit_wait_o; }

void Bench::check_reset_outputs() {
  const Vmcs_tb& dut = *dut_;
  const std::pair<const char*, bool> outputs[] = {
      {"lite aw_ready", dut.lite_aw_ready_o}, {"lite w_ready", dut.lite_w_ready_o},
      {"lite b_valid", dut.lite_b_valid_o},   {"lite ar_ready", dut.lite_ar_ready_o},
      {"lite r_valid", dut.lite_r_valid_o},   {"aw_valid", dut.axi_aw_valid_o},
      {"w_valid", dut.axi_w_valid_o},         {"b_ready", dut.axi_b_ready_o},
      {"ar_valid", dut.axi_ar_valid_o},       {"r_ready", dut.axi_r_ready_o},
      {"irq_o", dut.irq_o}};
  std::string high;
  for (const auto& output : outputs) {
    if (output.second) high += std::string(" ") + output.first;
  }
  checks.check(high.empty(), format("cycle %llu: high %s:%s", (unsigned long long)cycle_,
                                    rst_n_ ? "within two cycles of reset release" : "during reset",
                                    high.c_str()));
}

void Bench::tick(unsigned cycles) {
  for (unsigned n = 0; n < cycles; ++n) {
    dut_->clk_i = 0;
    dut_->rst_ni = rst_n_;
    axi.drive(*dut_, cycle_, !rst_n_);
    lite.drive(*dut_, cycle_);
    dut_->eval();
    context_->timeInc(1);

    // skip the check before the first clock edge: a synchronized reset that starts low gives its
    // flops no falling edge in simulation, so they keep their random start value until it
    bool reset_window = !rst_n_ || cycles_since_release_ < 2;
    if (reset_window && cycle_ > 0) check_reset_outputs();
    axi.sample(*dut_, cycle_);
    lite.sample(*dut_, cycle_, !reset_window);

    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);

    if (context_->gotError() || context_->gotFinish()) {
      throw Abandon(format("design assertion or $finish at cycle %llu", (unsigned long long)cycle_));
    }
    if (rst_n_ && cycles_since_release_ < 2) ++cycles_since_release_;
    axi.update(cycle_);
    lite.update(cycle_);
    if (on_cycle) on_cycle(cycle_);

    uint64_t active = std::max(axi.last_activity(), lite.last_write_activity());
    if (active > last_activity_) last_activity_ = active;
    if (!in_reset() && cycle_ > last_activity_ + watchdog_limit_) {
      throw Abandon(format("watchdog: no bus activity or completion for %llu cycles at cycle %llu",
                           (unsigned long long)watchdog_limit_, (unsigned long long)cycle_));
    }
    ++cycle_;
  }
}

void Bench::wait(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      throw Abandon(format("%s did not happen within %llu cycles", what.c_str(),
                           (unsigned long long)limit));
    }
    tick();
  }
}

void Bench::assert_reset() {
  if (axi.reads_outstanding()) cover("reset_reads_in_flight");
  if (axi.writes_outstanding()) cover("reset_writes_in_flight");
  rst_n_ = false;
  cycles_since_release_ = 0;
  axi.reset();
  lite.reset();
  // asynchronous assertion, applied between edges
  dut_->rst_ni = 0;
  dut_->eval();
}

void Bench::release_reset() {
  rst_n_ = true;
  cycles_since_release_ = 0;
  last_activity_ = cycle_;
}

void Bench::reset(unsigned cycles) {
  assert_reset();
  tick(cycles);
  release_reset();
  tick(2);
}

uint32_t Bench::read(uint32_t addr) {
  auto access = lite.start_read(addr);
  wait([&] { return access->done; }, 2000, format("register read of 0x%03x", addr));
  checks.equal(access->response, 0, format("register read 0x%03x response", addr));
  return access->data;
}

void Bench::write(uint32_t addr, uint32_t value) {
  auto access = lite.start_write(addr, value);
  wait([&] { return access->done; }, 2000, format("register write of 0x%03x", addr));
  checks.equal(access->response, 0, format("register write 0x%03x response", addr));
}

std::shared_ptr<LiteAccess> Bench::post(uint32_t addr, uint32_t value) {
  return lite.start_write(addr, value);
}

}  // namespace tb
