#include <algorithm>

#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

enum Shape { kLiteral, kRuns, kXor, kShapes };

constexpr uint32_t kWatchdogReset = 0x00100000;

const char* const kShapeNames[kShapes] = {"literal group", "ten runs and a quality change",
                                          "XOR group and two runs"};

// one-byte delta and count fields, values kept to positive subnormals
mcs::Segment short_run(Random& random) {
  return mcs::run_segment(int32_t(random.range(0, 63)), uint32_t(random.range(1, 127)));
}

// 32 bytes of elements and no end marker
std::vector<mcs::Segment> beat_segments(Random& random, Shape shape) {
  std::vector<mcs::Segment> segments;
  switch (shape) {
    case kLiteral: {
      std::vector<int32_t> deltas;
      for (unsigned i = 0; i < 30; ++i) deltas.push_back(int32_t(random.range(0, 63)));
      segments.push_back(mcs::literal_segment(deltas));
      break;
    }
    case kRuns:
      for (unsigned i = 0; i < 10; ++i) segments.push_back(short_run(random));
      segments.push_back(mcs::quality_segment(uint8_t(random.range(0, 255))));
      break;
    default: {
      // 24 bytes of codes after the tag and count: a 28-bit new window, then reuse codes of
      // 18 bits and repeat codes, with up to 7 pad bits
      std::vector<mcs::XorCode> codes;
      codes.push_back(mcs::xor_new_window(9, 16, uint32_t(random.range(1, 0xffff))));
      unsigned reuses = unsigned(random.range(3, 9));
      unsigned spare = 164 - 18 * reuses;
      unsigned repeats = spare - unsigned(random.range(0, std::min(spare, 7u)));
      std::vector<mcs::XorCode> rest;
      for (unsigned i = 0; i < reuses; ++i) {
        rest.push_back(mcs::xor_reuse(16, uint32_t(random.range(1, 0xffff))));
      }
      for (unsigned i = 0; i < repeats; ++i) rest.push_back(mcs::xor_repeat());
      for (size_t i = rest.size(); i > 1; --i) std::swap(rest[i - 1], rest[random.below(i)]);
      codes.insert(codes.end(), rest.begin(), rest.end());
      segments.push_back(mcs::xor_code_segment(codes));
      segments.push_back(short_run(random));
      segments.push_back(short_run(random));
      break;
    }
  }
  return segments;
}

// end of the last sample, XOR codes included
uint64_t plan_end(const BlockPlan& plan) {
  std::vector<mcs::DecodedSample> samples = mcs::expand_segments(plan.segments, plan.base_time, 0);
  return samples.back().time + samples.back().step;
}

// read latency and backpressure of any kind, every read answered OKAY
void some_traffic(Bench& bench) {
  MemoryOptions& options = bench.axi.options;
  options.read_latency = unsigned(bench.random.range(2, 300));
  options.latency_jitter = unsigned(bench.random.range(0, 200));
  if (bench.random.chance(0.5)) random_traffic(bench, 0.1 * double(bench.random.range(1, 5)));
  std::printf("read latency %u, jitter %u, R valid %.1f\n", options.read_latency,
              options.latency_jitter, options.r_valid);
}

void spread_buckets(mcs::Job& job, const mcs::Archive& archive, uint64_t end, uint16_t count) {
  uint64_t first = archive.headers.front().base_time;
  job.bucket_count = count;
  job.bucket_origin = first;
  job.bucket_width = std::max<uint64_t>(1, (end - first + count - 1) / count);
}

// the job against the model, with a line per block whose status differs
JobRun& run_checked(Bench& bench, Host& host, mcs::Job job,
                    const std::vector<std::string>& labels) {
  prepare_area(host, job);
  JobRun& run = host.submit(job);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  for (uint32_t block = 0; block < job.block_count; ++block) {
    uint8_t status = bench.memory.read_u8(run.job.status_addr + block);
    if (status == run.expected.status[block]) continue;
    std::string offset = "no quarantine entry";
    for (const QlogRecord& entry : run.qlog) {
      if (entry.block_index == block) offset = format("offset %u", entry.offset);
    }
    std::printf("job %u block %u (%s): %s, %s, expected %s at offset %u\n", job.job_id, block,
                labels[block].c_str(), mcs::status_name(status), offset.c_str(),
                mcs::status_name(run.expected.status[block]), run.expected.offset[block]);
  }
  return run;
}

}  // namespace

TB_TEST(powerup_truncated) {
  Layout layout;
  layout.watchdog = kWatchdogReset;
  Host host(bench, layout);
  start(bench, host);
  some_traffic(bench);

  // the shapes turn with the seed, so each lane's first block takes every shape over three seeds
  uint64_t seed = bench.plusarg("seed", 1);
  std::vector<BlockPlan> plans(32);
  std::vector<std::string> labels;
  uint64_t base = 5000000;
  for (uint32_t k = 0; k < plans.size(); ++k) {
    Shape shape = Shape((k + seed) % kShapes);
    plans[k].segments = beat_segments(bench.random, shape);
    plans[k].start_quality = uint8_t(bench.random.range(0, 255));
    plans[k].base_time = base;
    base = plan_end(plans[k]) + bench.random.range(0, 50);
    labels.push_back(kShapeNames[shape]);
  }
  mcs::Archive archive = build_archive(plans, false, 0x800000);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x7a01);
  spread_buckets(job, archive, base, 64);
  mcs::RegConfig regs;
  regs.result_size = host.layout.result_size;
  mcs::Expected dry = mcs::run_reference(bench.memory, job, regs, mcs::Faults());
  for (uint32_t k = 0; k < plans.size(); ++k) {
    bench.checks.equal(archive.headers[k].payload_length, 32,
                       format("block %u payload length (test construction)", k));
    bench.checks.check(dry.status[k] == mcs::kStatusTruncated && dry.offset[k] == 32,
                       format("model gives block %u %s at offset %u, expected TRUNCATED at 32", k,
                              mcs::status_name(dry.status[k]), dry.offset[k]));
  }

  // the first job after reset, then the same blocks again
  run_checked(bench, host, job, labels);
  job.job_id = 0x7a02;
  run_checked(bench, host, job, labels);
}

TB_TEST(powerup_cut_archive) {
  Layout layout;
  layout.watchdog = kWatchdogReset;
  Host host(bench, layout);
  start(bench, host);
  some_traffic(bench);

  mcs::ArchiveSpec spec;
  spec.blocks = 32;
  spec.mean_payload_bytes = 160;
  spec.value_int = bench.random.chance(0.5);
  spec.xor_groups = !spec.value_int;
  spec.window_base = spec.directory_addr = 0x800000;
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());

  // Each payload is cut at a beat end ahead of its end marker. An end that falls between two
  // elements is taken where there is one, because the lane then finds no byte left to decode,
  // and half of them at the first such end, so that many payloads are one beat long.
  std::vector<std::string> labels;
  unsigned between = 0;
  unsigned inside = 0;
  for (uint32_t k = 0; k < archive.headers.size(); ++k) {
    std::vector<uint8_t>& payload = archive.payloads[k];
    mcs::BlockInfo info = block_info(archive.headers[k], archive.value_int);
    std::vector<uint32_t> edges;
    std::vector<uint32_t> ends;
    for (uint32_t length = 32; length < payload.size(); length += 32) {
      mcs::DecodeResult result =
          mcs::decode_block(payload.data(), length, info, mcs::kNoBadOffset, true);
      ends.push_back(length);
      bool edge = result.status == mcs::kStatusTruncated && result.offset == length;
      if (edge) edges.push_back(length);
    }
    if (ends.empty()) {
      labels.push_back("whole, one beat or shorter");
      continue;
    }
    bool at_edge = !edges.empty();
    const std::vector<uint32_t>& choice = at_edge ? edges : ends;
    uint32_t length = at_edge ? edges.front() : 0;
    if (!at_edge || !bench.random.chance(0.5)) length = choice[bench.random.below(choice.size())];
    payload.resize(length);
    between += at_edge;
    inside += !at_edge;
    labels.push_back(
        format("cut to %u bytes %s", length, at_edge ? "between elements" : "inside an element"));
  }
  archive.repack();
  store_raw(bench, archive);
  std::printf("%u payloads cut between elements, %u inside an element, %zu whole\n", between,
              inside, archive.headers.size() - between - inside);
  bench.checks.check(between >= 4,
                     format("%u payloads cut between elements (test construction)", between));

  mcs::Job job = job_for(archive, 0x7b01);
  // the last block's samples before its cut end no later than its whole payload's
  spread_buckets(job, archive, mcs::archive_end(archive), 64);
  mcs::RegConfig regs;
  regs.result_size = host.layout.result_size;
  mcs::Expected dry = mcs::run_reference(bench.memory, job, regs, mcs::Faults());
  for (uint32_t k = 0; k < archive.headers.size(); ++k) {
    if (labels[k].find("between") == std::string::npos) continue;
    uint32_t length = archive.headers[k].payload_length;
    bench.checks.check(dry.status[k] == mcs::kStatusTruncated && dry.offset[k] == length,
                       format("model gives block %u %s at offset %u, expected TRUNCATED at %u", k,
                              mcs::status_name(dry.status[k]), dry.offset[k], length));
  }

  run_checked(bench, host, job, labels);
  job.job_id = 0x7b02;
  run_checked(bench, host, job, labels);
}
