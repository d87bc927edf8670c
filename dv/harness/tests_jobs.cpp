#include "host.h"
#include "registry.h"
#include "scenario.h"

using namespace tb;

TB_TEST(basic_job) {
  Host host(bench);
  start(bench, host);

  mcs::ArchiveSpec spec;
  spec.blocks = 8;
  spec.mean_payload_bytes = 1024;
  mcs::Archive archive = store_archive(bench, spec, bench.random.next());
  mcs::Job job = job_for(archive, 0x101);
  middle_value_term(job, archive);

  JobRun& run = host.submit(job);
  bench.checks.check(bench.read(reg::kStatus) & reg::kStatusBusy, "STATUS.BUSY during the job");
  host.wait_done(run);
  std::printf("%s\n", describe(run.completion).c_str());
  host.check(run);

  bench.checks.equal(bench.read(reg::kJobsDone), 1, "JOBS_DONE after one job");
  bench.checks.equal(bench.read(reg::kSqHead), 1, "SQ_HEAD after one job");
  bench.checks.equal(bench.read(reg::kStatus), 0, "STATUS idle after the job");
  bench.checks.check(bench.read(reg::kIrqStatus) & reg::kIrqCompletion, "IRQ_STATUS.COMPLETION set");
  bench.checks.check(bench.irq(), "irq_o high after the completion");
  bench.write(reg::kIrqStatus, reg::kIrqCompletion);
  bench.tick(2);
  bench.checks.check(!bench.irq(), "irq_o low after W1C");
}
