#include "axi_memory.h"

#include <algorithm>
#include <cstring>

#include "Vmcs_tb.h"
#include "cover.h"

namespace tb {

namespace {

constexpr unsigned kMaxReads = 16;
constexpr unsigned kMaxWrites = 256;
constexpr uint64_t kBoundary = 1024;
constexpr size_t kQueueLimit = 512;

void load_beat(mcs::Memory& memory, uint64_t addr, uint8_t* bytes) {
  memory.read(addr, kBeatBytes, bytes);
}

void store_beat(mcs::Memory& memory, const WriteBeat& beat) {
  for (unsigned i = 0; i < kBeatBytes; ++i) {
    if (beat.strobe >> i & 1) memory.write_u8(beat.addr + i, beat.data[i]);
  }
}

}  // namespace

bool AxiMemory::Address::operator==(const Address& other) const {
  return addr == other.addr && id == other.id && len == other.len && size == other.size &&
         burst == other.burst && cache == other.cache && prot == other.prot;
}

AxiMemory::AxiMemory(mcs::Memory& memory, Checks& checks, Random& random)
    : memory_(memory), checks_(checks), random_(random) {}

void AxiMemory::reset() {
  ar_ready_ = aw_ready_ = w_ready_ = false;
  r_valid_ = b_valid_ = false;
  r_burst_ = -1;
  ar_fire_ = r_fire_ = aw_fire_ = w_fire_ = b_fire_ = false;
  ar_waiting_ = aw_waiting_ = w_waiting_ = false;
  bursts_.clear();
  ids_in_use_.clear();
  aw_queue_.clear();
  w_queue_.clear();
  b_queue_.clear();
  pending_writes_.clear();
  writes_outstanding_ = 0;
  clear_hold_marks();
}

bool AxiMemory::write_pending(uint64_t addr, unsigned bytes) const {
  for (uint64_t byte = addr; byte < addr + bytes; ++byte) {
    auto found = pending_writes_.find(byte & ~uint64_t(kBeatBytes - 1));
    if (found == pending_writes_.end()) continue;
    for (uint32_t strobe : found->second) {
      if (strobe >> (byte % kBeatBytes) & 1) return true;
    }
  }
  return false;
}

std::vector<uint64_t> AxiMemory::pending_write_addresses() const {
  std::vector<uint64_t> addresses;
  for (const auto& pending : pending_writes_) {
    for (size_t i = 0; i < pending.second.size(); ++i) addresses.push_back(pending.first);
  }
  for (const Address& queued : aw_queue_) addresses.push_back(queued.addr);
  return addresses;
}

unsigned AxiMemory::error_response(uint64_t addr) const {
  return (addr >> 5 & 1) ? kResponseDecErr : kResponseSlvErr;
}

AxiMemory::Address AxiMemory::read_ar(const Vmcs_tb& dut) const {
  return Address{dut.axi_ar_addr_o,  dut.axi_ar_id_o,    dut.axi_ar_len_o, dut.axi_ar_size_o,
                 dut.axi_ar_burst_o, dut.axi_ar_cache_o, dut.axi_ar_prot_o};
}

AxiMemory::Address AxiMemory::read_aw(const Vmcs_tb& dut) const {
  return Address{dut.axi_aw_addr_o,  dut.axi_aw_id_o,    dut.axi_aw_len_o, dut.axi_aw_size_o,
                 dut.axi_aw_burst_o, dut.axi_aw_cache_o, dut.axi_aw_prot_o};
}

void AxiMemory::drive(Vmcs_tb& dut, uint64_t cycle, bool in_reset) {
  in_reset_ = in_reset;
  ar_ready_ = !in_reset && random_.chance(options.ar_ready);
  aw_ready_ = !in_reset && random_.chance(options.aw_ready) && aw_queue_.size() < kQueueLimit;
  w_ready_ = !in_reset && random_.chance(options.w_ready) && w_queue_.size() < kQueueLimit;

  // any due burst may send the next beat, so ids interleave beat by beat
  if (!in_reset && !r_valid_ && random_.chance(options.r_valid)) {
    std::vector<int> due;
    for (size_t i = 0; i < bursts_.size(); ++i) {
      const Burst& burst = bursts_[i];
      uint64_t next = burst.addr + uint64_t(burst.sent) * kBeatBytes;
      bool held = next >= options.hold_low && next < options.hold_high && cycle < burst.held_until;
      if (!burst.dropped && burst.due <= cycle && !held) due.push_back(int(i));
    }
    if (!due.empty()) {
      r_burst_ = due[random_.below(due.size())];
      const Burst& burst = bursts_[r_burst_];
      if (last_r_unfinished_ && burst.id != last_r_id_) cover("read_interleaved");
      uint64_t addr = burst.addr + uint64_t(burst.sent) * kBeatBytes;
      bool again = beat_reads_.count(addr) && beat_reads_[addr] > 0;
      if (options.reread_memory && again) {
        options.reread_memory->read(addr, kBeatBytes, r_data_);
      } else {
        load_beat(memory_, addr, r_data_);
      }
      r_id_ = burst.id;
      bool reread = options.reread_errors.count(addr) && beat_reads_[addr] > 0;
      r_response_ = (options.read_errors.count(addr) || reread) ? error_response(addr)
                                                                 : kResponseOkay;
      auto kind = options.read_error_kinds.find(addr);
      if (options.read_errors.count(addr) && kind != options.read_error_kinds.end()) {
        r_response_ = kind->second;
      }
      r_last_ = burst.sent + 1 == burst.beats;
      r_valid_ = true;
      if (r_response_ != kResponseOkay) {
        cover(burst.sent == 0 ? "read_error_first_beat"
                              : r_last_ ? "read_error_last_beat" : "read_error_mid_burst");
      }
    }
  }

  if (!in_reset && !b_valid_ && !b_queue_.empty() && b_queue_.front().due <= cycle &&
      random_.chance(options.b_valid)) {
    b_valid_ = true;
  }

  dut.axi_ar_ready_i = ar_ready_;
  dut.axi_aw_ready_i = aw_ready_;
  dut.axi_w_ready_i = w_ready_;
  dut.axi_r_valid_i = r_valid_;
  dut.axi_r_id_i = r_valid_ ? r_id_ : 0;
  dut.axi_r_resp_i = r_valid_ ? r_response_ : 0;
  dut.axi_r_last_i = r_valid_ && r_last_;
  for (unsigned word = 0; word < kBeatBytes / 4; ++word) {
    uint32_t value = 0;
    if (r_valid_) std::memcpy(&value, r_data_ + 4 * word, 4);
    dut.axi_r_data_i[word] = value;
  }
  dut.axi_b_valid_i = b_valid_;
  dut.axi_b_id_i = 0;
  dut.axi_b_resp_i = b_valid_ ? b_queue_.front().response : 0;
}

void AxiMemory::sample(const Vmcs_tb& dut, uint64_t cycle) {
  ar_fire_ = dut.axi_ar_valid_o && ar_ready_;
  aw_fire_ = dut.axi_aw_valid_o && aw_ready_;
  w_fire_ = dut.axi_w_valid_o && w_ready_;
  r_fire_ = r_valid_ && dut.axi_r_ready_o;
  b_fire_ = b_valid_ && dut.axi_b_ready_o;
  if (in_reset_) {
    ar_waiting_ = aw_waiting_ = w_waiting_ = false;
    return;
  }

  // read address stability
  Address ar = read_ar(dut);
  if (ar_waiting_) {
    checks_.check(dut.axi_ar_valid_o && ar == ar_held_,
                  format("cycle %llu: ar_valid dropped or ar changed before ar_ready",
                         (unsigned long long)cycle));
  }
  ar_waiting_ = dut.axi_ar_valid_o && !ar_ready_;
  ar_held_ = ar;
  if (ar_fire_) ar_seen_ = ar;

  // write address stability
  Address aw = read_aw(dut);
  if (aw_waiting_) {
    checks_.check(dut.axi_aw_valid_o && aw == aw_held_,
                  format("cycle %llu: aw_valid dropped or aw changed before aw_ready",
                         (unsigned long long)cycle));
  }
  aw_waiting_ = dut.axi_aw_valid_o && !aw_ready_;
  aw_held_ = aw;
  if (aw_fire_) aw_seen_ = aw;

  // write data stability
  WriteBeat w{};
  for (unsigned word = 0; word < kBeatBytes / 4; ++word) {
    uint32_t value = dut.axi_w_data_o[word];
    std::memcpy(w.data + 4 * word, &value, 4);
  }
  w.strobe = dut.axi_w_strb_o;
  if (w_waiting_) {
    checks_.check(dut.axi_w_valid_o && w.strobe == w_held_.strobe &&
                      std::memcmp(w.data, w_held_.data, kBeatBytes) == 0,
                  format("cycle %llu: w_valid dropped or w changed before w_ready",
                         (unsigned long long)cycle));
  }
  w_waiting_ = dut.axi_w_valid_o && !w_ready_;
  w_held_ = w;
  if (w_fire_) {
    w_seen_ = w;
    w_last_seen_ = dut.axi_w_last_o;
  }
}

void AxiMemory::accept_read(const Address& request, uint64_t cycle) {
  unsigned beats = request.len + 1;
  std::string where = format("cycle %llu: read 0x%llx id %u len %u", (unsigned long long)cycle,
                             (unsigned long long)request.addr, request.id, request.len);
  checks_.check(request.size == 5, where + ": ARSIZE is not 5");
  checks_.check(request.burst == 1, where + ": ARBURST is not INCR");
  checks_.check(request.cache == 0 && request.prot == 0, where + ": ARCACHE or ARPROT not zero");
  checks_.check(request.addr % kBeatBytes == 0, where + ": address not 32-byte aligned");
  checks_.check(beats <= 32, where + ": more than 32 beats");
  checks_.check(request.addr / kBoundary == (request.addr + beats * kBeatBytes - 1) / kBoundary,
                where + ": crosses a 1 KiB boundary");
  checks_.check(!ids_in_use_.count(request.id), where + ": ARID reused while outstanding");
  checks_.check(bursts_.size() < kMaxReads, where + ": more than 16 reads outstanding");

  Burst burst{request.id, request.addr, beats, 0,
              cycle + options.read_latency + random_.below(options.latency_jitter + 1), false, 0};
  uint64_t end = request.addr + uint64_t(beats) * kBeatBytes;
  if (options.hold_cycles && request.addr < options.hold_high && end > options.hold_low) {
    burst.held_until = cycle + options.hold_cycles;
    if (!first_hold_accept_) first_hold_accept_ = cycle;
  }
  if (options.drop_read && !dropped_ && request.addr >= options.drop_low &&
      request.addr < options.drop_high) {
    burst.dropped = true;
    dropped_ = true;
  }
  bursts_.push_back(burst);
  ids_in_use_.insert(request.id);
  if (bursts_.size() == kMaxReads) cover("read_slots_all_busy");
  if (beats == 32) cover("read_32_beats");
  if ((request.addr + beats * kBeatBytes) % kBoundary == 0) cover("read_ends_at_1k");
  max_reads_outstanding_ = std::max<unsigned>(max_reads_outstanding_, bursts_.size());
  if (on_read) on_read(request.addr, beats, cycle);
  if (on_read_meter) on_read_meter(request.addr, beats);
}

void AxiMemory::complete_write(const Address& request, const WriteBeat& data, uint64_t cycle) {
  std::string where = format("cycle %llu: write 0x%llx", (unsigned long long)cycle,
                             (unsigned long long)request.addr);
  checks_.check(request.len == 0, where + ": AWLEN is not 0");
  checks_.check(request.size == 5, where + ": AWSIZE is not 5");
  checks_.check(request.id == 0, where + ": AWID is not 0");
  checks_.check(request.burst == 1, where + ": AWBURST is not INCR");
  checks_.check(request.addr % kBeatBytes == 0, where + ": address not 32-byte aligned");

  WriteBeat beat = data;
  beat.addr = request.addr;
  store_beat(memory_, beat);
  ++write_beats_;
  if (on_write) on_write(beat, cycle);
  if (on_write_meter) on_write_meter(beat.addr);

  unsigned response = options.write_errors.count(request.addr) ? error_response(request.addr)
                                                                : kResponseOkay;
  uint64_t due = cycle + random_.range(options.write_latency_min, options.write_latency_max);
  if (!b_queue_.empty()) due = std::max(due, b_queue_.back().due);
  b_queue_.push_back(Response{request.addr, beat.strobe, response, due});
  if (response != kResponseOkay) cover("write_error_response");
  pending_writes_[request.addr].push_back(beat.strobe);
}

void AxiMemory::update(uint64_t cycle) {
  if (ar_fire_ || r_fire_ || aw_fire_ || w_fire_ || b_fire_) last_activity_ = cycle;

  if (ar_fire_) accept_read(ar_seen_, cycle);

  // responses first, so a b in the same cycle as a new write counts as arrived
  if (b_fire_) {
    Response response = b_queue_.front();
    b_queue_.pop_front();
    b_valid_ = false;
    --writes_outstanding_;
    auto pending = pending_writes_.find(response.addr);
    if (pending != pending_writes_.end()) {
      auto& strobes = pending->second;
      strobes.erase(std::find(strobes.begin(), strobes.end(), response.strobe));
      if (strobes.empty()) pending_writes_.erase(pending);
    }
    if (on_write_response) on_write_response(response.addr, response.response, cycle);
  }

  if (r_fire_) {
    Burst& burst = bursts_[r_burst_];
    last_r_id_ = burst.id;
    last_r_unfinished_ = burst.sent + 1 < burst.beats;
    if (burst.sent + 1 == burst.beats && r_burst_ > 0) cover("read_out_of_order");
    if (burst.held_until && !held_beats_sent_++) first_held_beat_ = cycle;
    ++beat_reads_[burst.addr + uint64_t(burst.sent) * kBeatBytes];
    if (on_read_beat) on_read_beat(burst.addr + uint64_t(burst.sent) * kBeatBytes, cycle);
    ++burst.sent;
    ++read_beats_;
    if (burst.sent == burst.beats) {
      ids_in_use_.erase(burst.id);
      bursts_.erase(bursts_.begin() + r_burst_);
    }
    r_valid_ = false;
    r_burst_ = -1;
  }

  if (aw_fire_) {
    checks_.check(writes_outstanding_ < kMaxWrites,
                  format("cycle %llu: more than 256 writes outstanding", (unsigned long long)cycle));
    ++writes_outstanding_;
    if (writes_outstanding_ > 64) cover("writes_over_64_outstanding");
    aw_queue_.push_back(aw_seen_);
  }
  if (w_fire_) {
    checks_.check(w_last_seen_, format("cycle %llu: WLAST low on a single-beat write",
                                       (unsigned long long)cycle));
    if (aw_queue_.empty()) cover("write_data_before_address");
    w_queue_.push_back(w_seen_);
  }
  while (!aw_queue_.empty() && !w_queue_.empty()) {
    complete_write(aw_queue_.front(), w_queue_.front(), cycle);
    aw_queue_.pop_front();
    w_queue_.pop_front();
  }

}

}  // namespace tb
