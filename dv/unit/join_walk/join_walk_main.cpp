#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "Vtb_join_walk.h"
#include "verilated.h"

namespace {

constexpr uint8_t kStatusNone = 0x00;
constexpr uint8_t kStatusPruned = 0x02;
constexpr uint8_t kStatusAborted = 0x03;
constexpr uint8_t kStatusHeaderReadError = 0x20;
constexpr uint8_t kStatusHeaderChanged = 0x21;
constexpr uint64_t kBeatBytes = 32;
constexpr uint64_t kWindowBytes = 16;
constexpr uint64_t kBurstBytes = 1024;
constexpr uint64_t kHangCycles = 400000;

int g_checks = 0;
int g_failed = 0;
uint64_t g_cycle = 0;

void check(bool ok, const char* what, long long a = 0, long long b = 0) {
  ++g_checks;
  if (!ok) {
    ++g_failed;
    if (g_failed <= 40) {
      std::printf("FAIL cycle %llu: %s (%lld, %lld)\n", (unsigned long long)g_cycle, what, a, b);
    }
  }
}

struct Window {
  uint64_t start;
  uint64_t end;
};

struct Cand {
  uint16_t index;
  uint8_t status;
  uint64_t base;
  bool next_valid;
  bool next_trusted;
  uint64_t next_base;
  uint64_t addr;
  uint32_t length;
};

struct Expect {
  uint8_t status;
  uint32_t first;
  uint32_t count;
};

enum class Mode { PhaseA, Plain, PhaseB, AbortAtStart };

// The as-of join's window rule, written from the list itself: the first window that ends after
// the base, and the windows from there that start before the next bound (all of them to the end
// of the list when there is none). A candidate stops the walk when deciding its range needs a
// window of a beat that returned an error: every window up to the one after its last counted
// window, or without a next bound up to its first window, or the whole list when it has none.
struct Model {
  std::vector<Window> windows;
  std::vector<bool> bad;

  long long first_bad() const {
    for (size_t i = 0; i < bad.size(); ++i) {
      if (bad[i]) return (long long)i;
    }
    return -1;
  }

  // returns false when the candidate stops the walk
  bool apply(const Cand& cand, Expect& out) const {
    out = Expect{cand.status, 0, 0};
    if (cand.status != kStatusNone) return true;
    const uint64_t total = windows.size();
    uint64_t first = 0;
    while (first < total && windows[first].end <= cand.base) ++first;
    uint64_t stop_after = 0;
    uint64_t count = 0;
    if (cand.next_valid) {
      uint64_t close = first;
      while (close < total && windows[close].start < cand.next_base) ++close;
      count = close - first;
      stop_after = (close < total) ? close : total - 1;
    } else {
      count = total - first;
      stop_after = (first < total) ? first : total - 1;
    }
    long long bad_index = first_bad();
    if (total != 0 && bad_index >= 0 && (long long)stop_after >= bad_index) return false;
    out.first = uint32_t(first);
    out.count = uint32_t(count);
    out.status = count == 0 ? kStatusPruned : kStatusNone;
    return true;
  }
};

struct Command {
  uint64_t addr;
  int beats;
  uint64_t ready_at;
};

struct JobSpec {
  Mode mode;
  uint64_t join_base;
  std::vector<Window> windows;
  std::set<uint64_t> bad_beats;
  std::vector<Cand> cands;
  long long host_abort_at;  // cycles after the start, -1 for none
  int offer_rate;           // percent of cycles a candidate is offered
  int out_ready_rate;       // percent of cycles the dispatcher is ready
  int cmd_ready_rate;
  int data_rate;
  int latency_low;
  int latency_high;
  // the offer of this candidate waits until a bad beat has arrived, -1 for none
  long long offer_after_bad = -1;
  // no candidate steps back, so the list is read at most once
  bool single_pass = false;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb_join_walk(context)) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->job_start_i = 0;
    top_->abort_i = 0;
    top_->in_valid_i = 0;
    top_->out_ready_i = 0;
    top_->cmd_ready_i = 0;
    top_->data_valid_i = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    for (int i = 0; i < 2; ++i) tick();
  }

  void run(const JobSpec& spec, std::mt19937_64& rng) {
    const bool a_phase = spec.mode == Mode::PhaseA;
    Model model;
    model.windows = spec.windows;
    const uint64_t total = spec.windows.size();
    for (uint64_t i = 0; i < total; ++i) {
      uint64_t beat = (spec.join_base + kWindowBytes * i) & ~(kBeatBytes - 1);
      model.bad.push_back(spec.bad_beats.count(beat) != 0);
    }

    // expected outputs, up to the candidate that stops the walk
    std::vector<Expect> expect;
    size_t stop_at = spec.cands.size();
    for (size_t c = 0; c < spec.cands.size(); ++c) {
      Expect e;
      if (a_phase && !model.apply(spec.cands[c], e)) {
        stop_at = c;
        break;
      }
      if (!a_phase) e = Expect{spec.cands[c].status, 0, 0};
      expect.push_back(e);
    }

    // list image for the read port
    const uint64_t list_low = spec.join_base & ~(kBeatBytes - 1);
    const uint64_t list_high = (spec.join_base + kWindowBytes * total + kBeatBytes - 1) & ~(kBeatBytes - 1);
    std::map<uint64_t, std::vector<uint8_t>> image;
    for (uint64_t addr = list_low; addr < list_high; addr += kBeatBytes) {
      image[addr] = std::vector<uint8_t>(kBeatBytes, 0xa5);
    }
    for (uint64_t i = 0; i < total; ++i) {
      uint64_t addr = spec.join_base + kWindowBytes * i;
      std::vector<uint8_t>& beat = image[addr & ~(kBeatBytes - 1)];
      uint64_t at = addr & (kBeatBytes - 1);
      for (int b = 0; b < 8; ++b) {
        beat[at + b] = uint8_t(spec.windows[i].start >> (8 * b));
        beat[at + 8 + b] = uint8_t(spec.windows[i].end >> (8 * b));
      }
    }

    top_->join_job_i = spec.mode != Mode::Plain;
    top_->join_phase_b_i = spec.mode == Mode::PhaseB;
    top_->abort_at_start_i = spec.mode == Mode::AbortAtStart;
    top_->join_base_i = spec.join_base;
    top_->window_total_i = uint32_t(total);
    top_->job_start_i = 1;
    top_->abort_i = 0;
    tick();
    top_->job_start_i = 0;

    std::deque<Command> commands;
    int beat_in_command = 0;
    size_t offered = 0;
    bool offering = false;
    size_t taken = 0;
    size_t passed = 0;
    bool abort = false;
    bool error_seen = false;
    long long abort_at = -1;
    uint64_t start = g_cycle;
    uint64_t last_progress = g_cycle;
    bool stopped_ok = false;
    int reads = 0;
    bool bad_arrived = false;
    uint64_t floor = 0;
    bool floor_valid = false;
    uint64_t beats_asked = 0;

    while (true) {
      uint64_t now = g_cycle - start;
      if (spec.host_abort_at >= 0 && (long long)now == spec.host_abort_at) abort = true;
      if (abort_at >= 0 && (long long)now >= abort_at) abort = true;
      top_->abort_i = abort;

      // candidate offers, held until taken, none under abort as in the scanner
      const bool offer_held = (long long)offered == spec.offer_after_bad && !bad_arrived;
      if (!offering && offered < spec.cands.size() && !abort && !offer_held &&
          int(rng() % 100) < spec.offer_rate) {
        offering = true;
      }
      if (abort) offering = false;
      top_->in_valid_i = offering;
      if (offering) drive_cand(spec.cands[offered]);
      top_->out_ready_i = int(rng() % 100) < spec.out_ready_rate;
      top_->cmd_ready_i = int(rng() % 100) < spec.cmd_ready_rate;

      // list data in command order, one beat a cycle at most
      bool beat_now = false;
      if (!commands.empty() && commands.front().ready_at <= g_cycle && int(rng() % 100) < spec.data_rate) {
        const Command& cmd = commands.front();
        uint64_t addr = cmd.addr + kBeatBytes * uint64_t(beat_in_command);
        auto found = image.find(addr);
        check(found != image.end(), "list read inside the list", (long long)addr);
        uint32_t words[8] = {};
        if (found != image.end()) std::memcpy(words, found->second.data(), kBeatBytes);
        for (int w = 0; w < 8; ++w) top_->data_i[w] = words[w];
        top_->data_error_i = spec.bad_beats.count(addr) != 0;
        top_->data_last_i = beat_in_command + 1 == cmd.beats;
        beat_now = true;
      }
      top_->data_valid_i = beat_now;
      top_->eval();

      // pass-through: same cycle, same data, no read
      if (!a_phase) {
        check(top_->out_valid_o == top_->in_valid_i, "pass-through valid", (long long)offered);
        check(top_->in_ready_o == top_->out_ready_i, "pass-through ready", (long long)offered);
        check(!top_->cmd_valid_o, "no list read outside the a phase");
        check(top_->idle_o, "idle outside the a phase");
        if (top_->in_valid_i) {
          check(top_->out_index_o == top_->in_index_i && top_->out_status_o == top_->in_status_i &&
                    top_->out_base_o == top_->in_base_i && top_->out_next_base_o == top_->in_next_base_i &&
                    top_->out_next_valid_o == top_->in_next_valid_i && top_->out_addr_o == top_->in_addr_i &&
                    top_->out_length_o == top_->in_length_i && top_->out_first_o == 0 && top_->out_count_o == 0,
                "pass-through block", (long long)offered);
        }
      }

      if (top_->cmd_valid_o) {
        uint64_t addr = top_->cmd_addr_o;
        int beats = top_->cmd_beats_o;
        check((addr & (kBeatBytes - 1)) == 0, "list read aligned", (long long)addr);
        check(beats >= 1 && beats <= 32, "list read length", beats);
        check((addr & (kBurstBytes - 1)) + kBeatBytes * uint64_t(beats) <= kBurstBytes, "list read inside 1 KiB",
              (long long)addr, beats);
        check(addr >= list_low && addr + kBeatBytes * uint64_t(beats) <= list_high, "list read inside the list",
              (long long)addr, beats);
        if (top_->cmd_ready_i) {
          uint64_t latency = spec.latency_low + rng() % uint64_t(spec.latency_high - spec.latency_low + 1);
          commands.push_back({addr, beats, g_cycle + latency});
          ++reads;
          beats_asked += uint64_t(beats);
        }
      }

      // a walk that holds a candidate is never idle, stopped or not
      if (a_phase && taken > passed) check(!top_->idle_o, "idle while holding a candidate", (long long)taken);

      if (top_->in_valid_i && top_->in_ready_o) {
        if (a_phase && spec.cands[offered].status == kStatusNone) {
          const Cand& cand = spec.cands[offered];
          if (bad_arrived && floor_valid && cand.base < floor) ++tally_.restarts_after_bad;
          floor = cand.next_valid ? cand.next_base : cand.base;
          floor_valid = true;
        }
        ++taken;
        ++offered;
        offering = false;
        last_progress = g_cycle;
      }

      if (top_->out_valid_o && top_->out_ready_i) {
        check(passed < taken || !a_phase, "output of a candidate taken", (long long)passed);
        check(passed < spec.cands.size(), "output within the candidates", (long long)passed);
        if (passed < spec.cands.size()) check_output(spec.cands[passed], passed, abort, expect, a_phase);
        ++passed;
        last_progress = g_cycle;
      }

      if (window_error_now()) {
        if (!error_seen) {
          check(a_phase && stop_at < spec.cands.size(), "window error only where the model stops",
                (long long)stop_at);
          check(taken == stop_at + 1 || abort, "walk stops at the candidate of the model", (long long)taken,
                (long long)stop_at);
        }
        error_seen = true;
      }
      // the error manager aborts once the walk reports the stop, when the candidates before it
      // have been passed, and the stopped candidate then leaves as aborted
      if (top_->stopped_o) {
        check(top_->window_error_o, "stopped without a window error");
        check(!abort || abort_at >= 0, "stopped under a host abort");
        check(passed == stop_at && taken == stop_at + 1, "stopped after passing the candidates before the stop",
              (long long)passed, (long long)stop_at);
        if (abort_at < 0 && !abort) abort_at = (long long)now + 1 + (long long)(rng() % 20);
      }
      if (error_seen && !abort) check(!top_->idle_o, "idle after the stop before the abort", (long long)passed);

      if (beat_now) {
        if (top_->data_error_i) bad_arrived = true;
        ++beat_in_command;
        if (beat_in_command == commands.front().beats) {
          commands.pop_front();
          beat_in_command = 0;
        }
      }

      tick();

      bool inputs_done = offered == spec.cands.size() || abort;
      if (inputs_done && passed == taken && commands.empty() && top_->idle_o && !offering) {
        if (a_phase && stop_at < spec.cands.size() && !abort && spec.host_abort_at < 0) {
          // waiting for the error manager
        } else {
          stopped_ok = true;
          break;
        }
      }
      if (g_cycle - last_progress > kHangCycles) {
        check(false, "walk hangs", (long long)taken, (long long)passed);
        break;
      }
    }

    check(stopped_ok, "job ends");
    check(passed == taken || !a_phase, "every candidate taken leaves once", (long long)passed, (long long)taken);
    if (a_phase && spec.host_abort_at < 0) {
      if (stop_at < spec.cands.size()) {
        check(error_seen, "window error raised", (long long)stop_at);
        check(taken == stop_at + 1, "nothing taken after the stop", (long long)taken, (long long)stop_at);
      } else {
        check(!error_seen, "no window error", (long long)taken);
        check(taken == spec.cands.size(), "every candidate taken", (long long)taken);
      }
    }
    if (!a_phase) check(reads == 0, "no list read", reads);
    if (spec.single_pass) {
      check(beats_asked <= (spec.windows.size() + 1) / 2, "list read more than once", (long long)beats_asked);
    }
    stats_reads_ += reads;
    stats_jobs_ += 1;
    if (a_phase) {
      ++tally_.a_jobs;
      if (error_seen) ++tally_.stops;
      if (abort && !error_seen) ++tally_.host_aborts;
      tally_.aborted += aborted_;
      uint64_t floor = 0;
      bool have_floor = false;
      for (size_t c = 0; c < expect.size(); ++c) {
        const Cand& cand = spec.cands[c];
        if (cand.status != kStatusNone) {
          ++tally_.finals;
          continue;
        }
        if (have_floor && cand.base < floor) ++tally_.steps_back;
        if (!cand.next_valid && c + 1 < expect.size()) ++tally_.end_inside;
        floor = cand.next_valid ? cand.next_base : cand.base;
        have_floor = true;
        if (expect[c].status == kStatusPruned) ++tally_.pruned;
        if (expect[c].count > 1) ++tally_.several;
        tally_.most = std::max<uint64_t>(tally_.most, expect[c].count);
        if (c > 0 && expect[c - 1].count != 0 && expect[c].count != 0 && spec.cands[c - 1].status == kStatusNone &&
            expect[c - 1].first + expect[c - 1].count - 1 == expect[c].first) {
          ++tally_.straddles;
        }
      }
    } else {
      ++tally_.other_jobs;
    }
    aborted_ = 0;

    // idle gap with the abort dropped, as the front end does at the next start
    top_->abort_i = 0;
    top_->in_valid_i = 0;
    top_->data_valid_i = 0;
    for (int i = 0; i < 3; ++i) tick();
  }

  void count_directed() { ++tally_.directed; }
  int reads() const { return stats_reads_; }
  int jobs() const { return stats_jobs_; }

  void print_tally() const {
    std::printf(
        "join_walk: %d a-phase and %d other jobs, %d stopped on a bad beat, %d host aborts, %d aborted "
        "candidates\n",
        tally_.a_jobs, tally_.other_jobs, tally_.stops, tally_.host_aborts, tally_.aborted);
    std::printf(
        "join_walk: %d pruned, %d with several windows (most %llu), %d straddles, %d steps back, %d "
        "end-of-time inside, %d final-status\n",
        tally_.pruned, tally_.several, (unsigned long long)tally_.most, tally_.straddles, tally_.steps_back,
        tally_.end_inside, tally_.finals);
    std::printf("join_walk: %d restarts after a bad beat arrived, %d directed jobs\n", tally_.restarts_after_bad,
                tally_.directed);
  }

 private:
  // inputs settle before the edge, so that assertions sample the values the registers take
  void tick() {
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++g_cycle;
  }

  bool window_error_now() const { return top_->window_error_o; }

  void drive_cand(const Cand& cand) {
    top_->in_index_i = cand.index;
    top_->in_status_i = cand.status;
    top_->in_base_i = cand.base;
    top_->in_next_valid_i = cand.next_valid;
    top_->in_next_trusted_i = cand.next_trusted;
    top_->in_next_base_i = cand.next_base;
    top_->in_addr_i = cand.addr;
    top_->in_length_i = cand.length;
  }

  void check_output(const Cand& cand, size_t position, bool abort, const std::vector<Expect>& expect,
                    bool a_phase) {
    long long at = (long long)position;
    check(top_->out_index_o == cand.index, "candidate order", at, top_->out_index_o);
    check(top_->out_base_o == cand.base && top_->out_next_base_o == cand.next_base &&
              top_->out_next_valid_o == cand.next_valid && top_->out_next_trusted_o == cand.next_trusted &&
              top_->out_addr_o == cand.addr && top_->out_length_o == cand.length,
          "candidate fields kept", at);
    if (abort && a_phase) {
      check(top_->out_status_o == kStatusAborted, "aborted under abort", at, top_->out_status_o);
      ++aborted_;
      return;
    }
    if (position >= expect.size()) {
      check(false, "candidate passed beyond the stop", at);
      return;
    }
    const Expect& e = expect[position];
    check(top_->out_status_o == e.status, "status", at, top_->out_status_o * 256 + e.status);
    if (cand.status == kStatusNone) {
      check(top_->out_first_o == e.first, "first window", at, (long long)top_->out_first_o * 100000 + e.first);
      check(top_->out_count_o == e.count, "window count", at, (long long)top_->out_count_o * 100000 + e.count);
    } else {
      check(top_->out_first_o == 0 && top_->out_count_o == 0, "final status kept whole", at);
    }
  }

  struct Tally {
    int a_jobs = 0;
    int other_jobs = 0;
    int stops = 0;
    int host_aborts = 0;
    int aborted = 0;
    int pruned = 0;
    int several = 0;
    uint64_t most = 0;
    int straddles = 0;
    int steps_back = 0;
    int end_inside = 0;
    int finals = 0;
    int restarts_after_bad = 0;
    int directed = 0;
  };

  Vtb_join_walk* top_;
  Tally tally_;
  int aborted_ = 0;
  int stats_reads_ = 0;
  int stats_jobs_ = 0;
};

// window list over the span of the blocks, with its own scale of lengths and gaps
std::vector<Window> make_windows(std::mt19937_64& rng, uint64_t low, uint64_t high, uint64_t scale,
                                 uint64_t limit) {
  std::vector<Window> windows;
  uint64_t t = low + rng() % (2 * scale + 1);
  while (windows.size() < limit && t < high) {
    uint64_t length = 1 + rng() % (scale + 1);
    if (rng() % 8 == 0) length = 1;
    if (t > ~0ull - length) break;
    Window w{t, t + length};
    windows.push_back(w);
    uint64_t gap = 1 + rng() % (scale + 1);
    if (rng() % 10 == 0) gap = 1 + rng() % (20 * scale + 1);
    if (w.end > ~0ull - gap) break;
    t = w.end + gap;
  }
  return windows;
}

JobSpec make_job(std::mt19937_64& rng, int number) {
  JobSpec spec;
  int kind = rng() % 20;
  spec.mode = kind < 15 ? Mode::PhaseA : kind < 17 ? Mode::Plain : kind < 19 ? Mode::PhaseB : Mode::AbortAtStart;

  // blocks over time, a few huge steps, some near the top of the time range
  uint32_t blocks = 1 + rng() % 160;
  if (rng() % 6 == 0) blocks = 300 + rng() % 400;
  uint64_t spacing = 1 + rng() % 5000;
  uint64_t origin = (rng() % 4 == 0) ? 0xffffffff00000000ull + rng() % 1000 : rng() % 100000;
  if (rng() % 8 == 0) origin = 0xfffffffffff00000ull;
  std::vector<uint64_t> bases;
  uint64_t t = origin;
  for (uint32_t k = 0; k < blocks; ++k) {
    bases.push_back(t);
    uint64_t step = 1 + rng() % (2 * spacing);
    if (rng() % 30 == 0) step = 1;
    if (t > ~0ull - step) break;
    t += step;
  }
  blocks = uint32_t(bases.size());

  // windows from well before the first block to well after the last
  static const uint64_t kScales[] = {1, 7, 60, 400, 3000, 20000};
  uint64_t scale = std::max<uint64_t>(1, kScales[rng() % 6] * spacing / 1000);
  if (rng() % 5 == 0) scale = 1 + rng() % 3;
  uint64_t limit = rng() % 3 == 0 ? 4000 : 900;
  if (rng() % 12 == 0) limit = rng() % 3;
  uint64_t low = origin > 10 * spacing ? origin - 10 * spacing : 0;
  uint64_t high = t + 10 * spacing;
  if (high < t) high = ~0ull;
  spec.windows = make_windows(rng, low, high, scale, limit);
  // the last window may reach the very end of time
  if (!spec.windows.empty() && rng() % 10 == 0) spec.windows.back().end = ~0ull;

  // 32-byte aligned areas, some just below a carry into the high address half
  spec.join_base = 0x200000ull + 32 * (rng() % 512);
  if (rng() % 3 == 0) spec.join_base = 0xfffff000ull - 32 * (rng() % 300);
  if (rng() % 6 == 0) spec.join_base = 0x7ffffffffffff000ull - 32 * (rng() % 300);

  if (spec.mode == Mode::PhaseA && !spec.windows.empty() && rng() % 4 == 0) {
    int faults = 1 + rng() % 3;
    uint64_t list_low = spec.join_base & ~(kBeatBytes - 1);
    uint64_t beats = ((spec.join_base + kWindowBytes * spec.windows.size() + kBeatBytes - 1) & ~(kBeatBytes - 1)) -
                     list_low;
    beats /= kBeatBytes;
    for (int f = 0; f < faults; ++f) spec.bad_beats.insert(list_low + kBeatBytes * (rng() % beats));
  }

  // candidates, with damaged followers, steps back in time and final-status entries
  int cand_rate = 20 + rng() % 81;
  int end_rate = rng() % 3 == 0 ? 10 : 0;
  int back_rate = rng() % 3 == 0 ? 8 : 0;
  int overlap_rate = rng() % 4 == 0 ? 6 : 0;
  int final_rate = rng() % 2 == 0 ? 10 : 0;
  uint64_t previous_base = 0;
  for (uint32_t k = 0; k < blocks; ++k) {
    if (int(rng() % 100) >= cand_rate) continue;
    Cand c{};
    c.index = uint16_t(k);
    c.status = kStatusNone;
    c.base = bases[k];
    c.next_valid = k + 1 < blocks;
    c.next_trusted = c.next_valid || k + 1 == blocks;
    c.next_base = c.next_valid ? bases[k + 1] : 0;
    c.addr = 0x40000000ull + 64ull * k;
    c.length = 32 + (k % 1000);
    if (c.next_valid && int(rng() % 100) < end_rate) {
      c.next_valid = false;
      c.next_trusted = false;
      c.next_base = rng();
    }
    if (!spec.cands.empty() && previous_base > origin && int(rng() % 100) < back_rate) {
      c.base = origin + rng() % (previous_base - origin);
      if (c.next_valid) c.next_base = c.base + 1 + rng() % (3 * spacing);
    } else if (!spec.cands.empty() && int(rng() % 100) < overlap_rate) {
      const Cand& p = spec.cands.back();
      if (p.status == kStatusNone && p.next_valid && p.next_base > p.base + 1) {
        c.base = p.base + 1 + rng() % (p.next_base - p.base - 1);
        c.next_valid = true;
        c.next_base = c.base + 1 + rng() % (3 * spacing);
      }
    }
    if (int(rng() % 100) < final_rate) {
      c.status = rng() & 1 ? kStatusHeaderChanged : kStatusHeaderReadError;
      c.base = rng();
    }
    if (c.status == kStatusNone) previous_base = c.base;
    spec.cands.push_back(c);
  }

  spec.host_abort_at = -1;
  if (spec.mode == Mode::PhaseA && spec.bad_beats.empty() && rng() % 5 == 0) {
    spec.host_abort_at = 5 + rng() % (40 + 30 * spec.cands.size());
  }
  spec.offer_rate = rng() % 3 == 0 ? 100 : 10 + rng() % 90;
  spec.out_ready_rate = rng() % 3 == 0 ? 100 : 10 + rng() % 90;
  // slow command ports leave a read on offer when the walk restarts
  int port = rng() % 3;
  spec.cmd_ready_rate = port == 0 ? 100 : port == 1 ? 20 + rng() % 80 : 2 + rng() % 10;
  spec.data_rate = rng() % 2 == 0 ? 100 : 20 + rng() % 80;
  spec.latency_low = 2 + rng() % 20;
  spec.latency_high = spec.latency_low + rng() % 200;
  (void)number;
  return spec;
}

// A bad beat arrives by read-ahead while the walk is still short of it, and the next candidate
// starts below the floor, so the walk restarts and reads the list again. The candidate that
// steps back is settled below the bad beat and a later one stops the walk, or it needs the bad
// beat itself, or it overlaps the span of the one before.
JobSpec make_step_back_job(int variant) {
  JobSpec spec;
  spec.mode = Mode::PhaseA;
  spec.join_base = 0x200000ull;
  for (uint64_t i = 0; i < 200; ++i) spec.windows.push_back(Window{1000 + 20 * i, 1010 + 20 * i});
  spec.bad_beats.insert(spec.join_base + kBeatBytes * 40);
  auto cand = [&spec](uint64_t base, bool next_valid, uint64_t next_base) {
    Cand c{};
    c.index = uint16_t(spec.cands.size());
    c.status = kStatusNone;
    c.base = base;
    c.next_valid = next_valid;
    c.next_trusted = true;
    c.next_base = next_valid ? next_base : 0;
    c.addr = 0x40000000ull + 64ull * c.index;
    c.length = 64;
    spec.cands.push_back(c);
  };
  cand(1000, true, 1300);
  cand(1500, true, 1700);
  spec.offer_after_bad = 2;
  if (variant == 0) cand(1100, true, 1250);
  if (variant == 1) cand(1100, true, 3000);
  if (variant == 2) cand(1650, true, 1800);
  cand(2000, true, 2200);
  cand(2500, true, 2700);
  cand(3000, true, 3200);
  spec.host_abort_at = -1;
  spec.offer_rate = 100;
  spec.out_ready_rate = 100;
  spec.cmd_ready_rate = 100;
  spec.data_rate = 100;
  spec.latency_low = 2;
  spec.latency_high = 4;
  return spec;
}

// Candidates without a next bound take every window from their first to the list's end, and a
// bad beat past their first window neither stops the walk nor makes it read the list again.
JobSpec make_end_of_time_job() {
  JobSpec spec = make_step_back_job(0);
  spec.cands.clear();
  spec.offer_after_bad = -1;
  spec.single_pass = true;
  auto cand = [&spec](uint64_t base, bool next_valid, uint64_t next_base) {
    Cand c{};
    c.index = uint16_t(spec.cands.size());
    c.status = kStatusNone;
    c.base = base;
    c.next_valid = next_valid;
    c.next_trusted = next_valid;
    c.next_base = next_valid ? next_base : 0;
    c.addr = 0x40000000ull + 64ull * c.index;
    c.length = 64;
    spec.cands.push_back(c);
  };
  cand(1000, false, 0);
  cand(1300, true, 1500);
  cand(1600, false, 0);
  cand(1605, true, 2000);
  return spec;
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  int jobs = 300;
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (std::strlen(arg) > 6) jobs = std::atoi(arg + 6);
  }
  std::mt19937_64 rng(seed);
  Bench bench(&context);
  bench.reset();
  for (int variant = 0; variant < 3; ++variant) {
    bench.run(make_step_back_job(variant), rng);
    bench.count_directed();
  }
  bench.run(make_end_of_time_job(), rng);
  bench.count_directed();
  for (int j = 0; j < jobs; ++j) {
    JobSpec spec = make_job(rng, j);
    bench.run(spec, rng);
  }
  std::printf("join_walk: %d jobs, %d list reads\n", bench.jobs(), bench.reads());
  bench.print_tally();
  std::printf("join_walk: %d checks, %d failed\n", g_checks, g_failed);
#if VM_COVERAGE
  context.coveragep()->write(context.commandArgsPlusMatch("covfile=")[0]
                                 ? context.commandArgsPlusMatch("covfile=") + 9
                                 : "coverage.dat");
#endif
  return g_failed == 0 ? 0 : 1;
}
