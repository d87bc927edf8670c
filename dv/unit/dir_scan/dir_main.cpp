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

// entries that are not header-valid: 0 bad magic, 1 read error, 2 header CRC, 3 any kind
struct BadRun {
  uint32_t first;
  uint32_t count;
  int kind;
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
  std::vector<BadRun> bad_runs = {};
  // each block given the base of the other, so that it fails ORDER
  std::vector<std::pair<uint32_t, uint32_t>> order_faults = {};
  bool all_candidates = false;  // no terms, so every block that passes its checks is a candidate
  int time_from = -1;           // the only term admits times from this block's base on
};

uint64_t round_up32(uint64_t value) { return (value + 31) & ~31ull; }

struct EntryView {
  uint8_t bytes[64];
  Header header;
  bool error;
};

EntryView read_view(const Memory& mem, uint64_t dir, uint32_t k, const std::set<uint64_t>& bad,
                    const std::set<uint64_t>* more_bad) {
  EntryView view;
  uint64_t addr = dir + 64ull * k;
  mem.read(addr, 64, view.bytes);
  view.header = read_header(view.bytes);
  view.error = bad.count(addr) || bad.count(addr + 32);
  if (more_bad) view.error = view.error || more_bad->count(addr) || more_bad->count(addr + 32);
  return view;
}

// the checks up to WINDOW, whose pass makes an entry header-valid
uint8_t entry_status(const Job& job, const EntryView& view) {
  const Header& h = view.header;
  if (view.error) return kStatusDirReadError;
  if (h.magic != kBlockMagic) return kStatusBadMagic;
  if (h.header_crc != header_crc(view.bytes)) return kStatusHeaderCrc;
  if (h.tag != job.tag) return kStatusWrongTag;
  if (h.value_type != (job.value_int ? 1 : 0)) return kStatusBadValueType;
  if (h.sample_count < 1 || h.sample_count > kMaxSamples || h.payload_length < 1 ||
      h.payload_length > kMaxPayloadBytes || h.quality_low > h.quality_high ||
      value_key(job.value_int, h.min_value) > value_key(job.value_int, h.max_value)) {
    return kStatusBounds;
  }
  if ((unsigned __int128)h.payload_offset + round_up32(h.payload_length) > job.window_size) {
    return kStatusWindow;
  }
  return kStatusNone;
}

ZoneRange zone_of(const Header& h, bool has_next, uint64_t next_bound) {
  ZoneRange zone;
  zone.min_value = h.min_value;
  zone.max_value = h.max_value;
  zone.quality_low = h.quality_low;
  zone.quality_high = h.quality_high;
  zone.time_low = h.base_time;
  zone.time_high = has_next ? next_bound - 1 : ~0ull;
  return zone;
}

// what the candidate pass gives a candidate
struct Reread {
  uint8_t status = kStatusNone;
  bool next_valid = false;
  uint64_t next_base = 0;
  bool next_trusted = false;
  uint32_t follower = ~0u;
};

struct ScanExpect {
  std::vector<uint8_t> status;  // final status, kStatusNone for a block that goes on to decode
  std::vector<bool> header_valid;
  std::vector<bool> passed;  // passed every directory-pass check
  std::map<uint32_t, Reread> reread;
  std::set<uint32_t> reads;  // entries of the candidate pass
  uint32_t bad_between = 0;  // candidates whose bound came from beyond a bad header
  uint32_t far_pruned = 0;
};

// Both passes as the interface specification words them, with the next bound of block k from the
// nearest header-valid block above it, read again for every candidate below the walk limit.
ScanExpect scan_reference(const Memory& mem, const Memory& later, const Job& job, const Faults& faults) {
  const uint32_t count = job.block_count;
  const uint64_t dir = job.directory_addr;
  const uint32_t none = ~0u;
  ScanExpect out;
  out.status.assign(count, kStatusNone);
  out.header_valid.assign(count, false);
  out.passed.assign(count, false);
  std::vector<Header> headers(count);

  uint32_t last_valid = none;
  for (uint32_t k = 0; k < count; ++k) {
    EntryView view = read_view(mem, dir, k, faults.bad_beats, nullptr);
    const Header& h = view.header;
    headers[k] = h;
    uint8_t status = entry_status(job, view);
    if (status == kStatusNone) {
      out.header_valid[k] = true;
      if (last_valid != none && h.base_time <= headers[last_valid].base_time) {
        status = kStatusOrder;
      } else if (k > 0 && out.header_valid[k - 1]) {
        const Header& left = headers[k - 1];
        if (h.payload_offset != left.payload_offset + round_up32(left.payload_length)) status = kStatusLayout;
      } else {
        uint64_t floor = 0;
        if (last_valid != none) {
          floor = round_up32(headers[last_valid].payload_offset + headers[last_valid].payload_length);
        }
        if (h.payload_offset % 32 != 0 || h.payload_offset < floor) status = kStatusLayout;
      }
      last_valid = k;
    }
    out.status[k] = status;
  }

  // the directory pass bounds block k by block k + 1 only
  std::vector<bool> candidate(count, false);
  uint32_t lowest_flag = count;
  for (uint32_t k = 0; k < count; ++k) {
    if (out.status[k] != kStatusNone) {
      if (lowest_flag == count) lowest_flag = k;
      continue;
    }
    out.passed[k] = true;
    bool has_next = k + 1 < count && out.header_valid[k + 1] && headers[k + 1].base_time > headers[k].base_time;
    uint64_t bound = has_next ? headers[k + 1].base_time : 0;
    if (zone_predicate(job, zone_of(headers[k], has_next, bound)) == kFalse) {
      out.status[k] = kStatusPruned;
    } else {
      candidate[k] = true;
    }
  }

  uint32_t limit = job.abort_on_error ? lowest_flag : count;
  for (uint32_t k = 0; k < count; ++k) {
    if (!candidate[k]) continue;
    if (k >= limit) {
      out.status[k] = kStatusAborted;
      continue;
    }
    Reread result;
    EntryView view = read_view(later, dir, k, faults.bad_beats, &faults.reread_bad_beats);
    out.reads.insert(k);
    bool previous_read = k > 0 && out.reads.count(k - 1);
    uint32_t j = k + 1;
    while (j < count && !out.header_valid[j]) ++j;
    bool follower_clean = false;
    EntryView next{};
    if (j < count) {
      result.follower = j;
      out.reads.insert(j);
      next = read_view(later, dir, j, faults.bad_beats, &faults.reread_bad_beats);
      follower_clean = !next.error && next.header.header_crc == header_crc(next.bytes);
    }
    if (view.error) {
      result.status = kStatusHeaderReadError;
      out.reread[k] = result;
      out.status[k] = result.status;
      continue;
    }
    const Header& h = view.header;
    bool has_next = follower_clean && next.header.base_time > h.base_time;
    uint64_t bound = has_next ? next.header.base_time : 0;
    if (has_next && j != k + 1) ++out.bad_between;

    // ORDER and LAYOUT again only against entry k - 1 when it was read just before and is clean
    bool changed = entry_status(job, view) != kStatusNone;
    if (!changed && previous_read) {
      EntryView left = read_view(later, dir, k - 1, faults.bad_beats, &faults.reread_bad_beats);
      if (entry_status(job, left) == kStatusNone) {
        const Header& l = left.header;
        changed = h.base_time <= l.base_time ||
                  h.payload_offset != l.payload_offset + round_up32(l.payload_length);
      }
    }
    if (changed) {
      result.status = kStatusHeaderChanged;
    } else if (zone_predicate(job, zone_of(h, has_next, bound)) == kFalse) {
      // the directory pass already saw the bound of block k + 1
      result.status = has_next && j != k + 1 ? kStatusPruned : kStatusHeaderChanged;
      if (result.status == kStatusPruned) ++out.far_pruned;
    } else {
      result.next_valid = has_next;
      result.next_base = bound;
      result.next_trusted = (has_next && j == k + 1 && out.passed[j]) || k + 1 == count;
    }
    out.reread[k] = result;
    out.status[k] = result.status;
  }
  return out;
}

void spoil_entry(Memory& mem, Faults& faults, uint64_t dir, const Job& job, uint32_t k, int kind,
                 std::mt19937_64& rng) {
  uint64_t addr = dir + 64ull * k;
  uint8_t bytes[64];
  mem.read(addr, 64, bytes);
  Header h = read_header(bytes);
  if (kind == 3) kind = rng() % 7;
  switch (kind) {
    case 0: h.magic ^= 1u << (rng() % 32); break;
    case 1: faults.bad_beats.insert(addr + 32 * (rng() & 1)); return;
    case 2: bytes[0x30 + rng() % 4] ^= uint8_t(1u << (rng() % 8)); mem.write(addr, 64, bytes); return;
    case 3: h.tag ^= 0x4; break;
    case 4: h.value_type ^= 1; break;
    case 5: h.sample_count = 0; break;
    default: h.payload_offset = job.window_size; break;
  }
  write_header(bytes, h);
  store_u32(bytes + 0x30, header_crc(bytes));
  mem.write(addr, 64, bytes);
}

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
    for (const BadRun& run : sc.bad_runs) {
      for (uint32_t k = run.first; k < run.first + run.count && k < count; ++k) {
        spoil_entry(mem, faults, dir, job, k, run.kind, rng);
      }
    }
    for (const auto& fault : sc.order_faults) {
      uint8_t bytes[64];
      mem.read(dir + 64ull * fault.first, 64, bytes);
      Header h = read_header(bytes);
      h.base_time = mem.read_u64(dir + 64ull * fault.second + 8);
      write_header(bytes, h);
      store_u32(bytes + 0x30, header_crc(bytes));
      mem.write(dir + 64ull * fault.first, 64, bytes);
    }
    if (sc.all_candidates) {
      job.term_count = 0;
      job.product_count = 1;
      job.products[0] = Product{};
    }
    if (sc.time_from >= 0) {
      job.term_count = 1;
      job.product_count = 1;
      job.terms[0].kind = kTermTime;
      job.terms[0].low = archive.headers[sc.time_from].base_time;
      job.terms[0].high = ~0ull;
      job.products[0].use_mask = 1;
      job.products[0].negate_mask = 0;
    }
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

    check(descriptor_valid(job), "descriptor valid");
    ScanExpect expected = scan_reference(mem, faults.reread_memory ? later : mem, job, faults);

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
          seen_status[k] = top_->cand_status_o;
          check_candidate(job, sc.reread_change ? later : mem, expected, k);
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
        if (reads != (expected.reads.count(k) ? 1 : 0)) {
          ++wrong;
          if (wrong < 4) check(false, "candidate pass entry reads", k, reads);
        }
      }
      check(wrong == 0, "candidate pass reads exactly the specified entries", wrong);
    }
    int candidates = 0, not_valid = 0;
    for (uint32_t k = 0; k < count; ++k) {
      candidates += seen_status[k] == 0;
      not_valid += !expected.header_valid[k];
    }
    std::printf("  seed %llu: %u blocks, %d not header-valid, %d candidates, %u bounded past a bad header, "
                "%u pruned by that bound, abort %d%s, %llu cycles\n",
                (unsigned long long)sc.seed, count, not_valid, candidates, expected.bad_between,
                expected.far_pruned, sc.host_abort_at,
                clients[0].beats_delivered < 2ull * count ? " in directory pass" : "",
                (unsigned long long)(g_cycle - start));
  }

 private:
  void check_candidate(const Job& job, const Memory& seen, const ScanExpect& expected, uint32_t k) {
    uint8_t status = top_->cand_status_o;
    auto found = expected.reread.find(k);
    if (found == expected.reread.end()) {
      check(false, "candidate the reference does not have", k, expected.status[k]);
      return;
    }
    const Reread& want = found->second;
    check(status == want.status, "candidate pass status", k, status * 256 + want.status);
    if (want.status != kStatusNone) return;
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
    check(top_->cand_next_valid_o == want.next_valid, "next valid", k, want.follower);
    if (want.next_valid) check(top_->cand_next_base_o == want.next_base, "next base", k, want.follower);
    check(top_->cand_next_trusted_o == want.next_trusted, "next trusted", k, top_->cand_next_trusted_o);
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

  // bad headers between blocks, in runs across a bitmap word and a 1 KiB block of the directory, before
  // a block that fails ORDER, at the end, above the abort policy's limit, and before a bound that prunes
  auto directed = [&](uint64_t tag, uint32_t blocks, bool abort_on_error, std::vector<BadRun> runs) {
    Scenario sc{seed * 100 + tag, blocks, bool(rng() & 1), abort_on_error, 0, 0, 0, false, -1, bool(rng() & 1)};
    sc.bad_runs = runs;
    sc.all_candidates = true;
    return sc;
  };
  scenarios.push_back(directed(70, 40, false, {{10, 1, 0}, {20, 1, 1}, {30, 1, 2}}));
  scenarios.push_back(directed(71, 600, false, {{250, 281, 3}}));
  scenarios.push_back(directed(72, 700, false, {{240, 20, 0}, {600, 30, 2}}));
  Scenario order_case = directed(73, 100, false, {{50, 1, 0}, {70, 2, 1}});
  order_case.order_faults = {{51, 49}, {72, 69}};
  scenarios.push_back(order_case);
  scenarios.push_back(directed(74, 64, false, {{63, 1, 0}}));
  scenarios.push_back(directed(75, 257, false, {{256, 1, 2}}));
  scenarios.push_back(directed(76, 300, false, {{290, 10, 3}}));
  scenarios.push_back(directed(77, 700, true, {{255, 266, 0}}));
  scenarios.push_back(directed(78, 200, true, {{120, 1, 1}, {121, 30, 2}}));
  const std::vector<std::pair<int, Scenario>> pruning = {
      {150, directed(79, 300, false, {{149, 1, 0}})},
      {520, directed(80, 600, false, {{255, 265, 3}})},
      {40, directed(81, 60, false, {{39, 1, 1}})},
      {256, directed(82, 400, true, {{200, 56, 0}})},
  };
  for (auto [from, sc] : pruning) {
    sc.all_candidates = false;
    sc.time_from = from;
    scenarios.push_back(sc);
  }

  // random directories with many bad headers, some in long runs
  for (int i = 0; i < 8; ++i) {
    uint32_t blocks = uint32_t(200 + rng() % 700);
    Scenario sc{seed * 100 + 84 + i, blocks, bool(rng() & 1), bool(rng() % 3 == 0), int(blocks / 5),
                int(rng() % 6), int(rng() % 4), rng() % 4 == 0, i < 2 ? int(rng() % 1500) : -1, bool(rng() & 1)};
    for (int r = 1 + rng() % 4; r > 0; --r) {
      sc.bad_runs.push_back({uint32_t(rng() % blocks), uint32_t(1 + rng() % 300), 3});
    }
    sc.all_candidates = i % 3 == 2;
    scenarios.push_back(sc);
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
