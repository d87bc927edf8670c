#pragma once

#include <cstdint>
#include <vector>

#include "bench.h"
#include "host.h"
#include "mcs_model.h"

namespace tb {

// reset, ring registers and interrupt enables
void start(Bench& bench, Host& host, uint32_t irq_enable = reg::kIrqCompletion | reg::kIrqFatal);

mcs::Archive store_archive(Bench& bench, const mcs::ArchiveSpec& spec, uint64_t seed);
// stores an archive whose blocks were edited after make_archive, resealing nothing
void store_raw(Bench& bench, const mcs::Archive& archive);

// descriptor over the whole archive with one always-true product
mcs::Job job_for(const mcs::Archive& archive, uint16_t job_id);
void add_term(mcs::Job& job, uint8_t kind, uint64_t low, uint64_t high, uint8_t product = 0,
              bool negate = false);

// a value range that cuts through the archive: about half its blocks overlap it
void middle_value_term(mcs::Job& job, const mcs::Archive& archive, uint8_t product = 0);

// random backpressure on every channel and a spread of read latencies
void random_traffic(Bench& bench, double pressure);

// header with both crcs recomputed over the current payload
void reseal(mcs::Archive& archive, uint32_t block);

uint64_t archive_payload_bytes(const mcs::Archive& archive);

struct BlockPlan {
  std::vector<mcs::Segment> segments;
  uint64_t base_time = 0;
  uint8_t start_quality = 192;
};

// packs the planned blocks after a directory at window_base and seals every header
mcs::Archive build_archive(const std::vector<BlockPlan>& plans, bool value_int,
                           uint64_t window_base = 0x100000, uint32_t tag = 0x54534554u);
// window size from the end of the last payload plus slack
void fit_window(mcs::Archive& archive, uint64_t slack = 0);
// end time of a planned block: its base plus the time its samples cover
uint64_t block_end(const BlockPlan& plan);

// what the model's decoder takes from a header
mcs::BlockInfo block_info(const mcs::Header& header, bool value_int);

// submits one job, waits for it and compares it with the model
JobRun& run_job(Bench& bench, Host& host, const mcs::Job& job,
                const mcs::Faults& faults = mcs::Faults());

// B descriptor over a whole archive with one always-true product and no as-of limit; the status
// array and join area are placed by the host
mcs::JoinDescriptor join_descriptor_for(const mcs::Archive& archive, uint64_t join_windows = 4096);
void add_b_term(mcs::JoinDescriptor& b, uint8_t kind, uint64_t low, uint64_t high, uint8_t product = 0,
                bool negate = false);
// the same for a join job, with the aggregate area prepared
JobRun& run_join_job(Bench& bench, Host& host, const mcs::Job& job, const mcs::JoinDescriptor& b,
                     const mcs::Faults& faults = mcs::Faults());

// payload bytes read on the bus, reads outside the directory and inside the window
struct PayloadMeter {
  void attach(Bench& bench, const mcs::Archive& archive);
  // compressed input of the rate figures, each directory byte once
  uint64_t counted() const { return bytes + directory_bytes; }
  uint64_t bytes = 0;
  // every directory read, the candidate pass's re-reads included
  uint64_t header_bytes = 0;
  uint64_t directory_bytes = 0;
  std::vector<bool> directory_seen;
};

// value patterns
uint32_t float_bits(float value);
constexpr uint32_t kNegativeZero = 0x80000000u;
constexpr uint32_t kPositiveInfinity = 0x7f800000u;
constexpr uint32_t kNegativeInfinity = 0xff800000u;
constexpr uint32_t kQuietNan = 0x7fc00000u;
constexpr uint32_t kNegativeNan = 0xffc00001u;

}  // namespace tb

namespace tb {

// lowest block whose status byte is ABORTED, or the block count
uint32_t first_aborted(Bench& bench, const JobRun& run);
// compares a job that was cut short with the model's aborted reading, under the given code
void check_cut_short(Bench& bench, Host& host, JobRun& run, uint8_t code);
// for an abort that may land in the directory pass: every byte is the full run's status or
// ABORTED, committed candidates form a prefix, and the counts agree with the bytes
void check_abort_anywhere(Bench& bench, Host& host, JobRun& run, uint8_t code);
// notes the reads that only a join job's A phase issues, from submission to completion
void watch_join_phase(Bench& bench, Host& host, const JobRun& run);
// writes ABORT for a watched join job and notes whether a B status write awaited its response
// on both sides of the write
void abort_join(Bench& bench, const JobRun& run);
// a join job cut short in either phase or between them, told apart by its status bytes and by
// what the read port and the write responses showed
void check_join_cut_short(Bench& bench, Host& host, JobRun& run, uint8_t code);

}  // namespace tb
