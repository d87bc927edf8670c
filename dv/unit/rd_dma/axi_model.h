#ifndef MCS_UNIT_AXI_MODEL_H
#define MCS_UNIT_AXI_MODEL_H

#include <algorithm>
#include <cstdint>
#include <deque>
#include <random>
#include <type_traits>
#include <vector>

namespace axi_model {

// field access on verilated ports, scalar or wide
template <typename T>
void put(T& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
    uint64_t current = static_cast<uint64_t>(signal);
    current = (current & ~(mask << lsb)) | ((value & mask) << lsb);
    signal = static_cast<T>(current);
  } else {
    for (int bit = 0; bit < width; ++bit) {
      const int at = lsb + bit;
      uint32_t& word = signal[at / 32];
      const uint32_t flag = uint32_t(1) << (at % 32);
      word = ((value >> bit) & 1) ? (word | flag) : (word & ~flag);
    }
  }
}

template <typename T>
uint64_t get(const T& signal, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = width >= 64 ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
    return (static_cast<uint64_t>(signal) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int at = lsb + bit;
      value |= static_cast<uint64_t>((signal[at / 32] >> (at % 32)) & 1) << bit;
    }
    return value;
  }
}

inline uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// slave response chosen by a hash of a beat address or write tag: 0 okay, 2 SLVERR, 3 DECERR
inline int error_response(uint64_t key, uint64_t salt, int permille) {
  if (permille == 0) {
    return 0;
  }
  const uint64_t h = mix(key ^ salt);
  if (static_cast<int>(h % 1000) >= permille) {
    return 0;
  }
  return ((h >> 20) & 1) ? 3 : 2;
}

inline bool chance(std::mt19937_64& rng, int percent) {
  return static_cast<int>(rng() % 100) < percent;
}

struct ReadSettings {
  int max_latency = 200;
  bool fixed_latency = false;
  bool oldest_first = false;
  int ar_ready_percent = 80;
  int r_valid_percent = 85;
};

// AXI4 read slave: one burst per id, each ready after its latency, and R beats of all ready
// bursts interleaved at random or oldest first. Bursts can be held or never answered.
class ReadSlave {
 public:
  struct Beat {
    int id;
    uint64_t addr;
    bool last;
  };

  explicit ReadSlave(int ids) : bursts_(ids) {}

  void configure(const ReadSettings& settings) { settings_ = settings; }

  void clear() {
    for (auto& burst : bursts_) {
      burst = Burst{};
    }
    driving_ = false;
    holding_ = false;
    drop_addr_ = ~uint64_t(0);
  }

  // bursts starting in [start, end) stop after their first `beats` beats until release
  void hold(uint64_t start, uint64_t end, int beats) {
    holding_ = true;
    hold_start_ = start;
    hold_end_ = end;
    hold_beats_ = beats;
  }

  void release() { holding_ = false; }

  // a burst starting at this address is accepted and never answered
  void drop(uint64_t addr) { drop_addr_ = addr; }

  bool ar_ready(std::mt19937_64& rng) const { return chance(rng, settings_.ar_ready_percent); }

  bool active(int id) const { return bursts_[id].active; }

  int outstanding() const {
    int count = 0;
    for (const auto& burst : bursts_) {
      count += burst.active ? 1 : 0;
    }
    return count;
  }

  // beats of a burst already returned, for a burst starting at addr
  int returned(uint64_t addr) const {
    for (const auto& burst : bursts_) {
      if (burst.active && burst.addr == addr) {
        return burst.next;
      }
    }
    return -1;
  }

  void accept(int id, uint64_t addr, int beats, uint64_t cycle, std::mt19937_64& rng) {
    Burst& burst = bursts_[id];
    burst.active = true;
    burst.addr = addr;
    burst.beats = beats;
    burst.next = 0;
    const int latency = settings_.fixed_latency
                            ? settings_.max_latency
                            : 1 + static_cast<int>(rng() % settings_.max_latency);
    burst.ready_cycle = cycle + latency;
    burst.dropped = addr == drop_addr_;
  }

  // the beat driven in this cycle, or none
  const Beat* drive(uint64_t cycle, std::mt19937_64& rng) {
    if (!driving_ && chance(rng, settings_.r_valid_percent)) {
      std::vector<int> ready;
      for (int id = 0; id < static_cast<int>(bursts_.size()); ++id) {
        if (sendable(bursts_[id], cycle)) {
          ready.push_back(id);
        }
      }
      if (!ready.empty()) {
        int pick = ready[rng() % ready.size()];
        if (settings_.oldest_first) {
          for (int id : ready) {
            if (bursts_[id].ready_cycle < bursts_[pick].ready_cycle) {
              pick = id;
            }
          }
        }
        driving_ = true;
        beat_.id = pick;
      }
    }
    if (!driving_) {
      return nullptr;
    }
    const Burst& burst = bursts_[beat_.id];
    beat_.addr = burst.addr + 32 * static_cast<uint64_t>(burst.next);
    beat_.last = burst.next == burst.beats - 1;
    return &beat_;
  }

  // R handshake of the driven beat
  void taken() {
    Burst& burst = bursts_[beat_.id];
    ++burst.next;
    if (burst.next == burst.beats) {
      burst = Burst{};
    }
    driving_ = false;
  }

 private:
  struct Burst {
    bool active = false;
    uint64_t addr = 0;
    int beats = 0;
    int next = 0;
    uint64_t ready_cycle = 0;
    bool dropped = false;
  };

  bool sendable(const Burst& burst, uint64_t cycle) const {
    if (!burst.active || burst.dropped || burst.ready_cycle > cycle) {
      return false;
    }
    const bool held = holding_ && burst.addr >= hold_start_ && burst.addr < hold_end_;
    return !held || burst.next < hold_beats_;
  }

  ReadSettings settings_;
  std::vector<Burst> bursts_;
  bool driving_ = false;
  Beat beat_{};
  bool holding_ = false;
  uint64_t hold_start_ = 0;
  uint64_t hold_end_ = 0;
  int hold_beats_ = 0;
  uint64_t drop_addr_ = ~uint64_t(0);
};

struct WriteSettings {
  int aw_ready_percent = 80;
  int w_ready_percent = 80;
  int b_max_latency = 40;
};

// AXI4 write slave for single-beat writes: AW and W are paired in order, and B responses
// return in order, each after a random latency.
class WriteSlave {
 public:
  struct Write {
    uint64_t addr;
    uint64_t tag;
    uint32_t strb;
  };

  void configure(const WriteSettings& settings) { settings_ = settings; }

  void clear() {
    addresses_.clear();
    data_.clear();
    pending_.clear();
    driving_ = false;
  }

  bool aw_ready(std::mt19937_64& rng) const { return chance(rng, settings_.aw_ready_percent); }
  bool w_ready(std::mt19937_64& rng) const { return chance(rng, settings_.w_ready_percent); }

  void address(uint64_t addr) { addresses_.push_back(addr); }
  void data(uint64_t tag, uint32_t strb) { data_.push_back({0, tag, strb}); }

  // the next write whose address and data have both arrived
  bool next(Write& write) {
    if (addresses_.empty() || data_.empty()) {
      return false;
    }
    write = data_.front();
    write.addr = addresses_.front();
    addresses_.pop_front();
    data_.pop_front();
    return true;
  }

  void respond(uint64_t tag, int resp, uint64_t cycle, std::mt19937_64& rng) {
    const int latency = 1 + static_cast<int>(rng() % settings_.b_max_latency);
    const uint64_t due = std::max(cycle + latency, pending_.empty() ? 0 : pending_.back().due);
    pending_.push_back({tag, due, resp});
  }

  // whether B is driven in this cycle
  bool b_valid(uint64_t cycle) {
    if (!driving_ && !pending_.empty() && pending_.front().due <= cycle) {
      driving_ = true;
    }
    return driving_;
  }

  int b_resp() const { return pending_.front().resp; }

  // B handshake, giving the tag of the write it answers
  uint64_t b_taken() {
    const uint64_t tag = pending_.front().tag;
    pending_.pop_front();
    driving_ = false;
    return tag;
  }

  bool b_driving() const { return driving_; }
  bool idle() const { return pending_.empty() && addresses_.empty(); }
  int outstanding() const { return static_cast<int>(pending_.size()); }

 private:
  struct Pending {
    uint64_t tag;
    uint64_t due;
    int resp;
  };

  WriteSettings settings_;
  std::deque<uint64_t> addresses_;
  std::deque<Write> data_;
  std::deque<Pending> pending_;
  bool driving_ = false;
};

}  // namespace axi_model

#endif
