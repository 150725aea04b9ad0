#include "tests.h"

namespace tb {

namespace {

constexpr uint8_t kCompletionId = 1;

struct RecordWatch : AxiObserver {
  void on_write_address(WriteBurst &burst) override {
    if (burst.id == kCompletionId) accept_cycle = burst.accept_cycle;
  }
  uint64_t accept_cycle = 0;
};

}  // namespace

// aborts written from before the commit cycle of the record to after it, one cycle later per job
TB_TEST(abort_commit_race, 0x5EED040E, 8) {
  Env env(seed);
  Bench &bench = env.bench;

  // fixed latency and no stalls keep every job on the same schedule
  bench.axi.config.latency_min = 60;
  bench.axi.config.latency_max = 60;
  bench.axi.config.r_stall = 0.0;
  RecordWatch watch;
  bench.axi.add_observer(&watch);
  env.start();
  env.work.sequence(1, 32);
  const Descriptor job = env.work.job(1, 0, 32, 1, false);

  const uint64_t first = bench.cycle();
  bench.sw.run(job, expect_ok());
  bench.sw.wait_done(kJobTimeout);
  const uint64_t span = watch.accept_cycle - first;
  TB_CHECK(watch.accept_cycle > first, "no completion record address seen");

  int aborted = 0;
  int completed = 0;
  for (uint64_t delay = span - 32; delay <= span + 8; delay++) {
    const uint64_t doorbell = bench.cycle();
    const uint16_t index = bench.sw.run(job, expect_status({kOk, kAborted}));
    if (bench.cycle() < doorbell + delay) bench.tick(doorbell + delay - bench.cycle());
    bench.regs.enqueue_write(reg::kAbort, index);
    bench.sw.wait_done(kJobTimeout);
    const uint8_t status = bench.sw.consumed.back().status;
    aborted += status == kAborted;
    completed += status == kOk;
  }
  TB_INFO("%d jobs aborted, %d completed", aborted, completed);
  TB_CHECK(aborted > 0 && completed > 0, "the sweep did not reach both sides of the commit cycle");
  check_counter(bench, reg::kAborts, static_cast<uint32_t>(aborted), "aborts");
  env.finish();
}

}  // namespace tb
