#include "host.h"

#include "cover.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <set>

namespace tb {

namespace {

constexpr unsigned kRingEntries = 64;
constexpr uint32_t kPhaseBit = 1u << 24;
constexpr uint32_t kIndexMask = kPhaseBit - 1;

uint32_t occupancy(uint32_t head, uint32_t tail, uint32_t size) {
  uint32_t head_index = head & kIndexMask;
  uint32_t tail_index = tail & kIndexMask;
  if ((head & kPhaseBit) == (tail & kPhaseBit)) return tail_index - head_index;
  return size - head_index + tail_index;
}

}  // namespace

Completion parse_completion(const uint8_t* bytes) {
  Completion entry;
  entry.job_id = mcs::load_u16(bytes + 0x00);
  entry.code = bytes[0x02];
  entry.flags = bytes[0x03];
  entry.phase = bytes[0x03] & 1;
  entry.sq_index = mcs::load_u16(bytes + 0x04);
  entry.zero0 = mcs::load_u16(bytes + 0x06);
  entry.block_count = mcs::load_u32(bytes + 0x08);
  entry.blocks_ok = mcs::load_u32(bytes + 0x0c);
  entry.blocks_pruned = mcs::load_u32(bytes + 0x10);
  entry.blocks_flagged = mcs::load_u32(bytes + 0x14);
  entry.blocks_aborted = mcs::load_u32(bytes + 0x18);
  entry.records_written = mcs::load_u32(bytes + 0x1c);
  entry.records_dropped = mcs::load_u32(bytes + 0x20);
  entry.qlog_written = mcs::load_u32(bytes + 0x24);
  entry.payload_bytes = mcs::load_u64(bytes + 0x28);
  entry.header_bytes = mcs::load_u64(bytes + 0x30);
  entry.windows_written = mcs::load_u32(bytes + 0x38);
  entry.b_blocks_flagged = mcs::load_u32(bytes + 0x3c);
  return entry;
}

std::string describe(const Completion& c) {
  std::string text = format("job %u code %u phase %u sq %u blocks %u ok %u pruned %u flagged %u aborted %u "
                            "records %u dropped %u qlog %u payload %llu header %llu",
                            c.job_id, c.code, c.phase, c.sq_index, c.block_count, c.blocks_ok,
                            c.blocks_pruned, c.blocks_flagged, c.blocks_aborted, c.records_written,
                            c.records_dropped, c.qlog_written, (unsigned long long)c.payload_bytes,
                            (unsigned long long)c.header_bytes);
  if (c.flags & 2) text += format(" join windows %u B flagged %u", c.windows_written, c.b_blocks_flagged);
  return text;
}

Host::Host(Bench& bench_in, const Layout& layout_in)
    : bench(bench_in), layout(layout_in), job_area_next_(layout_in.job_area) {
  runs.reserve(4096);
  bench.axi.on_read_meter = [this](uint64_t addr, unsigned beats) {
    if (entries_written_ >= runs.size()) return;
    JobRun& run = runs[entries_written_];
    const mcs::Job& job = run.job;
    uint64_t bytes = uint64_t(beats) * mcs::kBeatBytes;
    uint64_t directory_end = job.directory_addr + uint64_t(job.block_count) * mcs::kHeaderBytes;
    uint64_t ring_bytes = uint64_t(kRingEntries) * mcs::kDescriptorBytes;
    bool descriptor = addr >= layout.sq_base && addr - layout.sq_base < ring_bytes;
    if (descriptor) {
      for (unsigned beat = 0; beat < beats; ++beat) {
        if (bench.axi.options.read_errors.count(addr + uint64_t(beat) * mcs::kBeatBytes)) {
          run.descriptor_read_error = true;
        }
      }
    }
    if (run.pattern && !descriptor) {
      // the extension counts in neither byte count and is read first, as one beat
      if (addr < job.join_addr + mcs::kPatternExtensionBytes && addr + bytes > job.join_addr) {
        ++run.bus_extension_reads;
        bench.checks.equal(beats, 1, format("job %u: beats of the extension read", job.job_id));
        return;
      }
      if (run.bus_extension_reads == 0) ++run.bus_reads_before_extension;
    }
    if (run.join) {
      // the window list and the B descriptor count in neither byte count
      const mcs::JoinDescriptor& b = run.b;
      if (addr >= b.join_base && addr - b.join_base < b.join_size) {
        run.bus_window_list_bytes += bytes;
        bench.checks.check(!bench.axi.write_pending(addr, unsigned(bytes)),
                           format("job %u: window list read at 0x%llx while a window write there awaits its B "
                                  "response", job.job_id, (unsigned long long)addr));
        return;
      }
      if (addr >= run.job.join_addr && addr - run.job.join_addr < mcs::kDescriptorBytes) {
        run.bus_b_descriptor_bytes += bytes;
        return;
      }
      uint64_t b_directory_end = b.directory_addr + uint64_t(b.block_count) * mcs::kHeaderBytes;
      if (addr >= b.directory_addr && addr < b_directory_end) {
        run.bus_header_bytes += bytes;
        return;
      }
      if (!descriptor && addr >= b.window_base && addr - b.window_base < b.window_size) {
        run.bus_payload_bytes += bytes;
        return;
      }
    }
    if (addr >= job.directory_addr && addr < directory_end) {
      run.bus_header_bytes += bytes;
    } else if (!descriptor && addr >= job.window_base && addr - job.window_base < job.window_size) {
      run.bus_payload_bytes += bytes;
    }
  };
  bench.axi.on_write_meter = [this](uint64_t addr) {
    uint64_t ring_bytes = uint64_t(kRingEntries) * mcs::kCompletionBytes;
    if (addr >= layout.cq_base && addr - layout.cq_base < ring_bytes &&
        (addr - layout.cq_base) % mcs::kCompletionBytes == 0) {
      ++entries_written_;
      return;
    }
    if (entries_written_ >= runs.size()) return;
    JobRun& run = runs[entries_written_];
    if (run.join && addr + mcs::kBeatBytes > run.b.join_base && addr < run.b.join_base + run.b.join_size) {
      run.bus_window_bytes_written += mcs::kBeatBytes;
    }
  };
}

Host::~Host() {
  bench.axi.on_read_meter = nullptr;
  bench.axi.on_write_meter = nullptr;
}

uint32_t Host::advance(uint32_t pointer, uint32_t count, uint32_t size) const {
  uint32_t index = pointer & kIndexMask;
  uint32_t phase = pointer & kPhaseBit;
  uint64_t next = uint64_t(index) + count;
  while (size && next >= size) {
    next -= size;
    phase ^= kPhaseBit;
  }
  return phase | uint32_t(next);
}

void Host::configure(uint32_t irq_enable, bool enable) {
  bench.write(reg::kSqBaseLo, uint32_t(layout.sq_base));
  bench.write(reg::kSqBaseHi, uint32_t(layout.sq_base >> 32));
  bench.write(reg::kCqBaseLo, uint32_t(layout.cq_base));
  bench.write(reg::kCqBaseHi, uint32_t(layout.cq_base >> 32));
  bench.write(reg::kRrBaseLo, uint32_t(layout.result_base));
  bench.write(reg::kRrBaseHi, uint32_t(layout.result_base >> 32));
  bench.write(reg::kRrSize, layout.result_size);
  bench.write(reg::kQlBaseLo, uint32_t(layout.qlog_base));
  bench.write(reg::kQlBaseHi, uint32_t(layout.qlog_base >> 32));
  bench.write(reg::kQlSize, layout.qlog_size);
  bench.write(reg::kIrqEnable, irq_enable);
  bench.write(reg::kWatchdog, layout.watchdog);
  if (enable) bench.write(reg::kCtrl, 1);

  sq_tail = bench.read(reg::kSqHead);
  cq_head = bench.read(reg::kCqTail);
  result_head = bench.read(reg::kRrTail);
  qlog_head = bench.read(reg::kQlTail);
  result_tail_predicted = result_head;
  qlog_tail_predicted = qlog_head;

  bench.writes.allow(layout.result_base, uint64_t(layout.result_size) * mcs::kResultRecordBytes,
                     "result ring");
  bench.writes.allow(layout.qlog_base, uint64_t(layout.qlog_size) * mcs::kQlogEntryBytes,
                     "quarantine log");
  bench.writes.allow_completions(layout.cq_base, kRingEntries * mcs::kCompletionBytes);
}

uint64_t Host::next_job_area(uint64_t bytes) {
  uint64_t addr = job_area_next_;
  job_area_next_ += (bytes + 0xfff) & ~uint64_t(0xfff);
  return addr;
}

JobRun& Host::submit_join(const mcs::Job& job_in, const mcs::JoinDescriptor& b_in, const mcs::Faults& faults,
                          bool ring, bool keep_address) {
  mcs::Job job = job_in;
  mcs::JoinDescriptor b = b_in;
  if (b.status_addr == 0) b.status_addr = next_job_area(b.block_count + 64);
  if (b.join_base == 0) b.join_base = next_job_area(b.join_size);
  if (!keep_address) {
    job.join = true;
    job.join_addr = next_job_area(mcs::kDescriptorBytes);
  }
  uint8_t bytes[mcs::kDescriptorBytes];
  mcs::write_join_descriptor(bytes, b);
  if (job.join_addr != 0) bench.memory.write(job.join_addr, mcs::kDescriptorBytes, bytes);
  pending_b_ = b;
  pending_join_ = true;
  return submit(job, faults, ring);
}

JobRun& Host::submit_pattern(const mcs::Job& job_in, const mcs::PatternExtension& extension,
                             const mcs::Faults& faults, bool ring, bool keep_address) {
  mcs::Job job = job_in;
  if (!keep_address) mcs::set_pattern(job, next_job_area(mcs::kPatternExtensionBytes));
  uint8_t bytes[mcs::kPatternExtensionBytes];
  mcs::write_pattern_extension(bytes, extension);
  if (job.join_addr != 0) bench.memory.write(job.join_addr, mcs::kPatternExtensionBytes, bytes);
  pending_extension_ = extension;
  pending_pattern_ = true;
  return submit(job, faults, ring);
}

std::vector<mcs::Window> Host::read_windows(const JobRun& run) const {
  std::vector<mcs::Window> windows;
  uint64_t capacity = run.b.join_size / mcs::kWindowBytes;
  for (uint64_t i = 0; i < run.completion.windows_written && i < capacity; ++i) {
    uint64_t addr = run.b.join_base + i * mcs::kWindowBytes;
    windows.push_back({bench.memory.read_u64(addr), bench.memory.read_u64(addr + 8)});
  }
  return windows;
}

JobRun& Host::submit(const mcs::Job& job_in, const mcs::Faults& faults, bool ring) {
  JobRun run;
  run.job = job_in;
  run.join = pending_join_;
  if (pending_join_) run.b = pending_b_;
  pending_join_ = false;
  run.pattern = mcs::is_pattern(run.job);
  if (pending_pattern_) run.extension = pending_extension_;
  pending_pattern_ = false;
  if (run.job.status_addr == 0) run.job.status_addr = next_job_area(run.job.block_count + 64);
  if (run.job.aggregate_addr == 0) {
    run.job.aggregate_addr =
        next_job_area(mcs::kAggregateBytes + uint64_t(run.job.bucket_count) * mcs::kBucketBytes);
  }
  run.faults = faults;
  run.sq_index = sq_tail % kRingEntries;

  run.regs.result_base = layout.result_base;
  run.regs.result_size = layout.result_size;
  run.regs.qlog_base = layout.qlog_base;
  run.regs.qlog_size = layout.qlog_size;
  run.regs.result_tail_index = result_tail_predicted & kIndexMask;
  run.regs.result_tail_phase = result_tail_predicted & kPhaseBit;
  run.regs.qlog_tail_index = qlog_tail_predicted & kIndexMask;
  run.regs.qlog_tail_phase = qlog_tail_predicted & kPhaseBit;
  run.regs.qlog_head_index = qlog_head & kIndexMask;
  run.regs.qlog_head_phase = qlog_head & kPhaseBit;
  uint64_t slot = layout.sq_base + uint64_t(run.sq_index) * mcs::kDescriptorBytes;
  for (uint64_t beat = slot; beat < slot + mcs::kDescriptorBytes; beat += mcs::kBeatBytes) {
    if (bench.axi.options.read_errors.count(beat)) run.descriptor_read_error = true;
  }

  // the model never reads the descriptor, so a failed read is expected here
  if (run.descriptor_read_error) {
    run.expected.completion_code = mcs::kJobReadError;
  } else {
    run.expected = mcs::run_reference(bench.memory, run.job, run.regs, run.faults);
    size_t records = run.expected.pattern ? run.expected.episodes.size() : run.expected.intervals.size();
    result_tail_predicted = advance(result_tail_predicted, uint32_t(records), layout.result_size);
    qlog_tail_predicted = advance(qlog_tail_predicted, run.expected.qlog_written, layout.qlog_size);
  }

  uint8_t descriptor[mcs::kDescriptorBytes];
  mcs::write_descriptor(descriptor, run.job);
  bench.memory.write(layout.sq_base + uint64_t(run.sq_index) * mcs::kDescriptorBytes,
                     mcs::kDescriptorBytes, descriptor);
  bool started = mcs::descriptor_valid(run.job) && !run.descriptor_read_error;
  if (started) {
    bench.writes.allow_status(run.job.status_addr, run.job.block_count);
    bench.writes.allow(run.job.aggregate_addr,
                       mcs::kAggregateBytes + uint64_t(run.job.bucket_count) * mcs::kBucketBytes,
                       "aggregate area");
  }
  if (run.join && started && mcs::join_descriptor_valid(run.b)) {
    bench.writes.allow_status(run.b.status_addr, run.b.block_count);
    bench.writes.allow(run.b.join_base, run.b.join_size, "join area");
  }

  sq_tail = (sq_tail + 1) % (2 * kRingEntries);
  runs.push_back(run);
  if (ring) ring_doorbell();
  return runs.back();
}

void Host::ring_doorbell() {
  for (JobRun& run : runs) {
    if (!run.done && run.doorbell_cycle == 0) run.doorbell_cycle = bench.cycle();
  }
  bench.write(reg::kSqTail, sq_tail);
}

JobRun* Host::find_run(uint16_t job_id, bool completed) {
  for (auto run = runs.rbegin(); run != runs.rend(); ++run) {
    if (run->job.job_id == job_id && run->done == completed) return &*run;
  }
  for (auto run = runs.rbegin(); run != runs.rend(); ++run) {
    if (run->job.job_id == job_id) return &*run;
  }
  return nullptr;
}

void Host::read_records(uint32_t tail) {
  uint32_t count = occupancy(result_head, tail, layout.result_size);
  bench.checks.check(count <= layout.result_size,
                     format("RR_TAIL 0x%x out of range for head 0x%x", tail, result_head));
  if (count > layout.result_size) return;
  if ((tail & kPhaseBit) != (result_head & kPhaseBit)) cover("result_ring_wrap");
  if (count == layout.result_size) cover("result_ring_full_wait");
  if (result_batch) count = std::min(count, result_batch);
  for (uint32_t n = 0; n < count; ++n) {
    uint64_t addr = layout.result_base + uint64_t(result_head & kIndexMask) * 32;
    bench.checks.check(!bench.axi.write_pending(addr, 32),
                       format("record at 0x%llx visible before its B response",
                              (unsigned long long)addr));
    uint8_t bytes[32];
    bench.memory.read(addr, 32, bytes);
    Record record{mcs::load_u64(bytes),      mcs::load_u64(bytes + 8),  mcs::load_u32(bytes + 16),
                  mcs::load_u32(bytes + 20), mcs::load_u32(bytes + 24), mcs::load_u16(bytes + 28),
                  mcs::load_u16(bytes + 30)};
    JobRun* run = find_run(record.job_id, false);
    if (run) {
      run->records.push_back(record);
    } else {
      stray_records.push_back(record);
    }
    result_head = advance(result_head, 1, layout.result_size);
  }
  if (count) bench.write(reg::kRrHead, result_head);
}

void Host::read_qlog(uint32_t tail) {
  uint32_t count = occupancy(qlog_head, tail, layout.qlog_size);
  bench.checks.check(count <= layout.qlog_size,
                     format("QL_TAIL 0x%x out of range for head 0x%x", tail, qlog_head));
  if (count > layout.qlog_size) return;
  for (uint32_t n = 0; n < count; ++n) {
    uint64_t addr = layout.qlog_base + uint64_t(qlog_head & kIndexMask) * 16;
    bench.checks.check(!bench.axi.write_pending(addr, 16),
                       format("quarantine entry at 0x%llx visible before its B response",
                              (unsigned long long)addr));
    uint8_t bytes[16];
    bench.memory.read(addr, 16, bytes);
    QlogRecord entry{mcs::load_u16(bytes), bytes[2], bytes[3], mcs::load_u32(bytes + 4),
                     mcs::load_u32(bytes + 8), mcs::load_u32(bytes + 12)};
    JobRun* run = find_run(entry.job_id, false);
    bench.checks.check(run != nullptr, format("quarantine entry for unknown job %u", entry.job_id));
    if (run) run->qlog.push_back(entry);
    qlog_head = advance(qlog_head, 1, layout.qlog_size);
  }
  if (count) bench.write(reg::kQlHead, qlog_head);
}

void Host::read_completions(unsigned tail) {
  if (tail == (cq_head ^ kRingEntries)) cover("completion_ring_full");
  while (cq_head != tail) {
    unsigned index = cq_head % kRingEntries;
    uint64_t addr = layout.cq_base + uint64_t(index) * mcs::kCompletionBytes;
    bench.checks.check(!bench.axi.write_pending(addr, 64),
                       format("completion entry %u visible before its B response", index));
    uint8_t bytes[mcs::kCompletionBytes];
    bench.memory.read(addr, mcs::kCompletionBytes, bytes);
    Completion entry = parse_completion(bytes);
    entry.cycle = bench.cycle();
    bench.checks.equal(entry.phase, ((cq_head / kRingEntries) & 1) ? 0 : 1,
                       format("completion entry %u phase", index));
    bench.checks.equal(entry.flags & 0xfc, 0, format("completion entry %u byte 3 bits 7:2", index));

    JobRun* run = nullptr;
    for (JobRun& candidate : runs) {
      if (!candidate.done) {
        run = &candidate;
        break;
      }
    }
    if (bench.checks.check(run != nullptr, "completion entry without a submitted job: " +
                                               describe(entry))) {
      bench.checks.equal(entry.job_id, run->descriptor_read_error ? 0 : run->job.job_id,
                         "completion job ID (jobs in order)");
      run->completion = entry;
      run->done = true;
    }
    ++completions_seen;
    cq_head = (cq_head + 1) % (2 * kRingEntries);
  }
}

void Host::service() {
  unsigned cq_tail = 0;
  if (consume_completions) cq_tail = bench.read(reg::kCqTail) & 0x7f;
  if (consume_results) read_records(bench.read(reg::kRrTail) & 0x1ffffff);
  if (consume_qlog) read_qlog(bench.read(reg::kQlTail) & 0x1ffffff);
  if (consume_completions && cq_tail != cq_head) {
    read_completions(cq_tail);
    bench.write(reg::kCqHead, cq_head);
  }
  last_poll_ = bench.cycle();
}

void Host::dump(const JobRun& run) {
  std::string written;
  std::string missing;
  uint32_t blocks = std::min<uint32_t>(run.job.block_count, mcs::kMaxBlocks);
  for (uint32_t block = 0; block < blocks; ++block) {
    uint64_t addr = run.job.status_addr + block;
    if (bench.writes.status_writes(addr)) {
      written += format(" %u:%s", block, mcs::status_name(bench.memory.read_u8(addr)));
    } else if (!run.expected.status.empty()) {
      missing += format(" %u(model %s)", block, mcs::status_name(run.expected.status[block]));
    }
  }
  std::printf("job %u at cycle %llu: reads outstanding %u, writes outstanding %u, records %zu\n",
              run.job.job_id, (unsigned long long)bench.cycle(), bench.axi.reads_outstanding(),
              bench.axi.writes_outstanding(), run.records.size());
  std::printf("  status written:%s\n", written.substr(0, 1500).c_str());
  std::printf("  status missing:%s\n", missing.substr(0, 1500).c_str());
}

void Host::wait_done(JobRun& run, uint64_t limit) {
  uint64_t start = bench.cycle();
  try {
    while (!run.done) {
      if (bench.cycle() - start > limit) {
        throw Abandon(format("job %u not complete after %llu cycles", run.job.job_id,
                             (unsigned long long)limit));
      }
      bench.tick(poll_interval);
      service();
    }
  } catch (const Abandon&) {
    dump(run);
    throw;
  }
  // leftovers that became visible with the completion
  if (consume_results) read_records(bench.read(reg::kRrTail) & 0x1ffffff);
  if (consume_qlog) read_qlog(bench.read(reg::kQlTail) & 0x1ffffff);
}

void Host::wait_all(uint64_t limit) {
  for (JobRun& run : runs) wait_done(run, limit);
}

mcs::Expected Host::reference(const JobRun& run) const {
  return mcs::run_reference(bench.memory, run.job, run.regs, run.faults);
}

void Host::check(JobRun& run) { check(run, run.expected); }

void Host::check(JobRun& run, const mcs::Expected& expected, bool host_aborted) {
  Checks& checks = bench.checks;
  const mcs::Job& job = run.job;
  const Completion& c = run.completion;
  std::string name = format("job %u", job.job_id);
  if (!checks.check(run.done, name + ": no completion entry")) return;
  cover("completion_code_" + std::to_string(c.code));

  // completion entry
  checks.equal(c.job_id, run.descriptor_read_error ? 0 : job.job_id, name + " completion job ID");
  checks.equal(c.code, expected.completion_code, name + " completion code");
  checks.equal(c.sq_index, run.sq_index, name + " completion submission index");
  checks.equal(c.zero0, 0, name + " completion bytes 6-7");
  checks.equal((c.flags >> 1) & 1, expected.join ? 1 : 0, name + " completion join bit");
  bool validated = !expected.status.empty();
  bool b_validated = !expected.b_status.empty();
  if (!b_validated) {
    checks.equal(c.windows_written, 0, name + " windows written without a B phase");
    checks.equal(c.b_blocks_flagged, 0, name + " B blocks flagged without a B phase");
  }
  if (run.descriptor_read_error) {
    // every field that the descriptor would have given reads zero
    checks.equal(c.block_count, 0, name + " block count after a descriptor read error");
    uint64_t counts = uint64_t(c.blocks_ok) + c.blocks_pruned + c.blocks_flagged + c.blocks_aborted +
                      c.records_written + c.records_dropped + c.qlog_written + c.payload_bytes + c.header_bytes;
    checks.equal(counts, 0, name + " counts after a descriptor read error");
  } else if (!validated && (expected.join || run.pattern)) {
    // a join or pattern job that never started reports its own block count and zero in every count
    checks.equal(c.block_count, job.block_count, name + " completion block count");
    uint64_t counts = uint64_t(c.blocks_ok) + c.blocks_pruned + c.blocks_flagged + c.blocks_aborted +
                      c.records_written + c.records_dropped + c.qlog_written + c.payload_bytes + c.header_bytes;
    checks.equal(counts, 0, name + " completion counts of a job that never started");
  }
  if (run.pattern) {
    // one read of the extension once the job descriptor has passed, ahead of every other read
    bool read_expected = mcs::descriptor_valid(job) && !run.descriptor_read_error;
    checks.equal(run.bus_extension_reads, read_expected ? 1 : 0, name + " extension reads");
    if (read_expected) checks.equal(run.bus_reads_before_extension, 0, name + " reads ahead of the extension");
    if (c.code == mcs::kJobReadError && expected.completion_code == mcs::kJobReadError) {
      cover("pattern_extension_read_error");
    }
  }
  size_t records_expected = expected.pattern ? expected.episodes.size() : expected.intervals.size();
  if (validated) {
    checks.equal(c.block_count, job.block_count, name + " completion block count");
    checks.equal(c.blocks_ok, expected.blocks_ok, name + " blocks OK");
    checks.equal(c.blocks_pruned, expected.blocks_pruned, name + " blocks PRUNED");
    checks.equal(c.blocks_flagged, expected.blocks_flagged, name + " blocks flagged");
    checks.equal(c.blocks_aborted, expected.blocks_aborted, name + " blocks ABORTED");
    checks.equal(c.qlog_written, expected.qlog_written, name + " quarantine entries written");
    if (!host_aborted) {
      checks.equal(c.records_written, records_expected, name + " records written");
      checks.equal(c.records_dropped, 0, name + " records dropped");
    }
    if (expected.payload_bytes_max > expected.payload_bytes) {
      checks.check(c.payload_bytes >= expected.payload_bytes &&
                       c.payload_bytes <= expected.payload_bytes_max,
                   format("%s payload bytes %llu outside [%llu, %llu]", name.c_str(),
                          (unsigned long long)c.payload_bytes,
                          (unsigned long long)expected.payload_bytes,
                          (unsigned long long)expected.payload_bytes_max));
    } else if (!host_aborted) {
      checks.equal(c.payload_bytes, expected.payload_bytes, name + " payload bytes");
    }
    // an abort that takes effect before the directory read leaves the directory unread
    if (!host_aborted) {
      checks.check(c.header_bytes >= expected.directory_bytes,
                   format("%s header bytes %llu below the directory size %llu", name.c_str(),
                          (unsigned long long)c.header_bytes,
                          (unsigned long long)expected.directory_bytes));
    }
    checks.equal(c.header_bytes, run.bus_header_bytes, name + " header bytes against the bus");
    checks.equal(c.payload_bytes, run.bus_payload_bytes, name + " payload bytes against the bus");
  }

  // status array
  std::set<uint32_t> open(expected.unspecified_blocks.begin(), expected.unspecified_blocks.end());
  bool open_differs = false;
  if (validated) {
    unsigned mismatches = 0;
    for (uint32_t block = 0; block < job.block_count; ++block) {
      uint64_t addr = job.status_addr + block;
      unsigned writes = bench.writes.status_writes(addr);
      uint8_t status = bench.memory.read_u8(addr);
      cover(std::string("status_") + mcs::status_name(status));
      bool counted = checks.check(writes == 1, format("%s block %u status written %u times",
                                                      name.c_str(), block, writes));
      if (open.count(block)) {
        if (status != expected.status[block]) open_differs = true;
        continue;
      }
      bool same = status == expected.status[block];
      if (!same && ++mismatches > 20) continue;
      checks.check(same, format("%s block %u status %s (0x%02x), expected %s (0x%02x)",
                                name.c_str(), block, mcs::status_name(status), status,
                                mcs::status_name(expected.status[block]),
                                expected.status[block]));
      (void)counted;
    }
  } else {
    uint32_t blocks = std::min<uint32_t>(job.block_count, mcs::kMaxBlocks);
    unsigned written = 0;
    for (uint32_t block = 0; block < blocks; ++block) {
      written += bench.writes.status_writes(job.status_addr + block);
    }
    checks.equal(written, 0, name + " status bytes written for a job that failed validation");
  }
  if (run.join) check_join(run, expected, host_aborted);
  if (open_differs) {
    std::printf("note: %s differs from the model on a block the specification leaves open; "
                "results not compared\n", name.c_str());
    return;
  }

  check_records(run, expected);

  // aggregate area and bucket array
  if (expected.aggregates_written) {
    check_aggregate_area(checks, bench.memory, job, expected, name);
    for (unsigned bucket = 0; bucket < job.bucket_count; ++bucket) {
      bool written = bench.memory.written(job.aggregate_addr + mcs::kAggregateBytes +
                                          bucket * mcs::kBucketBytes);
      checks.check(written, format("%s bucket %u never written", name.c_str(), bucket));
    }
  }

  // quarantine log, compared in block order, tag B first
  if (consume_qlog) {
    std::vector<QlogRecord> entries = run.qlog;
    std::sort(entries.begin(), entries.end(), [](const QlogRecord& a, const QlogRecord& b) {
      if ((a.flags & 1) != (b.flags & 1)) return (a.flags & 1) > (b.flags & 1);
      return a.block_index < b.block_index;
    });
    checks.equal(entries.size(), expected.qlog_written, name + " quarantine entries read");
    size_t count = std::min<size_t>(entries.size(), expected.qlog.size());
    for (size_t i = 0; i < count && i < 40; ++i) {
      const QlogRecord& got = entries[i];
      const mcs::QlogEntry& want = expected.qlog[i];
      checks.check(got.status == want.status && got.block_index == want.block_index &&
                       got.offset == want.offset && got.flags == (want.tag_b ? 1 : 0) && got.zero1 == 0,
                   format("%s quarantine entry %zu: %sblock %u %s offset %u byte 3 0x%02x, expected %sblock %u "
                          "%s offset %u",
                          name.c_str(), i, (got.flags & 1) ? "B " : "", got.block_index,
                          mcs::status_name(got.status), got.offset, got.flags, want.tag_b ? "B " : "",
                          want.block_index, mcs::status_name(want.status), want.offset));
      if (got.flags & 1) cover("join_b_quarantine");
    }
  }
}

void Host::check_records(JobRun& run, const mcs::Expected& expected) {
  Checks& checks = bench.checks;
  const mcs::Job& job = run.job;
  std::string name = format("job %u", job.job_id);
  size_t want_count = expected.pattern ? expected.episodes.size() : expected.intervals.size();
  checks.equal(run.records.size(), want_count, name + " result record count");
  size_t records = std::min(run.records.size(), want_count);
  unsigned record_mismatches = 0;
  for (size_t i = 0; i < records && record_mismatches < 10; ++i) {
    const Record& got = run.records[i];
    if (!expected.pattern) {
      const mcs::Interval& want = expected.intervals[i];
      bool same = got.start_time == want.start_time && got.end_time == want.end_time &&
                  got.first_block == want.first_block && got.last_block == want.last_block &&
                  got.count == want.count && got.job_id == job.job_id && got.flags == 0;
      if (!same) ++record_mismatches;
      checks.check(same, format("%s record %zu: [%llu, %llu) blocks %u-%u count %u job %u bytes 0x1e 0x%04x, "
                                "expected [%llu, %llu) blocks %u-%u count %u",
                                name.c_str(), i, (unsigned long long)got.start_time,
                                (unsigned long long)got.end_time, got.first_block, got.last_block,
                                got.count, got.job_id, got.flags, (unsigned long long)want.start_time,
                                (unsigned long long)want.end_time, want.first_block,
                                want.last_block, want.count));
      continue;
    }

    // an episode record against the model's bytes
    const mcs::Episode& want = expected.episodes[i];
    uint16_t want_flags = uint16_t(mcs::kEpisodeRecord | (want.joined ? mcs::kEpisodeJoined : 0));
    bool same = got.start_time == want.hold_start && got.end_time == want.hold_end &&
                got.recovery_time() == want.recovery_start && got.count == want.hold_count &&
                got.job_id == job.job_id && got.flags == want_flags;
    if (!same) ++record_mismatches;
    checks.check(same, format("%s episode %zu: s %llu e %llu r %llu count %u job %u flags 0x%04x, "
                              "expected s %llu e %llu r %llu count %u flags 0x%04x (hold blocks %u-%u, "
                              "recovery block %u)",
                              name.c_str(), i, (unsigned long long)got.start_time,
                              (unsigned long long)got.end_time, (unsigned long long)got.recovery_time(),
                              got.count, got.job_id, got.flags, (unsigned long long)want.hold_start,
                              (unsigned long long)want.hold_end, (unsigned long long)want.recovery_start,
                              want.hold_count, want_flags, want.first_block, want.last_block,
                              want.recovery_block));
    if (!same) continue;
    cover("pattern_episode");
    if (want.joined) cover(want.first_block + 1 < want.last_block ? "pattern_joined_three" : "pattern_joined_two");
    if (want.recovery_start < want.hold_end) cover("pattern_recovery_before_end");
    if (want.hold_end - want.hold_start == run.extension.min_hold) cover("pattern_hold_exact");
    if (run.extension.max_wait != mcs::kTimeMax && want.recovery_start >= want.hold_end &&
        want.recovery_start - want.hold_end == run.extension.max_wait) {
      cover("pattern_recovery_at_deadline");
    }
    if (run.extension.max_wait == mcs::kTimeMax) cover("pattern_no_limit");
    for (uint32_t block = want.last_block + 1; block < want.recovery_block && block < expected.status.size();
         ++block) {
      if (mcs::status_flags(expected.status[block])) cover("pattern_wait_across_flagged");
      if (expected.status[block] == mcs::kStatusPruned) cover("pattern_wait_across_pruned");
    }
  }
  if (!expected.pattern) return;
  cover("pattern_job");
  unsigned without_bit = 0;
  for (const Record& got : run.records) without_bit += !(got.flags & mcs::kEpisodeRecord);
  checks.equal(without_bit, 0, name + " records of a pattern job without the episode bit");
}

void Host::check_join(JobRun& run, const mcs::Expected& expected, bool host_aborted) {
  Checks& checks = bench.checks;
  const Completion& c = run.completion;
  std::string name = format("job %u", run.job.job_id);
  if (expected.b_status.empty()) {
    // no B phase: neither B status nor window may be written
    unsigned written = 0;
    for (uint32_t block = 0; block < std::min<uint32_t>(run.b.block_count, mcs::kMaxBlocks); ++block) {
      written += bench.writes.status_writes(run.b.status_addr + block);
    }
    checks.equal(written, 0, name + " B status bytes written without a B phase");
    checks.equal(run.bus_window_bytes_written, 0, name + " window writes without a B phase");
    return;
  }
  cover("join_job");

  // B status array, every byte once
  std::set<uint32_t> open(expected.b_unspecified_blocks.begin(), expected.b_unspecified_blocks.end());
  uint32_t flagged = 0;
  unsigned mismatches = 0;
  bool open_differs = false;
  for (uint32_t block = 0; block < run.b.block_count; ++block) {
    uint64_t addr = run.b.status_addr + block;
    unsigned writes = bench.writes.status_writes(addr);
    uint8_t status = bench.memory.read_u8(addr);
    cover(std::string("status_") + mcs::status_name(status));
    checks.check(writes == 1, format("%s B block %u status written %u times", name.c_str(), block, writes));
    flagged += mcs::status_flags(status);
    if (open.count(block)) {
      checks.check(status == expected.b_status[block] || status == mcs::kStatusAborted,
                   format("%s B block %u status %s, expected %s or ABORTED", name.c_str(), block,
                          mcs::status_name(status), mcs::status_name(expected.b_status[block])));
      open_differs = open_differs || status != expected.b_status[block];
      continue;
    }
    bool same = status == expected.b_status[block];
    if (!same && ++mismatches > 20) continue;
    checks.check(same, format("%s B block %u status %s (0x%02x), expected %s (0x%02x)", name.c_str(), block,
                              mcs::status_name(status), status, mcs::status_name(expected.b_status[block]),
                              expected.b_status[block]));
  }
  if (open_differs) {
    checks.equal(c.b_blocks_flagged, flagged, name + " B blocks flagged against the status bytes");
  } else {
    checks.equal(c.b_blocks_flagged, expected.b_blocks_flagged, name + " B blocks flagged");
  }
  if (expected.b_blocks_flagged) cover("join_b_flagged");

  // window list
  checks.equal(c.windows_written, expected.windows_written, name + " windows written");
  std::vector<mcs::Window> windows = read_windows(run);
  unsigned differing = 0;
  for (size_t i = 0; i < windows.size() && i < expected.windows.size(); ++i) {
    if (windows[i] == expected.windows[i]) continue;
    if (++differing > 5) continue;
    checks.fail(format("%s window %zu: [%llu, %llu), expected [%llu, %llu)", name.c_str(), i,
                       (unsigned long long)windows[i].start, (unsigned long long)windows[i].end,
                       (unsigned long long)expected.windows[i].start, (unsigned long long)expected.windows[i].end));
  }
  checks.equal(differing, 0, name + " windows that differ from the model");
  for (size_t i = 0; i < windows.size(); ++i) {
    bool ordered = windows[i].start < windows[i].end && (i == 0 || windows[i].start >= windows[i - 1].end);
    if (!checks.check(ordered, format("%s window %zu out of order or empty", name.c_str(), i))) break;
  }
  if (expected.windows.empty()) cover("join_empty_list");
  for (uint32_t block : expected.window_pruned) {
    if (bench.memory.read_u8(run.job.status_addr + block) == mcs::kStatusPruned) cover("join_window_pruned");
  }
  if (expected.completion_code == mcs::kJobJoinOverflow && c.code == mcs::kJobJoinOverflow) {
    cover("join_overflow_final");
  }
  if (expected.b_phase_ended && !host_aborted) {
    checks.equal(run.bus_window_list_bytes, 0, name + " window list read although the A phase never ran");
  }
  for (const Record& record : run.records) {
    auto window = std::upper_bound(windows.begin(), windows.end(), record.start_time,
                                   [](uint64_t time, const mcs::Window& w) { return time < w.end; });
    if (record.count > 1 && window != windows.end() && window->end < record.end_time) {
      cover("join_interval_across_gap");
    }
  }
}

}  // namespace tb
