#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <type_traits>
#include <vector>

#include "Vtb_wr_dma.h"
#include "axi_model.h"
#include "verilated.h"

namespace {

constexpr int kSources = 6;
constexpr int kClients = 5;
constexpr int kResult = 0;
constexpr int kStatus = 1;
constexpr int kQlog = 2;
constexpr int kAggregate = 3;
constexpr int kCompletion = 4;
constexpr int kWindow = 5;
constexpr uint64_t kBeatBytes = 32;
constexpr int kMaxOutstanding = 256;
constexpr uint64_t kProgressLimit = 5000;
constexpr uint32_t kPhaseBit = 1u << 24;
constexpr uint32_t kIndexMask = kPhaseBit - 1;

using axi_model::get;
using axi_model::mix;
using axi_model::put;

struct Region {
  uint64_t start;
  uint64_t end;
};

struct Layout {
  uint64_t result_base = 0x0000'0020'0000'0000ull;
  uint32_t result_size = 40;
  uint64_t qlog_base = 0x0000'0021'0000'0000ull;
  uint32_t qlog_size = 100;
  uint64_t cq_base = 0x0000'0022'0000'0000ull;
  uint64_t status_addr = 0x0000'0023'0000'0011ull;
  uint32_t block_count = 1000;
  uint64_t aggregate_addr = 0x0000'0024'0000'0040ull;
  uint32_t bucket_count = 10;
  uint64_t join_base = 0x0000'0025'0000'0020ull;
  uint64_t join_size = 0x400;
};

struct Settings {
  axi_model::WriteSettings bus;
  int b_error_permille = 0;
  int offer_percent = 50;
  int outside_percent = 10;
  int head_percent = 20;
  int record_percent = 85;
  bool commits_between = true;
};

struct ClientCommand {
  uint64_t addr;
  uint64_t tag;
  uint32_t strb;
  bool inside;
};

using Write = axi_model::WriteSlave::Write;

struct Commit {
  uint32_t tail;
  uint64_t writes_before;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_wr_dma(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  uint64_t checks() const { return checks_; }
  uint64_t failed() const { return failed_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  Vtb_wr_dma* top() { return top_; }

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

  void configure(const Settings& settings) {
    settings_ = settings;
    slave_.configure(settings.bus);
  }

  void set_layout(const Layout& layout) {
    layout_ = layout;
    top_->result_base_i = layout.result_base;
    top_->result_size_i = layout.result_size;
    top_->qlog_base_i = layout.qlog_base;
    top_->qlog_size_i = layout.qlog_size;
    top_->cq_base_i = layout.cq_base;
    top_->status_addr_i = layout.status_addr;
    top_->block_count_i = layout.block_count;
    top_->aggregate_addr_i = layout.aggregate_addr;
    top_->bucket_count_i = layout.bucket_count;
    top_->join_base_i = layout.join_base;
    top_->join_size_i = layout.join_size;
  }

  // in the b phase of a join the result port belongs to the window writer
  void set_phase_b(bool phase_b) {
    phase_b_ = phase_b;
    top_->join_phase_b_i = phase_b;
  }

  Region region(int source) const {
    switch (source) {
      case kResult:
        return {layout_.result_base, layout_.result_base + 32ull * layout_.result_size};
      case kStatus:
        return {layout_.status_addr, layout_.status_addr + layout_.block_count};
      case kQlog:
        return {layout_.qlog_base, layout_.qlog_base + 16ull * layout_.qlog_size};
      case kAggregate:
        return {layout_.aggregate_addr, layout_.aggregate_addr + 64 + 32ull * layout_.bucket_count};
      case kWindow:
        return {layout_.join_base, layout_.join_base + layout_.join_size};
      default:
        return {layout_.cq_base, layout_.cq_base + 64 * 64};
    }
  }

  static bool strobed_inside(uint64_t line, uint32_t strb, const Region& region) {
    for (int i = 0; i < 32; ++i) {
      if ((strb >> i) & 1) {
        const uint64_t byte = line + i;
        if (byte < region.start || byte >= region.end) {
          return false;
        }
      }
    }
    return true;
  }

  void reset(int cycles) {
    top_->rst_ni = 0;
    quiet_inputs();
    for (int i = 0; i < cycles; ++i) {
      half_cycle_low();
      if (i > 0) {
        check(!top_->aw_valid_o && !top_->w_valid_o && !top_->b_ready_o,
              "bus handshake active in reset");
      }
      half_cycle_high();
    }
    top_->rst_ni = 1;
    slave_.clear();
    for (auto& queue : client_pending_) {
      queue.clear();
    }
    for (auto& queue : ack_expected_) {
      queue.clear();
    }
    records_pending_.clear();
    expected_result_.clear();
    for (auto& queue : expected_client_) {
      queue.clear();
    }
    res_held_ = false;
    client_held_.fill(false);
    spec_tail_ = commit_tail_ = head_ = visible_ = 0;
    spec_count_ = 0;
    commits_.clear();
    result_writes_accepted_ = result_b_done_ = 0;
    write_error_ = false;
    top_->result_head_i = 0;
    last_progress_ = cycle_;
  }

  // the join area's end takes two cycles, and no window is written that early in a phase
  void job_start() {
    top_->job_start_i = 1;
    step();
    top_->job_start_i = 0;
    top_->abort_i = 0;
    aborted_ = false;
    written_ = dropped_ = 0;
    write_error_ = false;
    const bool held = hold_clients_;
    hold_clients_ = true;
    step();
    hold_clients_ = held;
  }

  void abort() {
    aborted_ = true;
    top_->abort_i = 1;
  }

  void add_client_writes(int client, int count) {
    const Region area = region(client);
    for (int i = 0; i < count; ++i) {
      const bool outside = static_cast<int>(rng_() % 100) < settings_.outside_percent;
      uint64_t line;
      uint32_t strb;
      if (!outside) {
        // strobes over a random run of bytes inside the structure, for the join area often at
        // either end, which may lie beyond the lower half of the address
        uint64_t first = area.start + rng_() % (area.end - area.start);
        if (client == kWindow && rng_() % 2 == 0) {
          const uint64_t reach = std::min<uint64_t>(64, area.end - area.start);
          first = (rng_() & 1) ? area.end - 1 - rng_() % reach : area.start + rng_() % reach;
        }
        const uint64_t last = std::min(area.end - 1, first + rng_() % 40);
        line = first & ~uint64_t(31);
        const uint64_t stop = std::min(last, line + 31);
        strb = 0;
        for (uint64_t byte = first; byte <= stop; ++byte) {
          strb |= 1u << (byte - line);
        }
      } else {
        // one strobed byte just below or at the end of the structure
        const uint64_t byte = (rng_() & 1) ? area.start - 1 - rng_() % 8 : area.end + rng_() % 8;
        line = byte & ~uint64_t(31);
        strb = (1u << (byte - line)) | static_cast<uint32_t>(rng_());
      }
      const uint64_t tag = (static_cast<uint64_t>(client) << 56) | ++tag_counter_;
      client_pending_[client - 1].push_back({line, tag, strb, strobed_inside(line, strb, area)});
    }
  }

  // a record stream with commits and rewinds in between
  void add_records(int count) {
    for (int i = 0; i < count; ++i) {
      records_pending_.push_back(Step{Step::kRecord, (uint64_t(kResult) << 56) | ++tag_counter_});
      const int roll = settings_.commits_between ? static_cast<int>(rng_() % 100) : 100;
      if (roll < 15) {
        records_pending_.push_back(Step{Step::kCommit, 0});
      } else if (roll < 20) {
        records_pending_.push_back(Step{Step::kRewind, 0});
      }
    }
    records_pending_.push_back(Step{Step::kCommit, 0});
  }

  bool work_left() const {
    if (!records_pending_.empty() || !slave_.idle()) {
      return true;
    }
    for (int c = 0; c < kClients; ++c) {
      if (!client_pending_[c].empty()) {
        return true;
      }
    }
    for (int s = 0; s < kSources; ++s) {
      if (!ack_expected_[s].empty()) {
        return true;
      }
    }
    return false;
  }

  bool run_to_idle(uint64_t limit) {
    const uint64_t start = cycle_;
    while (cycle_ - start < limit) {
      step();
      if (!work_left() && top_->idle_o) {
        check(top_->result_tail_o == commit_tail_, "visible tail caught up at idle",
              top_->result_tail_o);
        check(top_->records_written_o == written_, "records written", top_->records_written_o);
        check(top_->records_dropped_o == dropped_, "records dropped", top_->records_dropped_o);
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

  void hold_head(bool hold) { hold_head_ = hold; }

  void add_plain_records(int count) {
    for (int i = 0; i < count; ++i) {
      records_pending_.push_back(Step{Step::kRecord, (uint64_t(kResult) << 56) | ++tag_counter_});
    }
  }

  void add_commit() { records_pending_.push_back(Step{Step::kCommit, 0}); }
  void add_rewind() { records_pending_.push_back(Step{Step::kRewind, 0}); }
  uint64_t records_accepted() const { return records_accepted_; }
  uint64_t last_accept_cycle() const { return last_accept_cycle_; }

  void step() {
    drive_inputs();
    half_cycle_low();
    sample();
    half_cycle_high();
  }

 private:
  struct Step {
    enum Kind { kRecord, kCommit, kRewind } kind;
    uint64_t tag;
  };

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
    top_->aw_ready_i = 0;
    top_->w_ready_i = 0;
    top_->b_valid_i = 0;
    top_->res_valid_i = 0;
    top_->res_commit_i = 0;
    top_->res_rewind_i = 0;
    top_->wr_valid_i = 0;
    top_->job_start_i = 0;
    top_->abort_i = 0;
  }

  int percent() { return static_cast<int>(rng_() % 100); }

  static uint32_t advance(uint32_t pointer, uint32_t size) {
    const uint32_t index = (pointer & kIndexMask) + 1;
    return index >= size ? ((pointer & kPhaseBit) ^ kPhaseBit) : ((pointer & kPhaseBit) | index);
  }

  uint32_t occupancy(uint32_t tail) const {
    const uint32_t t = tail & kIndexMask;
    const uint32_t h = head_ & kIndexMask;
    return ((tail ^ head_) & kPhaseBit) ? layout_.result_size - h + t : t - h;
  }

  void drive_inputs() {
    top_->aw_ready_i = slave_.aw_ready(rng_);
    top_->w_ready_i = slave_.w_ready(rng_);

    // software consumes visible records
    if (!hold_head_ && head_ != visible_ && percent() < settings_.head_percent) {
      head_ = advance(head_, layout_.result_size);
    }
    top_->result_head_i = head_;

    // write responses in order
    top_->b_valid_i = slave_.b_valid(cycle_);
    if (top_->b_valid_i) {
      top_->b_id_i = 0;
      top_->b_resp_i = slave_.b_resp();
    }

    // result port, commit and rewind pulses
    top_->res_valid_i = 0;
    top_->res_commit_i = 0;
    top_->res_rewind_i = 0;
    if (!records_pending_.empty()) {
      const Step next = records_pending_.front();
      if (next.kind == Step::kRecord) {
        if (res_held_ || percent() < settings_.record_percent) {
          top_->res_valid_i = 1;
          res_held_ = true;
          for (int w = 0; w < 8; ++w) {
            top_->res_data_i[w] = static_cast<uint32_t>(mix(next.tag + w));
          }
          top_->res_data_i[0] = static_cast<uint32_t>(next.tag);
          top_->res_data_i[1] = static_cast<uint32_t>(next.tag >> 32);
        }
      } else if (percent() < 50) {
        if (phase_b_) {
          top_->res_commit_i = next.kind == Step::kCommit;
          top_->res_rewind_i = next.kind == Step::kRewind;
        } else if (next.kind == Step::kCommit) {
          top_->res_commit_i = 1;
          commit_tail_ = spec_tail_;
          written_ += spec_count_;
          spec_count_ = 0;
          commits_.push_back({commit_tail_, result_writes_accepted_});
        } else {
          top_->res_rewind_i = 1;
          spec_tail_ = commit_tail_;
          spec_count_ = 0;
        }
        records_pending_.pop_front();
      }
    }

    // client commands
    for (int c = 0; c < kClients; ++c) {
      const bool offer = !hold_clients_ && !client_pending_[c].empty() &&
                         (client_held_[c] || percent() < settings_.offer_percent);
      client_held_[c] = offer;
      put(top_->wr_valid_i, c, 1, offer);
      if (offer) {
        const ClientCommand& command = client_pending_[c].front();
        put(top_->wr_addr_i, 64 * c, 64, command.addr);
        put(top_->wr_strb_i, 32 * c, 32, command.strb);
        for (int w = 0; w < 8; ++w) {
          top_->wr_data_i[8 * c + w] = static_cast<uint32_t>(mix(command.tag + w));
        }
        top_->wr_data_i[8 * c] = static_cast<uint32_t>(command.tag);
        top_->wr_data_i[8 * c + 1] = static_cast<uint32_t>(command.tag >> 32);
      }
    }
  }

  int b_response(uint64_t tag) const {
    return axi_model::error_response(tag, 0x62726573ull, settings_.b_error_permille);
  }

  void sample() {
    // write address and data
    if (top_->aw_valid_o && top_->aw_ready_i) {
      check(top_->aw_id_o == 0 && top_->aw_len_o == 0, "awid or awlen nonzero", top_->aw_addr_o);
      check(top_->aw_size_o == 5 && top_->aw_burst_o == 1, "awsize or awburst", top_->aw_addr_o);
      check(top_->aw_cache_prot_o == 0, "awcache or awprot nonzero", top_->aw_addr_o);
      check(top_->aw_addr_o % kBeatBytes == 0, "unaligned write", top_->aw_addr_o);
      slave_.address(top_->aw_addr_o);
      last_progress_ = cycle_;
    }
    if (top_->w_valid_o && top_->w_ready_i) {
      check(top_->w_last_o, "wlast low on a single beat");
      const uint64_t tag = get(top_->w_data_o, 0, 64);
      bool data_ok = true;
      for (int w = 2; w < 8; ++w) {
        data_ok = data_ok && top_->w_data_o[w] == static_cast<uint32_t>(mix(tag + w));
      }
      check(data_ok, "write data", tag);
      slave_.data(tag, top_->w_strb_o);
      last_progress_ = cycle_;
    }
    Write write;
    while (slave_.next(write)) {
      perform(write);
    }
    check(slave_.outstanding() <= kMaxOutstanding, "more than 256 writes outstanding",
          slave_.outstanding());

    if (slave_.b_driving() && top_->b_ready_o) {
      if ((slave_.b_taken() >> 56) == kResult) {
        ++result_b_done_;
      }
      last_progress_ = cycle_;
    }

    // result records, which the ring ignores in the b phase
    if (top_->res_valid_i && top_->res_ready_o && phase_b_) {
      records_pending_.pop_front();
      res_held_ = false;
      last_progress_ = cycle_;
    } else if (top_->res_valid_i && top_->res_ready_o) {
      const uint64_t tag = records_pending_.front().tag;
      records_pending_.pop_front();
      res_held_ = false;
      ++records_accepted_;
      last_accept_cycle_ = cycle_;
      last_progress_ = cycle_;
      if (occupancy(spec_tail_) >= layout_.result_size) {
        check(aborted_, "record taken into a full ring", spec_tail_);
        ++dropped_;
      } else {
        expected_result_.push_back({layout_.result_base + 32ull * (spec_tail_ & kIndexMask), tag});
        ack_expected_[kResult].push_back(b_response(tag) != 0);
        spec_tail_ = advance(spec_tail_, layout_.result_size);
        ++spec_count_;
        ++result_writes_accepted_;
      }
    }
    if (top_->res_valid_i && !top_->res_ready_o && aborted_) {
      check(occupancy(spec_tail_) < layout_.result_size || rewound_last_, "full ring stalls abort");
    }
    rewound_last_ = top_->res_rewind_i;

    // client commands
    for (int c = 0; c < kClients; ++c) {
      if (get(top_->wr_valid_i, c, 1) && get(top_->wr_ready_o, c, 1)) {
        const ClientCommand command = client_pending_[c].front();
        client_pending_[c].pop_front();
        client_held_[c] = false;
        ack_expected_[c + 1].push_back(!command.inside || b_response(command.tag) != 0);
        if (command.inside) {
          expected_client_[c].push_back({command.addr, command.tag, command.strb});
        }
        last_progress_ = cycle_;
      }
    }

    // acknowledgements and the write error flag
    for (int s = 0; s < kSources; ++s) {
      if (!get(top_->ack_valid_o, s, 1)) {
        check(!get(top_->ack_error_o, s, 1), "ack error without ack", s);
        continue;
      }
      last_progress_ = cycle_;
      if (ack_expected_[s].empty()) {
        check(false, "ack with nothing outstanding", s);
        continue;
      }
      const bool want = ack_expected_[s].front();
      ack_expected_[s].pop_front();
      const bool error = get(top_->ack_error_o, s, 1);
      check(error == want, "ack error flag", s);
      if (error && s != kCompletion) {
        write_error_ = true;
      }
    }
    check(top_->write_error_o == write_error_, "write error flag");

    // visible tail only moves to a commit whose records all have responses
    const uint32_t tail = top_->result_tail_o;
    if (tail != visible_) {
      bool justified = false;
      while (!commits_.empty()) {
        const Commit commit = commits_.front();
        if (commit.writes_before > result_b_done_) {
          break;
        }
        commits_.pop_front();
        if (commit.tail == tail) {
          justified = true;
          break;
        }
      }
      check(justified, "visible tail moved past its responses", tail);
      visible_ = tail;
    }
  }

  void perform(const Write& write) {
    const int source = static_cast<int>(write.tag >> 56);
    check(source < kSources, "write with unknown tag", write.tag);
    if (source >= kSources) {
      return;
    }
    check(strobed_inside(write.addr, write.strb, region(source)), "write outside its structure",
          write.addr);
    if (source == kResult) {
      check(!expected_result_.empty(), "result write not expected", write.tag);
      if (!expected_result_.empty()) {
        const Write want = expected_result_.front();
        expected_result_.pop_front();
        check(write.tag == want.tag && write.addr == want.addr, "result write order or address",
              write.addr);
        check(write.strb == 0xffffffffu, "result write strobes", write.strb);
        check(occupancy_at_write(write.addr), "result write over unconsumed records", write.addr);
      }
    } else {
      auto& queue = expected_client_[source - 1];
      check(!queue.empty(), "client write not expected", write.tag);
      if (!queue.empty()) {
        const Write want = queue.front();
        queue.pop_front();
        check(write.tag == want.tag && write.addr == want.addr && write.strb == want.strb,
              "client write order, address or strobes", write.addr);
      }
    }
    slave_.respond(write.tag, b_response(write.tag), cycle_, rng_);
  }

  // the slot written must lie outside the records software has not consumed
  bool occupancy_at_write(uint64_t addr) const {
    const uint32_t index = static_cast<uint32_t>((addr - layout_.result_base) / 32);
    const uint32_t h = head_ & kIndexMask;
    const uint32_t v = visible_ & kIndexMask;
    if (head_ == visible_) {
      return true;
    }
    if (((head_ ^ visible_) & kPhaseBit) == 0) {
      return index < h || index >= v;
    }
    return index < h && index >= v;
  }

  Vtb_wr_dma* top_;
  std::mt19937_64 rng_;
  Settings settings_;
  Layout layout_;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t failed_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t tag_counter_ = 0;
  axi_model::WriteSlave slave_;
  std::array<std::deque<ClientCommand>, kClients> client_pending_;
  std::array<bool, kClients> client_held_{};
  std::array<std::deque<Write>, kClients> expected_client_;
  std::deque<Write> expected_result_;
  std::array<std::deque<bool>, kSources> ack_expected_;
  std::deque<Step> records_pending_;
  bool res_held_ = false;
  bool rewound_last_ = false;
  uint32_t spec_tail_ = 0;
  uint32_t commit_tail_ = 0;
  uint32_t head_ = 0;
  uint32_t visible_ = 0;
  uint32_t spec_count_ = 0;
  uint32_t written_ = 0;
  uint32_t dropped_ = 0;
  std::deque<Commit> commits_;
  uint64_t result_writes_accepted_ = 0;
  uint64_t result_b_done_ = 0;
  uint64_t records_accepted_ = 0;
  uint64_t last_accept_cycle_ = 0;
  bool write_error_ = false;
  bool aborted_ = false;
  bool phase_b_ = false;
  bool hold_clients_ = false;
  bool hold_head_ = false;
};

// join areas across the lower half of the address and beyond its reach
void random_join_area(Bench& bench, Layout& layout) {
  auto& rng = bench.rng();
  const int kind = static_cast<int>(rng() % 4);
  layout.join_base = 0x0000'0025'0000'0000ull | (rng() & 0xffff'ffe0ull);
  layout.join_size = 16 * (1 + rng() % 256);
  if (kind == 1) {
    layout.join_base = 0x0000'0025'ffff'ff00ull | (rng() & 0xe0ull);
  } else if (kind == 2) {
    layout.join_size = (1ull << 32) + 16 * (rng() % 4096);
  } else if (kind == 3) {
    layout.join_base = 0xffff'ff00'0000'0000ull | (rng() & 0x00ff'ffff'ffe0ull);
    layout.join_size = 16 * (1 + rng() % (1ull << 30));
  }
}

void test_random(Bench& bench, int jobs) {
  Settings settings;
  settings.b_error_permille = 5;
  bench.configure(settings);
  for (int job = 0; job < jobs; ++job) {
    // ring pointers persist across jobs, so the ring keeps its size
    Layout layout;
    layout.result_size = 97;
    layout.block_count = 1 + static_cast<uint32_t>(bench.rng()() % 5000);
    layout.qlog_size = 1 + static_cast<uint32_t>(bench.rng()() % 200);
    layout.bucket_count = static_cast<uint32_t>(bench.rng()() % 1025);
    random_join_area(bench, layout);
    bench.set_layout(layout);
    bench.job_start();
    bench.add_records(2000);
    for (int c = 1; c <= kClients; ++c) {
      bench.add_client_writes(c, 300);
    }
    bench.run_to_idle(1'000'000);
  }
  std::printf("random: %d jobs done at cycle %llu\n", jobs,
              static_cast<unsigned long long>(bench.cycle()));
}

// one record per cycle with a free bus and no other writer
void test_result_rate(Bench& bench) {
  Settings settings;
  settings.bus.aw_ready_percent = 100;
  settings.bus.w_ready_percent = 100;
  settings.head_percent = 100;
  settings.bus.b_max_latency = 100;
  settings.record_percent = 100;
  settings.commits_between = false;
  bench.configure(settings);
  Layout layout;
  layout.result_size = 40000;
  bench.set_layout(layout);
  bench.reset(3);
  bench.job_start();
  bench.add_records(4000);
  const uint64_t start = bench.cycle();
  const uint64_t accepted = bench.records_accepted();
  bench.run_to_idle(200'000);
  const uint64_t records = bench.records_accepted() - accepted;
  const double cycles = static_cast<double>(bench.last_accept_cycle() - start + 1);
  const double rate = static_cast<double>(records) / cycles;
  std::printf("result rate: %llu records in %.0f cycles, %.3f per cycle\n",
              static_cast<unsigned long long>(records), cycles, rate);
  bench.check(rate >= 0.99, "result port below one record per cycle",
              static_cast<uint64_t>(rate * 1000));
}

// abort with a full ring drops and counts records instead of waiting
void test_abort_full(Bench& bench) {
  Settings settings;
  bench.configure(settings);
  Layout layout;
  layout.result_size = 50;
  bench.set_layout(layout);
  bench.reset(3);
  bench.job_start();
  bench.hold_head(true);
  bench.add_records(120);
  for (int i = 0; i < 3000; ++i) {
    bench.step();
  }
  bench.abort();
  bench.run_to_idle(100'000);
  std::printf("abort: %u records dropped\n", bench.top()->records_dropped_o);
  bench.check(bench.top()->records_dropped_o > 0, "records dropped under abort");

  // a rewind under abort frees space, and the next records must be written
  for (int round = 0; round < 8; ++round) {
    bench.reset(3);
    bench.job_start();
    bench.add_plain_records(45);
    bench.add_commit();
    bench.add_plain_records(6);
    for (int i = 0; i < 400; ++i) {
      bench.step();
    }
    bench.abort();
    bench.add_rewind();
    bench.add_plain_records(5);
    bench.add_commit();
    bench.run_to_idle(10'000);
    bench.check(bench.top()->records_dropped_o == 1, "only the record waiting at abort dropped",
                bench.top()->records_dropped_o);
  }
  bench.hold_head(false);
}

// in the b phase of a join the ring takes no record and moves no pointer
void test_phase_b(Bench& bench, int jobs) {
  Settings settings;
  settings.b_error_permille = 5;
  bench.configure(settings);
  for (int job = 0; job < jobs; ++job) {
    Layout layout;
    layout.result_size = 97;
    random_join_area(bench, layout);
    bench.set_layout(layout);
    const uint32_t tail = bench.top()->result_tail_o;
    bench.set_phase_b(true);
    bench.job_start();
    bench.add_records(300);
    bench.add_client_writes(kWindow, 400);
    bench.add_client_writes(kStatus, 50);
    bench.run_to_idle(1'000'000);
    bench.check(bench.top()->result_tail_o == tail, "ring tail moved in the b phase",
                bench.top()->result_tail_o);
    bench.check(bench.top()->records_written_o == 0, "records counted in the b phase",
                bench.top()->records_written_o);
  }
  bench.set_phase_b(false);
  std::printf("phase b: %d jobs done at cycle %llu\n", jobs,
              static_cast<unsigned long long>(bench.cycle()));
}

void test_reset_in_traffic(Bench& bench) {
  Settings settings;
  settings.b_error_permille = 5;
  bench.configure(settings);
  bench.set_layout(Layout{});
  bench.job_start();
  bench.add_records(500);
  for (int c = 1; c <= kClients; ++c) {
    bench.add_client_writes(c, 100);
  }
  for (int i = 0; i < 300; ++i) {
    bench.step();
  }
  bench.reset(3);
  bench.check(bench.top()->result_tail_o == 0, "ring pointers cleared by reset");
  bench.job_start();
  bench.add_records(200);
  bench.add_client_writes(kCompletion, 20);
  bench.run_to_idle(100'000);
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
  bench.set_layout(Layout{});
  bench.reset(4);

  test_random(bench, jobs);
  test_phase_b(bench, jobs);
  test_result_rate(bench);
  test_abort_full(bench);
  test_reset_in_traffic(bench);

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("wr_dma: %llu checks, %llu failed\n", static_cast<unsigned long long>(bench.checks()),
              static_cast<unsigned long long>(bench.failed()));
  return bench.failed() == 0 ? 0 : 1;
}
