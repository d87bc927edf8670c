#include <algorithm>
#include <vector>

#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

constexpr uint32_t kWatchdogReset = 0x00100000;
// cycles from the deadline, or from the register write that moves it into the past, to irq_o
constexpr uint64_t kReaction = 16;

// reads on the bus with the cycle of their AR handshake
class ReadAges {
 public:
  explicit ReadAges(Bench& bench) : bench_(bench) {
    bench.axi.on_read = [this](uint64_t addr, unsigned beats, uint64_t cycle) {
      reads_.push_back({addr, beats, 0, cycle});
    };
    bench.axi.on_read_beat = [this](uint64_t addr, uint64_t) {
      for (size_t i = 0; i < reads_.size(); ++i) {
        Read& read = reads_[i];
        if (read.addr + uint64_t(read.sent) * kBeatBytes != addr) continue;
        if (++read.sent == read.beats) reads_.erase(reads_.begin() + i);
        return;
      }
    };
  }
  ~ReadAges() {
    bench_.axi.on_read = nullptr;
    bench_.axi.on_read_beat = nullptr;
  }

  uint64_t oldest() const {
    uint64_t age = 0;
    for (const Read& read : reads_) age = std::max(age, bench_.cycle() - read.taken);
    return age;
  }

 private:
  struct Read {
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    uint64_t taken;
  };
  Bench& bench_;
  std::vector<Read> reads_;
};

// first cycle in which irq_o is high, with only FATAL enabled
class FatalWatch {
 public:
  explicit FatalWatch(Bench& bench) : bench_(bench) {
    bench.on_cycle = [this](uint64_t cycle) {
      if (!seen_ && !bench_.in_reset() && bench_.irq()) seen_ = cycle;
    };
  }
  ~FatalWatch() { bench_.on_cycle = nullptr; }
  uint64_t seen() const { return seen_; }

 private:
  Bench& bench_;
  uint64_t seen_ = 0;
};

mcs::Archive containment_archive(Bench& bench, uint64_t base, uint32_t blocks, uint32_t payload) {
  mcs::ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = payload;
  spec.window_base = spec.directory_addr = base;
  return store_archive(bench, spec, bench.random.next());
}

void hold_block(Bench& bench, const mcs::Archive& archive, uint32_t block, uint64_t cycles) {
  MemoryOptions& options = bench.axi.options;
  options.hold_low = archive.window_base + archive.headers[block].payload_offset;
  options.hold_high = options.hold_low + ((archive.headers[block].payload_length + 31) & ~uint64_t(31));
  options.hold_cycles = cycles;
  bench.axi.clear_hold_marks();
}

void release_block(Bench& bench) {
  MemoryOptions& options = bench.axi.options;
  options.hold_low = options.hold_high = options.hold_cycles = 0;
}

// rewrites WATCHDOG while a plain job has its reads in flight; the job must run as if nothing changed
void reenable_round(Bench& bench, const mcs::Archive& archive, uint16_t job_id, bool zero_first) {
  Checks& checks = bench.checks;
  Host host(bench);
  host.layout.watchdog = zero_first ? 0 : kWatchdogReset;
  start(bench, host, reg::kIrqFatal);
  ReadAges ages(bench);
  FatalWatch fatal(bench);

  mcs::Job job = job_for(archive, job_id);
  middle_value_term(job, archive);
  JobRun& run = host.submit(job);
  bench.wait([&] { return bench.axi.reads_outstanding() >= 7; }, 100000, "seven reads in flight");
  unsigned in_flight = bench.axi.reads_outstanding();
  if (!zero_first) {
    bench.write(reg::kWatchdog, kWatchdogReset);
    bench.write(reg::kWatchdog, 0);
    bench.tick(3);
  }
  auto write = bench.post(reg::kWatchdog, kWatchdogReset);
  bench.wait([&] { return write->accept_cycle != 0; }, 2000, "the WATCHDOG write");
  uint64_t rewritten = write->accept_cycle;
  uint64_t oldest = ages.oldest();
  std::printf("%s: WATCHDOG back to 0x%08x at cycle %llu with %u reads in flight, the oldest %llu cycles old\n",
              zero_first ? "zero before the job" : "zero during the job", kWatchdogReset,
              (unsigned long long)rewritten, bench.axi.reads_outstanding(), (unsigned long long)oldest);
  checks.check(in_flight >= 7 && bench.axi.reads_outstanding() > 0,
               "reads in flight across the WATCHDOG writes (test construction)");

  uint64_t limit = rewritten + 2000000;
  while (!run.done && !fatal.seen() && bench.cycle() < limit) {
    bench.tick(host.poll_interval);
    host.service();
  }
  if (fatal.seen()) {
    uint32_t status = bench.read(reg::kStatus);
    checks.fail(format("STATUS 0x%02x and a fatal interrupt %lld cycles after WATCHDOG was written back to "
                       "0x%08x, the oldest read then %llu cycles old against a limit of 4 * WATCHDOG",
                       status, (long long)fatal.seen() - (long long)rewritten, kWatchdogReset,
                       (unsigned long long)oldest));
    return;
  }
  if (!checks.check(run.done, format("job %u complete", job_id))) return;
  host.check(run);
  checks.equal(bench.read(reg::kStatus) & (reg::kStatusMemTimeout | reg::kStatusHalted), 0,
               "STATUS.MEM_TIMEOUT and HALTED clear");
  checks.equal(bench.read(reg::kIrqStatus) & reg::kIrqFatal, 0, "IRQ_STATUS.FATAL clear");
  checks.equal(bench.read(reg::kWatchdog), kWatchdogReset, "WATCHDOG as written");

  mcs::Job after = job_for(archive, job_id + 1);
  middle_value_term(after, archive);
  run_job(bench, host, after);
  checks.equal(fatal.seen(), 0, "no fatal interrupt");
}

// a held payload read against the read timeout: WATCHDOG starts at initial, goes to 0 once the read is
// taken when zero_phase, and takes final when the read is age cycles old
struct HeldRound {
  uint32_t initial;
  bool zero_phase;
  uint32_t final;
  uint64_t age;
};

void held_round(Bench& bench, const mcs::Archive& archive, uint16_t job_id, const HeldRound& round) {
  Checks& checks = bench.checks;
  const uint64_t hold = 4 * uint64_t(round.final) + 6000;
  Host host(bench);
  host.layout.watchdog = round.initial;
  start(bench, host, reg::kIrqFatal);
  FatalWatch fatal(bench);
  bench.writes.completion_after_reads = false;

  mcs::Job job = job_for(archive, job_id);
  hold_block(bench, archive, 3, hold);
  host.submit(job);
  bench.wait([&] { return bench.axi.first_hold_accept() != 0; }, 100000, "the held payload read");
  uint64_t taken = bench.axi.first_hold_accept();
  if (round.zero_phase) bench.write(reg::kWatchdog, 0);
  bench.wait([&] { return bench.cycle() >= taken + round.age; }, round.age + 10, "the held read's age");
  auto write = bench.post(reg::kWatchdog, round.final);
  bench.wait([&] { return write->accept_cycle != 0; }, 2000, "the WATCHDOG write");
  uint64_t written = write->accept_cycle;
  uint64_t deadline = std::max(taken + 4 * uint64_t(round.final), written);
  bench.wait([&] { return fatal.seen() != 0; }, hold, "fatal interrupt while the payload is held");

  std::string name = format("WATCHDOG 0x%x%s then %u at read age %llu", round.initial,
                            round.zero_phase ? ", 0" : "", round.final, (unsigned long long)(written - taken));
  std::printf("%s: fatal interrupt %llu cycles after the held read was taken, %lld after the deadline\n",
              name.c_str(), (unsigned long long)(fatal.seen() - taken),
              (long long)fatal.seen() - (long long)deadline);
  checks.check(fatal.seen() >= deadline, name + ": read timeout before 4 * WATCHDOG cycles");
  checks.check(fatal.seen() <= deadline + kReaction,
               format("%s: read timeout %llu cycles after the deadline", name.c_str(),
                      (unsigned long long)(fatal.seen() - deadline)));
  checks.equal(bench.axi.held_beats_sent(), 0, name + ": no held beat sent before the timeout");
  bench.tick(4);
  uint32_t status = bench.read(reg::kStatus);
  checks.check(status & reg::kStatusMemTimeout, name + ": STATUS.MEM_TIMEOUT set");
  checks.check(status & reg::kStatusHalted, name + ": STATUS.HALTED set");
  checks.check(bench.read(reg::kIrqStatus) & reg::kIrqFatal, name + ": IRQ_STATUS.FATAL set");

  release_block(bench);
  bench.writes.completion_after_reads = true;
}

mcs::Job pattern_job(const mcs::Archive& archive, uint16_t job_id) {
  mcs::Job job = job_for(archive, job_id);
  add_term(job, mcs::kTermValue, 0, 0x7f7fffff, 0);
  add_term(job, mcs::kTermValue, 0x80000000, 0xff7fffff, 1);
  return job;
}

mcs::PatternExtension pattern_extension() {
  mcs::PatternExtension extension;
  extension.min_hold = 300;
  extension.max_wait = 20;
  extension.recovery_mask = 0x02;
  return extension;
}

void fail_beat(Bench& bench, mcs::Faults& faults, uint64_t addr, unsigned kind) {
  faults.bad_beats = {addr};
  bench.axi.options.read_errors = {addr};
  bench.axi.options.read_error_kinds = {{addr, kind}};
}

void clear_faults(Bench& bench) {
  bench.axi.options.read_errors.clear();
  bench.axi.options.read_error_kinds.clear();
}

const char* kind_name(unsigned kind) { return kind == kResponseSlvErr ? "SLVERR" : "DECERR"; }

}  // namespace

TB_TEST(watchdog_reenable) {
  bench.axi.options.read_latency = 300;
  bench.axi.options.latency_jitter = 0;
  mcs::Archive archive = containment_archive(bench, 0x100000, 24, 1024);
  reenable_round(bench, archive, 0xf00, false);
  reenable_round(bench, archive, 0xf10, true);
}

TB_TEST(watchdog_reenable_timeout) {
  mcs::Archive archive = containment_archive(bench, 0x100000, 8, 1024);
  const HeldRound rounds[] = {
      {0, false, 1000, 100},
      {kWatchdogReset, true, 1000, 100},
      {kWatchdogReset, false, 20, 240},
      {0, false, 20, 240},
      {kWatchdogReset, true, 20, 240},
  };
  uint16_t job_id = 0xf20;
  for (const HeldRound& round : rounds) held_round(bench, archive, job_id++, round);

  // reset clears the halt
  Host host(bench);
  host.layout.watchdog = kWatchdogReset;
  start(bench, host);
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS clear after reset");
  run_job(bench, host, job_for(archive, job_id));
}

TB_TEST(descriptor_read_error_fields) {
  Checks& checks = bench.checks;
  Host host(bench);
  start(bench, host);
  mcs::Archive archive = containment_archive(bench, 0x100000, 4, 256);
  mcs::Archive other = containment_archive(bench, 0x200000, 4, 256);
  uint16_t job_id = 0xf40;

  // job descriptor: every beat with either error, the join or pattern flag set in some
  for (unsigned beat = 0; beat < 8; ++beat) {
    for (unsigned kind : {kResponseSlvErr, kResponseDecErr}) {
      unsigned variant = (2 * beat + (kind == kResponseDecErr)) % 3;
      mcs::Job job = variant == 2 ? pattern_job(archive, job_id++) : job_for(archive, job_id++);
      middle_value_term(job, archive);
      uint64_t slot = host.layout.sq_base + uint64_t(host.sq_tail % 64) * mcs::kDescriptorBytes;
      mcs::Faults faults;
      fail_beat(bench, faults, slot + beat * kBeatBytes, kind);
      JobRun* submitted;
      if (variant == 1) {
        submitted = &host.submit_join(job, join_descriptor_for(other), mcs::Faults());
      } else if (variant == 2) {
        submitted = &host.submit_pattern(job, pattern_extension(), mcs::Faults());
      } else {
        submitted = &host.submit(job);
      }
      JobRun& run = *submitted;
      host.wait_done(run);
      clear_faults(bench);

      const Completion& c = run.completion;
      std::string name = format("descriptor beat %u %s%s", beat, kind_name(kind),
                                variant == 1 ? " join" : variant == 2 ? " pattern" : "");
      std::printf("%s: %s\n", name.c_str(), describe(c).c_str());
      checks.check(run.descriptor_read_error, name + ": failed read seen by the host (test construction)");
      checks.equal(c.code, mcs::kJobReadError, name + ": completion code");
      checks.equal(c.job_id, 0, name + ": job ID");
      checks.equal(c.block_count, 0, name + ": block count");
      checks.equal((c.flags >> 1) & 1, 0, name + ": join bit");
      host.check(run);
    }

    mcs::Job after = job_for(archive, job_id++);
    middle_value_term(after, archive);
    run_job(bench, host, after);
  }

  // B descriptor: the job descriptor read whole, so its ID, block count and join flag are reported
  for (unsigned beat = 0; beat < 8; ++beat) {
    for (unsigned kind : {kResponseSlvErr, kResponseDecErr}) {
      mcs::Job job = job_for(archive, job_id++);
      middle_value_term(job, archive);
      job.join = true;
      job.join_addr = host.next_job_area(mcs::kDescriptorBytes);
      mcs::Faults faults;
      fail_beat(bench, faults, job.join_addr + beat * kBeatBytes, kind);
      JobRun& run = host.submit_join(job, join_descriptor_for(other), faults, true, true);
      host.wait_done(run);
      clear_faults(bench);

      const Completion& c = run.completion;
      std::string name = format("B descriptor beat %u %s", beat, kind_name(kind));
      std::printf("%s: %s\n", name.c_str(), describe(c).c_str());
      checks.equal(run.expected.completion_code, mcs::kJobReadError, name + ": model code");
      checks.equal(c.job_id, job.job_id, name + ": job ID");
      checks.equal(c.block_count, job.block_count, name + ": block count");
      checks.equal((c.flags >> 1) & 1, 1, name + ": join bit");
      check_run(host, run);
    }
  }

  // pattern extension, one beat
  for (unsigned kind : {kResponseSlvErr, kResponseDecErr}) {
    mcs::Job job = pattern_job(archive, job_id++);
    mcs::set_pattern(job, host.next_job_area(mcs::kPatternExtensionBytes));
    mcs::Faults faults;
    fail_beat(bench, faults, job.join_addr, kind);
    JobRun& run = host.submit_pattern(job, pattern_extension(), faults, true, true);
    host.wait_done(run);
    clear_faults(bench);

    const Completion& c = run.completion;
    std::string name = format("extension %s", kind_name(kind));
    std::printf("%s: %s\n", name.c_str(), describe(c).c_str());
    checks.equal(run.expected.completion_code, mcs::kJobReadError, name + ": model code");
    checks.equal(c.job_id, job.job_id, name + ": job ID");
    checks.equal(c.block_count, job.block_count, name + ": block count");
    checks.equal((c.flags >> 1) & 1, 0, name + ": join bit");
    check_run(host, run);
  }

  mcs::Job last = job_for(archive, job_id++);
  middle_value_term(last, archive);
  run_job(bench, host, last);
}
