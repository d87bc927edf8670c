#include "cover.h"
#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint32_t kAbortRequest = 1u << 31;

mcs::Archive long_archive(Bench& bench, uint32_t blocks, uint64_t base) {
  mcs::ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = 1024;
  spec.window_base = spec.directory_addr = base;
  return store_archive(bench, spec, bench.random.next());
}

}  // namespace

TB_TEST(host_abort) {
  Host host(bench);
  start(bench, host);

  uint64_t payload_reads = 0;
  mcs::Archive archive = long_archive(bench, 30, 0x100000);
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low) ++payload_reads;
  };

  // wrong index and a missing request bit are both ignored
  mcs::Job ignored = job_for(archive, 0xf00);
  middle_value_term(ignored, archive);
  JobRun& first = host.submit(ignored);
  bench.wait([&] { return payload_reads >= 3; }, 100000, "payload reads");
  bench.write(reg::kAbort, kAbortRequest | ((first.sq_index + 1) % 64));
  bench.write(reg::kAbort, first.sq_index);
  host.wait_done(first);
  host.check(first);
  if (first.completion.code == mcs::kJobOk) cover("abort_ignored");

  // aborts at three depths into the job
  uint16_t job_id = 0xf01;
  for (uint64_t depth : {2u, 9u, 20u}) {
    mcs::Job job = job_for(archive, job_id++);
    middle_value_term(job, archive);
    JobRun& run = host.submit(job);
    uint64_t start_reads = payload_reads;
    bench.wait([&] { return payload_reads >= start_reads + depth; }, 200000, "payload reads");
    bench.write(reg::kAbort, kAbortRequest | run.sq_index);
    host.wait_done(run);
    std::printf("abort after %llu payload reads: %s\n", (unsigned long long)depth,
                describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after abort");
    check_cut_short(bench, host, run, mcs::kJobAborted);
    bench.checks.check(run.completion.blocks_aborted > 0, "some blocks ABORTED");
  }
  bench.axi.on_read = nullptr;

  // the engine runs on normally afterwards
  mcs::Job after = job_for(archive, job_id++);
  middle_value_term(after, archive);
  run_job(bench, host, after);
}

TB_TEST(host_abort_reads_in_flight) {
  Host host(bench);
  start(bench, host);
  bench.axi.options.read_latency = 1500;
  bench.axi.options.latency_jitter = 300;

  // with one lane, sixteen reads are in flight only in a long directory pass
  mcs::ArchiveSpec spec;
  spec.blocks = 400;
  spec.mean_payload_bytes = 128;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Job job = job_for(archive, 0xf10);
  middle_value_term(job, archive);
  JobRun& run = host.submit(job);
  bench.wait([&] { return bench.axi.reads_outstanding() == 16; }, 100000, "16 reads outstanding");
  bench.write(reg::kAbort, kAbortRequest | run.sq_index);
  std::printf("abort with %u reads outstanding at cycle %llu\n", bench.axi.reads_outstanding(),
              (unsigned long long)bench.cycle());
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  bench.checks.equal(bench.axi.max_reads_outstanding(), 16, "peak reads outstanding");
  check_abort_anywhere(bench, host, run, mcs::kJobAborted);

  bench.axi.options.read_latency = 200;
  bench.axi.options.latency_jitter = 32;
  run_job(bench, host, job_for(archive, 0xf11));
}

TB_TEST(abort_at_completion) {
  mcs::ArchiveSpec spec;
  spec.blocks = 3;
  spec.mean_payload_bytes = 200;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::ArchiveSpec other = spec;
  other.window_base = other.directory_addr = 0x300000;
  mcs::Archive next_archive = store_archive(bench, other, bench.random.next());

  bench.axi.options.latency_jitter = 0;
  bench.axi.options.write_latency_min = bench.axi.options.write_latency_max = 4;
  bench.lite.random_timing = false;

  // every run starts from reset, so the engine timing repeats and the abort can be placed by cycle
  auto run_pair = [&](int64_t abort_at, uint64_t& last_status_cycle, unsigned& outcome) {
    Host host(bench);
    start(bench, host);
    mcs::Job first = job_for(archive, 0xf20);
    mcs::Job second = job_for(next_archive, 0xf21);
    middle_value_term(first, archive);
    middle_value_term(second, next_archive);
    JobRun& run_first = host.submit(first, mcs::Faults(), false);
    JobRun& run_second = host.submit(second, mcs::Faults(), false);
    uint64_t status_low = run_first.job.status_addr;
    uint64_t status_high = status_low + first.block_count;
    last_status_cycle = 0;
    bench.axi.on_write_response = [&](uint64_t addr, unsigned, uint64_t cycle) {
      if (addr + 32 > status_low && addr < status_high) last_status_cycle = cycle;
    };
    host.ring_doorbell();
    uint64_t doorbell = bench.cycle();
    if (abort_at >= 0) {
      bench.wait([&] { return bench.cycle() >= doorbell + uint64_t(abort_at); }, 1000000,
                 "abort time");
      bench.post(reg::kAbort, kAbortRequest | run_first.sq_index);
    }
    host.wait_done(run_second);
    bench.axi.on_write_response = nullptr;
    last_status_cycle -= doorbell;

    outcome = run_first.completion.code;
    if (outcome == mcs::kJobAborted) {
      check_cut_short(bench, host, run_first, mcs::kJobAborted);
    } else {
      host.check(run_first);
    }
    host.check(run_second);
  };

  uint64_t calibration = 0;
  unsigned outcome = 0;
  run_pair(-1, calibration, outcome);
  std::printf("last status byte of the first job answered %llu cycles after the doorbell\n",
              (unsigned long long)calibration);
  unsigned aborted = 0;
  unsigned ignored = 0;
  for (int64_t offset = -60; offset <= 20; offset += 2) {
    uint64_t last = 0;
    run_pair(int64_t(calibration) + offset, last, outcome);
    (outcome == mcs::kJobAborted ? aborted : ignored)++;
    if (outcome != mcs::kJobAborted) cover("abort_ignored");
  }
  std::printf("sweep: %u aborted, %u ignored\n", aborted, ignored);
  bench.checks.check(aborted > 0 && ignored > 0, "the sweep crosses the end of the query phase");
}

TB_TEST(abort_result_ring_full) {
  Host host(bench);
  host.layout.result_size = mcs::kMinResultRecords;
  start(bench, host);

  // alternating 1, 0 values give one record per two samples; the gap keeps the blocks apart
  auto alternating = [](uint32_t samples) {
    std::vector<int32_t> deltas(samples);
    for (uint32_t i = 0; i < samples; ++i) deltas[i] = i % 2 ? -1 : 1;
    return std::vector<mcs::Segment>{mcs::literal_segment(deltas), mcs::end_segment()};
  };
  std::vector<BlockPlan> plans(2);
  plans[0].segments = alternating(2001);
  plans[0].base_time = 70000000;
  plans[1].segments = alternating(65531);
  plans[1].base_time = block_end(plans[0]) + 1000;
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);

  mcs::Job job = job_for(archive, 0xf30);
  job.value_int = true;
  add_term(job, mcs::kTermValue, 1, 1);
  bench.axi.options.write_latency_min = 100;
  bench.axi.options.write_latency_max = 300;
  host.poll_interval = 200;
  bench.set_watchdog(50000);
  host.consume_results = false;
  JobRun& run = host.submit(job);
  const uint32_t size = host.layout.result_size;
  const std::vector<mcs::Interval>& intervals = run.expected.intervals;
  bench.checks.check(intervals.size() > size,
                     "more records than the ring holds (test construction)");

  // record writes by slot, and how many land after the abort
  uint64_t ring_low = host.layout.result_base;
  uint64_t ring_high = ring_low + uint64_t(size) * mcs::kResultRecordBytes;
  std::vector<uint8_t> slot_written(size, 0);
  uint64_t writes_before = 0;
  uint64_t writes_after = 0;
  bool aborted = false;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    observe(beat, cycle);
    if (beat.addr < ring_low || beat.addr >= ring_high) return;
    if (aborted) {
      ++writes_after;
    } else {
      ++writes_before;
      slot_written[(beat.addr - ring_low) / mcs::kResultRecordBytes] = 1;
    }
  };

  // the head block streams until the ring holds RR_SIZE records ahead of RR_HEAD
  uint64_t previous = ~uint64_t(0);
  while (writes_before != previous || bench.axi.writes_outstanding() != 0) {
    previous = writes_before;
    bench.touch();
    bench.tick(3000);
  }
  uint32_t tail_before = bench.read(reg::kRrTail);
  std::printf("writes stopped after %llu records at cycle %llu, RR_TAIL 0x%07x\n",
              (unsigned long long)writes_before, (unsigned long long)bench.cycle(), tail_before);
  bench.checks.check(!run.done, "the job waits for ring space");
  bench.checks.equal(writes_before, size, "records written until the ring is full");

  // every slot holds the record of its place in the full run, committed or not
  uint32_t start_slot = run.regs.result_tail_index;
  unsigned mismatches = 0;
  for (uint32_t n = 0; n < size && n < intervals.size(); ++n) {
    uint32_t slot = (start_slot + n) % size;
    uint8_t bytes[mcs::kResultRecordBytes];
    bench.memory.read(ring_low + uint64_t(slot) * mcs::kResultRecordBytes, sizeof bytes, bytes);
    const mcs::Interval& want = intervals[n];
    bool same = slot_written[slot] && mcs::load_u64(bytes) == want.start_time &&
                mcs::load_u64(bytes + 8) == want.end_time &&
                mcs::load_u32(bytes + 16) == want.first_block &&
                mcs::load_u32(bytes + 20) == want.last_block &&
                mcs::load_u32(bytes + 24) == want.count &&
                mcs::load_u16(bytes + 28) == job.job_id && mcs::load_u16(bytes + 30) == 0;
    if (!same && ++mismatches <= 10) {
      bench.checks.fail(format("ring slot %u before the abort: written %u, [%llu, %llu) blocks "
                               "%u-%u count %u, expected [%llu, %llu) blocks %u-%u count %u",
                               slot, slot_written[slot],
                               (unsigned long long)mcs::load_u64(bytes),
                               (unsigned long long)mcs::load_u64(bytes + 8),
                               mcs::load_u32(bytes + 16), mcs::load_u32(bytes + 20),
                               mcs::load_u32(bytes + 24), (unsigned long long)want.start_time,
                               (unsigned long long)want.end_time, want.first_block,
                               want.last_block, want.count));
    }
  }
  bench.checks.equal(mismatches, 0, "ring slots that differ from the full run");

  aborted = true;
  bench.write(reg::kAbort, kAbortRequest | run.sq_index);
  host.wait_done(run, 2000000);
  bench.axi.on_write = observe;
  host.consume_results = true;
  host.service();
  std::printf("%s\n", describe(run.completion).c_str());
  std::printf("record writes after the abort %llu, dropped %u\n", (unsigned long long)writes_after,
              run.completion.records_dropped);

  // the first block stays committed, the streaming head block is aborted
  bench.checks.equal(first_aborted(bench, run), 1, "first ABORTED block");
  check_cut_short(bench, host, run, mcs::kJobAborted);

  // the record held for ring space is dropped or written, and no more than the head block's
  // records are written or dropped
  uint32_t committed = run.completion.records_written;
  uint64_t head_block_records = intervals.size() - committed;
  uint64_t speculative = writes_before + writes_after - committed;
  bench.checks.check(run.completion.records_dropped + writes_after >= 1,
                     "the record waiting for ring space is dropped or written after the abort");
  bench.checks.check(speculative + run.completion.records_dropped <= head_block_records,
                     format("%llu speculative writes and %u dropped exceed the head block's %llu "
                            "records",
                            (unsigned long long)speculative, run.completion.records_dropped,
                            (unsigned long long)head_block_records));
  bench.checks.equal(bench.read(reg::kRrTail) & 0xffffff, (start_slot + committed) % size,
                     "RR_TAIL covers the committed records only");

  // a job over the first block alone runs clean in the same ring
  mcs::Job after = job_for(archive, 0xf31);
  after.value_int = true;
  add_term(after, mcs::kTermValue, 1, 1);
  add_term(after, mcs::kTermTime, plans[0].base_time, block_end(plans[0]) - 1);
  host.result_tail_predicted = bench.read(reg::kRrTail);
  run_job(bench, host, after);
}
