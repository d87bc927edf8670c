#include <algorithm>
#include <functional>
#include <memory>

#include "cover.h"
#include "host.h"
#include "join_blocks.h"
#include "lane_meter.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

using mcs::Segment;

// alternating matching and failing stretches of count samples each, value 1 then 0
std::vector<Segment> pulses(uint64_t step, unsigned pairs, uint32_t high, uint32_t low) {
  std::vector<Segment> segments = {mcs::step_segment(step)};
  for (unsigned i = 0; i < pairs; ++i) {
    segments.push_back(mcs::run_segment(1, high));
    segments.push_back(mcs::run_segment(-1, low));
  }
  segments.push_back(mcs::end_segment());
  return segments;
}

mcs::Faults store_pair(Bench& bench, const mcs::Archive& a, const mcs::Archive& b) {
  a.store(bench.memory);
  b.store(bench.memory);
  return mcs::Faults();
}

JobRun& submit_join_job(Host& host, mcs::Job job, const mcs::JoinDescriptor& b,
                        const mcs::Faults& faults = mcs::Faults(), bool ring = true) {
  if (job.aggregate_addr == 0) prepare_area(host, job);
  JobRun& run = host.submit_join(job, b, faults, ring);
  watch_join_phase(host.bench, host, run);
  return run;
}

// the windows the engine wrote, against the B blocks it ended OK: every window lies where a matching
// sample of such a block holds, a last sample for at most its step plus the limit, and every result
// record starts inside a window
void check_windows_held(Bench& bench, Host& host, const JobRun& run) {
  if (!run.join || run.completion.windows_written == 0) return;
  const mcs::JoinDescriptor& b = run.b;
  mcs::Job b_job = mcs::join_b_job(run.job, b);
  std::vector<mcs::Window> held;
  for (uint32_t k = 0; k < b.block_count; ++k) {
    if (bench.memory.read_u8(b.status_addr + k) != mcs::kStatusOk) continue;
    uint8_t entry[mcs::kHeaderBytes];
    bench.memory.read(b.directory_addr + uint64_t(mcs::kHeaderBytes) * k, mcs::kHeaderBytes, entry);
    mcs::Header header = mcs::read_header(entry);
    std::vector<uint8_t> payload(header.payload_length);
    bench.memory.read(b.window_base + header.payload_offset, payload.size(), payload.data());
    mcs::BlockInfo info = block_info(header, b.value_int);
    std::vector<mcs::DecodedSample> samples =
        mcs::decode_block(payload.data(), header.payload_length, info, mcs::kNoBadOffset, true).samples;
    for (size_t i = 0; i < samples.size(); ++i) {
      const mcs::DecodedSample& sample = samples[i];
      if (!mcs::sample_matches(b_job, sample.value, sample.time, sample.quality)) continue;
      uint64_t end = sample.time + sample.step;
      if (i + 1 == samples.size()) end = end + b.asof_limit < end ? mcs::kTimeMax : end + b.asof_limit;
      held.push_back({sample.time, end});
    }
  }
  std::sort(held.begin(), held.end(), [](const mcs::Window& x, const mcs::Window& y) { return x.start < y.start; });
  std::vector<mcs::Window> merged;
  for (const mcs::Window& span : held) {
    if (!merged.empty() && span.start <= merged.back().end) {
      merged.back().end = std::max(merged.back().end, span.end);
    } else {
      merged.push_back(span);
    }
  }

  std::vector<mcs::Window> windows = host.read_windows(run);
  unsigned outside = 0;
  for (const mcs::Window& window : windows) {
    auto after = std::upper_bound(merged.begin(), merged.end(), window.start,
                                  [](uint64_t t, const mcs::Window& span) { return t < span.start; });
    if (after == merged.begin() || window.end > (after - 1)->end) ++outside;
  }
  bench.checks.equal(outside, 0, format("job %u windows outside every hold of an OK B block", run.job.job_id));
  unsigned stray = 0;
  for (const Record& record : run.records) stray += !mcs::in_windows(windows, record.start_time);
  bench.checks.equal(stray, 0, format("job %u records that start outside every window", run.job.job_id));
}

void finish(Host& host, JobRun& run) {
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  check_run(host, run);
  check_windows_held(host.bench, host, run);
}

// the model's reading of the test's own construction
void construction(Bench& bench, bool ok, const std::string& what) {
  bench.checks.check(ok, what + " (test construction)");
}

// the model's answer for a join job before it is submitted, on a copy of the memory
mcs::Expected preview(Bench& bench, mcs::Job job, mcs::JoinDescriptor b) {
  mcs::Memory trial = bench.memory;
  const uint64_t scratch = 0x7e000000;
  b.status_addr = scratch;
  b.join_base = scratch + 0x100000;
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
  return mcs::run_reference(trial, job, regs, mcs::Faults());
}

}  // namespace

TB_TEST(join_basic) {
  Host host(bench);
  start(bench, host);

  // archives drawn until both predicates leave matches, which most seeds give at once
  mcs::ArchivePair pair;
  mcs::Job job;
  mcs::JoinDescriptor b;
  for (int attempt = 0; attempt < 8; ++attempt) {
    pair = mcs::make_archive_pair(pair_spec(bench.random, false, 8, 512), bench.random.next());
    store_pair(bench, pair.a, pair.b);
    job = job_for(pair.a, 0x7a01);
    middle_value_term(job, pair.a);
    b = join_descriptor_for(pair.b);
    b_middle_term(b, pair.b);
    b.asof_limit = 5000;
    if (preview(bench, job, b).aggregates.count > 0) break;
  }

  JobRun& run = submit_join_job(host, job, b);
  construction(bench, run.expected.windows_written > 1, "B leaves several windows");
  construction(bench, run.expected.aggregates.count > 0, "some A samples match inside windows");
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "STATUS.BUSY during the join job");
  finish(host, run);
  std::printf("%zu B blocks, %u windows, %llu of A's samples match\n", pair.b.headers.size(),
              run.expected.windows_written, (unsigned long long)run.expected.aggregates.count);

  bench.checks.equal(bench.read(reg::kJobsDone), 1, "JOBS_DONE after one join job");
  bench.checks.equal(bench.read(reg::kSqHead), 1, "SQ_HEAD after one join job");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS idle after the join job");
  bench.checks.check(bench.irq(), "irq_o high after the join job");
}

TB_TEST(join_edges_in_runs) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // runs of step 7 against windows of step 5, so most edges fall between two samples of a run
  std::vector<BlockPlan> a_plans;
  for (int k = 0; k < 3; ++k) {
    a_plans.push_back(plan_at(0, {mcs::step_segment(7), mcs::run_segment(5, 40), mcs::run_segment(3, 25),
                                  mcs::run_segment(-2, 60), mcs::end_segment()}));
  }
  std::vector<BlockPlan> b_plans;
  for (int k = 0; k < 3; ++k) b_plans.push_back(plan_at(0, pulses(5, 6, 13, 9)));
  uint64_t base = 100000;
  for (BlockPlan& plan : a_plans) {
    plan.base_time = base;
    base = block_end(plan);
  }
  base = 100003;
  for (BlockPlan& plan : b_plans) {
    plan.base_time = base;
    base = block_end(plan);
  }
  mcs::Archive a = archive_a(a_plans);
  mcs::Archive b = archive_b(b_plans);
  store_pair(bench, a, b);

  uint16_t job_id = 0x7a10;
  for (int variant = 0; variant < 2; ++variant) {
    mcs::Job job = job_for(a, job_id++);
    if (variant == 1) add_term(job, mcs::kTermValue, 4, 6);
    JobRun& run = submit_join_job(host, job, b_equal(b, 1, variant == 0 ? 0 : 40));
    EdgeCount edges = count_edges(a, run.expected.windows);
    std::printf("%u window edges inside runs, %u on samples\n", edges.in_runs, edges.on_samples);
    construction(bench, edges.in_runs > 10, "window edges inside runs");
    finish(host, run);
    if (edges.in_runs && run.completion.code == mcs::kJobOk) cover("join_edge_in_run");
  }
}

TB_TEST(join_edges_between_samples) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // edges on A's samples at step 10, then windows that fit between two samples, one ending exactly
  // at a sample
  mcs::Archive b = archive_b({plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::run_segment(-1, 2),
                                             mcs::run_segment(1, 2), mcs::run_segment(-1, 1), mcs::end_segment()}),
                              plan_at(1081, {mcs::run_segment(0, 10), mcs::run_segment(1, 3), mcs::run_segment(-1, 5),
                                             mcs::run_segment(1, 1), mcs::run_segment(-1, 2), mcs::run_segment(1, 20),
                                             mcs::run_segment(-1, 1), mcs::end_segment()})});
  mcs::Archive a = archive_a({plan_at(1000, {mcs::step_segment(10), mcs::run_segment(2, 14), mcs::end_segment()})});
  store_pair(bench, a, b);

  JobRun& run = submit_join_job(host, job_for(a, 0x7a20), b_equal(b, 1, 0));
  const std::vector<mcs::Window> want = {{1000, 1030}, {1050, 1070}, {1091, 1094}, {1099, 1100}, {1102, 1122}};
  construction(bench, run.expected.windows == want, "windows on and between A's samples");
  construction(bench, run.expected.intervals.size() == 3 && run.expected.aggregates.count == 7,
               "three intervals of seven samples");
  finish(host, run);
  EdgeCount edges = count_edges(a, run.expected.windows);
  if (edges.on_samples && run.completion.code == mcs::kJobOk) cover("join_edge_between_samples");
}

TB_TEST(join_short_windows) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // 300 windows of one nanosecond from alternating literal values
  std::vector<int32_t> deltas;
  for (int i = 0; i < 300; ++i) {
    deltas.push_back(1);
    deltas.push_back(-1);
  }
  mcs::Archive b = archive_b({plan_at(5000, {mcs::literal_segment(deltas), mcs::end_segment()})});
  mcs::Archive a = archive_a({plan_at(5000, {mcs::run_segment(7, 600), mcs::end_segment()}),
                              plan_at(5700, {mcs::step_segment(3), mcs::run_segment(7, 10), mcs::end_segment()})});
  mcs::Archive shifted = archive_a({plan_at(5001, {mcs::step_segment(3), mcs::run_segment(9, 200), mcs::end_segment()})},
                                   true, 0x300000);
  store_pair(bench, a, b);
  shifted.store(bench.memory);

  mcs::JoinDescriptor exact = b_equal(b, 1, 0);
  exact.join_size = 300 * mcs::kWindowBytes;
  JobRun& run = submit_join_job(host, job_for(a, 0x7a30), exact);
  construction(bench, run.expected.windows_written == 300 && run.expected.intervals.size() == 300,
               "300 windows and 300 intervals");
  finish(host, run);

  JobRun& other = submit_join_job(host, job_for(shifted, 0x7a31), exact);
  finish(host, other);
}

// J-1 of the design review
TB_TEST(join_literal_gap) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // windows [0, 10) and [12, 20), and a literal pair at 8 and 12 that joins across the gap
  mcs::Archive b = archive_b({plan_at(0, {mcs::run_segment(1, 10), mcs::run_segment(-1, 2), mcs::run_segment(1, 8),
                                          mcs::run_segment(-1, 1), mcs::end_segment()})});
  mcs::Archive a = archive_a({plan_at(8, {mcs::step_segment(4), mcs::literal_segment({5, 1}), mcs::end_segment()})});
  store_pair(bench, a, b);
  JobRun& pair = submit_join_job(host, job_for(a, 0x7a40), b_equal(b, 1));
  construction(bench, pair.expected.windows == std::vector<mcs::Window>({{0, 10}, {12, 20}}), "windows [0, 10) and [12, 20)");
  construction(bench, pair.expected.intervals.size() == 1 && pair.expected.intervals[0].start_time == 8 &&
                           pair.expected.intervals[0].end_time == 16 && pair.expected.intervals[0].count == 2,
               "one interval [8, 16) of two samples");
  finish(host, pair);

  // a run at 0, 10 and 20 against [3, 7): no timestamp falls inside
  mcs::Archive b_short = archive_b({plan_at(0, {mcs::run_segment(0, 3), mcs::run_segment(1, 4), mcs::run_segment(-1, 1),
                                                mcs::end_segment()})},
                                   true, 0x900000);
  mcs::Archive a_run = archive_a({plan_at(0, {mcs::step_segment(10), mcs::run_segment(4, 3), mcs::end_segment()})}, true,
                                 0x300000);
  store_pair(bench, a_run, b_short);
  JobRun& run = submit_join_job(host, job_for(a_run, 0x7a41), b_equal(b_short, 1, 0));
  construction(bench, run.expected.windows == std::vector<mcs::Window>({{3, 7}}), "window [3, 7)");
  construction(bench, run.expected.intervals.empty() && run.expected.status[0] == mcs::kStatusOk,
               "the run is decoded and nothing matches");
  finish(host, run);
}

// J-2 of the design review
TB_TEST(join_next_base) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // B blocks 0 to 6 fail B's predicate, block 7's last sample at 995 with step 10 matches, and block 8
  // at 1000 fails
  auto b_plans = [] {
    std::vector<BlockPlan> plans;
    for (int k = 0; k < 7; ++k) {
      plans.push_back(plan_at(100 + 100 * k, {mcs::step_segment(10), mcs::run_segment(0, 5), mcs::end_segment()}));
    }
    plans.push_back(plan_at(975, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::end_segment()}));
    plans.push_back(plan_at(1000, {mcs::run_segment(0, 5), mcs::end_segment()}));
    return plans;
  };
  mcs::Archive b = archive_b(b_plans());
  mcs::Archive a = archive_a({plan_at(990, {mcs::step_segment(5), mcs::run_segment(7, 4), mcs::end_segment()})});
  store_pair(bench, a, b);

  uint16_t job_id = 0x7a50;
  for (uint64_t limit : {uint64_t(0), uint64_t(3), kNoLimit}) {
    JobRun& run = submit_join_job(host, job_for(a, job_id++), b_equal(b, 1, limit));
    construction(bench, run.expected.windows == std::vector<mcs::Window>({{975, 1000}}), "the window ends at 1000");
    construction(bench, run.expected.aggregates.count == 2, "A at 1000 lies outside");
    finish(host, run);
    if (run.completion.code == mcs::kJobOk) cover("join_hold_cut_by_base");
  }

  // a bad header CRC on block 8: its base is not trusted, so the hold runs to 1005
  mcs::Archive untrusted = b;
  untrusted.headers[8].header_crc ^= 1;
  untrusted.store(bench.memory);
  JobRun& crc = submit_join_job(host, job_for(a, job_id++), b_equal(untrusted, 1, kNoLimit));
  construction(bench, crc.expected.windows == std::vector<mcs::Window>({{975, 1005}}), "the window ends at 1005");
  construction(bench, crc.expected.aggregates.count == 3, "A at 1000 lies inside");
  finish(host, crc);

  // block 8's entry fails only when block 7's candidate pass reads it again; a fresh copy of the
  // archive, so the directory pass reads it for the first time
  mcs::Archive fresh = archive_b(b_plans(), true, 0xa00000);
  fresh.store(bench.memory);
  mcs::Faults faults;
  uint64_t entry = fresh.directory_addr + 8 * mcs::kHeaderBytes;
  faults.reread_bad_beats = {entry, entry + 32};
  bench.axi.options.reread_errors = faults.reread_bad_beats;
  JobRun& reread = submit_join_job(host, job_for(a, job_id++), b_equal(fresh, 1, kNoLimit), faults);
  construction(bench, reread.expected.windows == std::vector<mcs::Window>({{975, 1005}}),
               "an unreadable re-read leaves the base untrusted");
  finish(host, reread);
  bench.axi.options.reread_errors.clear();
}

TB_TEST(join_asof_limits) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a({plan_at(1000, {mcs::step_segment(25), mcs::run_segment(3, 20), mcs::end_segment()})});
  mcs::Archive last = archive_b({plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 2), mcs::end_segment()})});
  mcs::Archive next = archive_b({plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 2), mcs::end_segment()}),
                                 plan_at(1050, {mcs::run_segment(2, 4), mcs::end_segment()})},
                                true, 0x900000);
  store_pair(bench, a, last);
  next.store(bench.memory);

  // the last B block: the limit alone applies
  uint16_t job_id = 0x7a60;
  const std::pair<uint64_t, uint64_t> alone[] = {{0, 1}, {100, 5}, {kNoLimit, 20}};
  for (const auto& limit : alone) {
    JobRun& run = submit_join_job(host, job_for(a, job_id++), b_equal(last, 1, limit.first));
    construction(bench, run.expected.aggregates.count == limit.second, "matches under the limit");
    finish(host, run);
    if (run.completion.code == mcs::kJobOk) cover("join_hold_limit");
  }

  // a trusted next base at 1050 ends the hold before a long limit does
  const std::pair<uint64_t, uint64_t> trusted[] = {{10, 1030}, {30, 1050}, {kNoLimit, 1050}};
  for (const auto& limit : trusted) {
    JobRun& run = submit_join_job(host, job_for(a, job_id++), b_equal(next, 1, limit.first));
    construction(bench, run.expected.windows == std::vector<mcs::Window>({{1000, limit.second}}),
                 "the hold ends at the limit or the next base");
    finish(host, run);
  }
}

TB_TEST(join_b_flagged_neighbours) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // B blocks 0 and 2 match throughout; block 1 is pruned, flagged by its block CRC, or has a bad magic
  auto b_plans = [](int32_t middle) {
    return std::vector<BlockPlan>{plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 10), mcs::end_segment()}),
                                  plan_at(1200, {mcs::step_segment(10), mcs::run_segment(middle, 10), mcs::end_segment()}),
                                  plan_at(1300, {mcs::step_segment(10), mcs::run_segment(1, 10), mcs::end_segment()})};
  };
  mcs::Archive a = archive_a({plan_at(1000, {mcs::step_segment(50), mcs::run_segment(9, 12), mcs::end_segment()})});
  a.store(bench.memory);

  mcs::Archive pruned = archive_b(b_plans(5));
  pruned.store(bench.memory);
  JobRun& p = submit_join_job(host, job_for(a, 0x7a70), b_equal(pruned, 1));
  construction(bench, p.expected.b_status[1] == mcs::kStatusPruned && p.expected.aggregates.count == 10,
               "a pruned B block leaves B absent in its span");
  finish(host, p);

  mcs::Archive flagged = archive_b(b_plans(1), true, 0x900000);
  break_block_crc(flagged, 1);
  flagged.store(bench.memory);
  JobRun& f = submit_join_job(host, job_for(a, 0x7a71), b_equal(flagged, 1));
  construction(bench, f.expected.b_status[1] == mcs::kStatusCrcMismatch && f.expected.aggregates.count == 10,
               "a flagged B block that matches everywhere contributes nothing");
  finish(host, f);

  mcs::Archive magic = archive_b(b_plans(1), true, 0xa00000);
  magic.store(bench.memory);
  bench.memory.write_u32(magic.directory_addr + mcs::kHeaderBytes, 0);
  JobRun& m = submit_join_job(host, job_for(a, 0x7a72), b_equal(magic, 1));
  construction(bench, m.expected.b_status[1] == mcs::kStatusBadMagic && m.expected.aggregates.count == 8,
               "a bad magic leaves block 0's base untrusted");
  finish(host, m);

  // no B sample matches: the list is empty and prunes every A candidate
  JobRun& none = submit_join_job(host, job_for(a, 0x7a73), b_equal(pruned, 7));
  construction(bench, none.expected.windows.empty() && none.expected.blocks_pruned == 1 &&
                          none.expected.a_payload_bytes == 0,
               "an empty list prunes every A candidate");
  finish(host, none);
}

TB_TEST(join_b_step_back) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // block 1 steps back to 900 and is flagged ORDER; block 2 at 950 passes against it and its windows
  // start before block 0's window ends, so one is dropped and one clipped
  mcs::Archive order = archive_b(
      {plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 5), mcs::run_segment(-1, 5), mcs::end_segment()}),
       plan_at(900, {mcs::run_segment(1, 1), mcs::end_segment()}),
       plan_at(950, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::run_segment(-1, 1), mcs::run_segment(1, 10),
                     mcs::end_segment()})});
  mcs::Archive a = archive_a({plan_at(940, {mcs::step_segment(10), mcs::run_segment(2, 17), mcs::end_segment()})});
  store_pair(bench, a, order);
  JobRun& back = submit_join_job(host, job_for(a, 0x7a80), b_equal(order, 1, 0));
  construction(bench, back.expected.b_status[1] == mcs::kStatusOrder, "block 1 flagged ORDER");
  construction(bench, back.expected.windows == std::vector<mcs::Window>({{1000, 1050}, {1050, 1090}}),
               "one window dropped and one clipped");
  finish(host, back);
  if (back.completion.code == mcs::kJobOk && host.read_windows(back) == back.expected.windows) {
    cover("join_window_clipped");
  }

  // block 1 has a bad magic, so block 0 is bounded by block 2's base of 1095 but that base is not
  // trusted, and block 0's last sample at 1090 holds to its own end at 1100, past that base
  mcs::Archive magic = archive_b(
      {plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 10), mcs::end_segment()}),
       plan_at(1100, {mcs::run_segment(1, 1), mcs::end_segment()}),
       plan_at(1095, {mcs::step_segment(10), mcs::run_segment(1, 8), mcs::end_segment()})},
      true, 0x900000);
  magic.store(bench.memory);
  bench.memory.write_u32(magic.directory_addr + mcs::kHeaderBytes, 0x12345678);
  mcs::Archive a_late = archive_a({plan_at(1000, {mcs::step_segment(20), mcs::run_segment(2, 10), mcs::end_segment()})},
                                  true, 0x300000);
  a_late.store(bench.memory);
  JobRun& reach = submit_join_job(host, job_for(a_late, 0x7a81), b_equal(magic, 1, 0));
  construction(bench, reach.expected.windows == std::vector<mcs::Window>({{1000, 1100}, {1100, 1175}}),
               "a window clipped at the end of an untrusted hold");
  finish(host, reach);
}

namespace {

// one B block whose windows cover first to last in pulses of the given period, half matching
mcs::Archive pulse_archive(uint64_t first, uint64_t last, uint64_t step, uint64_t window = kWindowB) {
  unsigned pairs = unsigned((last - first) / (4 * step)) + 1;
  return archive_b({plan_at(first, pulses(step, pairs, 2, 2))}, true, window);
}

// A blocks of step 10 chained from base, each a few runs
std::vector<BlockPlan> a_chain(uint64_t base, unsigned blocks, unsigned samples) {
  std::vector<BlockPlan> plans;
  for (unsigned k = 0; k < blocks; ++k) {
    plans.push_back(plan_at(base, {mcs::step_segment(10), mcs::run_segment(3, samples / 2),
                                   mcs::run_segment(int32_t(k % 3) - 1, samples - samples / 2), mcs::end_segment()}));
    base = block_end(plans.back());
  }
  return plans;
}

}  // namespace

// J-3 of the design review, a bad header in A's directory
TB_TEST(join_a_bad_header) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a(a_chain(10000, 6, 20));
  mcs::Archive b = pulse_archive(9000, 11500, 30);
  uint16_t job_id = 0x7a90;
  for (bool strict : {false, true}) {
    store_pair(bench, a, b);
    bench.memory.write_u8(a.directory_addr + 2 * mcs::kHeaderBytes + 0x1d,
                          bench.memory.read_u8(a.directory_addr + 2 * mcs::kHeaderBytes + 0x1d) ^ 0x04);
    mcs::Job job = job_for(a, job_id++);
    job.abort_on_error = strict;
    JobRun& run = submit_join_job(host, job, b_equal(b, 1, 0));
    construction(bench, run.expected.status[2] == mcs::kStatusHeaderCrc, "block 2 HEADER_CRC");
    construction(bench, run.expected.windows_written > 20, "windows on both sides of block 2");
    finish(host, run);
  }
}

// J-3 of the design review, time steps back across an ORDER block in A's directory
TB_TEST(join_a_step_back) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  std::vector<BlockPlan> plans = a_chain(10000, 5, 20);
  plans[2].base_time = 9000;
  plans[3].base_time = 10150;
  plans[4].base_time = block_end(plans[3]);
  mcs::Archive a = archive_a(plans);
  mcs::Archive b = pulse_archive(8900, 11000, 30);
  uint16_t job_id = 0x7aa0;
  for (bool strict : {false, true}) {
    store_pair(bench, a, b);
    mcs::Job job = job_for(a, job_id++);
    job.abort_on_error = strict;
    JobRun& run = submit_join_job(host, job, b_equal(b, 1, 0));
    construction(bench, run.expected.status[2] == mcs::kStatusOrder, "block 2 ORDER");
    finish(host, run);
  }
}

// J-4 of the design review
TB_TEST(join_abort_walk) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a(a_chain(10000, 10, 20));
  mcs::Archive b = pulse_archive(9500, 12500, 20);
  store_pair(bench, a, b);

  // every read of the join area is held, so the walk holds its candidates
  mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
  descriptor.join_base = host.next_job_area(descriptor.join_size);
  MemoryOptions& options = bench.axi.options;
  options.hold_low = descriptor.join_base;
  options.hold_high = descriptor.join_base + descriptor.join_size;
  options.hold_cycles = 3000;

  // the hold as the read port shows it
  uint64_t list_taken = 0;
  bool list_returned = false;
  unsigned other_beats = 0;
  auto in_list = [&](uint64_t addr) { return addr >= options.hold_low && addr < options.hold_high; };
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t cycle) {
    if (in_list(addr) && !list_taken) list_taken = cycle;
  };
  bench.axi.on_read_beat = [&](uint64_t addr, uint64_t) {
    if (in_list(addr)) {
      list_returned = true;
    } else if (list_taken && !list_returned) {
      ++other_beats;
    }
  };
  JobRun& run = submit_join_job(host, job_for(a, 0x7ab0), descriptor);
  bench.wait([&] { return list_taken != 0; }, 200000, "a read of the window list");
  bench.tick(400);

  uint64_t waited = bench.cycle() - list_taken;
  std::printf("abort %llu cycles after the first list read, %u beats of other reads since, list beat %s\n",
              (unsigned long long)waited, other_beats, list_returned ? "returned" : "not returned");
  if (!list_returned && waited > options.read_latency + options.latency_jitter && other_beats > 0) {
    cover("join_window_reads_held");
  }
  abort_join(bench, run);
  host.wait_done(run);
  bench.axi.on_read = nullptr;
  bench.axi.on_read_beat = nullptr;
  std::printf("%s\n", describe(run.completion).c_str());
  bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after the abort");
  check_join_cut_short(bench, host, run, mcs::kJobAborted);

  options.hold_cycles = 0;
  JobRun& after = submit_join_job(host, job_for(a, 0x7ab1), b_equal(b, 1, 0));
  finish(host, after);
}

// J-5 of the design review
TB_TEST(join_list_read_error) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a(a_chain(10000, 8, 20));
  mcs::Archive b = pulse_archive(9900, 11700, 10);
  store_pair(bench, a, b);

  // beats of the list: the first, two in the middle, the last, and one past the list; the last A block
  // has no next bound and is settled by its first window, and the last beat lies past the windows it uses
  unsigned list_beats = (preview(bench, job_for(a, 0), b_equal(b, 1, 0)).windows_written + 1) / 2;
  uint16_t job_id = 0x7ac0;
  for (unsigned beat : {0u, list_beats / 2 - 1, list_beats / 2, list_beats - 1, list_beats + 17}) {
    mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
    descriptor.join_base = host.next_job_area(descriptor.join_size);
    mcs::Faults faults;
    faults.bad_beats.insert(descriptor.join_base + 32ull * beat);
    bench.axi.options.read_errors = faults.bad_beats;
    JobRun& run = submit_join_job(host, job_for(a, job_id++), descriptor, faults);
    std::printf("error on beat %u of a list of %u beats\n", beat, list_beats);
    construction(bench, (run.expected.completion_code == mcs::kJobWindowReadError) == (beat + 1 < list_beats),
                 "a bad beat inside the list stops the A phase unless every candidate is settled below it");
    finish(host, run);
    bench.axi.options.read_errors.clear();
  }
}

TB_TEST(join_lane_window_error) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a(a_chain(10000, 6, 20));
  mcs::Archive b = pulse_archive(9900, 11300, 10);
  store_pair(bench, a, b);

  // the walk reads the beat once and correctly, a lane reads it again and gets an error, under both policies
  uint16_t job_id = 0x7ad0;
  for (bool strict : {false, true}) {
    mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
    descriptor.join_base = host.next_job_area(descriptor.join_size);
    mcs::Faults faults;
    faults.reread_bad_beats.insert(descriptor.join_base + 32 * 6);
    bench.axi.options.reread_errors = faults.reread_bad_beats;
    mcs::Job job = job_for(a, job_id++);
    job.abort_on_error = strict;
    JobRun& run = submit_join_job(host, job, descriptor, faults);
    unsigned flagged = 0;
    for (uint8_t status : run.expected.status) flagged += status == mcs::kStatusJoinWindows;
    construction(bench, flagged > 0, "an A block gets JOIN_WINDOWS");
    finish(host, run);
    bench.axi.options.reread_errors.clear();
  }

  // a host write into the join area before a lane reads it back: the memory answers second reads from
  // an image that holds the list with one window's end moved before its start
  mcs::Archive a_fresh = archive_a(a_chain(10000, 6, 20), true, 0x300000);
  a_fresh.store(bench.memory);
  mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
  descriptor.join_base = host.next_job_area(descriptor.join_size);
  mcs::Job job = job_for(a_fresh, job_id++);
  // the list depends on tag B alone, so the jobs above give it
  const std::vector<mcs::Window>& list = host.runs.back().expected.windows;
  construction(bench, list.size() > 12, "the list the image replaces");
  auto image = std::make_unique<mcs::Memory>(bench.memory);
  for (size_t i = 0; i < list.size(); ++i) {
    image->write_u64(descriptor.join_base + 16 * i, list[i].start);
    image->write_u64(descriptor.join_base + 16 * i + 8, i == 9 ? list[i].start : list[i].end);
  }
  mcs::Faults edited;
  edited.reread_memory = image.get();
  bench.axi.options.reread_memory = image.get();
  JobRun& run = submit_join_job(host, job, descriptor, edited);
  construction(bench, std::count(run.expected.status.begin(), run.expected.status.end(), mcs::kStatusJoinWindows) == 1,
               "the block holding the empty window gets JOIN_WINDOWS");
  finish(host, run);
  bench.axi.options.reread_memory = nullptr;
}

// J-6 of the design review
TB_TEST(join_linear_parts) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // samples 10 to 50 at 100 to 104, cut at 102 from either side
  mcs::Archive line = archive_a({plan_at(100, {mcs::linear_segment(10, 5), mcs::end_segment()})});
  mcs::Archive late = archive_b({plan_at(102, {mcs::run_segment(1, 98), mcs::end_segment()})});
  mcs::Archive early = archive_b({plan_at(100, {mcs::run_segment(1, 2), mcs::end_segment()})}, true, 0x900000);
  store_pair(bench, line, late);
  early.store(bench.memory);
  mcs::Job job = job_for(line, 0x7ae0);
  add_term(job, mcs::kTermValue, 0, 100);
  JobRun& second = submit_join_job(host, job, b_equal(late, 1, 0));
  const mcs::Aggregates& want = second.expected.aggregates;
  construction(bench, want.count == 3 && want.sum == 120 && want.min_value == 30 && want.max_value == 50,
               "the second part starts at 30");
  finish(host, second);
  job.job_id = 0x7ae1;
  JobRun& first = submit_join_job(host, job, b_equal(early, 1, 0));
  construction(bench, first.expected.aggregates.count == 2 && first.expected.aggregates.sum == 30,
               "the first part ends at 20");
  finish(host, first);

  // generated lines against windows a few samples long
  mcs::PairSpec spec = pair_spec(bench.random, true, 6, 768);
  spec.a.linear_segments = true;
  spec.a.window_base = spec.a.directory_addr = 0x300000;
  spec.b.mean_step = 1700;
  spec.b.mean_run_bytes = 2.0;
  spec.b.window_base = spec.b.directory_addr = 0xa00000;
  mcs::ArchivePair pair = mcs::make_archive_pair(spec, bench.random.next());
  store_pair(bench, pair.a, pair.b);
  mcs::Job generated = job_for(pair.a, 0x7ae2);
  middle_value_term(generated, pair.a);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  JobRun& run = submit_join_job(host, generated, b);
  EdgeCount edges = count_edges(pair.a, run.expected.windows);
  std::printf("%u window edges inside linear segments, %u inside runs\n", edges.in_lines, edges.in_runs);
  construction(bench, edges.in_lines > 5, "window edges inside linear segments");
  finish(host, run);
  if (edges.in_lines && run.completion.code == mcs::kJobOk) cover("join_linear_cut");
}

TB_TEST(join_xor_strings) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // repeat strings of 40, 70 and 33 codes between new values, cut by windows of step 7
  std::vector<uint32_t> values;
  const uint32_t levels[] = {float_bits(1.5f), float_bits(-2.25f), float_bits(1.5f), float_bits(1e6f)};
  const unsigned lengths[] = {40, 70, 33, 90};
  for (int i = 0; i < 4; ++i) values.insert(values.end(), lengths[i], levels[i]);
  std::vector<BlockPlan> a_plans;
  a_plans.push_back(plan_at(20000, {mcs::step_segment(3), mcs::xor_segment(values), mcs::end_segment()}));
  a_plans.push_back(plan_at(block_end(a_plans[0]) + 5, {mcs::step_segment(3), mcs::xor_segment(values),
                                                        mcs::end_segment()}));
  mcs::Archive a = archive_a(a_plans, false);
  mcs::Archive b = archive_b({plan_at(19990, pulses(7, 60, 5, 4))});
  store_pair(bench, a, b);

  uint16_t job_id = 0x7af0;
  for (int variant = 0; variant < 2; ++variant) {
    mcs::Job job = job_for(a, job_id++);
    if (variant == 1) add_term(job, mcs::kTermValue, float_bits(-3.0f), float_bits(2.0f));
    JobRun& run = submit_join_job(host, job, b_equal(b, 1, 0));
    EdgeCount edges = count_edges(a, run.expected.windows);
    std::printf("%u window edges inside repeat strings\n", edges.in_strings);
    construction(bench, edges.in_strings > 10, "window edges inside repeat strings");
    finish(host, run);
  }
}

TB_TEST(join_overflow) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // ten windows closed inside B block 0, and an eleventh that stays open to the end of the B phase
  mcs::Archive a = archive_a(a_chain(1000, 4, 20));
  mcs::Archive b = archive_b({plan_at(990, pulses(10, 10, 2, 2)),
                              plan_at(1500, {mcs::step_segment(10), mcs::run_segment(1, 5), mcs::end_segment()})});
  store_pair(bench, a, b);

  mcs::JoinDescriptor small = b_equal(b, 1, 0);
  small.join_size = 8 * mcs::kWindowBytes;
  JobRun& early = submit_join_job(host, job_for(a, 0x7b00), small);
  construction(bench, early.expected.completion_code == mcs::kJobJoinOverflow &&
                          early.expected.b_status[1] == mcs::kStatusAborted,
               "the overflow ends the B phase at block 0's commit");
  finish(host, early);

  mcs::JoinDescriptor ten = b_equal(b, 1, 0);
  ten.join_size = 10 * mcs::kWindowBytes;
  JobRun& late = submit_join_job(host, job_for(a, 0x7b01), ten);
  construction(bench, late.expected.completion_code == mcs::kJobJoinOverflow &&
                          late.expected.b_status[1] == mcs::kStatusOk && late.expected.windows_written == 10,
               "the overflow is found at the end of the B phase");
  finish(host, late);

  // the engine goes on with a job that fits
  mcs::JoinDescriptor eleven = b_equal(b, 1, 0);
  eleven.join_size = 11 * mcs::kWindowBytes;
  JobRun& fits = submit_join_job(host, job_for(a, 0x7b02), eleven);
  finish(host, fits);
}

// J-7 of the design review
TB_TEST(join_overflow_speculative) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // B block 1 holds three windows and ends CRC_MISMATCH; blocks 0 and 2 hold four and two
  mcs::Archive a = archive_a(a_chain(1000, 6, 20));
  mcs::Archive b = archive_b({plan_at(990, pulses(10, 4, 2, 2)), plan_at(1200, pulses(10, 3, 2, 2)),
                              plan_at(1400, pulses(10, 2, 2, 2))});
  break_block_crc(b, 1);
  store_pair(bench, a, b);

  // one window short only while block 1 streams
  mcs::JoinDescriptor exact = b_equal(b, 1, 0);
  exact.join_size = 6 * mcs::kWindowBytes;
  JobRun& run = submit_join_job(host, job_for(a, 0x7b10), exact);
  construction(bench, run.expected.completion_code == mcs::kJobOk && run.expected.windows_written == 6,
               "six windows fit once block 1 is flagged");
  finish(host, run);
  if (run.completion.code == mcs::kJobOk) cover("join_overflow_rewound");

  // truly too small
  mcs::JoinDescriptor small = b_equal(b, 1, 0);
  small.join_size = 5 * mcs::kWindowBytes;
  JobRun& over = submit_join_job(host, job_for(a, 0x7b11), small);
  construction(bench, over.expected.completion_code == mcs::kJobJoinOverflow, "five windows do not fit");
  finish(host, over);
}

namespace {

// waits for reads in [low, high) past count, then aborts the job
void abort_after_reads(Bench& bench, Host& host, JobRun& run, uint64_t low, uint64_t high, unsigned count) {
  unsigned reads = 0;
  bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
    if (addr >= low && addr < high) ++reads;
  };
  bench.wait([&] { return reads >= count; }, 400000, "reads before the abort");
  bench.tick(uint32_t(bench.random.range(5, 60)));
  unsigned a_written = 0;
  for (uint32_t block = 0; block < run.job.block_count; ++block) {
    a_written += bench.writes.status_writes(run.job.status_addr + block) > 0;
  }
  std::printf("abort at cycle %llu with %u status bytes of tag A written\n", (unsigned long long)bench.cycle(),
              a_written);
  abort_join(bench, run);
  bench.axi.on_read = nullptr;
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
}

uint64_t payload_low(const mcs::Archive& archive) {
  return archive.directory_addr + archive.headers.size() * mcs::kHeaderBytes;
}

uint64_t window_end(const mcs::Archive& archive) { return archive.window_base + archive.window_size; }

bool in_archive(const mcs::Archive& archive, uint64_t addr) {
  bool directory = addr >= archive.directory_addr && addr < payload_low(archive);
  return directory || (addr >= archive.window_base && addr < window_end(archive));
}

mcs::ArchivePair long_pair(Bench& bench) {
  mcs::PairSpec spec = pair_spec(bench.random, true, 12, 768);
  spec.b.mean_payload_bytes = 512;
  return mcs::make_archive_pair(spec, bench.random.next());
}

}  // namespace

TB_TEST(join_host_abort_b) {
  Host host(bench);
  start(bench, host);

  mcs::ArchivePair pair = long_pair(bench);
  store_pair(bench, pair.a, pair.b);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  construction(bench, pair.b.headers.size() >= 12, "a B phase long enough to abort");
  JobRun& run = submit_join_job(host, job_for(pair.a, 0x7b20), b);
  abort_after_reads(bench, host, run, payload_low(pair.b), window_end(pair.b), 3);
  bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after the abort");
  check_join_cut_short(bench, host, run, mcs::kJobAborted);

  JobRun& after = submit_join_job(host, job_for(pair.a, 0x7b21), b);
  finish(host, after);

  // slow write responses hold the A phase back once every B block has its status, and the abort
  // lands between the phases
  bench.axi.options.write_latency_min = 1500;
  bench.axi.options.write_latency_max = 1600;
  JobRun& between = submit_join_job(host, job_for(pair.a, 0x7b22), b);
  uint64_t status_addr = between.b.status_addr;
  uint32_t b_blocks = between.b.block_count;
  bench.wait(
      [&] {
        for (uint32_t block = 0; block < b_blocks; ++block) {
          if (!bench.writes.status_writes(status_addr + block)) return false;
        }
        return true;
      },
      400000, "every B status byte written");
  abort_join(bench, between);
  host.wait_done(between);
  std::printf("%s\n", describe(between.completion).c_str());
  bench.checks.equal(between.completion.code, mcs::kJobAborted, "completion code after an abort between the phases");
  check_join_cut_short(bench, host, between, mcs::kJobAborted);
}

TB_TEST(join_host_abort_a) {
  Host host(bench);
  start(bench, host);

  mcs::ArchivePair pair = long_pair(bench);
  store_pair(bench, pair.a, pair.b);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  b.asof_limit = 20000;
  JobRun& run = submit_join_job(host, job_for(pair.a, 0x7b30), b);
  construction(bench, run.expected.blocks_ok >= 4, "an A phase long enough to abort");
  abort_after_reads(bench, host, run, payload_low(pair.a), window_end(pair.a), 2);
  bench.checks.equal(run.completion.code, mcs::kJobAborted, "completion code after the abort");
  check_join_cut_short(bench, host, run, mcs::kJobAborted);

  JobRun& after = submit_join_job(host, job_for(pair.a, 0x7b31), b);
  finish(host, after);

  // an abort once three A blocks that end OK have their status, so that it lands after commits of
  // the A phase
  JobRun& late = submit_join_job(host, job_for(pair.a, 0x7b32), b);
  uint64_t status_addr = late.job.status_addr;
  std::vector<uint32_t> committing;
  for (uint32_t block = 0; block < late.job.block_count; ++block) {
    if (late.expected.status[block] == mcs::kStatusOk) committing.push_back(block);
  }
  construction(bench, committing.size() >= 6, "A blocks left to commit after the third");
  bench.wait(
      [&] {
        unsigned written = 0;
        for (uint32_t block : committing) written += bench.writes.status_writes(status_addr + block) > 0;
        return written >= 3;
      },
      400000, "three A blocks committed");
  abort_join(bench, late);
  host.wait_done(late);
  std::printf("%s\n", describe(late.completion).c_str());
  bench.checks.equal(late.completion.code, mcs::kJobAborted, "completion code after an abort among A's commits");
  unsigned committed = 0;
  for (uint32_t block : committing) committed += bench.memory.read_u8(status_addr + block) == mcs::kStatusOk;
  bench.checks.check(committed >= 3, "the abort landed in the A phase, after three A blocks ended OK");
  check_join_cut_short(bench, host, late, mcs::kJobAborted);
}

namespace {

// reset once reads of the given range and writes are in flight, with a register read and a doorbell
// waiting from the first cycle after release, then a clean join job
void reset_in_phase(Bench& bench, bool b_phase) {
  mcs::ArchivePair pair = long_pair(bench);
  pair.a.store(bench.memory);
  pair.b.store(bench.memory);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  b.asof_limit = 20000;
  const mcs::Archive& watched = b_phase ? pair.b : pair.a;
  {
    Host busy(bench);
    start(bench, busy);
    random_traffic(bench, 0.2);
    mcs::Job job = job_for(pair.a, 0x7b40);
    prepare_area(busy, job);
    const JobRun& run = busy.submit_join(job, b, mcs::Faults(), false);

    // the phase as the read port shows it: the B descriptor, then B's archive, then A's archive or the list
    unsigned reads = 0;
    bool b_descriptor = false;
    unsigned b_reads = 0;
    bool a_started = false;
    bench.axi.on_read = [&](uint64_t addr, unsigned, uint64_t) {
      if (addr >= payload_low(watched) && addr < window_end(watched)) ++reads;
      if (addr >= run.job.join_addr && addr < run.job.join_addr + mcs::kDescriptorBytes) b_descriptor = true;
      if (b_descriptor && in_archive(pair.b, addr)) ++b_reads;
      if (in_archive(pair.a, addr) || (addr >= run.b.join_base && addr < run.b.join_base + run.b.join_size)) {
        a_started = true;
      }
    };
    uint64_t completions = bench.writes.completion_writes();
    busy.ring_doorbell();
    bench.wait([&] { return reads >= 3 && bench.axi.writes_outstanding() > 0; }, 400000,
               "reads and writes of the phase in flight");
    bench.axi.on_read = nullptr;

    unsigned a_unsettled = 0;
    for (uint32_t block = 0; block < run.job.block_count; ++block) {
      a_unsettled += bench.writes.status_writes(run.job.status_addr + block) == 0;
    }
    bool running = bench.writes.completion_writes() == completions;
    std::printf("reset in the %s phase at cycle %llu with %u reads and %u writes outstanding, B descriptor %s, "
                "%u B reads, A phase %s, %u A blocks without status\n",
                b_phase ? "B" : "A", (unsigned long long)bench.cycle(), bench.axi.reads_outstanding(),
                bench.axi.writes_outstanding(), b_descriptor ? "read" : "not read", b_reads,
                a_started ? "started" : "not started", a_unsettled);
    if (running && b_descriptor && b_reads > 0 && !a_started) cover("join_reset_b_phase");
    if (running && a_started && a_unsettled > 0) cover("join_reset_a_phase");
    bench.post(reg::kIrqEnable, 7);
    bench.assert_reset();
    bench.tick(5);
    bench.release_reset();
  }
  bench.lite.random_timing = false;
  uint64_t released = bench.cycle();
  auto identity = bench.lite.start_read(reg::kId);
  auto doorbell = bench.post(reg::kSqTail, 1);
  bench.wait([&] { return identity->done && doorbell->done; }, 1000, "first accesses after reset");
  std::printf("read taken %llu and doorbell %llu cycles after release\n",
              (unsigned long long)(identity->accept_cycle - released),
              (unsigned long long)(doorbell->accept_cycle - released));
  bench.checks.equal(identity->data, 0x4553434d, "ID read in the first cycle out of reset");
  bench.checks.equal(doorbell->response, 0, "doorbell write response");
  bench.checks.equal(bench.read(reg::kSqHead), 0, "SQ_HEAD cleared by reset");
  bench.checks.equal(bench.read(reg::kCqTail), 0, "CQ_TAIL cleared by reset");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS cleared by reset");

  // the doorbell from the first cycle starts a join job once the engine is enabled
  random_traffic(bench, 0.0);
  bench.writes.clear();
  bench.writes.clear_status_counts();
  Layout layout;
  layout.sq_base = 0;
  layout.job_area = 0x48000000;
  Host fresh(bench, layout);
  fresh.configure(reg::kIrqCompletion, false);
  mcs::Job again = job_for(pair.a, 0x7b41);
  prepare_area(fresh, again);
  JobRun& run = fresh.submit_join(again, b, mcs::Faults(), false);
  bench.write(reg::kCtrl, 1);
  finish(fresh, run);
}

}  // namespace

TB_TEST(join_reset_b) { reset_in_phase(bench, true); }

TB_TEST(join_reset_a) { reset_in_phase(bench, false); }

TB_TEST(join_abort_policy_a) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // a decoder flag in A block 3
  mcs::Archive a = archive_a(a_chain(10000, 6, 20));
  break_block_crc(a, 3);
  mcs::Archive b = pulse_archive(9900, 11300, 10);
  store_pair(bench, a, b);
  mcs::Job job = job_for(a, 0x7b50);
  job.abort_on_error = true;
  JobRun& run = submit_join_job(host, job, b_equal(b, 1, 0));
  construction(bench, run.expected.completion_code == mcs::kJobPolicyAborted && run.expected.status[3] == mcs::kStatusCrcMismatch,
               "A block 3 flagged under the abort policy");
  finish(host, run);

  // a directory-pass flag in A block 4
  mcs::Archive a_dir = archive_a(a_chain(10000, 6, 20), true, 0x300000);
  a_dir.headers[4].tag ^= 1;
  reseal(a_dir, 4);
  a_dir.store(bench.memory);
  mcs::Job dir_job = job_for(a_dir, 0x7b51);
  dir_job.abort_on_error = true;
  JobRun& dir = submit_join_job(host, dir_job, b_equal(b, 1, 0));
  construction(bench, dir.expected.status[4] == mcs::kStatusWrongTag, "A block 4 WRONG_TAG");
  finish(host, dir);
}

TB_TEST(join_abort_policy_b) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // B block 2 flagged by its crc, then a B block with a wrong tag, both under the abort policy
  mcs::Archive a = archive_a(a_chain(10000, 4, 20));
  std::vector<BlockPlan> b_plans;
  for (int k = 0; k < 5; ++k) b_plans.push_back(plan_at(9900 + 200 * k, pulses(10, 5, 2, 2)));
  mcs::Archive decoder = archive_b(b_plans);
  break_block_crc(decoder, 2);
  mcs::Archive directory = archive_b(b_plans, true, 0x900000);
  directory.headers[3].tag ^= 1;
  reseal(directory, 3);
  store_pair(bench, a, decoder);
  directory.store(bench.memory);

  uint16_t job_id = 0x7b60;
  for (const mcs::Archive* b : {&decoder, &directory}) {
    mcs::Job job = job_for(a, job_id++);
    job.abort_on_error = true;
    JobRun& run = submit_join_job(host, job, b_equal(*b, 1, 0));
    construction(bench, run.expected.completion_code == mcs::kJobPolicyAborted && run.expected.b_phase_ended,
                 "a flagged B block ends the job before the A phase");
    finish(host, run);
  }
}

TB_TEST(join_buckets) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::ArchivePair pair = mcs::make_archive_pair(pair_spec(bench.random, true, 6, 512), bench.random.next());
  store_pair(bench, pair.a, pair.b);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  b.asof_limit = 3000;
  uint64_t first = pair.a.headers.front().base_time;
  uint64_t span = mcs::archive_end(pair.a) - first;

  uint16_t job_id = 0x7b70;
  for (uint32_t buckets : {64u, 1024u}) {
    mcs::Job job = job_for(pair.a, job_id++);
    middle_value_term(job, pair.a);
    job.bucket_count = uint16_t(buckets);
    job.bucket_origin = first - span / 20;
    job.bucket_width = std::max<uint64_t>(1, span / buckets);
    JobRun& run = submit_join_job(host, job, b);
    unsigned filled = 0;
    for (const mcs::Bucket& bucket : run.expected.buckets) filled += bucket.count != 0;
    std::printf("%u of %u buckets hold matches inside windows\n", filled, buckets);
    construction(bench, filled > 2, "buckets hold matches");
    finish(host, run);
  }
}

TB_TEST(join_then_plain) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::ArchivePair pair = mcs::make_archive_pair(pair_spec(bench.random, false, 5, 512), bench.random.next());
  store_pair(bench, pair.a, pair.b);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);

  // plain, join and plain jobs queued behind one doorbell, then a join and a plain job
  for (int i = 0; i < 5; ++i) {
    mcs::Job job = job_for(pair.a, uint16_t(0x7b80 + i));
    middle_value_term(job, pair.a);
    prepare_area(host, job);
    if (i % 2) {
      host.submit_join(job, b, mcs::Faults(), false);
    } else {
      host.submit(job, mcs::Faults(), false);
    }
    if (i == 2 || i == 4) host.ring_doorbell();
  }
  host.wait_all();
  for (JobRun& run : host.runs) {
    std::printf("%s\n", describe(run.completion).c_str());
    check_run(host, run);
  }
  bool plain_after_join = host.runs[2].done && host.runs[2].completion.code == mcs::kJobOk &&
                          host.runs[1].completion.code == mcs::kJobOk;
  if (plain_after_join) cover("join_then_plain");
}

TB_TEST(join_descriptor_errors) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::Archive a = archive_a(a_chain(1000, 2, 8));
  mcs::Archive b = archive_b({plan_at(990, pulses(10, 4, 2, 2))});
  store_pair(bench, a, b);
  mcs::JoinDescriptor good = b_equal(b, 1, 0);

  struct Case {
    const char* rule;
    void (*edit)(mcs::JoinDescriptor&);
    bool valid;
  };
  const Case cases[] = {
      {"bytes 0x00-0x01", [](mcs::JoinDescriptor& d) { d.zero0 = 0x8000; }, false},
      {"bytes 0x24-0x25", [](mcs::JoinDescriptor& d) { d.zero24 = 0x0100; }, false},
      {"bytes 0x48-0x4f", [](mcs::JoinDescriptor& d) { d.zero48 = 0x80; }, false},
      {"flag bit 2", [](mcs::JoinDescriptor& d) { d.reserved_flags = 0x01; }, false},
      {"flag bit 7", [](mcs::JoinDescriptor& d) { d.reserved_flags = 0x20; }, false},
      {"version 0", [](mcs::JoinDescriptor& d) { d.version = 0; }, false},
      {"version 2", [](mcs::JoinDescriptor& d) { d.version = 2; }, false},
      {"block count 0", [](mcs::JoinDescriptor& d) { d.block_count = 0; }, false},
      {"block count 65537", [](mcs::JoinDescriptor& d) { d.block_count = 65537; }, false},
      {"term count 9", [](mcs::JoinDescriptor& d) { d.term_count = 9; }, false},
      {"product count 0", [](mcs::JoinDescriptor& d) { d.product_count = 0; }, false},
      {"product count 9", [](mcs::JoinDescriptor& d) { d.product_count = 9; }, false},
      {"used term kind 3", [](mcs::JoinDescriptor& d) { d.terms[0].kind = 3; }, false},
      {"quality bound 256",
       [](mcs::JoinDescriptor& d) { d.terms[0].kind = mcs::kTermQuality; d.terms[0].low = 0; d.terms[0].high = 256; },
       false},
      {"product uses a term past the count", [](mcs::JoinDescriptor& d) { d.products[0].use_mask |= 0x2; }, false},
      {"product negates a term past the count", [](mcs::JoinDescriptor& d) { d.products[0].negate_mask |= 0x80; }, false},
      {"window base unaligned", [](mcs::JoinDescriptor& d) { d.window_base += 16; }, false},
      {"window size 0", [](mcs::JoinDescriptor& d) { d.window_size = 0; }, false},
      {"window passes 2^64", [](mcs::JoinDescriptor& d) { d.window_size = ~uint64_t(0) - 0x1000; }, false},
      {"directory unaligned", [](mcs::JoinDescriptor& d) { d.directory_addr += 32; }, false},
      {"directory before the window", [](mcs::JoinDescriptor& d) { d.window_base += 64; d.window_size -= 64; }, false},
      {"directory past the window", [](mcs::JoinDescriptor& d) { d.window_size = 32; }, false},
      {"join base unaligned", [](mcs::JoinDescriptor& d) { d.join_base += 16; }, false},
      {"join size 0", [](mcs::JoinDescriptor& d) { d.join_size = 0; }, false},
      {"join size not a multiple of 16", [](mcs::JoinDescriptor& d) { d.join_size += 8; }, false},
      {"join area passes 2^64",
       [](mcs::JoinDescriptor& d) { d.join_base = ~uint64_t(0) - 0x3f; d.join_size = 0x60; }, false},
      // near misses that must run
      {"unused term kind 3", [](mcs::JoinDescriptor& d) { d.terms[3].kind = 3; }, true},
      {"join area of one window", [](mcs::JoinDescriptor& d) { d.join_size = 16; }, true},
      {"as-of limit of all ones", [](mcs::JoinDescriptor& d) { d.asof_limit = ~uint64_t(0); }, true},
  };
  uint16_t job_id = 0x7c00;
  for (const Case& test : cases) {
    mcs::JoinDescriptor d = good;
    d.join_base = host.next_job_area(mcs::kWindowBytes * 64);
    d.join_size = mcs::kWindowBytes * 64;
    test.edit(d);
    construction(bench, mcs::join_descriptor_valid(d) == test.valid, std::string("validity of '") + test.rule + "'");
    mcs::Job job = job_for(a, job_id++);
    prepare_area(host, job);
    JobRun& run = host.submit_join(job, d);
    host.wait_done(run);
    std::printf("%-40s %s\n", test.rule, describe(run.completion).c_str());
    if (!test.valid) {
      bench.checks.equal(run.completion.code, mcs::kJobDescriptorError, format("'%s' completion code", test.rule));
      bench.checks.equal(run.completion.block_count, job.block_count, format("'%s' block count", test.rule));
    }
    check_run(host, run);
  }

  // the B descriptor's address: zero, 128-byte aligned, and the join flag clear with an address set
  for (uint64_t address : {uint64_t(0), host.next_job_area(512) + 128}) {
    mcs::Job job = job_for(a, job_id++);
    prepare_area(host, job);
    job.join = true;
    job.join_addr = address;
    JobRun& run = host.submit_join(job, good, mcs::Faults(), true, true);
    host.wait_done(run);
    std::printf("B descriptor at 0x%llx: %s\n", (unsigned long long)address, describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, mcs::kJobDescriptorError, "B descriptor address completion code");
    check_run(host, run);
  }
  mcs::Job plain = job_for(a, job_id++);
  prepare_area(host, plain);
  plain.join_addr = host.next_job_area(mcs::kDescriptorBytes);
  JobRun& ignored = host.submit_join(plain, good, mcs::Faults(), true, true);
  finish(host, ignored);

  // a read error on the last beat of the B descriptor, then the ring size check after both validations
  mcs::Job unreadable = job_for(a, job_id++);
  prepare_area(host, unreadable);
  unreadable.join = true;
  unreadable.join_addr = host.next_job_area(mcs::kDescriptorBytes);
  mcs::Faults faults;
  faults.bad_beats.insert(unreadable.join_addr + 0xe0);
  bench.axi.options.read_errors = faults.bad_beats;
  JobRun& read_error = host.submit_join(unreadable, good, faults, true, true);
  host.wait_done(read_error);
  bench.axi.options.read_errors.clear();
  std::printf("B descriptor read error: %s\n", describe(read_error.completion).c_str());
  bench.checks.equal(read_error.completion.code, mcs::kJobReadError, "B descriptor read error code");
  check_run(host, read_error);

  bench.write(reg::kRrSize, 1);
  host.layout.result_size = 1;
  mcs::JoinDescriptor broken = good;
  broken.version = 3;
  for (const mcs::JoinDescriptor* d : {&good, &broken}) {
    mcs::Job job = job_for(a, job_id++);
    prepare_area(host, job);
    JobRun& run = host.submit_join(job, *d);
    host.wait_done(run);
    std::printf("RR_SIZE 1: %s\n", describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, d == &good ? mcs::kJobConfigError : mcs::kJobDescriptorError,
                       "ring size check after both validations");
    check_run(host, run);
  }
}

namespace {

// random terms over an archive, as the random jobs draw them
void random_terms(Random& random, mcs::Job& job, const mcs::Archive& archive) {
  const mcs::Header& first = archive.headers.front();
  const mcs::Header& last = archive.headers.back();
  job.term_count = uint8_t(random.range(1, 4));
  for (unsigned t = 0; t < job.term_count; ++t) {
    mcs::Term& term = job.terms[t];
    term.kind = random.chance(0.7) ? uint8_t(mcs::kTermValue) : uint8_t(random.below(3));
    if (term.kind == mcs::kTermValue) {
      const mcs::Header& h = archive.headers[random.below(archive.headers.size())];
      uint32_t low = h.min_value;
      uint32_t high = archive.headers[random.below(archive.headers.size())].max_value;
      if (mcs::value_key(archive.value_int, low) > mcs::value_key(archive.value_int, high)) std::swap(low, high);
      term.low = low;
      term.high = high;
    } else if (term.kind == mcs::kTermTime) {
      uint64_t span = last.base_time - first.base_time + 1;
      term.low = first.base_time + random.below(span);
      term.high = term.low + random.below(span);
    } else {
      term.low = random.below(200);
      term.high = term.low + random.below(256 - term.low);
    }
  }
  job.product_count = uint8_t(random.range(1, 2));
  for (unsigned p = 0; p < job.product_count; ++p) {
    uint8_t all = uint8_t((1u << job.term_count) - 1);
    job.products[p].use_mask = uint8_t(random.next()) & all;
    job.products[p].negate_mask = uint8_t(random.next()) & job.products[p].use_mask & 0x1;
  }
  job.nan_ordered = random.chance(0.5);
}

void copy_terms(const mcs::Job& from, mcs::JoinDescriptor& to) {
  to.term_count = from.term_count;
  to.product_count = from.product_count;
  for (int i = 0; i < 8; ++i) {
    to.terms[i] = from.terms[i];
    to.products[i] = from.products[i];
  }
  to.nan_ordered = from.nan_ordered;
}

}  // namespace

TB_TEST(join_random) {
  Host host(bench);
  start(bench, host);
  random_traffic(bench, 0.1 + bench.random.below(30) / 100.0);
  bench.axi.options.read_latency = uint32_t(bench.random.range(20, 300));
  bench.set_watchdog(40000);
  Random& random = bench.random;

  uint16_t job_id = 0x7d00;
  for (unsigned round = 0; round < 2; ++round) {
    unsigned jobs = round == 0 ? 2 : 1;
    for (unsigned i = 0; i < jobs; ++i) {
      mcs::PairSpec spec = pair_spec(random, random.chance(0.5), uint32_t(random.range(4, 10)),
                                     uint32_t(random.range(256, 1024)));
      spec.a.window_base = spec.a.directory_addr = 0x1000000 * (1 + i);
      spec.b.window_base = spec.b.directory_addr = 0x1000000 * (1 + i) + 0x800000;
      spec.a.step_change_probability = random.below(15) / 100.0;
      spec.b.quality_change_probability = random.below(15) / 100.0;
      spec.b.special_value_probability = spec.b.value_int ? 0.0 : 0.03;
      mcs::ArchivePair pair = mcs::make_archive_pair(spec, random.next());
      bool fuzz_a = random.chance(0.4);
      bool fuzz_b = random.chance(0.5);
      if (fuzz_a) mcs::fuzz_archive(pair.a, 0.15, random.chance(0.6), random.next());
      if (fuzz_b) mcs::fuzz_archive(pair.b, 0.15, random.chance(0.6), random.next());
      store_pair(bench, pair.a, pair.b);

      mcs::Job job = job_for(pair.a, job_id++);
      random_terms(random, job, pair.a);
      job.abort_on_error = random.chance(0.2);
      if (random.chance(0.5)) {
        job.bucket_count = uint16_t(random.range(1, 256));
        job.bucket_origin = pair.a.headers.front().base_time;
        job.bucket_width = std::max<uint64_t>(1, (mcs::archive_end(pair.a) - job.bucket_origin) / job.bucket_count);
      }
      mcs::Job b_terms;
      random_terms(random, b_terms, pair.b);
      mcs::JoinDescriptor b = join_descriptor_for(pair.b);
      copy_terms(b_terms, b);
      const uint64_t limits[] = {0, random.range(1, 5000), random.range(5000, 1000000), kNoLimit};
      b.asof_limit = limits[random.below(4)];
      if (random.chance(0.15)) b.join_size = mcs::kWindowBytes * random.range(1, 8);
      prepare_area(host, job);
      JobRun& run = host.submit_join(job, b, mcs::Faults(), false);
      std::printf("job %u: A %zu blocks%s, B %zu %s blocks%s, limit %llu, %u windows in an area of %llu, %s policy, "
                  "%u buckets\n",
                  job.job_id, pair.a.headers.size(), fuzz_a ? " fuzzed" : "", pair.b.headers.size(),
                  pair.b.value_int ? "integer" : "binary32", fuzz_b ? " fuzzed" : "",
                  (unsigned long long)b.asof_limit, run.expected.windows_written,
                  (unsigned long long)(b.join_size / mcs::kWindowBytes), job.abort_on_error ? "abort" : "skip",
                  job.bucket_count);
    }
    host.ring_doorbell();
    host.wait_all(4000000);
  }
  for (JobRun& run : host.runs) {
    std::printf("%s\n", describe(run.completion).c_str());
    check_run(host, run);
  }
}

TB_TEST(join_fuzz_b) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  mcs::PairSpec spec = pair_spec(bench.random, true, 6, 512);
  spec.b.blocks = 60;
  spec.b.mean_payload_bytes = 160;
  mcs::ArchivePair pair = mcs::make_archive_pair(spec, bench.random.next());
  std::vector<mcs::FuzzCase> cases = mcs::fuzz_archive(pair.b, 0.3, bench.random.chance(0.5), bench.random.next());
  store_pair(bench, pair.a, pair.b);
  mcs::JoinDescriptor b = join_descriptor_for(pair.b);
  b_middle_term(b, pair.b);
  b.asof_limit = 2000;

  JobRun& run = submit_join_job(host, job_for(pair.a, 0x7e00), b);
  std::printf("%zu faults in %zu B blocks, %u flagged by the model\n", cases.size(), pair.b.headers.size(),
              run.expected.b_blocks_flagged);
  construction(bench, run.expected.b_blocks_flagged > 2, "flagged B blocks");
  finish(host, run);

  // every window starts at a matching sample of a B block the engine ended OK, or at the end of the
  // window before it, so a flagged block starts none
  mcs::Job b_job = mcs::join_b_job(run.job, run.b);
  std::vector<uint64_t> starts;
  for (const std::vector<mcs::DecodedSample>& samples : ok_samples(bench, pair.b, run.b.status_addr, pair.b.value_int)) {
    for (const mcs::DecodedSample& sample : samples) {
      if (mcs::sample_matches(b_job, sample.value, sample.time, sample.quality)) starts.push_back(sample.time);
    }
  }
  std::sort(starts.begin(), starts.end());
  std::vector<mcs::Window> windows = host.read_windows(run);
  unsigned orphans = 0;
  for (size_t i = 0; i < windows.size(); ++i) {
    bool clipped = i > 0 && windows[i].start == windows[i - 1].end;
    if (!clipped && !std::binary_search(starts.begin(), starts.end(), windows[i].start)) ++orphans;
  }
  bench.checks.equal(orphans, 0, "windows that no matching sample of an OK B block starts");
}

TB_TEST(join_four_blocks) {
  Host host(bench);
  start(bench, host);
  bench.set_watchdog(100000);
  bench.axi.options.read_latency = 700;
  bench.axi.options.latency_jitter = 100;
  LaneMeter lanes;
  lanes.attach(bench);

  // many A blocks behind slow memory, inside one long window
  mcs::ArchiveSpec spec;
  spec.blocks = 48;
  spec.mean_payload_bytes = 1536;
  spec.value_int = true;
  spec.window_base = spec.directory_addr = kWindowA;
  mcs::Archive a = store_archive(bench, spec, bench.random.next());
  mcs::Archive b = archive_b({plan_at(a.headers.front().base_time, {mcs::run_segment(1, 3), mcs::end_segment()}),
                              plan_at(a.headers.front().base_time + 3, {mcs::run_segment(2, 1), mcs::end_segment()})});
  b.store(bench.memory);
  mcs::JoinDescriptor descriptor = join_descriptor_for(b);
  add_b_term(descriptor, mcs::kTermValue, 1, 2);
  mcs::Job job = job_for(a, 0x7e10);
  middle_value_term(job, a);
  JobRun& run = submit_join_job(host, job, descriptor);
  construction(bench, run.expected.windows_written == 1 && run.expected.blocks_pruned < 8, "one window over A");

  uint32_t every = MCS_TB_LANES >= 32 ? ~0u : (1u << MCS_TB_LANES) - 1;
  bool full = false;
  try {
    bench.wait([&] { return (bench.lanes_full() & every) == every || run.done || bench.irq(); }, 2000000,
               "every lane full");
    full = (bench.lanes_full() & every) == every;
  } catch (const Abandon&) {
    host.dump(run);
    throw;
  }
  bench.checks.check(full, "every lane held four blocks during the A phase");
  if (full) cover("join_four_blocks");
  finish(host, run);
  bench.on_cycle = nullptr;
  lanes.print("join four blocks");
}

// a random pair with faults in both tags under backpressure, where a long A block at the head of the
// commit order holds every lane's credits while the short blocks behind it arrive
TB_TEST(join_random_four_blocks) {
  Host host(bench);
  start(bench, host);
  Random& random = bench.random;
  random_traffic(bench, 0.05 + random.below(10) / 100.0);
  bench.axi.options.read_latency = 200;
  bench.axi.options.latency_jitter = 32;
  bench.set_watchdog(60000);
  LaneMeter lanes;
  lanes.attach(bench);

  // redrawn until a block of 16 KiB or more has 32 blocks behind it and ends OK
  const uint32_t behind = 4 * MCS_TB_LANES;
  mcs::ArchivePair pair;
  mcs::Job job;
  mcs::JoinDescriptor b;
  size_t a_faults = 0, b_faults = 0;
  uint32_t head = 0;
  for (int attempt = 0;; ++attempt) {
    if (attempt == 40) {
      construction(bench, false, "a pair with a long A block ahead of short ones");
      return;
    }
    mcs::PairSpec spec = pair_spec(random, true, uint32_t(random.range(48, 64)), uint32_t(random.range(192, 384)));
    spec.a.large_block_probability = 0.03;
    spec.a.window_base = spec.a.directory_addr = 0x1000000;
    spec.b.window_base = spec.b.directory_addr = 0x4000000;
    spec.b.blocks = 2 * spec.a.blocks;
    spec.b.mean_payload_bytes = 256;
    spec.b_gap_probability = 0.05;
    pair = mcs::make_archive_pair(spec, random.next());
    head = ~0u;
    for (uint32_t k = 0; k + behind < pair.a.headers.size() && head == ~0u; ++k) {
      if (pair.a.headers[k].payload_length >= 16384) head = k;
    }
    if (head == ~0u) continue;
    a_faults = mcs::fuzz_archive(pair.a, 0.08, random.chance(0.5), random.next()).size();
    b_faults = mcs::fuzz_archive(pair.b, 0.15, random.chance(0.5), random.next()).size();
    store_pair(bench, pair.a, pair.b);

    // every value of A, so that windows alone decide which blocks are decoded
    job = job_for(pair.a, 0x7e20);
    add_term(job, mcs::kTermValue, 0x80000000u, 0x7fffffffu);
    if (random.chance(0.5)) {
      job.bucket_count = uint16_t(random.range(16, 256));
      job.bucket_origin = pair.a.headers.front().base_time;
      job.bucket_width = std::max<uint64_t>(1, (mcs::archive_end(pair.a) - job.bucket_origin) / job.bucket_count);
    }
    b = join_descriptor_for(pair.b, 1 << 14);
    add_b_term(b, mcs::kTermQuality, 0, uint32_t(random.range(200, 240)));
    b.asof_limit = random.chance(0.5) ? random.range(5000, 100000) : kNoLimit;
    mcs::Expected trial = preview(bench, job, b);
    uint32_t decoded = 0;
    for (uint32_t k = head + 1; k < trial.status.size(); ++k) decoded += trial.status[k] != mcs::kStatusPruned;
    if (trial.completion_code == mcs::kJobOk && trial.status[head] == mcs::kStatusOk && decoded >= behind &&
        trial.blocks_flagged > 0 && trial.b_blocks_flagged > 0) {
      break;
    }
  }
  JobRun& run = submit_join_job(host, job, b);

  // the A phase starts once every B block has its status
  uint64_t a_phase_full = 0;
  uint32_t b_statuses = 0;
  auto metered = bench.on_cycle;
  bench.on_cycle = [&](uint64_t cycle) {
    metered(cycle);
    while (b_statuses < run.b.block_count && bench.writes.status_writes(run.b.status_addr + b_statuses)) ++b_statuses;
    uint32_t every = MCS_TB_LANES >= 32 ? ~0u : (1u << MCS_TB_LANES) - 1;
    if (b_statuses == run.b.block_count && (bench.lanes_full() & every) == every) ++a_phase_full;
  };
  std::printf("A %zu blocks with %zu faults and block %u of %u bytes, B %zu blocks with %zu faults, %u windows, "
              "%u A and %u B blocks flagged, %u A blocks pruned\n",
              pair.a.headers.size(), a_faults, head, pair.a.headers[head].payload_length, pair.b.headers.size(),
              b_faults, run.expected.windows_written, run.expected.blocks_flagged, run.expected.b_blocks_flagged,
              run.expected.blocks_pruned);
  finish(host, run);
  bench.on_cycle = nullptr;
  lanes.print("join random four blocks");
  std::printf("every lane full for %llu cycles, %llu of them in the A phase\n", (unsigned long long)lanes.all_full,
              (unsigned long long)a_phase_full);
  bench.checks.check(a_phase_full > 0, "every lane held four blocks at once in the A phase");
  if (a_phase_full > 0) cover("join_four_blocks");
}

namespace {

// one matching sample inside each block, chained from base in steps of 10
std::vector<BlockPlan> inner_matches(uint64_t base, unsigned blocks) {
  std::vector<BlockPlan> plans;
  for (unsigned k = 0; k < blocks; ++k) {
    plans.push_back(plan_at(base, {mcs::step_segment(10), mcs::run_segment(0, 1), mcs::run_segment(1, 1),
                                   mcs::run_segment(-1, 1), mcs::end_segment()}));
    base = block_end(plans.back());
  }
  return plans;
}

// a block that the zone map keeps but whose samples, 0 and 2, never equal 1
BlockPlan no_match(uint64_t base) {
  return plan_at(base, {mcs::step_segment(10), mcs::run_segment(0, 2), mcs::run_segment(2, 1), mcs::end_segment()});
}

uint64_t timed(Bench& bench, Host& host, JobRun& run, uint64_t start) {
  finish(host, run);
  uint64_t cycles = bench.cycle() - start;
  std::printf("job %u took %llu cycles from doorbell to completion\n", run.job.job_id, (unsigned long long)cycles);
  return cycles;
}

}  // namespace

// JR-1 of the join review
TB_TEST(join_overflow_open_window) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // room for one window; B block 0 holds two intervals, the second open at its last sample, and
  // block 1 follows at its hold end with a first sample that fails and a later one that matches
  auto b_plans = [] {
    return std::vector<BlockPlan>{
        plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 2), mcs::run_segment(-1, 2), mcs::run_segment(1, 2),
                       mcs::end_segment()}),
        plan_at(1060, {mcs::step_segment(10), mcs::run_segment(0, 2), mcs::run_segment(1, 2), mcs::end_segment()})};
  };
  mcs::Archive a = archive_a(a_chain(1000, 2, 20));
  mcs::Archive b = archive_b(b_plans());
  store_pair(bench, a, b);
  mcs::JoinDescriptor one = b_equal(b, 1, 0);
  one.join_size = mcs::kWindowBytes;
  JobRun& skip = submit_join_job(host, job_for(a, 0x7e30), one);
  construction(bench, skip.expected.completion_code == mcs::kJobJoinOverflow && skip.expected.overflow_block == 1 &&
                          skip.expected.b_status[1] == mcs::kStatusOk,
               "the overflow is final when block 1 gets its status");
  finish(host, skip);

  // block 1 flagged under the abort policy is the writing block all the same
  mcs::Archive flagged = archive_b(b_plans(), true, 0x900000);
  break_block_crc(flagged, 1);
  flagged.store(bench.memory);
  mcs::JoinDescriptor one_flagged = b_equal(flagged, 1, 0);
  one_flagged.join_size = mcs::kWindowBytes;
  mcs::Job strict = job_for(a, 0x7e31);
  strict.abort_on_error = true;
  JobRun& policy = submit_join_job(host, strict, one_flagged);
  construction(bench, policy.expected.completion_code == mcs::kJobPolicyAborted &&
                          policy.expected.b_status[1] == mcs::kStatusCrcMismatch && policy.expected.overflow_block == 1,
               "block 1 flagged and its rewind writes the window");
  finish(host, policy);
}

// JR-2 of the join review
TB_TEST(join_overflow_next_final) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // the second window is written while block 2 streams; block 3 fails the candidate pass, because its
  // range changes between the passes, and block 4 holds no record
  std::vector<BlockPlan> plans = inner_matches(1000, 4);
  plans.push_back(no_match(block_end(plans.back())));
  mcs::Archive a = archive_a(a_chain(1000, 2, 20));
  mcs::Archive b = archive_b(plans);
  store_pair(bench, a, b);
  mcs::Memory changed = bench.memory;
  mcs::Archive edited = b;
  edited.headers[3].min_value = edited.headers[3].max_value = 5;
  reseal(edited, 3);
  uint8_t entry[mcs::kHeaderBytes];
  mcs::write_header(entry, edited.headers[3]);
  changed.write(b.directory_addr + 3 * mcs::kHeaderBytes, mcs::kHeaderBytes, entry);
  mcs::Faults faults;
  faults.reread_memory = &changed;
  bench.axi.options.reread_memory = &changed;

  mcs::JoinDescriptor one = b_equal(b, 1, 0);
  one.join_size = mcs::kWindowBytes;
  JobRun& run = submit_join_job(host, job_for(a, 0x7e40), one, faults);
  const std::vector<uint8_t> want = {mcs::kStatusOk, mcs::kStatusOk, mcs::kStatusOk, mcs::kStatusAborted,
                                     mcs::kStatusAborted};
  construction(bench, run.expected.completion_code == mcs::kJobJoinOverflow && run.expected.overflow_block == 2 &&
                          run.expected.b_status == want && run.expected.b_unspecified_blocks.empty(),
               "blocks 3 and 4 ABORTED after the overflow at block 2");
  finish(host, run);
  bench.axi.options.reread_memory = nullptr;
}

// JR-3 of the join review
TB_TEST(join_list_error_last_beat) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // 36 A blocks of value 5 but block 34, whose value 50 prunes it, so block 33 is settled by a window
  // inside block 34's span; the last block's only window is the list's last and lies alone in its beat
  std::vector<BlockPlan> a_plans;
  uint64_t base = 10000;
  for (unsigned k = 0; k < 36; ++k) {
    a_plans.push_back(plan_at(base, {mcs::step_segment(10), mcs::run_segment(k == 34 ? 50 : 5, 20), mcs::end_segment()}));
    base = block_end(a_plans.back());
  }
  uint64_t pruned_base = a_plans[34].base_time;
  uint64_t last_base = a_plans[35].base_time;
  mcs::Archive a = archive_a(a_plans);
  mcs::Job job = job_for(a, 0);
  add_term(job, mcs::kTermValue, 0, 10);

  mcs::Archive b;
  mcs::Expected trial;
  for (unsigned pairs : {170u, 171u}) {
    b = archive_b({plan_at(9900, pulses(10, pairs, 2, 2)),
                   plan_at(pruned_base + 50, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::run_segment(-1, 1),
                                              mcs::end_segment()}),
                   plan_at(last_base + 50, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::end_segment()})});
    store_pair(bench, a, b);
    trial = preview(bench, job, b_equal(b, 1, 0));
    if (trial.windows_written % 2 == 1) break;
  }
  construction(bench, trial.windows_written % 2 == 1, "a list of an odd number of windows");

  // the failing beat returns at once, and then only after every earlier candidate has committed
  unsigned last_beat = (trial.windows_written - 1) / 2;
  MemoryOptions& options = bench.axi.options;
  uint16_t job_id = 0x7e50;
  for (uint64_t hold : {uint64_t(0), uint64_t(3000)}) {
    mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
    descriptor.join_base = host.next_job_area(descriptor.join_size);
    uint64_t beat = descriptor.join_base + 32ull * last_beat;
    mcs::Faults faults;
    faults.bad_beats.insert(beat);
    options.read_errors = faults.bad_beats;
    options.hold_low = beat;
    options.hold_high = beat + 32;
    options.hold_cycles = hold;
    job.job_id = job_id++;
    JobRun& run = submit_join_job(host, job, descriptor, faults);
    unsigned aborted = unsigned(std::count(run.expected.status.begin(), run.expected.status.end(), mcs::kStatusAborted));
    construction(bench, run.expected.completion_code == mcs::kJobWindowReadError && aborted == 1 &&
                            run.expected.status[34] == mcs::kStatusPruned &&
                            run.expected.status[35] == mcs::kStatusAborted,
                 "only the last A block is left unsettled");
    std::printf("%u windows, beat %u fails after %llu cycles, %u A block ABORTED\n", trial.windows_written, last_beat,
                (unsigned long long)hold, aborted);
    finish(host, run);
  }
  options.read_errors.clear();
  options.hold_cycles = 0;
}

// JR-4 of the join review
TB_TEST(join_wide_range) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);
  bench.set_watchdog(200000);

  // A blocks of step 1,000 with a bad header CRC on block 5, so block 4 has no next bound and its
  // range runs to the end of a list of a few thousand windows, which also runs past A's last sample
  std::vector<BlockPlan> a_plans;
  uint64_t base = 100000;
  for (unsigned k = 0; k < 10; ++k) {
    a_plans.push_back(plan_at(base, {mcs::step_segment(1000), mcs::run_segment(3, 10), mcs::run_segment(1, 10),
                                     mcs::end_segment()}));
    base = block_end(a_plans.back());
  }
  mcs::Archive a = archive_a(a_plans);
  mcs::Archive b = archive_b({plan_at(99000, pulses(10, 2600, 2, 2)), plan_at(203000, pulses(10, 2600, 2, 2))});
  store_pair(bench, a, b);
  bench.memory.write_u8(a.directory_addr + 5 * mcs::kHeaderBytes + 0x1d,
                        bench.memory.read_u8(a.directory_addr + 5 * mcs::kHeaderBytes + 0x1d) ^ 0x04);

  mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
  descriptor.join_size = 8192 * mcs::kWindowBytes;
  uint64_t start_cycle = bench.cycle();
  JobRun& clean = submit_join_job(host, job_for(a, 0x7e60), descriptor);
  construction(bench, clean.expected.status[5] == mcs::kStatusHeaderCrc && clean.expected.windows_written > 4000,
               "block 4 without a next bound before a list of thousands of windows");
  std::printf("%u windows, A block 4 uses windows to %llu of a range to the end\n", clean.expected.windows_written,
              (unsigned long long)a_plans[4].base_time + 20000);
  timed(bench, host, clean, start_cycle);

  // a read error near the list's end lies past every window that A uses
  mcs::JoinDescriptor tail = descriptor;
  tail.join_base = host.next_job_area(tail.join_size);
  mcs::Faults faults;
  faults.bad_beats.insert(tail.join_base + 32ull * ((clean.expected.windows_written - 1) / 2 - 8));
  bench.axi.options.read_errors = faults.bad_beats;
  start_cycle = bench.cycle();
  JobRun& far = submit_join_job(host, job_for(a, 0x7e61), tail, faults);
  construction(bench, far.expected.completion_code == mcs::kJobOk && far.expected.blocks_ok == clean.expected.blocks_ok,
               "a bad beat past the windows used changes nothing");
  timed(bench, host, far, start_cycle);
  bench.axi.options.read_errors.clear();
}

// JR-5 of the join review
TB_TEST(join_abort_between_overflow) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // six windows fit; the seventh is open at block 0's last sample and block 1 holds no record, so the
  // overflow is found at the end of the B phase, and slow write responses keep the A phase back
  std::vector<mcs::Segment> segments = pulses(10, 6, 2, 2);
  segments.insert(segments.end() - 1, mcs::run_segment(1, 2));
  mcs::Archive a = archive_a(a_chain(1000, 2, 20));
  mcs::Archive b = archive_b({plan_at(1000, segments), no_match(1260)});
  store_pair(bench, a, b);
  bench.axi.options.write_latency_min = 1500;
  bench.axi.options.write_latency_max = 1600;

  uint16_t job_id = 0x7e70;
  for (unsigned delay : {40u, 120u, 600u}) {
    mcs::JoinDescriptor six = b_equal(b, 1, 0);
    six.join_size = 6 * mcs::kWindowBytes;
    JobRun& run = submit_join_job(host, job_for(a, job_id++), six);
    construction(bench, run.expected.completion_code == mcs::kJobJoinOverflow && run.expected.overflow_block == ~0u,
                 "the overflow is found at the end of the B phase");
    uint64_t status_addr = run.b.status_addr;
    uint32_t b_blocks = run.b.block_count;
    bench.wait(
        [&] {
          for (uint32_t block = 0; block < b_blocks; ++block) {
            if (!bench.writes.status_writes(status_addr + block)) return false;
          }
          return true;
        },
        400000, "every B status byte written");
    bench.tick(delay);
    abort_join(bench, run);
    host.wait_done(run);
    std::printf("abort %u cycles after the last B status write: %s\n", delay, describe(run.completion).c_str());
    bench.checks.equal(run.completion.code, mcs::kJobJoinOverflow, "an abort between the phases after an overflow");
    check_join_cut_short(bench, host, run, mcs::kJobJoinOverflow);
  }
}

// JR-6 of the join review
TB_TEST(join_b_untrusted_overlap) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  // block 0's last sample at 995 with step 10 matches, and block 1 at 1000 is flagged LAYOUT, so its
  // base is not trusted and the window ends at 1005
  mcs::Archive layout = archive_b({plan_at(975, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::end_segment()}),
                                   plan_at(1000, {mcs::run_segment(0, 5), mcs::end_segment()})});
  layout.headers[1].payload_offset += 32;
  fit_window(layout);
  reseal(layout, 1);
  mcs::Archive a = archive_a({plan_at(990, {mcs::step_segment(5), mcs::run_segment(7, 4), mcs::end_segment()})});
  store_pair(bench, a, layout);
  JobRun& own = submit_join_job(host, job_for(a, 0x7e80), b_equal(layout, 1));
  construction(bench, own.expected.b_status[1] == mcs::kStatusLayout &&
                          own.expected.windows == std::vector<mcs::Window>({{975, 1005}}) &&
                          own.expected.aggregates.count == 3,
               "A at 1000 inside the last sample's own step");
  finish(host, own);

  // block 1 has a bad magic, so block 0's matching last sample at 1090 holds to 1100 inside block 2,
  // whose first samples from 1095 fail; B's predicate holds there all the same
  mcs::Archive overlap = archive_b(
      {plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 10), mcs::end_segment()}),
       plan_at(1200, {mcs::run_segment(1, 1), mcs::end_segment()}),
       plan_at(1095, {mcs::step_segment(1), mcs::run_segment(0, 3), mcs::run_segment(1, 10), mcs::end_segment()})},
      true, 0x900000);
  overlap.store(bench.memory);
  bench.memory.write_u32(overlap.directory_addr + mcs::kHeaderBytes, 0);
  mcs::Archive a_fine =
      archive_a({plan_at(1085, {mcs::step_segment(1), mcs::run_segment(3, 30), mcs::end_segment()})}, true, 0x300000);
  a_fine.store(bench.memory);
  JobRun& both = submit_join_job(host, job_for(a_fine, 0x7e81), b_equal(overlap, 1, 0));
  construction(bench, both.expected.b_status[1] == mcs::kStatusBadMagic &&
                          both.expected.windows == std::vector<mcs::Window>({{1000, 1100}, {1100, 1108}}) &&
                          both.expected.aggregates.count == 23,
               "A from 1095 to 1099 inside block 0's last sample");
  finish(host, both);

  // block 1 steps back and is flagged ORDER, so block 0's base for the hold is not trusted either and
  // its last sample holds for its own step, the limit of 50 not added
  mcs::Archive order = archive_b({plan_at(1000, {mcs::step_segment(10), mcs::run_segment(1, 3), mcs::end_segment()}),
                                  plan_at(900, {mcs::run_segment(0, 5), mcs::end_segment()})},
                                 true, 0xa00000);
  order.store(bench.memory);
  mcs::Archive a_order =
      archive_a({plan_at(1000, {mcs::step_segment(5), mcs::run_segment(7, 20), mcs::end_segment()})}, true, 0x400000);
  a_order.store(bench.memory);
  JobRun& back = submit_join_job(host, job_for(a_order, 0x7e82), b_equal(order, 1, 50));
  construction(bench, back.expected.b_status[1] == mcs::kStatusOrder &&
                          back.expected.windows == std::vector<mcs::Window>({{1000, 1030}}) &&
                          back.expected.aggregates.count == 6,
               "no limit added before an ORDER block");
  finish(host, back);
}

namespace {

constexpr double kClockGhz = 0.36;

// what the port shows of a join job: bytes per structure and the cycle the A phase starts
struct JoinMeter {
  uint64_t directory_bytes = 0, payload_bytes = 0, list_bytes = 0, window_writes = 0;
  // every directory read of both tags, the candidate passes' re-reads included
  uint64_t header_bytes = 0;
  uint64_t a_start = 0, slots_full = 0, no_read = 0, irq_cycle = 0;
  std::vector<bool> a_seen, b_seen;

  // counts the beats of a directory read that no earlier read fetched
  void directory_read(std::vector<bool>& seen, uint64_t offset, unsigned beats) {
    header_bytes += uint64_t(beats) * kBeatBytes;
    for (uint64_t beat = offset / kBeatBytes, end = beat + beats; beat < end && beat < seen.size(); ++beat) {
      if (seen[beat]) continue;
      seen[beat] = true;
      directory_bytes += kBeatBytes;
    }
  }

  void attach(Bench& bench, const mcs::Archive& a, const mcs::Archive& b, const mcs::JoinDescriptor& join) {
    struct Range {
      uint64_t low, bytes;
      bool holds(uint64_t addr) const { return addr >= low && addr - low < bytes; }
    };
    Range list{join.join_base, join.join_size};
    Range a_directory{a.directory_addr, a.headers.size() * mcs::kHeaderBytes};
    Range b_directory{b.directory_addr, b.headers.size() * mcs::kHeaderBytes};
    Range a_window{a.window_base, a.window_size};
    Range b_window{b.window_base, b.window_size};
    a_seen.assign(a_directory.bytes / kBeatBytes, false);
    b_seen.assign(b_directory.bytes / kBeatBytes, false);
    bench.axi.on_read = [=](uint64_t addr, unsigned beats, uint64_t cycle) {
      uint64_t bytes = uint64_t(beats) * kBeatBytes;
      if (list.holds(addr)) {
        list_bytes += bytes;
      } else if (a_directory.holds(addr)) {
        directory_read(a_seen, addr - a_directory.low, beats);
        if (!a_start) a_start = cycle;
      } else if (b_directory.holds(addr)) {
        directory_read(b_seen, addr - b_directory.low, beats);
      } else if (a_window.holds(addr) || b_window.holds(addr)) {
        payload_bytes += bytes;
      }
    };
    auto previous = bench.axi.on_write;
    bench.axi.on_write = [=](const WriteBeat& beat, uint64_t cycle) {
      previous(beat, cycle);
      if (list.holds(beat.addr)) window_writes += __builtin_popcount(beat.strobe);
    };
    bench.on_cycle = [&bench, this](uint64_t cycle) {
      if (bench.axi.reads_outstanding() == 16) ++slots_full;
      if (bench.axi.reads_outstanding() == 0) ++no_read;
      if (!irq_cycle && bench.irq()) irq_cycle = cycle;
    };
  }
};

// two archives of the throughput shape over the same time span; B's quality band changes state a
// few times per block
mcs::ArchivePair rate_pair(Bench& bench, uint32_t blocks) {
  mcs::PairSpec spec;
  for (mcs::ArchiveSpec* side : {&spec.a, &spec.b}) {
    side->blocks = blocks;
    side->mean_payload_bytes = 4096;
    side->mean_run_bytes = 4.0;
    side->literal_probability = 0.02;
    side->max_literal_group = 16;
    side->step_change_probability = 0.05;
    side->quality_change_probability = 0.05;
    side->value_int = true;
  }
  spec.a.window_base = spec.a.directory_addr = 0x1000000;
  spec.b.window_base = spec.b.directory_addr = 0x4000000;
  spec.b.tag = kTagB;
  spec.b_cut_to_a = false;
  return mcs::make_archive_pair(spec, bench.random.next());
}

// A of the throughput shape with step 1, and B in pulses of 8 ns, so a window edge falls every 8 ns
// and inside most of A's runs
mcs::ArchivePair dense_pair(Bench& bench, uint32_t blocks) {
  mcs::ArchivePair pair;
  mcs::ArchiveSpec spec;
  spec.blocks = blocks;
  spec.mean_payload_bytes = 4096;
  spec.mean_run_bytes = 4.0;
  spec.literal_probability = 0.02;
  spec.max_literal_group = 16;
  spec.step_change_probability = 0.0;
  spec.quality_change_probability = 0.05;
  spec.value_int = true;
  spec.window_base = spec.directory_addr = 0x1000000;
  pair.a = mcs::make_archive(spec, bench.random.next());
  uint64_t end = mcs::archive_end(pair.a);
  std::vector<BlockPlan> plans;
  for (uint64_t base = pair.a.headers.front().base_time; base < end; base = block_end(plans.back())) {
    plans.push_back(plan_at(base, pulses(8, 1000, 1, 1)));
  }
  pair.b = archive_b(plans, true, 0x4000000);
  return pair;
}

unsigned runs_of_two(const mcs::Archive& archive) {
  unsigned runs = 0;
  for (const std::vector<Segment>& segments : archive.segments) {
    for (const Segment& segment : segments) runs += segment.kind == Segment::Run && segment.count > 1;
  }
  return runs;
}

void run_rate(Bench& bench, const char* name, uint32_t blocks, bool dense) {
  Host host(bench);
  start(bench, host, reg::kIrqCompletion);
  bench.set_watchdog(40000);
  bench.axi.options.latency_jitter = 0;

  uint32_t count = uint32_t(bench.plusarg("blocks", blocks));
  mcs::ArchivePair pair = dense ? dense_pair(bench, count) : rate_pair(bench, count);
  store_pair(bench, pair.a, pair.b);
  uint64_t a_payload = archive_payload_bytes(pair.a);

  // a value range and a time window on A
  mcs::Job job = job_for(pair.a, 0x7f00);
  uint32_t low = 0x7fffffff;
  uint32_t high = 0x80000000;
  for (const mcs::Header& header : pair.a.headers) {
    low = int32_t(header.min_value) < int32_t(low) ? header.min_value : low;
    high = int32_t(header.max_value) > int32_t(high) ? header.max_value : high;
  }
  add_term(job, mcs::kTermValue, low, high);
  add_term(job, mcs::kTermTime, pair.a.headers.front().base_time, ~uint64_t(0));

  mcs::JoinDescriptor b = join_descriptor_for(pair.b, 1 << 17);
  if (dense) {
    add_b_term(b, mcs::kTermValue, 1, 1);
    b.asof_limit = 0;
  } else {
    add_b_term(b, mcs::kTermQuality, 0, 31);
    b.asof_limit = 100000;
  }
  b.join_base = host.next_job_area(b.join_size);
  prepare_area(host, job);

  JoinMeter meter;
  meter.attach(bench, pair.a, pair.b, b);
  host.poll_interval = 500;
  JobRun& run = host.submit_join(job, b, mcs::Faults(), false);
  uint64_t windows = run.expected.windows_written;
  EdgeCount edges = count_edges(pair.a, run.expected.windows);
  std::printf("%s: %zu A and %zu B blocks, %llu windows, one per %.0f bytes of A payload, window edges inside %u "
              "of %u runs of two or more samples\n",
              name, pair.a.headers.size(), pair.b.headers.size(), (unsigned long long)windows,
              windows ? double(a_payload) / double(windows) : 0.0, edges.runs_cut, runs_of_two(pair.a));
  if (!dense) construction(bench, windows > 0 && windows * 512 <= a_payload, "at most one window per 512 bytes");
  construction(bench, run.expected.completion_code == mcs::kJobOk, "the list fits the join area");
  auto doorbell = bench.post(reg::kSqTail, host.sq_tail);
  bench.wait([&] { return doorbell->done; }, 1000, "doorbell");
  LaneMeter lanes;
  lanes.attach(bench);
  host.wait_done(run, 80000000);
  bench.on_cycle = nullptr;
  bench.axi.on_read = nullptr;
  bench.axi.on_write = [&bench](const WriteBeat& beat, uint64_t cycle) { bench.writes.observe(beat, cycle); };
  check_run(host, run);

  uint64_t start = doorbell->accept_cycle;
  uint64_t cycles = meter.irq_cycle - start;
  uint64_t counted = meter.directory_bytes + meter.payload_bytes;
  double bytes_per_cycle = double(counted) / double(cycles);
  double rate = bytes_per_cycle * kClockGhz;
  std::printf("%s: %llu payload and %llu directory bytes of both tags in %llu cycles, %.3f bytes per cycle, "
              "%.2f GB/s at 360 MHz\n",
              name, (unsigned long long)meter.payload_bytes, (unsigned long long)meter.directory_bytes,
              (unsigned long long)cycles, bytes_per_cycle, rate);
  std::printf("%s: %llu header bytes read by the directory and candidate passes of both tags, not counted in "
              "the figure\n",
              name, (unsigned long long)meter.header_bytes);
  std::printf("%s: window list %llu bytes read, %llu bytes written; B phase %llu cycles, A phase %llu cycles; "
              "all 16 slots busy %llu cycles, no read outstanding %llu cycles\n",
              name, (unsigned long long)meter.list_bytes, (unsigned long long)meter.window_writes,
              (unsigned long long)(meter.a_start - start), (unsigned long long)(meter.irq_cycle - meter.a_start),
              (unsigned long long)meter.slots_full, (unsigned long long)meter.no_read);
  lanes.print(name);
  if (!dense) bench.checks.check(rate >= 9.0, format("join throughput %.2f GB/s below 9.0 GB/s", rate));
}

}  // namespace

TB_TEST(join_throughput) { run_rate(bench, "join_throughput", 1000, false); }

TB_TEST(join_dense) { run_rate(bench, "join_dense", 40, true); }

namespace {

// samples of one A run or linear segment
struct Stretch {
  uint64_t first_time, step;
  uint32_t count;
  uint64_t last_time() const { return first_time + uint64_t(count - 1) * step; }
};

struct StretchShape {
  uint64_t step;
  uint32_t count;
};

// an A block of one run or line per shape from base, each noted in stretches, whose lines turn back
// toward zero to keep every sample in range
BlockPlan stretch_block(uint64_t base, const std::vector<StretchShape>& shapes, bool lines,
                        std::vector<Stretch>& stretches) {
  std::vector<mcs::Segment> segments;
  uint64_t time = base;
  int64_t value = 0;
  for (const StretchShape& shape : shapes) {
    segments.push_back(mcs::step_segment(shape.step));
    stretches.push_back({time, shape.step, shape.count});
    if (lines) {
      int64_t slope = std::max<int64_t>(1, int64_t(INT32_MAX) / shape.count);
      if (value >= 0) slope = -slope;
      segments.push_back(mcs::linear_segment(int32_t(slope), shape.count));
      value += slope * shape.count;
    } else {
      segments.push_back(mcs::run_segment(stretches.size() % 2 ? 1 : -1, shape.count));
    }
    time += uint64_t(shape.count) * shape.step;
  }
  segments.push_back(mcs::end_segment());
  return plan_at(base, segments);
}

// window edges inside a stretch on a sample and one either side of it, for the first samples, the
// last samples and sample indices of every bit pattern, then a few anywhere in it
void stretch_edges(Random& random, const Stretch& stretch, unsigned spread, std::vector<uint64_t>& edges) {
  const uint64_t first = stretch.first_time;
  const uint64_t last = stretch.last_time();
  const uint32_t n = stretch.count;
  edges.push_back(first + 1);
  std::vector<uint32_t> indices = {1, 2, 3, n - 2, n - 1};
  for (uint32_t bit = 0; bit < 16; ++bit) {
    indices.push_back(1u << bit);
    indices.push_back((1u << bit) + 1);
  }
  indices.push_back(0x5555);
  indices.push_back(0xaaaa);
  for (uint32_t index : indices) {
    if (index == 0 || index >= n) continue;
    const uint64_t time = first + uint64_t(index) * stretch.step;
    for (uint64_t edge : {time - 1, time, time + 1}) {
      if (edge > first && edge <= last) edges.push_back(edge);
    }
  }
  for (unsigned i = 0; i < spread; ++i) edges.push_back(first + 1 + random.below(last - first));
}

// windows from pairs of neighbouring edges, so every edge is a window start or end and an odd last
// edge starts a window of one nanosecond
std::vector<mcs::Window> pair_edges(std::vector<uint64_t> edges) {
  std::sort(edges.begin(), edges.end());
  edges.erase(std::unique(edges.begin(), edges.end()), edges.end());
  if (edges.size() % 2) edges.push_back(edges.back() + 1);
  std::vector<mcs::Window> windows;
  for (size_t i = 0; i + 1 < edges.size(); i += 2) windows.push_back({edges[i], edges[i + 1]});
  return windows;
}

// one B block that matches exactly inside the given windows, with an as-of limit of zero
mcs::Archive windows_archive(const std::vector<mcs::Window>& windows, uint64_t window_addr) {
  std::vector<mcs::Segment> segments;
  for (size_t i = 0; i < windows.size(); ++i) {
    segments.push_back(mcs::step_segment(windows[i].end - windows[i].start));
    segments.push_back(mcs::run_segment(1, 1));
    if (i + 1 < windows.size()) {
      segments.push_back(mcs::step_segment(windows[i + 1].start - windows[i].end));
      segments.push_back(mcs::run_segment(-1, 1));
    } else if (windows[i].end != mcs::kTimeMax) {
      segments.push_back(mcs::step_segment(1));
      segments.push_back(mcs::run_segment(-1, 1));
    }
  }
  segments.push_back(mcs::end_segment());
  return archive_b({plan_at(windows.front().start, segments)}, true, window_addr);
}

// the window splitter's divisions by its cut rule, (E - t0 - 1) / step for every window edge E in
// (t0, t_last] of a stretch
struct WindowCut {
  uint64_t dividend, divisor;
  uint64_t quotient() const { return dividend / divisor; }
  uint64_t remainder() const { return dividend % divisor; }
};

std::vector<WindowCut> window_cuts(const std::vector<Stretch>& stretches, const std::vector<mcs::Window>& windows) {
  std::vector<WindowCut> cuts;
  for (const Stretch& stretch : stretches) {
    for (const mcs::Window& window : windows) {
      for (uint64_t edge : {window.start, window.end}) {
        if (edge > stretch.first_time && edge <= stretch.last_time()) {
          cuts.push_back({edge - stretch.first_time - 1, stretch.step});
        }
      }
    }
  }
  return cuts;
}

bool any_cut(const std::vector<WindowCut>& cuts, const std::function<bool(const WindowCut&)>& wanted) {
  return std::any_of(cuts.begin(), cuts.end(), wanted);
}

void print_cuts(const char* name, const std::vector<WindowCut>& cuts) {
  uint64_t exact = 0, top = 0, largest_divisor = 0, largest_dividend = 0, largest_quotient = 0;
  for (const WindowCut& cut : cuts) {
    exact += cut.remainder() == 0;
    top += cut.remainder() == cut.divisor - 1;
    largest_divisor = std::max(largest_divisor, cut.divisor);
    largest_dividend = std::max(largest_dividend, cut.dividend);
    largest_quotient = std::max(largest_quotient, cut.quotient());
  }
  std::printf("%s: %zu window cuts, %llu with remainder 0, %llu with remainder step - 1, largest divisor 0x%llx, "
              "dividend 0x%llx, quotient %llu\n",
              name, cuts.size(), (unsigned long long)exact, (unsigned long long)top,
              (unsigned long long)largest_divisor, (unsigned long long)largest_dividend,
              (unsigned long long)largest_quotient);
}

// a join job of every stretch against windows on its edges, as runs and then as lines
std::vector<WindowCut> join_stretches(Bench& bench, Host& host, const char* name, uint16_t job_id,
                                      const std::vector<std::pair<uint64_t, std::vector<StretchShape>>>& blocks,
                                      uint64_t a_addr, uint64_t b_addr, unsigned spread) {
  std::vector<WindowCut> all;
  std::vector<uint64_t> edges;
  std::vector<Stretch> stretches;
  std::vector<BlockPlan> run_plans;
  for (const auto& block : blocks) run_plans.push_back(stretch_block(block.first, block.second, false, stretches));
  for (const Stretch& stretch : stretches) stretch_edges(bench.random, stretch, spread, edges);
  const std::vector<mcs::Window> windows = pair_edges(edges);
  mcs::Archive b = windows_archive(windows, b_addr);
  b.store(bench.memory);
  mcs::JoinDescriptor descriptor = b_equal(b, 1, 0);
  descriptor.join_size = std::max<uint64_t>(descriptor.join_size, (windows.size() + 16) * mcs::kWindowBytes);

  for (bool lines : {false, true}) {
    std::vector<Stretch> placed;
    std::vector<BlockPlan> plans;
    for (const auto& block : blocks) plans.push_back(stretch_block(block.first, block.second, lines, placed));
    mcs::Archive a = archive_a(plans, true, a_addr + (lines ? 0x400000 : 0));
    a.store(bench.memory);
    JobRun& run = submit_join_job(host, job_for(a, job_id++), descriptor);
    construction(bench, run.expected.windows == windows, format("%s: B gives the %zu windows", name, windows.size()));
    construction(bench, run.expected.blocks_ok == plans.size(), format("%s: every A block decodes", name));
    std::vector<WindowCut> cuts = window_cuts(placed, run.expected.windows);
    print_cuts(format("%s, %s", name, lines ? "lines" : "runs").c_str(), cuts);
    finish(host, run);
    all.insert(all.end(), cuts.begin(), cuts.end());
  }
  return all;
}

}  // namespace

// window cuts of elements whose steps reach the 64-bit time limit, each its own archive
TB_TEST(join_step_limits) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  const uint64_t widest = (uint64_t(1) << 63) - 1;
  const uint64_t thirds = 0x5555555555555555ull;
  // 65,535 samples of this step end exactly at 2^64 - 1
  const uint64_t longest = 0x0001000100010001ull;
  struct Case {
    const char* name;
    uint64_t base, step;
    uint32_t count;
  };
  const Case cases[] = {{"step 2^63 - 1 from 0", 0, widest, 2},
                        {"step 2^63 - 1 from 1", 1, widest, 2},
                        {"step 0x5555555555555555", 0, thirds, 3},
                        {"step 0x1000100010001", 0, longest, mcs::kMaxSamples}};
  std::vector<WindowCut> cuts;
  uint16_t job_id = 0x7f10;
  uint64_t offset = 0;
  for (const Case& shape : cases) {
    const unsigned __int128 end = (unsigned __int128)shape.base + (unsigned __int128)shape.count * shape.step;
    construction(bench, end <= mcs::kTimeMax && end + shape.step > mcs::kTimeMax,
                 format("%s ends within one step of 2^64 - 1", shape.name));
    std::vector<WindowCut> own = join_stretches(bench, host, shape.name, job_id,
                                                {{shape.base, {{shape.step, shape.count}}}}, 0x1000000 + offset,
                                                0x2000000 + offset, 24);
    cuts.insert(cuts.end(), own.begin(), own.end());
    job_id += 2;
    offset += 0x100000;
  }

  auto with_remainder = [&](uint64_t divisor, uint64_t remainder) {
    return any_cut(cuts, [&](const WindowCut& c) { return c.divisor == divisor && c.remainder() == remainder; });
  };
  construction(bench, with_remainder(widest, 0) && with_remainder(widest, widest - 1),
               "divisor 2^63 - 1 with remainders 0 and divisor - 1");
  construction(bench, with_remainder(thirds, thirds - 1), "divisor 0x5555555555555555 with remainder divisor - 1");
  construction(bench, any_cut(cuts, [&](const WindowCut& c) {
                 return c.quotient() == mcs::kMaxSamples - 2 && c.remainder() == c.divisor - 1 &&
                        c.dividend >= 0xfffe000000000000ull;
               }),
               "quotient 65,533 with remainder divisor - 1 and a dividend above 2^64 - 2^49");
  construction(bench, any_cut(cuts, [](const WindowCut& c) {
                 return c.quotient() == mcs::kMaxSamples - 2 && c.remainder() == 0;
               }),
               "quotient 65,533 with remainder 0");
  unsigned uneven = 0;
  for (const WindowCut& cut : cuts) uneven += cut.remainder() != 0 && cut.remainder() + 1 != cut.divisor;
  construction(bench, uneven >= 20, "twenty window edges that no step divides");
}

// window cuts of elements whose steps are single bits, all ones, alternating bits and tiny
TB_TEST(join_step_patterns) {
  Host host(bench);
  start(bench, host);
  quick_memory(bench);

  std::vector<std::pair<uint64_t, std::vector<StretchShape>>> blocks;
  unsigned __int128 base = 0;
  auto add = [&](const std::vector<StretchShape>& shapes) {
    blocks.push_back({uint64_t(base), shapes});
    for (const StretchShape& shape : shapes) base += (unsigned __int128)shape.count * shape.step;
  };
  add({{1, mcs::kMaxSamples}});
  add({{3, mcs::kMaxSamples}});
  add({{0xffff, mcs::kMaxSamples}});
  add({{(uint64_t(1) << 32) + 1, mcs::kMaxSamples}});
  std::vector<StretchShape> bits;
  for (int bit = 61; bit >= 0; --bit) bits.push_back({uint64_t(1) << bit, 2});
  add(bits);
  add({{0x2aaaaaaaaaaaaaaaull, 2}, {0x0fffffffffffffffull, 2}, {0x0000ffff0000ffffull, 2}});
  construction(bench, base <= mcs::kTimeMax, "the patterned steps end by 2^64 - 1");

  std::vector<WindowCut> cuts =
      join_stretches(bench, host, "patterned steps", 0x7f20, blocks, 0x1000000, 0x2000000, 12);

  construction(bench, any_cut(cuts, [](const WindowCut& c) {
                 return c.divisor == 1 && c.quotient() == mcs::kMaxSamples - 2;
               }),
               "divisor 1 with quotient 65,533");
  auto with_remainder = [&](uint64_t divisor, uint64_t remainder) {
    return any_cut(cuts, [&](const WindowCut& c) { return c.divisor == divisor && c.remainder() == remainder; });
  };
  unsigned single_bits = 0;
  for (int bit = 0; bit < 62; ++bit) {
    const uint64_t step = uint64_t(1) << bit;
    single_bits += with_remainder(step, 0) && with_remainder(step, step - 1);
  }
  construction(bench, single_bits == 62,
               format("steps 2^0 to 2^61 each with remainders 0 and step - 1 (%u)", single_bits));
  uint64_t quotient_bits = 0;
  for (const WindowCut& cut : cuts) quotient_bits |= cut.quotient();
  construction(bench, quotient_bits == 0xffff, "every quotient bit set in some cut");
  const std::vector<uint64_t> patterns = {0x2aaaaaaaaaaaaaaaull, 0x0fffffffffffffffull, (uint64_t(1) << 32) + 1, 0xffff};
  for (uint64_t step : patterns) {
    construction(bench, with_remainder(step, step - 1),
                 format("step 0x%llx with remainder step - 1", (unsigned long long)step));
  }
}
