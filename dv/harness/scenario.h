#pragma once

#include <cstdint>

#include "bench.h"
#include "host.h"
#include "mcs_model.h"

namespace tb {

// reset, ring registers and interrupt enables
void start(Bench& bench, Host& host, uint32_t irq_enable = reg::kIrqCompletion | reg::kIrqFatal);

mcs::Archive store_archive(Bench& bench, const mcs::ArchiveSpec& spec, uint64_t seed);
// stores an archive whose blocks were edited after make_archive, resealing nothing
void store_raw(Bench& bench, const mcs::Archive& archive);

// descriptor over the whole archive with one always-true product
mcs::Job job_for(const mcs::Archive& archive, uint16_t job_id);
void add_term(mcs::Job& job, uint8_t kind, uint64_t low, uint64_t high, uint8_t product = 0,
              bool negate = false);

// a value range that cuts through the archive: about half its blocks overlap it
void middle_value_term(mcs::Job& job, const mcs::Archive& archive, uint8_t product = 0);

// random backpressure on every channel and a spread of read latencies
void random_traffic(Bench& bench, double pressure);

// header with both crcs recomputed over the current payload
void reseal(mcs::Archive& archive, uint32_t block);

uint64_t archive_payload_bytes(const mcs::Archive& archive);

}  // namespace tb
