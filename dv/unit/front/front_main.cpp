#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_front.h"
#include "mcs_model.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 2;
constexpr uint64_t kStallLimit = 20000;

// register map, from the interface specification
constexpr uint32_t kRegId = 0x000, kRegVersion = 0x004, kRegCtrl = 0x008, kRegStatus = 0x00C;
constexpr uint32_t kRegIrqStatus = 0x010, kRegIrqEnable = 0x014, kRegIrqCoalesce = 0x018;
constexpr uint32_t kRegWatchdog = 0x01C, kRegSqBaseLo = 0x020, kRegSqBaseHi = 0x024;
constexpr uint32_t kRegSqTail = 0x028, kRegSqHead = 0x02C, kRegCqBaseLo = 0x030;
constexpr uint32_t kRegCqBaseHi = 0x034, kRegCqHead = 0x038, kRegCqTail = 0x03C;
constexpr uint32_t kRegRrBaseLo = 0x040, kRegRrBaseHi = 0x044, kRegRrSize = 0x048;
constexpr uint32_t kRegRrHead = 0x04C, kRegRrTail = 0x050, kRegQlBaseLo = 0x058;
constexpr uint32_t kRegQlBaseHi = 0x05C, kRegQlSize = 0x060, kRegQlHead = 0x064;
constexpr uint32_t kRegQlTail = 0x068, kRegQlDrops = 0x06C, kRegAbort = 0x070;
constexpr uint32_t kRegJobsDone = 0x074;

constexpr uint32_t kStatusBusy = 1, kStatusMemTimeout = 2, kStatusCqError = 4, kStatusHalted = 8;
constexpr uint32_t kIrqCompletion = 1, kIrqFatal = 2, kIrqQlogDrop = 4;

struct RegSpec {
  uint32_t offset;
  uint32_t reset;
  uint32_t write_mask;  // bits that hold a written value, 0 for read-only
};

const RegSpec kRegSpecs[] = {
    {kRegId, 0x4553434D, 0},          {kRegVersion, 0x00010000, 0},  {kRegCtrl, 0, 0x1},
    {kRegStatus, 0, 0},               {kRegIrqEnable, 0, 0x7},       {kRegIrqCoalesce, 0, 0xFFFFFFFF},
    {kRegWatchdog, 0x00100000, 0xFFFFFFFF}, {kRegSqBaseLo, 0, 0xFFFFFF00}, {kRegSqBaseHi, 0, 0xFFFFFFFF},
    {kRegSqHead, 0, 0},               {kRegCqBaseLo, 0, 0xFFFFFFC0}, {kRegCqBaseHi, 0, 0xFFFFFFFF},
    {kRegCqHead, 0, 0x7F},            {kRegCqTail, 0, 0},            {kRegRrBaseLo, 0, 0xFFFFFFE0},
    {kRegRrBaseHi, 0, 0xFFFFFFFF},    {kRegRrSize, 0, 0x00FFFFFF},   {kRegRrHead, 0, 0x01FFFFFF},
    {kRegQlBaseLo, 0, 0xFFFFFFF0},    {kRegQlBaseHi, 0, 0xFFFFFFFF}, {kRegQlSize, 0, 0x00FFFFFF},
    {kRegQlHead, 0, 0x01FFFFFF},      {kRegQlTail, 0, 0},            {kRegJobsDone, 0, 0},
};

uint64_t wide_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    unsigned bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= 1ull << i;
  }
  return value;
}

uint64_t load_le(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; ++i) value |= static_cast<uint64_t>(bytes[i]) << (8 * i);
  return value;
}

void store_le(uint8_t* bytes, uint64_t value, unsigned count) {
  for (unsigned i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

struct Event {
  uint16_t index;
  uint8_t status;
  uint32_t offset;
};

constexpr uint8_t kFlagJoin = 0x08, kFlagPattern = 0x10;
constexpr uint8_t kJoinOverflow = 0x07, kWindowReadError = 0x08;
constexpr uint64_t kNever = ~0ull;

// job descriptor rules of the specification, with the join and pattern flags and the address at 0x48
bool job_descriptor_passes(const uint8_t* d) {
  uint8_t plain[256];
  std::memcpy(plain, d, 256);
  plain[0x02] &= static_cast<uint8_t>(~(kFlagJoin | kFlagPattern));
  store_le(plain + 0x48, 0, 8);
  if (!mcs::descriptor_valid(mcs::read_descriptor(plain))) return false;
  if (d[0x02] & kFlagJoin) {
    uint64_t second = load_le(d + 0x48, 8);
    if (second == 0 || second % 256 != 0) return false;
  }
  return mcs::pattern_fields_valid(mcs::read_descriptor(d));
}

bool is_pattern(const uint8_t* d) { return (d[0x02] & kFlagPattern) != 0; }

// pattern extension rules, from the reference model
bool extension_passes(const uint8_t* d, const uint8_t* extension) {
  return mcs::pattern_extension_valid(mcs::read_descriptor(d), mcs::read_pattern_extension(extension));
}

// B descriptor rules: the shared fields through the job descriptor's rules, then its own
bool second_descriptor_passes(const uint8_t* b) {
  uint8_t shared[256];
  std::memcpy(shared, b, 256);
  store_le(shared + 0x00, 0, 2);
  shared[0x02] &= 3;
  store_le(shared + 0x24, 0, 2);
  store_le(shared + 0x28, 0, 8);
  store_le(shared + 0x30, 0, 8);
  store_le(shared + 0x40, 0, 8);
  store_le(shared + 0x48, 0, 8);
  if (!mcs::descriptor_valid(mcs::read_descriptor(shared))) return false;
  if (load_le(b + 0x00, 2) != 0 || (b[0x02] & 0xFC) != 0 || load_le(b + 0x24, 2) != 0) return false;
  if (load_le(b + 0x48, 8) != 0) return false;
  uint64_t base = load_le(b + 0x28, 8);
  uint64_t size = load_le(b + 0x30, 8);
  if (base % 32 != 0 || size == 0 || size % 16 != 0) return false;
  if (static_cast<unsigned __int128>(base) + size > (static_cast<unsigned __int128>(1) << 64)) return false;
  return true;
}

// what the harness expects from one submitted descriptor
struct JobPlan {
  uint8_t descriptor[256];
  std::set<unsigned> bad_beats;
  std::vector<Event> scan_events;
  std::vector<Event> commit_events;
  int policy_abort_after = -1;  // accepted events before a policy_abort pulse
  int write_error_after = -1;   // accepted events before write_error rises
  bool write_error_late = false;  // write_error rises after query_done instead
  bool cq_error = false;
  uint32_t records_written = 0, records_dropped = 0;
  uint64_t payload_bytes = 0, header_bytes = 0;
  // join job: the B descriptor in second->descriptor, with the B phase's events and figures
  std::shared_ptr<JobPlan> second;
  // pattern job: the 32-byte extension and a read error on its beat
  uint8_t extension[32] = {};
  bool extension_error = false;
  int overflow_after = -1;      // accepted B events before the window writer overflows
  bool overflow_final = false;  // overflow found by the B phase's finish instead
  uint32_t windows_written = 0;
  int window_error_after = -1;  // accepted A events before the join walk stops on a bad window
  unsigned walk_hold = 0;       // cycles the walk still holds candidates after it stops
};

struct Completion {
  uint8_t bytes[64];
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_front(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  // checks
  void check(bool condition, const std::string& what) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 40) std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    }
  }
  void check_eq(uint64_t got, uint64_t want, const std::string& what) {
    char text[64];
    std::snprintf(text, sizeof text, " (got 0x%llx, want 0x%llx)", static_cast<unsigned long long>(got),
                  static_cast<unsigned long long>(want));
    check(got == want, what + text);
  }
  int checks() const { return checks_; }
  int failed() const { return failed_; }

  uint32_t random(uint32_t limit) { return static_cast<uint32_t>(rng_() % limit); }
  bool chance(unsigned percent) { return random(100) < percent; }

  // clocking
  void reset(int cycles = 4) {
    in_reset_ = true;
    top_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) {
      step();
      check_quiet_in_reset();
    }
    clear_model();
    in_reset_ = false;
    top_->rst_ni = 1;
  }

  void step() {
    drive();
    top_->clk_i = 0;
    top_->eval();
    sample();
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit = kStallLimit) {
    uint64_t start = cycle_;
    while (!done()) {
      if (cycle_ - start > limit) {
        check(false, "watchdog: no progress");
        return false;
      }
      step();
    }
    return true;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // register bus
  uint64_t write(uint32_t addr, uint32_t data) {
    LiteOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    op.aw_delay = quick_writes ? 0 : random(4);
    op.w_delay = quick_writes || chance(30) ? op.aw_delay : random(4);
    lite_ops_.push_back(op);
    run_until([&] { return lite_ops_.empty(); });
    return last_write_exec_;
  }

  uint32_t read(uint32_t addr) {
    LiteOp op;
    op.write = false;
    op.addr = addr;
    op.aw_delay = random(3);
    lite_ops_.push_back(op);
    run_until([&] { return lite_ops_.empty(); });
    return last_read_data_;
  }

  // configuration
  void configure(uint64_t sq_base, uint64_t cq_base, uint32_t rr_size, uint64_t ql_base, uint32_t ql_size) {
    sq_base_ = sq_base;
    cq_base_ = cq_base;
    ql_base_ = ql_base;
    ql_size_ = ql_size;
    write(kRegSqBaseLo, static_cast<uint32_t>(sq_base));
    write(kRegSqBaseHi, static_cast<uint32_t>(sq_base >> 32));
    write(kRegCqBaseLo, static_cast<uint32_t>(cq_base));
    write(kRegCqBaseHi, static_cast<uint32_t>(cq_base >> 32));
    write(kRegRrSize, rr_size);
    write(kRegQlBaseLo, static_cast<uint32_t>(ql_base));
    write(kRegQlBaseHi, static_cast<uint32_t>(ql_base >> 32));
    write(kRegQlSize, ql_size);
    rr_size_ = rr_size;
  }

  // places a descriptor in the next submission slot and rings the doorbell
  void submit(const JobPlan& plan) {
    if (plan_order_.size() >= 60) wait_jobs_done();
    if (auto_consume && cq_head_model_ != (cq_written_ & 127)) set_cq_head(cq_written_ & 127);
    unsigned slot = sq_tail_ & 63;
    plans_[slot] = plan;
    plan_order_.push_back(slot);
    sq_tail_ = (sq_tail_ + 1) & 127;
    write(kRegSqTail, sq_tail_);
  }

  bool wait_jobs_done() {
    return run_until([&] { return plan_order_.empty() && completions_pending_ == 0; }, 400000);
  }

  // plans
  // a valid descriptor with a small directory inside its window
  void valid_descriptor(uint8_t* d, uint32_t blocks) {
    std::memset(d, 0, 256);
    store_le(d + 0x00, rng_() & 0xFFFF, 2);
    d[0x02] = static_cast<uint8_t>(random(8));
    d[0x03] = 1;
    store_le(d + 0x04, rng_(), 4);
    uint64_t window_base = (rng_() & 0x0000FFFFFFFFFFE0ull);
    // place some windows just below a 2^32 boundary so the address sums carry into the high half
    if (chance(30)) window_base = ((rng_() & 0xFFFFull) << 32) | ((0xFFFFFFFFull - random(8192)) & ~31ull);
    uint64_t first_entry = (window_base + 63) & ~63ull;
    uint64_t slack = random(64) * 64;
    uint64_t window_size = (first_entry - window_base) + 64ull * blocks + slack + random(64);
    store_le(d + 0x08, window_base, 8);
    store_le(d + 0x10, window_size, 8);
    store_le(d + 0x18, first_entry + random(static_cast<uint32_t>(slack / 64 + 1)) * 64, 8);
    store_le(d + 0x20, blocks, 4);
    uint16_t buckets = static_cast<uint16_t>(random(1025));
    store_le(d + 0x24, buckets, 2);
    uint8_t terms = static_cast<uint8_t>(random(9));
    uint8_t products = static_cast<uint8_t>(1 + random(8));
    d[0x26] = terms;
    d[0x27] = products;
    store_le(d + 0x28, rng_(), 8);
    store_le(d + 0x30, buckets ? (rng_() | 1) : rng_() * random(2), 8);
    uint64_t status_addr = 0x100000000ull + (rng_() & 0xFFFFFFull);
    if (chance(30)) status_addr = 0x1FFFFFFFFull - random(blocks + 64);
    store_le(d + 0x38, status_addr, 8);
    store_le(d + 0x40, rng_() & ~31ull, 8);
    uint8_t term_mask = static_cast<uint8_t>(terms >= 8 ? 0xFF : (1u << terms) - 1);
    for (int p = 0; p < 8; ++p) {
      uint8_t use = static_cast<uint8_t>(rng_());
      uint8_t negate = static_cast<uint8_t>(rng_());
      if (p < products) {
        use &= term_mask;
        negate &= term_mask;
      }
      d[0x50 + 2 * p] = use;
      d[0x51 + 2 * p] = negate;
    }
    for (int t = 0; t < 8; ++t) {
      uint8_t* term = d + 0x60 + 20 * t;
      term[0] = static_cast<uint8_t>(random(3));
      if (t >= terms && chance(30)) term[0] = static_cast<uint8_t>(random(256));
      term[1] = static_cast<uint8_t>(rng_());
      uint64_t low = rng_(), high = rng_();
      if (term[0] == 2) {
        low &= 0xFF;
        high &= 0xFF;
      }
      store_le(term + 4, low, 8);
      store_le(term + 12, high, 8);
    }
    store_le(d + 0x48, rng_(), 8);
  }

  // a valid B descriptor: the shared fields as a job descriptor has them, then a join area
  void valid_second(uint8_t* b, uint32_t blocks) {
    valid_descriptor(b, blocks);
    store_le(b + 0x00, 0, 2);
    b[0x02] &= 3;
    store_le(b + 0x24, 0, 2);
    uint64_t base = rng_() & ~31ull;
    uint64_t size = 16ull * (1 + random(1u << 20));
    // areas that end exactly at 2^64
    if (chance(15)) {
      base = (0ull - size) & ~31ull;
      size = 0ull - base;
    }
    if (static_cast<unsigned __int128>(base) + size > (static_cast<unsigned __int128>(1) << 64)) base = 0;
    store_le(b + 0x28, base, 8);
    store_le(b + 0x30, size, 8);
    store_le(b + 0x40, chance(30) ? ~0ull : rng_(), 8);
    store_le(b + 0x48, 0, 8);
  }

  // a join job: the job descriptor points at its B descriptor, and each phase has its events
  JobPlan join_plan(uint32_t blocks, uint32_t second_blocks, unsigned flagged_percent) {
    JobPlan plan;
    valid_descriptor(plan.descriptor, blocks);
    plan.descriptor[0x02] = static_cast<uint8_t>((plan.descriptor[0x02] & 3) | kFlagJoin);
    store_le(plan.descriptor + 0x48, (rng_() | 1) << 8, 8);
    plan_events(plan, blocks, flagged_percent);
    plan.second = std::make_shared<JobPlan>();
    valid_second(plan.second->descriptor, second_blocks);
    plan_events(*plan.second, second_blocks, flagged_percent);
    plan.windows_written = static_cast<uint32_t>(rng_());
    return plan;
  }

  // a valid pattern job: two products or more, a 64-byte aligned extension address and a mask
  // that splits the products below the count
  JobPlan pattern_plan(uint32_t blocks, unsigned flagged_percent) {
    JobPlan plan;
    do {
      valid_descriptor(plan.descriptor, blocks);
    } while (plan.descriptor[0x27] < 2);
    uint8_t* d = plan.descriptor;
    d[0x02] = static_cast<uint8_t>((d[0x02] & 3) | kFlagPattern);
    uint64_t address = (rng_() | 1) << 6;
    if (chance(20)) address = 0ull - 64 * (1 + random(4));
    store_le(d + 0x48, address, 8);
    unsigned limit = (1u << d[0x27]) - 1;
    uint64_t hold = chance(20) ? 0 : (chance(20) ? ~0ull : rng_());
    uint64_t wait = chance(30) ? ~0ull : (chance(20) ? 0 : rng_());
    store_le(plan.extension + 0x00, hold, 8);
    store_le(plan.extension + 0x08, wait, 8);
    plan.extension[0x10] = static_cast<uint8_t>(1 + random(limit - 1));
    plan_events(plan, blocks, flagged_percent);
    return plan;
  }

  // spreads one status per block over the two event streams
  void plan_events(JobPlan& plan, uint32_t blocks, unsigned flagged_percent) {
    static const uint8_t kFlags[] = {0x10, 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17, 0x18, 0x20,
                                     0x21, 0x28, 0x29, 0x30, 0x31, 0x32, 0x33, 0x34, 0x35, 0x36,
                                     0x37, 0x38, 0x39, 0x3A, 0x40, 0x48};
    std::vector<uint16_t> order(blocks);
    for (uint32_t k = 0; k < blocks; ++k) order[k] = static_cast<uint16_t>(k);
    if (chance(50)) std::shuffle(order.begin(), order.end(), rng_);
    for (uint16_t index : order) {
      Event event{index, 0, 0};
      bool scan = chance(50);
      if (chance(flagged_percent)) {
        event.status = kFlags[random(sizeof kFlags)];
        event.offset = random(1u << 17);
      } else {
        event.status = scan ? 0x02 : (chance(80) ? 0x01 : 0x03);
      }
      (scan ? plan.scan_events : plan.commit_events).push_back(event);
    }
    plan.records_written = static_cast<uint32_t>(rng_());
    plan.records_dropped = static_cast<uint32_t>(rng_());
    plan.payload_bytes = rng_();
    plan.header_bytes = rng_();
  }

  // knobs
  uint32_t lite_ready_percent = 100;
  unsigned rd_ready_percent = 70;
  unsigned rd_beat_percent = 60;
  unsigned event_percent = 70;
  unsigned write_ready_percent = 70;
  unsigned ack_latency = 12;
  bool hold_cq_ready = false;
  bool auto_consume = true;
  bool quick_writes = false;
  bool join_noise = false;
  bool cause_with_abort = false;
  uint32_t finish_spread = 20;
  uint64_t read_busy_until = 0;
  bool lanes_active = false;
  bool lanes_directed = false;
  uint32_t watchdog_limit = 0x00100000;

  // directed lane inputs, held until changed, with a block start for the next cycle only
  void set_lane(int lane, bool busy, bool starved, bool mem_wait) {
    lane_busy_[lane] = busy;
    lane_starved_[lane] = starved;
    lane_mem_wait_[lane] = mem_wait;
  }
  void start_lane_block(int lane, uint32_t number) {
    directed_start_[lane] = true;
    directed_number_[lane] = number & 15u;
  }

  // observations
  uint64_t cycle() const { return cycle_; }
  uint64_t completion_ack_cycle() const { return completion_ack_cycle_; }
  const std::vector<Completion>& completions() const { return completions_; }
  uint64_t drop_events() const { return drop_events_; }
  const std::vector<uint64_t>& drop_cycles() const { return drop_cycles_; }
  uint32_t qlog_logged_total() const { return qlog_logged_total_; }
  std::vector<uint32_t>& qlog_order() { return qlog_order_; }
  uint32_t qlog_acked() const { return qlog_acked_; }
  uint32_t jobs_started() const { return jobs_started_; }
  std::string join_summary() const {
    static const char* kNames[] = {"ok", "descriptor", "config", "aborted", "policy", "write", "read", "overflow",
                                   "window"};
    std::string text = "join completions:";
    for (unsigned code = 0; code < 9; ++code) text += " " + std::string(kNames[code]) + " " + std::to_string(join_codes_[code]);
    text += ", A phases aborted at start " + std::to_string(aborted_phases_) + ", aborts between phases " +
            std::to_string(between_aborts_);
    return text;
  }
  uint64_t host_abort_pulses() const { return host_abort_pulses_; }
  uint32_t descriptors_read() const { return descriptors_read_; }
  uint32_t extension_fetches() const { return extension_fetches_; }
  bool extension_open() const { return fetch_open_ && fetch_extension_; }
  unsigned next_slot() const { return sq_tail_ & 63; }
  std::string pattern_summary() const {
    static const char* kNames[] = {"ok", "descriptor", "config", "aborted", "policy", "write", "read"};
    std::string text = "pattern completions:";
    for (unsigned code = 0; code < 7; ++code) text += " " + std::string(kNames[code]) + " " + std::to_string(pattern_codes_[code]);
    text += ", started " + std::to_string(pattern_starts_) + ", extension reads " + std::to_string(extension_fetches_) +
            ", then plain " + std::to_string(after_pattern_starts_[0]) + " join " + std::to_string(after_pattern_starts_[1]);
    return text;
  }
  uint64_t lane_timeouts() const { return lane_timeouts_; }
  uint64_t lane_timeouts(int lane) const { return lane_timeout_count_[lane]; }
  uint32_t last_timeout_number(int lane) const { return last_timeout_number_[lane]; }
  uint64_t cq_beats() const { return cq_beats_; }
  bool job_running() const { return job_running_; }
  uint64_t query_done_cycle() const { return query_done_cycle_; }
  uint64_t job_start_cycle() const { return job_start_cycle_; }
  int join_stage() const { return join_stage_; }
  bool query_done_seen() const { return query_done_seen_; }
  bool window_error_raised() const { return window_error_level_; }
  unsigned current_slot() const { return current_slot_; }
  uint32_t events_sent() const { return events_sent_; }
  bool irq() const { return top_->irq_o; }
  void set_mem_timeout(bool value) { mem_timeout_ = value; }
  void set_result_tail(uint32_t value) { result_tail_ = value; }
  void expect_host_abort_at(uint64_t cycle, bool accepted) {
    abort_expect_cycle_ = cycle;
    abort_expect_accept_ = accepted;
  }
  void set_ql_head(uint32_t value) {
    ql_head_ = value;
    write(kRegQlHead, value);
  }
  void expect_qlog_space(int64_t space) { qlog_space_ = space; }
  void set_ql_size(uint32_t value) { ql_size_ = value; }
  uint32_t ql_tail_model() const { return ql_visible_; }

 private:
  struct LiteOp {
    bool write = false;
    uint32_t addr = 0, data = 0;
    unsigned aw_delay = 0, w_delay = 0;
    bool aw_done = false, w_done = false, issued = false, noted = false;
    uint64_t aw_cycle = 0, w_cycle = 0;
  };

  struct Beat {
    uint8_t data[32];
    bool error;
    bool last;
  };

  struct Outstanding {
    int client;  // 1 status, 2 qlog, 4 completion
    uint64_t due;
    bool error;
  };

  // drive inputs
  void drive() {
    Vtb_front* t = top_;
    if (in_reset_) {
      zero_inputs();
      return;
    }

    // register bus
    t->aw_valid_i = 0;
    t->w_valid_i = 0;
    t->ar_valid_i = 0;
    t->b_ready_i = chance(80);
    t->r_ready_i = chance(80);
    if (!lite_ops_.empty()) {
      LiteOp& op = lite_ops_.front();
      if (op.write) {
        if (!op.aw_done && op.aw_delay == 0) {
          t->aw_valid_i = 1;
          t->aw_addr_i = op.addr;
        }
        if (!op.w_done && op.w_delay == 0) {
          t->w_valid_i = 1;
          t->w_data_i = op.data;
        }
      } else if (!op.issued && op.aw_delay == 0) {
        t->ar_valid_i = 1;
        t->ar_addr_i = op.addr;
      }
    }

    // descriptor reads
    t->rd_cmd_ready_i = chance(rd_ready_percent);
    t->rd_data_valid_i = 0;
    if (!beats_.empty() && beat_wait_ == 0 && chance(rd_beat_percent)) {
      const Beat& beat = beats_.front();
      t->rd_data_valid_i = 1;
      t->rd_data_error_i = beat.error;
      t->rd_data_last_i = beat.last;
      for (int w = 0; w < 8; ++w) t->rd_data_i[w] = static_cast<uint32_t>(load_le(beat.data + 4 * w, 4));
    }

    // status events
    t->scan_valid_i = 0;
    t->commit_valid_i = 0;
    if (job_running_ && !query_done_seen_) {
      drive_stream(scan_queue_, scan_hold_, t->scan_valid_i, t->scan_index_i, t->scan_status_i, t->scan_offset_i);
      drive_stream(commit_queue_, commit_hold_, t->commit_valid_i, t->commit_index_i, t->commit_status_i,
                   t->commit_offset_i);
    }
    bool streams_empty = scan_queue_.empty() && commit_queue_.empty() && !scan_hold_ && !commit_hold_;
    if (job_running_) {
      t->scan_done_i = !job_start_now() && scan_queue_.empty() && !scan_hold_ && settle_ == 0;
      t->reorder_idle_i = commit_queue_.empty() && !commit_hold_;
      t->dispatch_idle_i = streams_empty || chance(50);
      t->read_idle_i = (streams_empty || chance(30)) && cycle_ >= read_busy_until;
    } else {
      t->scan_done_i = 1;
      t->reorder_idle_i = 1;
      t->dispatch_idle_i = 1;
      t->read_idle_i = 1;
    }
    t->policy_abort_i = policy_pulse_;
    t->write_error_i = write_error_level_;
    t->mem_timeout_i = mem_timeout_;
    t->units_finish_done_i = finish_done_level_;
    t->write_idle_i = outstanding_.empty() && !t->status_valid_o && !t->qlog_valid_o;
    t->records_written_i = stats_plan_.records_written;
    t->records_dropped_i = stats_plan_.records_dropped;
    t->payload_bytes_i = stats_plan_.payload_bytes;
    t->header_bytes_i = stats_plan_.header_bytes;
    t->result_tail_i = result_tail_;

    // join units: the window count settles by the B phase's query_done, the walk holds candidates
    // while events flow, and inputs that a phase must ignore carry noise when asked
    bool b_phase = job_running_ && join_stage_ == 1;
    bool a_phase = job_running_ && join_stage_ == 2;
    t->windows_written_i = (b_phase && query_done_seen_) ? current_windows_ : static_cast<uint32_t>(rng_());
    t->join_overflow_i = overflow_level_ || (!b_phase && join_noise && chance(30));
    t->window_error_i = window_error_level_ || (!a_phase && join_noise && chance(30));
    // the walk passes on the candidates before its stop, then holds the stopped one until the
    // abort and passes it on a few cycles later, so it is never idle while stopped
    if (window_error_level_ && t->abort_o && walk_abort_cycle_ == kNever) {
      walk_abort_cycle_ = cycle_;
      walk_release_until_ = cycle_ + 1 + rng_() % 4;
    }
    bool walk_holding = window_error_level_ && (walk_abort_cycle_ == kNever || cycle_ < walk_release_until_);
    bool walk_stopped = window_error_level_ && cycle_ >= walk_busy_until_ && walk_abort_cycle_ == kNever;
    bool walk_busy = walk_holding || (a_phase && !streams_empty && chance(60)) || (join_noise && chance(20));
    t->walk_idle_i = !walk_busy;
    t->walk_stopped_i = walk_stopped || (!a_phase && join_noise && t->window_error_i && walk_busy && chance(50));

    // writes
    t->status_ready_i = chance(write_ready_percent);
    t->qlog_ready_i = chance(write_ready_percent);
    t->cq_ready_i = !hold_cq_ready && chance(write_ready_percent);
    t->qlog_ack_valid_i = 0;
    t->cq_ack_valid_i = 0;
    t->cq_ack_error_i = 0;
    if (!outstanding_.empty() && outstanding_.front().due <= cycle_) {
      const Outstanding& head = outstanding_.front();
      if (head.client == 2) t->qlog_ack_valid_i = 1;
      if (head.client == 4) {
        t->cq_ack_valid_i = 1;
        t->cq_ack_error_i = head.error;
      }
      ack_now_ = true;
    } else {
      ack_now_ = false;
    }

    // lanes: long busy stretches, starved and waiting spells, and block starts with numbers
    uint32_t busy = 0, starved = 0, mem_wait = 0, block_start = 0, numbers = 0;
    for (int lane = 0; lane < kLanes; ++lane) {
      if (lanes_directed) {
        if (directed_start_[lane]) block_start |= 1u << lane;
        numbers |= directed_number_[lane] << (4 * lane);
        directed_start_[lane] = false;
      } else if (lanes_active) {
        if (chance(2)) lane_busy_[lane] = !lane_busy_[lane];
        if (chance(20)) lane_starved_[lane] = !lane_starved_[lane];
        if (chance(15)) lane_mem_wait_[lane] = !lane_mem_wait_[lane];
        if (chance(3)) block_start |= 1u << lane;
      } else {
        lane_busy_[lane] = false;
        lane_starved_[lane] = false;
        lane_mem_wait_[lane] = false;
      }
      if (lane_busy_[lane]) busy |= 1u << lane;
      if (lane_starved_[lane]) starved |= 1u << lane;
      if (lane_mem_wait_[lane]) mem_wait |= 1u << lane;
      if (!lanes_directed) numbers |= random(16) << (4 * lane);
    }
    t->lane_busy_i = busy;
    t->lane_starved_i = starved;
    t->lane_mem_wait_i = mem_wait;
    t->lane_block_start_i = block_start;
    t->lane_block_number_i = numbers;
  }

  void drive_stream(std::deque<Event>& queue, bool& hold, CData& valid, SData& index, CData& status, IData& offset) {
    if (!hold && !queue.empty() && settle_ == 0 && chance(event_percent)) hold = true;
    if (hold) {
      const Event& event = queue.front();
      valid = 1;
      index = event.index;
      status = event.status;
      offset = event.offset;
    }
  }

  bool job_start_now() const { return top_->job_start_o; }

  void zero_inputs() {
    Vtb_front* t = top_;
    t->aw_valid_i = 0;
    t->w_valid_i = 0;
    t->ar_valid_i = 0;
    t->b_ready_i = 0;
    t->r_ready_i = 0;
    t->rd_cmd_ready_i = 0;
    t->rd_data_valid_i = 0;
    t->scan_valid_i = 0;
    t->commit_valid_i = 0;
    t->status_ready_i = 0;
    t->qlog_ready_i = 0;
    t->cq_ready_i = 0;
    t->qlog_ack_valid_i = 0;
    t->cq_ack_valid_i = 0;
    t->cq_ack_error_i = 0;
    t->policy_abort_i = 0;
    t->write_error_i = 0;
    t->mem_timeout_i = 0;
    t->lane_busy_i = 0;
    t->lane_starved_i = 0;
    t->lane_mem_wait_i = 0;
    t->lane_block_start_i = 0;
    t->lane_block_number_i = 0;
    t->scan_done_i = 1;
    t->dispatch_idle_i = 1;
    t->reorder_idle_i = 1;
    t->read_idle_i = 1;
    t->write_idle_i = 1;
    t->units_finish_done_i = 0;
    t->walk_idle_i = 1;
    t->walk_stopped_i = 0;
    t->window_error_i = 0;
    t->join_overflow_i = 0;
    t->windows_written_i = 0;
  }

  void check_quiet_in_reset() {
    Vtb_front* t = top_;
    check(!t->aw_ready_o && !t->w_ready_o && !t->ar_ready_o && !t->b_valid_o && !t->r_valid_o,
          "register bus quiet in reset");
    check(!t->irq_o && !t->rd_cmd_valid_o && !t->cq_valid_o && !t->status_valid_o && !t->qlog_valid_o,
          "outputs quiet in reset");
    check(!t->job_start_o && !t->job_active_o && !t->query_done_o && !t->abort_o, "job outputs low in reset");
  }

  // the descriptor bytes a read returns, 0xA5 outside any submission and 0x5A on a failed beat
  void fill_beats(const uint8_t* descriptor, const std::set<unsigned>& bad) {
    for (unsigned beat = 0; beat < 8; ++beat) {
      Beat entry;
      if (descriptor) {
        std::memcpy(entry.data, descriptor + 32 * beat, 32);
      } else {
        std::memset(entry.data, 0xA5, 32);
      }
      entry.error = bad.count(beat) > 0;
      if (entry.error) std::memset(entry.data, 0x5A, 32);
      entry.last = beat == 7;
      beats_.push_back(entry);
    }
  }

  // sample transfers
  void sample() {
    Vtb_front* t = top_;
    if (in_reset_) return;

    sample_lite();

    if (beat_wait_ > 0) --beat_wait_;
    if (ack_now_) outstanding_.pop_front();
    if (settle_ > 0) --settle_;
    policy_pulse_ = false;

    // descriptor fetch, the B descriptor right after a join job's own when that one passes
    if (t->rd_cmd_valid_o && t->rd_cmd_ready_i) {
      uint64_t addr = t->rd_cmd_addr_o;
      check(plan_order_.size() > 0, "descriptor fetch without a pending submission");
      unsigned slot = plan_order_.empty() ? 0 : plan_order_.front();
      check_eq(t->rd_cmd_beats_o, extension_fetch_due_ ? 1 : 8, "descriptor beats");
      check_eq(t->rd_second_o, second_fetch_due_ || extension_fetch_due_,
               "region check waived for the B descriptor and the extension alone");
      check(!fetch_open_, "one descriptor fetch at a time");
      fetch_open_ = true;
      fetch_slot_ = slot;
      const JobPlan& plan = plans_[slot];
      fetch_extension_ = false;
      if (extension_fetch_due_) {
        check_eq(addr, load_le(plan.descriptor + 0x48, 8), "pattern extension address");
        Beat entry;
        std::memcpy(entry.data, plan.extension, 32);
        entry.error = plan.extension_error;
        if (entry.error) std::memset(entry.data, 0x5A, 32);
        entry.last = true;
        beats_.push_back(entry);
        extension_fetch_due_ = false;
        fetch_extension_ = true;
        fetch_second_ = false;
        ++extension_fetches_;
      } else if (second_fetch_due_) {
        check_eq(addr, load_le(plan.descriptor + 0x48, 8), "B descriptor address");
        check(plan.second != nullptr, "B descriptor read for a plan that has one");
        fill_beats(plan.second ? plan.second->descriptor : nullptr,
                   plan.second ? plan.second->bad_beats : std::set<unsigned>());
        second_fetch_due_ = false;
        fetch_second_ = true;
      } else {
        check_eq(addr, sq_base_ + 256ull * slot, "descriptor address");
        bool inside = addr - sq_base_ < 64 * 256 && (addr - sq_base_) % 256 == 0;
        fill_beats(inside ? plan.descriptor : nullptr, plan.bad_beats);
        fetch_second_ = false;
      }
      beat_wait_ = 2 + random(6);
    }
    if (t->rd_data_valid_i) {
      beats_.pop_front();
      if (t->rd_data_last_i) {
        fetch_open_ = false;
        fetch_done_cycle_ = cycle_;
        const JobPlan& plan = plans_[fetch_slot_];
        bool own = !fetch_second_ && !fetch_extension_;
        bool passed = own && plan.bad_beats.empty() && job_descriptor_passes(plan.descriptor);
        second_fetch_due_ = passed && (plan.descriptor[0x02] & kFlagJoin);
        extension_fetch_due_ = passed && is_pattern(plan.descriptor);
        if (own) ++descriptors_read_;
      }
    }

    // an abort write that takes effect now, seen from the bus
    if (abort_exec_cycle_ == cycle_) {
      bool names_job = (abort_exec_data_ >> 31) && (abort_exec_data_ & 63) == current_slot_;
      if (names_job && join_stage_ == 1 && (query_done_seen_ || t->query_done_o) && !t->job_start_o &&
          !t->join_overflow_i) {
        between_abort_ = true;
      }
    }

    // causes the error manager sees in the query phase, by the cycle in which it sees them
    bool in_query = job_running_ && !query_done_seen_ && !t->query_done_o && !t->job_start_o;
    if (in_query && join_stage_ == 1 && t->join_overflow_i && overflow_cycle_ == kNever) overflow_cycle_ = cycle_;
    if (in_query && join_stage_ == 2 && t->window_error_i && window_cycle_ == kNever) window_cycle_ = cycle_;
    idle_history_ = (idle_history_ << 1) | (t->walk_stopped_i && t->dispatch_idle_i && t->reorder_idle_i ? 1u : 0u);
    walk_history_ = (walk_history_ << 1) | (t->walk_idle_i ? 1u : 0u);

    // job start
    if (t->job_start_o) on_job_start();
    if (t->job_active_o) check(job_running_, "job_active only while a job runs");
    if (t->host_abort_o) {
      ++host_abort_pulses_;
      check(t->job_active_o && !t->query_done_o, "host abort only in the query phase");
      host_abort_taken_ = true;
      if (host_abort_cycle_ == kNever) host_abort_cycle_ = cycle_;
    }
    if (job_running_ && cycle_ == job_start_cycle_ + 1) {
      check_eq(t->abort_o, abort_at_start_ || host_abort_cycle_ == job_start_cycle_,
               "abort from the cycle after job_start only when the phase aborts at start");
    }
    if (t->abort_o && job_running_ && !abort_seen_ && window_cycle_ != kNever && host_abort_cycle_ >= cycle_ &&
        first_cause_ == mcs::kJobOk && !write_error_level_) {
      // the stop waits for two cycles of a stopped walk, idle dispatcher and idle reorder unit, then registers
      check((idle_history_ & 0xCu) == 0xCu && cycle_ >= window_cycle_ + 4,
            "window read error aborts only once the candidates before the stop have committed");
    }
    if (abort_expect_cycle_ == cycle_) {
      check_eq(t->host_abort_o, abort_expect_accept_, "host abort decision at the write");
    }
    if (t->abort_o && job_running_ && !abort_seen_) {
      abort_seen_ = true;
      convert_to_aborted(scan_queue_, scan_hold_);
      convert_to_aborted(commit_queue_, commit_hold_);
    }

    // status events
    if (t->scan_valid_i && t->scan_ready_o) accept_event(scan_queue_, scan_hold_);
    if (t->commit_valid_i && t->commit_ready_o) accept_event(commit_queue_, commit_hold_);

    // query done and finish
    if (t->query_done_o) {
      check(job_running_ && !query_done_seen_, "one query_done per job");
      check((walk_history_ & 0x6u) == 0x6u, "query_done after two cycles of an idle walk");
      check(window_cycle_ == kNever || abort_seen_, "query_done of a stopped walk's phase only after the abort");
      check(scan_queue_.empty() && commit_queue_.empty() && !scan_hold_ && !commit_hold_,
            "query_done after every status event");
      query_done_seen_ = true;
      for (size_t k = 0; k < status_written_.size(); ++k) {
        if (!status_written_[k]) {
          check(false, "status byte taken before query_done for block " + std::to_string(k));
          break;
        }
      }
      check(flagged_pending_.size() == job_drops_, "quarantine entries taken before query_done");
      query_done_cycle_ = cycle_;
      if (current_.write_error_late) late_error_due_ = cycle_ + 1;
    }
    if (late_error_due_ == cycle_ && late_error_due_ != 0) write_error_level_ = true;
    if (t->finish_o) {
      check(query_done_seen_, "finish after query_done");
      finish_due_ = cycle_ + 1 + random(finish_spread);
      if (join_stage_ == 1 && current_overflow_final_) overflow_level_ = true;
    }
    if (finish_due_ != 0 && cycle_ >= finish_due_) {
      finish_done_level_ = true;
      finish_due_ = 0;
    }

    sample_writes();
    sample_watchdog();

    if (t->qlog_drop_event_o) {
      ++drop_events_;
      drop_cycles_.push_back(cycle_);
      ++job_drops_;
    }
  }

  void sample_lite() {
    Vtb_front* t = top_;
    if (lite_ops_.empty()) return;
    LiteOp& op = lite_ops_.front();
    if (op.write) {
      if (t->aw_valid_i && t->aw_ready_o) {
        op.aw_done = true;
        op.aw_cycle = cycle_;
      }
      if (t->w_valid_i && t->w_ready_o) {
        op.w_done = true;
        op.w_cycle = cycle_;
      }
      if (op.addr == kRegAbort && op.aw_done && op.w_done && !op.noted) {
        // a write takes effect in the cycle after both channels are held
        op.noted = true;
        abort_exec_cycle_ = std::max(op.aw_cycle, op.w_cycle) + 1;
        abort_exec_data_ = op.data;
        // a join cause raised now reaches the error manager in the cycle of the abort
        if (cause_with_abort && job_running_ && !query_done_seen_ && abort_exec_cycle_ == cycle_ + 1) {
          if (join_stage_ == 1) overflow_level_ = true;
          if (join_stage_ == 2 && !abort_at_start_) {
            window_error_level_ = true;
            walk_busy_until_ = cycle_ + 1 + plans_[current_slot_].walk_hold;
          }
        }
      }
      if (op.aw_delay > 0) --op.aw_delay;
      if (op.w_delay > 0) --op.w_delay;
      if (t->b_valid_o && t->b_ready_i) {
        check(op.aw_done && op.w_done, "write response after both channels");
        check_eq(t->b_resp_o, 0, "write response OKAY");
        last_write_exec_ = std::max(op.aw_cycle, op.w_cycle) + 1;
        lite_ops_.pop_front();
      }
    } else {
      if (t->ar_valid_i && t->ar_ready_o) op.issued = true;
      if (op.aw_delay > 0) --op.aw_delay;
      if (t->r_valid_o && t->r_ready_i) {
        check(op.issued, "read data after address");
        check_eq(t->r_resp_o, 0, "read response OKAY");
        last_read_data_ = t->r_data_o;
        lite_ops_.pop_front();
      }
    }
  }

  // the job each phase presents, the B phase without buckets or aggregate area
  mcs::Job phase_job(const JobPlan& plan, int stage) const {
    mcs::Job job = mcs::read_descriptor(plan.descriptor);
    if (stage != 1) return job;
    mcs::Job own = job;
    job = mcs::read_descriptor(plan.second->descriptor);
    job.job_id = own.job_id;
    job.abort_on_error = own.abort_on_error;
    job.bucket_count = 0;
    job.bucket_origin = 0;
    job.bucket_width = 0;
    job.aggregate_addr = 0;
    return job;
  }

  // a phase's completion code before the join precedence is applied
  uint8_t phase_code() const {
    if (write_error_level_) return mcs::kJobWriteError;
    if (first_cause_ == mcs::kJobPolicyAborted) return mcs::kJobPolicyAborted;
    // a join cause in the cycle of a host abort is taken first
    uint64_t join_cycle = std::min(overflow_cycle_, window_cycle_);
    if (host_abort_cycle_ < join_cycle) return mcs::kJobAborted;
    if (overflow_cycle_ != kNever) return kJoinOverflow;
    if (window_cycle_ != kNever) return kWindowReadError;
    return host_abort_taken_ ? mcs::kJobAborted : mcs::kJobOk;
  }

  void check_job_fields(const mcs::Job& job, unsigned slot) {
    Vtb_front* t = top_;
    check_eq(t->job_id_o, job.job_id, "job id");
    check_eq(t->job_sq_index_o, slot, "job submission index");
    check_eq(t->job_flags_o, (job.abort_on_error ? 4 : 0) | (job.nan_ordered ? 2 : 0) | (job.value_int ? 1 : 0),
             "job flags");
    check_eq(t->job_tag_o, job.tag, "job tag");
    check_eq(t->job_window_base_o, job.window_base, "window base");
    check_eq(t->job_window_size_o, job.window_size, "window size");
    check_eq(t->job_directory_o, job.directory_addr, "directory address");
    check_eq(t->job_block_count_o, job.block_count, "block count");
    check_eq(t->job_bucket_count_o, job.bucket_count, "bucket count");
    check_eq(t->job_bucket_origin_o, job.bucket_origin, "bucket origin");
    check_eq(t->job_bucket_width_o, job.bucket_width, "bucket width");
    check_eq(t->job_status_addr_o, job.status_addr, "status address");
    check_eq(t->job_aggregate_addr_o, job.aggregate_addr, "aggregate address");
    check_eq(t->job_term_count_o, job.term_count, "term count");
    check_eq(t->job_product_count_o, job.product_count, "product count");
    for (unsigned term = 0; term < 8; ++term) {
      bool present = term < job.term_count;
      check_eq(t->job_term_kind_o >> (2 * term) & 3, present ? (job.terms[term].kind & 3) : 0, "term kind");
      check_eq(wide_bits(t->job_term_low_o.data(), 64 * term, 64), present ? job.terms[term].low : 0, "term low");
      check_eq(wide_bits(t->job_term_high_o.data(), 64 * term, 64), present ? job.terms[term].high : 0,
               "term high");
    }
    for (unsigned product = 0; product < 8; ++product) {
      bool present = product < job.product_count;
      check_eq(t->job_use_mask_o >> (8 * product) & 0xFF, present ? job.products[product].use_mask : 0, "use mask");
      check_eq(t->job_negate_mask_o >> (8 * product) & 0xFF, present ? job.products[product].negate_mask : 0,
               "negate mask");
    }
  }

  void on_job_start() {
    Vtb_front* t = top_;
    check(fetch_slot_valid(), "job_start after a descriptor fetch");
    unsigned slot = fetch_slot_;
    const JobPlan& plan = plans_[slot];
    bool join = (plan.descriptor[0x02] & kFlagJoin) != 0 && plan.second != nullptr;
    int stage = !join ? 0 : (join_stage_ == 1 ? 2 : 1);
    if (stage == 2) {
      check(job_running_ && query_done_seen_ && finish_done_level_, "A phase after the B phase has finished");
      finish_b_phase();
    } else {
      check(!job_running_, "job_start while a job runs");
    }
    bool valid = plan.bad_beats.empty() && job_descriptor_passes(plan.descriptor) && rr_size_ >= 32769;
    if (join) valid = valid && plan.second->bad_beats.empty() && second_descriptor_passes(plan.second->descriptor);
    bool pattern = is_pattern(plan.descriptor);
    if (pattern) valid = valid && !plan.extension_error && extension_passes(plan.descriptor, plan.extension);
    check(valid, "job started only for valid descriptors");
    check(!extension_fetch_due_ && !second_fetch_due_, "job started after every read of its setup");

    current_slot_ = slot;
    join_stage_ = stage;
    abort_at_start_ = stage == 2 && (b_code_ != mcs::kJobOk || b_overflow_ || between_abort_);
    mcs::Job job = phase_job(plan, stage);
    check_job_fields(job, slot);

    // join fields
    const uint8_t* b = join ? plan.second->descriptor : nullptr;
    check_eq(t->job_join_o, join, "join job");
    check_eq(t->job_phase_b_o, stage == 1, "join phase B");
    check_eq(t->job_abort_at_start_o, abort_at_start_, "abort at start");
    check_eq(t->job_join_base_o, b ? load_le(b + 0x28, 8) : 0, "join area base");
    check_eq(t->job_join_size_o, b ? load_le(b + 0x30, 8) : 0, "join area size");
    check_eq(t->job_asof_limit_o, b ? load_le(b + 0x40, 8) : 0, "as-of limit");
    check_eq(t->job_window_total_o, stage == 2 ? plan.windows_written : 0, "window total");

    // pattern fields, zero in every other job
    mcs::PatternExtension extension = mcs::read_pattern_extension(plan.extension);
    check_eq(t->job_pattern_o, pattern, "pattern job");
    check_eq(t->job_pattern_addr_o, pattern ? load_le(plan.descriptor + 0x48, 8) : 0, "pattern extension address");
    check_eq(t->job_hold_min_o, pattern ? extension.min_hold : 0, "shortest hold");
    check_eq(t->job_recovery_wait_o, pattern ? extension.max_wait : 0, "longest recovery wait");
    check_eq(t->job_recovery_mask_o, pattern ? extension.recovery_mask : 0, "recovery mask");
    if (pattern) ++pattern_starts_;
    if (!pattern && last_start_pattern_) ++after_pattern_starts_[join ? 1 : 0];
    last_start_pattern_ = pattern;

    job_running_ = true;
    ++jobs_started_;
    job_start_cycle_ = cycle_;
    job_ = job;
    current_ = stage == 1 ? *plan.second : plan;
    query_done_seen_ = false;
    abort_seen_ = false;
    host_abort_taken_ = false;
    finish_done_level_ = false;
    write_error_level_ = false;
    late_error_due_ = 0;
    events_sent_ = 0;
    job_drops_ = 0;
    job_logged_ = 0;
    policy_seen_ = false;
    first_cause_ = mcs::kJobOk;
    host_abort_cycle_ = kNever;
    overflow_cycle_ = kNever;
    window_cycle_ = kNever;
    overflow_level_ = false;
    window_error_level_ = false;
    walk_busy_until_ = 0;
    walk_abort_cycle_ = kNever;
    walk_release_until_ = 0;
    current_windows_ = plan.windows_written;
    current_overflow_final_ = stage == 1 && plan.overflow_final;
    status_written_.assign(job.block_count, 0);
    status_expected_.assign(job.block_count, 0);
    flagged_pending_.clear();
    std::fill(std::begin(counts_), std::end(counts_), 0u);
    stats_plan_ = current_;
    if (abort_at_start_) {
      // the scanner gives every block ABORTED and nothing else runs
      scan_queue_.clear();
      for (uint32_t k = 0; k < job.block_count; ++k) {
        scan_queue_.push_back({static_cast<uint16_t>(k), mcs::kStatusAborted, 0});
      }
      commit_queue_.clear();
    } else {
      scan_queue_.assign(current_.scan_events.begin(), current_.scan_events.end());
      commit_queue_.assign(current_.commit_events.begin(), current_.commit_events.end());
    }
    scan_hold_ = false;
    commit_hold_ = false;
    settle_ = 3;
  }

  // the B phase is over: keep what the completion entry needs and check its writes
  void finish_b_phase() {
    for (size_t k = 0; k < status_written_.size(); ++k) {
      if (!status_written_[k]) {
        check(false, "B status byte missing for block " + std::to_string(k));
        break;
      }
    }
    check(flagged_pending_.size() == job_drops_, "every flagged B block logged or dropped");
    b_code_ = phase_code();
    b_overflow_ = overflow_level_;
    b_flagged_ = counts_[2];
    b_logged_ = job_logged_;
    b_payload_ = stats_plan_.payload_bytes;
    b_header_ = stats_plan_.header_bytes;
    if (qlog_space_ >= 0) {
      check_eq(job_logged_, std::min<int64_t>(counts_[2], qlog_space_), "B quarantine entries up to the space");
      qlog_space_ -= job_logged_;
    }
  }

  bool fetch_slot_valid() const { return !plan_order_.empty() && plan_order_.front() == fetch_slot_; }

  // an event already on the stream must stay as presented
  void convert_to_aborted(std::deque<Event>& queue, bool hold) {
    for (size_t i = hold ? 1 : 0; i < queue.size(); ++i) {
      queue[i].status = mcs::kStatusAborted;
      queue[i].offset = 0;
    }
  }

  void accept_event(std::deque<Event>& queue, bool& hold) {
    Vtb_front* t = top_;
    Event event = queue.front();
    queue.pop_front();
    hold = false;
    // the stream shows what was really taken
    if (&queue == &scan_queue_) {
      event.index = t->scan_index_i;
      event.status = t->scan_status_i;
      event.offset = t->scan_offset_i;
    } else {
      event.index = t->commit_index_i;
      event.status = t->commit_status_i;
      event.offset = t->commit_offset_i;
    }
    check(event.index < status_expected_.size() && status_expected_[event.index] == 0, "one event per block");
    if (event.index >= status_expected_.size()) return;
    status_expected_[event.index] = event.status;
    bool flagged = event.status >= 0x10;
    if (event.status == 0x01) ++counts_[0];
    if (event.status == 0x02) ++counts_[1];
    if (flagged) ++counts_[2];
    if (event.status == 0x03) ++counts_[3];
    if (flagged) flagged_pending_[event.index] = event;
    if (flagged && job_.abort_on_error && first_cause_ == mcs::kJobOk) first_cause_ = mcs::kJobPolicyAborted;
    ++events_sent_;
    if (current_.policy_abort_after >= 0 && events_sent_ == static_cast<uint32_t>(current_.policy_abort_after)) {
      policy_pulse_ = true;
      if (first_cause_ == mcs::kJobOk) first_cause_ = mcs::kJobPolicyAborted;
    }
    if (current_.write_error_after >= 0 && events_sent_ == static_cast<uint32_t>(current_.write_error_after)) {
      write_error_level_ = true;
    }
    const JobPlan& plan = plans_[current_slot_];
    if (join_stage_ == 1 && plan.overflow_after >= 0 && events_sent_ == static_cast<uint32_t>(plan.overflow_after)) {
      overflow_level_ = true;
    }
    if (join_stage_ == 2 && !abort_at_start_ && plan.window_error_after >= 0 &&
        events_sent_ == static_cast<uint32_t>(plan.window_error_after)) {
      window_error_level_ = true;
      walk_busy_until_ = cycle_ + 1 + plan.walk_hold;
    }
  }

  void sample_writes() {
    Vtb_front* t = top_;

    // status bytes
    if (t->status_valid_o && t->status_ready_i) {
      uint64_t addr = t->status_addr_o;
      check_eq(addr % 32, 0, "status write aligned");
      uint32_t strobes = t->status_strb_o;
      check(strobes != 0, "status write carries a byte");
      for (unsigned lane = 0; lane < 32; ++lane) {
        if (!((strobes >> lane) & 1)) continue;
        uint64_t byte_addr = addr + lane;
        uint64_t index = byte_addr - job_.status_addr;
        bool inside = byte_addr >= job_.status_addr && index < job_.block_count;
        check(inside, "status byte inside the status array");
        if (!inside) continue;
        check(status_written_[index] == 0, "status byte written once");
        status_written_[index] = 1;
        uint8_t value = static_cast<uint8_t>(t->status_data_o[lane / 4] >> (8 * (lane % 4)));
        check_eq(value, status_expected_[index], "status byte value");
      }
      outstanding_.push_back({1, cycle_ + 1 + random(ack_latency), false});
    }

    // quarantine entries
    if (t->qlog_valid_o && t->qlog_ready_i) {
      uint64_t addr = t->qlog_addr_o;
      check_eq(addr % 32, 0, "quarantine write aligned");
      uint32_t strobes = t->qlog_strb_o;
      check(strobes == 0x0000FFFFu || strobes == 0xFFFF0000u, "quarantine strobes cover one half");
      unsigned half = strobes == 0xFFFF0000u ? 1 : 0;
      uint64_t entry_addr = addr + 16 * half;
      check_eq(entry_addr, ql_base_ + 16ull * (ql_issue_ & 0xFFFFFF), "quarantine entry at the log tail");
      uint8_t bytes[16];
      for (unsigned i = 0; i < 16; ++i) {
        unsigned lane = 16 * half + i;
        bytes[i] = static_cast<uint8_t>(t->qlog_data_o[lane / 4] >> (8 * (lane % 4)));
      }
      uint16_t job_id = static_cast<uint16_t>(load_le(bytes, 2));
      uint8_t status = bytes[2];
      uint32_t index = static_cast<uint32_t>(load_le(bytes + 4, 4));
      uint32_t offset = static_cast<uint32_t>(load_le(bytes + 8, 4));
      check_eq(job_id, job_.job_id, "quarantine job id");
      check_eq(bytes[3], join_stage_ == 1 ? 1 : 0, "quarantine tag B bit");
      check(load_le(bytes + 12, 4) == 0, "quarantine reserved bytes zero");
      auto found = flagged_pending_.find(index);
      check(found != flagged_pending_.end(), "quarantine entry for a flagged block, once");
      if (found != flagged_pending_.end()) {
        check_eq(status, found->second.status, "quarantine status");
        check_eq(offset, found->second.status < 0x28 ? 0 : found->second.offset, "quarantine offset");
        flagged_pending_.erase(found);
      }
      qlog_order_.push_back(index);
      ql_issue_ = advance(ql_issue_, ql_size_);
      ++job_logged_;
      ++qlog_logged_total_;
      outstanding_.push_back({2, cycle_ + 1 + random(ack_latency), false});
    }
    if (t->qlog_ack_valid_i) {
      ql_visible_ = advance(ql_visible_, ql_size_);
      ++qlog_acked_;
    }

    // completion entry
    if (t->cq_valid_o && t->cq_ready_i) {
      uint64_t addr = t->cq_addr_o;
      unsigned slot = cq_written_ & 63;
      check_eq(addr, cq_base_ + 64ull * slot + 32ull * cq_beat_, "completion address");
      check_eq(t->cq_strb_o, 0xFFFFFFFFu, "completion strobes");
      check(outstanding_writes_of(1) == 0 && outstanding_writes_of(2) == 0,
            "completion after every other write has its response");
      check(static_cast<uint8_t>((cq_written_ - cq_head_model_) & 127) < 64, "completion ring has space");
      for (unsigned i = 0; i < 32; ++i) {
        cq_entry_[32 * cq_beat_ + i] = static_cast<uint8_t>(t->cq_data_o[i / 4] >> (8 * (i % 4)));
      }
      bool last = cq_beat_ == 1;
      bool error = last && current_cq_error();
      outstanding_.push_back({4, cycle_ + 1 + random(ack_latency), error});
      cq_beat_ ^= 1;
      ++cq_beats_;
      if (last) {
        ++completions_pending_;
        pending_entry_ = true;
      }
    }
    if (t->cq_ack_valid_i) {
      ++cq_acks_;
      if (cq_acks_ == 2) {
        cq_acks_ = 0;
        finish_completion(t->cq_ack_error_i);
      }
    }
  }

  bool current_cq_error() {
    unsigned slot = completing_slot();
    return plans_[slot].cq_error;
  }

  unsigned completing_slot() const { return plan_order_.empty() ? 0 : plan_order_.front(); }

  int outstanding_writes_of(int client) const {
    int count = 0;
    for (const Outstanding& entry : outstanding_) count += entry.client == client;
    return count;
  }

  static uint32_t advance(uint32_t pointer, uint32_t size) {
    uint32_t index = pointer & 0xFFFFFF;
    uint32_t phase = pointer & 0x1000000;
    if (size == 0 || index + 1 >= size) return phase ^ 0x1000000;
    return phase | (index + 1);
  }

  // compares the written entry with the one built from the submission and the stream
  void finish_completion(bool error) {
    unsigned slot = completing_slot();
    const JobPlan& plan = plans_[slot];
    mcs::Job job = mcs::read_descriptor(plan.descriptor);
    bool join_flag = (plan.descriptor[0x02] & kFlagJoin) != 0;
    bool own_read = plan.bad_beats.empty();
    bool own_valid = own_read && job_descriptor_passes(plan.descriptor);
    // the B descriptor is read only after the job's own passed
    bool second_read = !own_valid || !join_flag || (plan.second && plan.second->bad_beats.empty());
    bool second_valid = !own_valid || !join_flag || (second_read && second_descriptor_passes(plan.second->descriptor));
    // the extension likewise, and it can fail only when the job descriptor passed
    bool pattern = is_pattern(plan.descriptor);
    bool extension_read = !own_valid || !pattern || !plan.extension_error;
    bool extension_valid = !own_valid || !pattern || (extension_read && extension_passes(plan.descriptor, plan.extension));
    bool started = own_valid && second_read && second_valid && extension_read && extension_valid && rr_size_ >= 32769;
    bool join = started && join_flag;
    uint8_t code;
    if (!own_read) {
      code = mcs::kJobReadError;
    } else if (!own_valid) {
      code = mcs::kJobDescriptorError;
    } else if (!second_read) {
      code = mcs::kJobReadError;
    } else if (!second_valid) {
      code = mcs::kJobDescriptorError;
    } else if (!extension_read) {
      code = mcs::kJobReadError;
    } else if (!extension_valid) {
      code = mcs::kJobDescriptorError;
    } else if (rr_size_ < 32769) {
      code = mcs::kJobConfigError;
    } else if (!join) {
      code = phase_code();
    } else {
      // write error, then policy abort in either tag, then whichever of host abort and overflow came first
      uint8_t own_code = phase_code();
      if (b_code_ == mcs::kJobWriteError || own_code == mcs::kJobWriteError) {
        code = mcs::kJobWriteError;
      } else if (b_code_ == mcs::kJobPolicyAborted || own_code == mcs::kJobPolicyAborted) {
        code = mcs::kJobPolicyAborted;
      } else if (b_code_ != mcs::kJobOk) {
        code = b_code_;
      } else if (between_abort_) {
        code = mcs::kJobAborted;
      } else if (b_overflow_) {
        code = kJoinOverflow;
      } else {
        code = own_code;
      }
    }
    if (started) check(job_running_ && query_done_seen_, "completion of a started job after query_done");
    if (join) check(join_stage_ == 2, "a join job completes after its A phase");
    if (join_flag) ++join_codes_[code & 15];
    if (join && abort_at_start_) ++aborted_phases_;
    if (join && between_abort_) ++between_aborts_;
    check(!second_fetch_due_, "no completion while the B descriptor is still to be read");
    check(!extension_fetch_due_, "no completion while the extension is still to be read");
    if (pattern) ++pattern_codes_[code & 15];

    const uint8_t* e = cq_entry_;
    std::string where = " (slot " + std::to_string(slot) + ")";
    check_eq(load_le(e + 0x00, 2), own_read ? job.job_id : 0, "completion job id" + where);
    check_eq(e[0x02], code, "completion code" + where);
    check_eq(e[0x03] & 1, ((cq_written_ / 64) % 2) == 0 ? 1 : 0, "completion phase" + where);
    check_eq(e[0x03] >> 1, join_flag && own_read ? 1 : 0, "completion join bit" + where);
    check_eq(load_le(e + 0x04, 2), slot, "completion submission index" + where);
    check_eq(load_le(e + 0x06, 2), 0, "completion reserved" + where);
    check_eq(load_le(e + 0x08, 4), own_read ? job.block_count : 0, "completion block count" + where);
    check_eq(load_le(e + 0x0C, 4), started ? counts_[0] : 0, "completion blocks ok" + where);
    check_eq(load_le(e + 0x10, 4), started ? counts_[1] : 0, "completion blocks pruned" + where);
    check_eq(load_le(e + 0x14, 4), started ? counts_[2] : 0, "completion blocks flagged" + where);
    check_eq(load_le(e + 0x18, 4), started ? counts_[3] : 0, "completion blocks aborted" + where);
    check_eq(load_le(e + 0x1C, 4), started ? plan.records_written : 0, "completion records written" + where);
    check_eq(load_le(e + 0x20, 4), started ? plan.records_dropped : 0, "completion records dropped" + where);
    uint32_t logged = job_logged_ + (join ? b_logged_ : 0);
    uint64_t payload = plan.payload_bytes + (join ? b_payload_ : 0);
    uint64_t header = plan.header_bytes + (join ? b_header_ : 0);
    check_eq(load_le(e + 0x24, 4), started ? logged : 0, "completion quarantine written" + where);
    check_eq(load_le(e + 0x28, 8), started ? payload : 0, "completion payload bytes" + where);
    check_eq(load_le(e + 0x30, 8), started ? header : 0, "completion header bytes" + where);
    check_eq(load_le(e + 0x38, 4), join ? plan.windows_written : 0, "completion windows written" + where);
    check_eq(load_le(e + 0x3C, 4), join ? b_flagged_ : 0, "completion B blocks flagged" + where);

    if (started) {
      for (size_t k = 0; k < status_written_.size(); ++k) {
        if (!status_written_[k]) {
          check(false, "status byte missing for block " + std::to_string(k));
          break;
        }
      }
      check(flagged_pending_.size() == job_drops_, "every flagged block logged or dropped");
      if (qlog_space_ >= 0) {
        check_eq(job_logged_, std::min<int64_t>(counts_[2], qlog_space_), "quarantine entries up to the space");
        qlog_space_ -= job_logged_;
      }
    }

    Completion completion;
    std::memcpy(completion.bytes, cq_entry_, 64);
    completions_.push_back(completion);
    completion_ack_cycle_ = cycle_;
    if (!error) ++cq_written_;
    cq_error_seen_ = cq_error_seen_ || error;
    --completions_pending_;
    pending_entry_ = false;
    plan_order_.pop_front();
    job_running_ = false;
    join_stage_ = 0;
    finish_done_level_ = false;
    stats_plan_ = JobPlan();
    b_code_ = mcs::kJobOk;
    b_overflow_ = false;
    between_abort_ = false;
    b_flagged_ = b_logged_ = 0;
    b_payload_ = b_header_ = 0;
  }

  // The decode watchdog: a count of consecutive cycles in which the lane is busy, starved and
  // waits for memory, restarted from zero by any other cycle and cleared at the lane's block
  // start and at job start, that times out at or above the limit with the number of the block
  // it counted for and then stops until the next block start. The watchdog registers its
  // inputs, so the model runs one cycle behind the pins and its pulse shows at the pins a cycle
  // later.
  void sample_watchdog() {
    Vtb_front* t = top_;
    const uint32_t limit = limit_seen_;
    for (int lane = 0; lane < kLanes; ++lane) {
      bool timeout = (t->lane_timeout_o >> lane) & 1;
      check_eq(timeout, watchdog_due_[lane], "lane watchdog timeout");
      if (timeout && watchdog_due_[lane]) {
        check_eq((t->lane_timeout_number_o >> (4 * lane)) & 15u, watchdog_number_[lane], "lane timeout number");
      }
      lane_timeouts_ += timeout;
      lane_timeout_count_[lane] += timeout;
      if (timeout) last_timeout_number_[lane] = (t->lane_timeout_number_o >> (4 * lane)) & 15u;
      bool due = false;
      if (lane_clear_seen_ || lane_start_seen_[lane]) {
        watchdog_count_[lane] = 0;
        watchdog_stopped_[lane] = false;
        watchdog_number_[lane] = lane_number_seen_[lane];
      } else if (!watchdog_stopped_[lane]) {
        if (limit != 0 && watchdog_count_[lane] >= limit) {
          due = true;
          watchdog_stopped_[lane] = true;
        } else if (lane_waiting_seen_[lane]) {
          ++watchdog_count_[lane];
        } else {
          watchdog_count_[lane] = 0;
        }
      }
      watchdog_due_[lane] = due;
      lane_waiting_seen_[lane] = ((t->lane_busy_i & t->lane_starved_i & t->lane_mem_wait_i) >> lane) & 1;
      lane_start_seen_[lane] = (t->lane_block_start_i >> lane) & 1;
      lane_number_seen_[lane] = (t->lane_block_number_i >> (4 * lane)) & 15u;
    }
    lane_clear_seen_ = t->job_start_o;
    limit_seen_ = t->cfg_watchdog_o;
  }

 public:
  void clear_model() {
    lite_ops_.clear();
    beats_.clear();
    outstanding_.clear();
    plans_.clear();
    plan_order_.clear();
    scan_queue_.clear();
    commit_queue_.clear();
    scan_hold_ = commit_hold_ = false;
    fetch_open_ = false;
    job_running_ = false;
    join_stage_ = 0;
    second_fetch_due_ = false;
    fetch_second_ = false;
    extension_fetch_due_ = false;
    fetch_extension_ = false;
    last_start_pattern_ = false;
    abort_at_start_ = false;
    host_abort_cycle_ = overflow_cycle_ = window_cycle_ = kNever;
    overflow_level_ = window_error_level_ = false;
    walk_busy_until_ = 0;
    walk_abort_cycle_ = kNever;
    walk_release_until_ = 0;
    abort_exec_cycle_ = kNever;
    between_abort_ = false;
    b_code_ = 0;
    b_overflow_ = false;
    b_flagged_ = b_logged_ = 0;
    b_payload_ = b_header_ = 0;
    join_noise = false;
    cause_with_abort = false;
    finish_spread = 20;
    query_done_seen_ = false;
    finish_done_level_ = false;
    write_error_level_ = false;
    mem_timeout_ = false;
    policy_pulse_ = false;
    completions_pending_ = 0;
    cq_beat_ = 0;
    cq_acks_ = 0;
    cq_written_ = 0;
    cq_head_model_ = 0;
    sq_tail_ = 0;
    sq_base_ = cq_base_ = ql_base_ = 0;
    ql_size_ = 0;
    ql_issue_ = ql_visible_ = ql_head_ = 0;
    rr_size_ = 0;
    watchdog_limit = 0x00100000;
    for (int lane = 0; lane < kLanes; ++lane) {
      watchdog_count_[lane] = 0;
      watchdog_stopped_[lane] = false;
      watchdog_number_[lane] = 0;
      watchdog_due_[lane] = false;
      lane_busy_[lane] = false;
      lane_starved_[lane] = false;
      lane_mem_wait_[lane] = false;
      directed_start_[lane] = false;
      directed_number_[lane] = 0;
      lane_waiting_seen_[lane] = false;
      lane_start_seen_[lane] = false;
      lane_number_seen_[lane] = 0;
    }
    lane_clear_seen_ = false;
    limit_seen_ = 0;
    qlog_space_ = -1;
    stats_plan_ = JobPlan();
    abort_expect_cycle_ = ~0ull;
    late_error_due_ = 0;
    finish_due_ = 0;
  }

  void set_cq_head(uint32_t value) {
    cq_head_model_ = value;
    write(kRegCqHead, value);
  }
  uint32_t cq_written() const { return cq_written_; }

 private:
  Vtb_front* top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int checks_ = 0;
  int failed_ = 0;
  bool in_reset_ = false;

  std::deque<LiteOp> lite_ops_;
  uint64_t last_write_exec_ = 0;
  uint32_t last_read_data_ = 0;

  std::deque<Beat> beats_;
  int beat_wait_ = 0;
  bool fetch_open_ = false;
  unsigned fetch_slot_ = 0;
  uint64_t fetch_done_cycle_ = 0;

  std::map<unsigned, JobPlan> plans_;
  std::deque<unsigned> plan_order_;
  uint32_t sq_tail_ = 0;
  uint64_t sq_base_ = 0, cq_base_ = 0, ql_base_ = 0;
  uint32_t ql_size_ = 0, rr_size_ = 0;
  uint32_t ql_issue_ = 0, ql_visible_ = 0, ql_head_ = 0;
  int64_t qlog_space_ = -1;

  bool job_running_ = false;
  int join_stage_ = 0;  // 0 plain, 1 B phase, 2 A phase
  bool second_fetch_due_ = false;
  bool fetch_second_ = false;
  bool extension_fetch_due_ = false;
  bool fetch_extension_ = false;
  uint32_t descriptors_read_ = 0;
  uint32_t extension_fetches_ = 0;
  uint32_t pattern_starts_ = 0;
  uint32_t pattern_codes_[16] = {};
  uint32_t after_pattern_starts_[2] = {};
  bool last_start_pattern_ = false;
  bool abort_at_start_ = false;
  uint64_t host_abort_cycle_ = kNever, overflow_cycle_ = kNever, window_cycle_ = kNever;
  bool overflow_level_ = false, window_error_level_ = false;
  uint64_t walk_busy_until_ = 0;
  uint64_t walk_abort_cycle_ = kNever, walk_release_until_ = 0;
  uint32_t current_windows_ = 0;
  bool current_overflow_final_ = false;
  uint64_t abort_exec_cycle_ = kNever;
  uint32_t abort_exec_data_ = 0;
  bool between_abort_ = false;
  uint8_t b_code_ = 0;
  bool b_overflow_ = false;
  uint32_t b_flagged_ = 0, b_logged_ = 0;
  uint64_t b_payload_ = 0, b_header_ = 0;
  uint32_t idle_history_ = 0, walk_history_ = 0;
  uint32_t join_codes_[16] = {};
  uint32_t aborted_phases_ = 0, between_aborts_ = 0;
  mcs::Job job_;
  JobPlan current_;
  JobPlan stats_plan_;
  unsigned current_slot_ = 0;
  uint64_t job_start_cycle_ = 0;
  uint32_t jobs_started_ = 0;
  std::deque<Event> scan_queue_, commit_queue_;
  bool scan_hold_ = false, commit_hold_ = false;
  int settle_ = 0;
  bool query_done_seen_ = false;
  uint64_t query_done_cycle_ = 0;
  bool abort_seen_ = false;
  bool host_abort_taken_ = false;
  uint64_t host_abort_pulses_ = 0;
  uint64_t abort_expect_cycle_ = ~0ull;
  bool abort_expect_accept_ = false;
  bool policy_pulse_ = false;
  bool policy_seen_ = false;
  uint8_t first_cause_ = 0;
  bool write_error_level_ = false;
  uint64_t late_error_due_ = 0;
  bool mem_timeout_ = false;
  uint64_t finish_due_ = 0;
  bool finish_done_level_ = false;
  uint32_t result_tail_ = 0;
  uint32_t events_sent_ = 0;
  std::vector<uint8_t> status_written_;
  std::vector<uint8_t> status_expected_;
  std::map<uint32_t, Event> flagged_pending_;
  uint32_t counts_[4] = {0, 0, 0, 0};
  uint32_t job_drops_ = 0;
  uint32_t job_logged_ = 0;
  uint32_t qlog_logged_total_ = 0;
  std::vector<uint32_t> qlog_order_;
  uint32_t qlog_acked_ = 0;
  uint64_t drop_events_ = 0;
  std::vector<uint64_t> drop_cycles_;

  std::deque<Outstanding> outstanding_;
  bool ack_now_ = false;
  uint8_t cq_entry_[64];
  unsigned cq_beat_ = 0;
  unsigned cq_acks_ = 0;
  uint32_t cq_written_ = 0;
  uint32_t cq_head_model_ = 0;
  uint64_t cq_beats_ = 0;
  int completions_pending_ = 0;
  bool pending_entry_ = false;
  bool cq_error_seen_ = false;
  uint64_t completion_ack_cycle_ = 0;
  std::vector<Completion> completions_;

  uint32_t watchdog_count_[kLanes] = {};
  bool watchdog_stopped_[kLanes] = {};
  bool watchdog_due_[kLanes] = {};
  uint32_t watchdog_number_[kLanes] = {};
  bool lane_waiting_seen_[kLanes] = {};
  bool lane_start_seen_[kLanes] = {};
  uint32_t lane_number_seen_[kLanes] = {};
  bool lane_clear_seen_ = false;
  uint32_t limit_seen_ = 0;
  uint64_t lane_timeouts_ = 0;
  uint64_t lane_timeout_count_[kLanes] = {};
  uint32_t last_timeout_number_[kLanes] = {};
  bool directed_start_[kLanes] = {};
  uint32_t directed_number_[kLanes] = {};
  bool lane_busy_[kLanes] = {};
  bool lane_starved_[kLanes] = {};
  bool lane_mem_wait_[kLanes] = {};
};

// tests

void test_register_map(Bench& bench) {
  for (const RegSpec& reg : kRegSpecs) {
    bench.check_eq(bench.read(reg.offset), reg.reset, "reset value of register " + std::to_string(reg.offset));
  }
  bench.check_eq(bench.read(kRegIrqStatus), 0, "IRQ_STATUS reset");
  bench.check_eq(bench.read(kRegRrTail), 0, "RR_TAIL reset");
  bench.check_eq(bench.read(kRegQlDrops), 0, "QL_DROPS reset");
  bench.check_eq(bench.read(kRegAbort), 0, "ABORT reads zero");
  bench.check_eq(bench.read(kRegSqTail), 0, "SQ_TAIL reset");

  // read-write masks and read-only registers; CTRL stays clear so no job starts
  for (const RegSpec& reg : kRegSpecs) {
    if (reg.offset == kRegCtrl) continue;
    bench.write(reg.offset, 0xFFFFFFFF);
    uint32_t want = reg.write_mask ? reg.write_mask : reg.reset;
    bench.check_eq(bench.read(reg.offset), want, "all-ones write to register " + std::to_string(reg.offset));
    uint32_t pattern = static_cast<uint32_t>(bench.random(0xFFFFFFFFu));
    bench.write(reg.offset, pattern);
    want = reg.write_mask ? (pattern & reg.write_mask) : reg.reset;
    bench.check_eq(bench.read(reg.offset), want, "pattern write to register " + std::to_string(reg.offset));
  }
  bench.write(kRegCtrl, 0xFFFFFFFE);
  bench.check_eq(bench.read(kRegCtrl), 0, "CTRL keeps only bit 0");

  // unmapped offsets
  const uint32_t unmapped[] = {0x054, 0x078, 0x07C, 0x100, 0x800, 0xFFC, 0x001, 0x00A};
  for (uint32_t offset : unmapped) {
    bench.write(offset, 0xFFFFFFFF);
    bench.check_eq(bench.read(offset), 0, "unmapped offset reads zero " + std::to_string(offset));
  }
  bench.check_eq(bench.read(kRegId), 0x4553434D, "ID after unmapped writes");

  bench.set_result_tail(0x1234567);
  bench.idle(2);
  bench.check_eq(bench.read(kRegRrTail), 0x1234567, "RR_TAIL follows the write DMA");
  bench.set_result_tail(0);

  // SQ_TAIL more than 64 ahead of SQ_HEAD is dropped
  bench.write(kRegSqTail, 64);
  bench.check_eq(bench.read(kRegSqTail), 64, "SQ_TAIL 64 ahead accepted");
  bench.write(kRegSqTail, 65);
  bench.check_eq(bench.read(kRegSqTail), 64, "SQ_TAIL 65 ahead ignored");
  bench.write(kRegSqTail, 127);
  bench.check_eq(bench.read(kRegSqTail), 64, "SQ_TAIL 127 ahead ignored");
  bench.write(kRegSqTail, 0);
  bench.check_eq(bench.read(kRegSqTail), 0, "SQ_TAIL back to head");
  bench.check_eq(bench.read(kRegStatus), 0, "no job while CTRL.ENABLE is clear");
}

void base_setup(Bench& bench, uint32_t ql_size) {
  bench.configure(0x0000123400000000ull, 0x0000200000001000ull, 40000, 0x0000300000000010ull, ql_size);
  bench.write(kRegCtrl, 1);
}

JobPlan job_with_events(Bench& bench, uint32_t blocks, unsigned flagged_percent) {
  JobPlan plan;
  bench.valid_descriptor(plan.descriptor, blocks);
  plan.descriptor[0x02] &= 3;  // skip policy
  bench.plan_events(plan, blocks, flagged_percent);
  return plan;
}

void test_descriptor_validation(Bench& bench, int count) {
  for (int n = 0; n < count; ++n) {
    JobPlan plan;
    uint32_t blocks = 1 + bench.random(24);
    bench.valid_descriptor(plan.descriptor, blocks);
    uint8_t* d = plan.descriptor;
    // one rule broken, or none
    switch (bench.random(23)) {
      case 0: d[0x03] = static_cast<uint8_t>(2 + bench.random(250)); break;
      case 1: d[0x02] |= static_cast<uint8_t>(0x20 << bench.random(3)); break;
      case 2: store_le(d + 0x20, 0, 4); break;
      case 3: store_le(d + 0x20, 65537 + bench.random(1000), 4); break;
      case 4: store_le(d + 0x24, 1025 + bench.random(100), 2); break;
      case 5:
        store_le(d + 0x24, 1 + bench.random(1024), 2);
        store_le(d + 0x30, 0, 8);
        break;
      case 6: d[0x26] = static_cast<uint8_t>(9 + bench.random(200)); break;
      case 7: d[0x27] = 0; break;
      case 8: d[0x27] = static_cast<uint8_t>(9 + bench.random(200)); break;
      case 9: {
        d[0x26] = 3;
        d[0x27] = 2;
        d[0x50] = 0x01;
        d[0x52] = 0x06;
        d[0x60 + 20 * bench.random(3)] = static_cast<uint8_t>(3 + bench.random(250));
        break;
      }
      case 10: {
        d[0x26] = 2;
        d[0x27] = 1;
        d[0x50] = 0x02;
        d[0x60 + 20] = 2;
        store_le(d + 0x60 + 20 + 4 + 8 * bench.random(2), 256 + bench.random(1000), 8);
        break;
      }
      case 11: {
        d[0x26] = static_cast<uint8_t>(bench.random(8));
        d[0x27] = 8;
        d[0x50 + 2 * bench.random(8) + bench.random(2)] |= 0x80;
        break;
      }
      case 12: d[0x08] |= static_cast<uint8_t>(1 + bench.random(31)); break;
      case 13: store_le(d + 0x10, 0, 8); break;
      case 14: {
        // window reaching past 2^64, or ending exactly there
        uint64_t base = load_le(d + 0x08, 8);
        store_le(d + 0x10, (0ull - base) + (bench.chance(50) ? 0 : 32), 8);
        break;
      }
      case 15: d[0x18] |= static_cast<uint8_t>(1 + bench.random(63)); break;
      case 16: {
        uint64_t base = load_le(d + 0x08, 8);
        store_le(d + 0x18, base - 64 * (1 + bench.random(4)), 8);
        break;
      }
      case 17: {
        uint64_t base = load_le(d + 0x08, 8);
        uint64_t size = load_le(d + 0x10, 8);
        uint32_t count = static_cast<uint32_t>(load_le(d + 0x20, 4));
        store_le(d + 0x18, ((base + size - 64ull * count) & ~63ull) + 64 * (bench.random(3)), 8);
        break;
      }
      case 18: d[0x40] |= static_cast<uint8_t>(1 + bench.random(31)); break;
      case 19: {
        // a broken term that no active product uses
        d[0x26] = 4;
        d[0x27] = 1;
        d[0x50] = 0x01;
        d[0x51] = 0x00;
        d[0x60 + 20 * 3] = 7;
        break;
      }
      case 20: {
        // the join flag without a usable B descriptor address
        d[0x02] |= kFlagJoin;
        store_le(d + 0x48, bench.chance(50) ? 0 : (load_le(d + 0x48, 8) & ~0xFFull) | (1 + bench.random(255)), 8);
        break;
      }
      default: break;
    }
    mcs::Job job = mcs::read_descriptor(d);
    if (job_descriptor_passes(d) && job.block_count <= 64) {
      bench.plan_events(plan, job.block_count, 10);
    }
    bench.submit(plan);
    bench.wait_jobs_done();
  }
}

// the job descriptor's join rules and every B descriptor rule, each broken alone, and B read errors
void test_join_validation(Bench& bench, int rounds) {
  constexpr int kRules = 36;
  for (int round = 0; round < rounds; ++round) {
    for (int rule = 0; rule < kRules; ++rule) {
      JobPlan plan = bench.join_plan(1 + bench.random(12), 1 + bench.random(12), 10);
      uint8_t* d = plan.descriptor;
      uint8_t* b = plan.second->descriptor;
      uint64_t base = load_le(b + 0x08, 8);
      uint64_t size = load_le(b + 0x10, 8);
      uint32_t count = static_cast<uint32_t>(load_le(b + 0x20, 4));
      uint64_t join_size = load_le(b + 0x30, 8);
      switch (rule) {
        case 0: store_le(d + 0x48, 0, 8); break;
        case 1: d[0x48] = static_cast<uint8_t>(1 + bench.random(255)); break;
        case 2: d[0x03] = 0; break;
        case 3: d[0x02] |= static_cast<uint8_t>(0x10 << bench.random(4)); break;
        case 4: plan.bad_beats.insert(bench.random(8)); break;
        case 5: store_le(b + 0x00, 1 + bench.random(0xFFFF), 2); break;
        case 6: b[0x02] |= static_cast<uint8_t>(4 << bench.random(6)); break;
        case 7: b[0x03] = static_cast<uint8_t>(bench.chance(50) ? 0 : 2 + bench.random(250)); break;
        case 8: store_le(b + 0x20, 0, 4); break;
        case 9: store_le(b + 0x20, 65537 + bench.random(1000), 4); break;
        case 10: store_le(b + 0x24, 1 + bench.random(0xFFFF), 2); break;
        case 11: b[0x26] = static_cast<uint8_t>(9 + bench.random(200)); break;
        case 12: b[0x27] = 0; break;
        case 13: b[0x27] = static_cast<uint8_t>(9 + bench.random(200)); break;
        case 14: {
          b[0x26] = 3;
          b[0x27] = 2;
          b[0x50] = 0x01;
          b[0x52] = 0x06;
          b[0x60 + 20 * bench.random(3)] = static_cast<uint8_t>(3 + bench.random(250));
          break;
        }
        case 15: {
          b[0x26] = 2;
          b[0x27] = 1;
          b[0x50] = 0x02;
          b[0x60 + 20] = 2;
          store_le(b + 0x60 + 20 + 4 + 8 * bench.random(2), 256 + bench.random(1000), 8);
          break;
        }
        case 16: {
          b[0x26] = static_cast<uint8_t>(bench.random(8));
          b[0x27] = 8;
          b[0x50 + 2 * bench.random(8) + bench.random(2)] |= 0x80;
          break;
        }
        case 17: b[0x08] |= static_cast<uint8_t>(1 + bench.random(31)); break;
        case 18: store_le(b + 0x10, 0, 8); break;
        case 19: store_le(b + 0x10, (0ull - base) + 32, 8); break;
        case 20: b[0x18] |= static_cast<uint8_t>(1 + bench.random(63)); break;
        case 21: store_le(b + 0x18, base - 64 * (1 + bench.random(4)), 8); break;
        case 22: store_le(b + 0x18, ((base + size - 64ull * count) & ~63ull) + 64 * (1 + bench.random(3)), 8); break;
        case 23: b[0x28] |= static_cast<uint8_t>(1 + bench.random(31)); break;
        case 24: store_le(b + 0x30, 0, 8); break;
        case 25: store_le(b + 0x30, (join_size & ~15ull) + 1 + bench.random(15), 8); break;
        case 26: store_le(b + 0x28, ((0ull - join_size) & ~31ull) + 32 * (1 + bench.random(4)), 8); break;
        case 27: b[0x48 + bench.random(8)] = static_cast<uint8_t>(1 + bench.random(255)); break;
        case 28: plan.second->bad_beats.insert(bench.random(8)); break;
        case 29: {
          // a read error decides over a field that breaks a rule
          plan.second->bad_beats.insert(bench.random(8));
          b[0x03] = 7;
          break;
        }
        case 30: {
          // a broken term that no product of B uses
          b[0x26] = 4;
          b[0x27] = 1;
          b[0x50] = 0x01;
          b[0x51] = 0x00;
          b[0x60 + 20 * 3] = 7;
          break;
        }
        case 31: store_le(b + 0x10, 0ull - base, 8); break;
        case 32: {
          uint64_t area = 32ull * (1 + bench.random(1000));
          store_le(b + 0x28, 0ull - area, 8);
          store_le(b + 0x30, area, 8);
          break;
        }
        case 33: d[0x02] |= 4; break;
        default: break;
      }
      bench.submit(plan);
      bench.wait_jobs_done();
    }
  }
}

// join jobs with every outcome of either phase, each followed now and then by a plain job
void test_join_jobs(Bench& bench, int count, bool backpressure) {
  bench.write_ready_percent = backpressure ? 40 : 100;
  bench.event_percent = backpressure ? 50 : 100;
  bench.rd_ready_percent = backpressure ? 50 : 100;
  bench.rd_beat_percent = backpressure ? 50 : 100;
  for (int n = 0; n < count; ++n) {
    uint32_t blocks = 1 + bench.random(bench.chance(10) ? 400 : 60);
    uint32_t second_blocks = 1 + bench.random(bench.chance(10) ? 400 : 60);
    JobPlan plan = bench.join_plan(blocks, second_blocks, bench.random(30));
    if (bench.chance(20)) plan.descriptor[0x02] |= 4;
    switch (bench.random(9)) {
      case 0: plan.second->policy_abort_after = 1 + bench.random(second_blocks); break;
      case 1: plan.second->write_error_after = 1 + bench.random(second_blocks); break;
      case 2: plan.overflow_after = 1 + bench.random(second_blocks); break;
      case 3: plan.overflow_final = true; break;
      case 4: {
        plan.window_error_after = 1 + bench.random(blocks);
        plan.walk_hold = bench.random(40);
        break;
      }
      case 5: plan.write_error_late = true; break;
      case 6: plan.policy_abort_after = 1 + bench.random(blocks); break;
      case 7: plan.second->write_error_late = true; break;
      default: break;
    }
    bench.submit(plan);
    if (bench.chance(40)) bench.submit(job_with_events(bench, 1 + bench.random(40), bench.random(20)));
    if (bench.chance(50)) bench.wait_jobs_done();
  }
  bench.wait_jobs_done();
  bench.write_ready_percent = 70;
  bench.event_percent = 70;
  bench.rd_ready_percent = 70;
  bench.rd_beat_percent = 60;
}

// host aborts in the B phase, between the phases and in the A phase, also against a window read error
void test_join_aborts(Bench& bench, int count) {
  bench.finish_spread = 60;
  for (int n = 0; n < count; ++n) {
    int when = n % 7;
    JobPlan plan = bench.join_plan(30 + bench.random(60), 30 + bench.random(60), 5);
    if (when == 3 || when == 4) {
      plan.window_error_after = 5 + bench.random(20);
      plan.walk_hold = 10 + bench.random(30);
    }
    bench.event_percent = 40 + bench.random(60);
    uint32_t k = 2 + bench.random(20);
    bench.submit(plan);
    switch (when) {
      case 0: bench.run_until([&] { return bench.join_stage() == 1 && bench.events_sent() >= k; }); break;
      case 1: {
        bench.run_until([&] { return bench.join_stage() == 1 && bench.query_done_seen(); });
        bench.idle(static_cast<int>(bench.random(30)));
        break;
      }
      case 2: bench.run_until([&] { return bench.join_stage() == 2 && bench.events_sent() >= k; }); break;
      case 3: bench.run_until([&] { return bench.join_stage() == 2 && bench.window_error_raised(); }); break;
      case 4: bench.run_until([&] { return bench.join_stage() == 2 && bench.events_sent() >= 3; }); break;
      default: {
        // an overflow or a window read error in the very cycle of the abort
        bench.cause_with_abort = true;
        int stage = when == 5 ? 1 : 2;
        bench.run_until([&] { return bench.join_stage() == stage && bench.events_sent() >= k; });
        break;
      }
    }
    bench.write(kRegAbort, 0x80000000u | bench.current_slot());
    bench.cause_with_abort = false;
    bench.wait_jobs_done();
  }
  bench.finish_spread = 20;
  bench.event_percent = 70;
}

// plain jobs and join jobs with noise on the join inputs that a phase must ignore
void test_join_noise(Bench& bench, int count) {
  bench.join_noise = true;
  for (int n = 0; n < count; ++n) {
    if (bench.chance(50)) {
      bench.submit(job_with_events(bench, 1 + bench.random(50), bench.random(30)));
    } else {
      bench.submit(bench.join_plan(1 + bench.random(40), 1 + bench.random(40), bench.random(30)));
    }
    if (bench.chance(50)) bench.wait_jobs_done();
  }
  bench.wait_jobs_done();
  bench.join_noise = false;
}

// each pattern rule broken alone, read errors on either descriptor, and edge cases that pass
void test_pattern_validation(Bench& bench, int rounds) {
  constexpr int kRules = 16;
  for (int round = 0; round < rounds; ++round) {
    for (int rule = 0; rule < kRules; ++rule) {
      JobPlan plan = bench.pattern_plan(1 + bench.random(12), 10);
      uint8_t* d = plan.descriptor;
      uint8_t* e = plan.extension;
      unsigned count = d[0x27];
      unsigned limit = (1u << count) - 1;
      uint8_t want = mcs::kJobOk;
      bool read = true;
      switch (rule) {
        case 0: {
          // both flags, at an address that suits either
          d[0x02] |= kFlagJoin;
          store_le(d + 0x48, (load_le(d + 0x48, 8) & ~0xFFull) | 0x100, 8);
          want = mcs::kJobDescriptorError;
          read = false;
          break;
        }
        case 1: {
          store_le(d + 0x48, 0, 8);
          want = mcs::kJobDescriptorError;
          read = false;
          break;
        }
        case 2: {
          d[0x48] = static_cast<uint8_t>(d[0x48] | (1 + bench.random(63)));
          want = mcs::kJobDescriptorError;
          read = false;
          break;
        }
        case 3: {
          // no recovery product, also with bits above the count that do not count as recovery
          e[0x10] = count < 8 && bench.chance(50) ? static_cast<uint8_t>(~limit) : 0;
          want = mcs::kJobDescriptorError;
          break;
        }
        case 4: {
          e[0x10] = static_cast<uint8_t>(limit);
          want = mcs::kJobDescriptorError;
          break;
        }
        case 5: {
          if (count == 8) {
            d[0x27] = 7;
            count = 7;
            limit = 0x7F;
          }
          e[0x10] = static_cast<uint8_t>((1 + bench.random(limit - 1)) | (1u << (count + bench.random(8 - count))));
          want = mcs::kJobDescriptorError;
          break;
        }
        case 6: {
          e[0x11 + bench.random(15)] = static_cast<uint8_t>(1 + bench.random(255));
          want = mcs::kJobDescriptorError;
          break;
        }
        case 7: {
          plan.extension_error = true;
          want = mcs::kJobReadError;
          break;
        }
        case 8: {
          // a read error decides over a broken rule
          plan.extension_error = true;
          e[0x10] = 0;
          want = mcs::kJobReadError;
          break;
        }
        case 9: {
          d[0x03] = 0;
          want = mcs::kJobDescriptorError;
          read = false;
          break;
        }
        case 10: {
          plan.bad_beats.insert(bench.random(8));
          want = mcs::kJobReadError;
          read = false;
          break;
        }
        case 11: {
          // one product can never be split
          d[0x27] = 1;
          e[0x10] = static_cast<uint8_t>(bench.random(2));
          want = mcs::kJobDescriptorError;
          break;
        }
        case 12: e[0x10] = static_cast<uint8_t>(limit & ~(1u << bench.random(count))); break;
        case 13: store_le(d + 0x48, (load_le(d + 0x48, 8) & ~0xFFull) | (0x40u * (1 + bench.random(3))), 8); break;
        case 14: {
          store_le(e + 0x00, ~0ull, 8);
          store_le(e + 0x08, ~0ull, 8);
          break;
        }
        default: break;
      }
      uint32_t fetches = bench.extension_fetches();
      bench.submit(plan);
      bench.wait_jobs_done();
      std::string where = " (pattern rule " + std::to_string(rule) + ")";
      bench.check_eq(bench.completions().back().bytes[2], want, "completion code" + where);
      bench.check_eq(bench.extension_fetches() - fetches, read ? 1 : 0, "extension read" + where);
    }
  }
}

// pattern jobs with every outcome, each followed by a plain job or a join job
void test_pattern_jobs(Bench& bench, int count, bool backpressure) {
  bench.write_ready_percent = backpressure ? 40 : 100;
  bench.event_percent = backpressure ? 50 : 100;
  bench.rd_ready_percent = backpressure ? 50 : 100;
  bench.rd_beat_percent = backpressure ? 50 : 100;
  for (int n = 0; n < count; ++n) {
    uint32_t blocks = 1 + bench.random(bench.chance(10) ? 400 : 60);
    JobPlan plan = bench.pattern_plan(blocks, bench.random(30));
    if (bench.chance(20)) plan.descriptor[0x02] |= 4;
    switch (bench.random(6)) {
      case 0: plan.policy_abort_after = 1 + bench.random(blocks); break;
      case 1: plan.write_error_after = 1 + bench.random(blocks); break;
      case 2: plan.write_error_late = true; break;
      default: break;
    }
    bench.submit(plan);
    if (bench.chance(50)) {
      bench.submit(job_with_events(bench, 1 + bench.random(40), bench.random(20)));
    } else {
      bench.submit(bench.join_plan(1 + bench.random(40), 1 + bench.random(40), bench.random(20)));
    }
    if (bench.chance(50)) bench.wait_jobs_done();
  }
  bench.wait_jobs_done();
  bench.write_ready_percent = 70;
  bench.event_percent = 70;
  bench.rd_ready_percent = 70;
  bench.rd_beat_percent = 60;
}

// ABORT written in each cycle from the job descriptor's last beat until the job runs: ignored
// while the extension is read or checked, taken from job_start on
void test_pattern_abort_at_start(Bench& bench) {
  bench.quick_writes = true;
  int ignored = 0, during_read = 0, taken = 0;
  for (int n = 0; n < 40; ++n) {
    JobPlan plan = bench.pattern_plan(1, 0);
    unsigned slot = bench.next_slot();
    uint32_t read_before = bench.descriptors_read();
    bench.read_busy_until = ~0ull;
    bench.submit(plan);
    bench.run_until([&] { return bench.descriptors_read() != read_before; });
    bench.idle(n % 30);
    bool open = bench.extension_open();
    uint64_t pulses = bench.host_abort_pulses();
    uint64_t exec = bench.write(kRegAbort, 0x80000000u | slot);
    bench.run_until([&] { return bench.job_running(); });
    uint64_t start = bench.job_start_cycle();
    bool pulsed = bench.host_abort_pulses() != pulses;
    bench.check_eq(pulsed, exec >= start, "abort taken only from the start of a pattern job");
    bench.read_busy_until = 0;
    bench.wait_jobs_done();
    bench.check_eq(bench.completions().back().bytes[2], pulsed ? mcs::kJobAborted : mcs::kJobOk,
                   "completion code of an abort near the extension read");
    if (exec < start) ++ignored;
    if (exec < start && open) ++during_read;
    if (pulsed) ++taken;
  }
  bench.check(ignored > 0 && during_read > 0 && taken > 0, "aborts fell before, during and after the extension read");
  bench.quick_writes = false;
}

// The first pick after reset goes to the scanner when both sources offer an event in the same
// cycle, and the picks then alternate, which the order of quarantine entries shows.
void test_first_pick(Bench& bench) {
  const unsigned saved_percent = bench.event_percent;
  bench.event_percent = 100;
  for (int n = 0; n < 4; ++n) {
    bench.reset();
    base_setup(bench, 64);
    JobPlan plan;
    bench.valid_descriptor(plan.descriptor, 8);
    plan.descriptor[0x02] &= 3;
    for (uint16_t k = 0; k < 4; ++k) {
      plan.scan_events.push_back(Event{static_cast<uint16_t>(2 * k), 0x10, 0});
      plan.commit_events.push_back(Event{static_cast<uint16_t>(2 * k + 1), 0x28, 4u * k});
    }
    bench.qlog_order().clear();
    bench.submit(plan);
    bench.wait_jobs_done();
    const std::vector<uint32_t>& order = bench.qlog_order();
    bench.check_eq(order.size(), 8, "quarantine entries of the first job");
    for (size_t i = 0; i < order.size(); ++i) {
      bench.check_eq(order[i] % 2, i % 2, "scanner first after reset, then alternating");
    }
  }
  bench.event_percent = saved_percent;
}

// a small quarantine log shared by both tags of join jobs
void test_join_quarantine(Bench& bench) {
  bench.reset();
  base_setup(bench, 10);
  bench.expect_qlog_space(10);
  for (int n = 0; n < 3; ++n) {
    bench.submit(bench.join_plan(15, 15, 40));
    bench.wait_jobs_done();
  }
  bench.idle(30);
  bench.check_eq(bench.read(kRegQlTail), bench.ql_tail_model(), "QL_TAIL after join jobs");
  bench.expect_qlog_space(-1);
}

void test_config_and_read_errors(Bench& bench) {
  uint32_t started = bench.jobs_started();
  // RR_SIZE below the minimum
  bench.write(kRegCtrl, 0);
  bench.write(kRegRrSize, 32768);
  bench.configure(0x0000123400000000ull, 0x0000200000001000ull, 32768, 0x0000300000000010ull, 8);
  bench.write(kRegCtrl, 1);
  for (int n = 0; n < 3; ++n) {
    JobPlan plan;
    bench.valid_descriptor(plan.descriptor, 4);
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  // a join job reads and checks its B descriptor before the ring size check
  for (int n = 0; n < 6; ++n) {
    JobPlan plan = bench.join_plan(4, 4, 0);
    if (n % 3 == 1) plan.second->descriptor[0x03] = 0;
    if (n % 3 == 2) plan.second->bad_beats.insert(bench.random(8));
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  // and a pattern job its extension
  for (int n = 0; n < 6; ++n) {
    JobPlan plan = bench.pattern_plan(4, 0);
    if (n % 3 == 1) plan.extension[0x10] = 0;
    if (n % 3 == 2) plan.extension_error = true;
    bench.submit(plan);
    bench.wait_jobs_done();
    const uint8_t want[] = {mcs::kJobConfigError, mcs::kJobDescriptorError, mcs::kJobReadError};
    bench.check_eq(bench.completions().back().bytes[2], want[n % 3], "ring size check after the extension");
  }
  bench.write(kRegCtrl, 0);
  bench.configure(0x0000123400000000ull, 0x0000200000001000ull, 32769, 0x0000300000000010ull, 8);
  bench.write(kRegCtrl, 1);
  for (int n = 0; n < 6; ++n) {
    JobPlan plan;
    bench.valid_descriptor(plan.descriptor, 4);
    plan.bad_beats.insert(bench.random(8));
    if (bench.chance(30)) plan.bad_beats.insert(bench.random(8));
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  bench.check_eq(bench.jobs_started(), started, "no job_start for config and read errors");
}

// one failing beat of the job descriptor, each in turn, under plain, join and pattern jobs
void test_descriptor_read_error_fields(Bench& bench) {
  const char* kinds[] = {"plain", "join", "pattern"};
  size_t before = bench.completions().size();
  for (unsigned kind = 0; kind < 3; ++kind) {
    for (unsigned beat = 0; beat < 8; ++beat) {
      JobPlan plan;
      if (kind == 1) {
        plan = bench.join_plan(4, 4, 0);
      } else if (kind == 2) {
        plan = bench.pattern_plan(4, 0);
      } else {
        bench.valid_descriptor(plan.descriptor, 4);
      }
      store_le(plan.descriptor + 0x00, 0x8000 | (kind << 8) | (beat + 1), 2);
      plan.bad_beats.insert(beat);
      bench.submit(plan);
      bench.wait_jobs_done();

      ++before;
      bench.check_eq(bench.completions().size(), before, "one completion per job");
      const uint8_t* e = bench.completions().back().bytes;
      std::string where = std::string(" (") + kinds[kind] + ", beat " + std::to_string(beat) + ")";
      bench.check_eq(e[0x02], mcs::kJobReadError, "code" + where);
      bench.check_eq(load_le(e + 0x00, 2), 0, "job id" + where);
      bench.check_eq(e[0x03] >> 1, 0, "join bit" + where);
      bench.check_eq(load_le(e + 0x06, 2), 0, "reserved" + where);
      for (unsigned offset = 0x08; offset < 0x40; offset += 4) {
        char field[24];
        std::snprintf(field, sizeof field, "field at 0x%02X", offset);
        bench.check_eq(load_le(e + offset, 4), 0, field + where);
      }
    }
  }
}

void test_jobs(Bench& bench, int count, bool backpressure) {
  bench.write_ready_percent = backpressure ? 40 : 100;
  bench.event_percent = backpressure ? 50 : 100;
  bench.rd_ready_percent = backpressure ? 50 : 100;
  bench.rd_beat_percent = backpressure ? 50 : 100;
  for (int n = 0; n < count; ++n) {
    uint32_t blocks = 1 + bench.random(bench.chance(20) ? 600 : 70);
    JobPlan plan = job_with_events(bench, blocks, bench.random(40));
    bench.submit(plan);
    if (bench.chance(50)) bench.wait_jobs_done();
  }
  bench.wait_jobs_done();
  bench.write_ready_percent = 70;
  bench.event_percent = 70;
  bench.rd_ready_percent = 70;
  bench.rd_beat_percent = 60;
}

void test_policies(Bench& bench) {
  // abort policy with a flagged block
  for (int n = 0; n < 4; ++n) {
    JobPlan plan = job_with_events(bench, 30, 10);
    plan.descriptor[0x02] |= 4;
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  // policy_abort from the reorder unit
  for (int n = 0; n < 3; ++n) {
    JobPlan plan = job_with_events(bench, 40, 0);
    plan.policy_abort_after = 5 + bench.random(20);
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  // write error in the query phase, and after query_done
  for (int n = 0; n < 3; ++n) {
    JobPlan plan = job_with_events(bench, 40, 5);
    plan.write_error_after = 3 + bench.random(30);
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  for (int n = 0; n < 2; ++n) {
    JobPlan plan = job_with_events(bench, 20, 5);
    plan.write_error_late = true;
    bench.submit(plan);
    bench.wait_jobs_done();
  }
}

void test_host_abort(Bench& bench) {
  // abort written at random points of the job, also with the wrong index and without bit 31
  for (int n = 0; n < 40; ++n) {
    bool late = n >= 16;
    JobPlan plan = job_with_events(bench, late ? 4 : 60 + bench.random(60), late ? 0 : 5);
    bench.event_percent = late ? 100 : 70;
    bench.submit(plan);
    if (late) {
      bench.run_until([&] { return bench.job_running() && bench.events_sent() == 4; });
      bench.idle(static_cast<int>(bench.random(6)));
    } else {
      bench.run_until([&] { return bench.job_running(); });
      bench.idle(static_cast<int>(bench.random(80)));
    }
    unsigned slot = bench.current_slot();
    uint64_t start = bench.job_start_cycle();
    uint32_t value = 0x80000000u | slot;
    int variant = late ? 5 : static_cast<int>(bench.random(6));
    if (variant == 0) value = ((slot + 1 + bench.random(62)) % 64) | 0x80000000u;
    if (variant == 1) value = slot;
    uint64_t before = bench.host_abort_pulses();
    uint64_t exec = bench.write(kRegAbort, value);
    bool pulsed = bench.host_abort_pulses() != before;
    bool done_before = bench.query_done_cycle() > start && bench.query_done_cycle() <= exec;
    bool want = variant > 1 && exec >= start && !done_before;
    bench.check_eq(pulsed, want, "host abort taken exactly in the query phase");
    bench.wait_jobs_done();
    uint8_t code = bench.completions().back().bytes[2];
    bench.check_eq(code, pulsed ? mcs::kJobAborted : mcs::kJobOk, "completion code follows the host abort");
    if (late) {
      // the next job never sees the abort
      JobPlan next = job_with_events(bench, 3, 0);
      bench.submit(next);
      bench.wait_jobs_done();
      bench.check_eq(bench.completions().back().bytes[2], mcs::kJobOk, "abort never reaches the next job");
    }
  }
  // the read DMA is held busy so that query_done falls at a chosen cycle near the abort write
  bench.quick_writes = true;
  int hits = 0;
  for (int n = 0; n < 36; ++n) {
    JobPlan plan = job_with_events(bench, 1, 0);
    bench.submit(plan);
    bench.read_busy_until = ~0ull;
    bench.run_until([&] { return bench.job_running() && bench.events_sent() == 1; });
    bench.idle(12);
    uint64_t start = bench.job_start_cycle();
    bench.read_busy_until = bench.cycle();
    bench.idle(n % 6);
    uint64_t before = bench.host_abort_pulses();
    uint64_t exec = bench.write(kRegAbort, 0x80000000u | bench.current_slot());
    bool pulsed = bench.host_abort_pulses() != before;
    bool done_before = bench.query_done_cycle() > start && bench.query_done_cycle() <= exec;
    bench.check_eq(pulsed, !done_before, "abort near query_done taken only before it");
    bench.read_busy_until = 0;
    bench.wait_jobs_done();
    hits += bench.query_done_cycle() == exec;
    bench.check_eq(bench.completions().back().bytes[2], pulsed ? mcs::kJobAborted : mcs::kJobOk,
                   "completion code of an abort near query_done");
  }
  bench.check(hits > 0, "an abort write fell in the query_done cycle");
  bench.quick_writes = false;
  bench.event_percent = 70;
}

void test_coalescing(Bench& bench) {
  bench.write(kRegIrqEnable, kIrqCompletion);
  bench.write(kRegIrqStatus, 7);
  // by count
  for (uint32_t count : {0u, 1u, 3u, 5u}) {
    bench.write(kRegIrqCoalesce, count);
    bench.write(kRegIrqStatus, 7);
    uint32_t needed = count <= 1 ? 1 : count;
    for (uint32_t n = 1; n <= needed; ++n) {
      JobPlan plan = job_with_events(bench, 2, 0);
      bench.submit(plan);
      bench.wait_jobs_done();
      bench.idle(3);
      uint32_t status = bench.read(kRegIrqStatus);
      bench.check_eq(status & kIrqCompletion, n == needed ? 1 : 0,
                     "COMPLETION after " + std::to_string(n) + " of COUNT " + std::to_string(count));
      bench.check_eq(bench.irq(), n == needed, "irq follows COMPLETION and IRQ_ENABLE");
    }
    bench.write(kRegIrqStatus, kIrqCompletion);
    bench.check(!bench.irq(), "irq low after W1C");
  }
  // by timeout
  for (uint32_t timeout : {10u, 37u, 200u}) {
    bench.write(kRegIrqCoalesce, (timeout << 8) | 50);
    bench.write(kRegIrqStatus, 7);
    JobPlan plan = job_with_events(bench, 2, 0);
    bench.submit(plan);
    bench.run_until([&] { return bench.irq(); }, 5000);
    uint64_t elapsed = bench.cycle() - bench.completion_ack_cycle();
    // counted in the cycle after the second acknowledgement, set TIMEOUT cycles later
    bench.check(elapsed == timeout + 2,
                "COMPLETION after TIMEOUT cycles (" + std::to_string(elapsed) + " for " + std::to_string(timeout) + ")");
    bench.write(kRegIrqStatus, 7);
  }
  bench.write(kRegIrqCoalesce, 0);
  bench.write(kRegIrqEnable, 0);
  bench.write(kRegIrqStatus, 7);
}

void test_quarantine(Bench& bench) {
  // a small log and a static head: the first entries fit, the rest are dropped
  bench.reset();
  base_setup(bench, 6);
  bench.expect_qlog_space(6);
  uint64_t drops_before = bench.drop_events();
  for (int n = 0; n < 3; ++n) {
    JobPlan plan = job_with_events(bench, 20, 40);
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  bench.idle(30);
  bench.check_eq(bench.read(kRegQlTail), bench.ql_tail_model(), "QL_TAIL over acknowledged entries");
  bench.check_eq(bench.read(kRegQlDrops), bench.drop_events() - drops_before, "QL_DROPS counts every drop");

  // freeing the log lets entries through again, across the wrap
  for (int n = 0; n < 4; ++n) {
    bench.set_ql_head(bench.ql_tail_model());
    bench.expect_qlog_space(6);
    JobPlan plan = job_with_events(bench, 30, 50);
    bench.submit(plan);
    bench.wait_jobs_done();
    bench.idle(30);
    bench.check_eq(bench.read(kRegQlTail), bench.ql_tail_model(), "QL_TAIL after the wrap");
  }

  // a disabled log drops everything
  bench.write(kRegCtrl, 0);
  bench.write(kRegQlSize, 0);
  bench.write(kRegCtrl, 1);
  bench.set_ql_size(0);
  bench.expect_qlog_space(0);
  JobPlan disabled = job_with_events(bench, 30, 60);
  bench.submit(disabled);
  bench.wait_jobs_done();
  bench.expect_qlog_space(-1);
}

// a W1C of QLOG_DROP and a clear of QL_DROPS racing a stream of drops
void test_races(Bench& bench) {
  bench.write(kRegCtrl, 0);
  bench.write(kRegQlSize, 0);
  bench.set_ql_size(0);
  bench.write(kRegCtrl, 1);
  bench.write(kRegIrqEnable, kIrqQlogDrop);
  bench.event_percent = 100;
  auto count_from = [&](uint64_t first) {
    uint64_t count = 0;
    for (uint64_t c : bench.drop_cycles()) count += c >= first;
    return count;
  };
  for (int n = 0; n < 40; ++n) {
    JobPlan plan = job_with_events(bench, 120, 60 + bench.random(41));
    bench.submit(plan);
    bench.run_until([&] { return bench.drop_events() > 0 && bench.job_running(); });
    bench.idle(static_cast<int>(bench.random(20)));

    // a drop seen in the cycle of the W1C sets the bit again
    uint64_t exec = bench.write(kRegIrqStatus, kIrqQlogDrop);
    uint32_t status = bench.read(kRegIrqStatus);
    bool drop_in_cycle = count_from(exec) != count_from(exec + 1);
    bool drop_after = count_from(exec + 1) != 0;
    if (drop_in_cycle) bench.check_eq(status & kIrqQlogDrop, kIrqQlogDrop, "set wins over W1C in one cycle");
    if (!drop_in_cycle && !drop_after) bench.check_eq(status & kIrqQlogDrop, 0, "W1C clears QLOG_DROP");

    // a drop seen in the cycle of the clearing write still counts
    uint64_t clear_exec = bench.write(kRegQlDrops, 0);
    uint64_t low = count_from(clear_exec);
    uint32_t value = bench.read(kRegQlDrops);
    uint64_t high = count_from(clear_exec);
    bench.check(value >= low && value <= high, "QL_DROPS counts from its clearing write on");
    bench.wait_jobs_done();
    bench.idle(3);
    bench.write(kRegIrqStatus, kIrqQlogDrop);
    bench.check_eq(bench.read(kRegIrqStatus) & kIrqQlogDrop, 0, "QLOG_DROP clear while idle");
    uint64_t idle_exec = bench.write(kRegQlDrops, 0);
    bench.check_eq(bench.read(kRegQlDrops), count_from(idle_exec), "QL_DROPS cleared while idle");
  }
  bench.event_percent = 70;
  bench.write(kRegIrqEnable, 0);
  bench.write(kRegIrqStatus, 7);
}

void test_busy_writes(Bench& bench) {
  bench.write(kRegCtrl, 0);
  bench.configure(0x0000123400000000ull, 0x0000200000001000ull, 40000, 0x0000300000000010ull, 16);
  bench.write(kRegCtrl, 1);
  JobPlan plan = job_with_events(bench, 300, 0);
  bench.event_percent = 20;
  bench.submit(plan);
  bench.run_until([&] { return bench.job_running(); });
  bench.check_eq(bench.read(kRegStatus) & kStatusBusy, kStatusBusy, "BUSY while a job runs");
  const uint32_t guarded[] = {kRegSqBaseLo, kRegSqBaseHi, kRegCqBaseLo, kRegCqBaseHi, kRegRrBaseLo,
                              kRegRrBaseHi, kRegRrSize,   kRegQlBaseLo, kRegQlBaseHi, kRegQlSize};
  for (uint32_t offset : guarded) {
    uint32_t before = bench.read(offset);
    bench.write(offset, ~before);
    bench.check_eq(bench.read(offset), before, "write ignored while BUSY at " + std::to_string(offset));
  }
  bench.write(kRegWatchdog, 0x1234);
  bench.check_eq(bench.read(kRegWatchdog), 0x1234, "WATCHDOG writable while BUSY");
  bench.write(kRegIrqCoalesce, 0x00000A03);
  bench.check_eq(bench.read(kRegIrqCoalesce), 0x00000A03, "IRQ_COALESCE writable while BUSY");
  bench.write(kRegIrqCoalesce, 0);
  bench.write(kRegWatchdog, 0x00100000);
  bench.event_percent = 70;
  bench.wait_jobs_done();
  bench.idle(2);
  bench.check_eq(bench.read(kRegStatus), 0, "BUSY clear after the completion response");
}

void test_completion_ring(Bench& bench) {
  // fill the completion ring, then free one entry
  bench.auto_consume = false;
  bench.set_cq_head(bench.cq_written() & 127);
  uint32_t start = bench.cq_written();
  for (int n = 0; n < 64; ++n) {
    JobPlan plan = job_with_events(bench, 1, 0);
    bench.submit(plan);
    bench.wait_jobs_done();
  }
  bench.check_eq(bench.cq_written() - start, 64, "64 completions fit the ring");
  uint64_t beats = bench.cq_beats();
  JobPlan plan = job_with_events(bench, 1, 0);
  bench.submit(plan);
  bench.idle(400);
  bench.check_eq(bench.cq_beats(), beats, "no completion write into a full ring");
  bench.check_eq(bench.read(kRegCqTail), (start + 64) & 127, "CQ_TAIL at a full ring");
  bench.check_eq(bench.read(kRegStatus) & kStatusBusy, kStatusBusy, "BUSY while waiting for ring space");
  bench.set_cq_head((start + 1) & 127);
  bench.wait_jobs_done();
  bench.check_eq(bench.cq_written() - start, 65, "completion written after CQ_HEAD moves");
  bench.auto_consume = true;
  bench.set_cq_head(bench.cq_written() & 127);
  bench.check_eq(bench.read(kRegJobsDone), bench.cq_written(), "JOBS_DONE counts completions");
  bench.check_eq(bench.read(kRegSqHead), bench.read(kRegSqTail), "SQ_HEAD caught up with SQ_TAIL");
  bench.check_eq(bench.read(kRegCqTail), bench.cq_written() & 127, "CQ_TAIL follows the written entries");
}

void test_fatal(Bench& bench, bool cq_error) {
  bench.write(kRegIrqEnable, kIrqFatal);
  uint32_t tail = bench.read(kRegCqTail);
  if (cq_error) {
    JobPlan plan = job_with_events(bench, 5, 0);
    plan.cq_error = true;
    bench.submit(plan);
    bench.wait_jobs_done();
  } else {
    bench.idle(5);
    bench.set_mem_timeout(true);
  }
  bench.idle(3);
  uint32_t want = (cq_error ? kStatusCqError : kStatusMemTimeout) | kStatusHalted;
  bench.check_eq(bench.read(kRegStatus), want, "fatal status bits");
  bench.check(bench.irq(), "FATAL raises the interrupt");
  bench.check_eq(bench.read(kRegIrqStatus) & kIrqFatal, kIrqFatal, "IRQ_STATUS.FATAL");
  bench.write(kRegIrqStatus, kIrqFatal);
  bench.check(!bench.irq(), "FATAL clears by W1C");
  bench.check_eq(bench.read(kRegCqTail), tail, "CQ_TAIL not advanced by a failed entry");
  uint32_t started = bench.jobs_started();
  JobPlan next = job_with_events(bench, 2, 0);
  bench.submit(next);
  bench.idle(500);
  bench.check_eq(bench.jobs_started(), started, "no job starts while HALTED");
  bench.check_eq(bench.read(kRegStatus), want, "fatal bits are sticky and no fetch starts");
  bench.check(!bench.irq(), "FATAL does not set again without a new fatal event");
}

// limits written while the lanes count, so a limit below a running count expires at once
void test_watchdog(Bench& bench) {
  bench.write(kRegCtrl, 0);
  for (uint32_t limit : {0u, 1u, 2u, 7u, 40u, 5000u, 3u, 0u, 12u}) {
    bench.write(kRegWatchdog, limit);
    bench.watchdog_limit = limit;
    bench.lanes_active = true;
    bench.idle(3000);
  }
  bench.lanes_active = false;
  bench.idle(5);
  bench.write(kRegWatchdog, 0x00100000);
  bench.watchdog_limit = 0x00100000;
}

// waits broken by progress add up past the limit without a timeout, and unbroken ones time out
void test_watchdog_restart(Bench& bench) {
  constexpr uint32_t kLimit = 60;
  bench.write(kRegCtrl, 0);
  bench.write(kRegWatchdog, kLimit);
  bench.watchdog_limit = kLimit;
  bench.lanes_directed = true;
  for (int lane = 0; lane < kLanes; ++lane) bench.set_lane(lane, false, false, false);
  bench.idle(5);
  uint64_t before[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) before[lane] = bench.lane_timeouts(lane);

  // lane 0: 40 stretches of one cycle short of the limit
  bench.start_lane_block(0, 5);
  bench.start_lane_block(1, 9);
  bench.step();
  bench.set_lane(1, true, true, true);
  for (int stretch = 0; stretch < 40; ++stretch) {
    bench.set_lane(0, true, true, true);
    bench.idle(kLimit - 1);
    switch (stretch % 4) {
      case 0: bench.set_lane(0, true, false, true); break;
      case 1: bench.set_lane(0, true, true, false); break;
      case 2: bench.set_lane(0, true, false, false); break;
      default: bench.set_lane(0, false, true, true); break;
    }
    bench.idle(1 + bench.random(3));
  }
  bench.set_lane(0, true, true, false);
  bench.idle(3 * kLimit);
  bench.check_eq(bench.lane_timeouts(0) - before[0], 0, "summed waits past the limit do not time out");
  bench.check_eq(bench.lane_timeouts(1) - before[1], 1, "an unbroken wait times out once and stops");
  bench.check_eq(bench.last_timeout_number(1), 9, "unbroken wait timeout number");

  // lane 0: one stretch exactly at the limit
  bench.set_lane(0, true, true, true);
  bench.idle(kLimit);
  bench.set_lane(0, true, false, true);
  bench.idle(10);
  bench.check_eq(bench.lane_timeouts(0) - before[0], 1, "a single wait at the limit times out");
  bench.check_eq(bench.last_timeout_number(0), 5, "single wait timeout number");

  // a new block counts afresh from its start
  bench.start_lane_block(0, 6);
  bench.set_lane(0, true, true, true);
  bench.idle(kLimit + 10);
  bench.check_eq(bench.lane_timeouts(0) - before[0], 2, "the next block times out on its own wait");
  bench.check_eq(bench.last_timeout_number(0), 6, "next block timeout number");

  for (int lane = 0; lane < kLanes; ++lane) bench.set_lane(lane, false, false, false);
  bench.idle(5);
  bench.lanes_directed = false;
  bench.write(kRegWatchdog, 0x00100000);
  bench.watchdog_limit = 0x00100000;
}

// ring bases just below a 2^32 boundary, so slot addresses carry into the high half
void test_address_carries(Bench& bench) {
  bench.reset();
  bench.configure(0x00001234FFFFF800ull, 0x00002000FFFFFC00ull, 40000, 0x00003000FFFFFF80ull, 64);
  bench.write(kRegCtrl, 1);
  for (int n = 0; n < 70; ++n) {
    JobPlan plan = job_with_events(bench, 4 + bench.random(12), 30);
    bench.submit(plan);
    if (bench.chance(30)) bench.wait_jobs_done();
  }
  bench.wait_jobs_done();
  bench.idle(30);
  bench.check_eq(bench.read(kRegQlTail), bench.ql_tail_model(), "QL_TAIL across the boundary");
  bench.check_eq(bench.read(kRegSqBaseLo), 0xFFFFF800u, "SQ_BASE_LO near the boundary");
}

void test_reset_mid_job(Bench& bench) {
  base_setup(bench, 16);
  JobPlan plan = job_with_events(bench, 200, 20);
  bench.submit(plan);
  bench.run_until([&] { return bench.job_running() && bench.events_sent() > 50; });
  bench.reset(3);
  // the first access after reset is accepted normally
  bench.check_eq(bench.read(kRegStatus), 0, "STATUS after reset in mid-job");
  bench.check_eq(bench.read(kRegSqHead), 0, "SQ_HEAD after reset");
  bench.check_eq(bench.read(kRegQlTail), 0, "QL_TAIL after reset");
  bench.check_eq(bench.read(kRegJobsDone), 0, "JOBS_DONE after reset");
  base_setup(bench, 16);
  JobPlan again = job_with_events(bench, 20, 20);
  bench.submit(again);
  bench.wait_jobs_done();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + 6, nullptr, 10);
  int jobs = 60;
  const char* jobs_arg = context->commandArgsPlusMatch("jobs=");
  if (jobs_arg && *jobs_arg) jobs = std::atoi(jobs_arg + 6);

  Bench bench(context.get(), seed);
  auto run = [&](const char* name, const std::function<void()>& body) {
    uint64_t cycle = bench.cycle();
    int checks = bench.checks();
    int failed = bench.failed();
    body();
    std::printf("%-22s %8llu cycles %8d checks %4d failed\n", name,
                static_cast<unsigned long long>(bench.cycle() - cycle), bench.checks() - checks,
                bench.failed() - failed);
  };

  bench.reset();
  run("register map", [&] { test_register_map(bench); });
  bench.reset();
  base_setup(bench, 64);
  run("descriptor validation", [&] { test_descriptor_validation(bench, jobs * 2); });
  run("config and read errors", [&] { test_config_and_read_errors(bench); });
  run("descriptor read errors", [&] { test_descriptor_read_error_fields(bench); });
  base_setup(bench, 1 << 20);
  run("jobs", [&] { test_jobs(bench, jobs, false); });
  run("jobs with backpressure", [&] { test_jobs(bench, jobs, true); });
  run("policies", [&] { test_policies(bench); });
  run("host abort", [&] { test_host_abort(bench); });
  run("coalescing", [&] { test_coalescing(bench); });
  run("quarantine log", [&] { test_quarantine(bench); });
  run("same-cycle races", [&] { test_races(bench); });
  run("writes while busy", [&] { test_busy_writes(bench); });
  run("completion ring", [&] { test_completion_ring(bench); });
  base_setup(bench, 1 << 20);
  run("join validation", [&] { test_join_validation(bench, std::max(1, jobs / 20)); });
  run("join jobs", [&] { test_join_jobs(bench, jobs, false); });
  run("join backpressure", [&] { test_join_jobs(bench, jobs, true); });
  run("join aborts", [&] { test_join_aborts(bench, jobs / 2); });
  run("join noise", [&] { test_join_noise(bench, jobs / 2); });
  run("join quarantine", [&] { test_join_quarantine(bench); });
  base_setup(bench, 1 << 20);
  run("pattern validation", [&] { test_pattern_validation(bench, std::max(1, jobs / 20)); });
  run("pattern jobs", [&] { test_pattern_jobs(bench, jobs, false); });
  run("pattern backpressure", [&] { test_pattern_jobs(bench, jobs, true); });
  run("pattern abort at start", [&] { test_pattern_abort_at_start(bench); });
  run("watchdog", [&] { test_watchdog(bench); });
  run("watchdog restart", [&] { test_watchdog_restart(bench); });
  run("address carries", [&] { test_address_carries(bench); });
  run("reset in mid-job", [&] { test_reset_mid_job(bench); });
  run("completion error", [&] { test_fatal(bench, true); });
  bench.reset();
  base_setup(bench, 16);
  run("memory timeout", [&] { test_fatal(bench, false); });
  bench.reset();
  run("reset after halt", [&] { test_reset_mid_job(bench); });
  run("first pick", [&] { test_first_pick(bench); });

  std::printf("jobs started %u, completions %zu, quarantine entries %u, drops %llu, host aborts %llu, "
              "lane timeouts %llu\n",
              bench.jobs_started(), bench.completions().size(), bench.qlog_logged_total(),
              static_cast<unsigned long long>(bench.drop_events()),
              static_cast<unsigned long long>(bench.host_abort_pulses()),
              static_cast<unsigned long long>(bench.lane_timeouts()));
#if VM_COVERAGE
  const char* coverage_arg = context->commandArgsPlusMatch("coverage=");
  context->coveragep()->write(coverage_arg && *coverage_arg ? coverage_arg + 10 : "coverage.dat");
#endif
  std::printf("%s\n", bench.join_summary().c_str());
  std::printf("%s\n", bench.pattern_summary().c_str());
  std::printf("front: %d checks, %d failed\n", bench.checks(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
