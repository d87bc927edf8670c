#pragma once

#include <cstdint>
#include <vector>

#include "bench.h"
#include "host.h"
#include "mcs_model.h"
#include "scenario.h"

namespace tb {

constexpr uint32_t kTagB = 0x42424242u;
constexpr uint64_t kNoLimit = ~uint64_t(0);
constexpr uint64_t kWindowA = 0x100000;
constexpr uint64_t kWindowB = 0x800000;

// directed join tests run on a short memory latency to keep their cycle count down
void quick_memory(Bench& bench);

BlockPlan plan_at(uint64_t base, const std::vector<mcs::Segment>& segments);
mcs::Archive archive_a(const std::vector<BlockPlan>& plans, bool value_int = true, uint64_t window = kWindowA);
mcs::Archive archive_b(const std::vector<BlockPlan>& plans, bool value_int = true, uint64_t window = kWindowB);
// a B descriptor whose predicate is value == the given integer
mcs::JoinDescriptor b_equal(const mcs::Archive& b, int32_t value, uint64_t limit = kNoLimit);
// a value range that cuts through a B archive, as middle_value_term does for A
void b_middle_term(mcs::JoinDescriptor& b, const mcs::Archive& archive);

// header of block k with its crcs as given, the header crc sealed again
void break_block_crc(mcs::Archive& archive, uint32_t block);

// a pair of generated archives whose time spans overlap, A integer and B of either type
mcs::PairSpec pair_spec(Random& random, bool b_int, uint32_t a_blocks, uint32_t a_payload);

// window edges against the samples of an A archive: edges that put two neighbouring samples of one
// run, one linear segment or one string of repeated values in an XOR group on different sides, those
// that part other neighbours, and edges on a sample
struct EdgeCount {
  unsigned in_runs = 0, in_lines = 0, in_strings = 0, between_samples = 0, on_samples = 0;
  unsigned runs_cut = 0;  // runs with at least one edge inside
};
EdgeCount count_edges(const mcs::Archive& a, const std::vector<mcs::Window>& windows);

// decoded samples of the blocks of an archive that the engine ended OK
std::vector<std::vector<mcs::DecodedSample>> ok_samples(Bench& bench, const mcs::Archive& archive,
                                                        uint64_t status_addr, bool value_int);

}  // namespace tb
