#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <type_traits>
#include <vector>

#include "Vtb_rd_dma.h"
#include "axi_model.h"
#include "verilated.h"

namespace {

// clients 0 to 2 in every job, and client 3, the window list, in the join tests
constexpr int kClients = 4;
constexpr int kJobClients = 3;
constexpr int kListClient = 3;
constexpr int kLanes = 8;
constexpr int kSlots = 16;
constexpr uint64_t kBeatBytes = 32;
constexpr uint64_t kBurstBytes = 1024;
constexpr int kLaneLines = 128;
constexpr int kWindowLines = 16;
constexpr uint64_t kWindowBytes = 16;
// window bursts stay inside one aligned span of the window queue's size
constexpr uint64_t kWindowSpanBytes = kBeatBytes * kWindowLines;
constexpr uint64_t kSqRingBytes = 64 * 256;
constexpr uint64_t kProgressLimit = 5000;
constexpr double kTargetBeatsPerCycle = 27.8 / 32.0;
// payload positions count modulo 16, and a skip names one of the five positions from a
// lane's oldest undrained payload: the four blocks a lane holds and one more
constexpr int kPositions = 16;
constexpr int kLaneBlocks = 4;
constexpr int kSkipWindow = kLaneBlocks + 1;
// beats granted by the drain arbiter leave three cycles later, and a skip takes effect for
// beats granted after its own cycle
constexpr uint64_t kGrantToDrain = 3;

using axi_model::get;
using axi_model::mix;
using axi_model::put;

// memory content: every 8-byte word is a hash of its address
uint64_t memory_word(uint64_t addr) { return mix(addr ^ 0x6d63735f6d656dull); }

struct Settings {
  axi_model::ReadSettings bus;
  int error_permille = 0;
  int consume_percent = 30;
  // payloads a lane holds at once, accepted and not fully drained, 0 for no limit
  int lane_payloads = 0;
  // chance per cycle and lane, in thousandths, of a skip of the oldest payload or of one
  // already drained
  int skip_permille = 0;
  // chance per cycle that a lane frees a window queue line it holds
  int window_consume_percent = 30;
  // chance per cycle and lane, in thousandths, of a window-only skip of the oldest window read
  int window_skip_permille = 0;
};

struct HeaderCommand {
  uint64_t addr;
  int beats;
  // a join job's B descriptor, read by the descriptor client wherever it lies
  bool second = false;
};

struct HeaderBeat {
  uint64_t addr;
  bool error;
  bool last;
  bool lenient;
};

struct Stats {
  int headers_outside = 0;
  int windows_outside = 0;
  int window_beats = 0;
  int window_error_beats = 0;
  int window_mid_burst_errors = 0;
  int window_fillers = 0;
  int window_odd_starts = 0;
  int window_kib_crossings = 0;
  int lane_switches = 0;
  int skips_sent = 0;
  int skips_taken = 0;
  int window_skips_sent = 0;
  int window_skips_taken = 0;
  int filler_beats = 0;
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
  uint64_t payload;
  bool first;
  bool last;
  // a window read outside the join area: error beats without a read
  bool outside = false;
};

struct WindowCommand {
  uint64_t addr;
  uint32_t count;
};

struct PayloadBurst {
  uint64_t addr;
  int beats;
  bool issued;
};

// a payload of one lane, numbered from job start
struct Payload {
  uint64_t addr;
  uint64_t beats;
  std::vector<PayloadBurst> bursts;
};

struct Skip {
  int pos;
  uint64_t cycle;
};

// a join job runs a B phase and then an A phase, each counting its bytes from zero
enum class Phase { kPlain, kJoinB, kJoinA };

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vtb_rd_dma(context)), rng_(seed), slave_(kSlots) {}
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
    return axi_model::error_response(addr, error_salt_, settings_.error_permille);
  }

  void configure(const Settings& settings) {
    settings_ = settings;
    slave_.configure(settings.bus);
  }

  axi_model::ReadSlave& slave() { return slave_; }

  void set_region(uint64_t sq_base, uint64_t window_base, uint64_t window_size) {
    sq_base_ = sq_base;
    window_base_ = window_base;
    window_size_ = window_size;
    top_->sq_base_i = sq_base;
    top_->window_base_i = window_base;
    top_->window_size_i = window_size;
  }

  void set_watchdog(uint32_t limit) { top_->watchdog_limit_i = limit; }

  // taken by the unit at the next job start
  void set_join(uint64_t base, uint64_t size) {
    join_base_ = base;
    join_size_ = size;
    top_->join_base_i = base;
    top_->join_size_i = size;
  }

  // whole windows inside the join area
  bool in_join(uint64_t addr, uint64_t bytes) const {
    const unsigned __int128 end = static_cast<unsigned __int128>(addr) + bytes;
    const unsigned __int128 join_end = static_cast<unsigned __int128>(join_base_) + join_size_;
    return addr >= join_base_ && end <= join_end;
  }

  // whole beats that hold a window of the join area
  bool in_join_beats(uint64_t addr, uint64_t bytes) const {
    const unsigned __int128 join_end = static_cast<unsigned __int128>(join_base_) + join_size_;
    const unsigned __int128 last = static_cast<unsigned __int128>(addr) + bytes - kBeatBytes;
    return addr >= join_base_ && last < join_end;
  }

  bool in_window(uint64_t addr, uint64_t bytes) const {
    const unsigned __int128 end = static_cast<unsigned __int128>(addr) + bytes;
    const unsigned __int128 window_end =
        static_cast<unsigned __int128>(window_base_) + window_size_;
    return addr >= window_base_ && end <= window_end;
  }

  bool in_ring(uint64_t addr, uint64_t bytes) const {
    return addr >= sq_base_ && addr + bytes <= sq_base_ + kSqRingBytes;
  }

  // inside a B descriptor read that the descriptor client was given
  bool in_second(uint64_t addr, uint64_t bytes) const {
    for (const auto& [base, size] : second_reads_) {
      if (addr >= base && addr + bytes <= base + size) {
        return true;
      }
    }
    return false;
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
    slave_.clear();
    for (int c = 0; c < kClients; ++c) {
      header_pending_[c].clear();
      header_expected_[c].clear();
    }
    for (int l = 0; l < kLanes; ++l) {
      payload_pending_[l].clear();
      window_pending_[l].clear();
      lane_lines_[l] = 0;
      window_lines_[l] = 0;
    }
    clear_lanes();
    aborted_ = false;
    last_progress_ = cycle_;
  }

  void job_start(Phase phase = Phase::kPlain) {
    top_->join_job_i = phase != Phase::kPlain;
    top_->join_phase_b_i = phase == Phase::kJoinB;
    top_->job_start_i = 1;
    step();
    top_->job_start_i = 0;
    for (int l = 0; l < kLanes; ++l) {
      lane_lines_[l] = 0;
      window_lines_[l] = 0;
    }
    clear_lanes();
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
      window_pending_[l].clear();
    }
    for (int c = 1; c < kClients; ++c) {
      for (auto& beat : header_expected_[c]) {
        beat.lenient = true;
      }
    }
  }

  void add_header(int client, uint64_t addr, int beats, bool second = false) {
    header_pending_[client].push_back({addr, beats, second});
  }

  void add_payload(int lane, uint64_t addr, uint32_t length) {
    payload_pending_[lane].push_back({addr, length});
  }

  void add_windows(int lane, uint64_t addr, uint32_t count) {
    window_pending_[lane].push_back({addr, count});
  }

  // a skip presented in the next cycle
  void skip(int lane, int pos) { skip_request_[lane].push_back(pos); }
  // a window-only skip, as the window queue sends after a block's last window used
  void window_skip(int lane, int pos) { window_skip_request_[lane].push_back(pos); }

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
      if (!window_pending_[l].empty() || (!aborted_ && !window_expected_[l].empty())) {
        return true;
      }
    }
    return false;
  }

  // run until every command is answered and the unit reports idle
  bool run_to_idle(uint64_t limit) {
    const uint64_t start = cycle_;
    while (cycle_ - start < limit) {
      step();
      if (!work_left() && slave_.outstanding() == 0 && top_->idle_o) {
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

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) {
      step();
    }
  }

  // a skipped payload counts only the bursts that were read
  uint64_t skipped_unread_bytes() const {
    uint64_t bytes = 0;
    for (int l = 0; l < kLanes; ++l) {
      for (const auto& [index, from] : skip_from_[l]) {
        if (index < payloads_[l].size()) {
          for (const PayloadBurst& burst : payloads_[l][index].bursts) {
            bytes += burst.issued ? 0 : kBeatBytes * burst.beats;
          }
        }
      }
    }
    return bytes;
  }

  void check_byte_counts() {
    const uint64_t payload_bytes = expected_payload_bytes_ - skipped_unread_bytes();
    check(top_->payload_bytes_o == payload_bytes, "payload byte count", top_->payload_bytes_o);
    check(top_->header_bytes_o == expected_header_bytes_, "header byte count",
          top_->header_bytes_o);
  }

  // beats of a lane's payload seen on the drain, and whether a skip hit it
  uint64_t drained(int lane, uint64_t index) const {
    return index < payload_drained_[lane].size() ? payload_drained_[lane][index] : 0;
  }
  uint64_t payload_count(int lane) const { return payloads_[lane].size(); }
  bool skipped(int lane, uint64_t index) const { return skip_from_[lane].count(index) != 0; }
  uint64_t fillers(int lane) const { return lane_fillers_[lane]; }
  uint64_t window_drained(int lane, uint64_t index) const {
    return index < window_drained_[lane].size() ? window_drained_[lane][index] : 0;
  }
  uint64_t window_reads(int lane) const { return windows_[lane].size(); }
  bool window_skipped(int lane, uint64_t index) const {
    return window_skip_from_[lane].count(index) != 0;
  }
  uint64_t window_fillers(int lane) const { return window_fillers_[lane]; }
  int window_lines(int lane) const { return window_lines_[lane]; }
  int peak_window_lines() const { return peak_window_lines_; }

  uint64_t cycle() const { return cycle_; }
  uint64_t drained_beats() const { return drained_beats_; }
  uint64_t ar_count() const { return ar_count_; }
  uint64_t last_ar_cycle() const { return last_ar_cycle_; }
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
    top_->cmd_second_i = 0;
    top_->pay_valid_i = 0;
    top_->line_free_i = 0;
    top_->skip_valid_i = 0;
    top_->win_valid_i = 0;
    top_->win_line_free_i = 0;
    top_->win_skip_valid_i = 0;
    top_->job_start_i = 0;
    top_->join_job_i = 0;
    top_->join_phase_b_i = 0;
    top_->abort_i = 0;
  }

  void clear_lanes() {
    for (int l = 0; l < kLanes; ++l) {
      drain_expected_[l].clear();
      payloads_[l].clear();
      payload_drained_[l].clear();
      last_cycles_[l].clear();
      skips_[l].clear();
      skip_from_[l].clear();
      skip_request_[l].clear();
      window_skips_[l].clear();
      window_skip_request_[l].clear();
      lane_fillers_[l] = 0;
      window_expected_[l].clear();
      windows_[l].clear();
      window_drained_[l].clear();
      window_last_cycles_[l].clear();
      window_skip_from_[l].clear();
      window_fillers_[l] = 0;
      last_drain_window_[l] = false;
    }
    recent_ars_.clear();
  }

  int percent() { return static_cast<int>(rng_() % 100); }

  // payloads of a lane accepted whose last beat has not been seen
  int lane_open(int lane) const {
    return static_cast<int>(payloads_[lane].size() - last_cycles_[lane].size());
  }

  void drive_inputs() {
    top_->ar_ready_i = slave_.ar_ready(rng_);

    // read data, interleaved across ids
    const axi_model::ReadSlave::Beat* beat = slave_.drive(cycle_, rng_);
    top_->r_valid_i = beat != nullptr;
    if (beat != nullptr) {
      top_->r_id_i = beat->id;
      for (int w = 0; w < 4; ++w) {
        const uint64_t word = memory_word(beat->addr + 8 * w);
        top_->r_data_i[2 * w] = static_cast<uint32_t>(word);
        top_->r_data_i[2 * w + 1] = static_cast<uint32_t>(word >> 32);
      }
      top_->r_resp_i = beat_response(beat->addr);
      top_->r_last_i = beat->last;
    }
    r_beat_ = beat;

    // header commands
    for (int c = 0; c < kClients; ++c) {
      const bool offer = !header_pending_[c].empty() && (cmd_held_[c] || percent() < 60);
      cmd_held_[c] = offer;
      put(top_->cmd_valid_i, c, 1, offer);
      if (offer) {
        put(top_->cmd_addr_i, 64 * c, 64, header_pending_[c].front().addr);
        put(top_->cmd_beats_i, 6 * c, 6, header_pending_[c].front().beats);
      }
      if (c == 0) {
        top_->cmd_second_i = offer && header_pending_[c].front().second;
      }
    }

    // payload commands, lane consumption and skips
    for (int l = 0; l < kLanes; ++l) {
      const bool room = settings_.lane_payloads == 0 || aborted_ ||
                        lane_open(l) < settings_.lane_payloads;
      const bool offer =
          !payload_pending_[l].empty() && (pay_held_[l] || (room && percent() < 70));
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
      const bool window_offer =
          !window_pending_[l].empty() && (win_held_[l] || (room && percent() < 70));
      win_held_[l] = window_offer;
      put(top_->win_valid_i, l, 1, window_offer);
      if (window_offer) {
        put(top_->win_addr_i, 64 * l, 64, window_pending_[l].front().addr);
        put(top_->win_count_i, 32 * l, 32, window_pending_[l].front().count);
      }
      const bool window_consume =
          window_lines_[l] > 0 && percent() < settings_.window_consume_percent;
      put(top_->win_line_free_i, l, 1, window_consume);
      if (window_consume) {
        --window_lines_[l];
      }
      if (settings_.skip_permille > 0 && skip_request_[l].empty() && !aborted_ && lane_open(l) > 0 &&
          static_cast<int>(rng_() % 1000) < settings_.skip_permille) {
        const uint64_t done = last_cycles_[l].size();
        const int pick = percent();
        uint64_t target = done;
        if (done > 0 && pick < 25) {
          target = done - 1 - rng_() % std::min<uint64_t>(done, kLaneBlocks);
        } else if (pick < 40) {
          target = done + rng_() % static_cast<uint64_t>(lane_open(l));
        }
        skip_request_[l].push_back(static_cast<int>(target % kPositions));
      }
      const bool skip = !skip_request_[l].empty();
      put(top_->skip_valid_i, l, 1, skip);
      if (skip) {
        put(top_->skip_pos_i, 4 * l, 4, skip_request_[l].front());
        skips_[l].push_back({skip_request_[l].front(), cycle_});
        skip_request_[l].pop_front();
        ++stats_.skips_sent;
      }
      if (settings_.window_skip_permille > 0 && window_skip_request_[l].empty() && !aborted_ &&
          windows_[l].size() > window_last_cycles_[l].size() &&
          static_cast<int>(rng_() % 1000) < settings_.window_skip_permille) {
        const uint64_t done = window_last_cycles_[l].size();
        const uint64_t target = (done > 0 && percent() < 20) ? done - 1 : done + rng_() % 2;
        window_skip_request_[l].push_back(static_cast<int>(target % kPositions));
      }
      const bool window_skip = !window_skip_request_[l].empty();
      put(top_->win_skip_valid_i, l, 1, window_skip);
      if (window_skip) {
        put(top_->win_skip_pos_i, 4 * l, 4, window_skip_request_[l].front());
        window_skips_[l].push_back({window_skip_request_[l].front(), cycle_});
        window_skip_request_[l].pop_front();
        ++stats_.window_skips_sent;
      }
    }
  }

  // A skip of position p in cycle t names the payload numbered from the count of the lane's
  // payloads whose last beat was granted before cycle t, so left the drain by cycle t + 2, when
  // p lies within five positions of that count. A payload whose last beat is granted in cycle t
  // itself is not skipped. Beats of the named payload granted after cycle t leave as fillers.
  static bool skip_target(const std::vector<uint64_t>& last_cycles, const Skip& skip,
                          uint64_t* index) {
    const uint64_t granted_at = skip.cycle + kGrantToDrain;
    uint64_t before = 0;
    while (before < last_cycles.size() && last_cycles[before] < granted_at) {
      ++before;
    }
    const int offset =
        (skip.pos - static_cast<int>(before % kPositions) + kPositions) % kPositions;
    if (offset >= kSkipWindow) {
      return false;
    }
    *index = before + offset;
    return !(offset == 0 && before < last_cycles.size() && last_cycles[before] == granted_at);
  }

  // A skip acts on the lane's window reads by the same rule, counted from the window reads whose
  // last beat left, since the lane drains a block's windows before the block ends. A window-only
  // skip acts on them alone.
  bool resolve_window_skip(int lane, const Skip& skip) {
    uint64_t index = 0;
    if (!skip_target(window_last_cycles_[lane], skip, &index)) {
      return false;
    }
    const bool fresh = window_skip_from_[lane].count(index) == 0;
    if (fresh) {
      window_skip_from_[lane][index] = skip.cycle + kGrantToDrain + 1;
      for (const auto& [cycle, addr] : recent_ars_) {
        if (cycle > skip.cycle + 1) {
          check_not_skipped_window_read(lane, index, addr);
        }
      }
    }
    return fresh;
  }

  void check_not_skipped_window_read(int lane, uint64_t index, uint64_t addr) {
    if (settings_.bus.ar_ready_percent != 100 || index >= windows_[lane].size()) {
      return;
    }
    for (const PayloadBurst& burst : windows_[lane][index].bursts) {
      check(burst.addr != addr, "window burst of a skipped block read after the skip", addr);
    }
  }

  void resolve_skips() {
    for (int l = 0; l < kLanes; ++l) {
      while (!window_skips_[l].empty() && window_skips_[l].front().cycle + kGrantToDrain + 1 <= cycle_) {
        if (resolve_window_skip(l, window_skips_[l].front())) ++stats_.window_skips_taken;
        window_skips_[l].pop_front();
      }
      while (!skips_[l].empty() && skips_[l].front().cycle + kGrantToDrain + 1 <= cycle_) {
        const Skip skip = skips_[l].front();
        skips_[l].pop_front();
        resolve_window_skip(l, skip);
        uint64_t index = 0;
        if (!skip_target(last_cycles_[l], skip, &index)) {
          continue;
        }
        if (skip_from_[l].count(index) == 0) {
          skip_from_[l][index] = skip.cycle + kGrantToDrain + 1;
          ++stats_.skips_taken;
          // bursts granted after the skip's cycle must not have been read
          for (const auto& [cycle, addr] : recent_ars_) {
            if (cycle > skip.cycle + 1) {
              check_not_skipped_read(l, index, addr);
            }
          }
        }
      }
    }
  }

  // only meaningful where AR is always ready, so that AR follows the grant by one cycle
  void check_not_skipped_read(int lane, uint64_t index, uint64_t addr) {
    if (settings_.bus.ar_ready_percent != 100 || index >= payloads_[lane].size()) {
      return;
    }
    for (const PayloadBurst& burst : payloads_[lane][index].bursts) {
      check(burst.addr != addr, "burst of a skipped payload read after the skip", addr);
    }
  }

  void sample() {
    resolve_skips();

    // address channel
    if (top_->ar_valid_o && top_->ar_ready_i) {
      accept_ar();
    }

    // read data channel
    if (r_beat_ != nullptr && top_->r_ready_o) {
      slave_.taken();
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
      if (get(top_->win_valid_i, l, 1) && get(top_->win_ready_o, l, 1)) {
        if (!aborted_) {
          accept_windows(l);
        }
        window_pending_[l].pop_front();
        win_held_[l] = false;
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

    // drained window beats
    if (top_->drain_valid_o && top_->drain_window_o) {
      last_progress_ = cycle_;
      ++drained_beats_;
      last_drain_cycle_ = cycle_;
      sample_window_beat();
    }

    // drained payload beats
    if (top_->drain_valid_o && !top_->drain_window_o) {
      last_progress_ = cycle_;
      ++drained_beats_;
      last_drain_cycle_ = cycle_;
      const int lane = top_->drain_lane_o;
      stats_.lane_switches += last_drain_window_[lane] ? 1 : 0;
      last_drain_window_[lane] = false;
      check(!aborted_ || abort_grace_ > 0, "payload beat drained after abort", lane);
      ++lane_lines_[lane];
      check(lane_lines_[lane] <= kLaneLines, "lane input fifo overrun", lane);
      if (drain_expected_[lane].empty()) {
        check(aborted_, "drain beat with nothing expected", lane);
      } else {
        const DrainBeat want = drain_expected_[lane].front();
        drain_expected_[lane].pop_front();
        const auto skip = skip_from_[lane].find(want.payload);
        const bool filler = skip != skip_from_[lane].end() && cycle_ >= skip->second;
        check(top_->drain_first_o == want.first, "drain first flag", want.addr);
        check(top_->drain_last_o == want.last, "drain last flag", want.addr);
        check(top_->drain_filler_o == filler, "drain filler flag", want.addr);
        if (filler) {
          check(!top_->drain_read_error_o, "filler with read error", want.addr);
          check(drain_data_zero(), "filler data not zero", want.addr);
          ++lane_fillers_[lane];
          ++stats_.filler_beats;
        } else {
          check(top_->drain_read_error_o == want.read_error, "drain read error", want.addr);
          if (!want.read_error) {
            check(drain_data_matches(want.addr), "drain data", want.addr);
          }
        }
        ++payload_drained_[lane][want.payload];
        if (want.last) {
          last_cycles_[lane].push_back(cycle_);
        }
      }
    }
    if (aborted_ && abort_grace_ > 0) {
      --abort_grace_;
    }
  }

  void sample_window_beat() {
    const int lane = top_->drain_lane_o;
    check(!aborted_ || abort_grace_ > 0, "window beat drained after abort", lane);
    stats_.lane_switches += last_drain_window_[lane] ? 0 : 1;
    last_drain_window_[lane] = true;
    ++window_lines_[lane];
    peak_window_lines_ = std::max(peak_window_lines_, window_lines_[lane]);
    check(window_lines_[lane] <= kWindowLines, "window queue overrun", lane);
    if (window_expected_[lane].empty()) {
      check(aborted_, "window beat with nothing expected", lane);
      return;
    }
    const DrainBeat want = window_expected_[lane].front();
    window_expected_[lane].pop_front();
    const auto skip = window_skip_from_[lane].find(want.payload);
    const bool filler = skip != window_skip_from_[lane].end() && cycle_ >= skip->second;
    check(top_->drain_first_o == want.first, "window first flag", want.addr);
    check(top_->drain_last_o == want.last, "window last flag", want.addr);
    check(top_->drain_filler_o == filler, "window filler flag", want.addr);
    ++stats_.window_beats;
    if (filler) {
      check(!top_->drain_read_error_o, "window filler with read error", want.addr);
      check(drain_data_zero(), "window filler data not zero", want.addr);
      ++window_fillers_[lane];
      ++stats_.window_fillers;
    } else {
      check(top_->drain_read_error_o == want.read_error, "window read error", want.addr);
      if (!want.read_error) {
        check(drain_data_matches(want.addr), "window data", want.addr);
      }
    }
    ++window_drained_[lane][want.payload];
    if (want.last) {
      window_last_cycles_[lane].push_back(cycle_);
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

  bool drain_data_zero() const {
    for (int w = 0; w < 4; ++w) {
      if (get(top_->drain_data_o, 64 * w, 64) != 0) {
        return false;
      }
    }
    return true;
  }

  void accept_ar() {
    ++ar_count_;
    last_ar_cycle_ = cycle_;
    last_progress_ = cycle_;
    const int id = top_->ar_id_o;
    const uint64_t addr = top_->ar_addr_o;
    const int beats = top_->ar_len_o + 1;
    check(!slave_.active(id), "arid reused while outstanding", id);
    check(beats <= 32, "burst longer than 32 beats", beats);
    check(top_->ar_size_o == 5 && top_->ar_burst_o == 1, "burst size or type", addr);
    check(top_->ar_cache_prot_o == 0, "arcache or arprot nonzero", addr);
    check(addr % kBeatBytes == 0, "unaligned burst", addr);
    check((addr % kBurstBytes) + kBeatBytes * beats <= kBurstBytes, "burst crosses 1 KiB", addr);
    const bool join_read = join_size_ != 0 && in_join_beats(addr, kBeatBytes * beats);
    const bool second_read = in_second(addr, kBeatBytes * beats);
    check(in_window(addr, kBeatBytes * beats) || in_ring(addr, kBeatBytes * beats) || join_read ||
              second_read,
          "read outside every region", addr);
    check(!aborted_ || in_ring(addr, kBeatBytes * beats) || second_read,
          "job read issued after abort", addr);
    slave_.accept(id, addr, beats, cycle_, rng_);
    stats_.peak_outstanding = std::max(stats_.peak_outstanding, slave_.outstanding());

    // mark the payload burst read, and check it against skips already taken
    for (int l = 0; l < kLanes; ++l) {
      for (uint64_t index = last_cycles_[l].size(); index < payloads_[l].size(); ++index) {
        for (PayloadBurst& burst : payloads_[l][index].bursts) {
          if (burst.addr == addr && burst.beats == beats && !burst.issued) {
            burst.issued = true;
            if (skip_from_[l].count(index) != 0) {
              check_not_skipped_read(l, index, addr);
            }
          }
        }
      }
    }
    // window bursts fit the window queue and never cross its span
    for (int l = 0; l < kLanes; ++l) {
      for (uint64_t index = window_last_cycles_[l].size(); index < windows_[l].size(); ++index) {
        for (PayloadBurst& burst : windows_[l][index].bursts) {
          if (burst.addr == addr && burst.beats == beats && !burst.issued) {
            burst.issued = true;
            check(join_read, "window burst outside the join area", addr);
            check(beats <= kWindowLines, "window burst longer than the window queue", addr);
            if (window_skip_from_[l].count(index) != 0) {
              check_not_skipped_window_read(l, index, addr);
            }
          }
        }
      }
    }
    recent_ars_.push_back({cycle_, addr});
    while (recent_ars_.size() > 8) {
      recent_ars_.pop_front();
    }
  }

  void accept_header(int client) {
    const HeaderCommand command = header_pending_[client].front();
    header_pending_[client].pop_front();
    const uint64_t bytes = kBeatBytes * command.beats;
    const bool inside = client == 0             ? command.second || in_ring(command.addr, bytes)
                        : client == kListClient ? in_join_beats(command.addr, bytes)
                                                : in_window(command.addr, bytes);
    if (command.second) {
      second_reads_.push_back({command.addr, bytes});
    }
    const bool synthetic = !inside || (aborted_ && client != 0);
    stats_.headers_outside += inside ? 0 : 1;
    if (!synthetic && client != 0 && client != kListClient) {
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
    const uint64_t index = payloads_[lane].size();
    Payload payload{command.addr, beats, {}};
    bool sticky = false;
    for (uint64_t i = 0; i < beats; ++i) {
      const uint64_t addr = command.addr + kBeatBytes * i;
      if (i == 0 || addr % kBurstBytes == 0) {
        payload.bursts.push_back({addr, 0, false});
        sticky = false;
      }
      ++payload.bursts.back().beats;
      const bool error = beat_response(addr) != 0;
      stats_.error_beats += error ? 1 : 0;
      stats_.mid_burst_errors += (error && addr % kBurstBytes != 0) ? 1 : 0;
      sticky = sticky || error;
      drain_expected_[lane].push_back({addr, sticky, index, i == 0, i == beats - 1});
    }
    payloads_[lane].push_back(payload);
    payload_drained_[lane].push_back(0);
  }

  // The windows' aligned beats, in bursts that end at each span boundary. A read outside the
  // join area leaves as error beats without a read.
  void accept_windows(int lane) {
    const WindowCommand command = window_pending_[lane].front();
    const bool inside = in_join(command.addr, kWindowBytes * command.count);
    const uint64_t start = command.addr & ~(kBeatBytes - 1);
    const uint64_t beats =
        (command.count + (command.addr % kBeatBytes != 0 ? 1 : 0) + 1) / 2;
    stats_.windows_outside += inside ? 0 : 1;
    stats_.window_odd_starts += command.addr % kBeatBytes != 0 ? 1 : 0;
    stats_.window_kib_crossings +=
        start / kBurstBytes != (start + kBeatBytes * beats - 1) / kBurstBytes ? 1 : 0;
    const uint64_t index = windows_[lane].size();
    Payload read{start, beats, {}};
    bool sticky = false;
    for (uint64_t i = 0; i < beats; ++i) {
      const uint64_t addr = start + kBeatBytes * i;
      if (i == 0 || addr % kWindowSpanBytes == 0) {
        if (inside) {
          read.bursts.push_back({addr, 0, false});
        }
        sticky = false;
      }
      if (inside) {
        ++read.bursts.back().beats;
      }
      const bool error = !inside || beat_response(addr) != 0;
      if (inside && error) {
        ++stats_.window_error_beats;
        stats_.window_mid_burst_errors += addr % kWindowSpanBytes != 0 ? 1 : 0;
      }
      sticky = sticky || error;
      window_expected_[lane].push_back({addr, sticky, index, i == 0, i == beats - 1, !inside});
    }
    windows_[lane].push_back(read);
    window_drained_[lane].push_back(0);
  }

 public:
  // beats already reserved when abort rose may still leave in that cycle
  int abort_grace_ = 0;

 private:
  Vtb_rd_dma* top_;
  std::mt19937_64 rng_;
  Settings settings_;
  axi_model::ReadSlave slave_;
  const axi_model::ReadSlave::Beat* r_beat_ = nullptr;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t error_salt_ = 0;
  uint64_t sq_base_ = 0;
  uint64_t window_base_ = 0;
  uint64_t window_size_ = 0;
  std::array<std::deque<HeaderCommand>, kClients> header_pending_;
  std::array<std::deque<HeaderBeat>, kClients> header_expected_;
  std::array<bool, kClients> cmd_held_{};
  std::vector<std::pair<uint64_t, uint64_t>> second_reads_;
  std::array<std::deque<PayloadCommand>, kLanes> payload_pending_;
  std::array<std::deque<DrainBeat>, kLanes> drain_expected_;
  std::array<std::vector<Payload>, kLanes> payloads_;
  std::array<std::vector<uint64_t>, kLanes> payload_drained_;
  std::array<std::vector<uint64_t>, kLanes> last_cycles_;
  std::array<std::deque<Skip>, kLanes> skips_;
  std::array<std::map<uint64_t, uint64_t>, kLanes> skip_from_;
  std::array<std::deque<int>, kLanes> skip_request_;
  std::array<std::deque<int>, kLanes> window_skip_request_;
  std::array<std::deque<Skip>, kLanes> window_skips_;
  std::array<uint64_t, kLanes> lane_fillers_{};
  std::deque<std::pair<uint64_t, uint64_t>> recent_ars_;
  std::array<bool, kLanes> pay_held_{};
  std::array<int, kLanes> lane_lines_{};
  uint64_t join_base_ = 0;
  uint64_t join_size_ = 0;
  std::array<std::deque<WindowCommand>, kLanes> window_pending_;
  std::array<std::deque<DrainBeat>, kLanes> window_expected_;
  std::array<std::vector<Payload>, kLanes> windows_;
  std::array<std::vector<uint64_t>, kLanes> window_drained_;
  std::array<std::vector<uint64_t>, kLanes> window_last_cycles_;
  std::array<std::map<uint64_t, uint64_t>, kLanes> window_skip_from_;
  std::array<uint64_t, kLanes> window_fillers_{};
  std::array<bool, kLanes> win_held_{};
  std::array<int, kLanes> window_lines_{};
  std::array<bool, kLanes> last_drain_window_{};
  int peak_window_lines_ = 0;
  bool aborted_ = false;
  uint64_t expected_payload_bytes_ = 0;
  uint64_t expected_header_bytes_ = 0;
  uint64_t drained_beats_ = 0;
  uint64_t last_drain_cycle_ = 0;
  uint64_t ar_count_ = 0;
  uint64_t last_ar_cycle_ = 0;

 public:
  Stats stats_;
};

constexpr uint64_t kSqBase = 0x0000'0040'0000'0000ull;
constexpr uint64_t kWindowBase = 0x0000'0012'3450'0000ull;
constexpr uint64_t kWindowSize = 0x0000'0000'000f'ffa0ull;
// an odd number of windows, so the area ends in the middle of a beat
constexpr uint64_t kJoinBase = 0x0000'0023'4560'0000ull;
constexpr uint64_t kJoinSize = 0x0000'0000'0001'fff0ull;
constexpr uint64_t kJoinWindows = kJoinSize / kWindowBytes;
constexpr uint64_t kBDescriptor = 0x0000'0031'0000'0800ull;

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
    const int client = static_cast<int>(rng() % kJobClients);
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
  settings.bus.oldest_first = !interleaved;
  settings.bus.fixed_latency = true;
  settings.bus.max_latency = 200;
  settings.bus.ar_ready_percent = 100;
  settings.bus.r_valid_percent = 100;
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

// The throughput run as an A phase: every 4 KiB payload has a window read of eight windows, one
// per 512 bytes of payload, which share the slots and the drain with the payload.
void test_join_throughput(Bench& bench) {
  Settings settings;
  settings.bus.fixed_latency = true;
  settings.bus.max_latency = 200;
  settings.bus.ar_ready_percent = 100;
  settings.bus.r_valid_percent = 100;
  settings.consume_percent = 100;
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.set_join(kJoinBase, kJoinSize);
  bench.job_start(Phase::kJoinA);
  const int per_lane = 24;
  for (int i = 0; i < per_lane; ++i) {
    for (int lane = 0; lane < kLanes; ++lane) {
      const uint64_t block = kLanes * i + lane;
      bench.add_payload(lane, kWindowBase + 4096 * block + 32 * (lane % 4), 4096);
      bench.add_windows(lane, kJoinBase + kWindowBytes * (12 * block + lane % 2), 8);
    }
  }
  const uint64_t start_payload = bench.top()->payload_bytes_o;
  const int start_windows = bench.stats_.window_beats;
  const uint64_t start = bench.cycle();
  bench.run_to_idle(1'000'000);
  const uint64_t bytes = bench.top()->payload_bytes_o - start_payload;
  const double rate =
      static_cast<double>(bytes) / static_cast<double>(bench.last_drain_cycle() - start);
  std::printf(
      "join throughput: %llu payload bytes and %d window beats in %llu cycles from the first"
      " command, %.1f payload bytes per cycle\n",
      static_cast<unsigned long long>(bytes), bench.stats_.window_beats - start_windows,
      static_cast<unsigned long long>(bench.last_drain_cycle() - start), rate);
  bench.check(rate >= kTargetBeatsPerCycle * kBeatBytes, "payload below 27.8 bytes per cycle",
              static_cast<uint64_t>(rate * 1000));
  bench.check_byte_counts();
}

// abort while all 16 slots are outstanding
void test_abort(Bench& bench) {
  Settings settings;
  settings.bus.fixed_latency = true;
  settings.bus.max_latency = 200;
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
  while (bench.slave().outstanding() < kSlots && waited < 2000) {
    bench.step();
    ++waited;
  }
  bench.check(bench.slave().outstanding() == kSlots, "16 reads in flight before abort",
              bench.slave().outstanding());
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

// a read that never returns raises the memory timeout 4 * limit cycles after its AR handshake
void test_watchdog(Bench& bench) {
  const uint32_t limit = 300;
  const uint64_t timeout = 4 * uint64_t(limit);
  Settings settings;
  settings.bus.max_latency = 20;
  settings.bus.ar_ready_percent = 100;
  bench.configure(settings);
  bench.slave().drop(kWindowBase + 0x2000);
  bench.set_watchdog(limit);
  bench.job_start();
  bench.add_header(1, kWindowBase + 0x2000, 2);
  uint64_t issued_at = 0;
  for (int i = 0; i < 50 && issued_at == 0; ++i) {
    bench.step();
    if (bench.slave().outstanding() > 0) {
      issued_at = bench.last_ar_cycle();
    }
  }
  bench.check(issued_at != 0, "dropped read issued");
  uint64_t raised_at = 0;
  for (uint64_t i = 0; i < timeout + 100 && raised_at == 0; ++i) {
    bench.step();
    if (bench.top()->mem_timeout_o) {
      raised_at = bench.cycle();
    }
  }
  std::printf("watchdog: limit %u, memory timeout %llu cycles after the AR handshake\n", limit,
              static_cast<unsigned long long>(raised_at - issued_at));
  bench.check(raised_at != 0, "memory timeout raised");
  bench.check(raised_at > issued_at + timeout, "memory timeout not before 4 * limit",
              raised_at - issued_at);
  bench.check(raised_at <= issued_at + timeout + 10, "memory timeout within 10 cycles of 4 * limit",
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

// A zero limit disables the read timeout, and a limit written later applies to the reads
// already in flight, by their age from the AR handshake.
void test_watchdog_rewrite(Bench& bench) {
  constexpr uint32_t kDefaultLimit = 0x100000;
  Settings settings;
  settings.bus.fixed_latency = true;
  settings.bus.max_latency = 300;
  settings.bus.ar_ready_percent = 100;

  // zero and back while reads are in flight, then zero before the job and a limit while in flight
  for (int round = 0; round < 2; ++round) {
    bench.configure(settings);
    bench.set_watchdog(round == 0 ? kDefaultLimit : 0);
    bench.job_start();
    for (int lane = 0; lane < kLanes; ++lane) {
      bench.add_payload(lane, kWindowBase + 0x8000 * lane, 1500);
    }
    uint64_t waited = 0;
    while (bench.slave().outstanding() < 7 && waited < 2000) {
      bench.step();
      ++waited;
    }
    const int in_flight = bench.slave().outstanding();
    bench.check(in_flight >= 7, "reads in flight before the rewrite", in_flight);
    if (round == 0) {
      bench.run(5);
      bench.set_watchdog(0);
      bench.run(4);
    }
    bench.set_watchdog(kDefaultLimit);
    const uint64_t written_at = bench.cycle();
    uint64_t raised_at = 0;
    while (bench.work_left() || bench.slave().outstanding() > 0) {
      bench.step();
      if (bench.top()->mem_timeout_o && raised_at == 0) {
        raised_at = bench.cycle();
      }
      if (bench.cycle() > written_at + 200'000) {
        break;
      }
    }
    bench.check(raised_at == 0, "no memory timeout after the rewrite", raised_at - written_at);
    if (bench.run_to_idle(200'000)) {
      bench.check_byte_counts();
    }
    std::printf("watchdog rewrite %d: %d reads in flight, done at cycle %llu\n", round, in_flight,
                static_cast<unsigned long long>(bench.cycle()));
    bench.reset(4);
  }

  // a limit lowered under a read 240 cycles old, from the default and from zero
  for (int round = 0; round < 2; ++round) {
    const uint64_t dropped = kWindowBase + 0x3000;
    Settings quick;
    quick.bus.max_latency = 20;
    quick.bus.ar_ready_percent = 100;
    bench.configure(quick);
    bench.slave().drop(dropped);
    bench.set_watchdog(round == 0 ? kDefaultLimit : 0);
    bench.job_start();
    bench.add_header(1, dropped, 2);
    uint64_t issued_at = 0;
    for (int i = 0; i < 50 && issued_at == 0; ++i) {
      bench.step();
      if (bench.slave().outstanding() > 0) {
        issued_at = bench.last_ar_cycle();
      }
    }
    bench.check(issued_at != 0, "dropped read issued", round);
    while (bench.cycle() < issued_at + 240) {
      bench.step();
      bench.check(!bench.top()->mem_timeout_o, "no memory timeout under the old limit", round);
    }
    bench.set_watchdog(20);
    const uint64_t lowered_at = bench.cycle();
    uint64_t raised_at = 0;
    for (int i = 0; i < 50 && raised_at == 0; ++i) {
      bench.step();
      if (bench.top()->mem_timeout_o) {
        raised_at = bench.cycle();
      }
    }
    bench.check(raised_at != 0, "memory timeout after the limit was lowered", round);
    bench.check(raised_at <= lowered_at + 10, "memory timeout within 10 cycles of the lowered limit",
                raised_at - lowered_at);
    std::printf("watchdog lowered %d: memory timeout %llu cycles after the limit fell to 20\n", round,
                static_cast<unsigned long long>(raised_at - lowered_at));
    bench.reset(4);
  }
  bench.set_watchdog(kDefaultLimit);
  bench.configure(Settings{});
}

// random jobs in which lanes skip their oldest payload, or one already drained
void test_random_skips(Bench& bench, int jobs) {
  Settings settings;
  settings.error_permille = 8;
  settings.lane_payloads = kLaneBlocks;
  settings.skip_permille = 3;
  settings.bus.ar_ready_percent = 100;
  bench.configure(settings);
  for (int job = 0; job < jobs; ++job) {
    bench.set_error_salt(100 + job);
    bench.job_start();
    // Payloads take disjoint spans of the lower half of the window and headers read the upper
    // half, so that every read names its payload burst.
    auto& rng = bench.rng();
    uint64_t next = kWindowBase;
    for (int i = 0; i < 100; ++i) {
      const int lane = static_cast<int>(rng() % kLanes);
      const uint32_t length = 1 + static_cast<uint32_t>(rng() % ((rng() & 1) ? 2048 : 8192));
      const uint64_t addr = next + kBeatBytes * (rng() % 32);
      bench.add_payload(lane, addr, length);
      next = (addr + length + kBurstBytes) & ~(kBurstBytes - 1);
    }
    bench.check(next <= kWindowBase + 0x80000, "payloads inside the lower half", next);
    for (int i = 0; i < 60; ++i) {
      const int client = 1 + static_cast<int>(rng() % 2);
      const HeaderCommand command =
          random_header(rng, kWindowBase + 0x80000, kWindowSize - 0x80000);
      bench.add_header(client, command.addr, command.beats);
    }
    if (bench.run_to_idle(2'000'000)) {
      bench.check_byte_counts();
    }
  }
  std::printf("random skips: %d jobs done at cycle %llu, %d skips sent, %d taken, %d filler beats\n",
              jobs, static_cast<unsigned long long>(bench.cycle()), bench.stats_.skips_sent,
              bench.stats_.skips_taken, bench.stats_.filler_beats);
  bench.check(bench.stats_.skips_taken > 0 && bench.stats_.skips_taken < bench.stats_.skips_sent,
              "skips both taken and ignored", bench.stats_.skips_taken);
}

Settings skip_settings(int consume_percent) {
  Settings settings;
  settings.bus.fixed_latency = true;
  settings.bus.max_latency = 30;
  settings.bus.ar_ready_percent = 100;
  settings.bus.r_valid_percent = 100;
  settings.consume_percent = consume_percent;
  return settings;
}

// a payload held by memory after ten beats and skipped in mid-burst, with a second payload
// of the same lane behind it
void test_skip_mid_burst(Bench& bench) {
  const int lane = 2;
  const uint64_t held = kWindowBase + 0x10000;
  bench.configure(skip_settings(100));
  bench.job_start();
  bench.slave().hold(held, held + 2048, 10);
  bench.add_payload(lane, held, 2048);
  bench.add_payload(lane, kWindowBase + 0x20000, 1000);
  bench.run(400);
  const uint64_t before = bench.drained(lane, 0);
  bench.check(before == 10, "beats drained before the hold", before);
  bench.check(bench.top()->mem_wait_o == (1u << lane), "memory wait of the held lane only",
              bench.top()->mem_wait_o);
  bench.skip(lane, 0);
  bench.run(300);
  bench.check(bench.drained(lane, 0) == 64, "skipped payload completed by fillers",
              bench.drained(lane, 0));
  bench.check(bench.fillers(lane) == 64 - before, "fillers for every beat not drained",
              bench.fillers(lane));
  bench.check(bench.drained(lane, 1) == 32, "next payload drained behind the fillers",
              bench.drained(lane, 1));
  bench.check(bench.top()->mem_wait_o == 0, "no memory wait after the skip",
              bench.top()->mem_wait_o);
  bench.check(!bench.top()->idle_o && bench.slave().outstanding() > 0,
              "held slots stay busy until their beats arrive", bench.slave().outstanding());
  bench.slave().release();
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  std::printf("skip in mid-burst: %llu beats drained before the skip, %llu fillers\n",
              static_cast<unsigned long long>(before),
              static_cast<unsigned long long>(bench.fillers(lane)));
}

// a 16 KiB payload of which only four bursts fit the lane's credit, all held, then skipped
void test_skip_unissued(Bench& bench) {
  const int lane = 5;
  const uint64_t held = kWindowBase + 0x40000;
  bench.configure(skip_settings(0));
  bench.job_start();
  bench.slave().hold(held, held + 16384, 0);
  const uint64_t ar_before = bench.ar_count();
  bench.add_payload(lane, held, 16384);
  bench.run(300);
  bench.check(bench.ar_count() - ar_before == 4, "four bursts within the lane credit",
              bench.ar_count() - ar_before);
  bench.check(bench.top()->mem_wait_o == (1u << lane), "memory wait of the held lane only",
              bench.top()->mem_wait_o);
  bench.skip(lane, 0);
  bench.run(20);
  Settings settings = skip_settings(100);
  bench.configure(settings);
  bench.run(1500);
  bench.check(bench.ar_count() - ar_before == 4, "no burst read after the skip",
              bench.ar_count() - ar_before);
  bench.check(bench.fillers(lane) == 512, "every beat a filler", bench.fillers(lane));
  bench.slave().release();
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  std::printf("skip of unissued bursts: %llu reads, %llu fillers\n",
              static_cast<unsigned long long>(bench.ar_count() - ar_before),
              static_cast<unsigned long long>(bench.fillers(lane)));
}

// a skip of a payload that has drained is ignored, and the next payload reads normally
void test_skip_drained(Bench& bench) {
  const int lane = 1;
  bench.configure(skip_settings(100));
  bench.job_start();
  bench.add_payload(lane, kWindowBase + 0x8000, 300);
  bench.run_to_idle(10'000);
  bench.check(bench.drained(lane, 0) == 10, "first payload drained", bench.drained(lane, 0));
  bench.skip(lane, 0);
  bench.add_payload(lane, kWindowBase + 0x9000, 1500);
  bench.add_payload(lane, kWindowBase + 0xa000, 64);
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(!bench.skipped(lane, 0) && !bench.skipped(lane, 1) && !bench.skipped(lane, 2),
              "skip of a drained payload ignored");
  bench.check(bench.fillers(lane) == 0, "no fillers after an ignored skip", bench.fillers(lane));
}

// abort while the fillers of a skipped payload drain against a slow lane
void test_skip_abort(Bench& bench) {
  const int lane = 3;
  const uint64_t held = kWindowBase + 0x60000;
  bench.configure(skip_settings(30));
  bench.job_start();
  bench.slave().hold(held, held + 8192, 0);
  bench.add_payload(lane, held, 8192);
  bench.add_payload(0, kWindowBase + 0x70000, 4096);
  bench.run(200);
  bench.skip(lane, 0);
  uint64_t waited = 0;
  while (bench.fillers(lane) < 150 && waited < 5000) {
    bench.step();
    ++waited;
  }
  bench.check(bench.fillers(lane) >= 150 && bench.fillers(lane) < 256,
              "abort while fillers drain", bench.fillers(lane));
  bench.abort_grace_ = 1;
  bench.abort();
  bench.run(500);
  bench.check(!bench.top()->idle_o, "not idle while held reads are outstanding");
  bench.slave().release();
  bench.run_to_idle(20'000);
  bench.check(bench.top()->idle_o, "idle after abort with fillers");
  bench.top()->abort_i = 0;
  bench.configure(Settings{});
  random_job(bench, 20, 20, false);
  if (bench.run_to_idle(2'000'000)) {
    bench.check_byte_counts();
  }
}

// the beats of a skipped payload arrive after the next payload of the lane has drained
void test_skip_late_beats(Bench& bench) {
  const int lane = 6;
  const uint64_t held = kWindowBase + 0x80000;
  bench.configure(skip_settings(100));
  bench.job_start();
  bench.slave().hold(held, held + 2048, 0);
  bench.add_payload(lane, held, 2048);
  bench.add_payload(lane, kWindowBase + 0x90000, 1024);
  bench.run(300);
  bench.check(bench.top()->mem_wait_o == (1u << lane), "memory wait of the held lane only",
              bench.top()->mem_wait_o);
  bench.skip(lane, 0);
  bench.run(300);
  bench.check(bench.drained(lane, 1) == 32, "next payload drained before the late beats",
              bench.drained(lane, 1));
  bench.check(bench.slave().outstanding() == 2, "skipped reads still outstanding",
              bench.slave().outstanding());
  bench.slave().release();
  bench.run(200);
  bench.check(bench.slave().outstanding() == 0, "late beats taken");
  bench.add_payload(lane, kWindowBase + 0xa0000, 3000);
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(bench.fillers(lane) == 64, "fillers for the skipped payload only",
              bench.fillers(lane));
}

// A lane holds four payloads that memory holds, after 14 drained ones, so that the positions
// wrap past 15: the skip window covers the four held payloads and the one after them. Skips of
// the fourth and the fifth position are taken, the fifth before its payload arrives. Skips of
// the sixth position and of two drained payloads are ignored.
void test_skip_four_held(Bench& bench) {
  const int lane = 4;
  const uint64_t held = kWindowBase + 0xb0000;
  const uint64_t drained_first = 14;
  bench.configure(skip_settings(100));
  bench.job_start();
  for (uint64_t i = 0; i < drained_first; ++i) {
    bench.add_payload(lane, kWindowBase + 0xa0000 + 0x400 * i, 64);
  }
  bench.run_to_idle(10'000);
  bench.check(bench.payload_count(lane) == drained_first &&
                  bench.drained(lane, drained_first - 1) == 2,
              "payloads drained before the held ones", bench.payload_count(lane));

  const uint64_t ar_before = bench.ar_count();
  bench.slave().hold(held, held + 0x4000, 0);
  // 4, 6, 8 and 10 beats, all within the lane's line credit
  uint64_t beats[kLaneBlocks + 2];
  for (int i = 0; i < kLaneBlocks; ++i) {
    const uint32_t length = 100 + 64 * i;
    beats[i] = (length + kBeatBytes - 1) / kBeatBytes;
    bench.add_payload(lane, held + 0x1000 * i, length);
  }
  bench.run(300);
  bench.check(bench.payload_count(lane) == drained_first + kLaneBlocks, "four payloads held",
              bench.payload_count(lane));
  bench.check(bench.ar_count() - ar_before == kLaneBlocks, "every held payload read",
              bench.ar_count() - ar_before);
  bench.check(bench.drained(lane, drained_first) == 0, "held payload not drained",
              bench.drained(lane, drained_first));
  bench.check(bench.top()->mem_wait_o == (1u << lane), "memory wait of the held lane only",
              bench.top()->mem_wait_o);

  // positions 14, 15, 0 and 1 are held, 2 is the next payload, 13 and 10 have drained
  auto position = [](uint64_t index) { return static_cast<int>(index % kPositions); };
  const uint64_t fourth = drained_first + 3;
  const uint64_t fifth = drained_first + 4;
  const uint64_t sixth = drained_first + 5;
  bench.skip(lane, position(fourth));
  bench.skip(lane, position(fifth));
  bench.skip(lane, position(sixth));
  bench.skip(lane, position(drained_first - 1));
  bench.skip(lane, position(drained_first - kLaneBlocks));
  bench.run(50);
  bench.slave().release();
  bench.run(300);
  bench.check(bench.drained(lane, fourth) == beats[3], "fourth payload completed by fillers",
              bench.drained(lane, fourth));
  bench.check(bench.fillers(lane) == beats[3], "fillers for the fourth payload only",
              bench.fillers(lane));

  // the fifth payload arrives after its skip and is not read, the sixth reads normally
  beats[4] = 7;
  beats[5] = 9;
  bench.add_payload(lane, kWindowBase + 0xc0000, 200);
  bench.add_payload(lane, kWindowBase + 0xc1000, 280);
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(bench.skipped(lane, fourth) && bench.skipped(lane, fifth), "fourth and fifth skipped");
  bench.check(!bench.skipped(lane, sixth) && !bench.skipped(lane, drained_first - 1) &&
                  !bench.skipped(lane, drained_first - kLaneBlocks) &&
                  !bench.skipped(lane, drained_first),
              "skips outside the window ignored");
  bench.check(bench.drained(lane, fifth) == beats[4] && bench.drained(lane, sixth) == beats[5],
              "fifth and sixth payloads drained", bench.drained(lane, sixth));
  bench.check(bench.fillers(lane) == beats[3] + beats[4], "fillers for the fourth and fifth",
              bench.fillers(lane));
  bench.check(bench.ar_count() - ar_before == kLaneBlocks + 1, "fifth payload not read",
              bench.ar_count() - ar_before);
  std::printf("skip with four payloads held: %llu reads, %llu fillers\n",
              static_cast<unsigned long long>(bench.ar_count() - ar_before),
              static_cast<unsigned long long>(bench.fillers(lane)));
}

// A lane that frees no line holds the payloads of all its blocks: the first, longer than the
// lane's input FIFO, waits for line credit in the splitter, and the payload commands of the
// other kLaneBlocks - 1 blocks are still accepted, so the dispatcher's offer never waits on
// the payload port of a lane within its credits.
void test_payloads_of_every_block(Bench& bench) {
  const int lane = 7;
  bench.configure(skip_settings(0));
  bench.job_start();
  for (int i = 0; i < kLaneBlocks; ++i) {
    bench.add_payload(lane, kWindowBase + 0xd0000 + 0x4000 * i, 8192);
  }
  bench.run(400);
  bench.check(bench.payload_count(lane) == kLaneBlocks, "payload commands of every block taken",
              bench.payload_count(lane));
  bench.check(bench.drained(lane, 0) == kLaneLines, "first payload up to the line credit",
              bench.drained(lane, 0));
  bench.configure(skip_settings(100));
  if (bench.run_to_idle(20'000)) {
    bench.check_byte_counts();
  }
  std::printf("payloads of every block: %llu taken with the lane's line credit spent\n",
              static_cast<unsigned long long>(bench.payload_count(lane)));
}

// Window reads take disjoint ranges from the lower three quarters of the join area, at least a
// beat apart, so that every read names its bursts, and list reads take the upper quarter.
constexpr uint64_t kListWindow = (kJoinWindows * 3 / 4) & ~uint64_t(63);

// A window range from an even or odd first window at or above next, and now and then one that
// starts below the area or runs past its end.
WindowCommand random_windows(std::mt19937_64& rng, uint64_t* next, bool with_violations) {
  uint32_t count;
  switch (rng() % 10) {
    case 0:
    case 1:
    case 2:
    case 3:
    case 4:
      count = 1 + static_cast<uint32_t>(rng() % 4);
      break;
    case 5:
    case 6:
    case 7:
      count = 1 + static_cast<uint32_t>(rng() % 40);
      break;
    default:
      count = 1 + static_cast<uint32_t>(rng() % 200);
      break;
  }
  if (with_violations && rng() % 12 == 0) {
    if (rng() & 1) {
      return {kJoinBase - kWindowBytes * (1 + rng() % 4), count};
    }
    return {kJoinBase + kWindowBytes * (kJoinWindows - count + 1 + rng() % 3), count};
  }
  const uint64_t first = *next + 2 + rng() % 8;
  *next = first + count;
  if (*next > kListWindow) {
    *next = 0;
    return {kJoinBase + kWindowBytes * (kJoinWindows - count + 1), count};
  }
  return {kJoinBase + kWindowBytes * first, count};
}

// A list read of the join area, whose last beat may hold only the area's last window, or one
// that starts below the area or passes its end.
HeaderCommand random_list_read(std::mt19937_64& rng, bool with_violations) {
  const uint64_t area_beats = (kJoinSize + kBeatBytes - 1) / kBeatBytes;
  const uint64_t list_base = kJoinBase + kWindowBytes * kListWindow;
  HeaderCommand command =
      random_header(rng, list_base, kJoinBase + area_beats * kBeatBytes - list_base);
  if (with_violations && rng() % 8 == 0) {
    command.addr = (rng() & 1) ? kJoinBase - kBurstBytes + kBeatBytes * (rng() % 32)
                               : kJoinBase + area_beats * kBeatBytes;
    command.beats = 1 + static_cast<int>(rng() % ((kBurstBytes - command.addr % kBurstBytes) /
                                                  kBeatBytes));
  }
  return command;
}

// Join jobs: the B descriptor read, a short B phase, then an A phase in which every payload has its
// window read on the same lane, beside list reads and header reads, with a window queue that frees
// its lines quickly, slowly or hardly at all. Half of the jobs skip blocks at random.
void test_windows_random(Bench& bench, int jobs) {
  const int consume[] = {100, 30, 3};
  bench.set_join(kJoinBase, kJoinSize);
  for (int job = 0; job < jobs; ++job) {
    Settings settings;
    settings.error_permille = 8;
    settings.lane_payloads = kLaneBlocks;
    settings.window_consume_percent = consume[job % 3];
    if (job % 2 == 1) {
      settings.skip_permille = 3;
      settings.window_skip_permille = 3;
      settings.bus.ar_ready_percent = 100;
    }
    bench.configure(settings);
    bench.set_error_salt(200 + job);
    auto& rng = bench.rng();

    // The B descriptor, outside the ring, is read for the join job and refused for a plain
    // command. Then a short B phase.
    bench.add_header(0, kBDescriptor + 0x100 * job, 8, true);
    bench.add_header(0, kBDescriptor + 0x100 * job, 8);
    bench.job_start(Phase::kJoinB);
    for (int i = 0; i < 16; ++i) {
      const int lane = static_cast<int>(rng() % kLanes);
      const uint64_t addr = kWindowBase + 0x80000 + 0x2000 * i + kBeatBytes * (rng() % 32);
      bench.add_payload(lane, addr, 1 + static_cast<uint32_t>(rng() % 4096));
      const HeaderCommand command =
          random_header(rng, kWindowBase + 0xa0000, kWindowSize - 0xa0000);
      bench.add_header(1 + static_cast<int>(rng() % 2), command.addr, command.beats);
    }
    if (bench.run_to_idle(1'000'000)) {
      bench.check_byte_counts();
    }

    bench.job_start(Phase::kJoinA);
    uint64_t next = kWindowBase;
    uint64_t next_window = 0;
    for (int i = 0; i < 80; ++i) {
      const int lane = static_cast<int>(rng() % kLanes);
      const uint32_t length = 1 + static_cast<uint32_t>(rng() % ((rng() & 1) ? 2048 : 8192));
      const uint64_t addr = next + kBeatBytes * (rng() % 32);
      bench.add_payload(lane, addr, length);
      next = (addr + length + kBurstBytes) & ~(kBurstBytes - 1);
      const WindowCommand windows = random_windows(rng, &next_window, true);
      bench.add_windows(lane, windows.addr, windows.count);
    }
    for (int i = 0; i < 40; ++i) {
      const HeaderCommand command = random_list_read(rng, true);
      bench.add_header(kListClient, command.addr, command.beats);
    }
    for (int i = 0; i < 40; ++i) {
      const int client = 1 + static_cast<int>(rng() % 2);
      const HeaderCommand command =
          random_header(rng, kWindowBase + 0x80000, kWindowSize - 0x80000);
      bench.add_header(client, command.addr, command.beats);
    }
    if (bench.run_to_idle(4'000'000)) {
      bench.check_byte_counts();
    }
  }
  const Stats& stats = bench.stats_;
  std::printf(
      "windows: %d jobs done at cycle %llu, %d window beats (%d odd first windows, %d reads"
      " across 1 KiB, %d reads outside the area), %d error beats (%d mid-burst), %d fillers,"
      " %d switches between a lane's windows and payload, %d window lines held at peak\n",
      jobs, static_cast<unsigned long long>(bench.cycle()), stats.window_beats,
      stats.window_odd_starts, stats.window_kib_crossings, stats.windows_outside,
      stats.window_error_beats, stats.window_mid_burst_errors, stats.window_fillers,
      stats.lane_switches, bench.peak_window_lines());
  bench.check(stats.window_odd_starts > 0 && stats.window_kib_crossings > 0 &&
                  stats.windows_outside > 0 && stats.window_mid_burst_errors > 0 &&
                  stats.window_fillers > 0 && stats.lane_switches > 0,
              "window cases reached");
  bench.check(bench.peak_window_lines() == kWindowLines, "window queue filled",
              bench.peak_window_lines());
  std::printf("windows: %d window-only skips sent, %d taken\n", stats.window_skips_sent,
              stats.window_skips_taken);
  bench.check(stats.window_skips_taken > 0, "window-only skip taken");
}

// Windows and payload of one lane hold separate reservations: windows stop at a full window
// queue while the payload drains, and a payload stopped at a full input FIFO lets the windows
// drain.
void test_window_backpressure(Bench& bench) {
  const int lane = 3;
  Settings settings = skip_settings(100);
  settings.window_consume_percent = 0;
  bench.configure(settings);
  bench.set_join(kJoinBase, kJoinSize);
  bench.job_start();
  const uint64_t ar_before = bench.ar_count();
  // an odd first window at a span boundary: 31 beats in bursts of 16 and 15
  bench.add_windows(lane, kJoinBase + 3 * kWindowSpanBytes + kWindowBytes, 60);
  bench.add_payload(lane, kWindowBase + 0x30000, 4096);
  bench.run(600);
  bench.check(bench.window_drained(lane, 0) == kWindowLines, "windows up to a full queue",
              bench.window_drained(lane, 0));
  bench.check(bench.drained(lane, 0) == 128, "payload drained beside the full window queue",
              bench.drained(lane, 0));
  bench.check(bench.ar_count() - ar_before == 1 + 4, "one window burst within the window credit",
              bench.ar_count() - ar_before);
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.run_to_idle(10'000);
  bench.check(bench.window_drained(lane, 0) == 31, "windows drained once lines free",
              bench.window_drained(lane, 0));

  // the other order: the input FIFO is full and the windows go on
  settings = skip_settings(0);
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.job_start();
  bench.add_payload(lane, kWindowBase + 0x40000, 8192);
  bench.add_windows(lane, kJoinBase + 0x1000, 100);
  bench.run(800);
  bench.check(bench.drained(lane, 0) == kLaneLines, "payload up to a full input fifo",
              bench.drained(lane, 0));
  bench.check(bench.window_drained(lane, 0) == 50, "windows drained beside the full input fifo",
              bench.window_drained(lane, 0));
  bench.configure(skip_settings(100));
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  std::printf("window backpressure: %d window lines at peak, payload and windows each drained"
              " while the other waited\n",
              bench.peak_window_lines());
}

// A skip of a block whose window reads are held in memory, and of one whose second burst waits
// for window credit: the lane's remaining window beats leave as fillers.
void test_window_skip(Bench& bench) {
  const int lane = 2;
  const uint64_t held = kJoinBase + 0x2000;
  Settings settings = skip_settings(100);
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.set_join(kJoinBase, kJoinSize);
  bench.job_start();
  bench.slave().hold(held, held + 0x400, 3);
  // 20 beats in bursts of 16 and 4: the first is held after 3 beats, the second waits for credit
  bench.add_windows(lane, held, 40);
  bench.add_payload(lane, kWindowBase + 0x50000, 1000);
  bench.run(300);
  bench.check(bench.window_drained(lane, 0) == 3, "window beats drained before the hold",
              bench.window_drained(lane, 0));
  bench.check(bench.drained(lane, 0) == 32, "payload of the block drained",
              bench.drained(lane, 0));
  bench.check(bench.top()->win_mem_wait_o == (1u << lane), "window memory wait of the lane only",
              bench.top()->win_mem_wait_o);
  bench.check(bench.top()->mem_wait_o == 0, "no payload memory wait", bench.top()->mem_wait_o);
  bench.skip(lane, 0);
  bench.run(100);
  bench.check(bench.window_drained(lane, 0) == 20 && bench.window_fillers(lane) == 17,
              "held window read completed by fillers", bench.window_fillers(lane));
  bench.check(bench.top()->win_mem_wait_o == 0, "no window memory wait after the skip",
              bench.top()->win_mem_wait_o);
  bench.check(!bench.skipped(lane, 0), "skip of a drained payload ignored");
  bench.add_windows(lane, kJoinBase + 0x3000 + kWindowBytes, 5);
  bench.add_payload(lane, kWindowBase + 0x51000, 100);
  bench.run(200);
  bench.check(bench.window_drained(lane, 1) == 3, "next window read drained",
              bench.window_drained(lane, 1));
  // the second burst waited for window credit, so it left as fillers without a read
  bench.check(!bench.top()->idle_o && bench.slave().outstanding() == 1,
              "held window slot stays busy", bench.slave().outstanding());
  bench.slave().release();
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(bench.window_fillers(lane) == 17, "fillers for the skipped read only",
              bench.window_fillers(lane));

  // the second burst is not issued before the skip, and then leaves as fillers without a read
  settings.window_consume_percent = 0;
  bench.configure(settings);
  bench.job_start();
  const uint64_t ar_before = bench.ar_count();
  bench.slave().hold(held, held + 0x400, 0);
  bench.add_windows(lane, held, 64);
  bench.run(200);
  bench.check(bench.ar_count() - ar_before == 1, "one window burst within the window credit",
              bench.ar_count() - ar_before);
  bench.skip(lane, 0);
  bench.run(50);
  bench.check(bench.window_fillers(lane) == kWindowLines, "held burst completed by fillers",
              bench.window_fillers(lane));
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.run(200);
  bench.check(bench.window_fillers(lane) == 2 * kWindowLines, "unissued burst as fillers",
              bench.window_fillers(lane));
  bench.check(bench.ar_count() - ar_before == 1, "no window burst read after the skip",
              bench.ar_count() - ar_before);
  bench.slave().release();
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  std::printf("window skip: %llu fillers for a burst held and a burst not issued\n",
              static_cast<unsigned long long>(bench.window_fillers(lane)));
}

// A window-only skip, as the window queue sends once its block has used its last window, ends a
// held window read with fillers and leaves the block's payload to drain in full.
void test_window_only_skip(Bench& bench) {
  const int lane = 5;
  const uint64_t held = kJoinBase + 0x6000;
  Settings settings = skip_settings(100);
  settings.window_consume_percent = 100;
  bench.configure(settings);
  bench.set_join(kJoinBase, kJoinSize);
  bench.job_start();
  const uint64_t ar_before = bench.ar_count();
  bench.slave().hold(held, held + 0x400, 3);
  // 40 beats in bursts of 16, 16 and 8: the first is held after 3 beats
  bench.add_windows(lane, held, 80);
  bench.add_payload(lane, kWindowBase + 0x60000, 3000);
  bench.run(300);
  bench.check(bench.window_drained(lane, 0) == 3, "window beats drained before the hold",
              bench.window_drained(lane, 0));
  bench.window_skip(lane, 0);
  bench.run(300);
  bench.check(bench.window_drained(lane, 0) == 40 && bench.window_fillers(lane) == 37,
              "window read completed by fillers after a window-only skip", bench.window_fillers(lane));
  bench.check(!bench.skipped(lane, 0) && bench.drained(lane, 0) == 94, "payload of the block drained in full",
              bench.drained(lane, 0));
  bench.check(bench.ar_count() - ar_before <= 2 + 3, "no window burst read after the skip",
              bench.ar_count() - ar_before);
  bench.slave().release();
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  std::printf("window-only skip: %llu fillers, payload of %llu beats drained\n",
              static_cast<unsigned long long>(bench.window_fillers(lane)),
              static_cast<unsigned long long>(bench.drained(lane, 0)));
}

// Window reads and list reads outside the join area are never issued and return error beats,
// while reads of the area's last window, in the middle of its last beat, are issued.
void test_window_violations(Bench& bench) {
  bench.configure(skip_settings(100));
  bench.set_join(kJoinBase, kJoinSize);
  bench.job_start();
  const uint64_t area_end = kJoinBase + kJoinSize;
  const uint64_t ar_before = bench.ar_count();
  bench.add_windows(0, kJoinBase - kWindowBytes, 4);
  bench.add_windows(1, area_end - 3 * kWindowBytes, 4);
  bench.add_windows(2, area_end + kBeatBytes, 2);
  bench.add_header(kListClient, kJoinBase - 2 * kBeatBytes, 2);
  bench.add_header(kListClient, area_end + kWindowBytes, 1);
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(bench.ar_count() == ar_before, "no read outside the join area",
              bench.ar_count() - ar_before);
  bench.add_windows(3, area_end - kWindowBytes, 1);
  bench.add_windows(4, area_end - 5 * kWindowBytes, 5);
  bench.add_header(kListClient, area_end - kWindowBytes - kBeatBytes, 2);
  if (bench.run_to_idle(10'000)) {
    bench.check_byte_counts();
  }
  bench.check(bench.ar_count() == ar_before + 3, "reads of the area's last beat issued",
              bench.ar_count() - ar_before);
  bench.check(bench.stats_.windows_outside >= 3, "window reads outside counted",
              bench.stats_.windows_outside);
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
  bench.set_join(kJoinBase, kJoinSize);
  bench.set_watchdog(0x100000);
  bench.reset(4);

  test_random(bench, jobs, 150, 120);
  test_throughput(bench, false);
  test_throughput(bench, true);
  test_abort(bench);
  test_reset_in_traffic(bench);
  test_random_skips(bench, jobs);
  test_skip_mid_burst(bench);
  test_skip_unissued(bench);
  test_skip_drained(bench);
  test_skip_abort(bench);
  test_skip_late_beats(bench);
  test_skip_four_held(bench);
  test_payloads_of_every_block(bench);
  test_windows_random(bench, jobs);
  test_join_throughput(bench);
  test_window_backpressure(bench);
  test_window_skip(bench);
  test_window_only_skip(bench);
  test_window_violations(bench);
  test_watchdog_rewrite(bench);
  test_watchdog(bench);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("rd_dma: %llu checks, %llu failed\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
