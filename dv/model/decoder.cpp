#include "mcs_model.h"

namespace mcs {

namespace {

using u128 = unsigned __int128;

constexpr u128 kTimeLimit = (static_cast<u128>(1) << 64) - 1;
constexpr uint32_t kMaxCount = 65535;

struct VarintLimit {
  unsigned bytes;
  uint8_t last_max;
};

constexpr VarintLimit kDeltaLimit = {5, 0x0F};
constexpr VarintLimit kCountLimit = {3, 0x7F};
constexpr VarintLimit kStepLimit = {10, 0x01};

class Decoder {
 public:
  Decoder(const uint8_t* payload, uint32_t length, const BlockInfo& info, uint32_t first_bad_offset)
      : payload_(payload), length_(length), info_(info), first_bad_(first_bad_offset) {}

  DecodeResult run(bool crc_ok) {
    time_ = info_.base_time;
    quality_ = info_.quality_low;
    while (result_.status == kStatusNone) {
      if (!element()) break;
    }
    if (result_.status == kStatusNone) {
      result_.status = crc_ok ? kStatusOk : kStatusCrcMismatch;
      result_.offset = crc_ok ? 0 : length_;
    }
    return result_;
  }

 private:
  void fault(uint8_t status, uint32_t offset) {
    result_.status = status;
    result_.offset = offset;
  }

  // the two checks made before any byte is examined
  bool take(uint8_t& byte) {
    if (first_bad_ != kNoBadOffset && position_ >= first_bad_) {
      fault(kStatusPayloadReadError, first_bad_);
      return false;
    }
    if (position_ >= length_) {
      fault(kStatusTruncated, element_);
      return false;
    }
    byte = payload_[position_++];
    return true;
  }

  bool varint(const VarintLimit& limit, uint64_t& value) {
    value = 0;
    for (unsigned i = 0; i < limit.bytes; ++i) {
      uint8_t byte;
      if (!take(byte)) return false;
      if (i + 1 == limit.bytes && byte > limit.last_max) {
        // reported at the element offset like every other decoder code
        fault(kStatusBadVarint, element_);
        return false;
      }
      value |= static_cast<uint64_t>(byte & 0x7Fu) << (7 * i);
      if (!(byte & 0x80u)) break;
    }
    return true;
  }

  bool delta(uint32_t& out) {
    uint64_t coded;
    if (!varint(kDeltaLimit, coded)) return false;
    uint32_t bits = static_cast<uint32_t>(coded);
    out = (bits >> 1) ^ (0u - (bits & 1u));
    return true;
  }

  bool count_checks(uint64_t count) {
    if (count == 0) {
      fault(kStatusZeroCount, element_);
      return false;
    }
    if (count > kMaxCount || samples_ + count > info_.sample_count) {
      fault(kStatusCountOverflow, element_);
      return false;
    }
    return true;
  }

  // value, quality and time checks for count samples of value_ from time_
  bool emit(uint64_t count) {
    uint32_t key = value_key(info_.value_int, value_);
    if (key < value_key(info_.value_int, info_.min_value) ||
        key > value_key(info_.value_int, info_.max_value)) {
      fault(kStatusValueRange, element_);
      return false;
    }
    if (quality_ < info_.quality_low || quality_ > info_.quality_high) {
      fault(kStatusQualityRange, element_);
      return false;
    }
    u128 last = static_cast<u128>(time_) + static_cast<u128>(count - 1) * step_;
    if (last + step_ > kTimeLimit || (info_.has_next && last >= info_.next_bound)) {
      fault(kStatusTimeOrder, element_);
      return false;
    }
    for (uint64_t i = 0; i < count; ++i) {
      result_.samples.push_back({time_, value_, quality_, step_});
      time_ += step_;
    }
    samples_ += count;
    return true;
  }

  // returns false once decoding has ended
  bool element() {
    element_ = position_;
    uint8_t tag;
    if (!take(tag)) return false;

    switch (tag) {
      case kTagRun: {
        uint32_t value_delta;
        uint64_t count;
        if (!delta(value_delta) || !varint(kCountLimit, count)) return false;
        if (!count_checks(count)) return false;
        value_ += value_delta;
        return emit(count);
      }
      case kTagLiteral: {
        uint64_t count;
        if (!varint(kCountLimit, count)) return false;
        if (!count_checks(count)) return false;
        for (uint64_t i = 0; i < count; ++i) {
          element_ = position_;
          uint32_t sample_delta;
          if (!delta(sample_delta)) return false;
          value_ += sample_delta;
          if (!emit(1)) return false;
        }
        return true;
      }
      case kTagStep: {
        uint64_t step;
        if (!varint(kStepLimit, step)) return false;
        if (step == 0) {
          fault(kStatusZeroStep, element_);
          return false;
        }
        step_ = step;
        return true;
      }
      case kTagQuality: {
        uint8_t quality;
        if (!take(quality)) return false;
        quality_ = quality;
        return true;
      }
      case kTagEnd:
        if (samples_ < info_.sample_count) {
          fault(kStatusSampleCount, element_);
        } else if (position_ < length_) {
          // bytes after the marker are never examined, so a read error there does not count
          fault(kStatusTrailingBytes, position_);
        }
        return false;
      default:
        fault(kStatusUnknownSegment, element_);
        return false;
    }
  }

  const uint8_t* payload_;
  uint32_t length_;
  const BlockInfo& info_;
  uint32_t first_bad_;
  DecodeResult result_;
  uint32_t position_ = 0;
  uint32_t element_ = 0;
  uint32_t value_ = 0;
  uint64_t time_ = 0;
  uint64_t step_ = 1;
  uint8_t quality_ = 0;
  uint64_t samples_ = 0;
};

}  // namespace

DecodeResult decode_block(const uint8_t* payload, uint32_t length, const BlockInfo& info,
                          uint32_t first_bad_offset, bool crc_ok) {
  Decoder decoder(payload, length, info, first_bad_offset);
  return decoder.run(crc_ok);
}

}  // namespace mcs
