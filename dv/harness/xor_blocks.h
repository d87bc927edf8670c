#pragma once

#include <cstdint>
#include <vector>

#include "checks.h"
#include "mcs_model.h"

namespace tb {

struct XorCode {
  enum Kind : uint8_t { Repeat, Reuse, Window } kind = Repeat;
  uint8_t lead = 0;
  // meaningful bits, 1 to 32, and the field written for a new window (len - 1 unless raw_len)
  uint8_t len = 0;
  uint32_t bits = 0;
  // new window whose len field is written as given, for lead + len above 32
  bool raw_len = false;
};

XorCode repeat_code();
XorCode reuse_code(uint8_t len, uint32_t bits);
XorCode window_code(uint8_t lead, uint8_t len, uint32_t bits);
// bits a code takes in the stream
unsigned code_bits(const XorCode& code);
// pattern a code XORs into the value under the window in force
uint32_t code_pattern(const XorCode& code, uint8_t lead, uint8_t len);

struct XorGroup {
  std::vector<XorCode> codes;
  // count field, the number of codes when negative
  int64_t count = -1;
  uint8_t count_padding = 0;
  // pad bits from the first one up
  uint8_t pad = 0;
};

// a segment, an XOR group or raw bytes, in payload order
struct Piece {
  enum Kind { Segment, Group, Raw } kind = Segment;
  mcs::Segment segment;
  XorGroup group;
  std::vector<uint8_t> raw;
};

Piece piece(const mcs::Segment& segment);
Piece piece(const XorGroup& group);
Piece raw_piece(const std::vector<uint8_t>& bytes);

struct XorPlan {
  std::vector<Piece> pieces;
  uint64_t base_time = 0;
  uint8_t start_quality = 192;
};

// where the encoder put each code and repeat string, in payload bits
struct CodeSite {
  uint32_t bit;
  uint32_t bits;
  XorCode::Kind kind;
  uint32_t group;
};

struct RepeatString {
  enum End { Code, Count, Beat } end;
  uint32_t first_bit;
  uint32_t codes;
  uint32_t group;
  uint32_t first_sample;
};

struct GroupSite {
  uint32_t offset;      // tag byte
  uint32_t first_bit;   // first code bit
  uint32_t end_bit;     // bit after the last code
  uint32_t end_offset;  // byte after the pad bits
};

struct EncodedBlock {
  std::vector<uint8_t> payload;
  std::vector<CodeSite> codes;
  std::vector<RepeatString> strings;
  std::vector<GroupSite> groups;
  // samples the plan means to code, worked out without the decoder's checks
  std::vector<mcs::DecodedSample> samples;
  mcs::Header header;
};

EncodedBlock encode_plan(const XorPlan& plan, bool value_int = false);
// time after the plan's last sample
uint64_t plan_end(const XorPlan& plan);
// bases follow one another with a gap, from first
void chain_plans(std::vector<XorPlan>& plans, uint64_t first, uint64_t gap = 0);

// packs the plans after a directory at window_base and seals every header
mcs::Archive xor_archive(const std::vector<XorPlan>& plans, std::vector<EncodedBlock>& blocks,
                         uint64_t window_base, bool value_int = false,
                         uint32_t tag = 0x54534554u);

// codes that walk the value through a sequence, each with the shortest code: repeat for an
// unchanged value, reuse when the window in force holds the pattern, else a tight new window
class XorWriter {
 public:
  explicit XorWriter(uint32_t value = 0) : value_(value) {}
  XorCode next(uint32_t target);
  // a new group starts without a window
  void start_group() { has_window_ = false; }
  XorGroup group(const std::vector<uint32_t>& targets);
  uint32_t value() const { return value_; }
  void set_value(uint32_t value) { value_ = value; }

 private:
  uint32_t value_;
  bool has_window_ = false;
  uint8_t lead_ = 0;
  uint8_t len_ = 0;
};

// a random float block of runs, literal groups, step and quality changes and XOR groups
struct XorMix {
  double xor_probability = 0.5;
  double repeat_probability = 0.4;
  double special_probability = 0.02;
  uint32_t max_group = 300;
  uint32_t target_samples = 2000;
  double step_probability = 0.05;
  double quality_probability = 0.05;
  double literal_probability = 0.1;
};
XorPlan random_xor_plan(Random& random, const XorMix& mix, uint32_t& value);

struct XorStats {
  uint64_t codes[3] = {0, 0, 0};
  uint64_t code_bits = 0;
  uint64_t strings = 0, string_codes = 0;
  uint64_t strings_by_end[3] = {0, 0, 0};
  uint64_t longest_string = 0;
  uint64_t groups = 0;
  // code lengths in bits, 1 to 44
  uint64_t length_histogram[45] = {};
  void add(const EncodedBlock& block);
};

// cover points of the codes and strings in a block
void cover_block(const EncodedBlock& block);

// the model decodes each listed block as the plan means: status OK and the planned samples
void check_model_samples(Checks& checks, const mcs::Archive& archive,
                         const std::vector<EncodedBlock>& blocks,
                         const std::vector<uint32_t>& indices);

}  // namespace tb
