#include "mcs_model.h"

#include <cstring>

namespace mcs {

const char* status_name(uint8_t status) {
  switch (status) {
    case kStatusNone: return "NONE";
    case kStatusOk: return "OK";
    case kStatusPruned: return "PRUNED";
    case kStatusAborted: return "ABORTED";
    case kStatusDirReadError: return "DIR_READ_ERROR";
    case kStatusBadMagic: return "BAD_MAGIC";
    case kStatusHeaderCrc: return "HEADER_CRC";
    case kStatusWrongTag: return "WRONG_TAG";
    case kStatusBadValueType: return "BAD_VALUE_TYPE";
    case kStatusBounds: return "BOUNDS";
    case kStatusOrder: return "ORDER";
    case kStatusWindow: return "WINDOW";
    case kStatusLayout: return "LAYOUT";
    case kStatusHeaderReadError: return "HEADER_READ_ERROR";
    case kStatusHeaderChanged: return "HEADER_CHANGED";
    case kStatusPayloadReadError: return "PAYLOAD_READ_ERROR";
    case kStatusJoinWindows: return "JOIN_WINDOWS";
    case kStatusUnknownSegment: return "UNKNOWN_SEGMENT";
    case kStatusTruncated: return "TRUNCATED";
    case kStatusBadVarint: return "BAD_VARINT";
    case kStatusZeroCount: return "ZERO_COUNT";
    case kStatusCountOverflow: return "COUNT_OVERFLOW";
    case kStatusZeroStep: return "ZERO_STEP";
    case kStatusValueRange: return "VALUE_RANGE";
    case kStatusQualityRange: return "QUALITY_RANGE";
    case kStatusTimeOrder: return "TIME_ORDER";
    case kStatusSampleCount: return "SAMPLE_COUNT";
    case kStatusTrailingBytes: return "TRAILING_BYTES";
    case kStatusBadXor: return "BAD_XOR";
    case kStatusCrcMismatch: return "CRC_MISMATCH";
    case kStatusWatchdog: return "WATCHDOG";
    default: return "UNDEFINED";
  }
}

// directory entry
void write_header(uint8_t out[64], const Header& h) {
  std::memset(out, 0, kHeaderBytes);
  store_u32(out + 0x00, h.magic);
  store_u32(out + 0x04, h.tag);
  store_u64(out + 0x08, h.base_time);
  store_u32(out + 0x10, h.sample_count);
  out[0x14] = h.value_type;
  out[0x15] = h.quality_low;
  out[0x16] = h.quality_high;
  out[0x17] = h.reserved;
  store_u32(out + 0x18, h.min_value);
  store_u32(out + 0x1C, h.max_value);
  store_u64(out + 0x20, h.payload_offset);
  store_u32(out + 0x28, h.payload_length);
  store_u32(out + 0x2C, h.block_crc);
  store_u32(out + 0x30, h.header_crc);
}

Header read_header(const uint8_t in[64]) {
  Header h;
  h.magic = load_u32(in + 0x00);
  h.tag = load_u32(in + 0x04);
  h.base_time = load_u64(in + 0x08);
  h.sample_count = load_u32(in + 0x10);
  h.value_type = in[0x14];
  h.quality_low = in[0x15];
  h.quality_high = in[0x16];
  h.reserved = in[0x17];
  h.min_value = load_u32(in + 0x18);
  h.max_value = load_u32(in + 0x1C);
  h.payload_offset = load_u64(in + 0x20);
  h.payload_length = load_u32(in + 0x28);
  h.block_crc = load_u32(in + 0x2C);
  h.header_crc = load_u32(in + 0x30);
  return h;
}

uint32_t header_crc(const uint8_t in[64]) {
  uint8_t masked[kHeaderBytes];
  std::memcpy(masked, in, kHeaderBytes);
  std::memset(masked + 0x2C, 0, 8);
  return crc32c(masked, kHeaderBytes);
}

uint32_t block_crc(const uint8_t hdr[64], const uint8_t* payload, uint32_t length) {
  uint8_t masked[kHeaderBytes];
  std::memcpy(masked, hdr, kHeaderBytes);
  std::memset(masked + 0x2C, 0, 8);
  uint32_t state = crc32c_update(0xFFFFFFFFu, masked, kHeaderBytes);
  state = crc32c_update(state, payload, length);
  return state ^ 0xFFFFFFFFu;
}

void seal_header(Header& h, const uint8_t* payload, uint32_t length) {
  uint8_t bytes[kHeaderBytes];
  write_header(bytes, h);
  h.header_crc = header_crc(bytes);
  h.block_crc = block_crc(bytes, payload, length);
}

// job descriptor
void write_descriptor(uint8_t out[256], const Job& job) {
  std::memset(out, 0, kDescriptorBytes);
  store_u16(out + 0x00, job.job_id);
  out[0x02] = static_cast<uint8_t>((job.value_int ? 1 : 0) | (job.nan_ordered ? 2 : 0) |
                                   (job.abort_on_error ? 4 : 0) | (job.join ? 8 : 0) |
                                   (job.reserved_flags << 3));
  out[0x03] = job.version;
  store_u32(out + 0x04, job.tag);
  store_u64(out + 0x08, job.window_base);
  store_u64(out + 0x10, job.window_size);
  store_u64(out + 0x18, job.directory_addr);
  store_u32(out + 0x20, job.block_count);
  store_u16(out + 0x24, job.bucket_count);
  out[0x26] = job.term_count;
  out[0x27] = job.product_count;
  store_u64(out + 0x28, job.bucket_origin);
  store_u64(out + 0x30, job.bucket_width);
  store_u64(out + 0x38, job.status_addr);
  store_u64(out + 0x40, job.aggregate_addr);
  store_u64(out + 0x48, job.join_addr);
  for (int p = 0; p < 8; ++p) {
    out[0x50 + 2 * p] = job.products[p].use_mask;
    out[0x51 + 2 * p] = job.products[p].negate_mask;
  }
  for (int t = 0; t < 8; ++t) {
    uint8_t* term = out + 0x60 + 20 * t;
    term[0] = job.terms[t].kind;
    store_u64(term + 4, job.terms[t].low);
    store_u64(term + 12, job.terms[t].high);
  }
}

Job read_descriptor(const uint8_t in[256]) {
  Job job;
  job.job_id = load_u16(in + 0x00);
  job.value_int = (in[0x02] & 1) != 0;
  job.nan_ordered = (in[0x02] & 2) != 0;
  job.abort_on_error = (in[0x02] & 4) != 0;
  job.join = (in[0x02] & 8) != 0;
  job.reserved_flags = static_cast<uint8_t>((in[0x02] >> 3) & ~1u);
  job.version = in[0x03];
  job.tag = load_u32(in + 0x04);
  job.window_base = load_u64(in + 0x08);
  job.window_size = load_u64(in + 0x10);
  job.directory_addr = load_u64(in + 0x18);
  job.block_count = load_u32(in + 0x20);
  job.bucket_count = load_u16(in + 0x24);
  job.term_count = in[0x26];
  job.product_count = in[0x27];
  job.bucket_origin = load_u64(in + 0x28);
  job.bucket_width = load_u64(in + 0x30);
  job.status_addr = load_u64(in + 0x38);
  job.aggregate_addr = load_u64(in + 0x40);
  job.join_addr = load_u64(in + 0x48);
  for (int p = 0; p < 8; ++p) {
    job.products[p].use_mask = in[0x50 + 2 * p];
    job.products[p].negate_mask = in[0x51 + 2 * p];
  }
  for (int t = 0; t < 8; ++t) {
    const uint8_t* term = in + 0x60 + 20 * t;
    job.terms[t].kind = term[0];
    job.terms[t].low = load_u64(term + 4);
    job.terms[t].high = load_u64(term + 12);
  }
  return job;
}

namespace {

using u128 = unsigned __int128;
constexpr u128 kAddressEnd = static_cast<u128>(1) << 64;

// rules the job descriptor and the second descriptor share
bool shared_fields_valid(uint8_t version, uint32_t block_count, uint8_t term_count, uint8_t product_count,
                         const Product* products, const Term* terms, uint64_t window_base,
                         uint64_t window_size, uint64_t directory_addr) {
  if (version != 1) return false;
  if (block_count == 0 || block_count > kMaxBlocks) return false;
  if (term_count > 8 || product_count == 0 || product_count > 8) return false;

  // a term counts as used when an active product has it in its use mask
  uint8_t term_limit = static_cast<uint8_t>(term_count >= 8 ? 0xFF : (1u << term_count) - 1);
  uint8_t used = 0;
  for (unsigned p = 0; p < product_count; ++p) {
    const Product& product = products[p];
    if ((product.use_mask | product.negate_mask) & ~term_limit) return false;
    used |= product.use_mask;
  }
  for (unsigned t = 0; t < 8; ++t) {
    if (!(used & (1u << t))) continue;
    const Term& term = terms[t];
    if (term.kind > kTermQuality) return false;
    if (term.kind == kTermQuality && (term.low > 255 || term.high > 255)) return false;
  }

  if (window_base % 32 != 0 || window_size == 0) return false;
  // a window that ends exactly at 2^64 is taken as not passing it
  if (static_cast<u128>(window_base) + window_size > kAddressEnd) return false;
  if (directory_addr % 64 != 0) return false;
  u128 directory_end = static_cast<u128>(directory_addr) + 64ull * block_count;
  u128 window_end = static_cast<u128>(window_base) + window_size;
  if (directory_addr < window_base || directory_end > window_end) return false;
  return true;
}

}  // namespace

bool is_join(const Job& job) { return job.join || (job.reserved_flags & 1) != 0; }

bool descriptor_valid(const Job& job) {
  if ((job.reserved_flags & ~(1u | kPatternFlag)) != 0 || !pattern_fields_valid(job)) return false;
  if (!shared_fields_valid(job.version, job.block_count, job.term_count, job.product_count, job.products,
                           job.terms, job.window_base, job.window_size, job.directory_addr)) {
    return false;
  }
  if (job.bucket_count > kMaxBuckets || (job.bucket_count != 0 && job.bucket_width == 0)) return false;
  if (is_join(job) && (job.join_addr == 0 || job.join_addr % kDescriptorBytes != 0)) return false;
  if (job.aggregate_addr % 32 != 0) return false;
  unsigned __int128 aggregate_end =
      static_cast<unsigned __int128>(job.aggregate_addr) + 64 + 32ull * job.bucket_count;
  if (aggregate_end > (static_cast<unsigned __int128>(1) << 64)) return false;
  return true;
}

void write_join_descriptor(uint8_t out[256], const JoinDescriptor& b) {
  std::memset(out, 0, kDescriptorBytes);
  store_u16(out + 0x00, b.zero0);
  out[0x02] = static_cast<uint8_t>((b.value_int ? 1 : 0) | (b.nan_ordered ? 2 : 0) | (b.reserved_flags << 2));
  out[0x03] = b.version;
  store_u32(out + 0x04, b.tag);
  store_u64(out + 0x08, b.window_base);
  store_u64(out + 0x10, b.window_size);
  store_u64(out + 0x18, b.directory_addr);
  store_u32(out + 0x20, b.block_count);
  store_u16(out + 0x24, b.zero24);
  out[0x26] = b.term_count;
  out[0x27] = b.product_count;
  store_u64(out + 0x28, b.join_base);
  store_u64(out + 0x30, b.join_size);
  store_u64(out + 0x38, b.status_addr);
  store_u64(out + 0x40, b.asof_limit);
  store_u64(out + 0x48, b.zero48);
  for (int p = 0; p < 8; ++p) {
    out[0x50 + 2 * p] = b.products[p].use_mask;
    out[0x51 + 2 * p] = b.products[p].negate_mask;
  }
  for (int t = 0; t < 8; ++t) {
    uint8_t* term = out + 0x60 + 20 * t;
    term[0] = b.terms[t].kind;
    store_u64(term + 4, b.terms[t].low);
    store_u64(term + 12, b.terms[t].high);
  }
}

JoinDescriptor read_join_descriptor(const uint8_t in[256]) {
  JoinDescriptor b;
  b.zero0 = load_u16(in + 0x00);
  b.value_int = (in[0x02] & 1) != 0;
  b.nan_ordered = (in[0x02] & 2) != 0;
  b.reserved_flags = static_cast<uint8_t>(in[0x02] >> 2);
  b.version = in[0x03];
  b.tag = load_u32(in + 0x04);
  b.window_base = load_u64(in + 0x08);
  b.window_size = load_u64(in + 0x10);
  b.directory_addr = load_u64(in + 0x18);
  b.block_count = load_u32(in + 0x20);
  b.zero24 = load_u16(in + 0x24);
  b.term_count = in[0x26];
  b.product_count = in[0x27];
  b.join_base = load_u64(in + 0x28);
  b.join_size = load_u64(in + 0x30);
  b.status_addr = load_u64(in + 0x38);
  b.asof_limit = load_u64(in + 0x40);
  b.zero48 = load_u64(in + 0x48);
  for (int p = 0; p < 8; ++p) {
    b.products[p].use_mask = in[0x50 + 2 * p];
    b.products[p].negate_mask = in[0x51 + 2 * p];
  }
  for (int t = 0; t < 8; ++t) {
    const uint8_t* term = in + 0x60 + 20 * t;
    b.terms[t].kind = term[0];
    b.terms[t].low = load_u64(term + 4);
    b.terms[t].high = load_u64(term + 12);
  }
  return b;
}

bool join_descriptor_valid(const JoinDescriptor& b) {
  if (b.zero0 != 0 || b.zero24 != 0 || b.zero48 != 0 || b.reserved_flags != 0) return false;
  if (!shared_fields_valid(b.version, b.block_count, b.term_count, b.product_count, b.products, b.terms,
                           b.window_base, b.window_size, b.directory_addr)) {
    return false;
  }
  if (b.join_base % 32 != 0) return false;
  if (b.join_size == 0 || b.join_size % kWindowBytes != 0) return false;
  if (static_cast<u128>(b.join_base) + b.join_size > kAddressEnd) return false;
  return true;
}

Job join_b_job(const Job& job, const JoinDescriptor& b) {
  Job phase;
  phase.job_id = job.job_id;
  phase.value_int = b.value_int;
  phase.nan_ordered = b.nan_ordered;
  phase.abort_on_error = job.abort_on_error;
  phase.tag = b.tag;
  phase.window_base = b.window_base;
  phase.window_size = b.window_size;
  phase.directory_addr = b.directory_addr;
  phase.block_count = b.block_count;
  phase.term_count = b.term_count;
  phase.product_count = b.product_count;
  phase.status_addr = b.status_addr;
  for (int i = 0; i < 8; ++i) {
    phase.products[i] = b.products[i];
    phase.terms[i] = b.terms[i];
  }
  return phase;
}

void write_aggregates(uint8_t out[64], const Aggregates& a) {
  std::memset(out, 0, kAggregateBytes);
  store_u64(out + 0x00, a.count);
  store_u64(out + 0x08, a.time_in_range);
  store_u32(out + 0x10, a.min_value);
  store_u32(out + 0x14, a.max_value);
  store_u64(out + 0x18, a.first_time);
  store_u32(out + 0x20, a.first_value);
  store_u32(out + 0x24, a.last_value);
  store_u64(out + 0x28, a.last_time);
  store_u64(out + 0x30, static_cast<uint64_t>(a.sum));
  store_u32(out + 0x38, (a.sum_overflow ? 1u : 0u) | (a.any_match ? 2u : 0u));
}

std::vector<uint8_t> bucket_bytes(const std::vector<Bucket>& buckets) {
  std::vector<uint8_t> out(buckets.size() * kBucketBytes, 0);
  for (size_t b = 0; b < buckets.size(); ++b) {
    uint8_t* entry = out.data() + b * kBucketBytes;
    store_u64(entry + 0x00, buckets[b].count);
    store_u64(entry + 0x08, buckets[b].time_in_range);
    store_u32(entry + 0x10, buckets[b].min_value);
    store_u32(entry + 0x14, buckets[b].max_value);
  }
  return out;
}

}  // namespace mcs
