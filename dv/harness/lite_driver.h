#pragma once

#include <cstdint>
#include <deque>
#include <memory>

#include "checks.h"

class Vmcs_tb;

namespace tb {

struct LiteAccess {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  unsigned response = 0;
  bool done = false;
  uint64_t accept_cycle = 0;
  uint64_t done_cycle = 0;

  // 0 address first, 1 data first, 2 together
  unsigned order = 2;
  unsigned address_delay = 0;
  unsigned data_delay = 0;
  bool address_sent = false;
  bool data_sent = false;
  uint64_t start_cycle = 0;
};

class LiteDriver {
 public:
  LiteDriver(Checks& checks, Random& random) : checks_(checks), random_(random) {}

  // random delays and aw/w order unless fixed
  bool random_timing = true;
  double response_ready = 1.0;

  std::shared_ptr<LiteAccess> start_write(uint32_t addr, uint32_t data);
  std::shared_ptr<LiteAccess> start_read(uint32_t addr);
  bool idle() const { return writes_.empty() && reads_.empty(); }

  void drive(Vmcs_tb& dut, uint64_t cycle);
  // responses are checked only outside the reset window, which has its own check
  void sample(const Vmcs_tb& dut, uint64_t cycle, bool check_responses);
  void update(uint64_t cycle);
  void reset();

  uint64_t last_write_activity() const { return last_write_activity_; }

 private:
  void plan(LiteAccess& access);

  Checks& checks_;
  Random& random_;
  std::deque<std::shared_ptr<LiteAccess>> writes_;
  std::deque<std::shared_ptr<LiteAccess>> reads_;

  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool b_ready_ = false;
  bool ar_valid_ = false;
  bool r_ready_ = false;

  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  unsigned b_response_ = 0;
  uint32_t r_data_ = 0;
  unsigned r_response_ = 0;
  uint64_t last_write_activity_ = 0;
};

}  // namespace tb
