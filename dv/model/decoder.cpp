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
  bool readable(uint32_t offset) {
    if (first_bad_ != kNoBadOffset && offset >= first_bad_) {
      fault(kStatusPayloadReadError, first_bad_);
      return false;
    }
    if (offset >= length_) {
      fault(kStatusTruncated, element_);
      return false;
    }
    return true;
  }

  bool take(uint8_t& byte) {
    if (!readable(position_)) return false;
    byte = payload_[position_++];
    return true;
  }

  // stream bits of an XOR group, as payload bit positions
  bool bit(uint32_t& value) {
    if (!readable(bit_ / 8)) return false;
    value = (payload_[bit_ / 8] >> (bit_ % 8)) & 1u;
    ++bit_;
    return true;
  }

  bool field(unsigned width, uint32_t& value) {
    value = 0;
    for (unsigned j = 0; j < width; ++j) {
      uint32_t next;
      if (!bit(next)) return false;
      value |= next << j;
    }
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

  // quality and time checks for count samples from time_
  bool sample_checks(uint64_t count) {
    if (quality_ < info_.quality_low || quality_ > info_.quality_high) {
      fault(kStatusQualityRange, element_);
      return false;
    }
    u128 last = static_cast<u128>(time_) + static_cast<u128>(count - 1) * step_;
    if (last + step_ > kTimeLimit || (info_.has_next && last >= info_.next_bound)) {
      fault(kStatusTimeOrder, element_);
      return false;
    }
    return true;
  }

  // count samples of value_ from time_
  bool emit(uint64_t count, DecodedElement::Kind kind) {
    uint32_t key = value_key(info_.value_int, value_);
    if (key < value_key(info_.value_int, info_.min_value) ||
        key > value_key(info_.value_int, info_.max_value)) {
      fault(kStatusValueRange, element_);
      return false;
    }
    if (!sample_checks(count)) return false;
    result_.elements.push_back({kind, element_, static_cast<uint32_t>(result_.samples.size()),
                                static_cast<uint32_t>(count)});
    for (uint64_t i = 0; i < count; ++i) {
      result_.samples.push_back({time_, value_, quality_, step_});
      time_ += step_;
    }
    samples_ += count;
    return true;
  }

  // samples v + k * s for k from 1 to count, range checked on the exact first and last
  bool emit_linear(int32_t slope, uint64_t count) {
    int64_t start = static_cast<int32_t>(value_);
    int64_t first = start + slope;
    int64_t last = start + static_cast<int64_t>(count) * slope;
    int64_t low = static_cast<int32_t>(info_.min_value);
    int64_t high = static_cast<int32_t>(info_.max_value);
    if (first < low || first > high || last < low || last > high) {
      fault(kStatusValueRange, element_);
      return false;
    }
    if (!sample_checks(count)) return false;
    result_.elements.push_back({DecodedElement::Linear, element_, static_cast<uint32_t>(result_.samples.size()),
                                static_cast<uint32_t>(count)});
    for (uint64_t k = 1; k <= count; ++k) {
      uint32_t value = static_cast<uint32_t>(start + static_cast<int64_t>(k) * slope);
      result_.samples.push_back({time_, value, quality_, step_});
      time_ += step_;
    }
    value_ = static_cast<uint32_t>(last);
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
        return emit(count, DecodedElement::Run);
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
          if (!emit(1, DecodedElement::Sample)) return false;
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
      case kTagXor: {
        if (info_.value_int) {
          fault(kStatusUnknownSegment, element_);
          return false;
        }
        uint64_t count;
        if (!varint(kCountLimit, count)) return false;
        if (!count_checks(count)) return false;
        return xor_group(count);
      }
      case kTagLinear: {
        if (!info_.value_int) {
          fault(kStatusUnknownSegment, element_);
          return false;
        }
        uint32_t slope;
        uint64_t count;
        if (!delta(slope) || !varint(kCountLimit, count)) return false;
        if (!count_checks(count)) return false;
        return emit_linear(static_cast<int32_t>(slope), count);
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

  bool xor_group(uint64_t count) {
    bit_ = 8 * position_;
    bool windowed = false;
    uint32_t lead = 0;
    uint32_t len = 0;
    uint64_t done = 0;
    while (done < count) {
      element_ = bit_ / 8;
      uint32_t first;
      if (!bit(first)) return false;

      // a repeat string stops before another code, after the last code and at a beat boundary
      if (first == 0) {
        uint64_t repeats = 1;
        while (done + repeats < count && (bit_ / 8) / kBeatBytes == element_ / kBeatBytes) {
          if (!readable(bit_ / 8)) return false;
          if ((payload_[bit_ / 8] >> (bit_ % 8)) & 1u) break;
          ++bit_;
          ++repeats;
        }
        if (!emit(repeats, DecodedElement::Run)) return false;
        done += repeats;
        continue;
      }

      uint32_t second;
      if (!bit(second)) return false;
      if (second == 0 && !windowed) {
        fault(kStatusBadXor, element_);
        return false;
      }
      if (second == 1) {
        uint32_t len_field;
        if (!field(5, lead) || !field(5, len_field)) return false;
        len = len_field + 1;
        if (lead + len > 32) {
          fault(kStatusBadXor, element_);
          return false;
        }
        windowed = true;
      }
      uint32_t meaningful;
      if (!field(len, meaningful)) return false;
      value_ ^= meaningful << (32 - lead - len);
      if (!emit(1, DecodedElement::Sample)) return false;
      ++done;
    }

    // pad bits share the last code's byte, so neither read check applies
    while (bit_ % 8 != 0) {
      if ((payload_[bit_ / 8] >> (bit_ % 8)) & 1u) {
        fault(kStatusBadXor, bit_ / 8);
        return false;
      }
      ++bit_;
    }
    position_ = bit_ / 8;
    return true;
  }

  const uint8_t* payload_;
  uint32_t length_;
  const BlockInfo& info_;
  uint32_t first_bad_;
  DecodeResult result_;
  uint32_t position_ = 0;
  uint32_t bit_ = 0;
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
