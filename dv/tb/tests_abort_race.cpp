#include <map>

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

// aborts written from before the commit cycle of the record to after it, one cycle later per job,
// then again around every delay at which the outcome turns from ABORTED to OK
TB_TEST(abort_commit_race, 0x5EED040E, 8) {
  Env env(seed);
  Bench &bench = env.bench;

  // fixed latency, no stalls and no interleaving keep every job on the same schedule
  bench.axi.config.latency_min = 60;
  bench.axi.config.latency_max = 60;
  bench.axi.config.r_stall = 0.0;
  bench.axi.config.interleave = 0.0;
  RecordWatch watch;
  bench.axi.add_observer(&watch);
  env.start();
  env.work.sequence(1, 32);
  const Descriptor job = env.work.job(1, 0, 32, 1, false);

  const uint64_t first = bench.cycle();
  bench.sw.run(job, expect_ok());
  bench.sw.wait_done(kJobTimeout);
  TB_CHECK(watch.accept_cycle > first, "no completion record address seen");
  const uint64_t span = watch.accept_cycle - first;

  int aborted = 0;
  int completed = 0;
  auto attempt = [&](uint64_t delay) {
    const uint64_t doorbell = bench.cycle();
    const uint16_t index = bench.sw.run(job, expect_status({kOk, kAborted}));
    if (bench.cycle() < doorbell + delay) bench.tick(doorbell + delay - bench.cycle());
    bench.regs.enqueue_write(reg::kAbort, index);
    bench.sw.wait_done(kJobTimeout);
    const uint8_t status = bench.sw.consumed.back().status;
    aborted += status == kAborted;
    completed += status == kOk;
    return status;
  };

  const uint64_t lo = span > 64 ? span - 64 : 1;
  std::map<uint64_t, uint8_t> outcome;
  for (uint64_t delay = lo; delay <= span + 16; delay++) outcome[delay] = attempt(delay);

  int boundaries = 0;
  for (uint64_t delay = lo + 1; delay <= span + 16; delay++) {
    if (outcome[delay - 1] != kAborted || outcome[delay] != kOk) continue;
    boundaries++;
    for (int repeat = 0; repeat < 3; repeat++)
      for (uint64_t near = delay - 1; near <= delay + 1; near++) attempt(near);
  }
  TB_INFO("%d jobs aborted, %d completed, %d delays where the outcome turns", aborted, completed, boundaries);
  TB_CHECK(aborted > 0 && completed > 0, "the sweep did not reach both sides of the commit cycle");
  check_counter(bench, reg::kAborts, static_cast<uint32_t>(aborted), "aborts");
  env.finish();
}

}  // namespace tb
