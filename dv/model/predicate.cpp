#include "mcs_model.h"

namespace mcs {

namespace {

constexpr uint32_t kNegativeInfinityKey = 0x007FFFFFu;
constexpr uint32_t kPositiveInfinityKey = 0xFF800000u;

// the NaN policy is applied to binary32 jobs only
bool value_term(const Job& job, const Term& term, uint32_t value) {
  if (!job.value_int && !job.nan_ordered && is_nan(value)) return false;
  uint32_t key = value_key(job.value_int, value);
  uint32_t low = value_key(job.value_int, static_cast<uint32_t>(term.low));
  uint32_t high = value_key(job.value_int, static_cast<uint32_t>(term.high));
  return low <= key && key <= high;
}

bool term_matches(const Job& job, const Term& term, uint32_t value, uint64_t time, uint8_t quality) {
  switch (term.kind) {
    case kTermValue: return value_term(job, term, value);
    case kTermTime: return term.low <= time && time <= term.high;
    case kTermQuality: return term.low <= quality && quality <= term.high;
    default: model_fatal("term kind above 2 reached the predicate");
  }
}

// an empty term range is disjoint from every block range
Tristate range_term(uint64_t term_low, uint64_t term_high, uint64_t block_low, uint64_t block_high) {
  if (term_low > term_high || block_high < term_low || block_low > term_high) return kFalse;
  if (term_low <= block_low && block_high <= term_high) return kTrue;
  return kUnknown;
}

Tristate zone_term(const Job& job, const Term& term, const ZoneRange& zone) {
  switch (term.kind) {
    case kTermValue: {
      uint32_t block_low = value_key(job.value_int, zone.min_value);
      uint32_t block_high = value_key(job.value_int, zone.max_value);
      Tristate result = range_term(value_key(job.value_int, static_cast<uint32_t>(term.low)),
                                   value_key(job.value_int, static_cast<uint32_t>(term.high)),
                                   block_low, block_high);
      bool reaches_nan = block_low < kNegativeInfinityKey || block_high > kPositiveInfinityKey;
      if (result == kTrue && !job.value_int && !job.nan_ordered && reaches_nan) return kUnknown;
      return result;
    }
    case kTermTime: return range_term(term.low, term.high, zone.time_low, zone.time_high);
    case kTermQuality: return range_term(term.low, term.high, zone.quality_low, zone.quality_high);
    default: model_fatal("term kind above 2 reached the zone map");
  }
}

}  // namespace

uint32_t float_key(uint32_t bits) {
  uint32_t folded = bits == 0x80000000u ? 0u : bits;
  return (folded & 0x80000000u) ? ~folded : (folded | 0x80000000u);
}

uint32_t value_key(bool value_int, uint32_t bits) {
  return value_int ? (bits ^ 0x80000000u) : float_key(bits);
}

bool is_nan(uint32_t bits) { return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x007FFFFFu) != 0; }

bool sample_matches(const Job& job, uint32_t value, uint64_t time, uint8_t quality) {
  for (unsigned p = 0; p < job.product_count; ++p) {
    const Product& product = job.products[p];
    bool all = true;
    for (unsigned t = 0; t < 8; ++t) {
      if (!(product.use_mask & (1u << t))) continue;
      bool term = term_matches(job, job.terms[t], value, time, quality);
      if (product.negate_mask & (1u << t)) term = !term;
      all = all && term;
    }
    if (all) return true;
  }
  return false;
}

Tristate zone_predicate(const Job& job, const ZoneRange& zone) {
  bool any_unknown = false;
  for (unsigned p = 0; p < job.product_count; ++p) {
    const Product& product = job.products[p];
    bool product_false = false;
    bool product_true = true;
    for (unsigned t = 0; t < 8; ++t) {
      if (!(product.use_mask & (1u << t))) continue;
      Tristate term = zone_term(job, job.terms[t], zone);
      if ((product.negate_mask & (1u << t)) && term != kUnknown) term = term == kTrue ? kFalse : kTrue;
      if (term == kFalse) product_false = true;
      if (term != kTrue) product_true = false;
    }
    if (product_false) continue;
    if (product_true) return kTrue;
    any_unknown = true;
  }
  return any_unknown ? kUnknown : kFalse;
}

}  // namespace mcs
