#include "lite_driver.h"

#include "Vmcs_tb.h"
#include "cover.h"

namespace tb {

void LiteDriver::plan(LiteAccess& access) {
  if (!random_timing) return;
  access.order = random_.below(3);
  access.address_delay = random_.chance(0.5) ? 0 : random_.range(1, 4);
  access.data_delay = random_.chance(0.5) ? 0 : random_.range(1, 4);
}

std::shared_ptr<LiteAccess> LiteDriver::start_write(uint32_t addr, uint32_t data) {
  auto access = std::make_shared<LiteAccess>();
  access->write = true;
  access->addr = addr;
  access->data = data;
  plan(*access);
  cover(access->order == 0 ? "lite_address_first" : access->order == 1 ? "lite_data_first"
                                                                         : "lite_together");
  writes_.push_back(access);
  return access;
}

std::shared_ptr<LiteAccess> LiteDriver::start_read(uint32_t addr) {
  auto access = std::make_shared<LiteAccess>();
  access->addr = addr;
  plan(*access);
  reads_.push_back(access);
  return access;
}

void LiteDriver::reset() {
  writes_.clear();
  reads_.clear();
  aw_valid_ = w_valid_ = b_ready_ = ar_valid_ = r_ready_ = false;
  aw_fire_ = w_fire_ = b_fire_ = ar_fire_ = r_fire_ = false;
}

void LiteDriver::drive(Vmcs_tb& dut, uint64_t cycle) {
  // write: address and data go out in the planned order, then held until taken
  aw_valid_ = w_valid_ = false;
  if (!writes_.empty()) {
    LiteAccess& access = *writes_.front();
    if (access.start_cycle == 0) access.start_cycle = cycle;
    uint64_t age = cycle - access.start_cycle;
    bool address_turn = access.order != 1 || access.data_sent;
    bool data_turn = access.order != 0 || access.address_sent;
    aw_valid_ = !access.address_sent && address_turn && age >= access.address_delay;
    w_valid_ = !access.data_sent && data_turn && age >= access.data_delay;
    if (access.order == 2 && !access.address_sent && !access.data_sent) {
      aw_valid_ = w_valid_ = age >= access.address_delay;
    }
    dut.lite_aw_addr_i = access.addr;
    dut.lite_w_data_i = access.data;
  } else {
    dut.lite_aw_addr_i = 0;
    dut.lite_w_data_i = 0;
  }
  b_ready_ = random_.chance(response_ready);
  dut.lite_aw_valid_i = aw_valid_;
  dut.lite_w_valid_i = w_valid_;
  dut.lite_w_strb_i = 0xf;
  dut.lite_b_ready_i = b_ready_;

  ar_valid_ = false;
  if (!reads_.empty()) {
    LiteAccess& access = *reads_.front();
    if (access.start_cycle == 0) access.start_cycle = cycle;
    ar_valid_ = !access.address_sent && cycle - access.start_cycle >= access.address_delay;
    dut.lite_ar_addr_i = access.addr;
  } else {
    dut.lite_ar_addr_i = 0;
  }
  r_ready_ = random_.chance(response_ready);
  dut.lite_ar_valid_i = ar_valid_;
  dut.lite_r_ready_i = r_ready_;
}

void LiteDriver::sample(const Vmcs_tb& dut, uint64_t cycle, bool check_responses) {
  aw_fire_ = aw_valid_ && dut.lite_aw_ready_o;
  w_fire_ = w_valid_ && dut.lite_w_ready_o;
  b_fire_ = b_ready_ && dut.lite_b_valid_o;
  ar_fire_ = ar_valid_ && dut.lite_ar_ready_o;
  r_fire_ = r_ready_ && dut.lite_r_valid_o;
  b_response_ = dut.lite_b_resp_o;
  r_data_ = dut.lite_r_data_o;
  r_response_ = dut.lite_r_resp_o;

  if (!check_responses) return;
  bool write_open = !writes_.empty() && writes_.front()->address_sent && writes_.front()->data_sent;
  checks_.check(!dut.lite_b_valid_o || write_open,
                format("cycle %llu: register write response without a write",
                       (unsigned long long)cycle));
  bool read_open = !reads_.empty() && reads_.front()->address_sent;
  checks_.check(!dut.lite_r_valid_o || read_open,
                format("cycle %llu: register read response without a read",
                       (unsigned long long)cycle));
}

void LiteDriver::update(uint64_t cycle) {
  if (!writes_.empty()) {
    LiteAccess& access = *writes_.front();
    if (aw_fire_) access.address_sent = true;
    if (w_fire_) access.data_sent = true;
    if ((aw_fire_ || w_fire_) && access.address_sent && access.data_sent) {
      access.accept_cycle = cycle;
    }
    if (aw_fire_ || w_fire_) last_write_activity_ = cycle;
    if (b_fire_) {
      access.response = b_response_;
      access.done = true;
      access.done_cycle = cycle;
      writes_.pop_front();
    }
  }
  if (!reads_.empty()) {
    LiteAccess& access = *reads_.front();
    if (ar_fire_) {
      access.address_sent = true;
      access.accept_cycle = cycle;
    }
    if (r_fire_) {
      access.data = r_data_;
      access.response = r_response_;
      access.done = true;
      access.done_cycle = cycle;
      reads_.pop_front();
    }
  }
}

}  // namespace tb
