#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

namespace {

struct RegisterSpec {
  const char* name;
  uint32_t offset;
  uint32_t reset;
  uint32_t writable;  // bits that read back what was written
  bool read_only;
};

// WO, W1C and clear-on-write registers are checked separately
const RegisterSpec kRegisters[] = {
    {"ID", reg::kId, 0x4553434d, 0, true},
    {"VERSION", reg::kVersion, 0x00010000, 0, true},
    {"CTRL", reg::kCtrl, 0, 0x1, false},
    {"STATUS", reg::kStatus, 0, 0, true},
    {"IRQ_ENABLE", reg::kIrqEnable, 0, 0x7, false},
    {"IRQ_COALESCE", reg::kIrqCoalesce, 0, 0xffffffff, false},
    {"WATCHDOG", reg::kWatchdog, 0x00100000, 0xffffffff, false},
    {"SQ_BASE_LO", reg::kSqBaseLo, 0, 0xffffff00, false},
    {"SQ_BASE_HI", reg::kSqBaseHi, 0, 0xffffffff, false},
    {"SQ_HEAD", reg::kSqHead, 0, 0, true},
    {"CQ_BASE_LO", reg::kCqBaseLo, 0, 0xffffffc0, false},
    {"CQ_BASE_HI", reg::kCqBaseHi, 0, 0xffffffff, false},
    {"CQ_HEAD", reg::kCqHead, 0, 0x7f, false},
    {"CQ_TAIL", reg::kCqTail, 0, 0, true},
    {"RR_BASE_LO", reg::kRrBaseLo, 0, 0xffffffe0, false},
    {"RR_BASE_HI", reg::kRrBaseHi, 0, 0xffffffff, false},
    {"RR_SIZE", reg::kRrSize, 0, 0x00ffffff, false},
    {"RR_HEAD", reg::kRrHead, 0, 0x01ffffff, false},
    {"RR_TAIL", reg::kRrTail, 0, 0, true},
    {"QL_BASE_LO", reg::kQlBaseLo, 0, 0xfffffff0, false},
    {"QL_BASE_HI", reg::kQlBaseHi, 0, 0xffffffff, false},
    {"QL_SIZE", reg::kQlSize, 0, 0x00ffffff, false},
    {"QL_HEAD", reg::kQlHead, 0, 0x01ffffff, false},
    {"QL_TAIL", reg::kQlTail, 0, 0, true},
    {"JOBS_DONE", reg::kJobsDone, 0, 0, true},
};

const uint32_t kUnmapped[] = {0x054, 0x078, 0x07c, 0x080, 0x100, 0x408, 0x800, 0xffc};

}  // namespace

TB_TEST(registers_reset) {
  bench.reset(8);

  // reset values
  for (const RegisterSpec& spec : kRegisters) {
    bench.checks.equal(bench.read(spec.offset), spec.reset, format("%s reset value", spec.name));
  }
  bench.checks.equal(bench.read(reg::kIrqStatus), 0, "IRQ_STATUS reset value");
  bench.checks.equal(bench.read(reg::kQlDrops), 0, "QL_DROPS reset value");
  bench.checks.equal(bench.read(reg::kAbort), 0, "ABORT reads zero");
  bench.checks.equal(bench.read(reg::kSqTail), 0, "SQ_TAIL reset value");

  // access types, with patterns that leave the engine idle
  for (const RegisterSpec& spec : kRegisters) {
    for (uint32_t pattern : {0xffffffffu, 0xa5a5a5a5u, 0x5a5a5a5au, 0u}) {
      uint32_t value = pattern;
      if (spec.offset == reg::kCtrl) value = 0;  // keep the engine stopped
      bench.write(spec.offset, value);
      uint32_t want = spec.read_only ? spec.reset : (value & spec.writable);
      bench.checks.equal(bench.read(spec.offset), want,
                         format("%s after writing 0x%08x", spec.name, value));
    }
  }
  bench.write(reg::kCtrl, 1);
  bench.checks.equal(bench.read(reg::kCtrl), 1, "CTRL.ENABLE set");
  bench.write(reg::kCtrl, 0);

  // a doorbell within 64 entries of SQ_HEAD is kept, one beyond is ignored
  bench.write(reg::kSqTail, 5);
  bench.checks.equal(bench.read(reg::kSqTail), 5, "SQ_TAIL 5 accepted");
  bench.write(reg::kSqTail, 64);
  bench.checks.equal(bench.read(reg::kSqTail), 64, "SQ_TAIL 64 ahead accepted");
  bench.write(reg::kSqTail, 65);
  bench.checks.equal(bench.read(reg::kSqTail), 64, "SQ_TAIL 65 ahead ignored");
  bench.write(reg::kSqTail, 0);
  bench.checks.equal(bench.read(reg::kSqTail), 0, "SQ_TAIL back to head");
  bench.checks.equal(bench.read(reg::kSqHead), 0, "SQ_HEAD unmoved while disabled");

  // write-one-to-clear, clear-on-write and write-only registers
  bench.write(reg::kIrqStatus, 0xffffffff);
  bench.checks.equal(bench.read(reg::kIrqStatus), 0, "IRQ_STATUS after W1C of zero bits");
  bench.write(reg::kQlDrops, 0x1234);
  bench.checks.equal(bench.read(reg::kQlDrops), 0, "QL_DROPS after a write");
  bench.write(reg::kAbort, 0x80000003);
  bench.checks.equal(bench.read(reg::kAbort), 0, "ABORT reads zero after a write");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS after an abort with no job");
  bench.checks.check(!bench.irq(), "irq_o low with nothing enabled");

  // unmapped offsets read zero and take no write, also not through aliasing
  uint32_t watchdog = bench.read(reg::kWatchdog);
  uint32_t coalesce = bench.read(reg::kIrqCoalesce);
  for (uint32_t offset : kUnmapped) {
    bench.write(offset, 0xdeadbeef);
    bench.checks.equal(bench.read(offset), 0, format("unmapped 0x%03x reads zero", offset));
  }
  bench.checks.equal(bench.read(reg::kCtrl), 0, "CTRL untouched by unmapped writes");
  bench.checks.equal(bench.read(reg::kWatchdog), watchdog, "WATCHDOG untouched by unmapped writes");
  bench.checks.equal(bench.read(reg::kIrqCoalesce), coalesce,
                     "IRQ_COALESCE untouched by unmapped writes");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS idle at the end");

  // reset clears what was written
  bench.write(reg::kIrqEnable, 7);
  bench.write(reg::kRrSize, 1234);
  bench.reset(4);
  bench.checks.equal(bench.read(reg::kIrqEnable), 0, "IRQ_ENABLE cleared by reset");
  bench.checks.equal(bench.read(reg::kRrSize), 0, "RR_SIZE cleared by reset");
  bench.checks.equal(bench.read(reg::kWatchdog), 0x00100000, "WATCHDOG back to reset value");
}
