#include <algorithm>

#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint32_t kDecodeLimit = 3000;
constexpr uint64_t kHoldPastLimit = 7500;
// the held beat reaches the lane a few cycles after memory sends it, so the hold stays that far
// below the limit
constexpr uint64_t kHoldBelowLimit = kDecodeLimit - 150;
constexpr uint32_t kHeldBlock = 3;

// short blocks around one long block of many runs, so the long block's lane cannot decode past a
// missing window into its next block
mcs::Archive window_wait_archive() {
  std::vector<BlockPlan> plans;
  uint64_t base = 10000;
  for (uint32_t k = 0; k < 7; ++k) {
    std::vector<mcs::Segment> segments = {mcs::step_segment(10)};
    if (k == kHeldBlock) {
      for (unsigned run = 0; run < 60; ++run) {
        segments.push_back(mcs::run_segment(1, 4));
        segments.push_back(mcs::run_segment(-1, 4));
      }
    } else {
      segments.push_back(mcs::run_segment(3, 10));
      segments.push_back(mcs::run_segment(int32_t(k % 3) - 1, 10));
    }
    segments.push_back(mcs::end_segment());
    plans.push_back(plan_at(base, segments));
    base = block_end(plans.back());
  }
  return archive_a(plans);
}

// one B block of pulses of 60 ns every 120 ns over the whole of A
mcs::Archive pulse_b() {
  std::vector<mcs::Segment> segments = {mcs::step_segment(30)};
  for (unsigned pair = 0; pair < 56; ++pair) {
    segments.push_back(mcs::run_segment(1, 2));
    segments.push_back(mcs::run_segment(-1, 2));
  }
  segments.push_back(mcs::end_segment());
  return archive_b({plan_at(9900, segments)});
}

// the model's window list for a join job, on a copy of the memory
std::vector<mcs::Window> model_windows(Bench& bench, const mcs::Job& job_in, const mcs::JoinDescriptor& b_in) {
  mcs::Memory trial = bench.memory;
  const uint64_t scratch = 0x7e000000;
  mcs::JoinDescriptor b = b_in;
  b.status_addr = scratch;
  b.join_base = scratch + 0x100000;
  mcs::Job job = job_in;
  job.status_addr = scratch + 0x200000;
  job.aggregate_addr = scratch + 0x300000;
  job.join = true;
  job.join_addr = scratch + 0x400000;
  uint8_t bytes[mcs::kDescriptorBytes];
  mcs::write_join_descriptor(bytes, b);
  trial.write(job.join_addr, mcs::kDescriptorBytes, bytes);
  mcs::RegConfig regs;
  regs.result_size = mcs::kMinResultRecords;
  regs.qlog_size = 4096;
  return mcs::run_reference(trial, job, regs, mcs::Faults()).windows;
}

// a beat of the list in the middle of the held block's windows, neither of whose windows belongs to
// a neighbouring block's range
uint32_t private_beat(Bench& bench, const mcs::Archive& a, const std::vector<mcs::Window>& windows) {
  uint64_t low = a.headers[kHeldBlock].base_time;
  uint64_t high = a.headers[kHeldBlock + 1].base_time;
  std::vector<uint32_t> inside;
  for (uint32_t beat = 0; 2 * beat + 1 < windows.size(); ++beat) {
    if (windows[2 * beat].start > low && windows[2 * beat + 1].end < high) inside.push_back(beat);
  }
  bench.checks.check(inside.size() >= 6, "six beats of the list or more inside the held block (test construction)");
  return inside.empty() ? 0 : inside[inside.size() / 2];
}

struct WindowHold {
  uint64_t beat = 0;
  unsigned reads = 0;
  unsigned beats_sent = 0;
  uint64_t lane_beat_sent = 0;
  uint64_t status_written = 0;
};

// runs a join job whose lane read of one list beat is held for the given cycles; the walk's read of
// the beat, the first, is answered at once
JobRun& run_window_hold(Bench& bench, Host& host, mcs::Job job, const mcs::JoinDescriptor& b,
                        uint32_t beat, uint64_t hold, const mcs::Faults& faults, WindowHold& marks) {
  MemoryOptions& options = bench.axi.options;
  marks.beat = b.join_base + 32ull * beat;
  bench.axi.clear_hold_marks();
  uint64_t status_byte = job.status_addr + kHeldBlock;

  auto observe_read = bench.axi.on_read;
  bench.axi.on_read = [&](uint64_t addr, unsigned beats, uint64_t cycle) {
    if (observe_read) observe_read(addr, beats, cycle);
    if (marks.beat < addr || marks.beat >= addr + uint64_t(beats) * kBeatBytes) return;
    if (++marks.reads == 1) {
      options.hold_low = marks.beat;
      options.hold_high = marks.beat + kBeatBytes;
      options.hold_cycles = hold;
    }
  };
  auto observe_beat = bench.axi.on_read_beat;
  bench.axi.on_read_beat = [&](uint64_t addr, uint64_t cycle) {
    if (observe_beat) observe_beat(addr, cycle);
    if (addr == marks.beat && ++marks.beats_sent == 2) marks.lane_beat_sent = cycle;
  };
  auto observe_write = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& written, uint64_t cycle) {
    if (observe_write) observe_write(written, cycle);
    if (written.addr == (status_byte & ~uint64_t(31)) && (written.strobe >> (status_byte & 31) & 1)) {
      marks.status_written = cycle;
    }
  };

  prepare_area(host, job);
  JobRun& run = host.submit_join(job, b, faults);
  watch_join_phase(bench, host, run);
  host.wait_done(run);
  bench.axi.on_read = observe_read;
  bench.axi.on_read_beat = observe_beat;
  bench.axi.on_write = observe_write;
  options.hold_low = options.hold_high = options.hold_cycles = 0;

  std::printf("%s\n", describe(run.completion).c_str());
  std::printf("list beat %u read %u times, lane read taken at %llu, held beat sent at %llu, "
              "block %u status byte at %llu, hold %llu, WATCHDOG %u\n",
              beat, marks.reads, (unsigned long long)bench.axi.first_hold_accept(),
              (unsigned long long)marks.lane_beat_sent, kHeldBlock,
              (unsigned long long)marks.status_written, (unsigned long long)hold, kDecodeLimit);
  Checks& checks = bench.checks;
  checks.equal(marks.reads, 2, "reads of the held list beat, the walk's and the lane's");
  checks.check(bench.axi.first_hold_accept() != 0, "the lane's read of the held beat was taken");
  checks.equal(marks.beats_sent, 2, "beats sent of the held list beat");
  checks.check(marks.lane_beat_sent >= bench.axi.first_hold_accept() + hold,
               "the held beat was sent no earlier than the hold");
  checks.equal(bench.axi.reads_outstanding(), 0, "reads outstanding at completion");
  uint32_t status = bench.read(reg::kStatus);
  checks.equal(status & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
               "STATUS.MEM_TIMEOUT and HALTED clear after a window read held below the read timeout");
  checks.equal(bench.read(reg::kIrqStatus) & reg::kIrqFatal, 0, "IRQ_STATUS.FATAL clear");
  return run;
}

struct WindowSetup {
  mcs::Archive a, b;
  mcs::JoinDescriptor descriptor;
  uint32_t beat = 0;
};

WindowSetup window_setup(Bench& bench, Host& host) {
  WindowSetup setup;
  setup.a = window_wait_archive();
  setup.b = pulse_b();
  setup.a.store(bench.memory);
  setup.b.store(bench.memory);
  setup.descriptor = b_equal(setup.b, 1, 0);
  setup.descriptor.join_base = host.next_job_area(setup.descriptor.join_size);
  std::vector<mcs::Window> windows = model_windows(bench, job_for(setup.a, 0), setup.descriptor);
  setup.beat = private_beat(bench, setup.a, windows);
  std::printf("%zu windows, block %u holds beats of the list around %u\n", windows.size(), kHeldBlock,
              setup.beat);
  return setup;
}

// the held block ends WATCHDOG, at a decode position the test reads back and hands to the model
void check_timed_out(Bench& bench, Host& host, JobRun& run, const WindowSetup& setup, const WindowHold& marks) {
  Checks& checks = bench.checks;
  const QlogRecord* entry = nullptr;
  for (const QlogRecord& record : run.qlog) {
    if (record.block_index == kHeldBlock && !(record.flags & 1)) entry = &record;
  }
  if (!checks.check(entry != nullptr, format("a quarantine entry of A block %u", kHeldBlock))) return;
  uint32_t length = setup.a.headers[kHeldBlock].payload_length;
  std::printf("block %u ended %s at offset %u of %u payload bytes\n", kHeldBlock, mcs::status_name(entry->status),
              entry->offset, length);
  checks.check(entry->offset <= length,
               format("WATCHDOG offset %u past the payload of %u bytes", entry->offset, length));
  checks.check(marks.status_written >= bench.axi.first_hold_accept() + kDecodeLimit,
               "held block's status byte written no earlier than WATCHDOG cycles after the lane's read");
  checks.check(marks.status_written != 0 && marks.status_written < marks.lane_beat_sent,
               "held block's status byte written before the held beat was sent");

  mcs::Faults faults;
  faults.watchdog_blocks[kHeldBlock] = entry->offset;
  mcs::Expected expected = mcs::run_reference(bench.memory, run.job, run.regs, faults);
  checks.equal(expected.status[kHeldBlock], mcs::kStatusWatchdog, "model status of the held block");
  check_run(host, run, expected);
  if (bench.memory.read_u8(run.job.status_addr + kHeldBlock) == mcs::kStatusWatchdog) {
    cover("join_watchdog_window");
  }
}

}  // namespace

TB_TEST(join_watchdog_window) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  WindowSetup setup = window_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c10);
  job.status_addr = host.next_job_area(job.block_count + 64);
  mcs::Faults faults;
  faults.watchdog_blocks[kHeldBlock] = 0;
  WindowHold marks;
  JobRun& run = run_window_hold(bench, host, job, setup.descriptor, setup.beat, kHoldPastLimit, faults, marks);
  check_timed_out(bench, host, run, setup, marks);

  // the next job runs clean
  run_job(bench, host, job_for(setup.a, 0x7c11));
}

TB_TEST(join_watchdog_window_short) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  WindowSetup setup = window_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c20);
  job.status_addr = host.next_job_area(job.block_count + 64);
  WindowHold marks;
  JobRun& run = run_window_hold(bench, host, job, setup.descriptor, setup.beat, kHoldBelowLimit,
                                mcs::Faults(), marks);
  bench.checks.equal(run.expected.status[kHeldBlock], mcs::kStatusOk, "model status of the held block");
  bench.checks.check(marks.status_written > marks.lane_beat_sent,
                     "held block's status byte written after the held beat was sent");
  check_run(host, run);

  run_job(bench, host, job_for(setup.a, 0x7c21));
}

TB_TEST(join_watchdog_window_policy) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  WindowSetup setup = window_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c30);
  job.status_addr = host.next_job_area(job.block_count + 64);
  job.abort_on_error = true;
  mcs::Faults faults;
  faults.watchdog_blocks[kHeldBlock] = 0;
  WindowHold marks;
  JobRun& run = run_window_hold(bench, host, job, setup.descriptor, setup.beat, kHoldPastLimit, faults, marks);
  bench.checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted, "model code");
  check_timed_out(bench, host, run, setup, marks);

  mcs::Job after = job_for(setup.a, 0x7c31);
  after.abort_on_error = true;
  run_job(bench, host, after);
}

// the B phase decodes as any job does, so a held B payload times its block out with a quarantine entry
// of tag B, and the A phase runs on the windows of the other B blocks
TB_TEST(join_watchdog_b_payload) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = window_wait_archive();
  std::vector<BlockPlan> plans;
  uint64_t base = 9900;
  for (unsigned k = 0; k < 5; ++k) {
    std::vector<mcs::Segment> segments = {mcs::step_segment(30)};
    for (unsigned pair = 0; pair < 12; ++pair) {
      segments.push_back(mcs::run_segment(1, 2));
      segments.push_back(mcs::run_segment(-1, 2));
    }
    segments.push_back(mcs::end_segment());
    plans.push_back(plan_at(base, segments));
    base = block_end(plans.back());
  }
  mcs::Archive b = archive_b(plans);
  a.store(bench.memory);
  b.store(bench.memory);

  const uint32_t held = 2;
  uint64_t padded = (b.headers[held].payload_length + 31) & ~uint64_t(31);
  MemoryOptions& options = bench.axi.options;
  options.hold_low = b.window_base + b.headers[held].payload_offset;
  options.hold_high = options.hold_low + padded;
  options.hold_cycles = kHoldPastLimit;
  bench.axi.clear_hold_marks();

  mcs::Faults faults;
  faults.watchdog_blocks_b[held] = 0;
  mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
  descriptor.status_addr = host.next_job_area(descriptor.block_count + 64);
  uint64_t status_byte = descriptor.status_addr + held;
  uint64_t status_written = 0;
  auto observe = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& written, uint64_t cycle) {
    if (observe) observe(written, cycle);
    if (written.addr == (status_byte & ~uint64_t(31)) && (written.strobe >> (status_byte & 31) & 1)) {
      status_written = cycle;
    }
  };
  mcs::Job job = job_for(a, 0x7c40);
  prepare_area(host, job);
  JobRun& run = host.submit_join(job, descriptor, faults);
  watch_join_phase(bench, host, run);
  host.wait_done(run);
  bench.axi.on_write = observe;
  options.hold_low = options.hold_high = options.hold_cycles = 0;
  std::printf("%s\n", describe(run.completion).c_str());
  std::printf("B block %u: read taken at %llu, held beats from %llu, status byte at %llu\n", held,
              (unsigned long long)bench.axi.first_hold_accept(), (unsigned long long)bench.axi.first_held_beat(),
              (unsigned long long)status_written);

  // the held burst's beats arrive after the timeout, so its bytes may be missing from the count
  mcs::Expected expected = run.expected;
  expected.payload_bytes_max = std::max(expected.payload_bytes_max, expected.payload_bytes);
  expected.payload_bytes -= padded;
  Checks& checks = bench.checks;
  checks.equal(expected.b_status[held], mcs::kStatusWatchdog, "model status of the held B block");
  checks.check(expected.windows_written > 20, "windows of the other B blocks (test construction)");
  checks.check(bench.axi.first_hold_accept() != 0, "the held B payload was read");
  checks.check(status_written >= bench.axi.first_hold_accept() + kDecodeLimit &&
                   (bench.axi.held_beats_sent() == 0 || status_written < bench.axi.first_held_beat()),
               "held B block's status byte written between WATCHDOG cycles after its read and its first beat");
  check_run(host, run, expected);
  checks.equal(bench.axi.reads_outstanding(), 0, "reads outstanding at completion");
  checks.equal(bench.read(reg::kStatus) & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
               "STATUS.MEM_TIMEOUT and HALTED clear");

  run_job(bench, host, job_for(a, 0x7c41));
}

namespace {

// seven long blocks take lanes 0 to 6, so the short held block goes to lane 7 and the block after
// it follows on lane 7, which then has the fewest outstanding payload bytes
constexpr uint32_t kLongBlocks = 7;
constexpr uint32_t kEarlyBlock = kLongBlocks;
constexpr uint32_t kLaterBlock = kLongBlocks + 1;
constexpr uint64_t kEarlyHold = kDecodeLimit * 3 / 2;
constexpr uint64_t kInputFifoBytes = 128 * kBeatBytes;
// the held block's status byte is written at most this long after the limit of a wait that began
// once its payload and its window read were both in: the decode of its few elements, the walker's
// step to the missing window, the commit and the status write
constexpr uint64_t kStatusSlack = 400;

// the held block has three runs over about ten windows, so its elements and its end fit in the
// lane's element queue, while the later block is longer than the lane's input fifo and cannot be
// read to its end while its elements stand behind the held block's
mcs::Archive earlier_wait_archive() {
  std::vector<BlockPlan> plans;
  uint64_t base = 10000;
  auto add = [&](std::vector<mcs::Segment> segments) {
    segments.push_back(mcs::end_segment());
    plans.push_back(plan_at(base, segments));
    base = block_end(plans.back());
  };
  for (uint32_t k = 0; k < kLongBlocks; ++k) {
    std::vector<mcs::Segment> segments = {mcs::step_segment(1)};
    for (unsigned run = 0; run < 250; ++run) {
      segments.push_back(mcs::run_segment(run % 2 ? -700000 : 700000 + int32_t(k), 2));
    }
    add(segments);
  }
  add({mcs::step_segment(10), mcs::run_segment(3, 40), mcs::run_segment(-2, 40), mcs::run_segment(1, 40)});
  std::vector<mcs::Segment> later = {mcs::step_segment(1)};
  for (unsigned run = 0; run < 1100; ++run) later.push_back(mcs::run_segment(run % 2 ? -900000 : 900000, 2));
  add(later);
  return archive_a(plans);
}

// one B block of pulses of 60 ns every 120 ns from before A's first base to past its end
mcs::Archive pulses_over(const mcs::Archive& a) {
  const uint64_t first = 9900;
  uint64_t pairs = (mcs::archive_end(a) - first) / 120 + 2;
  std::vector<mcs::Segment> segments = {mcs::step_segment(30)};
  for (uint64_t pair = 0; pair < pairs; ++pair) {
    segments.push_back(mcs::run_segment(1, 2));
    segments.push_back(mcs::run_segment(-1, 2));
  }
  segments.push_back(mcs::end_segment());
  return archive_b({plan_at(first, segments)});
}

struct EarlierSetup {
  mcs::Archive a, b;
  mcs::JoinDescriptor descriptor;
  uint32_t beat = 0;
};

// the first beat of the list whose two windows both lie inside the held block, so no neighbour's
// window read holds it
EarlierSetup earlier_setup(Bench& bench, Host& host) {
  EarlierSetup setup;
  setup.a = earlier_wait_archive();
  setup.b = pulses_over(setup.a);
  setup.a.store(bench.memory);
  setup.b.store(bench.memory);
  setup.descriptor = b_equal(setup.b, 1, 0);
  setup.descriptor.join_base = host.next_job_area(setup.descriptor.join_size);
  std::vector<mcs::Window> windows = model_windows(bench, job_for(setup.a, 0), setup.descriptor);

  uint64_t low = setup.a.headers[kEarlyBlock].base_time;
  uint64_t high = setup.a.headers[kLaterBlock].base_time;
  bool found = false;
  for (uint32_t beat = 0; 2 * beat + 1 < windows.size() && !found; ++beat) {
    if (windows[2 * beat].start > low && windows[2 * beat + 1].end < high) {
      setup.beat = beat;
      found = true;
    }
  }
  Checks& checks = bench.checks;
  checks.check(found, "a beat of the list inside the held block (test construction)");
  const std::vector<mcs::Header>& headers = setup.a.headers;
  uint32_t held_length = headers[kEarlyBlock].payload_length;
  for (uint32_t k = 0; k < kLongBlocks; ++k) {
    checks.check(headers[k].payload_length > held_length,
                 format("long block %u of %u bytes longer than the held block's %u (test construction)", k,
                        headers[k].payload_length, held_length));
  }
  checks.check(headers[kLaterBlock].payload_length > kInputFifoBytes + 1024,
               format("later block of %u bytes past the input fifo (test construction)",
                      headers[kLaterBlock].payload_length));
  std::printf("%zu windows, held block %u of %u payload bytes, list beat %u held, later block %u of %u bytes\n",
              windows.size(), kEarlyBlock, held_length, setup.beat, kLaterBlock,
              headers[kLaterBlock].payload_length);
  return setup;
}

struct EarlierMarks {
  uint64_t beat = 0;
  unsigned reads = 0;
  unsigned beats_sent = 0;
  uint64_t lane_beat_sent = 0;
  uint64_t held_payload_done = 0;
  uint64_t later_last_read = 0;
  uint64_t status_written = 0;
  uint64_t completed = 0;
};

// runs a join job whose lane read of the held block's list beat is held for the given cycles from
// its AR handshake; the walk's read of that beat, the first, is answered at once
JobRun& run_earlier_hold(Bench& bench, Host& host, mcs::Job job, const EarlierSetup& setup, uint64_t hold,
                         const mcs::Faults& faults, EarlierMarks& marks) {
  MemoryOptions& options = bench.axi.options;
  marks.beat = setup.descriptor.join_base + 32ull * setup.beat;
  bench.axi.clear_hold_marks();
  uint64_t status_byte = job.status_addr + kEarlyBlock;
  const mcs::Header& held = setup.a.headers[kEarlyBlock];
  const mcs::Header& later = setup.a.headers[kLaterBlock];
  uint64_t held_low = setup.a.window_base + held.payload_offset;
  uint64_t held_high = held_low + held.payload_length;
  uint64_t later_low = setup.a.window_base + later.payload_offset;
  uint64_t later_high = later_low + later.payload_length;

  auto observe_read = bench.axi.on_read;
  bench.axi.on_read = [&](uint64_t addr, unsigned beats, uint64_t cycle) {
    if (observe_read) observe_read(addr, beats, cycle);
    if (addr < later_high && addr + uint64_t(beats) * kBeatBytes > later_low) marks.later_last_read = cycle;
    if (marks.beat < addr || marks.beat >= addr + uint64_t(beats) * kBeatBytes) return;
    if (++marks.reads == 1) {
      options.hold_low = marks.beat;
      options.hold_high = marks.beat + kBeatBytes;
      options.hold_cycles = hold;
    }
  };
  auto observe_beat = bench.axi.on_read_beat;
  bench.axi.on_read_beat = [&](uint64_t addr, uint64_t cycle) {
    if (observe_beat) observe_beat(addr, cycle);
    if (addr == marks.beat && ++marks.beats_sent == 2) marks.lane_beat_sent = cycle;
    if (addr + kBeatBytes > held_low && addr < held_high) marks.held_payload_done = cycle;
  };
  auto observe_write = bench.axi.on_write;
  bench.axi.on_write = [&](const WriteBeat& written, uint64_t cycle) {
    if (observe_write) observe_write(written, cycle);
    if (written.addr == (status_byte & ~uint64_t(31)) && (written.strobe >> (status_byte & 31) & 1)) {
      marks.status_written = cycle;
    }
  };

  prepare_area(host, job);
  JobRun& run = host.submit_join(job, setup.descriptor, faults);
  watch_join_phase(bench, host, run);
  host.wait_done(run);
  marks.completed = bench.cycle();

  // the held read may still be out when the job completes, and must come back before the read timeout
  bench.wait([&] { return bench.axi.reads_outstanding() == 0; }, 4ull * kDecodeLimit, "held read returned");
  bench.axi.on_read = observe_read;
  bench.axi.on_read_beat = observe_beat;
  bench.axi.on_write = observe_write;
  options.hold_low = options.hold_high = options.hold_cycles = 0;

  uint64_t accept = bench.axi.first_hold_accept();
  std::printf("%s\n", describe(run.completion).c_str());
  std::printf("list beat %u read %u times, lane read taken at %llu, held beat sent at %llu, held block's payload "
              "in at %llu, later block's last payload read at %llu, block %u status byte at %llu, completion "
              "seen at %llu, hold %llu, WATCHDOG %u\n",
              setup.beat, marks.reads, (unsigned long long)accept, (unsigned long long)marks.lane_beat_sent,
              (unsigned long long)marks.held_payload_done, (unsigned long long)marks.later_last_read, kEarlyBlock,
              (unsigned long long)marks.status_written, (unsigned long long)marks.completed,
              (unsigned long long)hold, kDecodeLimit);
  Checks& checks = bench.checks;
  checks.check(marks.reads >= 2, "reads of the held list beat, the walk's and the lane's");
  checks.check(accept != 0, "the lane's read of the held beat was taken");
  checks.check(marks.lane_beat_sent >= accept + hold, "the held beat was sent no earlier than the hold");
  checks.check(marks.completed < accept + 2ull * kDecodeLimit,
               "job completed within twice WATCHDOG of the held read, well before the read timeout");
  uint32_t status = bench.read(reg::kStatus);
  checks.equal(status & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
               "STATUS.MEM_TIMEOUT and HALTED clear after a window read held below the read timeout");
  checks.equal(bench.read(reg::kIrqStatus) & reg::kIrqFatal, 0, "IRQ_STATUS.FATAL clear");
  return run;
}

// the held block ends WATCHDOG at the limit of its own wait, at a decode position the test reads
// back and hands to the model
void check_earlier_timed_out(Bench& bench, Host& host, JobRun& run, const EarlierSetup& setup,
                             const EarlierMarks& marks) {
  Checks& checks = bench.checks;
  uint64_t accept = bench.axi.first_hold_accept();
  // under the abort policy the later block's last reads need not be issued at all
  bool later_stalled = marks.later_last_read >= accept + kDecodeLimit;
  if (!run.job.abort_on_error) {
    checks.check(later_stalled, "later block's payload read to its end only after the held read had waited "
                                "WATCHDOG cycles, so it stood behind the held block on lane 7 (test construction)");
  }

  const QlogRecord* entry = nullptr;
  for (const QlogRecord& record : run.qlog) {
    if (record.block_index == kEarlyBlock && !(record.flags & 1)) entry = &record;
  }
  if (!checks.check(entry != nullptr, format("a quarantine entry of A block %u", kEarlyBlock))) {
    uint8_t seen = bench.memory.read_u8(run.job.status_addr + kEarlyBlock);
    std::printf("block %u ended %s with its status byte at %llu, expected WATCHDOG\n", kEarlyBlock,
                mcs::status_name(seen), (unsigned long long)marks.status_written);
    return;
  }
  uint32_t length = setup.a.headers[kEarlyBlock].payload_length;
  uint64_t wait_in = std::max(accept, marks.held_payload_done);
  std::printf("block %u ended %s at offset %u of %u payload bytes, status byte %lld cycles after the limit "
              "counted from the later of the held read and the block's last payload beat\n",
              kEarlyBlock, mcs::status_name(entry->status), entry->offset, length,
              (long long)(marks.status_written - (wait_in + kDecodeLimit)));
  checks.check(entry->offset <= length,
               format("WATCHDOG offset %u past the payload of %u bytes", entry->offset, length));
  // the lane went on with the later block, so it had decoded this one whole without a fault, and
  // such a block takes offset 0 as a window fault does
  checks.equal(entry->offset, 0u, "WATCHDOG offset of a block decoded whole before its window wait");
  checks.check(marks.status_written >= accept + kDecodeLimit,
               "held block's status byte written no earlier than WATCHDOG cycles after the lane's read");
  checks.check(marks.status_written != 0 && marks.status_written < marks.lane_beat_sent,
               "held block's status byte written before the held beat was sent");
  checks.check(marks.status_written != 0 && marks.status_written <= wait_in + kDecodeLimit + kStatusSlack,
               format("held block's status byte within %llu cycles of the limit, not at the read's return",
                      (unsigned long long)kStatusSlack));

  mcs::Faults faults;
  faults.watchdog_blocks[kEarlyBlock] = entry->offset;
  mcs::Expected expected = mcs::run_reference(bench.memory, run.job, run.regs, faults);
  checks.equal(expected.status[kEarlyBlock], mcs::kStatusWatchdog, "model status of the held block");
  check_run(host, run, expected);
  bool timed_out = bench.memory.read_u8(run.job.status_addr + kEarlyBlock) == mcs::kStatusWatchdog;
  if (timed_out && later_stalled && marks.status_written < marks.lane_beat_sent) {
    cover("join_watchdog_earlier_block");
  }
}

}  // namespace

TB_TEST(join_watchdog_earlier) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  EarlierSetup setup = earlier_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c50);
  job.status_addr = host.next_job_area(job.block_count + 64);
  mcs::Faults faults;
  faults.watchdog_blocks[kEarlyBlock] = 0;
  EarlierMarks marks;
  JobRun& run = run_earlier_hold(bench, host, job, setup, kEarlyHold, faults, marks);
  bench.checks.equal(run.expected.status[kLaterBlock], mcs::kStatusOk, "model status of the later block");
  check_earlier_timed_out(bench, host, run, setup, marks);

  run_job(bench, host, job_for(setup.a, 0x7c51));
}

TB_TEST(join_watchdog_earlier_short) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  EarlierSetup setup = earlier_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c60);
  job.status_addr = host.next_job_area(job.block_count + 64);
  EarlierMarks marks;
  JobRun& run = run_earlier_hold(bench, host, job, setup, kHoldBelowLimit, mcs::Faults(), marks);
  Checks& checks = bench.checks;
  for (uint32_t block = 0; block < job.block_count; ++block) {
    checks.equal(run.expected.status[block], mcs::kStatusOk, format("model status of block %u", block));
  }
  checks.check(marks.later_last_read >= marks.lane_beat_sent,
               "later block's payload read to its end only after the held beat was sent, so it stood behind "
               "the held block on lane 7 (test construction)");
  checks.check(marks.status_written > marks.lane_beat_sent,
               "held block's status byte written after the held beat was sent");
  check_run(host, run);

  run_job(bench, host, job_for(setup.a, 0x7c61));
}

TB_TEST(join_watchdog_earlier_policy) {
  Host host(bench);
  host.layout.watchdog = kDecodeLimit;
  start(bench, host);
  quick_memory(bench);
  EarlierSetup setup = earlier_setup(bench, host);

  mcs::Job job = job_for(setup.a, 0x7c70);
  job.status_addr = host.next_job_area(job.block_count + 64);
  job.abort_on_error = true;
  mcs::Faults faults;
  faults.watchdog_blocks[kEarlyBlock] = 0;
  EarlierMarks marks;
  JobRun& run = run_earlier_hold(bench, host, job, setup, kEarlyHold, faults, marks);
  Checks& checks = bench.checks;
  checks.equal(run.expected.completion_code, mcs::kJobPolicyAborted, "model code");
  for (uint32_t block = 0; block < kEarlyBlock; ++block) {
    checks.equal(run.expected.status[block], mcs::kStatusOk, format("model status of block %u", block));
  }
  checks.equal(run.expected.status[kLaterBlock], mcs::kStatusAborted, "model status of the later block");
  check_earlier_timed_out(bench, host, run, setup, marks);

  mcs::Job after = job_for(setup.a, 0x7c71);
  after.abort_on_error = true;
  run_job(bench, host, after);
}
