#include <algorithm>
#include <cstring>

#include "mcs_model.h"

namespace mcs {

namespace {

using u128 = unsigned __int128;

constexpr uint32_t kNoBlock = 0xFFFFFFFFu;
constexpr uint64_t kTimeMax = ~0ull;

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
};

// candidate pass, payload fetch and decode of one candidate
Candidate process_candidate(const Memory& mem, const Job& job, const Faults& faults,
                            const DirectoryState& dir, uint32_t index, Expected& expected) {
  Candidate result;
  result.index = index;
  const Memory& later = faults.reread_memory ? *faults.reread_memory : mem;

  Entry entry = read_entry(later, job, index, faults.bad_beats, &faults.reread_bad_beats);
  if (entry.read_error) {
    result.status = kStatusHeaderReadError;
    return result;
  }
  const Header& h = entry.header;

  // following entry, only when the directory pass found it header-valid
  bool has_next = false;
  uint64_t next_bound = 0;
  if (index + 1 < job.block_count && dir.header_valid[index + 1]) {
    Entry next = read_entry(later, job, index + 1, faults.bad_beats, &faults.reread_bad_beats);
    // a following entry that changed but still passes its crc gives its new base as the bound
    if (!next.read_error && next.header.header_crc == header_crc(next.bytes) &&
        next.header.base_time > h.base_time) {
      has_next = true;
      next_bound = next.header.base_time;
    }
  }

  if (entry_checks(job, entry) != kStatusNone || neighbour_checks(dir, index, h) != kStatusNone ||
      zone_predicate(job, zone_of(h, has_next, next_bound)) == kFalse) {
    result.status = kStatusHeaderChanged;
    return result;
  }

  // payload fetch
  // unreachable while the re-read entry passes WINDOW, kept for a changed entry that still does
  uint64_t fetch = round_up32(h.payload_length);
  if (static_cast<u128>(h.payload_offset) + fetch > job.window_size) {
    result.status = kStatusPayloadWindow;
    return result;
  }
  result.fetch_bytes = fetch;
  auto held = faults.watchdog_blocks.find(index);
  if (held != faults.watchdog_blocks.end()) {
    result.status = kStatusWatchdog;
    result.offset = held->second;
    return result;
  }
  uint64_t addr = job.window_base + h.payload_offset;
  // the k - 1 layout rule passes an offset that is not a multiple of 32 when block k - 1 has one
  if (addr % 32 != 0) expected.unspecified_blocks.push_back(index);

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
  bool crc_ok = block_crc(entry.bytes, payload.data(), h.payload_length) == h.block_crc;

  BlockInfo info;
  info.base_time = h.base_time;
  info.sample_count = h.sample_count;
  info.min_value = h.min_value;
  info.max_value = h.max_value;
  info.quality_low = h.quality_low;
  info.quality_high = h.quality_high;
  info.value_int = job.value_int;
  info.has_next = has_next;
  info.next_bound = next_bound;

  DecodeResult decoded = decode_block(payload.data(), h.payload_length, info, first_bad, crc_ok);
  result.status = decoded.status;
  result.offset = decoded.offset;
  result.samples = std::move(decoded.samples);
  return result;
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

// intervals, aggregates and buckets, sample by sample over the blocks that ended OK, in block order
class Results {
 public:
  explicit Results(const Job& job) : job_(job) {}

  void add_block(uint32_t index, const std::vector<DecodedSample>& samples, Expected& expected) {
    if (previous_ok_ != kNoBlock && !samples.empty() && samples.front().time <= previous_last_time_) {
      // two OK blocks overlap in time when the block between them was not header-valid
      expected.unspecified_blocks.push_back(previous_ok_);
      expected.unspecified_blocks.push_back(index);
    }

    bool in_match = false;
    for (size_t i = 0; i < samples.size(); ++i) {
      const DecodedSample& sample = samples[i];
      bool match = sample_matches(job_, sample.value, sample.time, sample.quality);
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
  __int128 sum_ = 0;
  Interval open_{};
  bool have_open_ = false;
  bool open_at_last_ = false;
  uint32_t previous_ok_ = kNoBlock;
  uint64_t previous_last_time_ = 0;
};

Expected run(const Memory& mem, const Job& job, const RegConfig& regs, const Faults& faults,
             uint32_t abort_from) {
  Expected expected;
  if (!descriptor_valid(job)) {
    expected.completion_code = kJobDescriptorError;
    return expected;
  }
  // the aggregate area is taken as not written for a job that ends in CONFIG_ERROR
  if (regs.result_size < kMinResultRecords) {
    expected.completion_code = kJobConfigError;
    return expected;
  }

  const uint32_t count = job.block_count;
  expected.buckets.assign(job.bucket_count, Bucket());
  expected.status.assign(count, kStatusNone);
  expected.offset.assign(count, 0);
  expected.directory_bytes = 64ull * count;

  // directory pass
  DirectoryState dir;
  dir.headers.resize(count);
  dir.header_valid.assign(count, false);
  dir.previous_valid.assign(count, kNoBlock);
  std::vector<uint8_t> first_status(count, kStatusNone);
  uint32_t last_valid = kNoBlock;
  for (uint32_t k = 0; k < count; ++k) {
    Entry entry = read_entry(mem, job, k, faults.bad_beats, nullptr);
    dir.headers[k] = entry.header;
    dir.previous_valid[k] = last_valid;
    first_status[k] = entry_checks(job, entry);
    if (first_status[k] == kStatusNone) {
      dir.header_valid[k] = true;
      first_status[k] = neighbour_checks(dir, k, entry.header);
      last_valid = k;
    }
  }

  std::vector<bool> candidate(count, false);
  uint32_t lowest_flag = kNoBlock;
  for (uint32_t k = 0; k < count; ++k) {
    if (first_status[k] != kStatusNone) {
      expected.status[k] = first_status[k];
      if (lowest_flag == kNoBlock) lowest_flag = k;
      continue;
    }
    const Header& h = dir.headers[k];
    bool has_next = k + 1 < count && dir.header_valid[k + 1] && dir.headers[k + 1].base_time > h.base_time;
    uint64_t next_bound = has_next ? dir.headers[k + 1].base_time : 0;
    if (zone_predicate(job, zone_of(h, has_next, next_bound)) == kFalse) {
      expected.status[k] = kStatusPruned;
    } else {
      candidate[k] = true;
    }
  }

  // any flag under the abort policy gives POLICY_ABORTED, even with no candidate above it
  bool policy_abort = job.abort_on_error && lowest_flag != kNoBlock;
  uint32_t stop = job.abort_on_error ? lowest_flag : kNoBlock;
  bool host_abort = false;
  Results results(job);
  for (uint32_t k = 0; k < count; ++k) {
    if (!candidate[k]) continue;
    if (k >= stop) {
      expected.status[k] = kStatusAborted;
      continue;
    }
    if (k >= abort_from) {
      host_abort = true;
      expected.status[k] = kStatusAborted;
      continue;
    }
    Candidate done = process_candidate(mem, job, faults, dir, k, expected);
    expected.payload_bytes += done.fetch_bytes;
    expected.status[k] = done.status;
    expected.offset[k] = done.offset;
    if (done.status == kStatusOk) {
      results.add_block(done.index, done.samples, expected);
    } else if (job.abort_on_error) {
      policy_abort = true;
      stop = k;
    }
  }

  // aborted candidates that the engine may have fetched ahead of the abort
  expected.payload_bytes_max = expected.payload_bytes;
  for (uint32_t k = 0; k < count; ++k) {
    bool reachable = !job.abort_on_error || lowest_flag == kNoBlock || k < lowest_flag;
    if (candidate[k] && expected.status[k] == kStatusAborted && reachable) {
      expected.payload_bytes_max += round_up32(dir.headers[k].payload_length);
    }
  }

  // a policy abort that the host abort overlaps has no specified code
  if (host_abort && policy_abort) {
    for (uint32_t k = 0; k < count; ++k) {
      if (expected.status[k] == kStatusAborted) expected.unspecified_blocks.push_back(k);
    }
  }
  if (policy_abort) {
    expected.completion_code = kJobPolicyAborted;
  } else if (abort_from != kNoBlock) {
    expected.completion_code = kJobAborted;
  }

  results.finish(expected);

  // outcome counts and quarantine entries
  for (uint32_t k = 0; k < count; ++k) {
    uint8_t status = expected.status[k];
    if (status == kStatusOk) ++expected.blocks_ok;
    if (status == kStatusPruned) ++expected.blocks_pruned;
    if (status == kStatusAborted) ++expected.blocks_aborted;
    if (status_flags(status)) {
      ++expected.blocks_flagged;
      expected.qlog.push_back({status, k, expected.offset[k]});
    }
  }

  uint64_t free_entries = 0;
  if (regs.qlog_size != 0) {
    uint64_t used = regs.qlog_tail_phase == regs.qlog_head_phase
                        ? regs.qlog_tail_index - regs.qlog_head_index
                        : regs.qlog_size - regs.qlog_head_index + regs.qlog_tail_index;
    free_entries = regs.qlog_size - used;
  }
  expected.qlog_written = static_cast<uint32_t>(std::min<uint64_t>(expected.qlog.size(), free_entries));
  expected.qlog_dropped = static_cast<uint32_t>(expected.qlog.size()) - expected.qlog_written;

  std::sort(expected.unspecified_blocks.begin(), expected.unspecified_blocks.end());
  expected.unspecified_blocks.erase(
      std::unique(expected.unspecified_blocks.begin(), expected.unspecified_blocks.end()),
      expected.unspecified_blocks.end());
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
  return run(mem, job, regs, faults, kNoBlock);
}

Expected run_reference_aborted(const Memory& mem, const Job& job, const RegConfig& regs,
                               const Faults& faults, uint32_t abort_from) {
  return run(mem, job, regs, faults, abort_from);
}

}  // namespace mcs
