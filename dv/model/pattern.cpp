#include <cstring>

#include "mcs_model.h"

namespace mcs {

namespace {

using u128 = unsigned __int128;

constexpr uint32_t kNoBlock = 0xFFFFFFFFu;

uint8_t product_limit(const Job& job) {
  return static_cast<uint8_t>(job.product_count >= 8 ? 0xFF : (1u << job.product_count) - 1);
}

// the products of one class, moved down to the lowest indices
Job class_job(const Job& job, uint8_t mask) {
  Job part = job;
  uint8_t count = 0;
  for (unsigned p = 0; p < job.product_count; ++p) {
    if (mask & (1u << p)) part.products[count++] = job.products[p];
  }
  for (unsigned p = count; p < 8; ++p) part.products[p] = Product();
  part.product_count = count;
  return part;
}

struct ClassInterval {
  SampleClass kind;
  uint64_t start, end;
  uint32_t count;
  uint32_t first_block, last_block;
  bool joined;
};

// takes hold and recovery intervals in the order an ordinary job writes its intervals
class EpisodeMatcher {
 public:
  explicit EpisodeMatcher(const PatternExtension& extension) : extension_(extension) {}

  void close(const ClassInterval& interval) {
    if (interval.kind == kClassHold) {
      if (interval.end <= interval.start) model_fatal("hold interval that does not end after its start");
      waiting_ = interval.end - interval.start >= extension_.min_hold;
      if (waiting_) hold_ = interval;
      return;
    }
    if (interval.kind != kClassRecovery || !waiting_) return;
    waiting_ = false;
    u128 deadline = static_cast<u128>(hold_.end) + extension_.max_wait;
    if (deadline > kTimeMax) deadline = kTimeMax;
    if (interval.start > deadline) return;

    Episode episode;
    episode.hold_start = hold_.start;
    episode.hold_end = hold_.end;
    episode.recovery_start = interval.start;
    episode.hold_count = hold_.count;
    episode.joined = hold_.joined;
    episode.first_block = hold_.first_block;
    episode.last_block = hold_.last_block;
    episode.recovery_block = interval.first_block;
    episodes_.push_back(episode);
  }

  // a hold still waiting at job end gives nothing
  std::vector<Episode> take() { return std::move(episodes_); }

 private:
  const PatternExtension& extension_;
  bool waiting_ = false;
  ClassInterval hold_{};
  std::vector<Episode> episodes_;
};

}  // namespace

bool is_pattern(const Job& job) { return (job.reserved_flags & kPatternFlag) != 0; }

void set_pattern(Job& job, uint64_t extension_addr) {
  job.reserved_flags |= kPatternFlag;
  job.join_addr = extension_addr;
}

void write_pattern_extension(uint8_t out[32], const PatternExtension& extension) {
  std::memset(out, 0, kPatternExtensionBytes);
  store_u64(out + 0x00, extension.min_hold);
  store_u64(out + 0x08, extension.max_wait);
  out[0x10] = extension.recovery_mask;
  std::memcpy(out + 0x11, extension.zero, sizeof extension.zero);
}

PatternExtension read_pattern_extension(const uint8_t in[32]) {
  PatternExtension extension;
  extension.min_hold = load_u64(in + 0x00);
  extension.max_wait = load_u64(in + 0x08);
  extension.recovery_mask = in[0x10];
  std::memcpy(extension.zero, in + 0x11, sizeof extension.zero);
  return extension;
}

bool pattern_fields_valid(const Job& job) {
  if (!is_pattern(job)) return true;
  if (is_join(job)) return false;
  return job.join_addr != 0 && job.join_addr % 64 == 0;
}

bool pattern_extension_valid(const Job& job, const PatternExtension& extension) {
  uint8_t limit = product_limit(job);
  uint8_t recovery = extension.recovery_mask & limit;
  if (recovery == 0 || recovery == limit) return false;
  if (extension.recovery_mask & ~limit) return false;
  for (uint8_t byte : extension.zero) {
    if (byte != 0) return false;
  }
  return true;
}

PatternSetup pattern_setup_of(const Job& job, const PatternExtension& extension) {
  PatternSetup setup;
  setup.on = true;
  setup.extension = extension;
  uint8_t limit = product_limit(job);
  setup.hold_job = class_job(job, static_cast<uint8_t>(~extension.recovery_mask & limit));
  setup.recovery_job = class_job(job, static_cast<uint8_t>(extension.recovery_mask & limit));
  return setup;
}

uint8_t pattern_setup(const Memory& mem, const Job& job, const Faults& faults, PatternSetup& setup) {
  setup = PatternSetup();
  if (!is_pattern(job)) return kJobOk;

  // 32 bytes at a 64-byte aligned address are one beat
  if (faults.bad_beats.count(job.join_addr)) return kJobReadError;
  uint8_t bytes[kPatternExtensionBytes];
  mem.read(job.join_addr, kPatternExtensionBytes, bytes);
  PatternExtension extension = read_pattern_extension(bytes);
  if (!pattern_extension_valid(job, extension)) return kJobDescriptorError;
  setup = pattern_setup_of(job, extension);
  return kJobOk;
}

SampleClass sample_class(const PatternSetup& setup, const DecodedSample& sample) {
  if (sample_matches(setup.hold_job, sample.value, sample.time, sample.quality)) return kClassHold;
  if (sample_matches(setup.recovery_job, sample.value, sample.time, sample.quality)) return kClassRecovery;
  return kClassNone;
}

std::vector<Episode> pattern_episodes(const PatternSetup& setup, const std::vector<OkBlock>& blocks) {
  EpisodeMatcher matcher(setup.extension);
  ClassInterval open{};
  bool have_open = false;
  uint32_t previous = kNoBlock;

  for (const OkBlock& block : blocks) {
    for (size_t i = 0; i < block.samples.size(); ++i) {
      const DecodedSample& sample = block.samples[i];
      SampleClass kind = sample_class(setup, sample);
      if (kind == kClassNone) {
        if (have_open) matcher.close(open);
        have_open = false;
        continue;
      }

      // an interval open at a block's first sample ends at the previous OK block's last sample
      uint64_t end = sample.time + sample.step;
      bool extend = have_open && open.kind == kind;
      if (extend && i == 0) extend = previous + 1 == block.index && open.end >= sample.time;
      if (extend) {
        if (i == 0) open.joined = true;
        open.end = end;
        open.count += 1;
        open.last_block = block.index;
        continue;
      }
      if (have_open) matcher.close(open);
      open = {kind, sample.time, end, 1, block.index, block.index, false};
      have_open = true;
    }
    previous = block.index;
  }

  // the open interval closes as the job's last
  if (have_open) matcher.close(open);
  return matcher.take();
}

void finish_pattern(const PatternSetup& setup, Expected& expected) {
  if (!setup.on) return;
  expected.pattern = true;
  expected.intervals.clear();
  expected.episodes = pattern_episodes(setup, setup.blocks);
}

void write_episode(uint8_t out[32], const Episode& episode, uint16_t job_id) {
  std::memset(out, 0, kResultRecordBytes);
  store_u64(out + 0x00, episode.hold_start);
  store_u64(out + 0x08, episode.hold_end);
  store_u64(out + 0x10, episode.recovery_start);
  store_u32(out + 0x18, episode.hold_count);
  store_u16(out + 0x1C, job_id);
  store_u16(out + 0x1E, static_cast<uint16_t>(kEpisodeRecord | (episode.joined ? kEpisodeJoined : 0)));
}

}  // namespace mcs
