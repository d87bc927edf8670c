#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "checks.h"
#include "mcs_model.h"

class Vmcs_tb;

namespace tb {

constexpr unsigned kBeatBytes = 32;
constexpr unsigned kResponseOkay = 0;
constexpr unsigned kResponseSlvErr = 2;
constexpr unsigned kResponseDecErr = 3;

struct MemoryOptions {
  unsigned read_latency = 200;
  unsigned latency_jitter = 32;
  double ar_ready = 1.0;
  double r_valid = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double b_valid = 1.0;
  unsigned write_latency_min = 2;
  unsigned write_latency_max = 8;

  // beat addresses answered with an error, slverr or decerr by address bit 5
  std::set<uint64_t> read_errors;
  // the response of a read_errors beat where it should not follow address bit 5
  std::map<uint64_t, unsigned> read_error_kinds;
  std::set<uint64_t> write_errors;
  // beats that read correctly the first time and fail on every later read
  std::set<uint64_t> reread_errors;
  // beats read a second time come from this image, as when software edits memory mid-job
  const mcs::Memory* reread_memory = nullptr;

  // the first burst starting inside [drop_low, drop_high) never returns
  bool drop_read = false;
  uint64_t drop_low = 0;
  uint64_t drop_high = 0;

  // beats inside [hold_low, hold_high) leave no earlier than hold_cycles after their burst's
  // address was taken, and the beats behind them in the burst wait with them
  uint64_t hold_low = 0;
  uint64_t hold_high = 0;
  uint64_t hold_cycles = 0;
};

struct WriteBeat {
  uint64_t addr;
  uint8_t data[kBeatBytes];
  uint32_t strobe;
};

class AxiMemory {
 public:
  AxiMemory(mcs::Memory& memory, Checks& checks, Random& random);

  MemoryOptions options;

  // the memory is reset with the block, and drives nothing while in reset
  void drive(Vmcs_tb& dut, uint64_t cycle, bool in_reset);
  void sample(const Vmcs_tb& dut, uint64_t cycle);
  void update(uint64_t cycle);
  void reset();

  unsigned reads_outstanding() const { return static_cast<unsigned>(bursts_.size()); }
  unsigned max_reads_outstanding() const { return max_reads_outstanding_; }
  unsigned writes_outstanding() const { return writes_outstanding_; }
  // true while a write that covers any of the bytes waits for its b response
  bool write_pending(uint64_t addr, unsigned bytes) const;
  // beat addresses of writes issued and not yet answered
  std::vector<uint64_t> pending_write_addresses() const;
  bool read_dropped() const { return dropped_; }
  // cycle the first held burst was taken, zero before
  uint64_t first_hold_accept() const { return first_hold_accept_; }
  // beats of held bursts sent so far, and the cycle of the first
  uint64_t held_beats_sent() const { return held_beats_sent_; }
  uint64_t first_held_beat() const { return first_held_beat_; }
  void clear_hold_marks() { first_hold_accept_ = held_beats_sent_ = first_held_beat_ = 0; }

  uint64_t last_activity() const { return last_activity_; }
  uint64_t read_beats() const { return read_beats_; }
  uint64_t write_beats() const { return write_beats_; }

  // hooks for tests and the write checker
  std::function<void(uint64_t addr, unsigned beats, uint64_t cycle)> on_read;
  // kept apart from on_read, which tests replace
  std::function<void(uint64_t addr, unsigned beats)> on_read_meter;
  std::function<void(uint64_t addr)> on_write_meter;
  std::function<void(const WriteBeat& beat, uint64_t cycle)> on_write;
  std::function<void(uint64_t addr, unsigned response, uint64_t cycle)> on_write_response;
  std::function<void(uint64_t addr, uint64_t cycle)> on_read_beat;

 private:
  struct Burst {
    unsigned id;
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    uint64_t due;
    bool dropped;
    uint64_t held_until;
  };
  struct Address {
    uint64_t addr;
    unsigned id;
    unsigned len;
    unsigned size;
    unsigned burst;
    unsigned cache;
    unsigned prot;
    bool operator==(const Address& other) const;
  };
  struct Response {
    uint64_t addr;
    uint32_t strobe;
    unsigned response;
    uint64_t due;
  };

  Address read_ar(const Vmcs_tb& dut) const;
  Address read_aw(const Vmcs_tb& dut) const;
  void accept_read(const Address& request, uint64_t cycle);
  void complete_write(const Address& request, const WriteBeat& beat, uint64_t cycle);
  unsigned error_response(uint64_t addr) const;

  mcs::Memory& memory_;
  Checks& checks_;
  Random& random_;

  // driven values
  bool in_reset_ = false;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool r_valid_ = false;
  int r_burst_ = -1;
  unsigned r_id_ = 0;
  unsigned r_response_ = 0;
  bool r_last_ = false;
  uint8_t r_data_[kBeatBytes] = {};
  bool b_valid_ = false;
  unsigned last_r_id_ = 0;
  bool last_r_unfinished_ = false;

  // handshakes seen before the edge
  bool ar_fire_ = false;
  bool r_fire_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  Address ar_seen_{};
  Address aw_seen_{};
  WriteBeat w_seen_{};
  bool w_last_seen_ = false;

  // valid stability
  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  Address ar_held_{};
  Address aw_held_{};
  WriteBeat w_held_{};

  std::vector<Burst> bursts_;
  std::set<unsigned> ids_in_use_;
  std::deque<Address> aw_queue_;
  std::deque<WriteBeat> w_queue_;
  std::deque<Response> b_queue_;
  std::map<uint64_t, std::vector<uint32_t>> pending_writes_;
  std::map<uint64_t, unsigned> beat_reads_;
  unsigned writes_outstanding_ = 0;
  unsigned max_reads_outstanding_ = 0;
  bool dropped_ = false;
  uint64_t first_hold_accept_ = 0;
  uint64_t held_beats_sent_ = 0;
  uint64_t first_held_beat_ = 0;
  uint64_t last_activity_ = 0;
  uint64_t read_beats_ = 0;
  uint64_t write_beats_ = 0;
};

}  // namespace tb
