#ifndef MCS_MODEL_H
#define MCS_MODEL_H

#include <cstddef>
#include <cstdint>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

namespace mcs {

// sizes and codes
constexpr uint32_t kBlockMagic = 0x4253434Du;
constexpr uint32_t kBeatBytes = 32;
constexpr uint32_t kBurstBytes = 1024;
constexpr uint32_t kHeaderBytes = 64;
constexpr uint32_t kDescriptorBytes = 256;
constexpr uint32_t kAggregateBytes = 64;
constexpr uint32_t kBucketBytes = 32;
constexpr uint32_t kResultRecordBytes = 32;
constexpr uint32_t kQlogEntryBytes = 16;
constexpr uint32_t kCompletionBytes = 64;
constexpr uint32_t kWindowBytes = 16;
constexpr uint32_t kMaxBlocks = 65536;
constexpr uint32_t kMaxSamples = 65535;
constexpr uint32_t kMaxPayloadBytes = 65536;
constexpr uint32_t kMaxBuckets = 1024;
constexpr uint32_t kMinResultRecords = 32769;
constexpr uint32_t kNoBadOffset = 0xFFFFFFFFu;

enum BlockStatus : uint8_t {
  kStatusNone = 0x00,
  kStatusOk = 0x01,
  kStatusPruned = 0x02,
  kStatusAborted = 0x03,
  kStatusDirReadError = 0x10,
  kStatusBadMagic = 0x11,
  kStatusHeaderCrc = 0x12,
  kStatusWrongTag = 0x13,
  kStatusBadValueType = 0x14,
  kStatusBounds = 0x15,
  kStatusOrder = 0x16,
  kStatusWindow = 0x17,
  kStatusLayout = 0x18,
  kStatusHeaderReadError = 0x20,
  kStatusHeaderChanged = 0x21,
  kStatusPayloadReadError = 0x28,
  kStatusJoinWindows = 0x29,
  kStatusUnknownSegment = 0x30,
  kStatusTruncated = 0x31,
  kStatusBadVarint = 0x32,
  kStatusZeroCount = 0x33,
  kStatusCountOverflow = 0x34,
  kStatusZeroStep = 0x35,
  kStatusValueRange = 0x36,
  kStatusQualityRange = 0x37,
  kStatusTimeOrder = 0x38,
  kStatusSampleCount = 0x39,
  kStatusTrailingBytes = 0x3A,
  kStatusBadXor = 0x3B,
  kStatusCrcMismatch = 0x40,
  kStatusWatchdog = 0x48
};

enum JobCode : uint8_t {
  kJobOk = 0x00,
  kJobDescriptorError = 0x01,
  kJobConfigError = 0x02,
  kJobAborted = 0x03,
  kJobPolicyAborted = 0x04,
  kJobWriteError = 0x05,
  kJobReadError = 0x06,
  kJobJoinOverflow = 0x07,
  kJobWindowReadError = 0x08
};

enum SegmentTag : uint8_t {
  kTagRun = 0x01,
  kTagLiteral = 0x02,
  kTagStep = 0x03,
  kTagQuality = 0x04,
  kTagXor = 0x05,
  kTagLinear = 0x06,
  kTagEnd = 0x0F
};

enum TermKind : uint8_t { kTermValue = 0, kTermTime = 1, kTermQuality = 2 };

inline bool status_flags(uint8_t status) { return status >= 0x10; }
const char* status_name(uint8_t status);

// value order
uint32_t float_key(uint32_t bits);
uint32_t value_key(bool value_int, uint32_t bits);
bool is_nan(uint32_t bits);

// crc-32c
uint32_t crc32c_update(uint32_t state, const uint8_t* data, size_t length);  // reflected register, no inversion
uint32_t crc32c(const uint8_t* data, size_t length);                         // init and final xor 0xFFFFFFFF

// sparse byte memory; bytes never written read as zero
class Memory {
 public:
  void read(uint64_t addr, size_t length, uint8_t* data) const;
  void write(uint64_t addr, size_t length, const uint8_t* data);
  void fill(uint64_t addr, size_t length, uint8_t value);
  uint8_t read_u8(uint64_t addr) const;
  uint16_t read_u16(uint64_t addr) const;
  uint32_t read_u32(uint64_t addr) const;
  uint64_t read_u64(uint64_t addr) const;
  void write_u8(uint64_t addr, uint8_t value);
  void write_u16(uint64_t addr, uint16_t value);
  void write_u32(uint64_t addr, uint32_t value);
  void write_u64(uint64_t addr, uint64_t value);
  bool written(uint64_t addr) const;
  void clear();

 private:
  static constexpr uint64_t kPageBytes = 4096;
  std::map<uint64_t, std::vector<uint8_t>> pages_;
};

// little-endian helpers
uint16_t load_u16(const uint8_t* p);
uint32_t load_u32(const uint8_t* p);
uint64_t load_u64(const uint8_t* p);
void store_u16(uint8_t* p, uint16_t value);
void store_u32(uint8_t* p, uint32_t value);
void store_u64(uint8_t* p, uint64_t value);

// one code of an XOR group, written exactly as given; a reuse code writes len meaningful bits
// and ignores lead, a new-window code writes lead and len - 1 in 5 bits each, then len bits
struct XorCode {
  enum Kind : uint8_t { Repeat, Reuse, NewWindow } kind = Repeat;
  uint8_t lead = 0;
  uint8_t len = 0;
  uint32_t bits = 0;  // meaningful bits, bit 0 first in the stream
};

XorCode xor_repeat();
XorCode xor_reuse(uint8_t len, uint32_t bits);
XorCode xor_new_window(uint8_t lead, uint8_t len, uint32_t bits);
// pattern of a code under a window; zero for a repeat code or a window past 32 bits
uint32_t xor_pattern(const XorCode& code, uint8_t lead, uint8_t len);
// codes the encoder picks to take the current value through values, see the reference model manual
std::vector<XorCode> choose_xor_codes(uint32_t start, const std::vector<uint32_t>& values);
uint32_t xor_stream_bits(const std::vector<XorCode>& codes);

// payload encoding
// a literal group writes count as its count field, which literal_segment sets to deltas.size();
// an XOR group does the same with its codes, or with its values when it has no codes
struct Segment {
  enum Kind { Run, Literal, Step, Quality, End, Xor, Linear } kind = End;
  int32_t delta = 0;
  int32_t slope = 0;  // linear segment, with count
  uint32_t count = 0;
  std::vector<int32_t> deltas;
  uint64_t step = 0;
  uint8_t quality = 0;
  // extra continuation bytes on every varint of the segment, clipped to the varint limit
  uint8_t varint_padding = 0;
  // xor group: target values, coded by choose_xor_codes from the value before the group,
  // unless codes is not empty, which is then written as given
  std::vector<uint32_t> values;
  std::vector<XorCode> codes;
  uint8_t pad_bits = 0;  // ORed into the pad bits, bit 0 into the first; extra bits are dropped
};

Segment run_segment(int32_t delta, uint32_t count);
Segment literal_segment(const std::vector<int32_t>& deltas);
Segment step_segment(uint64_t step);
Segment quality_segment(uint8_t quality);
Segment end_segment();
Segment xor_segment(const std::vector<uint32_t>& values);
Segment xor_code_segment(const std::vector<XorCode>& codes);
bool holds_xor(const std::vector<Segment>& segments);
Segment linear_segment(int32_t slope, uint32_t count);
bool holds_linear(const std::vector<Segment>& segments);

// swinging-door encoder: codes signal from the current value start as linear segments, runs and literal
// groups, with every sample within deviation of the signal; no end marker
std::vector<Segment> swinging_door_segments(int32_t start, const std::vector<int32_t>& signal,
                                            uint32_t deviation);

void append_varint(std::vector<uint8_t>& out, uint64_t value, unsigned padding = 0, unsigned max_bytes = 10);
uint32_t zigzag(int32_t delta);
// the value is tracked from 0 across the list, as the decoder does, for XOR groups given as values
std::vector<uint8_t> encode_segments(const std::vector<Segment>& segments);
// bytes of one segment when the value before it is start
size_t segment_bytes(const Segment& segment, uint32_t start);

// directory entry
struct Header {
  uint32_t magic = kBlockMagic;
  uint32_t tag = 0;
  uint64_t base_time = 0;
  uint32_t sample_count = 0;
  uint8_t value_type = 0;
  uint8_t quality_low = 0;
  uint8_t quality_high = 0;
  uint8_t reserved = 0;
  uint32_t min_value = 0;
  uint32_t max_value = 0;
  uint64_t payload_offset = 0;
  uint32_t payload_length = 0;
  uint32_t block_crc = 0;
  uint32_t header_crc = 0;
};

void write_header(uint8_t out[64], const Header& h);  // raw, as given
Header read_header(const uint8_t in[64]);
uint32_t header_crc(const uint8_t in[64]);  // over the masked 64 bytes
uint32_t block_crc(const uint8_t hdr[64], const uint8_t* payload, uint32_t length);
// fills both crc fields of h from its other fields and the payload
void seal_header(Header& h, const uint8_t* payload, uint32_t length);

// block decode
struct BlockInfo {
  uint64_t base_time = 0;
  uint32_t sample_count = 0;
  uint32_t min_value = 0, max_value = 0;
  uint8_t quality_low = 0, quality_high = 0;
  bool value_int = false;
  bool has_next = false;
  uint64_t next_bound = 0;
};

struct DecodedSample {
  uint64_t time;
  uint32_t value;
  uint8_t quality;
  uint64_t step;
};

// an element that emits samples: a run, a literal value, an XOR repeat string, another XOR code or a
// linear segment
struct DecodedElement {
  enum Kind : uint8_t { Run, Sample, Linear } kind;
  uint32_t offset;
  uint32_t first;  // index of its first sample in samples
  uint32_t count;
};

struct DecodeResult {
  uint8_t status = kStatusNone;
  uint32_t offset = 0;
  // samples of every element that passed its checks, so a flagged block keeps a prefix
  std::vector<DecodedSample> samples;
  std::vector<DecodedElement> elements;
};

// first_bad_offset is the payload offset of the first beat that returned a read error, or kNoBadOffset
DecodeResult decode_block(const uint8_t* payload, uint32_t length, const BlockInfo& info,
                          uint32_t first_bad_offset, bool crc_ok);

// job descriptor
struct Term {
  uint8_t kind = kTermValue;
  uint64_t low = 0, high = 0;
};

struct Product {
  uint8_t use_mask = 0, negate_mask = 0;
};

struct Job {
  uint16_t job_id = 0;
  bool value_int = false, nan_ordered = false, abort_on_error = false;
  uint8_t version = 1;
  // flag bits 7:3 as written, shifted down; bit 0 of it is the join flag, which join also sets
  uint8_t reserved_flags = 0;
  bool join = false;
  uint64_t join_addr = 0;  // second descriptor, for tag B
  uint32_t tag = 0;
  uint64_t window_base = 0, window_size = 0, directory_addr = 0;
  uint32_t block_count = 0;
  uint16_t bucket_count = 0;
  uint8_t term_count = 0, product_count = 1;
  uint64_t bucket_origin = 0, bucket_width = 0, status_addr = 0, aggregate_addr = 0;
  Product products[8];
  Term terms[8];
};

void write_descriptor(uint8_t out[256], const Job& job);
Job read_descriptor(const uint8_t in[256]);
// the job's own fields and, for a join job, the second descriptor's address
bool descriptor_valid(const Job& job);
bool is_join(const Job& job);

// second descriptor of a join job, for tag B
struct JoinDescriptor {
  uint16_t zero0 = 0;
  bool value_int = false, nan_ordered = false;
  uint8_t reserved_flags = 0;  // flag bits 7:2, shifted down
  uint8_t version = 1;
  uint32_t tag = 0;
  uint64_t window_base = 0, window_size = 0, directory_addr = 0;
  uint32_t block_count = 0;
  uint16_t zero24 = 0;
  uint8_t term_count = 0, product_count = 1;
  uint64_t join_base = 0, join_size = 0, status_addr = 0;
  uint64_t asof_limit = ~0ull;  // all ones: no limit
  uint64_t zero48 = 0;
  Product products[8];
  Term terms[8];
};

void write_join_descriptor(uint8_t out[256], const JoinDescriptor& b);
JoinDescriptor read_join_descriptor(const uint8_t in[256]);
bool join_descriptor_valid(const JoinDescriptor& b);
// the B phase as a job of its own: B's fields under the job's ID and error policy
Job join_b_job(const Job& job, const JoinDescriptor& b);

// predicate on one sample
bool sample_matches(const Job& job, uint32_t value, uint64_t time, uint8_t quality);

// zone map, three-valued: 0 false, 1 unknown, 2 true
enum Tristate : uint8_t { kFalse = 0, kUnknown = 1, kTrue = 2 };
struct ZoneRange {
  uint32_t min_value, max_value;
  uint8_t quality_low, quality_high;
  uint64_t time_low, time_high;
};
Tristate zone_predicate(const Job& job, const ZoneRange& zone);

// job run
struct RegConfig {
  uint64_t result_base = 0;
  uint32_t result_size = 0;
  uint64_t qlog_base = 0;
  uint32_t qlog_size = 0;
  // ring positions at job start
  uint32_t result_tail_index = 0;
  bool result_tail_phase = false;
  uint32_t qlog_tail_index = 0;
  bool qlog_tail_phase = false;
  uint32_t qlog_head_index = 0;
  bool qlog_head_phase = false;
};

struct Faults {
  // 32-byte aligned addresses whose read returns SLVERR or DECERR
  std::set<uint64_t> bad_beats;
  // directory beats that read back correctly in the directory pass and fail from the candidate pass on;
  // join area beats that the A phase's walk reads correctly and a lane's window read does not
  std::set<uint64_t> reread_bad_beats;
  // memory seen from the candidate pass on, when it differs from the directory pass
  const Memory* reread_memory = nullptr;
  // candidates whose payload is held past the decode watchdog, with the parse position reported
  std::map<uint32_t, uint32_t> watchdog_blocks;
  std::map<uint32_t, uint32_t> watchdog_blocks_b;  // of tag B in a join job
};

struct Interval {
  uint64_t start_time, end_time;
  uint32_t first_block, last_block, count;
};

struct Aggregates {
  uint64_t count = 0, time_in_range = 0;
  uint32_t min_value = 0, max_value = 0;
  uint64_t first_time = 0;
  uint32_t first_value = 0, last_value = 0;
  uint64_t last_time = 0;
  int64_t sum = 0;
  bool sum_overflow = false, any_match = false;
};

void write_aggregates(uint8_t out[64], const Aggregates& aggregates);

// one entry of the bucket array; an entry without a sample is all zero
struct Bucket {
  uint64_t count = 0, time_in_range = 0;
  uint32_t min_value = 0, max_value = 0;
  // blocks that contributed, for printing only; not part of the entry
  uint32_t first_block = 0, last_block = 0, blocks = 0;
};

constexpr uint32_t kNoBucket = 0xFFFFFFFFu;
// bucket holding a timestamp, or kNoBucket before the origin and past the last bucket
uint32_t bucket_index(const Job& job, uint64_t time);
// first and last timestamp of bucket b, the last clipped at 2^64 - 1; false when the bucket is empty
bool bucket_bounds(const Job& job, uint32_t bucket, uint64_t& first, uint64_t& last);
// bucket array as the engine writes it after the 64-byte aggregate fields
std::vector<uint8_t> bucket_bytes(const std::vector<Bucket>& buckets);

struct QlogEntry {
  uint8_t status;
  uint32_t block_index, offset;
  bool tag_b = false;  // byte 0x03 bit 0
};

// one episode of a pattern job: a long hold interval and the recovery interval that completed it
struct Episode {
  uint64_t hold_start = 0, hold_end = 0, recovery_start = 0;
  uint32_t hold_count = 0;
  bool joined = false;  // the hold interval was joined across a block edge
  // blocks of the hold's first and last sample and of the recovery's first, for printing only
  uint32_t first_block = 0, last_block = 0, recovery_block = 0;
};

// as-of join window, end exclusive
struct Window {
  uint64_t start, end;
  bool operator==(const Window& other) const { return start == other.start && end == other.end; }
};

struct Expected {
  uint8_t completion_code = kJobOk;
  std::vector<uint8_t> status;   // one per block, empty when no block status is written
  std::vector<uint32_t> offset;  // payload offset of detection, zero for other codes
  std::vector<Interval> intervals;
  // a pattern job writes episode records in ring order, and no intervals
  bool pattern = false;
  std::vector<Episode> episodes;
  Aggregates aggregates;
  bool aggregates_written = false;
  std::vector<Bucket> buckets;  // bucket count entries once the aggregate area is written
  std::vector<QlogEntry> qlog;  // in block order, though the engine may write them in any order
  uint32_t qlog_written = 0, qlog_dropped = 0;  // assuming software consumes nothing during the job
  uint32_t blocks_ok = 0, blocks_pruned = 0, blocks_flagged = 0, blocks_aborted = 0;
  // candidates' payload lengths rounded up to 32, which the engine must fetch
  uint64_t payload_bytes = 0;
  // at most this many when an abort lets the engine fetch ahead of the failing block
  uint64_t payload_bytes_max = 0;
  uint64_t directory_bytes = 0;
  // blocks whose outcome the specification leaves open, predicted by the model's own reading
  std::vector<uint32_t> unspecified_blocks;

  // join job; block counts above are A's, payload and directory bytes cover both tags
  bool join = false;
  std::vector<uint8_t> b_status;   // empty when no status is written for tag B
  std::vector<uint32_t> b_offset;
  uint32_t b_blocks_ok = 0, b_blocks_pruned = 0, b_blocks_flagged = 0, b_blocks_aborted = 0;
  std::vector<uint32_t> b_unspecified_blocks;
  // the window list the B phase leaves in the join area, windows_written of them
  std::vector<Window> windows;
  uint32_t windows_written = 0;
  // the B phase ended the job, so the A phase never ran
  bool b_phase_ended = false;
  // under a join overflow the writing block of the first window past the area's end, whose status
  // makes the overflow final, or 0xFFFFFFFF when the end of the B phase does; every B candidate after
  // it is ABORTED
  uint32_t overflow_block = 0;
  uint64_t a_payload_bytes = 0, b_payload_bytes = 0;
  // A candidates that passed the candidate pass and were PRUNED for holding no window
  std::vector<uint32_t> window_pruned;
  // candidates of each tag that the candidate pass PRUNED with a bound from beyond block k + 1
  std::vector<uint32_t> bound_pruned, b_bound_pruned;
};

// samples of tag B and the rules that widen or cut the last sample of each block
struct AsOfBlock {
  uint32_t index;
  std::vector<DecodedSample> samples;  // of a block that ended OK
  uint64_t hold_end;                   // end of the last sample's hold, exclusive
};

Expected run_reference(const Memory& mem, const Job& job, const RegConfig& regs, const Faults& faults);
// host abort: candidates with block index >= abort_from are ABORTED and the completion code is ABORTED;
// for a join job this is an abort in the A phase
Expected run_reference_aborted(const Memory& mem, const Job& job, const RegConfig& regs,
                               const Faults& faults, uint32_t abort_from);
// host abort of a join job in its B phase: B candidates from abort_from on are ABORTED, and every A
// block with them; abort_from equal to B's block count is an abort between the phases
Expected run_reference_aborted_b(const Memory& mem, const Job& job, const RegConfig& regs,
                                 const Faults& faults, uint32_t abort_from);

// as-of join from its definition
constexpr uint64_t kTimeMax = ~0ull;
// last sample's hold end: end plus limit, saturating, cut at a trusted next base; with next_trusted
// false the hold ends at the sample's own end unless the block is the directory's last
uint64_t asof_hold_end(uint64_t last_end, uint64_t limit, bool directory_last, bool next_trusted,
                       uint64_t next_base);
// windows of tag B: its match intervals with the last sample of each block held to hold_end, joined
// across adjacent OK blocks as result records join, then clipped in block order
std::vector<Window> join_windows(const Job& b_job, const std::vector<AsOfBlock>& blocks);
// the window writer's rule: a window that starts before the previous window's end starts there, and
// one that is left empty is dropped; a clipped window stays one of its own
std::vector<Window> clip_windows(const std::vector<Window>& windows);
bool in_windows(const std::vector<Window>& windows, uint64_t time);
// B's predicate at t straight from the definition: a matching sample of an OK block holds t, and t is
// at or past every end that a matching sample of an earlier block reached, so after a step-back a later
// block counts only from there; false when B is absent
bool asof_match(const Job& b_job, const std::vector<AsOfBlock>& blocks, uint64_t time);
// the same as sorted, merged spans of time, which the A phase searches for each sample
std::vector<Window> asof_spans(const Job& b_job, const std::vector<AsOfBlock>& blocks);

// duration patterns
constexpr uint8_t kPatternFlag = 0x02;  // in Job::reserved_flags, descriptor flag bit 4
constexpr uint32_t kPatternExtensionBytes = 32;
constexpr uint16_t kEpisodeRecord = 0x0001, kEpisodeJoined = 0x0002;

struct PatternExtension {
  uint64_t min_hold = 0;         // T
  uint64_t max_wait = kTimeMax;  // U, all ones: no limit
  uint8_t recovery_mask = 0;
  uint8_t zero[15] = {};  // bytes 0x11 to 0x1F
};

enum SampleClass : uint8_t { kClassNone = 0, kClassHold = 1, kClassRecovery = 2 };

// samples of a block that ended OK
struct OkBlock {
  uint32_t index;
  std::vector<DecodedSample> samples;
};

// a pattern job as the reference runs it: H and R as jobs of their own, each with its share of the products
struct PatternSetup {
  bool on = false;
  PatternExtension extension;
  Job hold_job, recovery_job;
  std::vector<OkBlock> blocks;  // in block order
};

bool is_pattern(const Job& job);
// sets the pattern flag; the extension address takes descriptor field 0x48
void set_pattern(Job& job, uint64_t extension_addr);
void write_pattern_extension(uint8_t out[32], const PatternExtension& extension);
PatternExtension read_pattern_extension(const uint8_t in[32]);
// the job descriptor's pattern rules: no join flag, extension address nonzero and 64-byte aligned
bool pattern_fields_valid(const Job& job);
bool pattern_extension_valid(const Job& job, const PatternExtension& extension);
// reads and checks the extension of a pattern job; returns the completion code, kJobOk to go on
uint8_t pattern_setup(const Memory& mem, const Job& job, const Faults& faults, PatternSetup& setup);
// setup for a job and extension taken as valid, without memory
PatternSetup pattern_setup_of(const Job& job, const PatternExtension& extension);
SampleClass sample_class(const PatternSetup& setup, const DecodedSample& sample);
// episodes from the definition over the blocks that ended OK, in the order of their recovery intervals
std::vector<Episode> pattern_episodes(const PatternSetup& setup, const std::vector<OkBlock>& blocks);
// puts the episodes in place of the intervals at job end
void finish_pattern(const PatternSetup& setup, Expected& expected);
void write_episode(uint8_t out[32], const Episode& episode, uint16_t job_id);

// archives
struct ArchiveSpec {
  uint32_t blocks = 16;
  uint32_t tag = 0x54534554u;
  bool value_int = false;
  uint32_t mean_payload_bytes = 2048;
  double mean_run_bytes = 4.0;
  // segment mix, each a probability per segment
  double literal_probability = 0.2;
  uint32_t max_literal_group = 64;
  double step_change_probability = 0.05;
  double quality_change_probability = 0.05;
  double special_value_probability = 0.0;  // NaN, infinities and negative zero, binary32 only
  double long_gap_probability = 0.0;       // a gap of up to 2^40 ns before a block
  double padding_probability = 0.0;        // non-minimal varints
  double large_block_probability = 0.0;    // a block near 65,535 samples or 65,536 payload bytes
  uint64_t first_base_time = 1000000;
  uint64_t mean_step = 1000;
  uint8_t quality_low = 0, quality_high = 255;
  uint64_t window_base = 0x100000;
  uint64_t directory_addr = 0x100000;  // inside the window; payloads follow the directory
  uint64_t window_slack = 0;           // window bytes beyond the last payload
  // binary32 only: literal groups hold repeated values at times, and a group is written as an
  // XOR group when that is shorter
  bool xor_groups = false;
  double xor_block_probability = 1.0;  // share of blocks that may hold them, when on
  // integer only: signal stretches coded by the swinging-door encoder, some of them ramps
  bool linear_segments = false;
  double linear_block_probability = 1.0;  // share of blocks that may hold them, when on
  uint32_t linear_deviation = 2;
  double linear_probability = 0.5;  // share of stretches generated as ramps
};

struct Archive {
  std::vector<Header> headers;
  std::vector<std::vector<uint8_t>> payloads;
  std::vector<std::vector<Segment>> segments;  // as encoded, before any fuzzing
  std::vector<bool> xor_blocks;                // the block holds an XOR group, before any fuzzing
  std::vector<bool> linear_blocks;             // the block holds a linear segment, before any fuzzing
  uint64_t window_base = 0, window_size = 0, directory_addr = 0, window_slack = 0;
  bool value_int = false;
  uint32_t tag = 0;
  void store(Memory& mem) const;
  // lays payloads out packed after the directory and reseals every header
  void repack();
  // fills descriptor fields that follow from the archive
  void describe(Job& job) const;
};

Archive make_archive(const ArchiveSpec& spec, uint64_t seed);  // every block valid and packed as specified

// two archives for a join job: A as make_archive gives it, and B with its own tag, value type, steps and
// memory window, moved in time against A
struct PairSpec {
  ArchiveSpec a, b;
  int64_t b_shift = 0;  // B's first base minus A's
  // a gap of b_gap_min to b_gap_max ns before a B block, in the given share of blocks
  double b_gap_probability = 0.0;
  uint64_t b_gap_min = 1, b_gap_max = 1000;
  // B's steps and the distances between its bases are stretched by a whole factor until B's span
  // reaches A's, since a B block holds far fewer samples than an A block
  bool b_fit_to_a = true;
  // B's blocks are cut once their base passes the end of A's last sample plus b_tail
  bool b_cut_to_a = true;
  uint64_t b_tail = 0;
};

struct ArchivePair {
  Archive a, b;
};

ArchivePair make_archive_pair(const PairSpec& spec, uint64_t seed);
// end of an archive's last sample
uint64_t archive_end(const Archive& archive);
std::vector<Segment> random_segments(std::mt19937_64& rng, const ArchiveSpec& spec, uint32_t samples);
// samples of a segment list, worked out from the segments without encoding them; start_quality
// stands for the header's lowest quality
std::vector<DecodedSample> expand_segments(const std::vector<Segment>& segments, uint64_t base_time,
                                           uint8_t start_quality);
// header fields that follow from the segments: sample count, value and quality ranges; samples ahead
// of the first quality change take the lowest quality, which start_quality can lower further
Header summarize_block(const std::vector<Segment>& segments, uint64_t base_time, bool value_int,
                       uint8_t start_quality);

// pattern archives: blocks written piece by piece, so that the samples' classes and times are chosen
struct PatternPiece {
  enum Kind : uint8_t { Level, Pair, Ramp, Repeat } kind = Level;
  uint32_t value = 0;   // Level and Repeat: every sample's value; Pair: the first sample's
  uint32_t second = 0;  // Pair: the second sample's value
  int32_t slope = 0;    // Ramp, from the value before the piece
  uint32_t count = 1;   // samples of a Level, Ramp or Repeat
  uint64_t step = 0;    // zero keeps the step in force
};

// a run; a literal group of two; a linear segment (integer blocks); an XOR group of one value, which
// repeats the value before it as a repeat string and otherwise moves to it first (binary32 blocks)
PatternPiece level_piece(uint32_t value, uint32_t count, uint64_t step = 0);
PatternPiece pair_piece(uint32_t first, uint32_t second, uint64_t step = 0);
PatternPiece ramp_piece(int32_t slope, uint32_t count, uint64_t step = 0);
PatternPiece repeat_piece(uint32_t value, uint32_t count, uint64_t step = 0);

struct PatternBlockSpec {
  std::vector<PatternPiece> pieces;
  // base minus the end of the previous block's last sample: 0 abuts it, a gap is positive, and a
  // negative value starts the block inside that sample's step
  int64_t gap = 0;
  // nonzero: the block's base, in place of the gap, which may also step back in time
  uint64_t base = 0;
};

struct PatternArchiveSpec {
  bool value_int = true;
  uint32_t tag = 0x4E524150u;
  uint64_t first_base_time = 1000;
  uint64_t window_base = 0x100000;
  std::vector<PatternBlockSpec> blocks;
};

Archive make_pattern_archive(const PatternArchiveSpec& spec);
std::vector<Segment> pattern_segments(const PatternBlockSpec& block, bool value_int);

// random pattern archives: stretches of one class drawn from the class's values, cut into pieces
// of every kind the value type allows, with gaps, steps and block edges at random
struct PatternRandomSpec {
  uint32_t blocks = 6;
  bool value_int = true;
  std::vector<uint32_t> hold_values, recovery_values, none_values;
  uint32_t max_stretch = 12;        // samples of one class in a row
  uint32_t max_block_samples = 40;  // a block ends at the first stretch past this
  uint64_t max_step = 20;
  double gap_probability = 0.25;    // a gap of 1 to 3 steps before a block
  double inside_probability = 0.1;  // a block that starts inside the last sample's step
  double pair_probability = 0.2;    // two samples of different classes as one literal group
  double ramp_probability = 0.2;    // integer: a line towards the stretch's value
  double repeat_probability = 0.3;  // binary32: the stretch as an XOR group
};

PatternArchiveSpec random_pattern_spec(const PatternRandomSpec& spec, uint64_t seed);

// fuzzer: one fault per block, kinds bit_flip, truncation, bad_count, time_reversal, in a block
// with an XOR group also xor_control, xor_window, xor_count, xor_pad and xor_truncation, and in a
// block with a linear segment also linear_slope, linear_count, linear_tag and linear_range;
// crcs recomputed after the fault when recompute_crc
struct FuzzCase {
  uint32_t block;
  std::string kind;
  std::string detail;  // what was changed, for printing misses
  // the decoder's reading of the block alone, with its next block as the bound and no read error
  uint8_t status = kStatusNone;
  uint32_t offset = 0;
};
std::vector<FuzzCase> fuzz_archive(Archive& archive, double fraction, bool recompute_crc, uint64_t seed);

// the structural fuzz corpus: integer blocks with linear segments, or binary32 blocks with XOR groups
ArchiveSpec fuzz_corpus_spec(uint32_t blocks, bool xor_groups);

// fatal error for paths the model does not cover
[[noreturn]] void model_fatal(const char* what);

}  // namespace mcs

#endif
