#include "cover.h"
#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

mcs::Archive small_archive(Bench& bench, uint32_t blocks, uint64_t base, uint32_t payload = 256) {
  mcs::ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = payload;
  spec.window_base = spec.directory_addr = base;
  return store_archive(bench, spec, bench.random.next());
}

}  // namespace

TB_TEST(result_ring_exact) {
  Host host(bench);
  host.layout.result_size = mcs::kMinResultRecords;
  start(bench, host);

  // alternating 1, 0 values: every other sample is its own interval, and each block ends on one
  std::vector<BlockPlan> plans(2);
  const uint32_t samples = 65531;
  for (BlockPlan& plan : plans) {
    std::vector<int32_t> deltas(samples);
    for (uint32_t i = 0; i < samples; ++i) deltas[i] = i % 2 ? -1 : 1;
    plan.segments = {mcs::literal_segment(deltas), mcs::end_segment()};
  }
  plans[0].base_time = 60000000;
  plans[1].base_time = block_end(plans[0]);
  mcs::Archive archive = build_archive(plans, true);
  store_raw(bench, archive);
  bench.checks.equal(archive.headers[0].payload_length, 65536, "payload at its limit");

  mcs::Job job = job_for(archive, 0x1000);
  job.value_int = true;
  add_term(job, mcs::kTermValue, 1, 1);
  // slow write responses keep many records in flight, and the host lets the ring fill once
  bench.axi.options.write_latency_min = 100;
  bench.axi.options.write_latency_max = 300;
  host.poll_interval = 200;
  bench.set_watchdog(50000);
  host.consume_results = false;
  JobRun& run = host.submit(job);
  // the engine stops writing once RR_SIZE records lie ahead of RR_HEAD
  uint64_t ring_low = host.layout.result_base;
  uint64_t ring_high = ring_low + uint64_t(host.layout.result_size) * 32;
  uint64_t record_writes = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    observe(beat, cycle);
    if (beat.addr >= ring_low && beat.addr < ring_high) ++record_writes;
  };
  uint64_t before = ~uint64_t(0);
  while (record_writes != before || bench.axi.writes_outstanding() != 0) {
    before = record_writes;
    bench.touch();
    bench.tick(3000);
  }
  bench.axi.on_write = observe;
  std::printf("writes stopped after %llu records at cycle %llu, RR_TAIL 0x%07x\n",
              (unsigned long long)record_writes, (unsigned long long)bench.cycle(),
              bench.read(reg::kRrTail));
  bench.checks.check(!run.done, "the job waits for ring space");
  bench.checks.equal(record_writes, host.layout.result_size, "records written into the ring");
  if (record_writes == host.layout.result_size) cover("result_ring_full_wait");
  host.consume_results = true;
  host.wait_done(run, 5000000);
  std::printf("%s\n", describe(run.completion).c_str());
  host.check(run);
  bench.checks.check(run.expected.intervals.size() > mcs::kMinResultRecords,
                     "more records than the ring holds (test construction)");
}

TB_TEST(result_ring_large) {
  // the largest ring spans 512 MiB, so it is placed far above the other structures, and 256 KiB
  // below a multiple of 16 GiB so that record addresses carry across bits 32 to 34 once the tail
  // passes index 8,192
  Layout layout;
  layout.result_base = 0x5a5a5a5bfffc0000;
  std::vector<uint32_t> sizes;
  for (unsigned power = 16; power <= 23; ++power) {
    sizes.push_back((1u << power) + uint32_t(bench.random.range(128, 640)));
  }
  sizes.push_back(0xffffff);
  layout.result_size = sizes[0];
  Host host(bench, layout);
  start(bench, host);
  // the host never consumes during a job, so an engine that waits for ring space goes quiet
  bench.set_watchdog(10000);

  for (size_t step = 0; step < sizes.size(); ++step) {
    uint32_t size = sizes[step];
    uint32_t power = 1u << (31 - __builtin_clz(size));
    std::string name = format("RR_SIZE %u", size);

    // runs of 1 to 3 samples at 1 and at 0 over eight blocks, one interval per run at 1
    uint32_t samples = uint32_t(bench.random.range(4000, 8000)) / 8;
    std::vector<BlockPlan> plans(8);
    uint64_t time = 80000000;
    for (BlockPlan& plan : plans) {
      std::vector<int32_t> deltas;
      int32_t value = 0;
      while (deltas.size() < samples) {
        int32_t next = value ^ 1;
        for (uint64_t n = bench.random.range(1, 3); n && deltas.size() < samples; --n) {
          deltas.push_back(next - value);
          value = next;
        }
      }
      plan.segments = {mcs::literal_segment(deltas), mcs::end_segment()};
      plan.base_time = time;
      time = block_end(plan);
    }
    mcs::Archive archive = build_archive(plans, true);
    store_raw(bench, archive);
    mcs::Job job = job_for(archive, uint16_t(0x1800 + step));
    job.value_int = true;
    add_term(job, mcs::kTermValue, 1, 1);

    // resize only while idle with an empty ring whose tail index fits the new size
    uint32_t tail = host.result_tail_predicted;
    bench.checks.equal(bench.read(reg::kStatus) & reg::kStatusBusy, 0, name + ": BUSY before the resize");
    bench.checks.equal(bench.read(reg::kRrTail), tail, name + ": RR_TAIL before the job");
    bench.checks.equal(bench.read(reg::kRrHead), tail, name + ": ring empty before the resize");
    bench.checks.check((tail & 0xffffff) < size, name + ": tail index below the new size (test construction)");
    bench.write(reg::kRrSize, size);
    bench.checks.equal(bench.read(reg::kRrSize), size, name + ": RR_SIZE read back");
    host.layout.result_size = size;
    bench.writes.allow(layout.result_base, uint64_t(size) * mcs::kResultRecordBytes, "result ring");

    host.consume_results = false;
    JobRun& run = host.submit(job);
    const std::vector<mcs::Interval>& want = run.expected.intervals;
    uint32_t records = uint32_t(want.size());
    // the largest size stays far above 2^23 and only has to take the job
    bool crossing = size != 0xffffff;
    bench.checks.check(records < size && (!crossing || records > size - power),
                       format("%s: %u records take the free space below %u without filling the ring "
                              "(test construction)", name.c_str(), records, power));

    // RR_TAIL while the job runs: forward only, within the model's records, over answered writes
    auto slot_address = [&](uint32_t i) {
      return layout.result_base + ((tail & 0xffffff) + uint64_t(i)) % size * mcs::kResultRecordBytes;
    };
    uint32_t visible = 0;
    uint64_t begin = bench.cycle();
    while (!run.done) {
      if (bench.cycle() - begin > 1000000) {
        host.dump(run);
        throw Abandon(format("%s: job not complete after 1000000 cycles", name.c_str()));
      }
      bench.tick(host.poll_interval);
      uint32_t now = bench.read(reg::kRrTail);
      uint32_t index = now & 0xffffff;
      bool wrapped = (now & (1u << 24)) != (tail & (1u << 24));
      uint32_t count = wrapped ? size - (tail & 0xffffff) + index : index - (tail & 0xffffff);
      bool inside = index < size && (wrapped ? index <= (tail & 0xffffff) : index >= (tail & 0xffffff));
      bench.checks.check(inside && count >= visible && count <= records,
                         format("%s: RR_TAIL 0x%07x after 0x%07x with %u of %u records visible", name.c_str(),
                                now, tail, visible, records));
      for (uint32_t i = visible; inside && i < count && i < records; ++i) {
        bench.checks.check(!bench.axi.write_pending(slot_address(i), 32),
                           format("%s: record %u visible before its B response", name.c_str(), i));
      }
      if (inside && count >= visible && count <= records) visible = count;
      host.service();
    }
    std::printf("%s, tail 0x%07x: %s\n", name.c_str(), tail, describe(run.completion).c_str());

    // every record at its slot before the host reads any
    uint32_t end = bench.read(reg::kRrTail);
    bench.checks.equal(end, host.result_tail_predicted, name + ": RR_TAIL after the job");
    unsigned mismatches = 0;
    for (uint32_t i = 0; i < records && mismatches < 10; ++i) {
      uint64_t addr = slot_address(i);
      uint8_t bytes[32];
      bench.memory.read(addr, 32, bytes);
      Record got{mcs::load_u64(bytes),      mcs::load_u64(bytes + 8),  mcs::load_u32(bytes + 16),
                 mcs::load_u32(bytes + 20), mcs::load_u32(bytes + 24), mcs::load_u16(bytes + 28),
                 mcs::load_u16(bytes + 30)};
      const mcs::Interval& expected = want[i];
      bool same = got.start_time == expected.start_time && got.end_time == expected.end_time &&
                  got.first_block == expected.first_block && got.last_block == expected.last_block &&
                  got.count == expected.count && got.job_id == job.job_id && got.flags == 0;
      if (!same) ++mismatches;
      bench.checks.check(same, format("%s: record %u at 0x%llx: [%llu, %llu) blocks %u-%u count %u job %u "
                                      "bytes 0x1e 0x%04x, expected [%llu, %llu) blocks %u-%u count %u",
                                      name.c_str(), i, (unsigned long long)addr, (unsigned long long)got.start_time,
                                      (unsigned long long)got.end_time, got.first_block, got.last_block, got.count,
                                      got.job_id, got.flags, (unsigned long long)expected.start_time,
                                      (unsigned long long)expected.end_time, expected.first_block,
                                      expected.last_block, expected.count));
    }
    if (end == host.result_tail_predicted && run.completion.records_written == records &&
        size - records < power) {
      cover("result_ring_large_free");
    }

    // the host drains the ring
    host.consume_results = true;
    host.service();
    host.check(run);
    bench.checks.equal(bench.read(reg::kRrTail), host.result_tail_predicted, name + ": RR_TAIL once consumed");
  }
  bench.checks.check((host.result_tail_predicted & 0xffffff) > 0x40000 / mcs::kResultRecordBytes,
                     "records placed across bit 34 of the address (test construction)");
}

TB_TEST(qlog_full) {
  Host host(bench);
  host.layout.qlog_size = 4;
  start(bench, host, reg::kIrqCompletion | reg::kIrqQlogDrop);
  host.consume_qlog = false;

  // eight blocks with a bad magic among twelve
  mcs::Archive archive = small_archive(bench, 12, 0x100000);
  for (uint32_t k : {0u, 2u, 3u, 5u, 6u, 8u, 10u, 11u}) {
    bench.memory.write_u32(archive.directory_addr + k * 64, 0xffffffff);
  }
  mcs::Job job = job_for(archive, 0x1100);
  JobRun& run = run_job(bench, host, job);
  bench.checks.equal(run.expected.qlog_written, 4, "model writes four entries");
  uint32_t drops = bench.read(reg::kQlDrops);
  bench.checks.equal(drops, run.expected.qlog_dropped, "QL_DROPS");
  if (drops) cover("qlog_drop");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqQlogDrop, "IRQ_STATUS.QLOG_DROP set");
  bench.checks.equal(bench.read(reg::kQlTail), 1u << 24, "QL_TAIL wrapped once");

  // the four entries that were written are flagged blocks, each with its own code
  std::set<uint32_t> seen;
  for (uint32_t i = 0; i < 4; ++i) {
    uint64_t addr = host.layout.qlog_base + i * mcs::kQlogEntryBytes;
    uint32_t block = bench.memory.read_u32(addr + 4);
    bool known = false;
    for (const mcs::QlogEntry& entry : run.expected.qlog) {
      if (entry.block_index == block && entry.status == bench.memory.read_u8(addr + 2)) known = true;
    }
    bench.checks.check(known && seen.insert(block).second && bench.memory.read_u16(addr) == job.job_id,
                       format("quarantine entry %u names flagged block %u once", i, block));
  }

  // clearing the count, then a disabled log that drops everything
  bench.write(reg::kQlDrops, 0);
  bench.checks.equal(bench.read(reg::kQlDrops), 0, "QL_DROPS cleared by a write");
  bench.write(reg::kIrqStatus, reg::kIrqQlogDrop);
  bench.write(reg::kQlSize, 0);
  host.layout.qlog_size = 0;
  JobRun& disabled = run_job(bench, host, job_for(archive, 0x1101));
  bench.checks.equal(disabled.completion.qlog_written, 0, "nothing written to a disabled log");
  bench.checks.equal(bench.read(reg::kQlDrops), 8, "QL_DROPS with the log disabled");
}

TB_TEST(completion_ring_full) {
  Host host(bench);
  start(bench, host);
  bench.axi.options.read_latency = 40;
  bench.axi.options.latency_jitter = 8;
  host.consume_completions = false;

  mcs::Archive archive = small_archive(bench, 1, 0x100000, 64);
  for (unsigned i = 0; i < 64; ++i) host.submit(job_for(archive, uint16_t(0x1200 + i)));
  bench.wait([&] { return (bench.read(reg::kCqTail) & 0x7f) == 0x40; }, 400000,
             "64 completion entries");
  host.submit(job_for(archive, 0x1240));
  host.submit(job_for(archive, 0x1241));
  bench.touch();
  bench.tick(4000);
  bench.checks.equal(bench.read(reg::kCqTail), 0x40, "CQ_TAIL holds while the ring is full");
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "STATUS.BUSY while waiting");
  bench.checks.equal(bench.read(reg::kJobsDone), 64, "JOBS_DONE while the ring is full");

  host.consume_completions = true;
  host.wait_all();
  for (JobRun& run : host.runs) host.check(run);
  bench.checks.equal(bench.read(reg::kJobsDone), 66, "JOBS_DONE at the end");
  bench.checks.equal(host.runs.back().completion.phase, 0, "phase inverted after the wrap");
}

TB_TEST(irq_coalesce) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  mcs::Archive archive = small_archive(bench, 2, 0x100000);
  uint16_t job_id = 0x1300;

  uint64_t last_rise = 0;
  bool previous = false;
  bench.on_cycle = [&](uint64_t cycle) {
    if (bench.irq() && !previous) last_rise = cycle;
    previous = bench.irq();
  };

  // by count
  bench.write(reg::kIrqCoalesce, 3);
  for (int i = 1; i <= 6; ++i) {
    JobRun& run = run_job(bench, host, job_for(archive, job_id++));
    (void)run;
    bench.tick(10);
    bool set = bench.read(reg::kIrqStatus) & reg::kIrqCompletion;
    bench.checks.equal(set, i % 3 == 0, format("COMPLETION after completion %d with COUNT 3", i));
    bench.checks.equal(bench.irq(), i % 3 == 0, format("irq_o after completion %d", i));
    if (set && i % 3 == 0) cover("irq_count_set");
    if (set) bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  }

  // count 0 and 1 both set on every completion
  for (uint32_t count : {0u, 1u}) {
    bench.write(reg::kIrqCoalesce, count);
    for (int i = 0; i < 2; ++i) {
      run_job(bench, host, job_for(archive, job_id++));
      bench.tick(10);
      bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqCompletion,
                         format("COMPLETION on every completion with COUNT %u", count));
      bench.write(reg::kIrqStatus, reg::kIrqCompletion);
    }
  }

  // by timeout, measured from the completion entry's B response
  const uint32_t timeout = 400;
  bench.write(reg::kIrqCoalesce, (timeout << 8) | 8);
  uint64_t entry_response = 0;
  bench.axi.on_write_response = [&](uint64_t addr, unsigned, uint64_t cycle) {
    if (addr >= host.layout.cq_base && addr < host.layout.cq_base + 64 * 64) entry_response = cycle;
  };
  for (int i = 0; i < 2; ++i) {
    JobRun& run = host.submit(job_for(archive, job_id++));
    host.poll_interval = 8;
    host.wait_done(run);
    uint64_t response = entry_response;
    bench.touch();
    bench.wait([&] { return bench.irq(); }, 4 * timeout, "coalescing timeout");
    uint64_t delay = last_rise - response;
    std::printf("timeout %u: irq %llu cycles after the completion entry's B\n", timeout,
                (unsigned long long)delay);
    bench.checks.check(delay >= timeout && delay <= timeout + 16,
                       format("interrupt delay %llu for TIMEOUT %u", (unsigned long long)delay,
                              timeout));
    host.check(run);
    if (delay >= timeout && delay <= timeout + 16) cover("irq_timeout_set");
    bench.write(reg::kIrqStatus, reg::kIrqCompletion);
    bench.tick(4);
  }
  bench.axi.on_write_response = nullptr;
  bench.on_cycle = nullptr;
}

TB_TEST(registers_busy) {
  Host host(bench);
  start(bench, host);
  bench.axi.options.read_latency = 3000;
  mcs::Archive archive = small_archive(bench, 4, 0x100000);

  JobRun& run = host.submit(job_for(archive, 0x1400));
  bench.wait([&] { return bench.read(reg::kStatus) & reg::kStatusBusy; }, 10000, "BUSY");

  // ring registers keep their values while busy
  const uint32_t locked[] = {reg::kSqBaseLo, reg::kSqBaseHi, reg::kCqBaseLo, reg::kCqBaseHi,
                             reg::kRrBaseLo, reg::kRrBaseHi, reg::kRrSize,   reg::kQlBaseLo,
                             reg::kQlBaseHi, reg::kQlSize};
  for (uint32_t offset : locked) {
    uint32_t before = bench.read(offset);
    bench.write(offset, before ^ 0x00ff0f00);
    bench.checks.equal(bench.read(offset), before, format("register 0x%03x locked while BUSY", offset));
  }

  // the rest stays writable
  bench.write(reg::kIrqEnable, 0x7);
  bench.checks.equal(bench.read(reg::kIrqEnable), 0x7, "IRQ_ENABLE written while BUSY");
  bench.write(reg::kWatchdog, 9000);
  bench.checks.equal(bench.read(reg::kWatchdog), 9000, "WATCHDOG written while BUSY");
  bench.write(reg::kIrqCoalesce, 0x100);
  bench.checks.equal(bench.read(reg::kIrqCoalesce), 0x100, "IRQ_COALESCE written while BUSY");
  bench.write(reg::kIrqCoalesce, 0);
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "still BUSY");

  host.wait_done(run, 200000);
  host.check(run);
  bench.checks.equal(bench.read(reg::kStatus) & reg::kStatusBusy, 0, "BUSY clear afterwards");
  bench.write(reg::kRrSize, 40001);
  bench.checks.equal(bench.read(reg::kRrSize), 40001, "RR_SIZE writable when idle");
}

TB_TEST(registers_w1c_race) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.axi.options.latency_jitter = 0;
  bench.axi.options.write_latency_min = bench.axi.options.write_latency_max = 20;
  bench.lite.random_timing = false;
  mcs::Archive archive = small_archive(bench, 1, 0x100000, 64);

  uint64_t entry_write = 0;
  uint64_t entry_response = 0;
  uint64_t irq_high_after_response = 0;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    bench.writes.observe(beat, cycle);
    if (beat.addr >= host.layout.cq_base && beat.addr < host.layout.cq_base + 64 * 64) {
      entry_write = cycle;
    }
  };
  bench.axi.on_write_response = [&](uint64_t addr, unsigned, uint64_t cycle) {
    if (addr >= host.layout.cq_base && addr < host.layout.cq_base + 64 * 64) entry_response = cycle;
  };
  bench.on_cycle = [&](uint64_t cycle) {
    if (entry_response && cycle > entry_response && bench.irq()) irq_high_after_response++;
  };

  uint16_t job_id = 0x1500;
  for (int offset = -6; offset <= 10; ++offset) {
    bench.write(reg::kIrqStatus, reg::kIrqCompletion);
    entry_write = entry_response = irq_high_after_response = 0;
    JobRun& run = host.submit(job_for(archive, job_id++));
    bench.wait([&] { return entry_write != 0; }, 100000, "completion entry write");
    // the b response comes 20 cycles after the write
    uint64_t target = entry_write + 20 + offset;
    bench.wait([&] { return bench.cycle() >= target; }, 1000, "race cycle");
    auto clear = bench.post(reg::kIrqStatus, reg::kIrqCompletion);
    bench.wait([&] { return clear->done && entry_response != 0; }, 10000, "W1C and B");
    bench.tick(8);
    bool set = bench.read(reg::kIrqStatus) & reg::kIrqCompletion;
    std::printf("offset %+d: W1C taken at %lld from the B, COMPLETION %d, irq high %llu cycles\n",
                offset, (long long)(clear->accept_cycle - entry_response), set,
                (unsigned long long)irq_high_after_response);
    bench.checks.check(irq_high_after_response > 0,
                       format("offset %+d: completion set lost to a racing W1C", offset));
    if (clear->accept_cycle < entry_response) {
      bench.checks.check(set, format("offset %+d: W1C before the set cleared it", offset));
    }
    host.wait_done(run);
    host.check(run);
  }
  bench.on_cycle = nullptr;
}

TB_TEST(reset_mid_traffic) {
  Host host(bench);
  start(bench, host);
  random_traffic(bench, 0.3);

  mcs::Archive archive = small_archive(bench, 24, 0x100000, 1024);
  uint64_t payload_low = archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
  unsigned payload_reads = 0;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= payload_low) ++payload_reads;
  };
  mcs::Job job = job_for(archive, 0x1600);
  middle_value_term(job, archive);
  host.submit(job);
  bench.wait([&] { return payload_reads >= 6 && bench.axi.writes_outstanding() > 0; }, 200000,
             "traffic on both buses");
  bench.axi.on_read = nullptr;

  // reset with reads and writes in flight, register accesses waiting from the first cycle out
  bench.post(reg::kIrqEnable, 7);
  bench.assert_reset();
  bench.tick(5);
  bench.release_reset();
  bench.lite.random_timing = false;
  uint64_t released = bench.cycle();
  auto identity = bench.lite.start_read(reg::kId);
  auto doorbell = bench.post(reg::kSqTail, 1);
  bench.wait([&] { return identity->done && doorbell->done; }, 1000, "first accesses after reset");
  std::printf("read taken %llu and doorbell %llu cycles after release\n",
              (unsigned long long)(identity->accept_cycle - released),
              (unsigned long long)(doorbell->accept_cycle - released));
  bench.checks.equal(identity->data, 0x4553434d, "ID read in the first cycle out of reset");
  bench.checks.equal(identity->response, 0, "ID read response");
  bench.checks.equal(doorbell->response, 0, "doorbell write response");
  bench.checks.equal(bench.read(reg::kSqTail), 1, "doorbell written at reset release kept");
  bench.checks.equal(bench.read(reg::kSqHead), 0, "SQ_HEAD cleared by reset");
  bench.checks.equal(bench.read(reg::kCqTail), 0, "CQ_TAIL cleared by reset");
  bench.checks.equal(bench.read(reg::kRrTail), 0, "RR_TAIL cleared by reset");
  bench.checks.equal(bench.read(reg::kIrqStatus), 0, "IRQ_STATUS cleared by reset");

  // the doorbell from the first cycle starts the job once the engine is enabled
  bench.writes.clear();
  bench.writes.clear_status_counts();
  Layout layout;
  layout.sq_base = 0;
  layout.job_area = 0x48000000;
  Host fresh(bench, layout);
  fresh.configure(reg::kIrqCompletion, false);
  mcs::Job again = job_for(archive, 0x1601);
  middle_value_term(again, archive);
  JobRun& run = fresh.submit(again, mcs::Faults(), false);
  bench.write(reg::kCtrl, 1);
  fresh.wait_done(run);
  fresh.check(run);
}

TB_TEST(qlog_drops_race) {
  mcs::ArchiveSpec spec;
  spec.blocks = 3;
  spec.mean_payload_bytes = 128;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  bench.memory.write_u32(archive.directory_addr + 1 * 64, 0);
  bench.axi.options.latency_jitter = 0;
  bench.axi.options.write_latency_min = bench.axi.options.write_latency_max = 4;
  bench.lite.random_timing = false;

  // one drop per job with the log disabled, its cycle marked by the QLOG_DROP interrupt
  uint64_t rise = 0;
  bench.on_cycle = [&](uint64_t cycle) {
    if (!rise && bench.irq()) rise = cycle;
  };
  auto run_once = [&](int64_t write_at, uint64_t& accepted) -> uint32_t {
    Layout layout;
    layout.qlog_size = 0;
    Host host(bench, layout);
    start(bench, host, reg::kIrqQlogDrop);
    rise = 0;
    JobRun& run = host.submit(job_for(archive, 0x1700), mcs::Faults(), false);
    host.ring_doorbell();
    uint64_t doorbell = bench.cycle();
    accepted = 0;
    if (write_at >= 0) {
      bench.wait([&] { return bench.cycle() >= doorbell + uint64_t(write_at); }, 100000, "write time");
      auto clear = bench.post(reg::kQlDrops, 0);
      bench.wait([&] { return clear->done; }, 1000, "QL_DROPS write");
      accepted = clear->accept_cycle - doorbell;
    }
    host.wait_done(run);
    host.check(run);
    rise -= doorbell;
    return bench.read(reg::kQlDrops);
  };

  uint64_t accepted = 0;
  bench.checks.equal(run_once(-1, accepted), 1, "one drop counted without a racing write");
  uint64_t drop_rise = rise;
  std::printf("QLOG_DROP rises %llu cycles after the doorbell\n", (unsigned long long)drop_rise);

  uint32_t previous = 1;
  for (int64_t offset = -10; offset <= 6; ++offset) {
    uint32_t drops = run_once(int64_t(drop_rise) + offset, accepted);
    int64_t lead = int64_t(accepted) - int64_t(rise);
    std::printf("write taken %+lld cycles from the interrupt: QL_DROPS %u\n", (long long)lead, drops);
    bench.checks.check(drops <= 1, "at most one drop counted");
    bench.checks.check(drops <= previous, "QL_DROPS falls only once across the sweep");
    if (lead <= -4) bench.checks.equal(drops, 1, format("write %+lld cycles before the drop", (long long)lead));
    if (lead >= 1) bench.checks.equal(drops, 0, format("write %+lld cycles after the drop", (long long)lead));
    previous = drops;
  }
  bench.on_cycle = nullptr;
}
