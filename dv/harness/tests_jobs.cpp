#include <algorithm>

#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::Segment;

// bases follow one another with a gap unless a plan already has one
void chain_bases(std::vector<BlockPlan>& plans, uint64_t first, uint64_t gap) {
  uint64_t base = first;
  for (BlockPlan& plan : plans) {
    if (plan.base_time == 0) plan.base_time = base;
    base = block_end(plan) + gap;
  }
}

std::vector<BlockPlan> segment_plans(bool value_int) {
  auto value = [&](float f, int32_t i) -> int32_t {
    return value_int ? i : int32_t(float_bits(f));
  };
  std::vector<BlockPlan> plans(7);

  // runs of one sample, a few and many
  plans[0].segments = {mcs::run_segment(value(1.0f, 5), 1), mcs::run_segment(3, 100),
                       mcs::run_segment(-7, 4000), mcs::run_segment(2, 2), mcs::end_segment()};

  // literal groups, short, 64 and 200 deltas with wrapping deltas
  std::vector<int32_t> wide = {1, -1, 0x7fffffff, int32_t(0x80000000), 100000, -100000, 0};
  std::vector<int32_t> ramp(64, 1);
  std::vector<int32_t> saw;
  for (int i = 0; i < 200; ++i) saw.push_back(i % 2 ? -37 : 41);
  plans[1].segments = {mcs::literal_segment({value(2.5f, 10)}), mcs::literal_segment(wide),
                       mcs::literal_segment(ramp), mcs::literal_segment(saw), mcs::end_segment()};

  // step changes, including one of 2^40 and one of 1
  plans[2].segments = {mcs::step_segment(7),          mcs::run_segment(value(-3.0f, -3), 10),
                       mcs::step_segment(1ull << 40), mcs::run_segment(1, 3),
                       mcs::step_segment(1),          mcs::literal_segment({1, 2, 3, 4}),
                       mcs::step_segment(999),        mcs::run_segment(0, 50),
                       mcs::end_segment()};

  // quality changes around runs and literals
  plans[3].start_quality = 10;
  plans[3].segments = {mcs::run_segment(value(0.25f, 7), 20), mcs::quality_segment(200),
                       mcs::run_segment(1, 20),               mcs::quality_segment(10),
                       mcs::literal_segment({5, -5, 5}),      mcs::quality_segment(255),
                       mcs::run_segment(0, 5),                mcs::end_segment()};

  // longest legal varints
  plans[4].segments = {mcs::run_segment(value(8.0f, 8), 300), mcs::literal_segment({3, -3, 1000}),
                       mcs::step_segment(12345), mcs::run_segment(-1, 2000),
                       mcs::end_segment()};
  for (Segment& segment : plans[4].segments) segment.varint_padding = 9;

  // a single sample block
  plans[5].segments = {mcs::run_segment(value(-0.5f, -1000000), 1), mcs::end_segment()};

  // everything interleaved
  plans[6].start_quality = 50;
  plans[6].segments = {mcs::step_segment(3),          mcs::literal_segment({value(4.0f, 4), 1}),
                       mcs::quality_segment(60),      mcs::run_segment(-1, 17),
                       mcs::step_segment(11),         mcs::literal_segment(ramp),
                       mcs::quality_segment(50),      mcs::run_segment(5, 1000),
                       mcs::end_segment()};
  return plans;
}

}  // namespace

TB_TEST(basic_job) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 8;
  spec.mean_payload_bytes = 1024;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Job job = job_for(archive, 0x101);
  middle_value_term(job, archive);

  JobRun& run = host.submit(job);
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "STATUS.BUSY during the job");
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  host.check(run);

  bench.checks.equal(bench.read(reg::kJobsDone), 1, "JOBS_DONE after one job");
  bench.checks.equal(bench.read(reg::kSqHead), 1, "SQ_HEAD after one job");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS idle after the job");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqCompletion,
                     "IRQ_STATUS.COMPLETION set");
  bench.checks.check(bench.irq(), "irq_o high after the completion");
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  bench.tick(2);
  bench.checks.check(!bench.irq(), "irq_o low after W1C");
}

TB_TEST(segment_types) {
  Host host(bench);
  start(bench, host);

  for (bool value_int : {true, false}) {
    std::vector<BlockPlan> plans = segment_plans(value_int);
    chain_bases(plans, 5000000, 0);
    mcs::Archive archive =
        build_archive(plans, value_int, value_int ? 0x100000 : 0x800000);
    store_raw(bench, archive);

    // value range, time range without a quality band, and an always-true product
    mcs::Job job = job_for(archive, value_int ? 0x201 : 0x202);
    job.value_int = value_int;
    middle_value_term(job, archive, 0);
    add_term(job, mcs::kTermTime, plans[2].base_time + 5, plans[4].base_time + 777, 1);
    add_term(job, mcs::kTermQuality, 100, 220, 1, true);
    run_job(bench, host, job);

    mcs::Job everything = job_for(archive, value_int ? 0x203 : 0x204);
    everything.value_int = value_int;
    run_job(bench, host, everything);
  }
}

TB_TEST(structural_codes) {
  Host host(bench);
  start(bench, host);

  auto good = [] {
    return std::vector<Segment>{mcs::run_segment(5, 10), mcs::literal_segment({1, 2, 3}),
                                mcs::quality_segment(200), mcs::run_segment(-2, 4),
                                mcs::end_segment()};
  };
  enum Fault {
    kNone, kUnknownTag, kTruncatedEnd, kTruncatedVarint, kBadDelta, kBadCount, kBadStep,
    kZeroRun, kZeroLiteral, kCountAboveHeader, kCountAbove65535, kZeroStep, kValueRange,
    kQualityRange, kTimeOrder, kSampleCount, kTrailing
  };
  const std::vector<std::pair<Fault, uint8_t>> faults = {
      {kNone, mcs::kStatusOk},
      {kUnknownTag, mcs::kStatusUnknownSegment},
      {kTruncatedEnd, mcs::kStatusTruncated},
      {kNone, mcs::kStatusOk},
      {kTruncatedVarint, mcs::kStatusTruncated},
      {kBadDelta, mcs::kStatusBadVarint},
      {kBadCount, mcs::kStatusBadVarint},
      {kZeroRun, mcs::kStatusZeroCount},
      {kZeroLiteral, mcs::kStatusZeroCount},
      {kCountAboveHeader, mcs::kStatusCountOverflow},
      {kCountAbove65535, mcs::kStatusCountOverflow},
      {kZeroStep, mcs::kStatusZeroStep},
      {kValueRange, mcs::kStatusValueRange},
      {kQualityRange, mcs::kStatusQualityRange},
      {kTimeOrder, mcs::kStatusTimeOrder},
      {kNone, mcs::kStatusOk},
      {kSampleCount, mcs::kStatusSampleCount},
      {kTrailing, mcs::kStatusTrailingBytes},
      {kNone, mcs::kStatusOk},
      {kBadStep, mcs::kStatusBadVarint},
  };

  std::vector<BlockPlan> plans(faults.size());
  for (size_t k = 0; k < faults.size(); ++k) {
    plans[k].segments = good();
    plans[k].start_quality = 100;
    if (faults[k].first == kZeroRun) plans[k].segments.insert(plans[k].segments.begin() + 1, mcs::run_segment(1, 0));
    if (faults[k].first == kZeroLiteral) {
      plans[k].segments.insert(plans[k].segments.begin() + 1, mcs::literal_segment({}));
    }
    if (faults[k].first == kZeroStep) plans[k].segments.insert(plans[k].segments.begin() + 1, mcs::step_segment(0));
  }
  chain_bases(plans, 1000000, 100);
  // the next block starts inside this one, before its last sample
  for (size_t k = 0; k + 1 < faults.size(); ++k) {
    if (faults[k].first == kTimeOrder) {
      plans[k + 1].base_time = plans[k].base_time + 5;
      uint64_t base = plans[k + 1].base_time;
      for (size_t j = k + 1; j < plans.size(); ++j) {
        plans[j].base_time = base;
        base = block_end(plans[j]) + 100;
      }
    }
  }
  mcs::Archive archive = build_archive(plans, true);

  for (size_t k = 0; k < faults.size(); ++k) {
    std::vector<uint8_t>& payload = archive.payloads[k];
    mcs::Header& header = archive.headers[k];
    auto before_end = payload.end() - 1;
    switch (faults[k].first) {
      case kUnknownTag: payload.insert(before_end, 0x05); break;
      case kTruncatedEnd: payload.pop_back(); break;
      case kTruncatedVarint:
        payload.pop_back();
        payload.insert(payload.end(), {0x01, 0x84});
        break;
      case kBadDelta: payload.insert(before_end, {0x01, 0x80, 0x80, 0x80, 0x80, 0x10, 0x01}); break;
      case kBadCount: payload.insert(before_end, {0x01, 0x02, 0x81, 0x80, 0x80, 0x00}); break;
      case kBadStep:
        payload.insert(before_end, {0x03, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x02});
        break;
      case kCountAboveHeader: header.sample_count -= 1; break;
      case kCountAbove65535: payload.insert(before_end, {0x01, 0x00, 0x80, 0x80, 0x04}); break;
      case kValueRange: header.max_value -= 1; break;
      case kQualityRange: header.quality_high = 150; break;
      case kSampleCount: header.sample_count += 1; break;
      case kTrailing: payload.push_back(0x00); break;
      default: break;
    }
    header.payload_length = uint32_t(payload.size());
  }
  archive.repack();
  fit_window(archive);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0x301);
  job.value_int = true;
  JobRun& run = host.submit(job);
  for (size_t k = 0; k < faults.size(); ++k) {
    bench.checks.equal(run.expected.status[k], faults[k].second,
                       format("model status of directed block %zu (test construction)", k));
  }
  host.wait_done(run);
  host.check(run);
}

TB_TEST(directory_codes) {
  Host host(bench);
  start(bench, host);

  std::vector<BlockPlan> plans(14);
  for (BlockPlan& plan : plans) {
    plan.segments = {mcs::run_segment(3, 40), mcs::literal_segment({1, -1, 2}), mcs::end_segment()};
  }
  chain_bases(plans, 2000000, 10);
  mcs::Archive archive = build_archive(plans, true);

  // field edits that keep a valid header crc
  archive.headers[2].tag ^= 1;
  archive.headers[4].value_type = 0;
  archive.headers[5].sample_count = 0;
  archive.headers[7].base_time = archive.headers[6].base_time;
  archive.headers[9].payload_offset += 32;
  for (uint32_t k : {2u, 4u, 5u, 7u, 9u}) reseal(archive, k);
  archive.window_size -= 32;  // the last payload now ends past the window
  store_raw(bench, archive);

  // edits that break the magic or the header crc, written over the stored directory
  uint64_t entry1 = archive.directory_addr + 1 * mcs::kHeaderBytes;
  bench.memory.write_u32(entry1, 0x4253434e);
  uint64_t entry11 = archive.directory_addr + 11 * mcs::kHeaderBytes;
  bench.memory.write_u8(entry11 + 0x18, bench.memory.read_u8(entry11 + 0x18) ^ 0x40);

  mcs::Job job = job_for(archive, 0x311);
  job.value_int = true;
  JobRun& run = host.submit(job);
  const std::pair<uint32_t, uint8_t> intended[] = {
      {1, mcs::kStatusBadMagic}, {2, mcs::kStatusWrongTag},  {4, mcs::kStatusBadValueType},
      {5, mcs::kStatusBounds},   {7, mcs::kStatusOrder},     {9, mcs::kStatusLayout},
      {11, mcs::kStatusHeaderCrc}, {13, mcs::kStatusWindow}};
  for (const auto& block : intended) {
    bench.checks.equal(run.expected.status[block.first], block.second,
                       format("model status of directed block %u (test construction)", block.first));
  }
  host.wait_done(run);
  host.check(run);
}

TB_TEST(crc_mismatch) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 10;
  spec.mean_payload_bytes = 512;
  spec.value_int = true;
  mcs::Archive archive = mcs::make_archive(spec, bench.random.next());

  // a stored block crc that is off by one bit
  archive.headers[2].block_crc ^= 0x00010000;
  uint8_t entry[mcs::kHeaderBytes];
  mcs::write_header(entry, archive.headers[2]);
  archive.headers[2].header_crc = mcs::header_crc(entry);

  // a payload byte flip that decodes cleanly, found with the model decoder
  const uint32_t victim = 6;
  mcs::Header& header = archive.headers[victim];
  std::vector<uint8_t>& payload = archive.payloads[victim];
  mcs::BlockInfo info = block_info(header, true);
  info.has_next = true;
  info.next_bound = archive.headers[victim + 1].base_time;
  bool found = false;
  for (uint32_t offset = 0; offset < payload.size() && !found; ++offset) {
    for (uint8_t mask : {0x01, 0x02, 0x04}) {
      payload[offset] ^= mask;
      mcs::DecodeResult result =
          mcs::decode_block(payload.data(), header.payload_length, info, mcs::kNoBadOffset, false);
      if (result.status == mcs::kStatusCrcMismatch) {
        found = true;
        break;
      }
      payload[offset] ^= mask;
    }
  }
  bench.checks.check(found, "a clean-decoding payload flip exists (test construction)");
  archive.store(bench.memory);

  mcs::Job job = job_for(archive, 0x321);
  job.value_int = true;
  JobRun& run = host.submit(job);
  bench.checks.equal(run.expected.status[2], mcs::kStatusCrcMismatch, "model status of block 2");
  bench.checks.equal(run.expected.status[victim], mcs::kStatusCrcMismatch, "model status of block 6");
  host.wait_done(run);
  host.check(run);
  for (uint32_t k = 0; k < spec.blocks; ++k) {
    if (k == 2 || k == victim) continue;
    bench.checks.equal(bench.memory.read_u8(run.job.status_addr + k), mcs::kStatusOk,
                       format("block %u unaffected by the flipped blocks", k));
  }
}

TB_TEST(flipped_bytes) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 700;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  // one header byte of a candidate, outside the crc fields
  uint64_t entry = archive.directory_addr + 3 * mcs::kHeaderBytes;
  bench.memory.write_u8(entry + 0x1d, bench.memory.read_u8(entry + 0x1d) ^ 0x08);
  // one payload byte of another, flipped in its last beat
  const mcs::Header& header = archive.headers[8];
  uint64_t byte = archive.window_base + header.payload_offset + header.payload_length - 3;
  bench.memory.write_u8(byte, bench.memory.read_u8(byte) ^ 0x10);

  mcs::Job job = job_for(archive, 0x331);
  JobRun& run = host.submit(job);
  bench.checks.equal(run.expected.status[3], mcs::kStatusHeaderCrc, "model status of block 3");
  bench.checks.check(mcs::status_flags(run.expected.status[8]), "model flags block 8");
  std::printf("block 8 flagged as %s by the model\n", mcs::status_name(run.expected.status[8]));
  host.wait_done(run);
  host.check(run);
}
