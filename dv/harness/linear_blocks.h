#pragma once

#include <cstdint>
#include <vector>

#include "checks.h"
#include "mcs_model.h"

namespace tb {

// a segment or raw bytes, in payload order
struct LinearPart {
  bool raw = false;
  mcs::Segment segment;
  std::vector<uint8_t> bytes;
};

struct LinearPlan {
  std::vector<LinearPart> parts;
  uint64_t base_time = 0;
  uint8_t start_quality = 192;
};

// an integer block written part by part, with the exact value tracked for the next part
class LinearBuilder {
 public:
  explicit LinearBuilder(uint64_t step = 0);

  LinearBuilder& run(int32_t target, uint32_t count);
  LinearBuilder& literal(const std::vector<int32_t>& targets);
  LinearBuilder& line(int32_t slope, uint32_t count, uint8_t padding = 0);
  // a line from the current value to target, whose distance the count must divide
  LinearBuilder& ramp(int32_t target, uint32_t count);
  LinearBuilder& step(uint64_t step);
  LinearBuilder& quality(uint8_t quality);
  LinearBuilder& segment(const mcs::Segment& segment);
  LinearBuilder& raw(const std::vector<uint8_t>& bytes);
  LinearPlan end();

  LinearPlan plan;
  int64_t value = 0;
};

// where the encoder put a linear segment and the samples it codes
struct LineSite {
  uint32_t offset;
  uint32_t bytes;
  int32_t slope;
  uint32_t count;
  uint32_t first_sample;
  int64_t first, last;
  uint64_t first_time, step;
};

struct LinearBlock {
  std::vector<uint8_t> payload;
  // samples the plan means to code, values wrapped to 32 bits, up to the first raw part
  std::vector<mcs::DecodedSample> samples;
  std::vector<LineSite> lines;
  // payload offset of every part, raw parts included
  std::vector<uint32_t> offsets;
  // parts that emit samples, a literal group counting one per value
  uint32_t elements = 0;
  bool raw = false;
  bool only_linear = false;
  mcs::Header header;
};

// the linear encoding is written here from the specification, apart from the model's
std::vector<uint8_t> linear_bytes(int32_t slope, uint32_t count, uint8_t padding = 0);
LinearBlock encode_linear(const LinearPlan& plan);
uint64_t linear_end(const LinearPlan& plan);
void chain_linear(std::vector<LinearPlan>& plans, uint64_t first, uint64_t gap = 0);

// packs the plans after a directory at window_base and seals every header
mcs::Archive linear_archive(const std::vector<LinearPlan>& plans, std::vector<LinearBlock>& blocks,
                            uint64_t window_base, bool value_int = true,
                            uint32_t tag = 0x54534554u);
// the same for large archives: each block is held against the model's decode as it is encoded,
// and its samples are dropped
mcs::Archive checked_linear_archive(Checks& checks, const std::vector<LinearPlan>& plans,
                                    std::vector<LinearBlock>& blocks, uint64_t window_base);

// the model decodes each listed block, or every block without raw parts, as the plan means
void check_linear_samples(Checks& checks, const mcs::Archive& archive,
                          const std::vector<LinearBlock>& blocks,
                          const std::vector<uint32_t>& indices = {});

// edges of a job: each value term's low bound and high bound plus one, distinct and sorted,
// the time terms' edges, and the bucket edges when the job has buckets
struct JobEdges {
  std::vector<int64_t> values;
  std::vector<uint64_t> times;
  bool buckets = false;
  uint64_t origin = 0, width = 0;
  uint32_t count = 0;
};
JobEdges job_edges(const mcs::Job& job);

// the cuts that a job's edges make in the linear segments, worked out from each segment's
// samples, which check_linear_samples holds against the model
struct LinearStats {
  uint64_t blocks = 0, only_linear_blocks = 0;
  uint64_t elements = 0;
  uint64_t lines = 0, line_bytes = 0, line_samples = 0;
  // lines with a value edge strictly inside, the distinct value cuts and the edges crossed
  uint64_t crossing_lines = 0, value_cuts = 0, crossings = 0;
  uint64_t by_cuts[4] = {0, 0, 0, 0};
  // lines whose edges share a cut index, lines crossing two edges or more, and the most edges
  // one line crosses
  uint64_t shared_cuts = 0, multiple_crossing_lines = 0, most_crossings = 0;
  uint64_t time_cuts = 0, bucket_cuts = 0;
  uint64_t time_value_same = 0, bucket_value_same = 0;
  uint64_t beat_straddles = 0;
  void add(const LinearBlock& block, const JobEdges& edges);
  // pieces leaving the splitter and piece walk: elements plus every cut
  uint64_t pieces() const { return elements + value_cuts + time_cuts + bucket_cuts; }
};

LinearStats linear_stats(const std::vector<LinearBlock>& blocks, const mcs::Job& job,
                         uint32_t first_block = 0, uint32_t count = ~0u);
// cover points of the cuts in a job's blocks
void cover_linear(const LinearStats& stats);
void print_linear(const char* name, const LinearStats& stats);

// a random integer block of runs, literal groups, step and quality changes and linear segments
struct LinearMix {
  double line_probability = 0.6;
  double literal_probability = 0.1;
  double step_probability = 0.05;
  double quality_probability = 0.05;
  uint32_t target_samples = 2000;
  uint32_t max_count = 300;
  int32_t max_slope = 400;
  int32_t centre = 0;
  int32_t spread = 100000;
};
LinearPlan random_linear_plan(Random& random, const LinearMix& mix);

}  // namespace tb
