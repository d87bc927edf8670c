#include "scenario.h"

#include "cover.h"

#include <algorithm>
#include <cstring>
#include <functional>

namespace tb {

void start(Bench& bench, Host& host, uint32_t irq_enable) {
  bench.reset(8);
  bench.writes.clear();
  bench.writes.clear_status_counts();
  host.configure(irq_enable);
}

mcs::Archive store_archive(Bench& bench, const mcs::ArchiveSpec& spec, uint64_t seed) {
  mcs::Archive archive = mcs::make_archive(spec, seed);
  archive.store(bench.memory);
  return archive;
}

void store_raw(Bench& bench, const mcs::Archive& archive) { archive.store(bench.memory); }

mcs::Job job_for(const mcs::Archive& archive, uint16_t job_id) {
  mcs::Job job;
  job.job_id = job_id;
  archive.describe(job);
  job.term_count = 0;
  job.product_count = 1;
  return job;
}

void add_term(mcs::Job& job, uint8_t kind, uint64_t low, uint64_t high, uint8_t product,
              bool negate) {
  uint8_t index = job.term_count++;
  job.terms[index].kind = kind;
  job.terms[index].low = low;
  job.terms[index].high = high;
  job.products[product].use_mask |= uint8_t(1u << index);
  if (negate) job.products[product].negate_mask |= uint8_t(1u << index);
  if (job.product_count <= product) job.product_count = product + 1;
}

void middle_value_term(mcs::Job& job, const mcs::Archive& archive, uint8_t product) {
  std::vector<uint32_t> keys;
  for (const mcs::Header& header : archive.headers) {
    keys.push_back(mcs::value_key(archive.value_int, header.min_value));
    keys.push_back(mcs::value_key(archive.value_int, header.max_value));
  }
  std::sort(keys.begin(), keys.end());
  uint32_t low_key = keys[keys.size() / 3];
  uint32_t high_key = keys[2 * keys.size() / 3];
  // back from key to bit pattern
  auto pattern = [&](uint32_t key) -> uint32_t {
    if (archive.value_int) return key ^ 0x80000000u;
    return (key & 0x80000000u) ? (key & 0x7fffffffu) : ~key;
  };
  add_term(job, mcs::kTermValue, pattern(low_key), pattern(high_key), product);
}

void random_traffic(Bench& bench, double pressure) {
  MemoryOptions& options = bench.axi.options;
  options.ar_ready = 1.0 - pressure;
  options.r_valid = 1.0 - pressure;
  options.aw_ready = 1.0 - pressure;
  options.w_ready = 1.0 - pressure;
  options.b_valid = 1.0 - pressure;
  options.latency_jitter = 200;
  options.write_latency_max = 40;
  bench.lite.response_ready = 1.0 - pressure / 2;
}

void reseal(mcs::Archive& archive, uint32_t block) {
  mcs::Header& header = archive.headers[block];
  const std::vector<uint8_t>& payload = archive.payloads[block];
  mcs::seal_header(header, payload.data(), header.payload_length);
}

uint64_t archive_payload_bytes(const mcs::Archive& archive) {
  uint64_t total = 0;
  for (const mcs::Header& header : archive.headers) total += (header.payload_length + 31) & ~31u;
  return total;
}

mcs::Archive build_archive(const std::vector<BlockPlan>& plans, bool value_int,
                           uint64_t window_base, uint32_t tag) {
  mcs::Archive archive;
  archive.value_int = value_int;
  archive.tag = tag;
  archive.window_base = window_base;
  archive.directory_addr = window_base;
  for (const BlockPlan& plan : plans) {
    std::vector<uint8_t> payload = mcs::encode_segments(plan.segments);
    mcs::Header header =
        mcs::summarize_block(plan.segments, plan.base_time, value_int, plan.start_quality);
    header.magic = mcs::kBlockMagic;
    header.tag = tag;
    header.base_time = plan.base_time;
    header.value_type = value_int ? 1 : 0;
    header.payload_length = uint32_t(payload.size());
    archive.headers.push_back(header);
    archive.payloads.push_back(payload);
    archive.segments.push_back(plan.segments);
  }
  archive.repack();
  fit_window(archive);
  return archive;
}

void fit_window(mcs::Archive& archive, uint64_t slack) {
  uint64_t end = archive.directory_addr - archive.window_base +
                 uint64_t(archive.headers.size()) * mcs::kHeaderBytes;
  for (const mcs::Header& header : archive.headers) {
    end = std::max<uint64_t>(end, header.payload_offset + ((header.payload_length + 31) & ~31u));
  }
  archive.window_size = end + slack;
}

mcs::BlockInfo block_info(const mcs::Header& header, bool value_int) {
  mcs::BlockInfo info;
  info.base_time = header.base_time;
  info.sample_count = header.sample_count;
  info.min_value = header.min_value;
  info.max_value = header.max_value;
  info.quality_low = header.quality_low;
  info.quality_high = header.quality_high;
  info.value_int = value_int;
  return info;
}

uint64_t block_end(const BlockPlan& plan) {
  uint64_t time = plan.base_time;
  uint64_t step = 1;
  for (const mcs::Segment& segment : plan.segments) {
    switch (segment.kind) {
      case mcs::Segment::Run: time += uint64_t(segment.count) * step; break;
      case mcs::Segment::Literal: time += uint64_t(segment.deltas.size()) * step; break;
      case mcs::Segment::Step: step = segment.step; break;
      default: break;
    }
  }
  return time;
}

JobRun& run_job(Bench& bench, Host& host, const mcs::Job& job, const mcs::Faults& faults) {
  JobRun& run = host.submit(job, faults);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  host.check(run);
  (void)bench;
  return run;
}

mcs::JoinDescriptor join_descriptor_for(const mcs::Archive& archive, uint64_t join_windows) {
  mcs::JoinDescriptor b;
  b.value_int = archive.value_int;
  b.tag = archive.tag;
  b.window_base = archive.window_base;
  b.window_size = archive.window_size;
  b.directory_addr = archive.directory_addr;
  b.block_count = uint32_t(archive.headers.size());
  b.term_count = 0;
  b.product_count = 1;
  b.join_size = join_windows * mcs::kWindowBytes;
  b.asof_limit = ~uint64_t(0);
  return b;
}

void add_b_term(mcs::JoinDescriptor& b, uint8_t kind, uint64_t low, uint64_t high, uint8_t product, bool negate) {
  uint8_t index = b.term_count++;
  b.terms[index].kind = kind;
  b.terms[index].low = low;
  b.terms[index].high = high;
  b.products[product].use_mask |= uint8_t(1u << index);
  if (negate) b.products[product].negate_mask |= uint8_t(1u << index);
  if (b.product_count <= product) b.product_count = product + 1;
}

JobRun& run_join_job(Bench& bench, Host& host, const mcs::Job& job_in, const mcs::JoinDescriptor& b,
                     const mcs::Faults& faults) {
  mcs::Job job = job_in;
  if (job.aggregate_addr == 0) prepare_area(host, job);
  JobRun& run = host.submit_join(job, b, faults);
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  (void)bench;
  return run;
}

void PayloadMeter::attach(Bench& bench, const mcs::Archive& archive) {
  uint64_t directory_low = archive.directory_addr;
  uint64_t directory_high = directory_low + uint64_t(archive.headers.size()) * mcs::kHeaderBytes;
  uint64_t window_low = archive.window_base;
  uint64_t window_high = archive.window_base + archive.window_size;
  directory_seen.assign((directory_high - directory_low) / kBeatBytes, false);
  auto previous = bench.axi.on_read;
  bench.axi.on_read = [=](uint64_t addr, unsigned beats, uint64_t cycle) {
    if (previous) previous(addr, beats, cycle);
    if (addr >= directory_low && addr < directory_high) {
      header_bytes += uint64_t(beats) * kBeatBytes;
      for (uint64_t beat = (addr - directory_low) / kBeatBytes, end = beat + beats;
           beat < end && beat < directory_seen.size(); ++beat) {
        if (directory_seen[beat]) continue;
        directory_seen[beat] = true;
        directory_bytes += kBeatBytes;
      }
    } else if (addr >= window_low && addr < window_high) {
      bytes += uint64_t(beats) * kBeatBytes;
    }
  };
}

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

}  // namespace tb

namespace tb {

namespace {

// a block that reached the candidate pass in the full run, so an abort turns it into ABORTED
bool join_candidate(const mcs::Expected& full, uint32_t block, bool tag_b) {
  uint8_t status = tag_b ? full.b_status[block] : full.status[block];
  if (status == mcs::kStatusOk || status == mcs::kStatusAborted || status >= mcs::kStatusHeaderReadError) return true;
  if (tag_b) return false;
  return std::find(full.window_pruned.begin(), full.window_pruned.end(), block) != full.window_pruned.end();
}

constexpr uint32_t kAbortRequest = 1u << 31;
constexpr unsigned kSubmissionEntries = 64;

struct PhaseMarks {
  const JobRun* run = nullptr;
  uint16_t job_id = 0;
  unsigned sq_index = 0;
  uint64_t sq_low = 0;
  uint64_t sq_bytes = 0;
  uint64_t a_reads = 0;
  uint64_t first_a_read = 0;
  bool abort_written = false;
  uint64_t abort_cycle = 0;
  bool b_write_pending = false;
};

std::vector<PhaseMarks>& phase_marks() {
  static std::vector<PhaseMarks> marks;
  return marks;
}

bool inside(uint64_t addr, uint64_t base, uint64_t bytes) { return addr >= base && addr - base < bytes; }

// A's directory, A's window and the window list are read in the A phase alone, unless they share
// bytes with the descriptors or with what the B phase reads
bool a_phase_read(const PhaseMarks& marks, uint64_t addr) {
  const mcs::Job& job = marks.run->job;
  const mcs::JoinDescriptor& b = marks.run->b;
  if (inside(addr, marks.sq_low, marks.sq_bytes)) return false;
  if (inside(addr, job.join_addr, mcs::kDescriptorBytes)) return false;
  if (inside(addr, b.directory_addr, uint64_t(b.block_count) * mcs::kHeaderBytes)) return false;
  if (inside(addr, b.window_base, b.window_size)) return false;
  uint64_t list_bytes = (b.join_size + kBeatBytes - 1) & ~uint64_t(kBeatBytes - 1);
  return inside(addr, job.directory_addr, uint64_t(job.block_count) * mcs::kHeaderBytes) ||
         inside(addr, job.window_base, job.window_size) || inside(addr, b.join_base, list_bytes);
}

struct PhaseTap {
  Bench* bench;
  std::function<void(uint64_t, unsigned)> previous;

  void operator()(uint64_t addr, unsigned beats) const {
    if (previous) previous(addr, beats);
    for (PhaseMarks& marks : phase_marks()) {
      if (marks.run->done || !a_phase_read(marks, addr)) continue;
      if (!marks.a_reads++) marks.first_a_read = bench->cycle();
      return;
    }
  }
};

PhaseMarks* find_marks(const JobRun& run) {
  for (PhaseMarks& marks : phase_marks()) {
    if (marks.run == &run && marks.job_id == run.job.job_id && marks.sq_index == run.sq_index) return &marks;
  }
  return nullptr;
}

// drops the addresses whose writes have all been answered, true while any remains
bool keep_pending(Bench& bench, std::vector<uint64_t>& addresses) {
  std::vector<uint64_t> still;
  for (uint64_t addr : addresses) {
    if (bench.axi.write_pending(addr, 1)) still.push_back(addr);
  }
  addresses.swap(still);
  return !addresses.empty();
}

}  // namespace

void watch_join_phase(Bench& bench, Host& host, const JobRun& run) {
  // a new host replaces the meter and with it the tap, and the runs watched before go with it
  if (!bench.axi.on_read_meter.target<PhaseTap>()) {
    phase_marks().clear();
    bench.axi.on_read_meter = PhaseTap{&bench, bench.axi.on_read_meter};
  }
  PhaseMarks marks;
  marks.run = &run;
  marks.job_id = run.job.job_id;
  marks.sq_index = run.sq_index;
  marks.sq_low = host.layout.sq_base;
  marks.sq_bytes = uint64_t(kSubmissionEntries) * mcs::kDescriptorBytes;
  phase_marks().push_back(marks);
}

void abort_join(Bench& bench, const JobRun& run) {
  PhaseMarks* marks = find_marks(run);
  bench.checks.check(marks != nullptr, format("job %u aborted without a phase watch", run.job.job_id));

  // each B status byte is written once, so a byte that awaits its response before and after the
  // abort had that write issued before the abort and answered after it
  std::vector<uint64_t> waiting;
  for (uint32_t block = 0; block < run.b.block_count; ++block) waiting.push_back(run.b.status_addr + block);
  keep_pending(bench, waiting);
  uint64_t cycle = bench.cycle();
  bench.write(reg::kAbort, kAbortRequest | run.sq_index);
  bool pending = keep_pending(bench, waiting);
  if (!marks) return;
  marks->abort_written = true;
  marks->abort_cycle = cycle;
  marks->b_write_pending = pending;
}

namespace {

// every B block has its status and every A block is ABORTED: the A phase had started when a read
// that only it issues was seen, and had not when a B status write awaited its response across the
// abort; with neither, the bus leaves the two apart and neither point is counted
void place_abort_by_bus(Bench& bench, const JobRun& run) {
  const PhaseMarks* marks = find_marks(run);
  unsigned job_id = run.job.job_id;
  if (!bench.checks.check(marks != nullptr, format("job %u has a phase watch", job_id))) return;
  if (marks->a_reads) {
    std::printf("job %u: abort in the A phase, %llu reads of it from cycle %llu\n", job_id,
                (unsigned long long)marks->a_reads, (unsigned long long)marks->first_a_read);
    cover("join_abort_a_phase");
  } else if (marks->abort_written && marks->b_write_pending) {
    std::printf("job %u: abort between the phases at cycle %llu, a B status write awaiting its response\n",
                job_id, (unsigned long long)marks->abort_cycle);
    cover("join_abort_between_phases");
  } else {
    std::printf("job %u: no A phase read and no B write outstanding across the abort, so the bus cannot tell "
                "an abort between the phases from one early in the A phase\n", job_id);
  }
}

}  // namespace

void check_join_cut_short(Bench& bench, Host& host, JobRun& run, uint8_t code) {
  const mcs::Expected& full = run.expected;
  Checks& checks = bench.checks;
  std::string name = format("job %u", run.job.job_id);
  if (full.b_status.empty()) {
    check_cut_short(bench, host, run, code);
    return;
  }

  // where the abort landed, from the status bytes of both tags and, where they leave it open, the bus
  uint32_t b_from = run.b.block_count;
  bool b_directory = false;
  for (uint32_t block = 0; block < run.b.block_count; ++block) {
    uint8_t got = bench.memory.read_u8(run.b.status_addr + block);
    if (got != mcs::kStatusAborted || full.b_status[block] == mcs::kStatusAborted) continue;
    if (join_candidate(full, block, true)) {
      b_from = std::min(b_from, block);
    } else {
      b_directory = true;
    }
  }
  bool a_all_aborted = true;
  bool a_directory = false;
  uint32_t a_from = run.job.block_count;
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    uint8_t got = bench.memory.read_u8(run.job.status_addr + block);
    if (got != mcs::kStatusAborted) a_all_aborted = false;
    if (got != mcs::kStatusAborted || full.status[block] == mcs::kStatusAborted) continue;
    if (join_candidate(full, block, false)) {
      a_from = std::min(a_from, block);
    } else {
      a_directory = true;
    }
  }

  if (b_directory || (a_directory && !a_all_aborted)) {
    // the abort landed in a directory pass: check by rule
    std::printf("%s aborted in the %s directory pass\n", name.c_str(), b_directory ? "B" : "A");
    cover("abort_directory_pass");
    checks.equal(run.completion.code, code, name + " completion code");
    uint32_t flagged = 0;
    for (uint32_t block = 0; block < run.b.block_count; ++block) {
      uint64_t addr = run.b.status_addr + block;
      uint8_t got = bench.memory.read_u8(addr);
      checks.equal(bench.writes.status_writes(addr), 1, format("%s B block %u status writes", name.c_str(), block));
      checks.check(got == full.b_status[block] || got == mcs::kStatusAborted,
                   format("%s B block %u status %s, expected %s or ABORTED", name.c_str(), block,
                          mcs::status_name(got), mcs::status_name(full.b_status[block])));
      flagged += mcs::status_flags(got);
    }
    checks.equal(run.completion.b_blocks_flagged, flagged, name + " B blocks flagged against the status bytes");
    for (uint32_t block = 0; block < run.job.block_count; ++block) {
      uint64_t addr = run.job.status_addr + block;
      uint8_t got = bench.memory.read_u8(addr);
      checks.equal(bench.writes.status_writes(addr), 1, format("%s block %u status writes", name.c_str(), block));
      if (b_directory) {
        checks.equal(got, mcs::kStatusAborted, format("%s block %u ABORTED after a B phase abort", name.c_str(), block));
      } else {
        checks.check(got == full.status[block] || got == mcs::kStatusAborted,
                     format("%s block %u status %s, expected %s or ABORTED", name.c_str(), block,
                            mcs::status_name(got), mcs::status_name(full.status[block])));
      }
    }
    if (b_directory) checks.equal(run.completion.windows_written, 0, name + " windows after a B directory abort");
    checks.equal(run.completion.records_written, run.records.size(), name + " records written");
    return;
  }

  mcs::Expected expected;
  if (b_from < run.b.block_count) {
    std::printf("%s cut short in the B phase from B block %u of %u\n", name.c_str(), b_from, run.b.block_count);
    cover("join_abort_b_phase");
    expected = mcs::run_reference_aborted_b(bench.memory, run.job, run.regs, run.faults, b_from);
  } else if (a_all_aborted) {
    std::printf("%s cut short once every B block had its status, every A block ABORTED\n", name.c_str());
    place_abort_by_bus(bench, run);
    expected = mcs::run_reference_aborted_b(bench.memory, run.job, run.regs, run.faults, b_from);
  } else {
    std::printf("%s cut short in the A phase from block %u of %u\n", name.c_str(), a_from, run.job.block_count);
    cover("join_abort_a_phase");
    expected = mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, a_from);
  }
  // a model that finds its own stop for the job (a policy abort, a list read error) keeps its code
  if (expected.completion_code == mcs::kJobAborted) expected.completion_code = code;
  check_run(host, run, expected, true);
  checks.equal(run.completion.records_written, run.records.size(), name + " records written against records visible");
}

uint32_t first_aborted(Bench& bench, const JobRun& run) {
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    if (bench.memory.read_u8(run.job.status_addr + block) == mcs::kStatusAborted) return block;
  }
  return run.job.block_count;
}

void check_cut_short(Bench& bench, Host& host, JobRun& run, uint8_t code) {
  uint32_t from = first_aborted(bench, run);
  std::printf("job %u cut short from block %u of %u\n", run.job.job_id, from,
              run.job.block_count);
  cover("abort_query_phase");
  mcs::Expected expected =
      mcs::run_reference_aborted(bench.memory, run.job, run.regs, run.faults, from);
  expected.completion_code = code;
  host.check(run, expected, true);
  bench.checks.equal(run.completion.records_written, run.records.size(),
                     format("job %u records written against records visible", run.job.job_id));
}

void check_abort_anywhere(Bench& bench, Host& host, JobRun& run, uint8_t code) {
  const mcs::Expected& full = run.expected;
  Checks& checks = bench.checks;
  bool directory_aborts = false;
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    uint8_t want = full.status[block];
    uint8_t got = bench.memory.read_u8(run.job.status_addr + block);
    bool candidate = want == mcs::kStatusOk || want >= mcs::kStatusHeaderReadError;
    if (!candidate && got == mcs::kStatusAborted) directory_aborts = true;
  }
  if (!directory_aborts) {
    check_cut_short(bench, host, run, code);
    return;
  }

  std::printf("job %u aborted in the directory pass\n", run.job.job_id);
  cover("abort_directory_pass");
  checks.equal(run.completion.code, code, format("job %u completion code", run.job.job_id));
  uint32_t counts[4] = {0, 0, 0, 0};
  bool aborted_candidate = false;
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    uint8_t want = full.status[block];
    uint64_t addr = run.job.status_addr + block;
    uint8_t got = bench.memory.read_u8(addr);
    bool candidate = want == mcs::kStatusOk || want >= mcs::kStatusHeaderReadError;
    checks.equal(bench.writes.status_writes(addr), 1, format("block %u status writes", block));
    checks.check(got == want || got == mcs::kStatusAborted,
                 format("block %u status %s, expected %s or ABORTED", block,
                        mcs::status_name(got), mcs::status_name(want)));
    if (candidate && aborted_candidate) {
      checks.equal(got, mcs::kStatusAborted,
                   format("candidate %u committed after an ABORTED candidate", block));
    }
    if (candidate && got == mcs::kStatusAborted) aborted_candidate = true;
    if (got == mcs::kStatusOk) ++counts[0];
    if (got == mcs::kStatusPruned) ++counts[1];
    if (mcs::status_flags(got)) ++counts[2];
    if (got == mcs::kStatusAborted) ++counts[3];
  }
  checks.equal(run.completion.blocks_ok, counts[0], "blocks OK against the status bytes");
  checks.equal(run.completion.blocks_pruned, counts[1], "blocks PRUNED against the status bytes");
  checks.equal(run.completion.blocks_flagged, counts[2], "blocks flagged against the status bytes");
  checks.equal(run.completion.blocks_aborted, counts[3], "blocks ABORTED against the status bytes");
  checks.equal(run.completion.records_written, run.records.size(), "records written");
}

}  // namespace tb
