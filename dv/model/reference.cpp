#include <algorithm>
#include <cstring>

#include "mcs_model.h"

namespace mcs {

namespace {

using u128 = unsigned __int128;

constexpr uint32_t kNoBlock = 0xFFFFFFFFu;

uint64_t round_up32(uint64_t value) { return (value + 31) & ~31ull; }

struct Entry {
  uint8_t bytes[kHeaderBytes];
  Header header;
  bool read_error;
};

Entry read_entry(const Memory& mem, const Job& job, uint32_t index, const std::set<uint64_t>& bad,
                 const std::set<uint64_t>* more_bad) {
  Entry entry;
  uint64_t addr = job.directory_addr + 64ull * index;
  mem.read(addr, kHeaderBytes, entry.bytes);
  entry.header = read_header(entry.bytes);
  entry.read_error = bad.count(addr) || bad.count(addr + 32);
  if (more_bad) entry.read_error = entry.read_error || more_bad->count(addr) || more_bad->count(addr + 32);
  return entry;
}

// what the directory pass keeps of each block
struct DirectoryState {
  std::vector<Header> headers;
  std::vector<bool> header_valid;
  std::vector<uint32_t> previous_valid;  // nearest header-valid block below, or kNoBlock
  std::vector<uint32_t> next_valid;      // nearest header-valid block above, or kNoBlock
};

// checks up to WINDOW, the ones that decide header-valid, in table order (WINDOW before ORDER)
uint8_t entry_checks(const Job& job, const Entry& entry) {
  const Header& h = entry.header;
  if (entry.read_error) return kStatusDirReadError;
  if (h.magic != kBlockMagic) return kStatusBadMagic;
  if (h.header_crc != header_crc(entry.bytes)) return kStatusHeaderCrc;
  if (h.tag != job.tag) return kStatusWrongTag;
  if (h.value_type != (job.value_int ? 1 : 0)) return kStatusBadValueType;
  if (h.sample_count < 1 || h.sample_count > kMaxSamples || h.payload_length < 1 ||
      h.payload_length > kMaxPayloadBytes || h.quality_low > h.quality_high ||
      value_key(job.value_int, h.min_value) > value_key(job.value_int, h.max_value)) {
    return kStatusBounds;
  }
  if (static_cast<u128>(h.payload_offset) + round_up32(h.payload_length) > job.window_size) return kStatusWindow;
  return kStatusNone;
}

// ORDER and LAYOUT against the directory-pass neighbours of block index
uint8_t neighbour_checks(const DirectoryState& dir, uint32_t index, const Header& h) {
  uint32_t previous = dir.previous_valid[index];
  if (previous != kNoBlock && h.base_time <= dir.headers[previous].base_time) return kStatusOrder;

  if (index > 0 && dir.header_valid[index - 1]) {
    const Header& left = dir.headers[index - 1];
    if (h.payload_offset != left.payload_offset + round_up32(left.payload_length)) return kStatusLayout;
  } else {
    uint64_t floor = 0;
    if (previous != kNoBlock) {
      const Header& left = dir.headers[previous];
      floor = round_up32(left.payload_offset + left.payload_length);
    }
    if (h.payload_offset % 32 != 0 || h.payload_offset < floor) return kStatusLayout;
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
  zone.time_high = has_next ? next_bound - 1 : kTimeMax;
  return zone;
}

struct Candidate {
  uint32_t index;
  uint8_t status = kStatusNone;
  uint32_t offset = 0;
  uint64_t fetch_bytes = 0;
  std::vector<DecodedSample> samples;
  // next bound for decoding, the entry that gives it, and whether that entry came back clean in the
  // candidate pass
  bool has_next = false;
  uint64_t next_bound = 0;
  uint32_t bound_block = kNoBlock;
  bool next_clean = false;
  // passed the candidate pass and went through the lanes, so the merge saw it as a head block
  bool decoded = false;
  Header header;
  uint8_t entry[kHeaderBytes];
};

// candidate pass of one candidate; false when it fails or its bound prunes it
bool candidate_pass(const Memory& mem, const Job& job, const Faults& faults, const DirectoryState& dir,
                    uint32_t index, Candidate& result) {
  result.index = index;
  const Memory& later = faults.reread_memory ? *faults.reread_memory : mem;

  Entry entry = read_entry(later, job, index, faults.bad_beats, &faults.reread_bad_beats);
  if (entry.read_error) {
    result.status = kStatusHeaderReadError;
    return false;
  }
  result.header = entry.header;
  std::memcpy(result.entry, entry.bytes, kHeaderBytes);
  const Header& h = entry.header;

  // the nearest entry above that the directory pass found header-valid, however far up
  uint32_t follower = dir.next_valid[index];
  if (follower != kNoBlock) {
    Entry next = read_entry(later, job, follower, faults.bad_beats, &faults.reread_bad_beats);
    result.next_clean = !next.read_error && next.header.header_crc == header_crc(next.bytes);
    // an entry that changed but still passes its crc gives its new base as the bound
    if (result.next_clean && next.header.base_time > h.base_time) {
      result.has_next = true;
      result.next_bound = next.header.base_time;
      result.bound_block = follower;
    }
  }

  if (entry_checks(job, entry) != kStatusNone || neighbour_checks(dir, index, h) != kStatusNone) {
    result.status = kStatusHeaderChanged;
    return false;
  }

  // the directory pass saw a bound from block k + 1 only, so a bound from further up can prune
  if (zone_predicate(job, zone_of(h, result.has_next, result.next_bound)) == kFalse) {
    bool far_bound = result.has_next && result.bound_block != index + 1;
    result.status = far_bound ? kStatusPruned : kStatusHeaderChanged;
    return false;
  }
  return true;
}

// payload fetch and decode of a candidate that passed the candidate pass
void fetch_and_decode(const Memory& mem, const Job& job, const Faults& faults, Candidate& result,
                      std::vector<uint32_t>& unspecified) {
  const Memory& later = faults.reread_memory ? *faults.reread_memory : mem;
  const Header& h = result.header;
  uint32_t index = result.index;
  result.decoded = true;

  // the re-read entry passed WINDOW, so the payload lies inside the window
  uint64_t fetch = round_up32(h.payload_length);
  if (static_cast<u128>(h.payload_offset) + fetch > job.window_size) model_fatal("payload past the window");
  result.fetch_bytes = fetch;
  auto held = faults.watchdog_blocks.find(index);
  if (held != faults.watchdog_blocks.end()) {
    result.status = kStatusWatchdog;
    result.offset = held->second;
    return;
  }
  uint64_t addr = job.window_base + h.payload_offset;
  // the k - 1 layout rule passes an offset that is not a multiple of 32 when block k - 1 has one
  if (addr % 32 != 0) unspecified.push_back(index);

  uint64_t first_beat = addr & ~31ull;
  uint32_t first_bad = kNoBadOffset;
  for (uint64_t beat = first_beat; beat < addr + h.payload_length; beat += 32) {
    if (faults.bad_beats.count(beat) || faults.reread_bad_beats.count(beat)) {
      first_bad = beat <= addr ? 0 : static_cast<uint32_t>(beat - addr);
      break;
    }
  }

  std::vector<uint8_t> payload(h.payload_length);
  later.read(addr, h.payload_length, payload.data());
  bool crc_ok = block_crc(result.entry, payload.data(), h.payload_length) == h.block_crc;

  BlockInfo info;
  info.base_time = h.base_time;
  info.sample_count = h.sample_count;
  info.min_value = h.min_value;
  info.max_value = h.max_value;
  info.quality_low = h.quality_low;
  info.quality_high = h.quality_high;
  info.value_int = job.value_int;
  info.has_next = result.has_next;
  info.next_bound = result.next_bound;

  DecodeResult decoded = decode_block(payload.data(), h.payload_length, info, first_bad, crc_ok);
  result.status = decoded.status;
  result.offset = decoded.offset;
  result.samples = std::move(decoded.samples);
}

void add_sample(Aggregates& a, const Job& job, const DecodedSample& sample, __int128& sum) {
  uint32_t key = value_key(job.value_int, sample.value);
  if (!a.any_match) {
    a.any_match = true;
    a.min_value = a.max_value = sample.value;
    a.first_time = sample.time;
    a.first_value = sample.value;
  } else {
    if (key < value_key(job.value_int, a.min_value)) a.min_value = sample.value;
    if (key > value_key(job.value_int, a.max_value)) a.max_value = sample.value;
  }
  a.count += 1;
  a.time_in_range += sample.step;
  a.last_time = sample.time;
  a.last_value = sample.value;
  if (job.value_int) sum += static_cast<int32_t>(sample.value);
}

void add_bucket_sample(Bucket& bucket, const Job& job, const DecodedSample& sample, uint32_t block) {
  uint32_t key = value_key(job.value_int, sample.value);
  if (bucket.count == 0 || bucket.last_block != block) {
    if (bucket.count == 0) bucket.first_block = block;
    bucket.last_block = block;
    bucket.blocks += 1;
  }
  if (bucket.count == 0) {
    bucket.min_value = bucket.max_value = sample.value;
  } else {
    if (key < value_key(job.value_int, bucket.min_value)) bucket.min_value = sample.value;
    if (key > value_key(job.value_int, bucket.max_value)) bucket.max_value = sample.value;
  }
  bucket.count += 1;
  bucket.time_in_range += sample.step;
}

// intervals, aggregates and buckets, sample by sample over the blocks that ended OK, in block order;
// in the A phase of a join a sample matches only inside a window
class Results {
 public:
  Results(const Job& job, const std::vector<Window>* windows) : job_(job), windows_(windows) {}

  // B's predicate over time, worked out from B's samples rather than from the window list
  void set_holds(std::vector<Window> holds) { holds_ = std::move(holds); }

  void add_block(uint32_t index, const std::vector<DecodedSample>& samples, Expected& expected) {
    if (previous_ok_ != kNoBlock && !samples.empty() && samples.front().time <= previous_last_time_) {
      // two OK blocks overlap in time when the block between them was not header-valid
      expected.unspecified_blocks.push_back(previous_ok_);
      expected.unspecified_blocks.push_back(index);
    }

    bool in_match = false;
    for (size_t i = 0; i < samples.size(); ++i) {
      const DecodedSample& sample = samples[i];
      bool match = sample_matches(job_, sample.value, sample.time, sample.quality) && b_holds(sample.time);
      if (match) {
        add_sample(expected.aggregates, job_, sample, sum_);
        uint32_t bucket = bucket_index(job_, sample.time);
        if (bucket != kNoBucket) add_bucket_sample(expected.buckets[bucket], job_, sample, index);
        uint64_t end = sample.time + sample.step;
        if (in_match) {
          open_.end_time = end;
          open_.count += 1;
        } else if (i == 0 && have_open_ && open_at_last_ && open_.last_block + 1 == index &&
                   open_.end_time >= sample.time) {
          // the joined interval ends where its last sample ends, even when that is earlier
          open_.end_time = end;
          open_.last_block = index;
          open_.count += 1;
        } else {
          if (have_open_) expected.intervals.push_back(open_);
          open_ = {sample.time, end, index, index, 1};
          have_open_ = true;
        }
      }
      in_match = match;
      open_at_last_ = match && i + 1 == samples.size();
    }
    if (samples.empty()) open_at_last_ = false;
    previous_ok_ = index;
    previous_last_time_ = samples.empty() ? 0 : samples.back().time;
  }

  void finish(Expected& expected) {
    if (have_open_) expected.intervals.push_back(open_);
    Aggregates& a = expected.aggregates;
    if (job_.value_int) {
      a.sum = static_cast<int64_t>(static_cast<uint64_t>(static_cast<unsigned __int128>(sum_)));
      a.sum_overflow = sum_ > INT64_MAX || sum_ < INT64_MIN;
    }
    expected.aggregates_written = true;
  }

 private:
  const Job& job_;
  // the window list must agree with the definition at every A sample the predicate passes
  bool b_holds(uint64_t time) const {
    if (!windows_) return true;
    bool held = in_windows(holds_, time);
    if (held != in_windows(*windows_, time)) model_fatal("window list and as-of definition disagree at an A sample");
    return held;
  }

  const std::vector<Window>* windows_;
  std::vector<Window> holds_;
  __int128 sum_ = 0;
  Interval open_{};
  bool have_open_ = false;
  bool open_at_last_ = false;
  uint32_t previous_ok_ = kNoBlock;
  uint64_t previous_last_time_ = 0;
};

// the A phase's view of the window list
struct WindowList {
  const std::vector<Window>* windows = nullptr;
  uint64_t join_base = 0;
  uint32_t first_bad = kNoBlock;  // first window in a beat that fails the walk's read

  uint64_t beat_of(uint32_t window) const { return (join_base + uint64_t(kWindowBytes) * window) & ~31ull; }

  // windows that hold part of the span from base to just before the next bound
  void range(uint64_t base, bool has_next, uint64_t next_bound, uint32_t& first, uint32_t& count) const {
    const std::vector<Window>& list = *windows;
    first = 0;
    while (first < list.size() && list[first].end <= base) ++first;
    count = 0;
    while (first + count < list.size() && (!has_next || list[first + count].start < next_bound)) ++count;
  }

  // settled by the windows below the first bad one: with a next bound one of them starts at or after
  // it, and without one, one of them ends after the base, since the range then runs to the list's end
  bool settled(uint64_t base, bool has_next, uint64_t next_bound) const {
    if (first_bad == kNoBlock) return true;
    for (uint32_t i = 0; i < first_bad; ++i) {
      const Window& window = (*windows)[i];
      if (has_next ? window.start >= next_bound : window.end > base) return true;
    }
    return false;
  }
};

// what one tag's pass over its directory and candidates leaves
struct Phase {
  std::vector<uint8_t> status;
  std::vector<uint32_t> offset;
  DirectoryState dir;
  std::vector<uint8_t> first_status;
  std::vector<bool> candidate;
  std::vector<Candidate> done;  // candidates that went through the candidate pass, in block order
  uint64_t payload_bytes = 0, payload_bytes_max = 0;
  uint32_t lowest_flag = kNoBlock;
  bool policy_abort = false, host_abort = false, window_read_error = false;
  std::vector<uint32_t> unspecified;
  std::vector<uint32_t> window_pruned;
  std::vector<uint32_t> bound_pruned;
};

// abort_from is a host abort when abort_is_host, and otherwise the end of a B phase that overflowed
Phase run_phase(const Memory& mem, const Job& job, const Faults& faults, uint32_t abort_from, bool abort_is_host,
                const WindowList* list, Results* results, Expected& expected) {
  Phase phase;
  const uint32_t count = job.block_count;
  phase.status.assign(count, kStatusNone);
  phase.offset.assign(count, 0);

  // directory pass
  DirectoryState& dir = phase.dir;
  dir.headers.resize(count);
  dir.header_valid.assign(count, false);
  dir.previous_valid.assign(count, kNoBlock);
  phase.first_status.assign(count, kStatusNone);
  uint32_t last_valid = kNoBlock;
  for (uint32_t k = 0; k < count; ++k) {
    Entry entry = read_entry(mem, job, k, faults.bad_beats, nullptr);
    dir.headers[k] = entry.header;
    dir.previous_valid[k] = last_valid;
    phase.first_status[k] = entry_checks(job, entry);
    if (phase.first_status[k] == kStatusNone) {
      dir.header_valid[k] = true;
      phase.first_status[k] = neighbour_checks(dir, k, entry.header);
      last_valid = k;
    }
  }
  dir.next_valid.assign(count, kNoBlock);
  for (uint32_t k = count; k-- > 1;) dir.next_valid[k - 1] = dir.header_valid[k] ? k : dir.next_valid[k];

  phase.candidate.assign(count, false);
  for (uint32_t k = 0; k < count; ++k) {
    if (phase.first_status[k] != kStatusNone) {
      phase.status[k] = phase.first_status[k];
      if (phase.lowest_flag == kNoBlock) phase.lowest_flag = k;
      continue;
    }
    const Header& h = dir.headers[k];
    bool has_next = k + 1 < count && dir.header_valid[k + 1] && dir.headers[k + 1].base_time > h.base_time;
    uint64_t next_bound = has_next ? dir.headers[k + 1].base_time : 0;
    if (zone_predicate(job, zone_of(h, has_next, next_bound)) == kFalse) {
      phase.status[k] = kStatusPruned;
    } else {
      phase.candidate[k] = true;
    }
  }

  // any flag under the abort policy gives POLICY_ABORTED, even with no candidate above it
  phase.policy_abort = job.abort_on_error && phase.lowest_flag != kNoBlock;
  uint32_t stop = job.abort_on_error ? phase.lowest_flag : kNoBlock;
  for (uint32_t k = 0; k < count; ++k) {
    if (!phase.candidate[k]) continue;
    if (k >= stop) {
      phase.status[k] = kStatusAborted;
      continue;
    }
    if (k >= abort_from) {
      phase.host_abort = true;
      phase.status[k] = kStatusAborted;
      continue;
    }
    Candidate done;
    bool passed = candidate_pass(mem, job, faults, dir, k, done);
    if (done.status == kStatusPruned) {
      // an entry that changed so that it is no longer a candidate even without a bound is HEADER_CHANGED
      // by one sentence of the candidate pass and PRUNED by another
      if (zone_predicate(job, zone_of(done.header, false, 0)) == kFalse) phase.unspecified.push_back(k);
      phase.status[k] = kStatusPruned;
      phase.bound_pruned.push_back(k);
      phase.done.push_back(done);
      continue;
    }

    // the walk stops at the first candidate that the windows below the first bad one leave open
    if (list && passed && !list->settled(done.header.base_time, done.has_next, done.next_bound)) {
      phase.window_read_error = true;
      stop = k;
      phase.status[k] = kStatusAborted;
      continue;
    }

    uint32_t first_window = 0;
    uint32_t window_count = 0;
    if (passed && list) {
      list->range(done.header.base_time, done.has_next, done.next_bound, first_window, window_count);
      if (window_count == 0) {
        phase.window_pruned.push_back(k);
        phase.status[k] = kStatusPruned;
        phase.done.push_back(done);
        continue;
      }
    }
    if (passed) fetch_and_decode(mem, job, faults, done, phase.unspecified);

    // a decoded A block reads the windows it uses again, up to the first that starts at or after the end
    // of its last sample; any fault there takes the place of the payload's status
    if (passed && list) {
      const Memory* view = faults.reread_memory;
      bool timed_out = done.status == kStatusWatchdog;
      uint64_t end = done.header.base_time;
      if (!done.samples.empty()) end = done.samples.back().time + done.samples.back().step;
      bool bad = false;
      uint64_t previous_end = 0;
      for (uint32_t i = first_window; i < first_window + window_count; ++i) {
        uint64_t beat = list->beat_of(i);
        Window window = (*list->windows)[i];
        if (view) {
          uint64_t addr = list->join_base + uint64_t(kWindowBytes) * i;
          window = {view->read_u64(addr), view->read_u64(addr + 8)};
        }
        bool fault = faults.bad_beats.count(beat) || faults.reread_bad_beats.count(beat) ||
                     window.end <= window.start || (i > first_window && window.start < previous_end);
        if (fault) {
          bad = true;
          break;
        }
        previous_end = window.end;
        // a timed-out block's last sample depends on timing, so all of its range may be checked
        if (!timed_out && window.start >= end) break;
      }
      if (bad) {
        // a timeout keeps JOIN_WINDOWS only when the window fault was found first, which timing decides
        if (timed_out) phase.unspecified.push_back(k);
        done.status = kStatusJoinWindows;
        done.offset = 0;
        done.samples.clear();
      }
    }

    phase.payload_bytes += done.fetch_bytes;
    phase.status[k] = done.status;
    phase.offset[k] = done.offset;
    if (done.status == kStatusOk) {
      if (results) results->add_block(k, done.samples, expected);
    } else if (job.abort_on_error) {
      phase.policy_abort = true;
      stop = k;
    }
    phase.done.push_back(std::move(done));
  }

  // aborted candidates that the engine may have fetched ahead of the abort; the walk fetches
  // nothing past the candidate it stops at
  phase.payload_bytes_max = phase.payload_bytes;
  for (uint32_t k = 0; k < count && !phase.window_read_error; ++k) {
    bool reachable = !job.abort_on_error || phase.lowest_flag == kNoBlock || k < phase.lowest_flag;
    if (phase.candidate[k] && phase.status[k] == kStatusAborted && reachable) {
      phase.payload_bytes_max += round_up32(dir.headers[k].payload_length);
    }
  }

  // a policy abort that the host abort overlaps has no specified code
  if (phase.host_abort && phase.policy_abort && abort_is_host) {
    for (uint32_t k = 0; k < count; ++k) {
      if (phase.status[k] == kStatusAborted) phase.unspecified.push_back(k);
    }
  }
  return phase;
}

void count_outcomes(const std::vector<uint8_t>& status, uint32_t& ok, uint32_t& pruned, uint32_t& flagged,
                    uint32_t& aborted) {
  ok = pruned = flagged = aborted = 0;
  for (uint8_t code : status) {
    if (code == kStatusOk) ++ok;
    if (code == kStatusPruned) ++pruned;
    if (code == kStatusAborted) ++aborted;
    if (status_flags(code)) ++flagged;
  }
}

void add_quarantine(Expected& expected, const std::vector<uint8_t>& status, const std::vector<uint32_t>& offset,
                    bool tag_b) {
  for (uint32_t k = 0; k < status.size(); ++k) {
    if (status_flags(status[k])) expected.qlog.push_back({status[k], k, offset[k], tag_b});
  }
}

void split_quarantine(Expected& expected, const RegConfig& regs) {
  uint64_t free_entries = 0;
  if (regs.qlog_size != 0) {
    uint64_t used = regs.qlog_tail_phase == regs.qlog_head_phase
                        ? regs.qlog_tail_index - regs.qlog_head_index
                        : regs.qlog_size - regs.qlog_head_index + regs.qlog_tail_index;
    free_entries = regs.qlog_size - used;
  }
  expected.qlog_written = static_cast<uint32_t>(std::min<uint64_t>(expected.qlog.size(), free_entries));
  expected.qlog_dropped = static_cast<uint32_t>(expected.qlog.size()) - expected.qlog_written;
}

void sort_unique(std::vector<uint32_t>& blocks) {
  std::sort(blocks.begin(), blocks.end());
  blocks.erase(std::unique(blocks.begin(), blocks.end()), blocks.end());
}

// a window of the list with the blocks that made it: the blocks of its first and last sample, and its
// writing block, during whose streaming the merge closes it (kNoBlock: at the end of the B phase)
struct TracedWindow {
  Window window;
  uint32_t first_block;
  uint32_t last_block;
  uint32_t written_in;
};

// a B block that streamed through the merge, whatever its status
struct HeadBlock {
  uint32_t index;
  bool ok;
  bool matches;  // one of its samples satisfies B's predicate
};

std::vector<TracedWindow> trace_windows(const Job& b_job, const std::vector<AsOfBlock>& blocks,
                                        const std::vector<HeadBlock>& heads) {
  std::vector<TracedWindow> raw;
  bool open = false;
  bool open_at_last = false;
  uint32_t previous = kNoBlock;
  for (size_t n = 0; n < blocks.size(); ++n) {
    const AsOfBlock& block = blocks[n];
    bool in_match = false;
    for (size_t i = 0; i < block.samples.size(); ++i) {
      const DecodedSample& sample = block.samples[i];
      bool last = i + 1 == block.samples.size();
      bool match = sample_matches(b_job, sample.value, sample.time, sample.quality);
      uint64_t end = last ? block.hold_end : sample.time + sample.step;
      if (match) {
        if (in_match) {
          raw.back().window.end = end;
          raw.back().last_block = block.index;
        } else if (i == 0 && open && open_at_last && previous + 1 == block.index &&
                   raw.back().window.end >= sample.time) {
          raw.back().window.end = end;
          raw.back().last_block = block.index;
        } else {
          raw.push_back({{sample.time, end}, block.index, block.index, kNoBlock});
          open = true;
        }
      }
      in_match = match;
      open_at_last = match && last;
    }
    previous = block.index;
  }

  // the merge holds a window open until a later record of its own block, or the first later head block
  // that is not the next block, does not end OK or holds a record; failed candidates never stream
  for (size_t w = 0; w < raw.size(); ++w) {
    uint32_t last = raw[w].last_block;
    if (w + 1 < raw.size() && raw[w + 1].first_block == last) {
      raw[w].written_in = last;
      continue;
    }
    for (const HeadBlock& head : heads) {
      if (head.index <= last) continue;
      if (head.index != last + 1 || !head.ok || head.matches) {
        raw[w].written_in = head.index;
        break;
      }
    }
  }
  return raw;
}

std::vector<TracedWindow> clip_traced(const std::vector<TracedWindow>& raw) {
  std::vector<TracedWindow> list;
  for (TracedWindow traced : raw) {
    if (!list.empty() && traced.window.start < list.back().window.end) {
      traced.window.start = list.back().window.end;
      if (traced.window.start >= traced.window.end) continue;
    }
    list.push_back(traced);
  }
  return list;
}

struct JoinSetup {
  bool ok = false;
  JoinDescriptor b;
  Job b_job;
};

// the B blocks that streamed, in block order
std::vector<HeadBlock> head_blocks(const Phase& phase, const Job& b_job) {
  std::vector<HeadBlock> heads;
  for (const Candidate& done : phase.done) {
    if (!done.decoded) continue;
    HeadBlock head{done.index, phase.status[done.index] == kStatusOk, false};
    for (const DecodedSample& sample : done.samples) {
      if (sample_matches(b_job, sample.value, sample.time, sample.quality)) head.matches = true;
    }
    heads.push_back(head);
  }
  return heads;
}

// the B phase's OK blocks with the hold of each last sample
std::vector<AsOfBlock> asof_blocks(const Phase& phase, const Job& b_job, uint64_t limit) {
  std::vector<AsOfBlock> blocks;
  const uint32_t count = b_job.block_count;
  for (const Candidate& done : phase.done) {
    if (phase.status[done.index] != kStatusOk || done.samples.empty()) continue;
    uint32_t k = done.index;
    const DecodedSample& last = done.samples.back();
    bool directory_last = k + 1 == count;
    bool trusted = !directory_last && phase.first_status[k + 1] == kStatusNone && done.next_clean && done.has_next;
    AsOfBlock block;
    block.index = k;
    block.samples = done.samples;
    block.hold_end = asof_hold_end(last.time + last.step, limit, directory_last, trusted, done.next_bound);
    blocks.push_back(std::move(block));
  }
  return blocks;
}

Expected run(const Memory& mem, const Job& job, const RegConfig& regs, const Faults& faults,
             uint32_t abort_from, uint32_t abort_from_b) {
  Expected expected;
  expected.join = is_join(job);
  if (!descriptor_valid(job)) {
    expected.completion_code = kJobDescriptorError;
    return expected;
  }

  PatternSetup pattern;
  expected.completion_code = pattern_setup(mem, job, faults, pattern);
  if (expected.completion_code != kJobOk) return expected;

  // second descriptor, read as one 8-beat read
  JoinSetup join;
  if (expected.join) {
    for (uint64_t beat = 0; beat < kDescriptorBytes; beat += 32) {
      if (faults.bad_beats.count(job.join_addr + beat)) {
        expected.completion_code = kJobReadError;
        return expected;
      }
    }
    uint8_t bytes[kDescriptorBytes];
    mem.read(job.join_addr, kDescriptorBytes, bytes);
    join.b = read_join_descriptor(bytes);
    if (!join_descriptor_valid(join.b)) {
      expected.completion_code = kJobDescriptorError;
      return expected;
    }
    join.b_job = join_b_job(job, join.b);
    join.ok = true;
  }

  // the aggregate area is taken as not written for a job that ends in CONFIG_ERROR
  if (regs.result_size < kMinResultRecords) {
    expected.completion_code = kJobConfigError;
    return expected;
  }

  const uint32_t count = job.block_count;
  expected.buckets.assign(job.bucket_count, Bucket());
  // a pattern job's aggregates and buckets are those of its hold samples
  Results results(pattern.on ? pattern.hold_job : job, join.ok ? &expected.windows : nullptr);

  // B phase
  bool b_ended = false;
  uint8_t b_code = kJobOk;
  if (join.ok) {
    const Job& b_job = join.b_job;
    Faults b_faults = faults;
    b_faults.watchdog_blocks = faults.watchdog_blocks_b;
    Phase b = run_phase(mem, b_job, b_faults, abort_from_b, true, nullptr, nullptr, expected);
    std::vector<AsOfBlock> held = asof_blocks(b, b_job, join.b.asof_limit);
    std::vector<TracedWindow> traced = clip_traced(trace_windows(b_job, held, head_blocks(b, b_job)));
    results.set_holds(asof_spans(b_job, held));
    uint64_t capacity = join.b.join_size / kWindowBytes;
    bool overflow = false;
    if (traced.size() > capacity) {
      const TracedWindow& first_out = traced[capacity];
      // final when the writing block of the first window past the end gets its status, or at the end of
      // the phase, which comes after a host abort in the B phase and before one between the phases
      bool b_host_abort = abort_from_b < b_job.block_count;
      overflow = first_out.written_in != kNoBlock || !b_host_abort;
      expected.overflow_block = first_out.written_in;
      // every B candidate after the writing block gets ABORTED, failed candidates included
      if (overflow && first_out.written_in != kNoBlock && first_out.written_in + 1 < b_job.block_count) {
        b = run_phase(mem, b_job, b_faults, first_out.written_in + 1, false, nullptr, nullptr, expected);
      }
      traced.resize(capacity);
    }
    for (const TracedWindow& entry : traced) expected.windows.push_back(entry.window);
    expected.windows_written = static_cast<uint32_t>(expected.windows.size());

    expected.b_status = b.status;
    expected.b_offset = b.offset;
    expected.b_payload_bytes = b.payload_bytes;
    expected.payload_bytes_max += b.payload_bytes_max;
    expected.directory_bytes += 64ull * b_job.block_count;
    expected.b_unspecified_blocks = b.unspecified;
    expected.b_bound_pruned = b.bound_pruned;
    sort_unique(expected.b_unspecified_blocks);
    add_quarantine(expected, b.status, b.offset, true);
    count_outcomes(b.status, expected.b_blocks_ok, expected.b_blocks_pruned, expected.b_blocks_flagged,
                   expected.b_blocks_aborted);

    if (b.policy_abort) {
      b_code = kJobPolicyAborted;
    } else if (overflow) {
      b_code = kJobJoinOverflow;
    } else if (abort_from_b != kNoBlock) {
      b_code = kJobAborted;
    }
    b_ended = b_code != kJobOk;
  }

  if (b_ended) {
    // the A phase never runs
    expected.b_phase_ended = true;
    expected.status.assign(count, kStatusAborted);
    expected.offset.assign(count, 0);
    expected.completion_code = b_code;
  } else {
    WindowList list;
    if (join.ok) {
      list.windows = &expected.windows;
      list.join_base = join.b.join_base;
      for (uint32_t i = 0; i < expected.windows.size() && list.first_bad == kNoBlock; ++i) {
        if (faults.bad_beats.count(list.beat_of(i))) list.first_bad = i;
      }
    }
    Phase a = run_phase(mem, job, faults, abort_from, true, join.ok ? &list : nullptr, &results, expected);
    for (const Candidate& done : a.done) {
      if (pattern.on && a.status[done.index] == kStatusOk) pattern.blocks.push_back({done.index, done.samples});
    }
    expected.status = a.status;
    expected.offset = a.offset;
    expected.window_pruned = a.window_pruned;
    expected.bound_pruned = a.bound_pruned;
    expected.a_payload_bytes = a.payload_bytes;
    expected.payload_bytes_max += a.payload_bytes_max;
    expected.directory_bytes += 64ull * count;
    for (uint32_t k : a.unspecified) expected.unspecified_blocks.push_back(k);
    if (a.policy_abort) {
      expected.completion_code = kJobPolicyAborted;
    } else if (a.window_read_error) {
      expected.completion_code = kJobWindowReadError;
    } else if (abort_from != kNoBlock) {
      expected.completion_code = kJobAborted;
    }
  }
  expected.payload_bytes = expected.a_payload_bytes + expected.b_payload_bytes;

  results.finish(expected);
  finish_pattern(pattern, expected);

  // outcome counts and quarantine entries; tag B's entries come first, since its blocks end first
  count_outcomes(expected.status, expected.blocks_ok, expected.blocks_pruned, expected.blocks_flagged,
                 expected.blocks_aborted);
  add_quarantine(expected, expected.status, expected.offset, false);
  split_quarantine(expected, regs);
  sort_unique(expected.unspecified_blocks);
  return expected;
}

}  // namespace

bool bucket_bounds(const Job& job, uint32_t bucket, uint64_t& first, uint64_t& last) {
  u128 low = static_cast<u128>(job.bucket_origin) + static_cast<u128>(bucket) * job.bucket_width;
  u128 high = low + job.bucket_width - 1;
  if (job.bucket_width == 0 || low > kTimeMax) return false;
  first = static_cast<uint64_t>(low);
  last = high > kTimeMax ? kTimeMax : static_cast<uint64_t>(high);
  return true;
}

uint32_t bucket_index(const Job& job, uint64_t time) {
  if (job.bucket_count == 0 || job.bucket_width == 0 || time < job.bucket_origin) return kNoBucket;
  uint64_t bucket = (time - job.bucket_origin) / job.bucket_width;
  if (bucket >= job.bucket_count) return kNoBucket;

  // the quotient must agree with the exact bounds of the specification
  uint64_t first = 0;
  uint64_t last = 0;
  if (!bucket_bounds(job, static_cast<uint32_t>(bucket), first, last) || time < first || time > last) {
    model_fatal("bucket quotient outside its exact bounds");
  }
  return static_cast<uint32_t>(bucket);
}

Expected run_reference(const Memory& mem, const Job& job, const RegConfig& regs, const Faults& faults) {
  return run(mem, job, regs, faults, kNoBlock, kNoBlock);
}

Expected run_reference_aborted(const Memory& mem, const Job& job, const RegConfig& regs,
                               const Faults& faults, uint32_t abort_from) {
  return run(mem, job, regs, faults, abort_from, kNoBlock);
}

Expected run_reference_aborted_b(const Memory& mem, const Job& job, const RegConfig& regs,
                                 const Faults& faults, uint32_t abort_from) {
  return run(mem, job, regs, faults, kNoBlock, abort_from);
}

uint64_t asof_hold_end(uint64_t last_end, uint64_t limit, bool directory_last, bool next_trusted,
                       uint64_t next_base) {
  if (!directory_last && !next_trusted) return last_end;
  u128 held = static_cast<u128>(last_end) + limit;
  uint64_t end = held > kTimeMax ? kTimeMax : static_cast<uint64_t>(held);
  if (next_trusted && next_base < end) end = next_base;
  return end;
}

std::vector<Window> join_windows(const Job& b_job, const std::vector<AsOfBlock>& blocks) {
  std::vector<Window> windows;
  for (const TracedWindow& traced : clip_traced(trace_windows(b_job, blocks, {}))) windows.push_back(traced.window);
  return windows;
}

std::vector<Window> clip_windows(const std::vector<Window>& windows) {
  std::vector<TracedWindow> raw;
  for (const Window& window : windows) raw.push_back({window, 0, 0, 0});
  std::vector<Window> list;
  for (const TracedWindow& traced : clip_traced(raw)) list.push_back(traced.window);
  return list;
}

bool in_windows(const std::vector<Window>& windows, uint64_t time) {
  auto after = std::upper_bound(windows.begin(), windows.end(), time,
                                [](uint64_t t, const Window& window) { return t < window.start; });
  return after != windows.begin() && time < (after - 1)->end;
}

bool asof_match(const Job& b_job, const std::vector<AsOfBlock>& blocks, uint64_t time) {
  uint64_t reached = 0;
  for (const AsOfBlock& block : blocks) {
    uint64_t block_reach = reached;
    for (size_t i = 0; i < block.samples.size(); ++i) {
      const DecodedSample& sample = block.samples[i];
      if (!sample_matches(b_job, sample.value, sample.time, sample.quality)) continue;
      uint64_t end = i + 1 == block.samples.size() ? block.hold_end : sample.time + sample.step;
      if (sample.time <= time && time < end && time >= reached) return true;
      block_reach = std::max(block_reach, end);
    }
    reached = block_reach;
  }
  return false;
}

std::vector<Window> asof_spans(const Job& b_job, const std::vector<AsOfBlock>& blocks) {
  std::vector<Window> spans;
  uint64_t reached = 0;
  for (const AsOfBlock& block : blocks) {
    uint64_t block_reach = reached;
    for (size_t i = 0; i < block.samples.size(); ++i) {
      const DecodedSample& sample = block.samples[i];
      if (!sample_matches(b_job, sample.value, sample.time, sample.quality)) continue;
      uint64_t end = i + 1 == block.samples.size() ? block.hold_end : sample.time + sample.step;
      uint64_t start = std::max(sample.time, reached);
      if (start < end) spans.push_back({start, end});
      block_reach = std::max(block_reach, end);
    }
    reached = block_reach;
  }

  // sorted and merged, so that in_windows can search them
  std::sort(spans.begin(), spans.end(), [](const Window& x, const Window& y) { return x.start < y.start; });
  std::vector<Window> merged;
  for (const Window& span : spans) {
    if (!merged.empty() && span.start <= merged.back().end) {
      merged.back().end = std::max(merged.back().end, span.end);
    } else {
      merged.push_back(span);
    }
  }
  return merged;
}

}  // namespace mcs
