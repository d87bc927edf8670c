#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "Vtb_window_split.h"
#include "verilated.h"

namespace {

constexpr int kMaxEdges = 16;
constexpr int kEdgeBits = 33;
constexpr uint8_t kKindRun = 0;
constexpr uint8_t kKindSamples = 1;
constexpr uint8_t kKindEnd = 2;
constexpr uint8_t kKindLinear = 3;
constexpr uint8_t kStatusOk = 0x01;
constexpr uint8_t kStatusJoinWindows = 0x29;
constexpr uint8_t kStatusWatchdog = 0x48;
constexpr int kLines = 16;
constexpr int kBlocksAhead = 6;
// cycles after a block's last beat by which its windows are in the splitter's view
constexpr uint64_t kSettle = 16;
constexpr uint64_t kWatchdogCycles = 5000;

struct Elem {
  uint8_t kind = kKindRun;
  uint32_t count = 1;
  int32_t value0 = 0;
  int32_t value1 = 0;
  int32_t slope = 0;
  bool crossing = false;
  uint64_t time = 0;
  uint64_t step = 1;
  uint8_t quality = 0;
  uint8_t status = 0;
  uint32_t offset = 0;
  uint16_t bucket_pos = 0;
  uint64_t bucket_low = 0;
  uint8_t bucket_high = 0;
  uint8_t in_window = 3;
};

struct Window {
  uint64_t start = 0;
  uint64_t end = 0;
};

struct Block {
  std::vector<Window> windows;
  uint64_t base = 0;
  bool odd = false;
  std::set<int> error_lines;
  // lines from here on are fillers, as after the block timed out
  int filler_from = -1;
  bool bad = false;
  // windows the end element uses, and the block's position among the blocks with windows
  size_t used = 0;
  // the windows as the queue hands them on, bad and filler windows emptied at the last end
  std::vector<Window> kept;
  std::vector<uint64_t> edges;
  int position = 0;
  std::vector<Elem> elems;
  uint64_t info_cycle = 0;
  uint64_t beats_done_cycle = 0;
  // memory holds the block's beats from this line for this many cycles
  int hold_from = -1;
  uint64_t hold_cycles = 0;
  // the range is not sent, so the lane does not take the block, before this cycle of the job
  uint64_t info_not_before = 0;
  // timed out in the splitter, with JOIN_WINDOWS kept when a bad window was used before
  bool expired = false;
  bool bad_at_cut = false;
  bool skipped = false;
  uint64_t most_wait = 0;
  bool info_sent = false;
  bool beats_sent = false;
  int lines() const {
    return windows.empty() ? 0 : (static_cast<int>(odd) + static_cast<int>(windows.size()) + 1) / 2;
  }
  int line_of(size_t window) const { return (static_cast<int>(window) + static_cast<int>(odd)) / 2; }
};

struct Beat {
  uint32_t data[8];
  bool read_error;
  bool filler;
  bool first;
  bool last;
  int block;
  uint64_t hold;
};

struct Outstanding {
  Elem elem;
  int block = 0;
  bool faulty = false;
  std::vector<Elem> parts;
  size_t got = 0;
  // an element of a block that timed out before it was out, checked for its samples only
  bool relaxed = false;
  uint64_t got_count = 0;
};

// what the watchdog saw in one cycle, and the count and stop of one block number
struct WaitSample {
  bool payload = false;
  bool window = false;
  uint32_t window_number = 0;
  bool start = false;
  uint32_t number = 0;
};

struct WaitCount {
  uint64_t count = 0;
  bool stopped = false;
  uint64_t most = 0;
};

uint64_t last_time(const Elem& elem) { return elem.time + static_cast<uint64_t>(elem.count - 1) * elem.step; }

int32_t wrap(int64_t value) { return static_cast<int32_t>(static_cast<uint32_t>(static_cast<uint64_t>(value))); }

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : top_(new Vtb_window_split(context)), rng_(seed) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, int64_t detail = 0) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 30) {
        std::printf("FAIL cycle %llu: %s (%lld)\n", static_cast<unsigned long long>(cycle_), what,
                    static_cast<long long>(detail));
      }
    }
  }

  uint64_t random(uint64_t limit) { return limit == 0 ? 0 : rng_() % limit; }
  int64_t random_range(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(random(static_cast<uint64_t>(high - low) + 1));
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->flush_i = 0;
    top_->join_i = 1;
    top_->elem_valid_i = 0;
    top_->out_ready_i = 0;
    top_->block_valid_i = 0;
    top_->beat_valid_i = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
  }

  // ---------------------------------------------------------------- reference

  // samples inside some window: start <= t < end, over windows sorted and apart
  static bool inside(const std::vector<Window>& windows, uint64_t time) {
    for (const Window& window : windows) {
      if (window.start <= time && time < window.end) return true;
      if (window.start > time) break;
    }
    return false;
  }

  // window edges at or below a time, starts and ends alike
  static size_t edges_upto(const std::vector<uint64_t>& edges, uint64_t time) {
    return static_cast<size_t>(std::upper_bound(edges.begin(), edges.end(), time) - edges.begin());
  }

  static std::vector<uint64_t> edge_list(const std::vector<Window>& windows) {
    std::vector<uint64_t> edges;
    for (const Window& window : windows) {
      edges.push_back(window.start);
      edges.push_back(window.end);
    }
    std::sort(edges.begin(), edges.end());
    return edges;
  }

  bool value_crossing(int64_t first, int64_t last) const {
    const int64_t low = std::min(first, last);
    const int64_t high = std::max(first, last);
    for (int64_t edge : value_edges_) {
      if (low < edge && edge <= high) return true;
    }
    return false;
  }

  // A run or linear segment ends a part before every sample k for which some window edge lies
  // after sample k - 1 and at or before sample k. Each part takes its window bit from its own
  // first sample.
  std::vector<Elem> reference_parts(const Elem& elem, const std::vector<Window>& windows) const {
    return reference_parts(elem, windows, edge_list(windows));
  }

  std::vector<Elem> reference_parts(const Elem& elem, const std::vector<Window>& windows,
                                    const std::vector<uint64_t>& edges) const {
    std::vector<Elem> parts;
    if (elem.kind == kKindEnd) {
      parts.push_back(elem);
      return parts;
    }
    if (elem.kind == kKindSamples) {
      const bool first_in = inside(windows, elem.time);
      if (elem.count == 1) {
        Elem part = elem;
        part.in_window = first_in ? 3 : 0;
        parts.push_back(part);
        return parts;
      }
      const uint64_t second = elem.time + elem.step;
      const Window* current = nullptr;
      for (const Window& window : windows) {
        if (window.end > elem.time) {
          current = &window;
          break;
        }
      }
      const bool second_in = inside(windows, second);
      if (current != nullptr && second >= current->end) {
        Elem part = elem;
        part.count = 1;
        part.value1 = elem.value0;
        part.in_window = first_in ? 3 : 0;
        parts.push_back(part);
        part.time = second;
        part.value0 = elem.value1;
        part.value1 = elem.value1;
        part.in_window = second_in ? 3 : 0;
        parts.push_back(part);
      } else {
        Elem part = elem;
        part.in_window = static_cast<uint8_t>((first_in ? 1 : 0) | (second_in ? 2 : 0));
        parts.push_back(part);
      }
      return parts;
    }
    std::vector<uint32_t> starts{0};
    if (edges_upto(edges, last_time(elem)) != edges_upto(edges, elem.time)) {
      size_t below = edges_upto(edges, elem.time);
      for (uint32_t index = 1; index < elem.count; ++index) {
        const size_t here = edges_upto(edges, elem.time + static_cast<uint64_t>(index) * elem.step);
        if (here != below) starts.push_back(index);
        below = here;
      }
    }
    for (size_t p = 0; p < starts.size(); ++p) {
      const uint32_t begin = starts[p];
      const uint32_t end = p + 1 < starts.size() ? starts[p + 1] : elem.count;
      Elem part = elem;
      part.count = end - begin;
      part.time = elem.time + static_cast<uint64_t>(begin) * elem.step;
      part.in_window = inside(windows, part.time) ? 3 : 0;
      if (elem.kind == kKindLinear) {
        part.value0 = wrap(static_cast<int64_t>(elem.value0) + static_cast<int64_t>(begin) * elem.slope);
        part.value1 = wrap(static_cast<int64_t>(elem.value0) + static_cast<int64_t>(end - 1) * elem.slope);
        part.crossing = value_crossing(part.value0, part.value1);
      }
      parts.push_back(part);
    }
    return parts;
  }

  // The end element uses the windows up to the first that starts at or after the end of the
  // block's last sample, or at or after its base when it has none. A used window that is empty,
  // goes back in time or sits in a bad beat flags the block, and is seen as an empty window at
  // the last end. The windows of filler lines are emptied in the same way but never flag it.
  // Parts are cut by these kept windows, which the queue forms for every window of the block.
  static void window_use(Block& block) {
    unsigned __int128 end = block.base;
    bool seen = false;
    for (const Elem& elem : block.elems) {
      if (elem.kind == kKindEnd) continue;
      end = static_cast<unsigned __int128>(last_time(elem)) + elem.step;
      seen = true;
    }
    block.bad = false;
    block.used = block.windows.size();
    block.kept.clear();
    bool using_windows = true;
    uint64_t previous = 0;
    for (size_t i = 0; i < block.windows.size(); ++i) {
      const int line = block.line_of(i);
      const bool filler = block.filler_from >= 0 && line >= block.filler_from;
      const Window raw = filler ? Window{0, 0} : block.windows[i];
      const bool fault = !filler && (block.error_lines.count(line) != 0 || raw.end <= raw.start || raw.start < previous);
      const Window kept = (filler || fault) ? Window{previous, previous} : raw;
      block.kept.push_back(kept);
      previous = kept.end;
      if (!using_windows) continue;
      block.bad = block.bad || fault;
      if (seen ? kept.start >= end : raw.start >= block.base) {
        block.used = i + 1;
        using_windows = false;
      }
    }
    block.edges = edge_list(block.kept);
  }

  // the end element, with the status and offset of a flagged block replaced
  static Elem end_part(const Elem& elem, const Block& block) {
    Elem part = elem;
    if (block.bad) {
      part.status = kStatusJoinWindows;
      part.offset = 0;
    }
    return part;
  }

  // ---------------------------------------------------------------- stimulus

  void random_value_edges() {
    value_edges_.clear();
    std::set<int64_t> chosen;
    const int count = static_cast<int>(random(kMaxEdges + 1));
    for (int i = 0; i < count; ++i) chosen.insert(random_range(-3000, 3000));
    value_edges_.assign(chosen.begin(), chosen.end());
  }

  Elem common(uint8_t kind, uint64_t time, uint64_t step) {
    Elem elem;
    elem.kind = kind;
    elem.time = time;
    elem.step = step;
    elem.quality = static_cast<uint8_t>(rng_());
    elem.bucket_pos = static_cast<uint16_t>(random(1u << 11));
    elem.bucket_low = rng_();
    elem.bucket_high = static_cast<uint8_t>(random(2));
    elem.value0 = static_cast<int32_t>(random_range(-4000, 4000));
    elem.value1 = static_cast<int32_t>(rng_());
    return elem;
  }

  // elements of one block in time order, with steps changing now and then
  std::vector<Elem> random_elements(uint64_t start, int count, int style) {
    std::vector<Elem> elems;
    uint64_t time = start;
    uint64_t step = random(4) == 0 ? 1 + random(5) : 1 + random(style == 2 ? 50 : 1000);
    for (int i = 0; i < count; ++i) {
      if (random(12) == 0) step = 1 + random(random(3) == 0 ? 100000 : 300);
      const int choice = static_cast<int>(random(10));
      Elem elem;
      if (choice < 3) {
        elem = common(kKindRun, time, step);
        elem.count = random(30) == 0 ? 1 + static_cast<uint32_t>(random(65535)) : 1 + static_cast<uint32_t>(random(300));
      } else if (choice < 4) {
        // a repeat string of an xor group travels as a run
        elem = common(kKindRun, time, step);
        elem.count = 1 + static_cast<uint32_t>(random(256));
      } else if (choice < 6) {
        elem = common(kKindSamples, time, step);
        elem.count = 1 + static_cast<uint32_t>(random(2));
        elem.value1 = static_cast<int32_t>(random_range(-4000, 4000));
      } else if (choice < 7) {
        // a single xor code
        elem = common(kKindSamples, time, step);
        elem.count = 1;
      } else {
        elem = common(kKindLinear, time, step);
        elem.count = random(20) == 0 ? 1 + static_cast<uint32_t>(random(65535)) : 1 + static_cast<uint32_t>(random(300));
        int64_t slope = random(5) == 0 ? 0 : random_range(-40, 40);
        if (elem.count > 1000) slope = random_range(-1, 1);
        const int64_t first = random_range(-4000, 4000);
        elem.slope = static_cast<int32_t>(slope);
        elem.value0 = static_cast<int32_t>(first);
        elem.value1 = static_cast<int32_t>(first + slope * static_cast<int64_t>(elem.count - 1));
        elem.crossing = value_crossing(elem.value0, elem.value1);
      }
      elems.push_back(elem);
      time = last_time(elem) + step + (random(8) == 0 ? random(3 * step) : 0);
    }
    return elems;
  }

  std::vector<uint64_t> sample_times(const std::vector<Elem>& elems, size_t limit) {
    std::vector<uint64_t> times;
    for (const Elem& elem : elems) {
      const uint32_t take = std::min<uint32_t>(elem.count, 8);
      for (uint32_t i = 0; i < take; ++i) times.push_back(elem.time + static_cast<uint64_t>(random(elem.count)) * elem.step);
      if (times.size() > limit) break;
    }
    std::sort(times.begin(), times.end());
    return times;
  }

  // windows sorted and apart, built from points on the block's time line
  std::vector<Window> windows_from(std::vector<uint64_t> points) {
    std::sort(points.begin(), points.end());
    points.erase(std::unique(points.begin(), points.end()), points.end());
    std::vector<Window> windows;
    for (size_t i = 0; i + 1 < points.size(); i += 2) {
      // adjacent windows now and then, end of one at the start of the next
      if (!windows.empty() && random(6) == 0 && windows.back().end < points[i + 1]) {
        windows.push_back({windows.back().end, points[i + 1]});
      } else {
        windows.push_back({points[i], points[i + 1]});
      }
    }
    return windows;
  }

  std::vector<Window> random_windows(const std::vector<Elem>& elems, int style) {
    const uint64_t begin = elems.front().time;
    const Elem& last = elems[elems.size() - 2];
    const uint64_t end = last_time(last) + last.step;
    const uint64_t span = end - begin + 1;
    std::vector<uint64_t> points;
    switch (style) {
      case 0:
        return {};
      case 1: {
        // a few long windows
        const int count = 1 + static_cast<int>(random(4));
        for (int i = 0; i < 2 * count; ++i) points.push_back(begin - span / 4 + random(span + span / 2));
        break;
      }
      case 2: {
        // many windows shorter than one step, most between two samples
        const int count = 5 + static_cast<int>(random(80));
        uint64_t at = begin - random(20);
        for (int i = 0; i < count; ++i) {
          at += 1 + random(span / count + 1);
          const uint64_t length = 1 + random(std::max<uint64_t>(1, elems[random(elems.size() - 1)].step - 1));
          points.push_back(at);
          points.push_back(at + length);
          at += length;
        }
        break;
      }
      case 3: {
        // edges exactly on samples, and one sample past them
        std::vector<uint64_t> times = sample_times(elems, 60);
        for (uint64_t time : times) points.push_back(random(4) == 0 ? time + 1 : time);
        break;
      }
      case 4: {
        // windows far apart, some before and after the block
        const int count = 1 + static_cast<int>(random(6));
        for (int i = 0; i < count; ++i) {
          const uint64_t at = begin - span * 2 + random(span * 5);
          points.push_back(at);
          points.push_back(at + 1 + random(span / 8 + 1));
        }
        break;
      }
      case 5: {
        // windows inside and many after the last sample, drained at the end element
        std::vector<uint64_t> times = sample_times(elems, 10);
        for (uint64_t time : times) points.push_back(time);
        const int after = 10 + static_cast<int>(random(60));
        uint64_t at = end + random(100);
        for (int i = 0; i < after; ++i) {
          points.push_back(at);
          at += 1 + random(50);
          points.push_back(at);
          at += 1 + random(50);
        }
        break;
      }
      default: {
        std::vector<uint64_t> times = sample_times(elems, 30);
        for (uint64_t time : times) points.push_back(time + random_range(-2, 2));
        for (int i = 0; i < 6; ++i) points.push_back(begin + random(span));
      }
    }
    return windows_from(points);
  }

  Block random_block(uint64_t& time, int style) {
    Block block;
    block.base = time;
    int count = 1 + static_cast<int>(random(40));
    if (random(10) == 0) count = 0;
    std::vector<Elem> elems = random_elements(time, count, style);
    Elem end = common(kKindEnd, 0, 0);
    end.count = static_cast<uint32_t>(random(1u << 16));
    end.status = static_cast<uint8_t>(random(2) ? 0x01 : 0x30 + random(12));
    end.offset = static_cast<uint32_t>(random(1u << 17));
    end.value0 = 0;
    end.value1 = 0;
    elems.push_back(end);
    if (elems.size() > 1) {
      block.windows = random_windows(elems, style);
      const Elem& last = elems[elems.size() - 2];
      time = last_time(last) + last.step + random(1000);
    } else {
      std::vector<uint64_t> points;
      for (int i = 0; i < 2 * static_cast<int>(random(5)); ++i) points.push_back(time - 500 + random(1500));
      block.windows = windows_from(points);
    }
    block.odd = random(2);
    // faults: an empty window, one going back in time, a bad beat
    if (!block.windows.empty() && random(8) == 0) {
      const size_t at = random(block.windows.size());
      switch (random(3)) {
        case 0: block.windows[at].end = block.windows[at].start - random(2); break;
        case 1:
          if (at > 0) {
            block.windows[at].start = block.windows[at - 1].end - 1 - random(5);
          } else {
            block.windows[at].end = block.windows[at].start;
          }
          break;
        default: block.error_lines.insert(static_cast<int>(random(block.lines())));
      }
    }
    // a timed-out block, whose window read the read dma finishes with fillers
    if (block.lines() > 0 && random(12) == 0) {
      block.filler_from = static_cast<int>(random(block.lines()));
    }
    block.elems = elems;
    if (block.filler_from >= 0) block.elems.back().status = 0x48;
    window_use(block);
    return block;
  }

  // ---------------------------------------------------------------- driving

  void new_job(bool join) {
    top_->flush_i = 1;
    top_->join_i = join;
    top_->elem_valid_i = 0;
    top_->block_valid_i = 0;
    top_->beat_valid_i = 0;
    random_value_edges();
    set_value_edges();
    top_->eval();
    if (top_->in_flight_o) ++flush_in_flight_;
    tick();
    top_->flush_i = 0;
    join_ = join;
    // one job in four gets its window beats slowly, so that ends often wait for the next window
    slow_beats_ = random(4) == 0;
    job_start_ = cycle_;
    wait_counts_.clear();
    pulses_.clear();
    last_due_ = 0;
    previous_ = WaitSample();
    decoding_ = 0;
    expired_seen_ = false;
    hold_start_ = 0;
    payload_from_ = 0;
    payload_until_ = 0;
    blocks_.clear();
    beats_.clear();
    outstanding_.clear();
    next_info_ = 0;
    next_elem_block_ = 0;
    next_elem_ = 0;
    blocks_ended_ = 0;
    credit_ = kLines;
    token_block_ = 0;
    tokens_ = 0;
    positions_ = 0;
    // a drop just before the job start loses its skip, which the read dma's own start clears
    if (skip_block_ >= 0) ++flushed_drops_;
    skip_block_ = -1;
    ++flushes_;
  }

  void add_block(const Block& block) {
    const int index = static_cast<int>(blocks_.size());
    blocks_.push_back(block);
    Block& added = blocks_.back();
    added.position = positions_;
    if (!added.windows.empty()) ++positions_;
    const int lines = added.lines();
    for (int line = 0; line < lines; ++line) {
      Beat beat;
      for (uint32_t& word : beat.data) word = static_cast<uint32_t>(rng_());
      for (int half = 0; half < 2; ++half) {
        const int window = 2 * line + half - static_cast<int>(added.odd);
        if (window < 0 || window >= static_cast<int>(added.windows.size())) continue;
        const Window& w = added.windows[window];
        beat.data[4 * half + 0] = static_cast<uint32_t>(w.start);
        beat.data[4 * half + 1] = static_cast<uint32_t>(w.start >> 32);
        beat.data[4 * half + 2] = static_cast<uint32_t>(w.end);
        beat.data[4 * half + 3] = static_cast<uint32_t>(w.end >> 32);
      }
      beat.filler = added.filler_from >= 0 && line >= added.filler_from;
      if (beat.filler) {
        for (uint32_t& word : beat.data) word = 0;
      }
      beat.read_error = !beat.filler && added.error_lines.count(line) != 0;
      beat.first = line == 0;
      beat.last = line == lines - 1;
      beat.block = index;
      beat.hold = line == added.hold_from ? added.hold_cycles : 0;
      beats_.push_back(beat);
    }
    if (lines == 0) added.beats_sent = true;
  }

  void set_value_edges() {
    uint32_t valid = 0;
    for (int j = 0; j < kMaxEdges; ++j) {
      uint64_t value = rng_();
      if (j < static_cast<int>(value_edges_.size())) {
        value = static_cast<uint64_t>(value_edges_[j]);
        valid |= 1u << j;
      }
      set_bits(top_->value_edge_i.data(), j * kEdgeBits, kEdgeBits, value);
    }
    top_->value_edge_valid_i = valid;
  }

  bool busy() const { return next_elem_block_ < static_cast<int>(blocks_.size()) || !outstanding_.empty(); }

  // gap_percent: idle input cycles, ready_percent: output ready, flush_per_mille: job starts
  void run(int gap_percent, int ready_percent, int flush_per_mille = 0) {
    uint64_t quiet = 0;
    while (busy()) {
      if (flush_per_mille != 0 && static_cast<int>(random(1000)) < flush_per_mille) {
        new_job(join_);
        return;
      }
      if (step(gap_percent, ready_percent)) {
        quiet = 0;
      } else if (++quiet > kWatchdogCycles) {
        check(false, "watchdog: nothing moves", static_cast<int64_t>(outstanding_.size()));
        return;
      }
    }
    settle_lines();
  }

  // the beats of the last blocks, fillers after a skip included, all arrive and free their lines
  void settle_lines() {
    if (!join_) return;
    for (int cycle = 0; cycle < 200 && !(beats_.empty() && credit_ == kLines); ++cycle) step(100, 100);
    check(beats_.empty() && credit_ == kLines, "window lines not all freed at the end of a job", credit_);
  }

  // back to back with the output ready: cycles from the first element taken to the last out
  uint64_t run_stream(uint64_t& budget) {
    budget = stream_budget();
    uint64_t quiet = 0;
    uint64_t start = 0;
    while (busy()) {
      const bool moved = step(0, 100);
      if (start == 0 && !outstanding_.empty()) start = cycle_;
      if (moved) {
        quiet = 0;
      } else if (++quiet > kWatchdogCycles) {
        check(false, "watchdog in stream", static_cast<int64_t>(outstanding_.size()));
        break;
      }
    }
    const uint64_t cycles = cycle_ - start;
    settle_lines();
    return cycles;
  }

  // walker cycles of a good block by the reference: one per window popped, per edge crossed,
  // per element, two per window used at the end and one per line dropped
  uint64_t stream_budget() const {
    uint64_t budget = 0;
    for (const Block& block : blocks_) {
      const std::vector<uint64_t> edges = edge_list(block.windows);
      uint64_t reached = 0;
      bool started = false;
      auto ends_upto = [&](uint64_t time) {
        uint64_t count = 0;
        for (const Window& window : block.windows) count += window.end <= time;
        return count;
      };
      for (const Elem& elem : block.elems) {
        if (elem.kind == kKindEnd) {
          // the end decides on each window a cycle after it comes into view
          const uint64_t popped = started ? std::min<uint64_t>(ends_upto(reached), block.used) : 0;
          budget += std::max<uint64_t>(1, (started ? 2 : 1) * (block.used - popped));
          if (block.used < block.windows.size()) budget += block.lines() - block.line_of(block.used - 1);
          continue;
        }
        const uint64_t popped = started ? ends_upto(reached) : 0;
        budget += ends_upto(elem.time) - std::min(popped, ends_upto(elem.time)) + 1;
        if (elem.kind == kKindSamples && elem.count == 2) {
          const uint64_t between = ends_upto(elem.time + elem.step) - ends_upto(elem.time);
          budget += between == 0 ? 0 : between + 1;
        } else if (elem.kind != kKindSamples) {
          budget += edges_upto(edges, last_time(elem)) - edges_upto(edges, elem.time);
        }
        reached = last_time(elem);
        started = true;
      }
    }
    return budget;
  }

  const Block& block(int index) const { return blocks_[index]; }

  // cycles with nothing to send, up to a cycle of the job
  void idle_until(uint64_t cycle) {
    while (cycle_ < job_start_ + cycle) step(100, 100);
  }
  int checks() const { return checks_; }
  int failed() const { return failed_; }
  uint64_t cycles() const { return cycle_; }

  uint64_t elements_ = 0;
  uint64_t parts_ = 0;
  uint64_t cut_elements_ = 0;
  uint64_t repeated_cuts_ = 0;
  uint64_t pair_splits_ = 0;
  uint64_t faulty_parts_ = 0;
  uint64_t faulty_cut_elements_ = 0;
  uint64_t faulty_pair_splits_ = 0;
  uint64_t fault_changed_ = 0;
  uint64_t bad_blocks_ = 0;
  uint64_t timed_out_blocks_ = 0;
  uint64_t drained_ends_ = 0;
  uint64_t dropped_ends_ = 0;
  uint64_t skips_ = 0;
  uint64_t skipped_drops_ = 0;
  uint64_t late_drops_ = 0;
  uint64_t flushed_drops_ = 0;
  uint64_t waits_checked_ = 0;
  uint64_t bare_bases_ = 0;
  uint64_t fast_checked_ = 0;
  uint64_t plain_checked_ = 0;
  uint64_t flushes_ = 0;
  uint64_t flush_in_flight_ = 0;
  uint64_t backpressured_ = 0;
  uint32_t limit_ = 0;
  uint64_t payload_from_ = 0;
  uint64_t payload_until_ = 0;
  uint64_t timeouts_ = 0;
  uint64_t early_timeouts_ = 0;
  uint64_t cuts_ = 0;
  uint64_t cut_skips_ = 0;
  uint64_t counts_checked_ = 0;
  uint64_t both_waiting_ = 0;
  uint64_t relaxed_parts_ = 0;
  uint64_t expired_ends_ = 0;
  uint64_t handovers_ = 0;

  // the block with windows at a position, the newest whose range went in
  int block_at(uint32_t number) const {
    for (int b = next_info_ - 1; b >= 0; --b) {
      if (!blocks_[b].windows.empty() && static_cast<uint32_t>(blocks_[b].position & 15) == number) return b;
    }
    return -1;
  }

  // The watchdog's rule from the specification: a block's count is the length of its current
  // unbroken wait, a payload wait of the decoding block or a window wait that names the block,
  // and it times out once when the count is at or above the limit. The watchdog sees a cycle's
  // waits a cycle later and answers a cycle after that, and two timeouts of one cycle leave one
  // after the other.
  void check_watchdog() {
    // outputs against the state after the cycle before last
    const bool due = !pulses_.empty() && pulses_.front().first == cycle_;
    check(top_->timeout_o == due, "watchdog timeout differs from the model", static_cast<int64_t>(cycle_));
    if (top_->timeout_o && due) {
      check(top_->timeout_number_o == pulses_.front().second, "watchdog timeout names another block",
            top_->timeout_number_o);
      ++timeouts_;
      if (pulses_.front().second != decoding_) ++early_timeouts_;
    }
    if (due) pulses_.pop_front();
    // the counts clear a cycle after the job start
    const bool settled = cycle_ > job_start_;
    const WaitCount& decoding = wait_counts_[decoding_];
    if (settled && !decoding.stopped) {
      check(top_->decode_count_o == decoding.count, "count of the decoding block differs from the model",
            static_cast<int64_t>(top_->decode_count_o) - static_cast<int64_t>(decoding.count));
      ++counts_checked_;
    }
    int early = 0;
    for (const auto& [number, state] : wait_counts_) {
      if (!settled || number == decoding_ || state.stopped || state.count == 0) continue;
      ++early;
      check(top_->early_number_o == number && top_->early_count_o == state.count,
            "count of an earlier waiting block differs from the model", static_cast<int64_t>(state.count));
      ++counts_checked_;
    }
    check(early <= 1, "more than one earlier block waits", early);
    if (early != 0 && decoding.count != 0 && !decoding.stopped) ++both_waiting_;

    // step the model on the inputs of the cycle before
    const WaitSample r = previous_;
    std::vector<uint32_t> fired;
    if (r.start) {
      const uint32_t old = decoding_;
      WaitCount& before = wait_counts_[old];
      if (r.window && r.window_number == old) {
        ++handovers_;
      } else {
        before.count = 0;
      }
      decoding_ = r.number;
      wait_counts_[decoding_] = WaitCount();
    }
    for (auto& [number, state] : wait_counts_) {
      if (r.start && number == decoding_) continue;
      if (!state.stopped && limit_ != 0 && state.count >= limit_) {
        state.stopped = true;
        if (number == decoding_ && !r.start) {
          fired.insert(fired.begin(), number);
        } else {
          fired.push_back(number);
        }
        continue;
      }
      const bool waits = (number == decoding_ && !r.start && r.payload) || (r.window && r.window_number == number);
      if (state.stopped) continue;
      state.count = waits ? state.count + 1 : 0;
      const int block = block_at(number);
      if (block >= 0) blocks_[block].most_wait = std::max(blocks_[block].most_wait, state.count);
    }
    for (uint32_t number : fired) {
      last_due_ = std::max(last_due_ + 1, cycle_ + 1);
      pulses_.push_back({last_due_, number});
    }

    WaitSample now;
    now.payload = top_->payload_wait_i;
    now.window = top_->wait_o && top_->window_mem_wait_i;
    now.window_number = top_->walker_pos_o;
    now.start = top_->block_start_i;
    now.number = top_->block_number_i;
    previous_ = now;
  }

  // the splitter takes a timeout of its block: its elements not yet out are checked for their
  // samples only, and its end for the status that the rule gives
  void check_timeouts() {
    if (top_->expired_o && !expired_seen_) {
      const int index = block_at(top_->walker_pos_o);
      check(index >= 0 && index >= blocks_ended_, "timeout taken for a block that is not in the splitter",
            top_->walker_pos_o);
      if (index >= 0) {
        Block& block = blocks_[index];
        check(!block.expired, "block timed out twice", index);
        block.expired = true;
        block.bad_at_cut = top_->bad_o;
        for (Outstanding& entry : outstanding_) {
          if (entry.block == index && !entry.relaxed) {
            entry.relaxed = true;
            entry.got_count = 0;
            for (size_t i = 0; i < entry.got; ++i) entry.got_count += entry.parts[i].count;
          }
        }
        ++cuts_;
      }
    }
    expired_seen_ = top_->expired_o;
    if (top_->cut_skip_valid_o) {
      ++cut_skips_;
      const int index = block_at(top_->cut_skip_pos_o);
      check(index >= 0 && blocks_[index].expired, "skip of a block that did not time out", top_->cut_skip_pos_o);
      if (index >= 0) {
        blocks_[index].skipped = true;
        // memory stops holding the read, and every beat not yet sent comes as a filler
        for (Beat& beat : beats_) {
          if (beat.block != index) continue;
          beat.filler = true;
          beat.read_error = false;
          beat.hold = 0;
          for (uint32_t& word : beat.data) word = 0;
        }
        if (!beats_.empty() && beats_.front().block == index) hold_start_ = 0;
      }
    }
  }

  static Elem expired_end(const Elem& elem, const Block& block) {
    Elem part = elem;
    if (block.bad_at_cut) {
      part.status = kStatusJoinWindows;
      part.offset = 0;
    } else if (elem.status == kStatusOk) {
      part.status = kStatusWatchdog;
    }
    return part;
  }

  void take_relaxed(Outstanding& head, const Elem& got) {
    const Block& block = blocks_[head.block];
    ++relaxed_parts_;
    if (head.elem.kind == kKindEnd) {
      const Elem want = expired_end(head.elem, block);
      const bool match = same(want, got);
      check(match, "end of a timed-out block differs from the rule", got.status);
      if (!match) report(want, got);
      ++expired_ends_;
      ++blocks_ended_;
      last_end_cycle_ = cycle_;
      outstanding_.pop_front();
      return;
    }
    // parts follow each other over the element's samples, with its own step and fields
    const Elem& elem = head.elem;
    const bool fields = got.kind == elem.kind && got.step == elem.step && got.quality == elem.quality &&
                        got.bucket_pos == elem.bucket_pos && got.bucket_low == elem.bucket_low &&
                        got.bucket_high == elem.bucket_high && got.status == 0 && got.offset == 0;
    check(fields, "part of a timed-out block changes the element's fields", elem.kind);
    check(got.count != 0 && head.got_count + got.count <= elem.count, "parts of a timed-out block overrun the element",
          static_cast<int64_t>(got.count));
    check(got.time == elem.time + head.got_count * elem.step, "part of a timed-out block starts off its sample",
          static_cast<int64_t>(got.time - elem.time));
    head.got_count += got.count;
    ++head.got;
    if (head.got_count >= elem.count) outstanding_.pop_front();
  }

 private:
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  static void set_bits(uint32_t* words, int low, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      const int at = low + bit;
      const uint32_t mask = 1u << (at % 32);
      if ((value >> bit) & 1) {
        words[at / 32] |= mask;
      } else {
        words[at / 32] &= ~mask;
      }
    }
  }

  void drive(const Elem& elem) {
    top_->elem_kind_i = elem.kind;
    top_->elem_count_i = elem.count & 0xffff;
    top_->elem_value0_i = static_cast<uint32_t>(elem.value0);
    top_->elem_value1_i = static_cast<uint32_t>(elem.value1);
    top_->elem_slope_i = static_cast<uint32_t>(elem.slope);
    top_->elem_crossing_i = elem.crossing;
    top_->elem_time_i = elem.time;
    top_->elem_step_i = elem.step;
    top_->elem_last_i = elem.kind == kKindEnd ? 0 : last_time(elem);
    top_->elem_quality_i = elem.quality;
    top_->elem_status_i = elem.status;
    top_->elem_offset_i = elem.offset;
    top_->elem_bucket_pos_i = elem.bucket_pos;
    top_->elem_bucket_edge_i[0] = static_cast<uint32_t>(elem.bucket_low);
    top_->elem_bucket_edge_i[1] = static_cast<uint32_t>(elem.bucket_low >> 32);
    top_->elem_bucket_edge_i[2] = elem.bucket_high;
    top_->elem_in_window_i = 3;
  }

  Elem read_out() const {
    Elem elem;
    elem.kind = top_->out_kind_o;
    elem.count = top_->out_count_o;
    elem.value0 = static_cast<int32_t>(top_->out_value0_o);
    elem.value1 = static_cast<int32_t>(top_->out_value1_o);
    elem.slope = static_cast<int32_t>(top_->out_slope_o);
    elem.crossing = top_->out_crossing_o;
    elem.time = top_->out_time_o;
    elem.step = top_->out_step_o;
    elem.quality = top_->out_quality_o;
    elem.status = top_->out_status_o;
    elem.offset = top_->out_offset_o;
    elem.bucket_pos = top_->out_bucket_pos_o;
    elem.bucket_low = static_cast<uint64_t>(top_->out_bucket_edge_o[0]) |
                      (static_cast<uint64_t>(top_->out_bucket_edge_o[1]) << 32);
    elem.bucket_high = static_cast<uint8_t>(top_->out_bucket_edge_o[2]);
    elem.in_window = top_->out_in_window_o;
    return elem;
  }

  static bool same(const Elem& a, const Elem& b) {
    return a.kind == b.kind && a.count == b.count && a.value0 == b.value0 && a.value1 == b.value1 &&
           a.slope == b.slope && a.crossing == b.crossing && a.time == b.time && a.step == b.step &&
           a.quality == b.quality && a.status == b.status && a.offset == b.offset && a.bucket_pos == b.bucket_pos &&
           a.bucket_low == b.bucket_low && a.bucket_high == b.bucket_high && a.in_window == b.in_window;
  }

  static bool same_parts(const std::vector<Elem>& a, const std::vector<Elem>& b) {
    if (a.size() != b.size()) return false;
    for (size_t i = 0; i < a.size(); ++i) {
      if (!same(a[i], b[i])) return false;
    }
    return true;
  }

  void report(const Elem& want, const Elem& got) {
    if (failed_ > 30) return;
    std::printf("  want kind %u count %u time %llu v %d/%d x %d in %u status %02x\n", want.kind, want.count,
                static_cast<unsigned long long>(want.time), want.value0, want.value1, want.crossing,
                want.in_window, want.status);
    std::printf("  got  kind %u count %u time %llu v %d/%d x %d in %u status %02x\n", got.kind, got.count,
                static_cast<unsigned long long>(got.time), got.value0, got.value1, got.crossing, got.in_window,
                got.status);
  }

  void take_output() {
    check(!outstanding_.empty(), "output with nothing outstanding");
    if (outstanding_.empty()) return;
    Outstanding& head = outstanding_.front();
    const Elem got = read_out();
    ++parts_;
    if (!join_) {
      check(same(head.elem, got), "plain element changed", head.elem.kind);
      check(got.in_window == 3, "plain element not in window", got.in_window);
      outstanding_.pop_front();
      return;
    }
    if (head.relaxed) {
      take_relaxed(head, got);
      return;
    }
    const Elem& want = head.parts[head.got];
    const bool match = same(want, got);
    check(match, head.faulty ? "part of a flagged or timed-out block differs from the reference"
                             : "part differs from the reference",
          head.elem.kind);
    if (head.faulty) ++faulty_parts_;
    if (!match) report(want, got);
    if (!match && failed_ <= 30) {
      const Block& block = blocks_[head.block];
      std::printf("  of element time %llu last %llu step %llu in a block of %zu windows, %s, filler from line %d\n",
                  static_cast<unsigned long long>(head.elem.time),
                  static_cast<unsigned long long>(last_time(head.elem)),
                  static_cast<unsigned long long>(head.elem.step), block.windows.size(),
                  block.bad ? "flagged" : "not flagged", block.filler_from);
    }
    ++head.got;
    if (head.got != head.parts.size()) return;
    if (head.elem.kind == kKindEnd) {
      ++blocks_ended_;
      last_end_cycle_ = cycle_;
    }
    outstanding_.pop_front();
  }

  // could the element pass in the cycle it arrives: no window to pop and no edge crossed
  bool passes_at_once(const Elem& elem, const Block& block, int index) const {
    if (elem.kind == kKindEnd) return false;
    uint64_t reached = 0;
    const bool started = index > 0;
    if (started) reached = last_time(block.elems[index - 1]);
    const Window* current = nullptr;
    for (const Window& window : block.kept) {
      if (!started || window.end > reached) {
        current = &window;
        break;
      }
    }
    if (current == nullptr) return true;
    if (elem.time >= current->end) return false;
    if (elem.count == 1) return true;
    if (elem.kind == kKindSamples) return elem.time + elem.step < current->end;
    const std::vector<uint64_t>& edges = block.edges;
    return edges_upto(edges, last_time(elem)) == edges_upto(edges, elem.time);
  }

  // the queue drops the lines of an earlier block, behind that block's end, before it gives this
  // block's windows
  bool earlier_lines_settled(int index) const {
    if (cycle_ < last_end_cycle_ + kSettle) return false;
    for (int b = index - 1; b >= 0; --b) {
      const Block& earlier = blocks_[b];
      if (earlier.windows.empty()) continue;
      return earlier.beats_sent && cycle_ >= earlier.beats_done_cycle + kSettle;
    }
    return true;
  }

  // one cycle; returns whether anything moved
  bool step(int gap_percent, int ready_percent) {
    top_->flush_i = 0;
    top_->out_ready_i = static_cast<int>(random(100)) < ready_percent;

    // block ranges ahead of their elements, as the lane takes them
    top_->block_valid_i = 0;
    top_->block_start_i = 0;
    if (join_ && next_info_ < static_cast<int>(blocks_.size()) && next_info_ - blocks_ended_ < kBlocksAhead &&
        cycle_ >= job_start_ + blocks_[next_info_].info_not_before && random(3) != 0) {
      Block& block = blocks_[next_info_];
      top_->block_valid_i = 1;
      // the lane takes the block as its range goes in, so it decodes the newest block
      if (!block.windows.empty()) {
        top_->block_start_i = 1;
        top_->block_number_i = static_cast<uint32_t>(block.position & 15);
      }
      top_->block_odd_i = block.odd;
      top_->block_count_i = static_cast<uint32_t>(block.windows.size());
      top_->block_base_i = block.base;
      block.info_sent = true;
      block.info_cycle = cycle_;
      ++next_info_;
    }

    // window beats, within the line credit; slow jobs keep full speed in the rate streams and the
    // drain at a job's end
    top_->beat_valid_i = 0;
    bool held = false;
    if (!beats_.empty() && beats_.front().hold != 0) {
      if (hold_start_ == 0) hold_start_ = cycle_;
      held = cycle_ < hold_start_ + beats_.front().hold;
      if (!held) {
        beats_.front().hold = 0;
        hold_start_ = 0;
      }
    }
    if (join_ && !held && !beats_.empty() && credit_ > 0 && beats_.front().block < next_info_ + 1 &&
        static_cast<int>(random(100)) >= gap_percent / 2 &&
        (!slow_beats_ || gap_percent == 0 || gap_percent == 100 || random(100) < 5)) {
      const Beat& beat = beats_.front();
      top_->beat_valid_i = 1;
      for (int w = 0; w < 8; ++w) top_->beat_data_i[w] = beat.data[w];
      top_->beat_read_error_i = beat.read_error;
      top_->beat_filler_i = beat.filler;
      top_->beat_first_i = beat.first;
      top_->beat_last_i = beat.last;
      if (beat.last) {
        blocks_[beat.block].beats_sent = true;
        blocks_[beat.block].beats_done_cycle = cycle_;
      }
      --credit_;
      beats_.pop_front();
    }

    // elements of blocks whose range is in
    const bool have = next_elem_block_ < static_cast<int>(blocks_.size()) &&
                      (!join_ || blocks_[next_elem_block_].info_sent);
    const bool offer = have && static_cast<int>(random(100)) >= gap_percent;
    top_->elem_valid_i = offer;
    if (offer) {
      drive(blocks_[next_elem_block_].elems[next_elem_]);
    } else {
      Elem noise = common(static_cast<uint8_t>(random(4)), rng_(), rng_());
      noise.count = static_cast<uint32_t>(random(65536));
      drive(noise);
    }
    top_->limit_i = limit_;
    top_->payload_wait_i = cycle_ >= job_start_ + payload_from_ && cycle_ < job_start_ + payload_until_ &&
                           !top_->block_start_i;
    // an awaited read is issued unless it was skipped, after which its beats come as fillers
    // and a block without windows has no read to wait for
    top_->window_mem_wait_i = token_block_ < static_cast<int>(blocks_.size()) && !blocks_[token_block_].skipped &&
                              !blocks_[token_block_].windows.empty();
    top_->eval();

    if (join_) {
      check_windows();
      check_watchdog();
      check_timeouts();
    }

    const bool accepted = offer && top_->elem_ready_o;
    const bool taken = top_->out_valid_o && top_->out_ready_i;
    if (top_->out_valid_o && !top_->out_ready_i) ++backpressured_;
    if (accepted) {
      const Block& block = blocks_[next_elem_block_];
      const Elem& elem = block.elems[next_elem_];
      Outstanding entry;
      entry.elem = elem;
      entry.block = next_elem_block_;
      const bool clean = !block.bad && block.filler_from < 0;
      entry.faulty = !clean;
      entry.relaxed = block.expired;
      if (join_) {
        if (elem.kind == kKindEnd) {
          entry.parts.push_back(end_part(elem, block));
        } else {
          entry.parts = reference_parts(elem, block.kept, block.edges);
          if (!clean && !same_parts(entry.parts, reference_parts(elem, block.windows))) ++fault_changed_;
        }
        ++elements_;
        if (elem.kind != kKindSamples && entry.parts.size() > 1) {
          ++cut_elements_;
          if (!clean) ++faulty_cut_elements_;
          const std::vector<uint64_t>& edges = block.edges;
          if (edges_upto(edges, last_time(elem)) - edges_upto(edges, elem.time) + 1 > entry.parts.size()) {
            ++repeated_cuts_;
          }
        }
        if (elem.kind == kKindSamples && entry.parts.size() == 2) {
          ++pair_splits_;
          if (!clean) ++faulty_pair_splits_;
        }
        if (elem.kind == kKindEnd && block.filler_from >= 0) ++timed_out_blocks_;
        if (elem.kind == kKindEnd && block.bad) ++bad_blocks_;
        if (elem.kind == kKindEnd && next_elem_ == 0 && !block.windows.empty()) ++bare_bases_;
        if (elem.kind == kKindEnd && clean && next_elem_ > 0) {
          const uint64_t reached = last_time(block.elems[next_elem_ - 1]);
          for (const Window& window : block.windows) {
            if (window.start > reached) {
              ++drained_ends_;
              break;
            }
          }
        }
        // with nothing in the splitter and the windows in view, an element that needs no pop
        // and crosses no edge leaves in the cycle it arrives
        const bool settled = block.info_sent && cycle_ >= block.info_cycle + kSettle &&
                             (block.windows.empty() || (block.beats_sent && cycle_ >= block.beats_done_cycle + kSettle)) &&
                             earlier_lines_settled(next_elem_block_);
        if (outstanding_.empty() && settled && !block.expired && passes_at_once(elem, block, next_elem_)) {
          check(top_->out_valid_o && same(entry.parts[0], read_out()), "no pass-through with the splitter empty",
                elem.kind);
          ++fast_checked_;
        }
      } else {
        entry.parts.push_back(elem);
        check(top_->out_valid_o, "plain element not offered in the cycle it arrives");
        ++plain_checked_;
      }
      outstanding_.push_back(entry);
      if (++next_elem_ == static_cast<int>(block.elems.size())) {
        next_elem_ = 0;
        ++next_elem_block_;
        if (!join_) ++blocks_ended_;
      }
    }
    if (taken) take_output();
    if (top_->line_free_o) ++credit_;
    check(credit_ <= kLines, "more lines freed than sent", credit_);
    tick();
    return accepted || taken;
  }

  // Windows popped per block against the model of window use, the drop after the last window
  // used, its skip of the block's window read, and the block named for a wait on windows.
  void check_windows() {
    if (top_->wait_o && token_block_ < static_cast<int>(blocks_.size()) && !blocks_[token_block_].windows.empty()) {
      check(top_->wait_pos_o == static_cast<uint32_t>(blocks_[token_block_].position & 15),
            "wait names another block than the one whose windows are awaited", top_->wait_pos_o);
      check(top_->walker_pos_o == static_cast<uint32_t>(blocks_[token_block_].position & 15),
            "splitter names another block than the one whose windows are awaited", top_->walker_pos_o);
      ++waits_checked_;
    }
    if (top_->skip_valid_o) {
      ++skips_;
      check(skip_block_ >= 0, "skip without a drop", top_->skip_pos_o);
      if (skip_block_ >= 0) {
        check(top_->skip_pos_o == static_cast<uint32_t>(blocks_[skip_block_].position & 15),
              "skip names another block's window read", top_->skip_pos_o);
        // the read dma stops reading, so the beats not yet sent come back as fillers, except
        // for a few already in flight
        int in_flight = static_cast<int>(random(3));
        for (Beat& beat : beats_) {
          if (beat.block != skip_block_ || in_flight-- > 0) continue;
          beat.filler = true;
          beat.read_error = false;
          for (uint32_t& word : beat.data) word = 0;
        }
      }
      skip_block_ = -1;
    }
    if (top_->tok_pop_o && top_->late_drop_o) ++late_drops_;
    if (!top_->tok_pop_o) return;
    check(token_block_ < static_cast<int>(blocks_.size()), "window popped past the last block");
    if (token_block_ >= static_cast<int>(blocks_.size())) return;
    const Block& block = blocks_[token_block_];
    ++tokens_;
    const bool done = top_->tok_last_o || top_->tok_drop_o;
    if (!done) return;
    if (block.windows.empty()) {
      check(tokens_ == 1 && !top_->tok_drop_o, "a block without windows takes more than one token", tokens_);
    } else if (block.expired) {
      // a block that timed out stops at the first window its end finds
      check(tokens_ <= block.windows.size(), "timed-out block takes more windows than it has",
            static_cast<int64_t>(tokens_));
      if (top_->tok_drop_o && !top_->tok_last_o) {
        ++skipped_drops_;
        skip_block_ = token_block_;
      }
    } else {
      // the drop comes with the first window after the last one used
      check(tokens_ == block.used + (top_->tok_drop_o ? 1 : 0), "windows used differ from the model",
            static_cast<int64_t>(tokens_));
      check(top_->tok_drop_o == (block.used < block.windows.size()), "drop differs from the model",
            static_cast<int64_t>(block.used));
      if (top_->tok_drop_o) ++dropped_ends_;
      if (top_->tok_drop_o && !top_->tok_last_o) {
        ++skipped_drops_;
        skip_block_ = token_block_;
      }
    }
    tokens_ = 0;
    ++token_block_;
  }

  Vtb_window_split* top_;
  std::mt19937_64 rng_;
  std::vector<int64_t> value_edges_;
  std::vector<Block> blocks_;
  std::deque<Beat> beats_;
  std::deque<Outstanding> outstanding_;
  bool join_ = true;
  bool slow_beats_ = false;
  uint64_t last_end_cycle_ = 0;
  int next_info_ = 0;
  int next_elem_block_ = 0;
  int next_elem_ = 0;
  int blocks_ended_ = 0;
  int credit_ = kLines;
  int token_block_ = 0;
  size_t tokens_ = 0;
  int positions_ = 0;
  int skip_block_ = -1;
  uint64_t job_start_ = 0;
  uint64_t hold_start_ = 0;
  std::map<uint32_t, WaitCount> wait_counts_;
  std::deque<std::pair<uint64_t, uint32_t>> pulses_;
  uint64_t last_due_ = 0;
  WaitSample previous_;
  uint32_t decoding_ = 0;
  bool expired_seen_ = false;
  uint64_t cycle_ = 0;
  int checks_ = 0;
  int failed_ = 0;
};

Elem make(uint8_t kind, uint32_t count, uint64_t time, uint64_t step) {
  Elem elem;
  elem.kind = kind;
  elem.count = count;
  elem.time = time;
  elem.step = step;
  return elem;
}

Block hand_block(std::vector<Elem> elems, std::vector<Window> windows) {
  Elem end;
  end.kind = kKindEnd;
  end.status = 0x01;
  elems.push_back(end);
  Block block;
  block.base = elems.size() > 1 ? elems.front().time : 0;
  block.elems = elems;
  block.windows = windows;
  Bench::window_use(block);
  return block;
}

Block bare_block(uint64_t base, std::vector<Window> windows) {
  Block block = hand_block({}, windows);
  block.base = base;
  Bench::window_use(block);
  return block;
}

struct Expected {
  uint32_t count;
  uint64_t time;
  uint8_t in_window;
  int32_t value0;
  int32_t value1;
};

// parts of the block's first element by the reference, against parts worked out by hand
void expect_parts(Bench& bench, const Block& block, const std::vector<Expected>& want, const char* what) {
  const std::vector<Elem> parts = bench.reference_parts(block.elems.front(), block.kept);
  bool match = parts.size() == want.size();
  for (size_t i = 0; match && i < want.size(); ++i) {
    match = parts[i].count == want[i].count && parts[i].time == want[i].time &&
            parts[i].in_window == want[i].in_window && parts[i].value0 == want[i].value0 &&
            parts[i].value1 == want[i].value1;
  }
  bench.check(match, what, static_cast<int64_t>(parts.size()));
}

void directed(Bench& bench) {
  bench.new_job(true);
  // a run across one window: out, in, out
  bench.add_block(hand_block({make(kKindRun, 10, 100, 10)}, {{125, 165}}));
  // edges exactly on samples and a window between two samples
  bench.add_block(hand_block({make(kKindRun, 10, 100, 10)}, {{130, 150}, {171, 175}, {190, 200}}));
  // a pair split by a window end, a pair whose second sample enters a window
  bench.add_block(hand_block({make(kKindSamples, 2, 100, 10), make(kKindSamples, 2, 120, 10)}, {{95, 105}, {125, 140}}));
  // windows shorter than a step, dropped cuts, and windows drained after the last element
  bench.add_block(hand_block({make(kKindRun, 5, 1000, 100)},
                             {{1010, 1011}, {1050, 1060}, {1101, 1199}, {1250, 1300}, {2000, 2001}, {3000, 3001}}));
  // a linear segment cut at a window start and end
  Elem linear = make(kKindLinear, 20, 0, 3);
  linear.value0 = 100;
  linear.slope = -7;
  linear.value1 = 100 - 7 * 19;
  linear.crossing = bench.value_crossing(linear.value0, linear.value1);
  bench.add_block(hand_block({linear}, {{10, 31}}));
  // no windows at all
  bench.add_block(hand_block({make(kKindRun, 3, 10, 1), make(kKindSamples, 2, 13, 1)}, {}));
  bench.run(0, 100);
  bench.run(30, 50);

  // window use ends at the end element: a run ending at 150 uses windows up to [150, 160), so a
  // bad beat past it changes nothing, and one on the last window used flags the block
  bench.new_job(true);
  const std::vector<Window> after = {{95, 105}, {120, 130}, {150, 160}, {170, 180}, {190, 200}, {210, 220}};
  Block clean = hand_block({make(kKindRun, 5, 100, 10)}, after);
  clean.error_lines = {2, 3};
  Bench::window_use(clean);
  bench.check(clean.used == 3 && !clean.bad, "directed: use ends at the window after the last sample");
  bench.add_block(clean);
  Block flagged = hand_block({make(kKindRun, 5, 100, 10)}, after);
  flagged.error_lines = {1};
  Bench::window_use(flagged);
  // both bad windows are seen empty at the last end, so the use goes on to the next window
  bench.check(flagged.used == 5 && flagged.bad, "directed: bad beat on the last window used");
  bench.add_block(flagged);
  // no sample: the base takes the place of the end, so a window that straddles the base is
  // followed by one more, and a window past the base is the only one used
  Block straddle = bare_block(500, {{490, 510}, {520, 530}, {540, 530}, {560, 570}});
  bench.check(straddle.used == 2 && !straddle.bad, "directed: bare block past a straddling window");
  bench.add_block(straddle);
  Block broken = bare_block(500, {{490, 510}, {505, 530}, {540, 550}});
  bench.check(broken.used == 2 && broken.bad, "directed: bare block with a bad second window");
  bench.add_block(broken);
  Block past = bare_block(500, {{500, 510}, {505, 530}, {540, 550}});
  bench.check(past.used == 1 && !past.bad, "directed: bare block with its first window at the base");
  bench.add_block(past);
  bench.run(0, 100);

  // parts of faulty blocks, cut by the windows as the queue hands them on
  bench.new_job(true);
  // [140, 130) is handed on as [165, 165), which cuts at 170 together with [170, 185)
  Block emptied = hand_block({make(kKindRun, 10, 100, 10)}, {{125, 165}, {140, 130}, {170, 185}});
  bench.check(emptied.used == 3 && emptied.bad, "directed: empty window in a run");
  expect_parts(bench, emptied, {{3, 100, 0, 0, 0}, {4, 130, 3, 0, 0}, {2, 170, 3, 0, 0}, {1, 190, 0, 0, 0}},
               "directed: parts of a run past an empty window");
  const Elem flagged_end = Bench::end_part(emptied.elems.back(), emptied);
  bench.check(flagged_end.status == kStatusJoinWindows && flagged_end.offset == 0,
              "directed: end of a block with an empty window");
  bench.add_block(emptied);
  // [103, 120) starts inside [90, 105) and is handed on as [105, 105), so the pair splits and
  // its second sample is out
  Block pair = hand_block({make(kKindSamples, 2, 100, 10)}, {{90, 105}, {103, 120}});
  bench.check(pair.used == 2 && pair.bad, "directed: window going back behind a pair");
  expect_parts(bench, pair, {{1, 100, 3, 0, 0}, {1, 110, 0, 0, 0}}, "directed: pair split at a window going back");
  bench.add_block(pair);
  // a read error on the first line empties both its windows at 0
  Block errored = hand_block({make(kKindRun, 5, 1000, 100)}, {{1050, 1150}, {1250, 1300}, {1350, 1500}});
  errored.error_lines = {0};
  Bench::window_use(errored);
  bench.check(errored.used == 3 && errored.bad, "directed: read error on the first line");
  expect_parts(bench, errored, {{4, 1000, 0, 0, 0}, {1, 1400, 3, 0, 0}}, "directed: parts of a run past a read error");
  bench.add_block(errored);
  // a window drained at the end that goes back flags the block and leaves the parts alone
  Block drained = hand_block({make(kKindRun, 3, 100, 10)}, {{105, 115}, {120, 140}, {135, 150}});
  bench.check(drained.used == 3 && drained.bad, "directed: window going back after the last sample");
  expect_parts(bench, drained, {{1, 100, 0, 0, 0}, {1, 110, 3, 0, 0}, {1, 120, 3, 0, 0}},
               "directed: parts of a run before a bad drained window");
  bench.add_block(drained);
  // a timed-out block with fillers from its second line, whose windows are emptied at 31
  Elem segment = make(kKindLinear, 20, 0, 3);
  segment.value0 = 100;
  segment.slope = -7;
  segment.value1 = 100 - 7 * 19;
  segment.crossing = bench.value_crossing(segment.value0, segment.value1);
  Block timed_out = hand_block({segment}, {{10, 31}, {40, 50}, {55, 60}});
  timed_out.odd = true;
  timed_out.filler_from = 1;
  timed_out.elems.back().status = 0x48;
  Bench::window_use(timed_out);
  bench.check(timed_out.used == 3 && !timed_out.bad, "directed: timed-out block");
  expect_parts(bench, timed_out, {{4, 0, 0, 100, 79}, {7, 12, 3, 72, 30}, {9, 33, 0, 23, -33}},
               "directed: parts of a segment with filler windows");
  bench.add_block(timed_out);
  bench.run(0, 100);
}

// A block whose window read memory holds, and a next block that the lane takes meanwhile
Block held_block(uint64_t hold, uint8_t status = 0x01) {
  Block block = hand_block({make(kKindRun, 40, 1000, 10)},
                           {{1005, 1015}, {1100, 1200}, {1250, 1260}, {1300, 1310}, {1350, 1360}, {1380, 1500}});
  block.elems.back().status = status;
  block.elems.back().offset = 777;
  block.hold_from = 1;
  block.hold_cycles = hold;
  return block;
}

Block next_block(uint64_t not_before) {
  Block block = hand_block({make(kKindRun, 20, 2000, 10), make(kKindSamples, 2, 2200, 10)},
                           {{2050, 2100}, {2150, 2205}, {2300, 2400}});
  block.info_not_before = not_before;
  return block;
}

void watchdog_case(Bench& bench, const char* what, uint32_t limit, Block held, Block next, uint64_t payload_from,
                   uint64_t payload_until, uint64_t timeouts, bool expired) {
  bench.new_job(true);
  bench.limit_ = limit;
  bench.payload_from_ = payload_from;
  bench.payload_until_ = payload_until;
  const uint64_t before = bench.timeouts_;
  const uint64_t cuts = bench.cuts_;
  bench.add_block(held);
  bench.add_block(next);
  bench.run(0, 100);
  bench.idle_until(payload_until + 4);
  std::printf("window_split: %s: longest wait of the held block %llu, of the next %llu, %llu timeouts\n", what,
              static_cast<unsigned long long>(bench.block(0).most_wait),
              static_cast<unsigned long long>(bench.block(1).most_wait),
              static_cast<unsigned long long>(bench.timeouts_ - before));
  bench.check(bench.timeouts_ - before == timeouts, what, static_cast<int64_t>(bench.timeouts_ - before));
  bench.check(bench.block(0).expired == expired && bench.cuts_ - cuts == (expired ? 1u : 0u), what,
              static_cast<int64_t>(bench.cuts_ - cuts));
  bench.limit_ = 0;
  bench.payload_from_ = 0;
  bench.payload_until_ = 0;
}

void watchdog_directed(Bench& bench) {
  // the next block is taken at once, so the held block waits as an earlier block only
  watchdog_case(bench, "window read held past the limit", 200, held_block(600), next_block(0), 0, 0, 1, true);
  bench.check(bench.block(1).most_wait < 20 && !bench.block(1).expired, "next block waited long or timed out");
  // the next block is taken during the wait, which moves to the earlier block's count
  const uint64_t handovers = bench.handovers_;
  watchdog_case(bench, "wait handed over at the next block", 200, held_block(600), next_block(60), 0, 0, 1, true);
  bench.check(bench.handovers_ > handovers, "no handover of a wait to the earlier block's count");
  // just below the limit nothing times out
  watchdog_case(bench, "window read held just below the limit", 200, held_block(200), next_block(0), 0, 0, 0, false);
  bench.check(bench.block(0).most_wait >= 190 && bench.block(0).most_wait < 200, "held wait not close to the limit",
              static_cast<int64_t>(bench.block(0).most_wait));
  // the decoding block waits for payload beside the earlier block's window wait
  const uint64_t both = bench.both_waiting_;
  watchdog_case(bench, "payload wait beside a window wait", 200, held_block(600), next_block(0), 40, 180, 1, true);
  bench.check(bench.both_waiting_ > both, "no cycle in which both blocks wait");
  // both reach the limit, each times out once and the splitter takes only its own block's
  watchdog_case(bench, "both blocks past the limit", 200, held_block(600), next_block(0), 40, 400, 2, true);
  // a fault found before the timeout is kept
  watchdog_case(bench, "fault kept at a timeout", 200, held_block(600, 0x33), next_block(0), 0, 0, 1, true);
  Block flagged = held_block(600);
  flagged.error_lines = {0};
  Bench::window_use(flagged);
  watchdog_case(bench, "bad window used before the timeout", 200, flagged, next_block(0), 0, 0, 1, true);
  bench.check(bench.block(0).bad_at_cut, "bad window not seen before the timeout");

  // memory holds the line after the last window used, so the end's drop waits for it
  const uint64_t late = bench.late_drops_;
  Block dropped = hand_block({make(kKindRun, 5, 100, 10)}, {{95, 105}, {160, 170}, {180, 190}, {200, 210}});
  dropped.hold_from = 1;
  dropped.hold_cycles = 50;
  watchdog_case(bench, "drop of a held line without a watchdog", 0, dropped, next_block(0), 0, 0, 0, false);
  bench.check(bench.late_drops_ > late, "no drop on a window that arrived after its end");
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 120;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (arg[0]) jobs = std::atoi(arg + 6);
  }

  Bench bench(&context, seed);
  bench.reset();
  directed(bench);
  watchdog_directed(bench);

  // random jobs: gaps, backpressure, flushes, plain jobs now and then
  for (int job = 0; job < jobs; ++job) {
    const bool join = bench.random(8) != 0;
    bench.new_job(join);
    uint64_t time = bench.random(4) == 0 ? ~0ull - (1ull << 44) : bench.random(1ull << 40);
    const int blocks = 1 + static_cast<int>(bench.random(12));
    // one join job in five runs the watchdog, with memory holding a read now and then
    const bool watchdog = join && bench.random(5) == 0;
    bench.limit_ = watchdog ? 20 + static_cast<uint32_t>(bench.random(150)) : 0;
    for (int b = 0; b < blocks; ++b) {
      Block block = bench.random_block(time, static_cast<int>(bench.random(7)));
      if (watchdog && block.lines() > 0 && bench.random(3) == 0) {
        block.hold_from = static_cast<int>(bench.random(block.lines()));
        block.hold_cycles = bench.random(2 * bench.limit_);
      }
      bench.add_block(block);
    }
    const int gap = static_cast<int>(bench.random(4)) * 20;
    const int ready = 100 - static_cast<int>(bench.random(4)) * 25;
    const int flush = bench.random(4) == 0 ? 6 : 0;
    bench.run(gap, ready, flush);
  }
  bench.limit_ = 0;

  // back to back with the output ready: the walker's count of windows, edges and elements
  uint64_t worst_over = 0;
  for (int stream = 0; stream < 30; ++stream) {
    bench.new_job(true);
    uint64_t time = bench.random(1ull << 30);
    for (int b = 0; b < 4; ++b) {
      Block block = bench.random_block(time, 1 + static_cast<int>(bench.random(6)));
      block.error_lines.clear();
      block.filler_from = -1;
      Bench::window_use(block);
      if (block.bad) continue;
      bench.add_block(block);
    }
    uint64_t budget = 0;
    const uint64_t cycles = bench.run_stream(budget);
    const uint64_t slack = 24;
    bench.check(cycles <= budget + slack, "stream slower than one step of the walker per cycle",
                static_cast<int64_t>(cycles) - static_cast<int64_t>(budget));
    worst_over = std::max<uint64_t>(worst_over, cycles > budget ? cycles - budget : 0);
  }

#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  std::printf("window_split: %llu elements, %llu parts, %llu cut elements, %llu with a dropped cut, %llu pairs split\n",
              static_cast<unsigned long long>(bench.elements_), static_cast<unsigned long long>(bench.parts_),
              static_cast<unsigned long long>(bench.cut_elements_),
              static_cast<unsigned long long>(bench.repeated_cuts_),
              static_cast<unsigned long long>(bench.pair_splits_));
  std::printf("window_split: %llu flagged blocks, %llu with filler windows, %llu ends with windows after the last sample, %llu "
              "passed at once as checked, %llu plain elements\n",
              static_cast<unsigned long long>(bench.bad_blocks_),
              static_cast<unsigned long long>(bench.timed_out_blocks_),
              static_cast<unsigned long long>(bench.drained_ends_),
              static_cast<unsigned long long>(bench.fast_checked_),
              static_cast<unsigned long long>(bench.plain_checked_));
  std::printf("window_split: %llu parts of flagged or timed-out blocks, %llu of their elements with parts changed "
              "by the faults, %llu of the cut elements and %llu of the pairs split\n",
              static_cast<unsigned long long>(bench.faulty_parts_),
              static_cast<unsigned long long>(bench.fault_changed_),
              static_cast<unsigned long long>(bench.faulty_cut_elements_),
              static_cast<unsigned long long>(bench.faulty_pair_splits_));
  std::printf("window_split: %llu ends that dropped windows, %llu of them on a later window, %llu skips, %llu waits "
              "checked, %llu blocks without samples\n",
              static_cast<unsigned long long>(bench.dropped_ends_), static_cast<unsigned long long>(bench.late_drops_),
              static_cast<unsigned long long>(bench.skips_),
              static_cast<unsigned long long>(bench.waits_checked_),
              static_cast<unsigned long long>(bench.bare_bases_));
  std::printf("window_split: %llu job starts, %llu with cuts in flight, %llu cycles held by the output, streams at "
              "most %llu cycles over the walker's count\n",
              static_cast<unsigned long long>(bench.flushes_), static_cast<unsigned long long>(bench.flush_in_flight_),
              static_cast<unsigned long long>(bench.backpressured_), static_cast<unsigned long long>(worst_over));
  std::printf("window_split: %llu timeouts, %llu of earlier blocks, %llu taken by the splitter, %llu skips of timed-out "
              "reads, %llu handovers, %llu cycles with both blocks waiting, %llu counts checked, %llu parts and %llu "
              "ends of timed-out blocks\n",
              static_cast<unsigned long long>(bench.timeouts_), static_cast<unsigned long long>(bench.early_timeouts_),
              static_cast<unsigned long long>(bench.cuts_), static_cast<unsigned long long>(bench.cut_skips_),
              static_cast<unsigned long long>(bench.handovers_), static_cast<unsigned long long>(bench.both_waiting_),
              static_cast<unsigned long long>(bench.counts_checked_), static_cast<unsigned long long>(bench.relaxed_parts_),
              static_cast<unsigned long long>(bench.expired_ends_));
  bench.check(bench.early_timeouts_ > 0, "no timeout of an earlier block");
  bench.check(bench.cut_skips_ > 0, "no skip of a timed-out read");
  bench.check(bench.expired_ends_ > 0, "no end of a timed-out block");
  bench.check(bench.cut_elements_ > 0, "no element cut");
  bench.check(bench.repeated_cuts_ > 0, "no dropped cut");
  bench.check(bench.pair_splits_ > 0, "no pair split");
  bench.check(bench.bad_blocks_ > 0, "no flagged block");
  bench.check(bench.timed_out_blocks_ > 0, "no block with filler windows");
  bench.check(bench.faulty_cut_elements_ > 0, "no element cut in a flagged or timed-out block");
  bench.check(bench.faulty_pair_splits_ > 0, "no pair split in a flagged or timed-out block");
  bench.check(bench.fault_changed_ > 0, "no part changed by a bad or filler window");
  bench.check(bench.drained_ends_ > 0, "no windows drained at an end");
  bench.check(bench.dropped_ends_ > 0, "no windows dropped after the last one used");
  bench.check(bench.late_drops_ > 0, "no drop on a window that arrived after its end");
  bench.check(bench.skips_ + bench.flushed_drops_ == bench.skipped_drops_, "a drop without its skip");
  bench.check(bench.waits_checked_ > 0, "no wait on windows checked");
  bench.check(bench.bare_bases_ > 0, "no block without samples");
  bench.check(bench.fast_checked_ > 0, "no pass-through checked");
  bench.check(bench.plain_checked_ > 0, "no plain job");
  bench.check(bench.flush_in_flight_ > 0, "no job start with cuts in flight");
  std::printf("window_split: %d checks, %d failed\n", bench.checks(), bench.failed());
  const bool passed = bench.failed() == 0 && bench.checks() > 0 && bench.parts_ > 0;
  return passed ? 0 : 1;
}
