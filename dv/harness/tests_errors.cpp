#include <algorithm>

#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

uint64_t payload_addr(const mcs::Archive& archive, uint32_t block) {
  return archive.window_base + archive.headers[block].payload_offset;
}

void add_fault(Bench& bench, mcs::Faults& faults, uint64_t beat) {
  faults.bad_beats.insert(beat);
  bench.axi.options.read_errors.insert(beat);
}

void add_reread_fault(Bench& bench, mcs::Faults& faults, uint64_t beat) {
  faults.reread_bad_beats.insert(beat);
  bench.axi.options.reread_errors.insert(beat);
}

// decode limit of the watchdog tests, and a hold between it and the read timeout
constexpr uint32_t kDecodeLimit = 3000;
constexpr uint64_t kHoldPastLimit = 7500;

uint64_t padded_length(const mcs::Archive& archive, uint32_t block) {
  return (archive.headers[block].payload_length + 31) & ~uint64_t(31);
}

void hold_payload(Bench& bench, const mcs::Archive& archive, uint32_t block, uint64_t cycles) {
  MemoryOptions& options = bench.axi.options;
  options.hold_low = payload_addr(archive, block);
  options.hold_high = options.hold_low + padded_length(archive, block);
  options.hold_cycles = cycles;
  bench.axi.clear_hold_marks();
}

void release_hold(Bench& bench) {
  MemoryOptions& options = bench.axi.options;
  options.hold_low = options.hold_high = options.hold_cycles = 0;
}

mcs::Archive watchdog_archive(Bench& bench, uint64_t base, uint32_t blocks = 24) {
  mcs::ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = 1024;
  spec.window_base = spec.directory_addr = base;
  return store_archive(bench, spec, bench.random.next());
}

// candidates of a job in block order, from the model
std::vector<uint32_t> candidates(Bench& bench, const Host& host, const mcs::Job& job) {
  mcs::RegConfig regs;
  regs.result_size = host.layout.result_size;
  mcs::Expected dry = mcs::run_reference(bench.memory, job, regs, mcs::Faults());
  std::vector<uint32_t> found;
  for (uint32_t block = 0; block < job.block_count; ++block) {
    if (dry.status[block] == mcs::kStatusOk) found.push_back(block);
  }
  return found;
}

// one job with a block's payload held past the decode limit, compared with the model
JobRun& run_held(Bench& bench, Host& host, mcs::Job job, const mcs::Archive& archive,
                 uint32_t block) {
  Checks& checks = bench.checks;
  mcs::Faults faults;
  // no beat of the block arrives before the timeout, so the parse position is the payload start
  faults.watchdog_blocks[block] = 0;
  job.status_addr = host.next_job_area(job.block_count + 64);
  uint64_t status_byte = job.status_addr + block;
  hold_payload(bench, archive, block, kHoldPastLimit);

  uint64_t status_written = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    observe(beat, cycle);
    if (beat.addr == (status_byte & ~uint64_t(31)) && (beat.strobe >> (status_byte & 31) & 1)) {
      status_written = cycle;
    }
  };
  JobRun& run = host.submit(job, faults);
  host.wait_done(run);
  bench.axi.on_write = observe;
  std::printf("%s\n", describe(run.completion).c_str());
  std::printf("block %u: read taken at %llu, held beats from %llu, status byte at %llu\n", block,
              (unsigned long long)bench.axi.first_hold_accept(),
              (unsigned long long)bench.axi.first_held_beat(),
              (unsigned long long)status_written);

  // bursts of the held payload that were not issued before the timeout are never issued
  mcs::Expected expected = run.expected;
  expected.payload_bytes_max = std::max(expected.payload_bytes_max, expected.payload_bytes);
  expected.payload_bytes -= padded_length(archive, block);
  checks.equal(expected.status[block], mcs::kStatusWatchdog, "model status of the held block");
  host.check(run, expected);

  checks.check(bench.axi.first_hold_accept() != 0, "the held payload was read");
  checks.check(status_written != 0 && (bench.axi.held_beats_sent() == 0 ||
                                       status_written < bench.axi.first_held_beat()),
               format("block %u status byte written before its held beats arrived", block));
  checks.equal(bench.axi.reads_outstanding(), 0, "reads outstanding at completion");
  uint32_t status = bench.read(reg::kStatus);
  checks.equal(status & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
               "STATUS.MEM_TIMEOUT and HALTED clear after a held payload below the read timeout");
  checks.equal(bench.read(reg::kIrqStatus) & reg::kIrqFatal, 0, "IRQ_STATUS.FATAL clear");
  release_hold(bench);
  return run;
}

}  // namespace

TB_TEST(payload_read_error) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 10;
  spec.mean_payload_bytes = 1800;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  // a beat in the middle of a burst, a first beat, and the first beat after a 1 KiB boundary
  mcs::Faults faults;
  add_fault(bench, faults, payload_addr(archive, 2) + 3 * 32);
  add_fault(bench, faults, payload_addr(archive, 5));
  const mcs::Header& last = archive.headers[8];
  add_fault(bench, faults, (payload_addr(archive, 8) + last.payload_length - 1) & ~uint64_t(31));
  uint64_t start7 = payload_addr(archive, 7);
  uint64_t boundary = (start7 | 1023) + 1;
  if (boundary < start7 + archive.headers[7].payload_length) add_fault(bench, faults, boundary);

  mcs::Job job = job_for(archive, 0xe00);
  middle_value_term(job, archive);
  JobRun& run = run_job(bench, host, job, faults);
  bench.checks.equal(run.expected.status[2], mcs::kStatusPayloadReadError, "model status of block 2");
  bench.checks.equal(run.expected.status[5], mcs::kStatusPayloadReadError, "model status of block 5");
}

TB_TEST(directory_read_error) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 40;
  spec.mean_payload_bytes = 200;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  uint64_t directory = archive.directory_addr;

  mcs::Faults faults;
  // second beat of entry 5 and first beat of entry 20, both inside a directory burst
  add_fault(bench, faults, directory + 5 * 64 + 32);
  add_fault(bench, faults, directory + 20 * 64);
  // entries 10 and 14 fail only when the candidate pass reads them again
  add_reread_fault(bench, faults, directory + 10 * 64);
  add_reread_fault(bench, faults, directory + 14 * 64 + 32);
  // a bad magic next to candidates
  bench.memory.write_u32(directory + 25 * 64, 0);

  mcs::Job job = job_for(archive, 0xe10);
  JobRun& run = run_job(bench, host, job, faults);
  bench.checks.equal(run.expected.status[5], mcs::kStatusDirReadError, "model status of block 5");
  bench.checks.equal(run.expected.status[20], mcs::kStatusDirReadError, "model status of block 20");
  bench.checks.equal(run.expected.status[10], mcs::kStatusHeaderReadError, "model status of block 10");
  for (uint32_t k : {4u, 6u, 19u, 21u, 24u, 26u}) {
    bench.checks.equal(bench.memory.read_u8(run.job.status_addr + k), mcs::kStatusOk,
                       format("neighbour block %u stays OK", k));
  }
}

TB_TEST(abort_policy) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 400;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Archive second = store_archive(bench, [&] {
    mcs::ArchiveSpec other = spec;
    other.window_base = other.directory_addr = 0x900000;
    return other;
  }(), bench.random.next());

  // bad magic in block 6, found by the directory pass
  bench.memory.write_u32(archive.directory_addr + 6 * 64, 0x12345678);
  mcs::Job job = job_for(archive, 0xe20);
  job.abort_on_error = true;
  JobRun& run = run_job(bench, host, job);
  bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted, "model code");

  // a payload fault in block 4, found by the decoder
  const mcs::Header& header = second.headers[4];
  bench.memory.write_u8(second.window_base + header.payload_offset, 0x7e);
  mcs::Job decoded = job_for(second, 0xe21);
  decoded.abort_on_error = true;
  run_job(bench, host, decoded);

  // the same policy with nothing to find
  mcs::Archive clean = store_archive(bench, [&] {
    mcs::ArchiveSpec other = spec;
    other.window_base = other.directory_addr = 0xa00000;
    return other;
  }(), bench.random.next());
  mcs::Job quiet = job_for(clean, 0xe22);
  quiet.abort_on_error = true;
  middle_value_term(quiet, clean);
  run_job(bench, host, quiet);
}

TB_TEST(write_error_job) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 600;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  // error on the aggregate area, written after every block has its status
  mcs::Job job = job_for(archive, 0xe30);
  middle_value_term(job, archive);
  job.aggregate_addr = host.next_job_area(mcs::kAggregateBytes);
  bench.axi.options.write_errors.insert(job.aggregate_addr);
  JobRun& run = host.submit(job);
  host.wait_done(run);
  mcs::Expected expected = run.expected;
  expected.completion_code = mcs::kJobWriteError;
  host.check(run, expected);
  bench.axi.options.write_errors.clear();

  // error on the fourth result record, which cuts the job short
  mcs::Job cut = job_for(archive, 0xe31);
  middle_value_term(cut, archive);
  uint32_t tail = host.result_tail_predicted & 0xffffff;
  uint64_t record = host.layout.result_base + uint64_t((tail + 3) % host.layout.result_size) * 32;
  bench.axi.options.write_errors.insert(record & ~uint64_t(31));
  JobRun& cut_run = host.submit(cut);
  bench.checks.check(cut_run.expected.intervals.size() >= 4,
                     "the job writes at least four records (test construction)");
  host.wait_done(cut_run);
  bench.axi.options.write_errors.clear();
  bench.checks.equal(cut_run.completion.code, mcs::kJobWriteError, "code after a record write error");
  uint32_t from = first_aborted(bench, cut_run);
  mcs::Expected cut_expected =
      mcs::run_reference_aborted(bench.memory, cut_run.job, cut_run.regs, cut_run.faults, from);
  for (uint32_t k = 0; k < cut.block_count; ++k) {
    bench.checks.equal(bench.writes.status_writes(cut_run.job.status_addr + k), 1,
                       format("block %u status written once after the write error", k));
    bench.checks.equal(bench.memory.read_u8(cut_run.job.status_addr + k), cut_expected.status[k],
                       format("block %u status after the write error", k));
  }
  host.result_tail_predicted = bench.read(reg::kRrTail);

  // the next job is unaffected
  mcs::Job after = job_for(archive, 0xe32);
  middle_value_term(after, archive);
  run_job(bench, host, after);
}

TB_TEST(write_error_completion) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 4;
  spec.mean_payload_bytes = 300;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());

  bench.axi.options.write_errors.insert(host.layout.cq_base + 0 * mcs::kCompletionBytes);
  mcs::Job job = job_for(archive, 0xe40);
  host.submit(job);
  bench.wait([&] { return !bench.in_reset() && bench.irq(); }, 200000, "fatal interrupt");
  bench.tick(4);
  uint32_t status = bench.read(reg::kStatus);
  bench.checks.check(status & reg::kStatusCqWriteError, "STATUS.CQ_WRITE_ERROR set");
  bench.checks.check(status & reg::kStatusHalted, "STATUS.HALTED set");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqFatal, "IRQ_STATUS.FATAL set");

  // halted: a new doorbell starts nothing, and the fatal bits survive W1C and writes
  mcs::Job next = job_for(archive, 0xe41);
  host.submit(next);
  bench.touch();
  bench.tick(5000);
  bench.checks.equal(bench.read(reg::kSqHead), 1, "SQ_HEAD held while halted");
  bench.write(reg::kIrqStatus, reg::kIrqFatal);
  status = bench.read(reg::kStatus);
  bench.checks.check((status & reg::kStatusHalted) && (status & reg::kStatusCqWriteError),
                     "fatal status bits held until reset");

  // reset clears the halt
  bench.axi.options.write_errors.clear();
  Host fresh(bench);
  start(bench, fresh);
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS clear after reset");
  run_job(bench, fresh, job_for(archive, 0xe42));
}

TB_TEST(dropped_read) {
  Host host(bench);
  host.layout.watchdog = 3000;
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 6;
  spec.mean_payload_bytes = 800;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  bench.axi.options.drop_read = true;
  bench.axi.options.drop_low = archive.window_base + archive.headers[2].payload_offset;
  bench.axi.options.drop_high = archive.window_base + archive.window_size;
  bench.writes.completion_after_reads = false;

  host.submit(job_for(archive, 0xe50));
  bench.wait([&] { return bench.axi.read_dropped(); }, 100000, "the dropped payload read");
  uint64_t dropped_at = bench.cycle();
  bench.wait([&] { return bench.irq(); }, 20000, "fatal interrupt after the dropped read");
  std::printf("interrupt %llu cycles after the dropped read\n",
              (unsigned long long)(bench.cycle() - dropped_at));
  bench.checks.check(bench.cycle() - dropped_at >= 4 * 3000,
                     "no read timeout before 4 * WATCHDOG cycles");
  bench.tick(4);
  uint32_t status = bench.read(reg::kStatus);
  bench.checks.check(status & reg::kStatusMemTimeout, "STATUS.MEM_TIMEOUT set");
  bench.checks.check(status & reg::kStatusHalted, "STATUS.HALTED set");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqFatal, "IRQ_STATUS.FATAL set");

  host.submit(job_for(archive, 0xe51));
  bench.touch();
  bench.tick(5000);
  bench.checks.equal(bench.read(reg::kSqHead), 1, "SQ_HEAD held while halted");

  // reset with the memory side clears it
  bench.axi.options.drop_read = false;
  bench.writes.completion_after_reads = true;
  Host fresh(bench);
  start(bench, fresh);
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS clear after reset");
  run_job(bench, fresh, job_for(archive, 0xe52));
}

TB_TEST(header_changed) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 12;
  spec.mean_payload_bytes = 300;
  spec.value_int = true;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Job job = job_for(archive, 0xe60);
  job.value_int = true;
  add_term(job, mcs::kTermValue, 0x80000000, 0x7fffffff);

  // the candidate pass sees three entries changed: a bad crc, a wrong tag, and a range the
  // predicate now rules out
  mcs::Memory changed = bench.memory;
  uint64_t directory = archive.directory_addr;
  changed.write_u8(directory + 2 * 64 + 0x09, changed.read_u8(directory + 2 * 64 + 0x09) ^ 1);
  mcs::Archive edited = archive;
  edited.headers[5].tag ^= 0x100;
  reseal(edited, 5);
  edited.headers[8].min_value = 0x40000000;
  edited.headers[8].max_value = 0x40000001;
  reseal(edited, 8);
  for (uint32_t k : {5u, 8u}) {
    uint8_t entry[mcs::kHeaderBytes];
    mcs::write_header(entry, edited.headers[k]);
    changed.write(directory + k * 64, mcs::kHeaderBytes, entry);
  }
  mcs::Job narrowed = job;
  narrowed.job_id = 0xe61;
  narrowed.terms[0].low = 0x80000000;
  narrowed.terms[0].high = 0x3fffffff;

  mcs::Faults faults;
  faults.reread_memory = &changed;
  bench.axi.options.reread_memory = &changed;
  JobRun& run = run_job(bench, host, narrowed, faults);
  bench.axi.options.reread_memory = nullptr;
  for (uint32_t k : {2u, 5u, 8u}) {
    bench.checks.equal(run.expected.status[k], mcs::kStatusHeaderChanged,
                       format("model status of block %u (test construction)", k));
  }
}

TB_TEST(watchdog_held_block) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  mcs::Archive archive = watchdog_archive(bench, 0x100000);

  // a candidate in the middle of the job
  mcs::Job job = job_for(archive, 0xe70);
  middle_value_term(job, archive);
  std::vector<uint32_t> found = candidates(bench, host, job);
  bench.checks.check(found.size() >= 3, "three candidates or more (test construction)");
  uint32_t block = found[found.size() / 2];
  run_held(bench, host, job, archive, block);

  // the next job runs clean
  mcs::Job after = job_for(archive, 0xe71);
  middle_value_term(after, archive);
  run_job(bench, host, after);
}

TB_TEST(watchdog_abort_policy) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  mcs::Archive archive = watchdog_archive(bench, 0x100000);

  mcs::Job job = job_for(archive, 0xe80);
  middle_value_term(job, archive);
  job.abort_on_error = true;
  std::vector<uint32_t> found = candidates(bench, host, job);
  bench.checks.check(found.size() >= 3, "three candidates or more (test construction)");
  JobRun& run = run_held(bench, host, job, archive, found[found.size() / 2]);
  bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted, "model code");

  mcs::Job after = job_for(archive, 0xe81);
  middle_value_term(after, archive);
  after.abort_on_error = true;
  run_job(bench, host, after);
}

TB_TEST(watchdog_first_candidate) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  mcs::Archive archive = watchdog_archive(bench, 0x100000);

  // the held block heads the commit order, so every other block waits behind it
  mcs::Job job = job_for(archive, 0xe90);
  middle_value_term(job, archive);
  std::vector<uint32_t> found = candidates(bench, host, job);
  bench.checks.check(found.size() >= 2, "two candidates or more (test construction)");
  run_held(bench, host, job, archive, found.front());

  // the same under the abort policy, which leaves nothing to commit
  mcs::Job policy = job_for(archive, 0xe91);
  middle_value_term(policy, archive);
  policy.abort_on_error = true;
  JobRun& run = run_held(bench, host, policy, archive, found.front());
  bench.checks.equal(run.expected.blocks_ok, 0, "model commits no block");

  mcs::Job after = job_for(archive, 0xe92);
  middle_value_term(after, archive);
  run_job(bench, host, after);
}

TB_TEST(watchdog_read_timeout) {
  const uint32_t limit = 2000;
  const uint64_t hold = 4 * limit + 6000;
  Host host(bench);
  host.layout.watchdog = limit;
  start(bench, host, reg::kIrqFatal);
  mcs::Archive archive = watchdog_archive(bench, 0x100000, 8);

  mcs::Job job = job_for(archive, 0xea0);
  job.status_addr = host.next_job_area(job.block_count + 64);
  const uint32_t block = 3;
  hold_payload(bench, archive, block, hold);
  bench.writes.completion_after_reads = false;
  host.submit(job);
  bench.wait([&] { return bench.axi.first_hold_accept() != 0; }, 100000, "the held payload read");
  uint64_t taken = bench.axi.first_hold_accept();
  bench.wait([&] { return bench.irq(); }, hold, "fatal interrupt while the payload is held");
  uint64_t delay = bench.cycle() - taken;
  std::printf("fatal interrupt %llu cycles after the held read was taken, WATCHDOG %u\n",
              (unsigned long long)delay, limit);
  bench.checks.check(delay >= 4 * limit, format("read timeout after %llu cycles, before 4 * "
                                                "WATCHDOG", (unsigned long long)delay));
  bench.checks.equal(bench.axi.held_beats_sent(), 0, "no held beat sent before the timeout");
  bench.tick(4);
  uint32_t status = bench.read(reg::kStatus);
  bench.checks.check(status & reg::kStatusMemTimeout, "STATUS.MEM_TIMEOUT set");
  bench.checks.check(status & reg::kStatusHalted, "STATUS.HALTED set");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqFatal, "IRQ_STATUS.FATAL set");
  // the decode watchdog ended the block long before the read timed out
  bench.checks.equal(bench.memory.read_u8(job.status_addr + block), mcs::kStatusWatchdog,
                     "held block status");

  // the halted job never completes, even once the held beats are offered
  uint64_t entry_written = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& beat, uint64_t cycle) {
    observe(beat, cycle);
    if (beat.addr >= host.layout.cq_base && beat.addr < host.layout.cq_base + 64 * 64) {
      entry_written = cycle;
    }
  };
  uint64_t release = taken + hold + 2000;
  while (bench.cycle() < release) {
    bench.touch();
    bench.tick(500);
  }
  bench.axi.on_write = observe;
  if (entry_written) {
    std::printf("completion entry written %llu cycles after the held read was taken\n",
                (unsigned long long)(entry_written - taken));
  }
  bench.checks.equal(bench.read(reg::kCqTail), 0, "CQ_TAIL after the read timeout");
  bench.checks.equal(bench.read(reg::kJobsDone), 0, "JOBS_DONE after the read timeout");

  // reset with the memory side clears it
  release_hold(bench);
  bench.writes.completion_after_reads = true;
  Host fresh(bench);
  start(bench, fresh);
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS clear after reset");
  run_job(bench, fresh, job_for(archive, 0xea1));
}
