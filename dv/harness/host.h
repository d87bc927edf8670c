#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "bench.h"
#include "mcs_model.h"

namespace tb {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kStatus = 0x00c;
constexpr uint32_t kIrqStatus = 0x010;
constexpr uint32_t kIrqEnable = 0x014;
constexpr uint32_t kIrqCoalesce = 0x018;
constexpr uint32_t kWatchdog = 0x01c;
constexpr uint32_t kSqBaseLo = 0x020;
constexpr uint32_t kSqBaseHi = 0x024;
constexpr uint32_t kSqTail = 0x028;
constexpr uint32_t kSqHead = 0x02c;
constexpr uint32_t kCqBaseLo = 0x030;
constexpr uint32_t kCqBaseHi = 0x034;
constexpr uint32_t kCqHead = 0x038;
constexpr uint32_t kCqTail = 0x03c;
constexpr uint32_t kRrBaseLo = 0x040;
constexpr uint32_t kRrBaseHi = 0x044;
constexpr uint32_t kRrSize = 0x048;
constexpr uint32_t kRrHead = 0x04c;
constexpr uint32_t kRrTail = 0x050;
constexpr uint32_t kQlBaseLo = 0x058;
constexpr uint32_t kQlBaseHi = 0x05c;
constexpr uint32_t kQlSize = 0x060;
constexpr uint32_t kQlHead = 0x064;
constexpr uint32_t kQlTail = 0x068;
constexpr uint32_t kQlDrops = 0x06c;
constexpr uint32_t kAbort = 0x070;
constexpr uint32_t kJobsDone = 0x074;

constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusMemTimeout = 1u << 1;
constexpr uint32_t kStatusCqWriteError = 1u << 2;
constexpr uint32_t kStatusHalted = 1u << 3;
constexpr uint32_t kIrqCompletion = 1u << 0;
constexpr uint32_t kIrqFatal = 1u << 1;
constexpr uint32_t kIrqQlogDrop = 1u << 2;
}  // namespace reg

struct Layout {
  uint64_t sq_base = 0x10000000;
  uint64_t cq_base = 0x10010000;
  uint64_t result_base = 0x20000000;
  uint32_t result_size = 40000;
  uint64_t qlog_base = 0x30000000;
  uint32_t qlog_size = 4096;
  uint64_t job_area = 0x40000000;
  // well below the harness watchdog, so a stuck lane ends its block and the job goes on
  uint32_t watchdog = 8192;
};

struct Completion {
  uint16_t job_id = 0;
  uint8_t code = 0;
  uint8_t phase = 0;  // bit 0 of byte 3
  uint8_t flags = 0;  // byte 3 as written: phase, join and zero bits
  uint16_t sq_index = 0;
  uint16_t zero0 = 0;
  uint32_t block_count = 0;
  uint32_t blocks_ok = 0;
  uint32_t blocks_pruned = 0;
  uint32_t blocks_flagged = 0;
  uint32_t blocks_aborted = 0;
  uint32_t records_written = 0;
  uint32_t records_dropped = 0;
  uint32_t qlog_written = 0;
  uint64_t payload_bytes = 0;
  uint64_t header_bytes = 0;
  uint32_t windows_written = 0;
  uint32_t b_blocks_flagged = 0;
  uint64_t cycle = 0;
};

// an interval record, or an episode record of a pattern job, whose r takes both block fields
struct Record {
  uint64_t start_time, end_time;
  uint32_t first_block, last_block, count;
  uint16_t job_id, flags;
  uint64_t recovery_time() const { return uint64_t(last_block) << 32 | first_block; }
};

struct QlogRecord {
  uint16_t job_id;
  uint8_t status, flags;
  uint32_t block_index, offset, zero1;
};

struct JobRun {
  mcs::Job job;
  mcs::RegConfig regs;
  mcs::Faults faults;
  unsigned sq_index = 0;
  // a beat of the job descriptor reads back with an error, so the job reports READ_ERROR and zeros
  bool descriptor_read_error = false;
  bool done = false;
  Completion completion;
  std::vector<Record> records;
  std::vector<QlogRecord> qlog;
  uint64_t doorbell_cycle = 0;
  mcs::Expected expected;
  // bytes read on the bus inside the directory and elsewhere in the window, of both tags
  uint64_t bus_header_bytes = 0;
  uint64_t bus_payload_bytes = 0;
  // join job: the B descriptor as submitted, and the reads of its two join structures
  bool join = false;
  mcs::JoinDescriptor b;
  uint64_t bus_window_list_bytes = 0;
  uint64_t bus_b_descriptor_bytes = 0;
  uint64_t bus_window_bytes_written = 0;
  // pattern job: the extension as submitted, its reads, and reads of the job that came before them
  bool pattern = false;
  mcs::PatternExtension extension;
  unsigned bus_extension_reads = 0;
  unsigned bus_reads_before_extension = 0;
};

class Host {
 public:
  Host(Bench& bench, const Layout& layout = Layout());
  ~Host();
  Host(const Host&) = delete;
  Host& operator=(const Host&) = delete;

  // writes the ring registers, enables the engine and interrupts
  void configure(uint32_t irq_enable = reg::kIrqCompletion | reg::kIrqFatal, bool enable = true);

  // job structures are placed in the job area, one slot per job
  uint64_t next_job_area(uint64_t bytes);
  // fills status and aggregate addresses when zero, stores the descriptor and rings the doorbell
  JobRun& submit(const mcs::Job& job, const mcs::Faults& faults = mcs::Faults(), bool ring = true);
  // a join job: the B descriptor goes into a slot of the job area, and its status array and join area
  // are placed there too when zero; the job's join flag and B descriptor address are set unless
  // keep_address (for descriptor tests)
  JobRun& submit_join(const mcs::Job& job, const mcs::JoinDescriptor& b,
                      const mcs::Faults& faults = mcs::Faults(), bool ring = true, bool keep_address = false);
  // a pattern job: the extension goes into a slot of the job area, and the job's pattern flag and
  // extension address are set unless keep_address, which writes the extension at the job's own
  // address when that is nonzero (for descriptor tests)
  JobRun& submit_pattern(const mcs::Job& job, const mcs::PatternExtension& extension,
                         const mcs::Faults& faults = mcs::Faults(), bool ring = true, bool keep_address = false);
  // reads the window list that the completion entry reports
  std::vector<mcs::Window> read_windows(const JobRun& run) const;
  void ring_doorbell();

  // polls the rings once, consuming what is visible
  void service();
  // runs until the given job has its completion entry
  void wait_done(JobRun& run, uint64_t limit = 2000000);
  void wait_all(uint64_t limit = 2000000);

  // compares the job's outcome with the expectation
  void check(JobRun& run, const mcs::Expected& expected, bool host_aborted = false);
  void check(JobRun& run);
  mcs::Expected reference(const JobRun& run) const;
  // status bytes and bus state, printed when a job hangs
  void dump(const JobRun& run);

  Bench& bench;
  Layout layout;
  bool consume_results = true;
  bool consume_qlog = true;
  bool consume_completions = true;
  unsigned poll_interval = 48;
  // records read from the result ring per poll, 0 for all that are visible
  uint32_t result_batch = 0;
  std::vector<JobRun> runs;  // reserved up front so references stay valid

  unsigned sq_tail = 0;
  unsigned cq_head = 0;
  uint32_t result_head = 0;
  uint32_t qlog_head = 0;
  uint32_t result_tail_predicted = 0;
  uint32_t qlog_tail_predicted = 0;
  uint64_t completions_seen = 0;
  std::vector<Record> stray_records;

 private:
  void check_join(JobRun& run, const mcs::Expected& expected, bool host_aborted);
  void check_records(JobRun& run, const mcs::Expected& expected);
  void read_records(uint32_t tail);
  void read_qlog(uint32_t tail);
  void read_completions(unsigned tail);
  JobRun* find_run(uint16_t job_id, bool completed);
  uint32_t advance(uint32_t pointer, uint32_t count, uint32_t size) const;

  uint64_t job_area_next_;
  // the B descriptor of the join job being submitted
  bool pending_join_ = false;
  mcs::JoinDescriptor pending_b_;
  bool pending_pattern_ = false;
  mcs::PatternExtension pending_extension_;
  // completion entries seen on the bus, which gives the running job since jobs run in order
  size_t entries_written_ = 0;
  uint64_t last_poll_ = 0;
};

Completion parse_completion(const uint8_t* bytes);
std::string describe(const Completion& completion);

}  // namespace tb
