#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "Vtb_dir_scan.h"
#include "mcs_model.h"
#include "verilated.h"

using namespace mcs;

namespace {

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

void set_wide(uint32_t* words, int nwords, const uint8_t* bytes) {
  for (int w = 0; w < nwords; ++w) {
    std::memcpy(&words[w], bytes + 4 * w, 4);
  }
}

struct Beat {
  uint64_t ready_at;
  uint64_t addr;
  bool last;
};

struct Client {
  std::deque<Beat> beats;
  int outstanding_cmds = 0;
  std::deque<int> cmd_beats_left;
  uint64_t beats_delivered = 0;
  std::map<uint64_t, int> entries_read;
};

struct Scenario {
  uint64_t seed;
  uint32_t blocks;
  bool value_int;
  bool abort_on_error;
  int header_faults;
  int read_faults;
  int reread_faults;
  bool reread_change;
  int host_abort_at;  // cycle after job start, -1 for none
  bool dense_ready;
  int reset_at = -1;   // cycle after job start for a reset in traffic, -1 for none
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vtb_dir_scan(context)) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    ++g_cycle;
  }

  void reset() {
    top_->rst_ni = 0;
    top_->job_start_i = 0;
    top_->abort_i = 0;
    top_->dir_cmd_ready_i = 0;
    top_->cand_cmd_ready_i = 0;
    top_->dir_data_valid_i = 0;
    top_->cand_data_valid_i = 0;
    top_->cand_ready_i = 0;
    top_->status_ready_i = 0;
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_ni = 1;
    for (int i = 0; i < 2; ++i) tick();
  }

  void run(const Scenario& sc) {
    std::mt19937_64 rng(sc.seed);
    ArchiveSpec spec;
    spec.blocks = sc.blocks;
    spec.value_int = sc.value_int;
    spec.mean_payload_bytes = 96;
    spec.special_value_probability = sc.value_int ? 0.0 : 0.1;
    // every other scenario places the window just below 2^32, so address halves carry
    uint64_t window = (sc.seed & 1) ? 0xfffff000ull : 0x100000ull;
    spec.directory_addr = window + 64 * (sc.seed % 16);
    spec.window_base = window;
    Archive archive = make_archive(spec, sc.seed);
    Memory mem;
    archive.store(mem);
    Job job;
    archive.describe(job);
    job.abort_on_error = sc.abort_on_error;
    job.nan_ordered = rng() & 1;
    random_predicate(rng, job, archive);
    const uint32_t count = job.block_count;
    const uint64_t dir = job.directory_addr;

    // header faults, some resealed so that a later check catches them
    for (int f = 0; f < sc.header_faults; ++f) {
      uint32_t k = rng() % count;
      uint8_t bytes[64];
      mem.read(dir + 64ull * k, 64, bytes);
      Header h = read_header(bytes);
      bool reseal = true;
      switch (rng() % 11) {
        case 10: h.base_time = ((h.base_time >> 32) + 1) << 32; write_header(bytes, h); break;
        case 9: {
          uint8_t left[64];
          mem.read(dir + 64ull * (k > 0 ? k - 1 : k), 64, left);
          h.base_time = read_header(left).base_time;
          write_header(bytes, h);
          break;
        }
        case 0: bytes[rng() % 64] ^= uint8_t(1u << (rng() % 8)); reseal = false; break;
        case 1: h.magic ^= 1; write_header(bytes, h); break;
        case 2: h.tag ^= 0x100; write_header(bytes, h); break;
        case 3: h.value_type ^= 1; write_header(bytes, h); break;
        case 4: h.sample_count = 0; write_header(bytes, h); break;
        case 5: h.payload_offset = job.window_size - 16; write_header(bytes, h); break;
        case 6: h.base_time = k > 0 ? h.base_time - 1000000 : h.base_time; write_header(bytes, h); break;
        case 7: h.payload_offset += 32; write_header(bytes, h); break;
        default: std::swap(h.min_value, h.max_value); write_header(bytes, h); break;
      }
      if (reseal) store_u32(bytes + 0x30, header_crc(bytes));
      mem.write(dir + 64ull * k, 64, bytes);
    }

    Faults faults;
    for (int f = 0; f < sc.read_faults; ++f) {
      faults.bad_beats.insert(dir + 32ull * (rng() % (2ull * count)));
    }
    for (int f = 0; f < sc.reread_faults; ++f) {
      faults.reread_bad_beats.insert(dir + 32ull * (rng() % (2ull * count)));
    }
    Memory later = mem;
    if (sc.reread_change) {
      for (int f = 0; f < 3; ++f) {
        uint64_t addr = dir + 64ull * (rng() % count) + (rng() % 64);
        later.write_u8(addr, later.read_u8(addr) ^ 0x10);
      }
      // resealed changes that only the zone map or a later check can see
      for (int f = 0; f < 6; ++f) {
        uint64_t entry = dir + 64ull * (rng() % count);
        uint8_t bytes[64];
        later.read(entry, 64, bytes);
        Header h = read_header(bytes);
        if (rng() & 1) {
          h.min_value = h.max_value = rng() & 1 ? 0x7f7fffffu : 0xff7fffffu;
          if (job.value_int) h.min_value = h.max_value = rng() & 1 ? 0x7fffffffu : 0x80000000u;
        } else {
          h.quality_low = h.quality_high = 255;
        }
        write_header(bytes, h);
        store_u32(bytes + 0x30, header_crc(bytes));
        later.write(entry, 64, bytes);
      }
      faults.reread_memory = &later;
    }

    RegConfig regs;
    regs.result_size = 40000;
    // the scanner alone stops only at directory-pass flags, later ones reach it as an abort
    Job skip_job = job;
    skip_job.abort_on_error = false;
    Expected expected = run_reference(mem, skip_job, regs, faults);
    check(expected.completion_code != kJobDescriptorError, "descriptor valid");
    if (expected.status.size() != count) return;
    if (job.abort_on_error) {
      uint32_t lowest = count;
      for (uint32_t k = 0; k < count && lowest == count; ++k) {
        if (expected.status[k] >= 0x10 && expected.status[k] <= 0x18) lowest = k;
      }
      for (uint32_t k = lowest; k < count; ++k) {
        uint8_t s = expected.status[k];
        if (s != kStatusPruned && !(s >= 0x10 && s <= 0x18)) expected.status[k] = kStatusAborted;
      }
    }

    // header-valid in the directory pass, for the set of re-read entries
    auto header_valid = [&](uint32_t k) {
      uint8_t s = expected.status[k];
      return !(s >= 0x10 && s <= 0x15) && s != 0x17;
    };
    std::set<uint32_t> must_reread;
    if (sc.host_abort_at < 0) {
      for (uint32_t k = 0; k < count; ++k) {
        uint8_t s = expected.status[k];
        bool processed = s == kStatusOk || s >= 0x20;
        if (!processed) continue;
        must_reread.insert(k);
        if (k + 1 < count && header_valid(k + 1)) must_reread.insert(k + 1);
      }
    }

    // job inputs
    top_->value_int_i = job.value_int;
    top_->nan_ordered_i = job.nan_ordered;
    top_->abort_on_error_i = job.abort_on_error;
    top_->tag_i = job.tag;
    top_->window_base_i = job.window_base;
    top_->window_size_i = job.window_size;
    top_->directory_addr_i = job.directory_addr;
    top_->block_count_i = job.block_count;
    top_->term_count_i = job.term_count;
    top_->product_count_i = job.product_count;
    uint16_t kinds = 0;
    uint8_t lows[64], highs[64], products[16];
    for (int t = 0; t < 8; ++t) {
      kinds |= uint16_t(job.terms[t].kind & 3) << (2 * t);
      store_u64(lows + 8 * t, job.terms[t].low);
      store_u64(highs + 8 * t, job.terms[t].high);
    }
    for (int p = 0; p < 8; ++p) {
      products[2 * p] = job.products[p].use_mask;
      products[2 * p + 1] = job.products[p].negate_mask;
    }
    top_->term_kinds_i = kinds;
    set_wide(top_->term_lows_i.data(), 16, lows);
    set_wide(top_->term_highs_i.data(), 16, highs);
    set_wide(top_->products_i.data(), 4, products);

    top_->job_start_i = 1;
    tick();
    top_->job_start_i = 0;

    Client clients[2];
    std::vector<int> outcome(count, 0);
    std::vector<uint8_t> seen_status(count, 0xff);
    int last_cand = -1;
    uint64_t start = g_cycle;
    uint64_t last_progress = g_cycle;
    bool aborted = false;
    uint64_t done_at = 0;
    int ready_percent = sc.dense_ready ? 95 : 60;

    while (true) {
      if (sc.host_abort_at >= 0 && g_cycle - start == uint64_t(sc.host_abort_at)) aborted = true;
      top_->abort_i = aborted;
      top_->dir_cmd_ready_i = int(rng() % 100) < ready_percent;
      top_->cand_cmd_ready_i = int(rng() % 100) < ready_percent;
      top_->status_ready_i = int(rng() % 100) < ready_percent;
      top_->cand_ready_i = int(rng() % 100) < ready_percent;

      // read data, in command order per client
      for (int c = 0; c < 2; ++c) {
        Client& cl = clients[c];
        bool give = !cl.beats.empty() && cl.beats.front().ready_at <= g_cycle &&
                    int(rng() % 100) < (sc.dense_ready ? 100 : 80);
        uint8_t bytes[32] = {0};
        bool error = false, last = false;
        if (give) {
          Beat beat = cl.beats.front();
          cl.beats.pop_front();
          (c == 1 && faults.reread_memory ? later : mem).read(beat.addr, 32, bytes);
          error = faults.bad_beats.count(beat.addr) ||
                  (c == 1 && faults.reread_bad_beats.count(beat.addr));
          last = beat.last;
          ++cl.beats_delivered;
          if (last) --cl.outstanding_cmds;
          last_progress = g_cycle;
        }
        if (c == 0) {
          top_->dir_data_valid_i = give;
          set_wide(top_->dir_data_i.data(), 8, bytes);
          top_->dir_error_i = error;
          top_->dir_last_i = last;
        } else {
          top_->cand_data_valid_i = give;
          set_wide(top_->cand_data_i.data(), 8, bytes);
          top_->cand_error_i = error;
          top_->cand_last_i = last;
        }
      }

      top_->clk_i = 0;
      top_->eval();

      // commands
      for (int c = 0; c < 2; ++c) {
        bool valid = c == 0 ? top_->dir_cmd_valid_o : top_->cand_cmd_valid_o;
        bool ready = c == 0 ? top_->dir_cmd_ready_i : top_->cand_cmd_ready_i;
        if (!(valid && ready)) continue;
        uint64_t addr = c == 0 ? top_->dir_cmd_addr_o : top_->cand_cmd_addr_o;
        unsigned beats = c == 0 ? top_->dir_cmd_beats_o : top_->cand_cmd_beats_o;
        check(beats >= 1 && beats <= 32, "command beats", beats);
        check(addr % 32 == 0, "command aligned", addr);
        check((addr % 1024) + 32ull * beats <= 1024, "command within 1 KiB", addr, beats);
        check(addr >= dir && addr + 32ull * beats <= dir + 64ull * count, "command inside directory",
              addr, beats);
        check(clients[c].outstanding_cmds < 16, "at most 16 commands", clients[c].outstanding_cmds);
        if (c == 1) {
          check(clients[0].beats.empty() && clients[0].outstanding_cmds == 0,
                "candidate reads wait for the directory pass");
          check(beats % 2 == 0 && (addr - dir) % 64 == 0, "whole entries");
        }
        ++clients[c].outstanding_cmds;
        uint64_t latency = 4 + rng() % 60;
        for (unsigned b = 0; b < beats; ++b) {
          clients[c].beats.push_back({g_cycle + latency + b, addr + 32ull * b, b + 1 == beats});
          if (c == 1 && b % 2 == 0) clients[c].entries_read[(addr + 32ull * b - dir) / 64]++;
        }
        last_progress = g_cycle;
      }

      // status events
      if (top_->status_valid_o && top_->status_ready_i) {
        uint32_t k = top_->status_index_o;
        uint8_t code = top_->status_code_o;
        check(k < count, "status index in range", k);
        if (k < count) {
          ++outcome[k];
          seen_status[k] = code;
          if (sc.host_abort_at < 0) {
            check(code == expected.status[k], "status event code", k, code * 256 + expected.status[k]);
          } else {
            check(code == kStatusAborted || code == expected.status[k], "status event code under abort",
                  k, code * 256 + expected.status[k]);
          }
        }
        last_progress = g_cycle;
      }

      // candidates
      if (top_->cand_valid_o && top_->cand_ready_i) {
        uint32_t k = top_->cand_index_o;
        check(k < count, "candidate index in range", k);
        check(int(k) > last_cand, "candidates in block order", k, last_cand);
        last_cand = k;
        if (k < count) {
          ++outcome[k];
          seen_status[k] = 0;
          check_candidate(job, faults, sc.reread_change ? later : mem, expected, k, header_valid);
        }
        last_progress = g_cycle;
      }

      top_->clk_i = 1;
      top_->eval();
      ++g_cycle;

      if (sc.reset_at >= 0 && g_cycle - start == uint64_t(sc.reset_at)) {
        // bus and memory are reset with the block, nothing of this job is checked
        top_->abort_i = 0;
        top_->rst_ni = 0;
        top_->dir_data_valid_i = 0;
        top_->cand_data_valid_i = 0;
        for (int i = 0; i < 3; ++i) tick();
        check(!top_->dir_cmd_valid_o && !top_->cand_cmd_valid_o && !top_->cand_valid_o &&
                  !top_->status_valid_o && !top_->done_o,
              "quiet in reset");
        top_->rst_ni = 1;
        tick();
        std::printf("  seed %llu: reset at %d\n", (unsigned long long)sc.seed, sc.reset_at);
        return;
      }
      if (top_->done_o && done_at == 0) done_at = g_cycle;
      if (done_at && g_cycle - done_at > 50) break;
      if (g_cycle - last_progress > 20000) {
        check(false, "watchdog, scanner stopped", count);
        break;
      }
    }
    top_->abort_i = 0;

    int missing = 0, doubled = 0;
    for (uint32_t k = 0; k < count; ++k) {
      if (outcome[k] == 0) ++missing;
      if (outcome[k] > 1) ++doubled;
    }
    check(missing == 0, "every block has a status", missing);
    check(doubled == 0, "no block has two", doubled);
    check(clients[0].beats.empty() && clients[1].beats.empty(), "no read left outstanding at done");
    if (sc.host_abort_at < 0) {
      for (uint32_t k = 0; k < count; ++k) {
        if (expected.status[k] == kStatusAborted) {
          check(seen_status[k] == kStatusAborted, "aborted by policy", k, seen_status[k]);
        }
      }
      check(clients[0].beats_delivered == 2ull * count, "directory read once", clients[0].beats_delivered);
      int wrong = 0;
      for (uint32_t k = 0; k < count; ++k) {
        int reads = clients[1].entries_read.count(k) ? clients[1].entries_read[k] : 0;
        if (reads != (must_reread.count(k) ? 1 : 0)) {
          ++wrong;
          if (wrong < 4) check(false, "candidate pass entry reads", k, reads);
        }
      }
      check(wrong == 0, "candidate pass reads exactly the specified entries", wrong);
    }
    int candidates = 0;
    for (uint32_t k = 0; k < count; ++k) candidates += seen_status[k] == 0;
    std::printf("  seed %llu: %u blocks, %d candidates, abort %d%s, %llu cycles\n",
                (unsigned long long)sc.seed, count, candidates, sc.host_abort_at,
                clients[0].beats_delivered < 2ull * count ? " in directory pass" : "",
                (unsigned long long)(g_cycle - start));
  }

 private:
  template <typename HeaderValid>
  void check_candidate(const Job& job, const Faults& faults, const Memory& seen, const Expected& expected,
                       uint32_t k, HeaderValid header_valid) {
    uint8_t status = top_->cand_status_o;
    uint8_t want = expected.status[k];
    if (want == kStatusHeaderReadError || want == kStatusHeaderChanged) {
      check(status == want, "candidate pass status", k, status * 256 + want);
      return;
    }
    check(status == kStatusNone, "candidate to decode", k, status * 256 + want);
    if (want == kStatusPruned || (want >= 0x10 && want <= 0x18) || want == kStatusAborted) {
      check(false, "candidate the model does not have", k, want);
      return;
    }
    uint64_t dir = job.directory_addr;
    uint8_t bytes[64];
    seen.read(dir + 64ull * k, 64, bytes);
    Header h = read_header(bytes);
    uint8_t masked[64];
    std::memcpy(masked, bytes, 64);
    std::memset(masked + 0x2c, 0, 8);
    check(top_->cand_base_o == h.base_time, "base time", k);
    check(top_->cand_samples_o == h.sample_count, "sample count", k);
    check(top_->cand_min_o == h.min_value && top_->cand_max_o == h.max_value, "value range", k);
    check(top_->cand_quality_low_o == h.quality_low && top_->cand_quality_high_o == h.quality_high,
          "quality range", k);
    check(top_->cand_addr_o == job.window_base + h.payload_offset, "payload address", k);
    check(top_->cand_length_o == h.payload_length, "payload length", k);
    check(top_->cand_block_crc_o == h.block_crc, "block crc", k);
    check(top_->cand_state_o == crc32c_update(0xffffffffu, masked, 64), "header state", k);
    bool next_valid = false;
    uint64_t next_base = 0;
    if (k + 1 < job.block_count && header_valid(k + 1)) {
      uint8_t next[64];
      seen.read(dir + 64ull * (k + 1), 64, next);
      uint64_t addr = dir + 64ull * (k + 1);
      bool error = faults.bad_beats.count(addr) || faults.bad_beats.count(addr + 32) ||
                   faults.reread_bad_beats.count(addr) || faults.reread_bad_beats.count(addr + 32);
      Header n = read_header(next);
      if (!error && n.header_crc == header_crc(next) && n.base_time > h.base_time) {
        next_valid = true;
        next_base = n.base_time;
      }
    }
    check(top_->cand_next_valid_o == next_valid, "next valid", k, top_->cand_next_valid_o);
    if (next_valid) check(top_->cand_next_base_o == next_base, "next base", k);

    // the next base is trusted when its block passed every directory-pass check, or there is none
    bool trusted = k + 1 == job.block_count;
    if (next_valid) {
      uint8_t s = expected.status[k + 1];
      trusted = !(s >= kStatusDirReadError && s <= kStatusLayout);
    }
    check(top_->cand_next_trusted_o == trusted, "next trusted", k, top_->cand_next_trusted_o);
  }

  void random_predicate(std::mt19937_64& rng, Job& job, const Archive& archive) {
    job.term_count = rng() % 4;
    job.product_count = 1 + rng() % 3;
    for (int p = 0; p < 8; ++p) job.products[p] = Product{};
    for (int t = 0; t < 8; ++t) job.terms[t] = Term{};
    size_t n = archive.headers.size();
    for (unsigned t = 0; t < job.term_count; ++t) {
      const Header& a = archive.headers[rng() % n];
      const Header& b = archive.headers[rng() % n];
      Term& term = job.terms[t];
      term.kind = rng() % 3;
      if (term.kind == kTermTime) {
        term.low = std::min(a.base_time, b.base_time);
        term.high = std::max(a.base_time, b.base_time) + rng() % 5000;
      } else if (term.kind == kTermQuality) {
        term.low = rng() % 200;
        term.high = std::min<uint64_t>(255, term.low + rng() % 80);
      } else {
        term.low = a.min_value;
        term.high = b.max_value;
        if (value_key(job.value_int, uint32_t(term.low)) > value_key(job.value_int, uint32_t(term.high))) {
          std::swap(term.low, term.high);
        }
      }
      if (rng() % 8 == 0) std::swap(term.low, term.high);
    }
    for (unsigned p = 0; p < job.product_count; ++p) {
      uint8_t mask = job.term_count ? uint8_t(rng() & ((1u << job.term_count) - 1)) : 0;
      job.products[p].use_mask = mask;
      job.products[p].negate_mask = uint8_t(rng() & mask);
    }
  }

  Vtb_dir_scan* top_;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  Bench bench(&context);
  bench.reset();
  std::mt19937_64 rng(seed);
  std::vector<Scenario> scenarios = {
      {seed * 100 + 1, 40, false, false, 0, 0, 0, false, -1, true},
      {seed * 100 + 2, 300, true, false, 0, 0, 0, false, -1, false},
      {seed * 100 + 3, 300, false, false, 12, 0, 0, false, -1, false},
      {seed * 100 + 4, 300, true, false, 12, 6, 0, false, -1, true},
      {seed * 100 + 5, 600, false, false, 20, 8, 6, false, -1, false},
      {seed * 100 + 6, 300, true, true, 6, 2, 2, false, -1, false},
      {seed * 100 + 7, 300, false, false, 0, 0, 4, true, -1, false},
      {seed * 100 + 8, 1, false, false, 0, 0, 0, false, -1, false},
      {seed * 100 + 9, 257, true, false, 3, 0, 0, false, -1, true},
  };
  for (int i = 0; i < 12; ++i) {
    scenarios.push_back({seed * 100 + 20 + i, uint32_t(1 + rng() % 700), bool(rng() & 1), bool(rng() & 1),
                         int(rng() % 15), int(rng() % 6), int(rng() % 4), bool(rng() % 3 == 0), -1,
                         bool(rng() & 1)});
  }
  for (int i = 0; i < 16; ++i) {
    scenarios.push_back({seed * 100 + 40 + i, uint32_t(50 + rng() % 400), bool(rng() & 1), bool(rng() & 1),
                         int(rng() % 10), int(rng() % 4), 0, false, int(rng() % 900), bool(rng() & 1)});
  }
  for (int i = 0; i < 6; ++i) {
    Scenario reset_case{seed * 100 + 60 + i, uint32_t(100 + rng() % 300), bool(rng() & 1), bool(rng() & 1),
                        int(rng() % 8), int(rng() % 3), 0, false, -1, bool(rng() & 1)};
    reset_case.reset_at = int(rng() % 1500);
    scenarios.push_back(reset_case);
    reset_case.reset_at = -1;
    reset_case.seed += 1000;
    scenarios.push_back(reset_case);
  }
  for (const Scenario& sc : scenarios) bench.run(sc);
  std::printf("dir_scan: %d checks, %d failed\n", g_checks, g_failed);
#if VM_COVERAGE
  context.coveragep()->write(context.commandArgsPlusMatch("covfile=") [0]
                                 ? context.commandArgsPlusMatch("covfile=") + 9
                                 : "coverage.dat");
#endif
  return g_failed == 0 ? 0 : 1;
}
