#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "checks.h"
#include "lite_driver.h"
#include "mcs_model.h"
#include "write_checker.h"

class Vmcs_tb;
class VerilatedContext;

namespace tb {

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv);
  ~Bench();

  void tick(unsigned cycles = 1);
  // runs until done() holds, failing the test after limit cycles
  void wait(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // holds rst_ni low for the given cycles, resets the memory side with it
  void reset(unsigned cycles = 8);
  void assert_reset();
  void release_reset();

  uint32_t read(uint32_t addr);
  void write(uint32_t addr, uint32_t value);
  // write without waiting for the response
  std::shared_ptr<LiteAccess> post(uint32_t addr, uint32_t value);

  // cycles without activity before the test is abandoned
  void set_watchdog(uint64_t cycles) { watchdog_limit_ = cycles; }
  // marks the current cycle as active, for waits that are expected to be quiet
  void touch() { last_activity_ = cycle_; }

  uint64_t cycle() const { return cycle_; }
  // value of +name=value on the command line, or the fallback
  uint64_t plusarg(const char* name, uint64_t fallback) const;
  bool irq() const;
  // lane occupancy seen inside the top-level wrapper, for the measurements only
  uint32_t lanes_busy() const;
  uint32_t lanes_full() const;
  bool credit_wait() const;
  bool in_reset() const { return !rst_n_; }

  Checks checks;
  Random random;
  mcs::Memory memory;
  AxiMemory axi;
  LiteDriver lite;
  WriteChecker writes;
  std::function<void(uint64_t cycle)> on_cycle;

 private:
  void check_reset_outputs();

  std::vector<std::string> arguments_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmcs_tb> dut_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  unsigned cycles_since_release_ = 0;
  uint64_t last_activity_ = 0;
  uint64_t watchdog_limit_ = 20000;
};

}  // namespace tb
