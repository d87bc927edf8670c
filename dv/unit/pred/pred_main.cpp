#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <set>
#include <vector>

#include "Vtb_pred.h"
#include "mcs_model.h"
#include "verilated.h"

namespace {

constexpr int kElemRun = 0;
constexpr int kElemSamples = 1;
constexpr int kElemEnd = 2;
constexpr int kElemLinear = 3;
constexpr int kRecordInterval = 0;
constexpr int kRecordBucket = 1;
constexpr int kRecordBlockEnd = 2;
constexpr uint64_t kWatchdogCycles = 5000;
constexpr uint64_t kJobCycleBase = 100000;
constexpr uint64_t kJobCyclesPerElement = 64;
constexpr uint64_t kJobCyclesPerDivision = 200;
constexpr int kFailureLimit = 200;
constexpr double kMinElementRate = 0.99;
constexpr size_t kMinRateElements = 1000;
constexpr uint32_t kMaxBlockSamples = 65535;
constexpr uint64_t kAbortAfterGrant = ~0ull;
constexpr unsigned __int128 kTimeTop = static_cast<unsigned __int128>(1) << 64;
constexpr uint32_t kNoBucket = ~0u;
constexpr uint64_t kSumMask = (1ull << 33) - 1;

struct Element {
  int kind = kElemRun;
  uint32_t count = 1;
  uint32_t value0 = 0, value1 = 0;
  int32_t slope = 0;
  bool crossing = false;
  uint64_t time = 0, step = 1;
  uint8_t quality = 0;
  uint8_t status = 0;
  uint32_t offset = 0;
  uint32_t bucket_pos = 0;
  unsigned __int128 bucket_edge = 0;
};

struct Record {
  int kind = kRecordInterval;
  uint64_t start = 0, end = 0;
  uint32_t count = 0;
  bool at_first = false, at_last = false;
  bool recovery = false;
  uint32_t bucket = 0;
};

// intervals and bucket partials of one block, each in order, both before its block end
struct BlockRecords {
  std::deque<Record> intervals;
  std::deque<Record> partials;
};

struct Summary {
  uint8_t status = 0;
  uint32_t offset = 0;
  uint32_t count = 0;
  uint64_t time_in_range = 0;
  uint32_t min_value = 0, max_value = 0;
  uint64_t first_time = 0;
  uint32_t first_value = 0;
  uint64_t last_time = 0;
  uint32_t last_value = 0;
  uint64_t sum = 0;
  bool overflow = false;
};

struct Sample {
  uint64_t time;
  uint64_t step;
  uint32_t value;
  uint8_t quality;
  bool linear = false;
  uint64_t element = 0;
};

// one sample as the predicate lane must place it, or the end of a block
struct WordSample {
  bool end = false;
  uint64_t time = 0, step = 0;
  uint32_t value = 0;
  int cls = 0;
  bool linear = false;
  uint64_t element = 0;
  uint32_t position = 0;
};

// value edges of an integer job: low and high + 1 of every value term that is not empty
std::vector<int64_t> value_edges(const mcs::Job& job) {
  std::vector<int64_t> edges;
  if (!job.value_int) return edges;
  for (unsigned t = 0; t < job.term_count; ++t) {
    const mcs::Term& term = job.terms[t];
    if (term.kind != mcs::kTermValue) continue;
    const int64_t low = static_cast<int32_t>(static_cast<uint32_t>(term.low));
    const int64_t high = static_cast<int32_t>(static_cast<uint32_t>(term.high));
    if (low > high) continue;
    edges.push_back(low);
    edges.push_back(high + 1);
  }
  return edges;
}

// edges a linear element crosses, each counted once however many samples it skips
int crossings(const std::vector<int64_t>& edges, const Element& element) {
  const int64_t first = static_cast<int32_t>(element.value0);
  const int64_t last = static_cast<int32_t>(element.value1);
  std::set<int64_t> crossed;
  for (const int64_t edge : edges) {
    if (std::min(first, last) < edge && edge <= std::max(first, last)) crossed.insert(edge);
  }
  return static_cast<int>(crossed.size());
}

const uint32_t kFloatPalette[] = {
    0x00000000u, 0x80000000u, 0x3f800000u, 0xbf800000u, 0x7f800000u, 0xff800000u,
    0x7fc00000u, 0xffc00000u, 0x7f800001u, 0xff800001u, 0x00000001u, 0x80000001u,
    0x40490fdbu, 0xc2c80000u, 0x42c80000u, 0x7f7fffffu, 0xff7fffffu, 0x3f000000u,
};

const uint32_t kIntPalette[] = {
    0x00000000u, 0x00000001u, 0xffffffffu, 0x80000000u, 0x7fffffffu, 0x00000064u,
    0xffffff9cu, 0x00001000u, 0xfffff000u, 0x80000001u, 0x7ffffffeu,
};

// bucket position of a timestamp: 0 before the origin, b + 1 for bucket b, bucket count + 1 past the
// last bucket; a job without buckets puts everything at position 1
uint32_t bucket_position(const mcs::Job& job, uint64_t time) {
  if (job.bucket_count == 0) return 1;
  if (time < job.bucket_origin) return 0;
  if (job.bucket_width == 0) return job.bucket_count + 1u;
  const uint64_t index = (time - job.bucket_origin) / job.bucket_width;
  return index >= job.bucket_count ? job.bucket_count + 1u : static_cast<uint32_t>(index) + 1;
}

// first timestamp after a position, held at 2^64
unsigned __int128 bucket_high(const mcs::Job& job, uint32_t position) {
  if (position == 0) return job.bucket_origin;
  if (position > job.bucket_count) return kTimeTop;
  const unsigned __int128 high = static_cast<unsigned __int128>(job.bucket_origin) +
                                 static_cast<unsigned __int128>(position) * job.bucket_width;
  return high > kTimeTop ? kTimeTop : high;
}

uint32_t bucket_of(const mcs::Job& job, uint64_t time) {
  const uint32_t position = bucket_position(job, time);
  return (position >= 1 && position <= job.bucket_count) ? position - 1 : kNoBucket;
}

enum Class { kNone = 0, kHold = 1, kRecovery = 2 };

// H and R of a pattern job as jobs of their own, each with its share of the products below the
// count; a job without the pattern flag is all H
struct Classes {
  mcs::Job hold, recovery;
};

Classes split_products(const mcs::Job& job, uint8_t recovery_mask) {
  Classes classes;
  classes.hold = job;
  classes.recovery = job;
  classes.hold.product_count = 0;
  classes.recovery.product_count = 0;
  for (unsigned p = 0; p < job.product_count; ++p) {
    mcs::Job& side = ((recovery_mask >> p) & 1) ? classes.recovery : classes.hold;
    side.products[side.product_count++] = job.products[p];
  }
  return classes;
}

// H takes precedence over R
int sample_class(const Classes& classes, const Sample& sample) {
  if (mcs::sample_matches(classes.hold, sample.value, sample.time, sample.quality)) return kHold;
  if (mcs::sample_matches(classes.recovery, sample.value, sample.time, sample.quality)) return kRecovery;
  return kNone;
}

// expected records and summary of one block, sample by sample from the reference predicate: class
// intervals, and the summary and partials over hold samples
void expect_block(const mcs::Job& job, const Classes& classes, const std::vector<Sample>& samples,
                  const Element& end, std::deque<BlockRecords>& records, std::deque<Summary>& summaries) {
  BlockRecords block;
  Record partial;
  bool partial_open = false;
  Summary summary;
  summary.status = end.status;
  summary.offset = end.offset;
  __int128 exact_sum = 0;
  bool open = false;
  int open_class = kNone;
  Record interval;
  for (size_t i = 0; i < samples.size(); ++i) {
    const Sample& sample = samples[i];
    const int cls = sample_class(classes, sample);
    if (open && cls != open_class) {
      open = false;
      block.intervals.push_back(interval);
    }
    if (cls != kNone) {
      if (!open) {
        open = true;
        open_class = cls;
        interval = Record();
        interval.start = sample.time;
        interval.at_first = (i == 0);
        interval.recovery = cls == kRecovery;
      }
      interval.count += 1;
      interval.end = sample.time + sample.step;
    }
    if (cls == kHold) {
      if (summary.count == 0) {
        summary.first_time = sample.time;
        summary.first_value = sample.value;
        summary.min_value = sample.value;
        summary.max_value = sample.value;
      } else {
        const uint32_t key = mcs::value_key(job.value_int, sample.value);
        if (key < mcs::value_key(job.value_int, summary.min_value)) summary.min_value = sample.value;
        if (key > mcs::value_key(job.value_int, summary.max_value)) summary.max_value = sample.value;
      }
      summary.count += 1;
      summary.time_in_range += sample.step;
      summary.last_time = sample.time;
      summary.last_value = sample.value;
      const uint32_t bucket = bucket_of(job, sample.time);
      if (bucket != kNoBucket) {
        const uint32_t key = mcs::value_key(job.value_int, sample.value);
        if (partial_open && partial.bucket != bucket) {
          block.partials.push_back(partial);
          partial_open = false;
        }
        if (!partial_open) {
          partial_open = true;
          partial = Record();
          partial.kind = kRecordBucket;
          partial.bucket = bucket;
          partial.end = (static_cast<uint64_t>(sample.value) << 32) | sample.value;
        } else {
          const uint32_t low = static_cast<uint32_t>(partial.end);
          const uint32_t high = static_cast<uint32_t>(partial.end >> 32);
          if (key < mcs::value_key(job.value_int, low)) partial.end = (partial.end & ~0xffffffffull) | sample.value;
          if (key > mcs::value_key(job.value_int, high)) {
            partial.end = (partial.end & 0xffffffffull) | (static_cast<uint64_t>(sample.value) << 32);
          }
        }
        partial.count += 1;
        partial.start += sample.step;
      }
      if (job.value_int) {
        exact_sum += static_cast<int32_t>(sample.value);
        if (exact_sum > INT64_MAX || exact_sum < INT64_MIN) summary.overflow = true;
      }
    }
  }
  if (open) {
    interval.at_last = true;
    block.intervals.push_back(interval);
  }
  if (partial_open) block.partials.push_back(partial);
  records.push_back(block);
  summary.sum = static_cast<uint64_t>(static_cast<int64_t>(exact_sum));
  summaries.push_back(summary);
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vtb_pred(context)), rng_(seed), offer_rng_(seed ^ 0x0ffe4ull) {}
  ~Bench() {
    top_->final();
    delete top_;
  }

  void check(bool condition, const char* what, uint64_t detail) {
    ++checks_;
    if (!condition) {
      ++failed_;
      if (failed_ <= 20) {
        std::printf("FAIL cycle %llu job %d: %s (0x%llx)\n", static_cast<unsigned long long>(cycle_),
                    job_number_, what, static_cast<unsigned long long>(detail));
      }
    }
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->job_start_i = 0;
    top_->abort_i = 0;
    top_->elem_valid_i = 0;
    top_->other_req_valid_i = 0;
    top_->rec_ready_i = 0;
    top_->sum_ready_i = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_ni = 1;
    tick();
    other_phase_ = 0;
  }

  // random job over random blocks; abort_at aborts after that many accepted elements, or after
  // the first division grant for kAbortAfterGrant
  void random_job(bool throughput, uint64_t abort_at) {
    ++job_number_;
    mcs::Job job;
    job.value_int = rng_() & 1;
    job.nan_ordered = rng_() & 1;
    narrow_values_ = !job.value_int && rng_() % 4 == 0;
    std::vector<Element> elements;
    std::vector<std::vector<Sample>> block_samples;
    make_blocks(job, throughput, elements, block_samples);
    make_predicate(job, throughput, block_samples);
    make_buckets(job, throughput, block_samples);
    // a pattern job sets some but not all of the products below the count in its recovery mask
    if (!throughput && job.product_count >= 2 && rng_() % 3 == 0) {
      const uint32_t limit = (1u << job.product_count) - 1;
      recovery_mask_ = static_cast<uint8_t>(1 + rng_() % (limit - 1));
    }
    finish_job(job, elements, block_samples, throughput, abort_at);
  }

  // directed bucket cases, each run once with every sample matching and once with a random predicate
  void bucket_job(int which, bool all_match) {
    ++job_number_;
    mcs::Job job;
    job.value_int = rng_() & 1;
    job.nan_ordered = rng_() & 1;
    narrow_values_ = false;
    std::vector<Element> elements;
    std::vector<std::vector<Sample>> block_samples;
    std::vector<Sample> samples;
    const uint64_t top = ~0ull;
    switch (which) {
      case 0:
        // steps that do not divide the width, and one sample per bucket or less
        job.bucket_count = 10, job.bucket_origin = 1000, job.bucket_width = 100;
        add_run(job, elements, samples, 1037, 7, 60);
        add_run(job, elements, samples, 1470, 30, 3);
        add_run(job, elements, samples, 1600, 250, 3);
        end_block(elements, block_samples, samples);
        break;
      case 1:
        // one run over all 1,024 buckets, starting before the origin and ending past the last
        job.bucket_count = 1024, job.bucket_origin = 5000, job.bucket_width = 10;
        add_run(job, elements, samples, 4990, 3, 3440);
        end_block(elements, block_samples, samples);
        add_run(job, elements, samples, 20000, 7, 1);
        add_pair(job, elements, samples, 20007, 5, 2);
        end_block(elements, block_samples, samples);
        break;
      case 2:
        // width 1, with steps of 1 and 2 across the whole range
        job.bucket_count = 50, job.bucket_origin = 100, job.bucket_width = 1;
        add_run(job, elements, samples, 90, 1, 70);
        add_run(job, elements, samples, 160, 2, 10);
        add_pair(job, elements, samples, 180, 1, 2);
        end_block(elements, block_samples, samples);
        break;
      case 3:
        // bucket 2 ends past 2^64 and is held there
        job.bucket_count = 5, job.bucket_origin = top - 249, job.bucket_width = 100;
        add_run(job, elements, samples, top - 300, 3, 100);
        add_pair(job, elements, samples, top - 2, 1, 2);
        end_block(elements, block_samples, samples);
        break;
      case 4:
        // literal pairs across edges, and a pair that starts past the edge
        job.bucket_count = 100, job.bucket_origin = 0, job.bucket_width = 10;
        add_pair(job, elements, samples, 8, 3, 2);
        add_pair(job, elements, samples, 14, 2, 2);
        add_pair(job, elements, samples, 19, 1, 2);
        add_pair(job, elements, samples, 45, 17, 2);
        add_pair(job, elements, samples, 79, 1, 1);
        add_run(job, elements, samples, 80, 9, 4);
        end_block(elements, block_samples, samples);
        break;
      case 5:
      case 6:
        // no bucket, then a single bucket, over the same samples
        job.bucket_count = which - 5, job.bucket_origin = 50, job.bucket_width = 40;
        add_run(job, elements, samples, 10, 6, 20);
        add_pair(job, elements, samples, 130, 1, 2);
        end_block(elements, block_samples, samples);
        add_run(job, elements, samples, 60, 1, 3);
        end_block(elements, block_samples, samples);
        break;
      case 8:
        // short blocks with partials in two buckets each, against a slow summary consumer
        job.bucket_count = 1000, job.bucket_origin = 0, job.bucket_width = 10;
        for (int block = 0; block < 40; ++block) {
          add_run(job, elements, samples, 100 * block + 7, 5, 1);
          add_pair(job, elements, samples, 100 * block + 14, 5, 2);
          add_run(job, elements, samples, 100 * block + 27, 5, 1);
          end_block(elements, block_samples, samples);
        }
        slow_summaries_ = true;
        break;
      default:
        // a time term cuts runs inside a bucket and the bucket walk continues past it
        job.bucket_count = 200, job.bucket_origin = 1000, job.bucket_width = 13;
        add_run(job, elements, samples, 990, 5, 400);
        add_run(job, elements, samples, 3000, 5, 400);
        end_block(elements, block_samples, samples);
        break;
    }
    if (all_match) {
      job.term_count = 0;
      job.product_count = 1;
      job.products[0].use_mask = 0;
      job.products[0].negate_mask = 0;
    } else {
      make_predicate(job, false, block_samples);
      if (which == 7) {
        job.term_count = 1;
        job.terms[0].kind = mcs::kTermTime;
        job.terms[0].low = 1203;
        job.terms[0].high = 4100;
        job.product_count = 1;
        job.products[0].use_mask = 1;
        job.products[0].negate_mask = 0;
      }
    }
    finish_job(job, elements, block_samples, false, 0);
    slow_summaries_ = false;
  }

  void value_term(mcs::Job& job, unsigned t, int32_t low, int32_t high) {
    job.terms[t].kind = mcs::kTermValue;
    job.terms[t].low = (rng_() << 32) | static_cast<uint32_t>(low);
    job.terms[t].high = (rng_() << 32) | static_cast<uint32_t>(high);
  }

  void time_term(mcs::Job& job, unsigned t, uint64_t low, uint64_t high) {
    job.terms[t].kind = mcs::kTermTime;
    job.terms[t].low = low;
    job.terms[t].high = high;
  }

  void product(mcs::Job& job, unsigned p, uint8_t use, uint8_t negate) {
    job.products[p].use_mask = use;
    job.products[p].negate_mask = negate;
  }

  // directed linear segments, each once without buckets and once with buckets that cut them
  void linear_job(int which, bool buckets) {
    ++job_number_;
    mcs::Job job;
    job.value_int = true;
    job.nan_ordered = rng_() & 1;
    narrow_values_ = false;
    std::vector<Element> elements;
    std::vector<std::vector<Sample>> block_samples;
    std::vector<Sample> samples;
    job.bucket_count = 0;
    job.bucket_origin = rng_();
    job.bucket_width = rng_();
    switch (which) {
      case 0:
        // falling: samples 100 to 10, term [40, 80], cuts before 80 and before 30
        job.term_count = 1, job.product_count = 1;
        value_term(job, 0, 40, 80);
        product(job, 0, 1, 0);
        add_linear(elements, samples, 1000, 1, 100, -10, 10);
        if (buckets) job.bucket_count = 4, job.bucket_origin = 1000, job.bucket_width = 3;
        break;
      case 1:
        // the second piece of a word holds six samples: {1, 2} and {3 .. 8}
        job.term_count = 1, job.product_count = 1;
        value_term(job, 0, 3, 100);
        product(job, 0, 1, 0);
        add_linear(elements, samples, 5000, 1, 1, 1, 8);
        if (buckets) job.bucket_count = 3, job.bucket_origin = 5000, job.bucket_width = 5;
        break;
      case 2:
        // a bucket edge between the two pieces of a word, both matching
        job.term_count = 2, job.product_count = 2;
        value_term(job, 0, 1, 4);
        value_term(job, 1, 5, 8);
        product(job, 0, 1, 0);
        product(job, 1, 2, 0);
        add_linear(elements, samples, 0, 1, 1, 1, 8);
        job.bucket_count = buckets ? 2 : 0, job.bucket_origin = 0, job.bucket_width = 4;
        break;
      case 3:
        // two samples that jump three edges: 850 and 1150 against [900, 1000] or [1100, 1200]
        job.term_count = 2, job.product_count = 2;
        value_term(job, 0, 900, 1000);
        value_term(job, 1, 1100, 1200);
        product(job, 0, 1, 0);
        product(job, 1, 2, 0);
        add_linear(elements, samples, 300, 7, 850, 300, 2);
        add_linear(elements, samples, 314, 7, 1150, -300, 2);
        add_linear(elements, samples, 328, 7, 1250, -10, 40);
        if (buckets) job.bucket_count = 10, job.bucket_origin = 310, job.bucket_width = 30;
        break;
      case 4:
        // time-term edges and bucket edges inside long matching pieces, with a negated term
        job.term_count = 3, job.product_count = 2;
        value_term(job, 0, 2000, 5000);
        time_term(job, 1, 10300, 11500);
        value_term(job, 2, 3000, 3100);
        product(job, 0, 0x3, 0x4);
        product(job, 1, 0x4, 0x0);
        add_linear(elements, samples, 10000, 3, 0, 7, 1000);
        add_linear(elements, samples, 13000, 3, 7000, -7, 1000);
        if (buckets) job.bucket_count = 100, job.bucket_origin = 10001, job.bucket_width = 50;
        break;
      case 5:
        // a value cut, a time edge and a bucket edge at the same sample
        job.term_count = 2, job.product_count = 1;
        value_term(job, 0, 10, 100);
        time_term(job, 1, 1010, 2000);
        product(job, 0, 0x3, 0);
        add_linear(elements, samples, 1000, 1, 0, 1, 40);
        add_linear(elements, samples, 1040, 1, 40, -1, 40);
        if (buckets) job.bucket_count = 8, job.bucket_origin = 1010, job.bucket_width = 5;
        break;
      case 6:
        // the ends of the range, an edge at 2^31 that no sample reaches, and a negated term
        job.term_count = 2, job.product_count = 1;
        value_term(job, 0, INT32_MAX - 1000, INT32_MAX);
        value_term(job, 1, INT32_MIN, INT32_MIN + 500);
        product(job, 0, 0x3, 0x2);
        add_linear(elements, samples, 77, 11, INT32_MAX - 3000, 100, 31);
        add_linear(elements, samples, 77 + 11 * 31, 11, INT32_MIN + 2000, -100, 21);
        if (buckets) job.bucket_count = 6, job.bucket_origin = 300, job.bucket_width = 100;
        break;
      default:
        // many cuts in one segment: three bands crossed twice each
        job.term_count = 3, job.product_count = 3;
        value_term(job, 0, 100, 199);
        value_term(job, 1, 300, 399);
        value_term(job, 2, 500, 599);
        product(job, 0, 1, 0);
        product(job, 1, 2, 0);
        product(job, 2, 4, 0);
        add_linear(elements, samples, 1ull << 40, 1ull << 20, 0, 10, 70);
        add_run(job, elements, samples, (1ull << 40) + 70 * (1ull << 20), 1ull << 20, 5);
        add_linear(elements, samples, (1ull << 40) + 75 * (1ull << 20), 1ull << 20, 700, -10, 70);
        if (buckets) job.bucket_count = 9, job.bucket_origin = 1ull << 40, job.bucket_width = 17ull << 20;
        break;
    }
    end_block(elements, block_samples, samples);
    finish_job(job, elements, block_samples, false, 0);
  }

  // integer blocks of short linear segments, some crossing one or two value edges, with ready
  // outputs; each segment may take max(1, c) cycles
  void linear_throughput_job() {
    ++job_number_;
    mcs::Job job;
    job.value_int = true;
    job.nan_ordered = false;
    narrow_values_ = false;
    job.term_count = 2, job.product_count = 1;
    value_term(job, 0, 1000, 2000);
    job.terms[1].kind = mcs::kTermQuality;
    job.terms[1].low = 0;
    job.terms[1].high = 4;
    product(job, 0, 0x3, 0);
    job.bucket_count = 0;
    std::vector<Element> elements;
    std::vector<std::vector<Sample>> block_samples;
    std::vector<Sample> samples;
    uint64_t time = 1000;
    for (int block = 0; block < 4; ++block) {
      for (int segment = 0; segment < 4000; ++segment) {
        const uint32_t count = 3 + rng_() % 2;
        int32_t first = 0, slope = 0;
        switch (rng_() % 16) {
          case 0:
            // across the low edge
            first = 990 + static_cast<int32_t>(rng_() % 9), slope = 5;
            break;
          case 1:
            // both edges
            first = 995, slope = 400;
            break;
          default:
            first = static_cast<int32_t>(rng_() % 3000) - 500, slope = static_cast<int32_t>(rng_() % 7) - 3;
            if (first < 1000 && first + 3 * slope >= 1000) slope = 0;
            if (first < 2001 && first + 3 * slope >= 2001) slope = 0;
            if (first >= 1000 && first + 3 * slope < 1000) slope = 0;
            if (first >= 2001 && first + 3 * slope < 2001) slope = 0;
            break;
        }
        add_linear(elements, samples, time, 1, first, slope, count);
        time += count;
      }
      end_block(elements, block_samples, samples);
      time += 1000;
    }
    finish_job(job, elements, block_samples, true, 0);
  }

  // an abort with an interval and a partial open in the builder, then a job whose first sample
  // matches, so state kept from the aborted job would move its first interval or partial
  void abort_open_jobs() {
    for (int variant = 0; variant < 2; ++variant) {
      ++job_number_;
      mcs::Job job;
      job.value_int = rng_() & 1;
      job.nan_ordered = rng_() & 1;
      narrow_values_ = false;
      set_all_match(job);
      job.bucket_count = 40, job.bucket_origin = 1000, job.bucket_width = 40;
      std::vector<Element> elements;
      std::vector<std::vector<Sample>> block_samples;
      std::vector<Sample> samples;
      add_run(job, elements, samples, 1000, 5, 4);
      end_block(elements, block_samples, samples);
      for (int run = 0; run < 20; ++run) add_run(job, elements, samples, 2000 + 6 * run, 2, 3);
      end_block(elements, block_samples, samples);
      finish_job(job, elements, block_samples, false, variant == 0 ? 12 : 20);

      ++job_number_;
      mcs::Job next;
      next.value_int = job.value_int;
      next.nan_ordered = job.nan_ordered;
      set_all_match(next);
      next.bucket_count = variant, next.bucket_origin = 4000, next.bucket_width = 3000;
      elements.clear();
      block_samples.clear();
      add_run(next, elements, samples, 5000, 3, 10);
      add_pair(next, elements, samples, 5030, 3, 2);
      end_block(elements, block_samples, samples);
      finish_job(next, elements, block_samples, false, 0);
    }
  }

  void add_value_run(std::vector<Element>& elements, std::vector<Sample>& samples, uint64_t time,
                     uint64_t step, uint32_t count, uint32_t value) {
    Element element;
    element.kind = kElemRun;
    element.time = time;
    element.step = step;
    element.count = count;
    element.quality = rng_() % 6;
    element.value0 = value;
    ++serial_;
    for (uint32_t i = 0; i < count; ++i) {
      samples.push_back({time + i * step, step, value, element.quality, false, serial_});
    }
    elements.push_back(element);
  }

  void add_value_pair(std::vector<Element>& elements, std::vector<Sample>& samples, uint64_t time,
                      uint64_t step, uint32_t first, uint32_t second) {
    Element element;
    element.kind = kElemSamples;
    element.time = time;
    element.step = step;
    element.count = 2;
    element.quality = rng_() % 6;
    element.value0 = first;
    element.value1 = second;
    ++serial_;
    samples.push_back({time, step, first, element.quality, false, serial_});
    samples.push_back({time + step, step, second, element.quality, false, serial_});
    elements.push_back(element);
  }

  // Directed pattern jobs. H is product 0, values from 410 up, and R is product 1, values up to
  // 379 or, where the two share an edge, up to 409. 420, 370 and 400 stand for the three classes.
  void pattern_job(int which) {
    ++job_number_;
    mcs::Job job;
    job.value_int = which != 1;
    job.nan_ordered = rng_() & 1;
    narrow_values_ = false;
    job.bucket_count = 0;
    job.bucket_origin = rng_();
    job.bucket_width = rng_();
    job.term_count = 2, job.product_count = 2;
    product(job, 0, 1, 0);
    product(job, 1, 2, 0);
    recovery_mask_ = 0x02;
    const bool shared = which == 2;
    uint32_t value_of[3] = {400, 420, 370};
    if (job.value_int) {
      value_term(job, 0, 410, INT32_MAX);
      value_term(job, 1, INT32_MIN, shared ? 409 : 379);
    } else {
      // binary32 410.0 up and up to 379.0, with 400.0, 420.0 and 370.0
      job.terms[0].kind = mcs::kTermValue, job.terms[0].low = 0x43cd0000u, job.terms[0].high = 0x7f800000u;
      job.terms[1].kind = mcs::kTermValue, job.terms[1].low = 0xff800000u, job.terms[1].high = 0x43bd8000u;
      value_of[kNone] = 0x43c80000u, value_of[kHold] = 0x43d20000u, value_of[kRecovery] = 0x43b90000u;
    }
    std::vector<Element> elements;
    std::vector<std::vector<Sample>> block_samples;
    std::vector<Sample> samples;
    uint64_t time = 1000;
    switch (which) {
      case 0:
        // the hand-worked pair: hold [1000, 1300), then 370 at 1300 and 420 at 1310
        add_value_run(elements, samples, 1000, 10, 30, value_of[kHold]);
        add_value_pair(elements, samples, 1300, 10, value_of[kRecovery], value_of[kHold]);
        add_value_run(elements, samples, 1320, 10, 2, value_of[kNone]);
        end_block(elements, block_samples, samples);
        // every ordered pair of classes in a literal pair, behind an open interval of each class
        time = 5000;
        for (int open = 0; open < 3; ++open) {
          for (int first = 0; first < 3; ++first) {
            for (int second = 0; second < 3; ++second) {
              add_value_run(elements, samples, time, 10, 2, value_of[open]);
              add_value_pair(elements, samples, time + 20, 10, value_of[first], value_of[second]);
              time += 40;
            }
          }
        }
        end_block(elements, block_samples, samples);
        // a block that starts and ends with a pair of two classes
        add_value_pair(elements, samples, time, 3, value_of[kRecovery], value_of[kHold]);
        add_value_pair(elements, samples, time + 6, 3, value_of[kHold], value_of[kRecovery]);
        end_block(elements, block_samples, samples);
        break;
      case 1:
        // strings of literal pairs as an XOR group gives them, classes at random, with NaN and
        // infinities among them
        for (int block = 0; block < 4; ++block) {
          for (int pair = 0; pair < 300; ++pair) {
            uint32_t first = value_of[rng_() % 3], second = value_of[rng_() % 3];
            if (rng_() % 16 == 0) first = kFloatPalette[rng_() % (sizeof(kFloatPalette) / sizeof(kFloatPalette[0]))];
            add_value_pair(elements, samples, time, 7, first, second);
            time += 14;
          }
          end_block(elements, block_samples, samples);
          time += 100;
        }
        break;
      case 2:
        // linear segments cut where H and R share the edge at 410, in both directions, behind
        // an open interval of either class, with one and two samples on each side
        for (int open = 1; open < 3; ++open) {
          for (int rising = 0; rising < 2; ++rising) {
            for (int side = 1; side <= 3; ++side) {
              const int32_t slope = rising ? 1 : -1;
              const int32_t first = rising ? 410 - side : 409 + side;
              add_value_run(elements, samples, time, 1, 3, value_of[open]);
              add_linear(elements, samples, time + 3, 1, first, slope, 2 * side);
              time += 3 + 2 * side;
            }
            add_linear(elements, samples, time, 2, rising ? 380 : 440, rising ? 3 : -3, 21);
            time += 42;
          }
        }
        end_block(elements, block_samples, samples);
        break;
      case 3:
        // a class change at every run, runs of one to three samples
        for (int block = 0; block < 3; ++block) {
          int last = kNone;
          for (int run = 0; run < 400; ++run) {
            const int cls = (last + 1 + static_cast<int>(rng_() % 2)) % 3;
            const uint32_t count = 1 + rng_() % 3;
            add_value_run(elements, samples, time, 5, count, value_of[cls]);
            time += 5 * count;
            last = cls;
          }
          end_block(elements, block_samples, samples);
        }
        break;
      default:
        // a time term inside long runs of 420: product 0 holds before 20,000 and product 1
        // from 20,000 on, so the walk cuts each run into a hold and a recovery piece, and bucket
        // edges fall in both
        job.term_count = 3, job.product_count = 3;
        time_term(job, 2, 0, 19999);
        product(job, 0, 0x5, 0);
        product(job, 1, 0x1, 0);
        product(job, 2, 0x2, 0);
        recovery_mask_ = 0x06;
        job.bucket_count = 40, job.bucket_origin = 19000, job.bucket_width = 64;
        add_value_run(elements, samples, 19500, 7, 200, value_of[kHold]);
        add_value_run(elements, samples, 19500 + 7 * 200, 7, 3, value_of[kRecovery]);
        end_block(elements, block_samples, samples);
        add_value_pair(elements, samples, 19990, 10, value_of[kHold], value_of[kHold]);
        add_value_run(elements, samples, 20010, 3, 50, value_of[kNone]);
        end_block(elements, block_samples, samples);
        break;
    }
    finish_job(job, elements, block_samples, false, 0);
  }

  void set_all_match(mcs::Job& job) {
    job.term_count = 0;
    job.product_count = 1;
    job.products[0].use_mask = 0;
    job.products[0].negate_mask = 0;
  }

  void finish_job(const mcs::Job& job, std::vector<Element>& elements,
                  const std::vector<std::vector<Sample>>& block_samples, bool throughput, uint64_t abort_at) {
    assign_positions(job, elements);
    const Classes classes = split_products(job, recovery_mask_);
    const std::vector<int64_t> edges = value_edges(job);
    for (Element& element : elements) {
      if (element.kind == kElemLinear) element.crossing = crossings(edges, element) > 0;
    }
    words_.clear();
    for (const auto& samples : block_samples) {
      for (const Sample& sample : samples) {
        WordSample word;
        word.time = sample.time;
        word.step = sample.step;
        word.value = sample.value;
        word.cls = sample_class(classes, sample);
        word.linear = sample.linear;
        word.element = sample.element;
        word.position = bucket_position(job, sample.time);
        words_.push_back(word);
      }
      WordSample end;
      end.end = true;
      words_.push_back(end);
    }
    std::deque<BlockRecords> records;
    std::deque<Summary> summaries;
    size_t block = 0;
    uint64_t division_bound = 0;
    for (const Element& element : elements) {
      if (element.kind == kElemEnd) {
        expect_block(job, classes, block_samples[block], element, records, summaries);
        ++block;
      } else if (element.kind == kElemRun) {
        division_bound += edges_inside(job, element);
      } else if (element.kind == kElemLinear) {
        division_bound += linear_edges_inside(job, element);
      }
    }
    if (verbose_) {
      std::printf("job %d: %zu elements, %zu blocks, abort at %llu, terms %u products %u int %d nan %d\n",
                  job_number_, elements.size(), block_samples.size(),
                  static_cast<unsigned long long>(abort_at), job.term_count, job.product_count,
                  job.value_int, job.nan_ordered);
      std::printf("  buckets %u origin 0x%llx width 0x%llx\n", job.bucket_count,
                  static_cast<unsigned long long>(job.bucket_origin),
                  static_cast<unsigned long long>(job.bucket_width));
      for (unsigned p = 0; p < job.product_count; ++p) {
        std::printf("  product %u use 0x%02x negate 0x%02x\n", p, job.products[p].use_mask,
                    job.products[p].negate_mask);
      }
      if (recovery_mask_ != 0) std::printf("  pattern, recovery mask 0x%02x\n", recovery_mask_);
      for (const Element& element : elements) {
        if (&element - &elements[0] > 12) break;
        std::printf("  elem kind %d count %u time 0x%llx step 0x%llx value 0x%x q %u\n", element.kind,
                    element.count, static_cast<unsigned long long>(element.time),
                    static_cast<unsigned long long>(element.step), element.value0, element.quality);
      }
      for (unsigned t = 0; t < job.term_count; ++t) {
        std::printf("  term %u kind %u low 0x%llx high 0x%llx\n", t, job.terms[t].kind,
                    static_cast<unsigned long long>(job.terms[t].low),
                    static_cast<unsigned long long>(job.terms[t].high));
      }
    }
    if (recovery_mask_ != 0) ++pattern_jobs_;
    word_class_ = kNone;
    run_job(job, elements, records, summaries, throughput, abort_at, division_bound);
    recovery_mask_ = 0;
  }

  void set_verbose(bool verbose) { verbose_ = verbose; }

  void print_statistics() const {
    std::printf("jobs %d, aborted %d, lane divisions %llu, records %llu, partials %llu, summaries %llu\n",
                job_number_, aborts_, static_cast<unsigned long long>(total_divisions_),
                static_cast<unsigned long long>(records_checked_),
                static_cast<unsigned long long>(partials_checked_),
                static_cast<unsigned long long>(summaries_checked_));
    std::printf("elements offered during a flush: %llu\n", static_cast<unsigned long long>(flush_offers_));
    std::printf("predicate words %llu, pieces %llu, linear pieces %llu\n",
                static_cast<unsigned long long>(words_checked_), static_cast<unsigned long long>(pieces_checked_),
                static_cast<unsigned long long>(linear_pieces_checked_));
    std::printf("pattern jobs %d, pieces of class none %llu, hold %llu, recovery %llu, recovery intervals %llu, "
                "words with two class changes %llu\n",
                pattern_jobs_, static_cast<unsigned long long>(class_pieces_[kNone]),
                static_cast<unsigned long long>(class_pieces_[kHold]),
                static_cast<unsigned long long>(class_pieces_[kRecovery]),
                static_cast<unsigned long long>(recovery_records_),
                static_cast<unsigned long long>(double_closes_));
  }

  int checks() const { return checks_; }
  int failed() const { return failed_; }

 private:
  uint32_t random_value(bool value_int) {
    // both zeros share a key, so ties decide which pattern is reported
    if (narrow_values_) {
      const uint32_t narrow[] = {0x00000000u, 0x80000000u, 0x3f800000u};
      return narrow[rng_() % 3];
    }
    if (rng_() % 5 == 0) return static_cast<uint32_t>(rng_());
    if (value_int) return kIntPalette[rng_() % (sizeof(kIntPalette) / sizeof(kIntPalette[0]))];
    return kFloatPalette[rng_() % (sizeof(kFloatPalette) / sizeof(kFloatPalette[0]))];
  }

  uint32_t random_count() {
    switch (rng_() % 10) {
      case 0: return 100 + rng_() % 900;
      case 1: return 1000 + rng_() % 4000;
      case 2:
      case 3: return 10 + rng_() % 90;
      default: return 1 + rng_() % 9;
    }
  }

  uint64_t random_step() {
    switch (rng_() % 8) {
      case 0: return 1;
      case 1: return 1 + (rng_() & ((1ull << 40) - 1));
      case 2: return 1 + rng_() % 7;
      default: return 1 + rng_() % 1000;
    }
  }

  void add_run(const mcs::Job& job, std::vector<Element>& elements, std::vector<Sample>& samples,
               uint64_t time, uint64_t step, uint32_t count) {
    Element element;
    element.kind = kElemRun;
    element.time = time;
    element.step = step;
    element.count = count;
    element.quality = rng_() % 6;
    element.value0 = random_value(job.value_int);
    ++serial_;
    for (uint32_t i = 0; i < count; ++i) {
      samples.push_back({time + i * step, step, element.value0, element.quality, false, serial_});
    }
    elements.push_back(element);
  }

  void add_pair(const mcs::Job& job, std::vector<Element>& elements, std::vector<Sample>& samples,
                uint64_t time, uint64_t step, uint32_t count) {
    Element element;
    element.kind = kElemSamples;
    element.time = time;
    element.step = step;
    element.count = count;
    element.quality = rng_() % 6;
    element.value0 = random_value(job.value_int);
    element.value1 = random_value(job.value_int);
    ++serial_;
    samples.push_back({time, step, element.value0, element.quality, false, serial_});
    if (count > 1) samples.push_back({time + step, step, element.value1, element.quality, false, serial_});
    elements.push_back(element);
  }

  void add_linear(std::vector<Element>& elements, std::vector<Sample>& samples, uint64_t time,
                  uint64_t step, int32_t first, int32_t slope, uint32_t count) {
    Element element;
    element.kind = kElemLinear;
    element.time = time;
    element.step = step;
    element.count = count;
    element.quality = rng_() % 6;
    element.slope = slope;
    element.value0 = static_cast<uint32_t>(first);
    element.value1 = static_cast<uint32_t>(static_cast<int64_t>(first) + static_cast<int64_t>(count - 1) * slope);
    ++serial_;
    for (uint32_t i = 0; i < count; ++i) {
      const int64_t value = static_cast<int64_t>(first) + static_cast<int64_t>(i) * slope;
      samples.push_back({time + i * step, step, static_cast<uint32_t>(value), element.quality, true, serial_});
    }
    elements.push_back(element);
  }

  // a slope whose samples all stay in the signed 32-bit range
  int32_t random_slope(int32_t first, uint32_t count) {
    int64_t slope = 0;
    switch (rng_() % 6) {
      case 0: slope = 0; break;
      case 1: slope = 1; break;
      case 2: slope = 1 + static_cast<int64_t>(rng_() % 100); break;
      case 3: slope = 1 + static_cast<int64_t>(rng_() % 100000); break;
      case 4: slope = 1 + static_cast<int64_t>(rng_() % ((1ull << 31) / count)); break;
      default: slope = static_cast<int64_t>(rng_() % (1ull << 31)); break;
    }
    if (rng_() & 1) slope = -slope;
    const int64_t span = static_cast<int64_t>(count - 1);
    for (int attempt = 0; attempt < 2; ++attempt) {
      const int64_t last = first + span * slope;
      if (last >= INT32_MIN && last <= INT32_MAX) return static_cast<int32_t>(slope);
      slope = -slope;
    }
    // the largest slope of this sign that still fits
    if (span == 0) return 0;
    const int64_t room = slope > 0 ? INT32_MAX - static_cast<int64_t>(first) : static_cast<int64_t>(first) - INT32_MIN;
    const int64_t fit = room / span;
    return static_cast<int32_t>(slope > 0 ? fit : -fit);
  }

  void end_block(std::vector<Element>& elements, std::vector<std::vector<Sample>>& block_samples,
                 std::vector<Sample>& samples) {
    Element end;
    end.kind = kElemEnd;
    end.status = 0x01;
    end.offset = static_cast<uint32_t>(rng_() % (1u << 17));
    elements.push_back(end);
    block_samples.push_back(samples);
    samples.clear();
  }

  // bucket layouts around the job's own samples
  void make_buckets(mcs::Job& job, bool throughput, const std::vector<std::vector<Sample>>& block_samples) {
    std::vector<const Sample*> all;
    for (const auto& samples : block_samples) {
      for (const Sample& sample : samples) all.push_back(&sample);
    }
    if (throughput && aligned_buckets_ && !all.empty()) {
      // edges fall between runs of three samples and never inside one
      job.bucket_count = 1024;
      job.bucket_origin = all.front()->time;
      job.bucket_width = 300;
      return;
    }
    if (throughput || all.empty()) {
      job.bucket_count = 0;
      job.bucket_origin = rng_();
      job.bucket_width = rng_();
      return;
    }
    switch (rng_() % 8) {
      case 0: job.bucket_count = 0; break;
      case 1: job.bucket_count = 1; break;
      case 2: job.bucket_count = 2 + rng_() % 8; break;
      case 3: job.bucket_count = 1024; break;
      default: job.bucket_count = 1 + rng_() % 1024; break;
    }
    const Sample& anchor = *all[rng_() % all.size()];
    const uint64_t first = all.front()->time;
    const uint64_t last = all.back()->time;
    const uint64_t jitter = rng_() % (anchor.step * 3 + 1);
    switch (rng_() % 4) {
      case 0: job.bucket_origin = first; break;
      case 1: job.bucket_origin = anchor.time - std::min(jitter, anchor.time); break;
      case 2: job.bucket_origin = anchor.time + std::min<uint64_t>(jitter, ~0ull - anchor.time); break;
      default: job.bucket_origin = rng_() % 4 == 0 ? 0 : anchor.time; break;
    }
    const uint64_t range = last - std::min(job.bucket_origin, last);
    switch (rng_() % 7) {
      case 0: job.bucket_width = 1; break;
      case 1: job.bucket_width = 1 + rng_() % 16; break;
      case 2: job.bucket_width = anchor.step * (1 + rng_() % 4); break;
      case 3: job.bucket_width = anchor.step * (1 + rng_() % 4) + 1 + rng_() % anchor.step; break;
      case 4: job.bucket_width = range / (job.bucket_count ? job.bucket_count : 1) + 1 + rng_() % 3; break;
      case 5: job.bucket_width = 1 + (rng_() >> (rng_() % 64)); break;
      default: job.bucket_width = 1 + rng_() % (anchor.step * 8 + 1); break;
    }
  }

  // the dispatcher gives each block the position and high bound of its first sample
  void assign_positions(const mcs::Job& job, std::vector<Element>& elements) {
    size_t begin = 0;
    uint64_t time = 0;
    for (size_t i = 0; i < elements.size(); ++i) {
      if (elements[i].kind != kElemEnd) continue;
      for (size_t j = begin; j < i; ++j) {
        if (elements[j].count > 0) {
          time = elements[j].time;
          break;
        }
      }
      const uint32_t position = bucket_position(job, time);
      for (size_t j = begin; j <= i; ++j) {
        elements[j].bucket_pos = position;
        elements[j].bucket_edge = bucket_high(job, position);
      }
      begin = i + 1;
    }
  }

  void make_blocks(const mcs::Job& job, bool throughput, std::vector<Element>& elements,
                   std::vector<std::vector<Sample>>& block_samples) {
    // runs of short blocks let a slow summary consumer hold summaries while partials of later blocks wait
    const bool short_blocks = !throughput && rng_() % 5 == 0;
    const int blocks = throughput ? 4 : short_blocks ? 6 + static_cast<int>(rng_() % 15) : 1 + static_cast<int>(rng_() % 5);
    // some jobs sit near the top of the time range so a bound of 2^64 - 1 is reached
    // and the rate job stays low enough to hold all its elements
    uint64_t time = (!throughput && rng_() % 4 == 0) ? ~0ull - (rng_() >> (rng_() % 64))
                                                     : rng_() >> (2 + rng_() % 40);
    for (int b = 0; b < blocks; ++b) {
      // gaps that keep every run start on a multiple of three samples from the first
      const uint64_t gap = aligned_buckets_ ? 3 * (rng_() % 1000) : rng_() % 5000;
      if (time > ~0ull - gap - 1) break;
      time += gap;
      std::vector<Sample> samples;
      uint32_t budget = throughput ? 12000
                        : short_blocks ? 1 + static_cast<uint32_t>(rng_() % 40)
                                       : 1 + static_cast<uint32_t>(rng_() % (rng_() % 4 ? 400 : 20000));
      uint64_t step = aligned_buckets_ ? 1 : random_step();
      uint8_t quality = rng_() % 6;
      uint32_t value = random_value(job.value_int);
      while (budget > 0 && samples.size() < kMaxBlockSamples) {
        if (!throughput && rng_() % 6 == 0) step = random_step();
        if (rng_() % 8 == 0) quality = rng_() % 6;
        Element element;
        element.time = time;
        element.step = step;
        element.quality = quality;
        const bool literal = !throughput && rng_() % 3 == 0;
        const bool linear = !literal && !throughput && job.value_int && rng_() % 3 == 0;
        int32_t first = 0, slope = 0;
        if (linear) {
          element.kind = kElemLinear;
          element.count = std::min<uint32_t>(random_count(), budget);
          first = static_cast<int32_t>(rng_() % 2 ? random_value(true) : static_cast<uint32_t>(value));
          slope = random_slope(first, element.count);
          element.slope = slope;
          element.value0 = static_cast<uint32_t>(first);
          element.value1 = static_cast<uint32_t>(static_cast<int64_t>(first) +
                                                 static_cast<int64_t>(element.count - 1) * slope);
          value = element.value1;
        } else if (literal) {
          element.kind = kElemSamples;
          element.count = std::min<uint32_t>(1 + rng_() % 2, budget);
          element.value0 = random_value(job.value_int);
          element.value1 = random_value(job.value_int);
        } else {
          element.kind = kElemRun;
          element.count = throughput ? 3 : std::min<uint32_t>(random_count(), budget);
          if (rng_() % 3) value = random_value(job.value_int);
          element.value0 = value;
        }
        // the decoder never passes a run whose end passes 2^64 - 1
        const unsigned __int128 end = static_cast<unsigned __int128>(time) +
            static_cast<unsigned __int128>(element.count) * step;
        if (end > ~0ull) break;
        ++serial_;
        for (uint32_t i = 0; i < element.count; ++i) {
          uint32_t sample_value = (literal && i == 1) ? element.value1 : element.value0;
          if (linear) sample_value = static_cast<uint32_t>(static_cast<int64_t>(first) + static_cast<int64_t>(i) * slope);
          samples.push_back({time, step, sample_value, quality, linear, serial_});
          time += step;
        }
        budget -= element.count;
        elements.push_back(element);
      }
      Element end;
      end.kind = kElemEnd;
      end.status = (rng_() % 5 == 0) ? 0x36 : 0x01;
      end.offset = static_cast<uint32_t>(rng_() % (1u << 17));
      elements.push_back(end);
      block_samples.push_back(samples);
    }
  }

  uint32_t sample_bound(const std::vector<std::vector<Sample>>& block_samples) {
    if (block_samples.empty()) return static_cast<uint32_t>(rng_());
    const auto& samples = block_samples[rng_() % block_samples.size()];
    if (samples.empty()) return static_cast<uint32_t>(rng_());
    const int64_t value = static_cast<int32_t>(samples[rng_() % samples.size()].value);
    const int64_t bound = value + static_cast<int64_t>(rng_() % 5) - 2;
    return static_cast<uint32_t>(std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, bound)));
  }

  uint64_t random_time_bound(const std::vector<std::vector<Sample>>& block_samples) {
    switch (rng_() % 8) {
      case 0: return 0;
      case 1: return ~0ull;
      default: {
        if (block_samples.empty()) return rng_();
        const auto& samples = block_samples[rng_() % block_samples.size()];
        if (samples.empty()) return rng_();
        const Sample& sample = samples[rng_() % samples.size()];
        const uint64_t jitter = sample.step > 1 ? rng_() % sample.step : 0;
        return (rng_() & 1) ? sample.time + jitter : sample.time - std::min(jitter, sample.time);
      }
    }
  }

  void make_predicate(mcs::Job& job, bool throughput,
                      const std::vector<std::vector<Sample>>& block_samples) {
    job.term_count = throughput ? 2 : rng_() % 9;
    job.product_count = 1 + rng_() % 8;
    for (unsigned t = 0; t < 8; ++t) {
      mcs::Term& term = job.terms[t];
      if (t >= job.term_count) {
        // unused terms carry noise that must be ignored
        term.kind = rng_() % 4;
        term.low = rng_();
        term.high = rng_();
        continue;
      }
      term.kind = throughput ? (t == 0 ? mcs::kTermValue : mcs::kTermQuality) : rng_() % 3;
      if (term.kind == mcs::kTermValue) {
        uint64_t noise = rng_() << 32;
        term.low = noise | random_value(job.value_int);
        term.high = (rng_() << 32) | random_value(job.value_int);
        // integer bounds on and beside the samples, so value edges fall inside linear segments
        if (job.value_int && rng_() % 2) {
          term.low = (rng_() << 32) | sample_bound(block_samples);
          term.high = (rng_() << 32) | sample_bound(block_samples);
        }
        if (rng_() % 3) {
          const uint32_t low = static_cast<uint32_t>(term.low), high = static_cast<uint32_t>(term.high);
          if (mcs::value_key(job.value_int, low) > mcs::value_key(job.value_int, high)) {
            term.low = (term.low & ~0xffffffffull) | high;
            term.high = (term.high & ~0xffffffffull) | low;
          }
        }
      } else if (term.kind == mcs::kTermTime) {
        term.low = random_time_bound(block_samples);
        term.high = random_time_bound(block_samples);
        if (rng_() % 4 && term.low > term.high) std::swap(term.low, term.high);
      } else {
        term.low = rng_() % 7;
        term.high = rng_() % 7;
        if (rng_() % 3 && term.low > term.high) std::swap(term.low, term.high);
      }
    }
    const uint8_t term_mask = static_cast<uint8_t>((1u << job.term_count) - 1);
    for (unsigned p = 0; p < 8; ++p) {
      if (p >= job.product_count) {
        job.products[p].use_mask = static_cast<uint8_t>(rng_());
        job.products[p].negate_mask = static_cast<uint8_t>(rng_());
        continue;
      }
      job.products[p].use_mask = static_cast<uint8_t>(rng_()) & term_mask;
      if (rng_() % 6 == 0) job.products[p].use_mask = 0;
      job.products[p].negate_mask = static_cast<uint8_t>(rng_()) & term_mask;
    }
  }

  // distinct time-term edges strictly inside the run's sample times, and up to two divisions for
  // bucket edges per piece that the term edges leave
  uint64_t edges_inside(const mcs::Job& job, const Element& element) {
    const uint64_t last = element.time + (element.count - 1) * element.step;
    const bool bucket_edge = bucket_position(job, element.time) != bucket_position(job, last);
    std::set<uint64_t> edges;
    for (unsigned t = 0; t < job.term_count; ++t) {
      const mcs::Term& term = job.terms[t];
      if (term.kind != mcs::kTermTime) continue;
      if (term.low > element.time && term.low <= last) edges.insert(term.low);
      if (term.high != ~0ull && term.high + 1 > element.time && term.high + 1 <= last) {
        edges.insert(term.high + 1);
      }
    }
    return edges.size() + (bucket_edge ? 2 * (edges.size() + 1) : 0);
  }

  // term edges and bucket edges inside a linear element, at most one division each
  uint64_t linear_edges_inside(const mcs::Job& job, const Element& element) {
    const uint64_t last = element.time + (element.count - 1) * element.step;
    std::set<uint64_t> edges;
    for (unsigned t = 0; t < job.term_count; ++t) {
      const mcs::Term& term = job.terms[t];
      if (term.kind != mcs::kTermTime) continue;
      if (term.low > element.time && term.low <= last) edges.insert(term.low);
      if (term.high != ~0ull && term.high + 1 > element.time && term.high + 1 <= last) {
        edges.insert(term.high + 1);
      }
    }
    return edges.size() + bucket_position(job, last) - bucket_position(job, element.time);
  }

  // every piece of a predicate word covers the next samples of its block with their match,
  // values and bucket position
  void take_word() {
    ++words_checked_;
    const unsigned valid = top_->piece_valid_o;
    if (top_->pred_block_end_o) {
      check(valid == 0, "block end word with a piece", valid);
      const bool at_end = !words_.empty() && words_.front().end;
      check(at_end, "block end before the block's last sample", words_.size());
      if (at_end) words_.pop_front();
      word_class_ = kNone;
      return;
    }
    check((valid & 1) != 0, "word without a first piece", valid);
    int word_changes = 0;
    for (int p = 0; p < 2; ++p) {
      if (((valid >> p) & 1) == 0) continue;
      const uint64_t time = p ? top_->piece1_time_o : top_->piece0_time_o;
      const uint64_t step = p ? top_->piece1_step_o : top_->piece0_step_o;
      const uint32_t count = p ? top_->piece1_count_o : top_->piece0_count_o;
      const uint32_t value = p ? top_->piece1_value_o : top_->piece0_value_o;
      const uint32_t last_value = p ? top_->piece1_last_o : top_->piece0_last_o;
      const uint64_t sum = p ? top_->piece1_sum_o : top_->piece0_sum_o;
      const uint32_t position = p ? top_->piece1_pos_o : top_->piece0_pos_o;
      const bool match = (top_->piece_match_o >> p) & 1;
      const bool recovery = (top_->piece_recovery_o >> p) & 1;
      const int cls = match ? kHold : recovery ? kRecovery : kNone;
      check(!(match && recovery), "piece both hold and recovery", time);
      const bool linear = (top_->piece_linear_o >> p) & 1;
      check(count > 0, "piece of no samples", time);
      bool times = true, matches = true, kinds = true, one_element = true, values = true, positions = true;
      bool inside = true;
      WordSample first, last;
      for (uint32_t j = 0; j < count; ++j) {
        if (words_.empty() || words_.front().end) {
          inside = false;
          break;
        }
        const WordSample sample = words_.front();
        words_.pop_front();
        if (j == 0) first = sample;
        last = sample;
        times &= sample.time == time + j * step && sample.step == step;
        matches &= sample.cls == cls;
        kinds &= sample.linear == linear;
        one_element &= sample.element == first.element;
        values &= linear || sample.value == value;
        positions &= !match || sample.position == position;
      }
      ++pieces_checked_;
      if (linear) ++linear_pieces_checked_;
      check(inside, "piece runs past its block", time);
      check(times, "piece sample times", time);
      check(matches, "piece sample classes", time);
      ++class_pieces_[cls];
      if (word_class_ != kNone && cls != word_class_) ++word_changes;
      word_class_ = cls;
      check(kinds, "piece kind", linear);
      check(one_element, "piece spans two elements", time);
      check(values, "piece sample values", value);
      check(positions, "matching piece bucket position", position);
      if (linear) {
        const uint64_t want_sum = static_cast<uint64_t>(static_cast<int64_t>(static_cast<int32_t>(first.value)) +
                                                        static_cast<int32_t>(last.value)) & kSumMask;
        check(value == first.value, "linear piece first value", value);
        check(last_value == last.value, "linear piece last value", last_value);
        check(sum == want_sum, "linear piece value sum", sum);
      } else {
        check(last_value == value, "flat piece last value", last_value);
        check(sum == (static_cast<uint64_t>(value) << 1), "flat piece value sum", sum);
      }
    }
    if (word_changes == 2) ++double_closes_;
  }

  void set_wide(VlWide<16>& wide, int index, uint64_t value) {
    wide[2 * index] = static_cast<uint32_t>(value);
    wide[2 * index + 1] = static_cast<uint32_t>(value >> 32);
  }

  void drive_job(const mcs::Job& job) {
    top_->job_value_int_i = job.value_int;
    top_->job_nan_ordered_i = job.nan_ordered;
    top_->job_term_count_i = job.term_count;
    top_->job_product_count_i = job.product_count;
    top_->job_pattern_i = recovery_mask_ != 0;
    top_->job_recovery_mask_i = recovery_mask_;
    uint32_t kinds = 0;
    uint64_t use = 0, negate = 0;
    for (unsigned t = 0; t < 8; ++t) {
      kinds |= static_cast<uint32_t>(job.terms[t].kind & 3) << (2 * t);
      set_wide(top_->term_low_i, t, job.terms[t].low);
      set_wide(top_->term_high_i, t, job.terms[t].high);
      use |= static_cast<uint64_t>(job.products[t].use_mask) << (8 * t);
      negate |= static_cast<uint64_t>(job.products[t].negate_mask) << (8 * t);
    }
    top_->job_bucket_count_i = job.bucket_count;
    top_->job_bucket_origin_i = job.bucket_origin;
    top_->job_bucket_width_i = job.bucket_width;
    top_->term_kind_i = kinds;
    top_->product_use_i = use;
    top_->product_negate_i = negate;
  }

  void drive_element(const Element& element) {
    top_->elem_kind_i = element.kind;
    top_->elem_count_i = element.count;
    top_->elem_value0_i = element.value0;
    top_->elem_value1_i = element.value1;
    top_->elem_slope_i = static_cast<uint32_t>(element.slope);
    top_->elem_crossing_i = element.crossing;
    top_->elem_time_i = element.time;
    top_->elem_step_i = element.step;
    top_->elem_quality_i = element.quality;
    top_->elem_status_i = element.status;
    top_->elem_offset_i = element.offset;
    top_->elem_bucket_pos_i = element.bucket_pos;
    top_->elem_bucket_edge_i[0] = static_cast<uint32_t>(element.bucket_edge);
    top_->elem_bucket_edge_i[1] = static_cast<uint32_t>(element.bucket_edge >> 32);
    top_->elem_bucket_edge_i[2] = static_cast<uint32_t>(element.bucket_edge >> 64);
  }

  // a second requester keeps the shared divider busy at random
  void drive_other() {
    if (other_phase_ == 0 && rng_() % 4 == 0) {
      other_dividend_ = rng_();
      other_divisor_ = 1 + (rng_() >> (rng_() % 64));
      other_phase_ = 1;
    }
    top_->other_req_valid_i = other_phase_ == 1;
    top_->other_dividend_i = other_dividend_;
    top_->other_divisor_i = other_divisor_;
  }

  void observe_other(bool granted) {
    if (granted) other_phase_ = 2;
  }

  void check_other_response() {
    if (!top_->other_rsp_valid_o) return;
    check(other_phase_ == 2, "divider answered the other requester unasked", other_phase_);
    check(top_->div_quotient_o == other_dividend_ / other_divisor_, "other requester quotient", other_dividend_);
    check(top_->div_remainder_o == other_dividend_ % other_divisor_, "other requester remainder", other_dividend_);
    other_phase_ = 0;
  }

  // intervals and partials each keep their order, and the block end follows both
  void take_record(std::deque<BlockRecords>& records) {
    Record got;
    got.kind = top_->rec_kind_o;
    got.start = top_->rec_start_o;
    got.end = top_->rec_end_o;
    got.count = top_->rec_count_o;
    got.at_first = top_->rec_at_first_o;
    got.at_last = top_->rec_at_last_o;
    got.recovery = top_->rec_recovery_o;
    got.bucket = top_->rec_bucket_o;
    BlockRecords& block = records.front();
    if (got.kind == kRecordBlockEnd) {
      check(block.intervals.empty(), "block end ahead of an interval", block.intervals.size());
      check(block.partials.empty(), "block end ahead of a bucket partial", block.partials.size());
      check(got.start == 0 && got.end == 0 && got.count == 0 && !got.at_first && !got.at_last &&
                !got.recovery && got.bucket == 0,
            "block end record fields zero", got.start);
      records.pop_front();
      return;
    }
    std::deque<Record>* list = nullptr;
    if (got.kind == kRecordInterval) list = &block.intervals;
    if (got.kind == kRecordBucket) list = &block.partials;
    check(list != nullptr, "record kind", got.kind);
    if (list == nullptr) return;
    check(!list->empty(), got.kind == kRecordInterval ? "unexpected interval" : "unexpected bucket partial",
          got.start);
    if (list->empty()) return;
    const Record want = list->front();
    list->pop_front();
    if (verbose_ && (got.start != want.start || got.end != want.end || got.count != want.count ||
                     got.bucket != want.bucket)) {
      std::printf("  kind %d want start 0x%llx end 0x%llx count %u bucket %u, got 0x%llx 0x%llx %u %u\n",
                  got.kind, static_cast<unsigned long long>(want.start),
                  static_cast<unsigned long long>(want.end), want.count, want.bucket,
                  static_cast<unsigned long long>(got.start), static_cast<unsigned long long>(got.end),
                  got.count, got.bucket);
    }
    if (got.kind == kRecordInterval) {
      check(got.start == want.start, "interval start", got.start);
      check(got.end == want.end, "interval end", got.end);
      check(got.count == want.count, "interval count", got.count);
      check(got.at_first == want.at_first, "interval at_first", got.at_first);
      check(got.at_last == want.at_last, "interval at_last", got.at_last);
      check(got.recovery == want.recovery, "interval class", got.recovery);
      if (got.recovery) ++recovery_records_;
    } else {
      ++partials_checked_;
      check(got.bucket == want.bucket, "partial bucket", got.bucket);
      check(got.count == want.count, "partial count", got.count);
      check(got.start == want.start, "partial time in range", got.start);
      check(static_cast<uint32_t>(got.end) == static_cast<uint32_t>(want.end), "partial min", got.end);
      check((got.end >> 32) == (want.end >> 32), "partial max", got.end);
      check(!got.at_first && !got.at_last && !got.recovery, "partial flags zero", got.at_first);
    }
  }

  void compare_summary(const Summary& want) {
    check(top_->sum_status_o == want.status, "summary status", top_->sum_status_o);
    check(top_->sum_offset_o == want.offset, "summary offset", top_->sum_offset_o);
    check(top_->sum_count_o == want.count, "summary count", top_->sum_count_o);
    check(top_->sum_time_in_range_o == want.time_in_range, "summary time in range", top_->sum_time_in_range_o);
    check(top_->sum_min_o == want.min_value, "summary min", top_->sum_min_o);
    check(top_->sum_max_o == want.max_value, "summary max", top_->sum_max_o);
    check(top_->sum_first_time_o == want.first_time, "summary first time", top_->sum_first_time_o);
    check(top_->sum_first_value_o == want.first_value, "summary first value", top_->sum_first_value_o);
    check(top_->sum_last_time_o == want.last_time, "summary last time", top_->sum_last_time_o);
    check(top_->sum_last_value_o == want.last_value, "summary last value", top_->sum_last_value_o);
    check(top_->sum_total_o == want.sum, "summary sum", top_->sum_total_o);
    check(top_->sum_overflow_o == want.overflow, "summary overflow", top_->sum_overflow_o);
  }

  void run_job(const mcs::Job& job, const std::vector<Element>& elements, std::deque<BlockRecords>& records,
               std::deque<Summary>& summaries, bool throughput, uint64_t abort_at,
               uint64_t division_bound) {
    // job start, with a pending abort still high in that cycle
    drive_job(job);
    top_->job_start_i = 1;
    top_->abort_i = abort_pending_;
    const bool offer_at_start = !elements.empty() && (offer_rng_() & 1);
    top_->elem_valid_i = offer_at_start;
    if (offer_at_start) drive_element(elements[0]);
    top_->rec_ready_i = rng_() & 1;
    top_->sum_ready_i = rng_() & 1;
    drive_other();
    top_->eval();
    // an element offered in the job start cycle is taken and dropped only under abort
    if (offer_at_start) {
      check(top_->elem_ready_o == abort_pending_, "element handshake in job start cycle", abort_pending_);
      ++flush_offers_;
    }
    if (abort_pending_) {
      check(!top_->rec_valid_o, "record in job start cycle under abort", top_->rec_kind_o);
      check(!top_->sum_valid_o, "summary in job start cycle under abort", top_->sum_count_o);
    }
    observe_other(top_->other_req_ready_o);
    tick();
    check_other_response();
    top_->job_start_i = 0;
    top_->abort_i = 0;
    abort_pending_ = false;

    size_t next = 0;
    uint64_t quiet = 0;
    uint64_t divisions = 0;
    uint64_t first_accept = 0, last_accept = 0;
    bool presenting = false;
    bool aborting = false;
    bool offer_in_abort = false;
    int abort_cycles = 0;
    int abort_age = 0;
    const uint64_t job_begin = cycle_;
    const uint64_t job_limit = kJobCycleBase + kJobCyclesPerElement * elements.size() +
                               kJobCyclesPerDivision * division_bound;
    const int ready_percent = throughput ? 100 : 30 + static_cast<int>(rng_() % 71);
    const int summary_percent =
        slow_summaries_ ? 3 : (throughput || rng_() % 3) ? ready_percent : 2 + static_cast<int>(rng_() % 10);
    while (true) {
      const bool elements_left = next < elements.size();
      if (!aborting && !elements_left && records.empty() && summaries.empty()) break;
      if (aborting && abort_cycles-- <= 0) break;

      const bool abort_now = abort_at == kAbortAfterGrant ? divisions > 0 : next >= abort_at;
      if (!aborting && abort_at > 0 && abort_now) {
        aborting = true;
        abort_age = 0;
        abort_cycles = 1 + static_cast<int>(rng_() % 60);
        offer_in_abort = offer_rng_() & 1;
        records.clear();
        summaries.clear();
        words_.clear();
      }
      top_->abort_i = aborting;
      if (!presenting && elements_left && !aborting) {
        presenting = throughput || rng_() % 4 != 0;
      }
      if (aborting && offer_in_abort && !presenting && elements_left) presenting = true;
      top_->elem_valid_i = presenting && (!aborting || offer_in_abort);
      if (presenting) drive_element(elements[next]);
      top_->rec_ready_i = static_cast<int>(rng_() % 100) < ready_percent;
      top_->sum_ready_i = static_cast<int>(rng_() % 100) < summary_percent;
      drive_other();
      top_->eval();

      // the output registers clear at the first edge under abort, so only that cycle may
      // still present a record or a summary
      if (aborting) {
        if (abort_age > 0) {
          check(!top_->rec_valid_o, "record under abort", top_->rec_kind_o);
          check(!top_->sum_valid_o, "summary under abort", top_->sum_count_o);
        }
        ++abort_age;
      }

      if (aborting && top_->elem_valid_i) {
        check(top_->elem_ready_o, "element refused under abort", next);
        ++flush_offers_;
      }

      if (top_->pred_take_o && !aborting) take_word();

      bool progress = false;
      observe_other(top_->other_req_ready_o);
      if (top_->lane_div_grant_o) ++divisions;
      if (top_->elem_valid_i && top_->elem_ready_o) {
        if (first_accept == 0) first_accept = cycle_;
        last_accept = cycle_;
        ++next;
        presenting = false;
        progress = true;
      }
      if (top_->rec_valid_o && top_->rec_ready_i) {
        progress = true;
        if (!aborting) {
          check(!records.empty(), "unexpected record", top_->rec_kind_o);
          if (!records.empty()) {
            take_record(records);
            ++records_checked_;
          }
        }
      }
      if (top_->sum_valid_o && top_->sum_ready_i) {
        progress = true;
        if (!aborting) {
          check(!summaries.empty(), "unexpected summary", top_->sum_count_o);
          if (!summaries.empty()) {
            compare_summary(summaries.front());
            ++summaries_checked_;
            summaries.pop_front();
          }
        }
      }
      tick();
      check_other_response();
      quiet = progress ? 0 : quiet + 1;
      if (quiet > kWatchdogCycles) {
        check(false, "watchdog: no progress", next);
        break;
      }
      // a design that repeats outputs makes progress forever
      if (cycle_ - job_begin > job_limit || failed_ > kFailureLimit) {
        check(false, "job did not finish", next);
        break;
      }
    }
    if (aborting) {
      ++aborts_;
      abort_pending_ = true;
      return;
    }
    total_divisions_ += divisions;
    check(records.empty() && summaries.empty(), "results left over", records.size());
    check(words_.empty(), "samples left without a predicate word", words_.size());
    check(divisions <= division_bound, "more divisions than edges inside runs", divisions);
    if (division_bound == 0) check(divisions == 0, "division without an edge inside a run", divisions);
    if (throughput) {
      // each bucket edge between two elements of a block costs one cursor step
      uint64_t edges = 0;
      uint32_t block_position = 0;
      bool block_open = false;
      for (const Element& element : elements) {
        if (element.kind == kElemEnd) {
          block_open = false;
          continue;
        }
        const uint32_t position = bucket_position(job, element.time);
        if (block_open) edges += position - block_position;
        block_position = position;
        block_open = true;
      }
      // a linear segment that crosses c value edges may take max(1, c) cycles
      const std::vector<int64_t> value_edge_list = value_edges(job);
      uint64_t cost = 0;
      uint64_t crossed = 0;
      for (const Element& element : elements) {
        const int c = element.kind == kElemLinear ? crossings(value_edge_list, element) : 0;
        cost += std::max(1, c);
        crossed += c > 0;
      }
      const uint64_t span = last_accept - first_accept + 1;
      const double rate = static_cast<double>(next) / static_cast<double>(span);
      check(elements.size() >= kMinRateElements, "throughput job too short to measure", elements.size());
      check(next == elements.size(), "throughput job left elements unaccepted", next);
      if (edges == 0 && cost == elements.size()) check(rate >= kMinElementRate, "element rate below 0.99 per cycle", span);
      check(span <= cost + edges + 16, "max(1, c) cycles per element and one cycle per edge", span);
      std::printf("throughput job: %zu of %zu elements (%llu crossing, %llu element cycles due) and %llu bucket "
                  "edges in %llu cycles, %.4f per cycle\n",
                  next, elements.size(), static_cast<unsigned long long>(crossed),
                  static_cast<unsigned long long>(cost), static_cast<unsigned long long>(edges),
                  static_cast<unsigned long long>(span), rate);
    }
  }

  void tick() {
    top_->clk_i = 1;
    top_->eval();
    ++cycle_;
    top_->clk_i = 0;
    top_->eval();
  }

  Vtb_pred* top_;
  std::mt19937_64 rng_;
  // elements offered during a flush draw apart, so the other stimulus stays as it was
  std::mt19937_64 offer_rng_;
  uint64_t flush_offers_ = 0;
  uint64_t cycle_ = 0;
  int job_number_ = 0;
  bool abort_pending_ = false;
  bool verbose_ = false;
  bool narrow_values_ = false;
  int aborts_ = 0;
  uint64_t total_divisions_ = 0;
  uint64_t records_checked_ = 0;
  uint64_t summaries_checked_ = 0;
  uint64_t partials_checked_ = 0;
  bool slow_summaries_ = false;
  uint64_t serial_ = 0;
  std::deque<WordSample> words_;
  uint64_t words_checked_ = 0;
  uint64_t pieces_checked_ = 0;
  uint64_t linear_pieces_checked_ = 0;
  uint8_t recovery_mask_ = 0;
  int pattern_jobs_ = 0;
  int word_class_ = kNone;
  uint64_t class_pieces_[3] = {};
  uint64_t recovery_records_ = 0;
  uint64_t double_closes_ = 0;

 public:
  bool aligned_buckets_ = false;
  int other_phase_ = 0;
  uint64_t other_dividend_ = 0;
  uint64_t other_divisor_ = 1;
  int checks_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  int jobs = 60;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (arg[0]) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  if (const char* arg = context.commandArgsPlusMatch("jobs=")) {
    if (arg[0]) jobs = std::atoi(arg + 6);
  }

  std::mt19937_64 plan(seed ^ 0x5a5a5a5aull);
  Bench bench(&context, seed);
  bench.set_verbose(context.commandArgsPlusMatch("verbose")[0] != 0);
  bench.reset();
  bench.random_job(true, 0);
  bench.aligned_buckets_ = true;
  bench.random_job(true, 0);
  bench.aligned_buckets_ = false;
  for (int which = 0; which < 9; ++which) {
    bench.bucket_job(which, true);
    bench.bucket_job(which, false);
  }
  bench.abort_open_jobs();
  for (int which = 0; which < 8; ++which) {
    bench.linear_job(which, false);
    bench.linear_job(which, true);
  }
  bench.linear_throughput_job();
  for (int which = 0; which < 5; ++which) {
    bench.pattern_job(which);
  }
  for (int job = 0; job < jobs && bench.failed() <= kFailureLimit; ++job) {
    switch (plan() % 8) {
      case 0: bench.random_job(false, 1 + plan() % 40); break;
      case 1: bench.random_job(false, kAbortAfterGrant); break;
      default: bench.random_job(false, 0); break;
    }
  }
  // reset with a job in flight, then a clean job
  bench.random_job(false, 5);
  bench.reset();
  bench.random_job(false, 0);

  bench.print_statistics();
#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  const bool passed = bench.failed() == 0 && bench.checks() > 0;
  std::printf("pred: %d checks, %d failed\n", bench.checks(), bench.failed());
  return passed ? 0 : 1;
}
