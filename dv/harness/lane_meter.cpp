#include "lane_meter.h"

#include <cstdio>
#include <string>

#include "cover.h"

namespace tb {

void LaneMeter::attach(Bench& bench) {
  auto previous = bench.on_cycle;
  bench.on_cycle = [this, &bench, previous](uint64_t cycle) {
    if (previous) previous(cycle);
    if (!running || bench.in_reset()) return;
    ++cycles;
    uint32_t busy_lanes = bench.lanes_busy();
    uint32_t full_lanes = bench.lanes_full();
    for (int lane = 0; lane < MCS_TB_LANES; ++lane) {
      busy[lane] += (busy_lanes >> lane) & 1;
      full[lane] += (full_lanes >> lane) & 1;
    }
    uint32_t every = MCS_TB_LANES >= 32 ? ~0u : (1u << MCS_TB_LANES) - 1;
    if (full_lanes) {
      if (any_full++ == 0) cover("lane_four_blocks");
    }
    if ((full_lanes & every) == every) ++all_full;
    uint32_t idle_lanes = full_lanes & ~busy_lanes & every;
    if (idle_lanes) {
      if (idle_full == 0) cover("lane_idle_credits_held");
      idle_full += uint64_t(__builtin_popcount(idle_lanes));
    }
    if (bench.credit_wait()) {
      if (credit_wait++ == 0) cover("credit_wait");
    }
  };
}

void LaneMeter::print(const char* name) const {
  std::string busy_text;
  std::string full_text;
  for (int lane = 0; lane < MCS_TB_LANES; ++lane) {
    char text[32];
    std::snprintf(text, sizeof text, " %.3f", cycles ? double(busy[lane]) / double(cycles) : 0.0);
    busy_text += text;
    std::snprintf(text, sizeof text, " %llu", (unsigned long long)full[lane]);
    full_text += text;
  }
  std::printf("%s lanes: busy fraction by lane%s over %llu cycles\n", name, busy_text.c_str(),
              (unsigned long long)cycles);
  uint64_t lane_cycles = cycles * MCS_TB_LANES;
  std::printf("%s lanes: cycles full by lane%s, some lane full %llu, every lane full %llu, "
              "credit wait %llu (%.4f of cycles), idle with every credit held %llu (%.4f of lane "
              "cycles)\n",
              name, full_text.c_str(), (unsigned long long)any_full, (unsigned long long)all_full,
              (unsigned long long)credit_wait, cycles ? double(credit_wait) / double(cycles) : 0.0,
              (unsigned long long)idle_full,
              lane_cycles ? double(idle_full) / double(lane_cycles) : 0.0);
}

}  // namespace tb
