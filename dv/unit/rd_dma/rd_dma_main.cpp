#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <type_traits>
#include <vector>

#include "Vtb_rd_dma.h"
#include "verilated.h"

namespace {

constexpr int kClients = 3;
constexpr int kLanes = 8;
constexpr int kSlots = 16;
constexpr uint64_t kBeatBytes = 32;
constexpr uint64_t kBurstBytes = 1024;
constexpr int kLaneLines = 128;
constexpr uint64_t kSqRingBytes = 64 * 256;
constexpr uint64_t kProgressLimit = 5000;
constexpr double kTargetBeatsPerCycle = 27.8 / 32.0;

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

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// memory content: every 8-byte word is a hash of its address
uint64_t memory_word(uint64_t addr) { return mix(addr ^ 0x6d63735f6d656dull); }

struct Settings {
  int max_latency = 200;
  bool fixed_latency = false;
  bool oldest_first = false;
  int ar_ready_percent = 80;
  int r_valid_percent = 85;
  int error_permille = 0;
  int consume_percent = 30;
  uint64_t drop_addr = ~uint64_t(0);
};

struct SlaveBurst {
  bool active = false;
  uint64_t addr = 0;
  int beats = 0;
  int next = 0;
  uint64_t ready_cycle = 0;
  bool dropped = false;
};

struct HeaderCommand {
  uint64_t addr;
  int beats;
};

struct HeaderBeat {
  uint64_t addr;
  bool error;
  bool last;
  bool lenient;
};

struct Stats {
  int headers_outside = 0;
  int error_beats = 0;
  int mid_burst_errors = 0;
  int peak_outstanding = 0;
};

struct PayloadCommand {
  uint64_t addr;
  uint32_t length;
};

struct DrainBeat {
  uint64_t addr;
  bool read_error;
  bool filler;
  bool first;
  bool last;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_rd_dma(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }

  void check(bool condition, const char* what, uint64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 30) {
        std::printf("FAIL cycle %llu: %s (0x%llx)\n", static_cast<unsigned long long>(cycle_), what,
                    static_cast<unsigned long long>(detail));
      }
    }
  }

  // slave response for a beat address, 0 for okay
  int beat_response(uint64_t addr) const {
    if (settings_.error_permille == 0) {
      return 0;
    }
    const uint64_t h = mix(addr ^ error_salt_);
    if (static_cast<int>(h % 1000) >= settings_.error_permille) {
      return 0;
    }
    return ((h >> 20) & 1) ? 3 : 2;
  }

  void configure(const Settings& settings) { settings_ = settings; }

  void set_region(uint64_t sq_base, uint64_t window_base, uint64_t window_size) {
    sq_base_ = sq_base;
    window_base_ = window_base;
    window_size_ = window_size;
    top_->sq_base_i = sq_base;
    top_->window_base_i = window_base;
    top_->window_size_i = window_size;
  }

  void set_watchdog(uint32_t limit) { top_->watchdog_limit_i = limit; }

  bool in_window(uint64_t addr, uint64_t bytes) const {
    const unsigned __int128 end = static_cast<unsigned __int128>(addr) + bytes;
    const unsigned __int128 window_end =
        static_cast<unsigned __int128>(window_base_) + window_size_;
    return addr >= window_base_ && end <= window_end;
  }

  bool in_ring(uint64_t addr, uint64_t bytes) const {
    return addr >= sq_base_ && addr + bytes <= sq_base_ + kSqRingBytes;
  }

  // reset of the block together with the memory and the lanes
  void reset(int cycles) {
    top_->rst_ni = 0;
    quiet_inputs();
    for (int i = 0; i < cycles; ++i) {
      half_cycle_low();
      // flops hold random values until the first edge in reset
      if (i == 0) {
        half_cycle_high();
        continue;
      }
      check(!top_->ar_valid_o && !top_->r_ready_o, "bus handshake active in reset");
      check(!top_->drain_valid_o && top_->data_valid_o == 0, "output valid in reset");
      half_cycle_high();
    }
    top_->rst_ni = 1;
    for (auto& burst : slave_) {
      burst = SlaveBurst{};
    }
    r_driving_ = false;
    for (int c = 0; c < kClients; ++c) {
      header_pending_[c].clear();
      header_expected_[c].clear();
    }
    for (int l = 0; l < kLanes; ++l) {
      payload_pending_[l].clear();
      drain_expected_[l].clear();
      lane_lines_[l] = 0;
    }
    aborted_ = false;
    last_progress_ = cycle_;
  }

  void job_start() {
    top_->job_start_i = 1;
    step();
    top_->job_start_i = 0;
    for (int l = 0; l < kLanes; ++l) {
      lane_lines_[l] = 0;
      drain_expected_[l].clear();
    }
    expected_payload_bytes_ = 0;
    expected_header_bytes_ = 0;
    aborted_ = false;
    top_->abort_i = 0;
  }

  void abort() {
    aborted_ = true;
    top_->abort_i = 1;
    for (int l = 0; l < kLanes; ++l) {
      payload_pending_[l].clear();
    }
    for (int c = 1; c < kClients; ++c) {
      for (auto& beat : header_expected_[c]) {
        beat.lenient = true;
      }
    }
  }

  void add_header(int client, uint64_t addr, int beats) {
    header_pending_[client].push_back({addr, beats});
  }

  void add_payload(int lane, uint64_t addr, uint32_t length) {
    payload_pending_[lane].push_back({addr, length});
  }

  bool work_left() const {
    for (int c = 0; c < kClients; ++c) {
      if (!header_pending_[c].empty() || !header_expected_[c].empty()) {
        return true;
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      if (!payload_pending_[l].empty() || (!aborted_ && !drain_expected_[l].empty())) {
        return true;
      }
    }
    return false;
  }

  int slave_outstanding() const {
    int count = 0;
    for (const auto& burst : slave_) {
      count += burst.active ? 1 : 0;
    }
    return count;
  }

  // run until every command is answered and the unit reports idle
  bool run_to_idle(uint64_t limit) {
    const uint64_t start = cycle_;
    while (cycle_ - start < limit) {
      step();
      if (!work_left() && slave_outstanding() == 0 && top_->idle_o) {
        return true;
      }
      if (cycle_ - last_progress_ > kProgressLimit) {
        check(false, "no progress", cycle_ - last_progress_);
        return false;
      }
    }
    check(false, "did not reach idle", limit);
    return false;
  }

  void check_byte_counts() {
    check(top_->payload_bytes_o == expected_payload_bytes_, "payload byte count",
          top_->payload_bytes_o);
    check(top_->header_bytes_o == expected_header_bytes_, "header byte count",
          top_->header_bytes_o);
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t drained_beats() const { return drained_beats_; }
  uint64_t ar_count() const { return ar_count_; }
  uint64_t last_drain_cycle() const { return last_drain_cycle_; }
  Vtb_rd_dma* top() { return top_; }
  std::mt19937_64& rng() { return rng_; }
  void set_error_salt(uint64_t salt) { error_salt_ = salt; }

  // one clock: drive inputs, settle, sample handshakes, then the edge
  void step() {
    drive_inputs();
    half_cycle_low();
    sample();
    half_cycle_high();
  }

 private:
  void half_cycle_low() {
    top_->clk_i = 0;
    top_->eval();
  }

  void half_cycle_high() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  void quiet_inputs() {
    top_->ar_ready_i = 0;
    top_->r_valid_i = 0;
    top_->cmd_valid_i = 0;
    top_->pay_valid_i = 0;
    top_->line_free_i = 0;
    top_->job_start_i = 0;
    top_->abort_i = 0;
  }

  int percent() { return static_cast<int>(rng_() % 100); }

  void drive_inputs() {
    top_->ar_ready_i = percent() < settings_.ar_ready_percent;

    // read data, interleaved across ids
    if (!r_driving_ && percent() < settings_.r_valid_percent) {
      std::vector<int> ready;
      for (int id = 0; id < kSlots; ++id) {
        const SlaveBurst& burst = slave_[id];
        if (burst.active && !burst.dropped && burst.ready_cycle <= cycle_) {
          ready.push_back(id);
        }
      }
      if (!ready.empty()) {
        r_id_ = ready[rng_() % ready.size()];
        if (settings_.oldest_first) {
          for (int id : ready) {
            if (slave_[id].ready_cycle < slave_[r_id_].ready_cycle) {
              r_id_ = id;
            }
          }
        }
        r_driving_ = true;
      }
    }
    top_->r_valid_i = r_driving_;
    if (r_driving_) {
      const SlaveBurst& burst = slave_[r_id_];
      const uint64_t addr = burst.addr + kBeatBytes * burst.next;
      top_->r_id_i = r_id_;
      for (int w = 0; w < 4; ++w) {
        const uint64_t word = memory_word(addr + 8 * w);
        top_->r_data_i[2 * w] = static_cast<uint32_t>(word);
        top_->r_data_i[2 * w + 1] = static_cast<uint32_t>(word >> 32);
      }
      top_->r_resp_i = beat_response(addr);
      top_->r_last_i = burst.next == burst.beats - 1;
    }

    // header commands
    for (int c = 0; c < kClients; ++c) {
      const bool offer = !header_pending_[c].empty() && (cmd_held_[c] || percent() < 60);
      cmd_held_[c] = offer;
      put(top_->cmd_valid_i, c, 1, offer);
      if (offer) {
        put(top_->cmd_addr_i, 64 * c, 64, header_pending_[c].front().addr);
        put(top_->cmd_beats_i, 6 * c, 6, header_pending_[c].front().beats);
      }
    }

    // payload commands and lane consumption
    for (int l = 0; l < kLanes; ++l) {
      const bool offer = !payload_pending_[l].empty() && (pay_held_[l] || percent() < 70);
      pay_held_[l] = offer;
      put(top_->pay_valid_i, l, 1, offer);
      if (offer) {
        put(top_->pay_addr_i, 64 * l, 64, payload_pending_[l].front().addr);
        put(top_->pay_length_i, 32 * l, 32, payload_pending_[l].front().length);
      }
      const bool consume = lane_lines_[l] > 0 && percent() < settings_.consume_percent;
      put(top_->line_free_i, l, 1, consume);
      if (consume) {
        --lane_lines_[l];
      }
    }
  }

  void sample() {
    // address channel
    if (top_->ar_valid_o && top_->ar_ready_i) {
      accept_ar();
    }

    // read data channel
    if (r_driving_ && top_->r_ready_o) {
      SlaveBurst& burst = slave_[r_id_];
      ++burst.next;
      if (burst.next == burst.beats) {
        burst = SlaveBurst{};
      }
      r_driving_ = false;
      last_progress_ = cycle_;
    }

    // command handshakes
    for (int c = 0; c < kClients; ++c) {
      if (get(top_->cmd_valid_i, c, 1) && get(top_->cmd_ready_o, c, 1)) {
        accept_header(c);
        cmd_held_[c] = false;
      }
    }
    for (int l = 0; l < kLanes; ++l) {
      if (get(top_->pay_valid_i, l, 1) && get(top_->pay_ready_o, l, 1)) {
        if (!aborted_) {
          accept_payload(l);
        }
        payload_pending_[l].pop_front();
        pay_held_[l] = false;
      }
    }

    // returned header beats
    for (int c = 0; c < kClients; ++c) {
      if (!get(top_->data_valid_o, c, 1)) {
        continue;
      }
      last_progress_ = cycle_;
      if (header_expected_[c].empty()) {
        check(false, "header beat with nothing expected", c);
        continue;
      }
      const HeaderBeat want = header_expected_[c].front();
      header_expected_[c].pop_front();
      const bool error = get(top_->data_error_o, c, 1);
      check(get(top_->data_last_o, c, 1) == want.last, "header last flag", want.addr);
      if (!want.lenient) {
        check(error == want.error, "header beat error", want.addr);
      }
      if (!error) {
        check(header_data_matches(c, want.addr), "header beat data", want.addr);
      }
    }

    // drained payload beats
    if (top_->drain_valid_o) {
      last_progress_ = cycle_;
      ++drained_beats_;
      last_drain_cycle_ = cycle_;
      const int lane = top_->drain_lane_o;
      check(!aborted_ || abort_grace_ > 0, "payload beat drained after abort", lane);
      ++lane_lines_[lane];
      check(lane_lines_[lane] <= kLaneLines, "lane input fifo overrun", lane);
      if (drain_expected_[lane].empty()) {
        check(aborted_, "drain beat with nothing expected", lane);
      } else {
        const DrainBeat want = drain_expected_[lane].front();
        drain_expected_[lane].pop_front();
        check(top_->drain_first_o == want.first, "drain first flag", want.addr);
        check(top_->drain_last_o == want.last, "drain last flag", want.addr);
        check(top_->drain_filler_o == want.filler, "drain filler flag", want.addr);
        check(top_->drain_read_error_o == want.read_error, "drain read error", want.addr);
        if (!want.read_error && !want.filler) {
          check(drain_data_matches(want.addr), "drain data", want.addr);
        }
      }
    }
    if (aborted_ && abort_grace_ > 0) {
      --abort_grace_;
    }
  }

  bool header_data_matches(int client, uint64_t addr) const {
    for (int w = 0; w < 4; ++w) {
      if (get(top_->data_data_o, 256 * client + 64 * w, 64) != memory_word(addr + 8 * w)) {
        return false;
      }
    }
    return true;
  }

  bool drain_data_matches(uint64_t addr) const {
    for (int w = 0; w < 4; ++w) {
      if (get(top_->drain_data_o, 64 * w, 64) != memory_word(addr + 8 * w)) {
        return false;
      }
    }
    return true;
  }

  void accept_ar() {
    ++ar_count_;
    last_progress_ = cycle_;
    const int id = top_->ar_id_o;
    const uint64_t addr = top_->ar_addr_o;
    const int beats = top_->ar_len_o + 1;
    check(!slave_[id].active, "arid reused while outstanding", id);
    check(beats <= 32, "burst longer than 32 beats", beats);
    check(top_->ar_size_o == 5 && top_->ar_burst_o == 1, "burst size or type", addr);
    check(top_->ar_cache_prot_o == 0, "arcache or arprot nonzero", addr);
    check(addr % kBeatBytes == 0, "unaligned burst", addr);
    check((addr % kBurstBytes) + kBeatBytes * beats <= kBurstBytes, "burst crosses 1 KiB", addr);
    check(in_window(addr, kBeatBytes * beats) || in_ring(addr, kBeatBytes * beats),
          "read outside every region", addr);
    check(!aborted_ || in_ring(addr, kBeatBytes * beats), "job read issued after abort", addr);
    SlaveBurst& burst = slave_[id];
    burst.active = true;
    burst.addr = addr;
    burst.beats = beats;
    burst.next = 0;
    const int latency = settings_.fixed_latency
                            ? settings_.max_latency
                            : 1 + static_cast<int>(rng_() % settings_.max_latency);
    burst.ready_cycle = cycle_ + latency;
    burst.dropped = addr == settings_.drop_addr;
    stats_.peak_outstanding = std::max(stats_.peak_outstanding, slave_outstanding());
  }

  void accept_header(int client) {
    const HeaderCommand command = header_pending_[client].front();
    header_pending_[client].pop_front();
    const uint64_t bytes = kBeatBytes * command.beats;
    const bool inside = client == 0 ? in_ring(command.addr, bytes) : in_window(command.addr, bytes);
    const bool synthetic = !inside || (aborted_ && client != 0);
    stats_.headers_outside += inside ? 0 : 1;
    if (!synthetic && client != 0) {
      expected_header_bytes_ += bytes;
    }
    for (int i = 0; i < command.beats; ++i) {
      const uint64_t addr = command.addr + kBeatBytes * i;
      header_expected_[client].push_back(
          {addr, synthetic || beat_response(addr) != 0, i == command.beats - 1, false});
    }
  }

  void accept_payload(int lane) {
    const PayloadCommand command = payload_pending_[lane].front();
    const uint64_t beats = (command.length + kBeatBytes - 1) / kBeatBytes;
    check(in_window(command.addr, kBeatBytes * beats), "payload outside the window", command.addr);
    expected_payload_bytes_ += kBeatBytes * beats;
    bool sticky = false;
    for (uint64_t i = 0; i < beats; ++i) {
      const uint64_t addr = command.addr + kBeatBytes * i;
      if (addr % kBurstBytes == 0) {
        sticky = false;
      }
      const bool error = beat_response(addr) != 0;
      stats_.error_beats += error ? 1 : 0;
      stats_.mid_burst_errors += (error && addr % kBurstBytes != 0) ? 1 : 0;
      sticky = sticky || error;
      drain_expected_[lane].push_back({addr, sticky, false, i == 0, i == beats - 1});
    }
  }

 public:
  // beats already reserved when abort rose may still leave in that cycle
  int abort_grace_ = 0;

 private:
  Vtb_rd_dma* top_;
  std::mt19937_64 rng_;
  Settings settings_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t error_salt_ = 0;
  uint64_t sq_base_ = 0;
  uint64_t window_base_ = 0;
  uint64_t window_size_ = 0;
  std::array<SlaveBurst, kSlots> slave_{};
  bool r_driving_ = false;
  int r_id_ = 0;
  std::array<std::deque<HeaderCommand>, kClients> header_pending_;
  std::array<std::deque<HeaderBeat>, kClients> header_expected_;
  std::array<bool, kClients> cmd_held_{};
  std::array<std::deque<PayloadCommand>, kLanes> payload_pending_;
  std::array<std::deque<DrainBeat>, kLanes> drain_expected_;
  std::array<bool, kLanes> pay_held_{};
  std::array<int, kLanes> lane_lines_{};
  bool aborted_ = false;
  uint64_t expected_payload_bytes_ = 0;
  uint64_t expected_header_bytes_ = 0;
  uint64_t drained_beats_ = 0;
  uint64_t last_drain_cycle_ = 0;
  uint64_t ar_count_ = 0;

 public:
  Stats stats_;
};

constexpr uint64_t kSqBase = 0x0000'0040'0000'0000ull;
constexpr uint64_t kWindowBase = 0x0000'0012'3450'0000ull;
constexpr uint64_t kWindowSize = 0x0000'0000'000f'ffa0ull;

// a header command of 1 to 32 beats that stays inside one 1 KiB block
HeaderCommand random_header(std::mt19937_64& rng, uint64_t base, uint64_t size) {
  const uint64_t block = base + kBurstBytes * (rng() % (size / kBurstBytes));
  const int start = static_cast<int>(rng() % 32);
  const int beats = 1 + static_cast<int>(rng() % (32 - start));
  return {block + kBeatBytes * start, beats};
}

void random_job(Bench& bench, int headers, int payloads, bool with_violations) {
  auto& rng = bench.rng();
  bench.job_start();
  for (int i = 0; i < headers; ++i) {
    const int client = static_cast<int>(rng() % kClients);
    HeaderCommand command = client == 0 ? random_header(rng, kSqBase, kSqRingBytes)
                                        : random_header(rng, kWindowBase, kWindowSize);
    if (with_violations && rng() % 8 == 0) {
      // below the region, or across its upper end
      command.addr = (rng() & 1)
                         ? command.addr - (client == 0 ? kSqRingBytes : kWindowSize)
                         : (client == 0 ? kSqBase + kSqRingBytes : kWindowBase + kWindowSize) -
                               kBeatBytes * (command.beats > 1 ? command.beats - 1 : 1);
      if (command.addr % kBurstBytes + kBeatBytes * command.beats > kBurstBytes) {
        command.beats = static_cast<int>((kBurstBytes - command.addr % kBurstBytes) / kBeatBytes);
      }
    }
    bench.add_header(client, command.addr, command.beats);
  }
  for (int i = 0; i < payloads; ++i) {
    const int lane = static_cast<int>(rng() % kLanes);
    uint32_t length;
    switch (rng() % 4) {
      case 0:
        length = 1 + static_cast<uint32_t>(rng() % 64);
        break;
      case 1:
        length = 1 + static_cast<uint32_t>(rng() % 2048);
        break;
      case 2:
        length = 1 + static_cast<uint32_t>(rng() % 8192);
        break;
      default:
        length = 1 + static_cast<uint32_t>(rng() % 65536);
        break;
    }
    const uint64_t span = ((length + kBeatBytes - 1) / kBeatBytes) * kBeatBytes;
    // payloads always lie inside the window, which the scanner guarantees
    const uint64_t addr =
        kWindowBase + kBeatBytes * (rng() % ((kWindowSize - span) / kBeatBytes + 1));
    bench.add_payload(lane, addr, length);
  }
}

void test_random(Bench& bench, int jobs, int headers, int payloads) {
  Settings settings;
  settings.error_permille = 8;
  bench.configure(settings);
  for (int job = 0; job < jobs; ++job) {
    bench.set_error_salt(job + 1);
    random_job(bench, headers, payloads, true);
    if (bench.run_to_idle(2'000'000)) {
      bench.check_byte_counts();
    }
  }
  std::printf(
      "random: %d jobs done at cycle %llu, %d header commands outside their region, %d payload"
      " error beats (%d mid-burst), %d reads in flight at peak\n",
      jobs, static_cast<unsigned long long>(bench.cycle()), bench.stats_.headers_outside,
      bench.stats_.error_beats, bench.stats_.mid_burst_errors,
      bench.stats_.peak_outstanding);
}

// 4 KiB payloads on every lane against a fixed 200-cycle memory
void test_throughput(Bench& bench, bool interleaved) {
  Settings settings;
  settings.oldest_first = !interleaved;
  settings.fixed_latency = true;
  settings.max_latency = 200;
  settings.ar_ready_percent = 100;
  settings.r_valid_percent = 100;
  settings.consume_percent = 100;
  bench.configure(settings);
  bench.job_start();
  const int per_lane = 24;
  for (int i = 0; i < per_lane; ++i) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const uint64_t addr = kWindowBase + 4096 * (kLanes * i + lane) + 32 * (lane % 4);
      bench.add_payload(lane, addr, 4096);
    }
  }
  const uint64_t start_beats = bench.drained_beats();
  const uint64_t start = bench.cycle();
  bench.run_to_idle(1'000'000);
  const uint64_t beats = bench.drained_beats() - start_beats;
  const double rate =
      static_cast<double>(beats) / static_cast<double>(bench.last_drain_cycle() - start);
  std::printf(
      "throughput, %s: %llu beats in %llu cycles from the first command, %.3f beats per"
      " cycle (%.1f bytes)\n",
      interleaved ? "beats interleaved at random" : "oldest burst first",
      static_cast<unsigned long long>(beats),
      static_cast<unsigned long long>(bench.last_drain_cycle() - start), rate, rate * 32);
  bench.check(rate >= kTargetBeatsPerCycle, "drain below 27.8 bytes per cycle",
              static_cast<uint64_t>(rate * 1000));
  bench.check_byte_counts();
}

// abort while all 16 slots are outstanding
void test_abort(Bench& bench) {
  Settings settings;
  settings.fixed_latency = true;
  settings.max_latency = 200;
  settings.error_permille = 8;
  bench.configure(settings);
  bench.set_error_salt(99);
  bench.job_start();
  for (int lane = 0; lane < kLanes; ++lane) {
    for (int i = 0; i < 4; ++i) {
      bench.add_payload(lane, kWindowBase + 8192 * (4 * lane + i), 5000);
    }
  }
  bench.add_header(1, kWindowBase + 0x80000, 32);
  uint64_t waited = 0;
  while (bench.slave_outstanding() < kSlots && waited < 2000) {
    bench.step();
    ++waited;
  }
  bench.check(bench.slave_outstanding() == kSlots, "16 reads in flight before abort",
              bench.slave_outstanding());
  const uint64_t ar_before = bench.ar_count();
  bench.abort_grace_ = 1;
  bench.abort();
  bench.add_header(2, kWindowBase + 0x1000, 4);
  bench.add_header(0, kSqBase + 0x300, 8);
  bench.run_to_idle(100'000);
  bench.check(bench.ar_count() == ar_before + 1, "only the descriptor read issued after abort",
              bench.ar_count() - ar_before);

  // the next job starts clean
  bench.top()->abort_i = 0;
  random_job(bench, 20, 20, false);
  if (bench.run_to_idle(2'000'000)) {
    bench.check_byte_counts();
  }
  std::printf("abort: done at cycle %llu\n", static_cast<unsigned long long>(bench.cycle()));
}

// a read that never returns must raise the memory timeout after the limit
void test_watchdog(Bench& bench) {
  Settings settings;
  settings.max_latency = 20;
  settings.ar_ready_percent = 100;
  settings.drop_addr = kWindowBase + 0x2000;
  bench.configure(settings);
  bench.set_watchdog(300);
  bench.job_start();
  bench.add_header(1, kWindowBase + 0x2000, 2);
  uint64_t issued_at = 0;
  for (int i = 0; i < 50 && issued_at == 0; ++i) {
    bench.step();
    if (bench.slave_outstanding() > 0) {
      issued_at = bench.cycle();
    }
  }
  bench.check(issued_at != 0, "dropped read issued");
  uint64_t raised_at = 0;
  for (int i = 0; i < 400 && raised_at == 0; ++i) {
    bench.step();
    if (bench.top()->mem_timeout_o) {
      raised_at = bench.cycle();
    }
  }
  bench.check(raised_at != 0, "memory timeout raised");
  bench.check(raised_at >= issued_at + 300, "memory timeout not before the limit",
              raised_at - issued_at);
  bench.check(raised_at <= issued_at + 310, "memory timeout soon after the limit",
              raised_at - issued_at);
  for (int i = 0; i < 20; ++i) {
    bench.step();
    bench.check(bench.top()->mem_timeout_o, "memory timeout sticky");
  }

  // only reset recovers, and the first command after it is served
  bench.reset(4);
  bench.check(!bench.top()->mem_timeout_o, "memory timeout cleared by reset");
  bench.set_watchdog(0x100000);
  bench.configure(Settings{});
  bench.job_start();
  bench.add_header(2, kWindowBase + 0x400, 3);
  bench.run_to_idle(10'000);
  bench.check_byte_counts();
}

void test_reset_in_traffic(Bench& bench) {
  Settings settings;
  settings.error_permille = 8;
  bench.configure(settings);
  random_job(bench, 40, 40, true);
  for (int i = 0; i < 700; ++i) {
    bench.step();
  }
  bench.reset(3);
  random_job(bench, 40, 40, true);
  if (bench.run_to_idle(2'000'000)) {
    bench.check_byte_counts();
  }
  std::printf("reset: done at cycle %llu\n", static_cast<unsigned long long>(bench.cycle()));
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 6;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0] != '\0') {
      seed = std::strtoull(arg + 6, nullptr, 0);
    }
  }
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (arg[0] != '\0') {
      jobs = std::atoi(arg + 6);
    }
  }

  Bench bench(&context, seed);
  bench.set_region(kSqBase, kWindowBase, kWindowSize);
  bench.set_watchdog(0x100000);
  bench.reset(4);

  test_random(bench, jobs, 150, 120);
  test_throughput(bench, false);
  test_throughput(bench, true);
  test_abort(bench);
  test_reset_in_traffic(bench);
  test_watchdog(bench);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("rd_dma: %llu checks, %llu failed\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
