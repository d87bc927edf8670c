#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_integrity.h"
#include "mcs_model.h"
#include "verilated.h"

namespace {

// block info entries a lane keeps, one per lane credit of the dispatcher
constexpr size_t kLaneBlocks = 4;

int g_checks = 0, g_failed = 0;
uint64_t g_cycle = 0;

void check(bool ok, const char* what, long long a = 0, long long b = 0) {
  ++g_checks;
  if (!ok && ++g_failed <= 30) {
    std::printf("FAIL cycle %llu: %s (%lld, %lld)\n", (unsigned long long)g_cycle, what, a, b);
  }
}

// a skipped block drains zero filler beats from filler_from on, and its crc covers them
struct Block {
  std::vector<uint8_t> payload;
  uint32_t state, crc;
  bool expect_ok;
  size_t filler_from = SIZE_MAX;
  size_t next_beat = 0;
};

struct ExpectedBeat {
  int lane;
  uint8_t bytes[32];
  int count;
  bool first, last, read_error, filler;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  uint64_t seed = 1;
  if (const char* arg = context.commandArgsPlusMatch("seed=")) {
    if (std::strlen(arg) > 6) seed = std::strtoull(arg + 6, nullptr, 0);
  }
  std::mt19937_64 rng(seed);
  Vtb_integrity top(&context);
  auto tick = [&]() {
    top.clk_i = 0;
    top.eval();
    top.clk_i = 1;
    top.eval();
    ++g_cycle;
  };
  top.rst_ni = 0;
  top.job_start_i = 0;
  top.abort_i = 0;
  top.drain_valid_i = 0;
  top.drain_filler_i = 0;
  top.drain_window_i = 0;
  top.block_valid_i = 0;
  for (int i = 0; i < 4; ++i) tick();
  top.rst_ni = 1;
  tick();
  top.job_start_i = 1;
  tick();
  top.job_start_i = 0;

  const int kBlocksPerLane = 60;
  int fillers_planned = 0;
  int filler_beats_seen = 0;
  std::vector<std::deque<Block>> to_give(8), in_flight(8);
  std::vector<std::deque<bool>> verdicts(8);
  for (int l = 0; l < 8; ++l) {
    for (int b = 0; b < kBlocksPerLane; ++b) {
      Block block;
      size_t length = 1 + rng() % (rng() % 4 == 0 ? 65536 : 300);
      block.payload.resize(length);
      for (auto& byte : block.payload) byte = uint8_t(rng());
      uint8_t header[64];
      for (auto& byte : header) byte = uint8_t(rng());
      std::memset(header + 0x2c, 0, 8);
      block.state = mcs::crc32c_update(0xffffffffu, header, 64);
      uint32_t good = ~mcs::crc32c_update(block.state, block.payload.data(), length);
      block.expect_ok = rng() % 3 != 0;
      block.crc = block.expect_ok ? good : good ^ (1u << (rng() % 32));
      if (rng() % 5 == 0) {
        size_t beats = (length + 31) / 32;
        block.filler_from = rng() % beats;
        std::vector<uint8_t> delivered(block.payload);
        std::fill(delivered.begin() + 32 * block.filler_from, delivered.end(), 0);
        uint32_t seen = ~mcs::crc32c_update(block.state, delivered.data(), length);
        block.expect_ok = seen == block.crc;
        ++fillers_planned;
      }
      to_give[l].push_back(block);
    }
  }

  std::deque<ExpectedBeat> expected_beats;
  uint64_t last_progress = 0;
  int verdicts_seen = 0;
  uint64_t full_lane_cycles = 0;
  int window_beats = 0;
  while (verdicts_seen < 8 * kBlocksPerLane && g_cycle - last_progress < 2000) {
    // block info, kLaneBlocks per lane at most in flight, one per lane credit
    uint8_t valid = 0;
    for (int l = 0; l < 8; ++l) {
      if (!to_give[l].empty() && in_flight[l].size() < kLaneBlocks && rng() % 2) {
        valid |= 1u << l;
        const Block& block = to_give[l].front();
        uint32_t* lengths = top.block_length_i.data();
        for (int bit = 0; bit < 17; ++bit) {
          int pos = 17 * l + bit;
          uint32_t mask = 1u << (pos % 32);
          uint32_t length = uint32_t(block.payload.size());
          if ((length >> bit) & 1) lengths[pos / 32] |= mask; else lengths[pos / 32] &= ~mask;
        }
        top.block_state_i[l] = block.state;
        top.block_crc_i[l] = block.crc;
      }
    }
    top.block_valid_i = valid;

    // one drain beat across all lanes, from a lane whose block info was taken
    std::vector<int> ready_lanes;
    for (int l = 0; l < 8; ++l) if (!in_flight[l].empty()) ready_lanes.push_back(l);
    top.drain_valid_i = 0;
    top.drain_window_i = 0;
    int popped_lane = -1;
    if (!ready_lanes.empty() && rng() % 4 != 0) {
      int l = ready_lanes[rng() % ready_lanes.size()];
      Block& block = in_flight[l].front();
      size_t beats = (block.payload.size() + 31) / 32;
      ExpectedBeat want;
      want.lane = l;
      want.first = block.next_beat == 0;
      want.last = block.next_beat + 1 == beats;
      size_t offset = 32 * block.next_beat;
      want.count = int(std::min<size_t>(32, block.payload.size() - offset));
      want.filler = block.next_beat >= block.filler_from;
      uint8_t data[32];
      for (auto& byte : data) byte = want.filler ? 0 : uint8_t(rng());
      if (!want.filler) std::memcpy(data, block.payload.data() + offset, want.count);
      std::memcpy(want.bytes, data, 32);
      for (int w = 0; w < 8; ++w) std::memcpy(&top.drain_data_i[w], data + 4 * w, 4);
      want.read_error = !want.filler && rng() % 50 == 0;
      top.drain_valid_i = 1;
      top.drain_lane_i = l;
      top.drain_first_i = want.first;
      top.drain_last_i = want.last;
      top.drain_read_error_i = want.read_error;
      top.drain_filler_i = want.filler;
      expected_beats.push_back(want);
      if (++block.next_beat == beats) {
        verdicts[l].push_back(block.expect_ok);
        in_flight[l].pop_front();
        popped_lane = l;
      }
    } else if (rng() % 2 == 0) {
      // window beats go to the window queues, so the checker must pass over them
      for (int w = 0; w < 8; ++w) top.drain_data_i[w] = uint32_t(rng());
      top.drain_valid_i = 1;
      top.drain_window_i = 1;
      top.drain_lane_i = rng() % 8;
      top.drain_first_i = rng() % 2;
      top.drain_last_i = rng() % 2;
      top.drain_read_error_i = rng() % 8 == 0;
      top.drain_filler_i = rng() % 8 == 0;
      ++window_beats;
    }

    top.clk_i = 0;
    top.eval();
    for (int l = 0; l < 8; ++l) {
      // a lane with a credit left finds room for its block info; the checker still holds the
      // info of a block whose last beat drains in this cycle
      const size_t held = in_flight[l].size() + (popped_lane == l ? 1 : 0);
      check(held >= kLaneBlocks || (top.block_ready_o >> l & 1),
            "no room for the block info of a lane credit", l, (long long)held);
      if (held == kLaneBlocks) ++full_lane_cycles;
      if ((valid >> l & 1) && (top.block_ready_o >> l & 1)) {
        in_flight[l].push_back(to_give[l].front());
        to_give[l].pop_front();
      }
    }
    top.clk_i = 1;
    top.eval();
    ++g_cycle;

    // outputs after the edge
    if (top.beat_valid_o) {
      check(!expected_beats.empty(), "beat expected");
      if (!expected_beats.empty()) {
        ExpectedBeat want = expected_beats.front();
        expected_beats.pop_front();
        check(top.beat_valid_o == (1u << want.lane), "beat lane", top.beat_valid_o, want.lane);
        check(top.beat_bytes_o == want.count, "beat bytes", top.beat_bytes_o, want.count);
        check(top.beat_first_o == want.first && top.beat_last_o == want.last, "beat first and last");
        check(top.beat_read_error_o == want.read_error, "beat read error");
        check(top.beat_filler_o == want.filler, "beat filler");
        check(std::memcmp(top.beat_data_o.data(), want.bytes, 32) == 0, "beat data");
        if (want.filler) ++filler_beats_seen;
      }
      last_progress = g_cycle;
    }
    for (int l = 0; l < 8; ++l) {
      if (top.verdict_valid_o >> l & 1) {
        check(!verdicts[l].empty(), "verdict expected", l);
        if (!verdicts[l].empty()) {
          check(bool(top.verdict_ok_o >> l & 1) == verdicts[l].front(), "verdict", l, verdicts[l].front());
          verdicts[l].pop_front();
        }
        ++verdicts_seen;
        last_progress = g_cycle;
      }
    }
  }
  check(verdicts_seen == 8 * kBlocksPerLane, "every block has a verdict", verdicts_seen);
  check(fillers_planned > 0 && filler_beats_seen > 0, "skipped blocks drained fillers", fillers_planned,
        filler_beats_seen);
  check(full_lane_cycles > 0, "a lane held the block info of all its credits", (long long)full_lane_cycles);
  check(window_beats > 0, "window beats passed over", window_beats);
  std::printf("integrity: %d blocks with fillers, %d filler beats, %llu lane cycles with %zu blocks held, "
              "%d window beats passed over\n",
              fillers_planned, filler_beats_seen, (unsigned long long)full_lane_cycles, kLaneBlocks, window_beats);
  std::printf("integrity: %d checks, %d failed\n", g_checks, g_failed);
  top.final();
#if VM_COVERAGE
  context.coveragep()->write("coverage.dat");
#endif
  return g_failed == 0 ? 0 : 1;
}
